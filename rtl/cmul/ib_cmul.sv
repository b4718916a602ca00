// =============================================================================
// ib_cmul.sv : frequency-domain coefficient multiply, two banks
// =============================================================================

module ib_cmul
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_cfg_rst_n,

  input logic                    i_valid,
  input cd_t   [NPOL-1:0][N-1:0] i_data,
  input side_t                   i_side,

  // Coefficient writes and read-back
  input  logic                  i_bank,
  input  coef_wr_t              i_host_wr,
  input  coef_wr_t [G_COEF-1:0] i_gen_wr,
  input  logic                  i_src_gen,
  input  logic                  i_rd_pol,
  input  logic     [ LOG2N-1:0] i_rd_index,
  output logic     [  2*WF-1:0] o_rd_data,

  output logic                       o_valid,
  output cd_t      [NPOL-1:0][N-1:0] o_data,
  output side_t                      o_side,
  output satword_t                   o_sat,
  output logic                       o_bank_seen
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int LATENCY = 3;
  localparam int W_RES = $clog2(G_COEF);
  localparam int NFLAG = 2 * NPOL * N;
  localparam int W_INDEX = LOG2N + 1;

  if (LATENCY > LAT_CMUL) begin : g_latency_check
    $error("ib_cmul latency exceeds its budget");
  end

  if ((1 << W_RES) != G_COEF || N % G_COEF != 0) begin : g_port_check
    $error("G_COEF must be a power of two that divides N");
  end

  // ---------------------------------------------------------------------------
  // Write sources
  // ---------------------------------------------------------------------------
  // Write port g serves the bins whose index is congruent to g modulo G_COEF,
  // so every coefficient has one source and no wide write multiplexer.
  coef_wr_t [G_COEF-1:0] source;

  for (genvar g = 0; g < G_COEF; g++) begin : g_source
    always_comb begin
      source[g]       = i_host_wr;
      source[g].valid = i_host_wr.valid && (i_host_wr.index[W_RES-1:0] == W_RES'(g));
      if (i_src_gen) begin
        source[g] = i_gen_wr[g];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid and side pipeline
  // ---------------------------------------------------------------------------
  logic  select_valid_r;
  logic  product_valid_r;
  logic  out_valid_r;
  side_t select_side_r;
  side_t product_side_r;
  side_t out_side_r;
  logic  bank_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r  <= 1'b0;
      product_valid_r <= 1'b0;
      out_valid_r     <= 1'b0;
      select_side_r   <= '0;
      product_side_r  <= '0;
      out_side_r      <= '0;
    end else begin
      select_valid_r  <= i_valid;
      product_valid_r <= select_valid_r;
      out_valid_r     <= product_valid_r;
      if (i_valid) begin
        select_side_r <= i_side;
      end
      if (select_valid_r) begin
        product_side_r <= select_side_r;
      end
      if (product_valid_r) begin
        out_side_r <= product_side_r;
      end
    end
  end

  // Tag of the last block to leave the multiplier
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_seen_r <= i_bank;
    end else if (product_valid_r) begin
      bank_seen_r <= product_side_r.bank;
    end
  end

  // ---------------------------------------------------------------------------
  // Bin register
  // ---------------------------------------------------------------------------
  // Held here rather than in the lanes, so that the wire from the transform
  // output ends at a register of this module and the lane border lies in
  // front of the multiplier, where the lane leaves the wire its share.
  cd_t [NPOL-1:0][N-1:0] data_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      data_r <= i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic [NPOL-1:0][N-1:0][1:0][2*WF-1:0] coef;
  cd_t  [NPOL-1:0][N-1:0]                lane_result;
  cd_t  [NPOL-1:0][N-1:0]                result;
  logic [NPOL-1:0][N-1:0][1:0]           clip;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    for (genvar k = 0; k < N; k++) begin : g_bin
      logic [1:0] wr_en;

      for (genvar b = 0; b < 2; b++) begin : g_wr_en
        assign wr_en[b] = source[k%G_COEF].valid
                       && (source[k%G_COEF].bank == 1'(b))
                       && (source[k%G_COEF].pol == 1'(pol))
                       && (source[k%G_COEF].index == LOG2N'(k));
      end

      ib_cmul_lane u_lane (
        .i_clk         (i_clk),
        .i_cfg_rst_n   (i_cfg_rst_n),
        .i_wr_en       (wr_en),
        .i_wr_coef     ({source[k%G_COEF].im, source[k%G_COEF].re}),
        .o_coef        (coef[pol][k]),
        .i_load_select (i_valid),
        .i_load_product(select_valid_r),
        .i_bank        (i_side.bank),
        .i_data        (data_r[pol][k]),
        .o_data        (lane_result[pol][k]),
        .o_clip        (clip[pol][k])
      );
    end
  end

  // Lane results
  always_ff @(posedge i_clk) begin
    if (product_valid_r) begin
      result <= lane_result;
    end
  end

  // ---------------------------------------------------------------------------
  // Output stage and clip count
  // ---------------------------------------------------------------------------
  satword_t clip_count;
  satword_t out_sat_r;

  ib_cdc_satsum #(
    .NFLAG(NFLAG)
  ) u_satsum (
    .i_flag (clip),
    .o_count(clip_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_sat_r <= '0;
    end else if (product_valid_r) begin
      out_sat_r <= clip_count;
    end
  end

  assign o_valid     = out_valid_r;
  assign o_data      = result;
  assign o_side      = out_side_r;
  assign o_sat       = out_sat_r;
  assign o_bank_seen = bank_seen_r;

  // ---------------------------------------------------------------------------
  // Inactive bank read-back
  // ---------------------------------------------------------------------------
  logic [NPOL-1:0][N-1:0][2*WF-1:0] inactive;
  logic [2*WF-1:0]                  rd_word;
  logic [2*WF-1:0]                  rd_data_r;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_rd_pol
    for (genvar k = 0; k < N; k++) begin : g_rd_bin
      assign inactive[pol][k] = coef[pol][k][!i_bank];
    end
  end

  if ((1 << LOG2N) == N) begin : g_rd_full
    assign rd_word = inactive[i_rd_pol][i_rd_index];
  end else begin : g_rd_partial
    assign rd_word = ({1'b0, i_rd_index} < W_INDEX'(N)) ? inactive[i_rd_pol][i_rd_index] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_cfg_rst_n) begin
      rd_data_r <= '0;
    end else begin
      rd_data_r <= rd_word;
    end
  end

  assign o_rd_data = rd_data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  // A write never reaches a bank that a block in the multiplier reads, the
  // bank of the last block seen, or the bank now stamped on new blocks.
  logic write_hazard;

  always_comb begin
    write_hazard = 1'b0;
    for (int g = 0; g < G_COEF; g++) begin
      if (source[g].valid) begin
        if (source[g].bank == i_bank) write_hazard = 1'b1;
        if (i_rst_n && source[g].bank == bank_seen_r) write_hazard = 1'b1;
        if (i_valid && source[g].bank == i_side.bank) write_hazard = 1'b1;
        if (select_valid_r && source[g].bank == select_side_r.bank) write_hazard = 1'b1;
        if (product_valid_r && source[g].bank == product_side_r.bank) write_hazard = 1'b1;
        if (out_valid_r && source[g].bank == out_side_r.bank) write_hazard = 1'b1;
      end
    end
  end

  a_write_inactive: assert property (@(posedge i_clk) disable iff (!i_cfg_rst_n)
    !write_hazard);

  // One owner of the inactive bank
  a_host_owner: assert property (@(posedge i_clk) disable iff (!i_cfg_rst_n)
    i_src_gen |-> !i_host_wr.valid);

  for (genvar g = 0; g < G_COEF; g++) begin : g_gen_check
    a_gen_owner: assert property (@(posedge i_clk) disable iff (!i_cfg_rst_n)
      !i_src_gen |-> !i_gen_wr[g].valid);

    a_gen_residue: assert property (@(posedge i_clk) disable iff (!i_cfg_rst_n)
      i_gen_wr[g].valid |-> (i_gen_wr[g].index[W_RES-1:0] == W_RES'(g))
                         && ({1'b0, i_gen_wr[g].index} < W_INDEX'(N)));
  end

  a_host_index: assert property (@(posedge i_clk) disable iff (!i_cfg_rst_n)
    i_host_wr.valid |-> ({1'b0, i_host_wr.index} < W_INDEX'(N)));

  // Valid pipeline and side travel
  // Checks look forward from a sampled reset level, so no register is judged
  // before the first reset edge has set it.
  a_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n [* LATENCY] |=> (o_valid == $past(i_valid, LATENCY)));

  a_side: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_valid |-> ##LATENCY (o_side == $past(i_side, LATENCY)));

  // Seen tag follows the stamped tag in reset and moves only with a block.
  // The stamped tag is register-side state, so the first check waits for the
  // chip reset to release it.
  a_seen_reset: assert property (@(posedge i_clk) disable iff (!i_cfg_rst_n)
    !i_rst_n |=> (o_bank_seen == $past(i_bank)));

  a_seen_block: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n ##1 !o_valid |-> $stable(o_bank_seen));

  a_seen_output: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_bank_seen == o_side.bank));
`endif
  // verilog_format: on

endmodule
