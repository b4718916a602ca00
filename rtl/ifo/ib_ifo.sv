// =============================================================================
// ib_ifo.sv : overlap-save discard and output rounding
// =============================================================================

module ib_ifo
  import ib_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic                    i_valid,
  input cd_t   [NPOL-1:0][N-1:0] i_data,
  input side_t                   i_side,

  output logic                       o_valid,
  output ce_t      [NPOL-1:0][P-1:0] o_data,
  output side_t                      o_side,
  output satword_t                   o_sat
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int LATENCY = 3;
  localparam int NFLAG = 2 * NPOL * P;

  localparam logic signed [WE-1:0] E_MAX = {1'b0, {(WE - 1) {1'b1}}};

  if (LATENCY > LAT_IFO) begin : g_latency_check
    $error("ib_ifo latency exceeds its budget");
  end

  // ---------------------------------------------------------------------------
  // Valid and side pipeline
  // ---------------------------------------------------------------------------
  logic  kept_valid_r;
  logic  round_valid_r;
  logic  out_valid_r;
  side_t kept_side_r;
  side_t round_side_r;
  side_t out_side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_valid_r  <= 1'b0;
      round_valid_r <= 1'b0;
      out_valid_r   <= 1'b0;
      kept_side_r   <= '0;
      round_side_r  <= '0;
      out_side_r    <= '0;
    end else begin
      kept_valid_r  <= i_valid;
      round_valid_r <= kept_valid_r;
      out_valid_r   <= round_valid_r;
      if (i_valid) begin
        kept_side_r <= i_side;
      end
      if (kept_valid_r) begin
        round_side_r <= kept_side_r;
      end
      if (round_valid_r) begin
        out_side_r <= round_side_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Kept samples
  // ---------------------------------------------------------------------------
  // Outputs 0 to N-P-1 hold the circular wrap of the response and are dropped.
  ce_t  [NPOL-1:0][P-1:0]      rounded;
  logic [NPOL-1:0][P-1:0][1:0] clip;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    for (genvar i = 0; i < P; i++) begin : g_sample
      ib_ifo_lane u_lane (
        .i_clk       (i_clk),
        .i_load      (i_valid),
        .i_load_round(kept_valid_r),
        .i_data      (i_data[pol][N-P+i]),
        .o_data      (rounded[pol][i]),
        .o_clip      (clip[pol][i])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Output stage and clip count
  // ---------------------------------------------------------------------------
  ce_t      [NPOL-1:0][P-1:0] out_data_r;
  satword_t                   clip_count;
  satword_t                   out_sat_r;

  ib_cdc_satsum #(
    .NFLAG(NFLAG)
  ) u_satsum (
    .i_flag (clip),
    .o_count(clip_count)
  );

  always_ff @(posedge i_clk) begin
    if (round_valid_r) begin
      out_data_r <= rounded;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_sat_r <= '0;
    end else if (round_valid_r) begin
      out_sat_r <= clip_count;
    end
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;
  assign o_side  = out_side_r;
  assign o_sat   = out_sat_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  // Checks look forward from a sampled reset level, so no register is judged
  // before the first reset edge has set it.
  a_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n [* LATENCY] |=> (o_valid == $past(i_valid, LATENCY)));

  a_side: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_valid |-> ##LATENCY (o_side == $past(i_side, LATENCY)));

  a_sat_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_sat <= satword_t'(NFLAG)));

  // Kept samples in time order, each within half a step of its input
  cd_t [NPOL-1:0][N-1:0] in_data_r;
  cd_t [NPOL-1:0][N-1:0] round_data_r;
  cd_t [NPOL-1:0][N-1:0] kept_data_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_data_r <= i_data;
    end
    if (kept_valid_r) begin
      round_data_r <= in_data_r;
    end
    if (round_valid_r) begin
      kept_data_r <= round_data_r;
    end
  end

  if (WD > WE) begin : g_order_check
    localparam int SHIFT = WD - WE;

    for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
      for (genvar i = 0; i < P; i++) begin : g_sample
        int error_re;
        int error_im;

        assign error_re = (int'(o_data[pol][i].re) <<< SHIFT) - int'(kept_data_r[pol][N-P+i].re);
        assign error_im = (int'(o_data[pol][i].im) <<< SHIFT) - int'(kept_data_r[pol][N-P+i].im);

        a_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_valid && o_data[pol][i].re != E_MAX && o_data[pol][i].im != E_MAX
          |-> (error_re > -(1 <<< (SHIFT - 1))) && (error_re <= (1 <<< (SHIFT - 1)))
           && (error_im > -(1 <<< (SHIFT - 1))) && (error_im <= (1 <<< (SHIFT - 1))));
      end
    end
  end

  if (WD <= WE) begin : g_idle_check
    a_sat_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (o_sat == '0));
  end
`endif
  // verilog_format: on

endmodule
