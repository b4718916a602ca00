// =============================================================================
// ib_cdc.sv : overlap-save dispersion compensation subsystem
// =============================================================================

module ib_cdc
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_dp_rst_n,

  // Front end word
  input logic                   i_valid,
  input cd_t  [NPOL-1:0][P-1:0] i_data,
  input logic                   i_bank,
  input logic                   i_epoch,

  // Coefficient banks
  input  coef_wr_t              i_host_wr,
  input  coef_wr_t [G_COEF-1:0] i_gen_wr,
  input  logic                  i_src_gen,
  input  logic                  i_rd_pol,
  input  logic     [ LOG2N-1:0] i_rd_index,
  output logic     [  2*WF-1:0] o_rd_data,
  output logic                  o_bank_seen,

  // Compensated word
  output logic                    o_valid,
  output ce_t   [NPOL-1:0][P-1:0] o_data,
  output side_t                   o_side,

  // Spectrum before and after the multiply
  output logic                    o_spec_valid,
  output cd_t   [NPOL-1:0][N-1:0] o_spec,
  output side_t                   o_spec_side,
  output logic                    o_wspec_valid,
  output cd_t   [NPOL-1:0][N-1:0] o_wspec,
  output side_t                   o_wspec_side,

  // Saturation counts, one word per block
  output logic     o_sat_fft_valid,
  output satword_t o_sat_fft,
  output logic     o_sat_cmul_valid,
  output satword_t o_sat_cmul,
  output logic     o_sat_ifft_valid,
  output satword_t o_sat_ifft,
  output logic     o_sat_ifo_valid,
  output satword_t o_sat_ifo
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Chip reset or datapath reset from the register side. The coefficient
  // banks take the chip reset alone.
  logic rst_n;

  assign rst_n = i_rst_n && i_dp_rst_n;

  localparam int X = int'(POL_X);
  localparam int Y = int'(POL_Y);

  // ---------------------------------------------------------------------------
  // Commutator
  // ---------------------------------------------------------------------------
  logic                    block_valid;
  cd_t   [NPOL-1:0][N-1:0] block;
  side_t                   block_side;

  ib_osc u_osc (
    .i_clk  (i_clk),
    .i_rst_n(rst_n),
    .i_valid(i_valid),
    .i_data (i_data),
    .i_bank (i_bank),
    .i_epoch(i_epoch),
    .o_valid(block_valid),
    .o_data (block),
    .o_side (block_side)
  );

  // ---------------------------------------------------------------------------
  // Forward transforms
  // ---------------------------------------------------------------------------
  logic     [NPOL-1:0]        spec_valid;
  side_t    [NPOL-1:0]        spec_side;
  satword_t [NPOL-1:0]        spec_sat;
  cd_t      [NPOL-1:0][N-1:0] spec;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_fft
    ib_fft #(
      .N      (N),
      .N7     (N7),
      .WD     (WD),
      .WT     (WT),
      .INVERSE(0)
    ) u_fft (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(block_valid),
      .i_data (block[pol]),
      .i_side (block_side),
      .o_valid(spec_valid[pol]),
      .o_data (spec[pol]),
      .o_side (spec_side[pol]),
      .o_sat  (spec_sat[pol])
    );
  end

  // ---------------------------------------------------------------------------
  // Coefficient multiply
  // ---------------------------------------------------------------------------
  logic                       wspec_valid;
  cd_t      [NPOL-1:0][N-1:0] wspec;
  side_t                      wspec_side;
  satword_t                   wspec_sat;

  ib_cmul u_cmul (
    .i_clk      (i_clk),
    .i_rst_n    (rst_n),
    .i_cfg_rst_n(i_rst_n),
    .i_valid    (spec_valid[X]),
    .i_data     (spec),
    .i_side     (spec_side[X]),
    .i_bank     (i_bank),
    .i_host_wr  (i_host_wr),
    .i_gen_wr   (i_gen_wr),
    .i_src_gen  (i_src_gen),
    .i_rd_pol   (i_rd_pol),
    .i_rd_index (i_rd_index),
    .o_rd_data  (o_rd_data),
    .o_valid    (wspec_valid),
    .o_data     (wspec),
    .o_side     (wspec_side),
    .o_sat      (wspec_sat),
    .o_bank_seen(o_bank_seen)
  );

  // ---------------------------------------------------------------------------
  // Inverse transforms
  // ---------------------------------------------------------------------------
  logic     [NPOL-1:0]        time_valid;
  side_t    [NPOL-1:0]        time_side;
  satword_t [NPOL-1:0]        time_sat;
  cd_t      [NPOL-1:0][N-1:0] wspec_in;
  cd_t      [NPOL-1:0][N-1:0] time_data;

  // Natural bins into the inverse transform input order
  for (genvar pol = 0; pol < NPOL; pol++) begin : g_ifft_map
    for (genvar port = 0; port < N; port++) begin : g_port
      assign wspec_in[pol][port] = wspec[pol][pfa_in_index(port, N, N7)];
    end
  end

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_ifft
    ib_fft #(
      .N      (N),
      .N7     (N7),
      .WD     (WD),
      .WT     (WT),
      .INVERSE(1)
    ) u_ifft (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(wspec_valid),
      .i_data (wspec_in[pol]),
      .i_side (wspec_side),
      .o_valid(time_valid[pol]),
      .o_data (time_data[pol]),
      .o_side (time_side[pol]),
      .o_sat  (time_sat[pol])
    );
  end

  // ---------------------------------------------------------------------------
  // Discard and output rounding
  // ---------------------------------------------------------------------------
  satword_t out_sat;

  ib_ifo u_ifo (
    .i_clk  (i_clk),
    .i_rst_n(rst_n),
    .i_valid(time_valid[X]),
    .i_data (time_data),
    .i_side (time_side[X]),
    .o_valid(o_valid),
    .o_data (o_data),
    .o_side (o_side),
    .o_sat  (out_sat)
  );

  // ---------------------------------------------------------------------------
  // Saturation sums of both polarizations
  // ---------------------------------------------------------------------------
  // Registered, so that the unit outputs leave flip-flops. An FFT counts at
  // most 2N(M + 1) per block, so the sum of two cannot wrap.
  logic     sat_fft_valid_r;
  logic     sat_ifft_valid_r;
  satword_t sat_fft_r;
  satword_t sat_ifft_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sat_fft_valid_r  <= 1'b0;
      sat_ifft_valid_r <= 1'b0;
      sat_fft_r        <= '0;
      sat_ifft_r       <= '0;
    end else begin
      sat_fft_valid_r  <= spec_valid[X];
      sat_ifft_valid_r <= time_valid[X];
      if (spec_valid[X]) begin
        sat_fft_r <= spec_sat[X] + spec_sat[Y];
      end
      if (time_valid[X]) begin
        sat_ifft_r <= time_sat[X] + time_sat[Y];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Taps and saturation words
  // ---------------------------------------------------------------------------
  assign o_spec_valid     = spec_valid[X];
  assign o_spec           = spec;
  assign o_spec_side      = spec_side[X];
  assign o_wspec_valid    = wspec_valid;
  assign o_wspec          = wspec;
  assign o_wspec_side     = wspec_side;

  assign o_sat_fft_valid  = sat_fft_valid_r;
  assign o_sat_fft        = sat_fft_r;
  assign o_sat_cmul_valid = wspec_valid;
  assign o_sat_cmul       = wspec_sat;
  assign o_sat_ifft_valid = sat_ifft_valid_r;
  assign o_sat_ifft       = sat_ifft_r;
  assign o_sat_ifo_valid  = o_valid;
  assign o_sat_ifo        = out_sat;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  if (4 * N * (M + 1) >= (1 << W_SATWORD)) begin : g_sat_width_check
    $error("saturation sums do not fit the saturation word");
  end

  // Both polarizations run in lockstep
  a_fft_lockstep: assert property (@(posedge i_clk) disable iff (!rst_n)
    (spec_valid[X] == spec_valid[Y])
    && (!spec_valid[X] || spec_side[X] == spec_side[Y]));

  a_ifft_lockstep: assert property (@(posedge i_clk) disable iff (!rst_n)
    (time_valid[X] == time_valid[Y])
    && (!time_valid[X] || time_side[X] == time_side[Y]));

  // Blocks leave in order, each once, with the side it entered with
  localparam int W_COUNT = 8;

  logic  [W_COUNT-1:0]  in_count_r;
  logic  [W_COUNT-1:0]  out_count_r;
  side_t [2**W_COUNT-1:0] side_log_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      in_count_r  <= '0;
      out_count_r <= '0;
    end else begin
      in_count_r  <= in_count_r + W_COUNT'(i_valid);
      out_count_r <= out_count_r + W_COUNT'(o_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      side_log_r[in_count_r] <= {i_bank, i_epoch};
    end
  end

  a_no_extra_word: assert property (@(posedge i_clk) disable iff (!rst_n)
    o_valid |-> (out_count_r != in_count_r));

  a_side_order: assert property (@(posedge i_clk) disable iff (!rst_n)
    o_valid |-> (o_side == side_log_r[out_count_r]));
`endif
  // verilog_format: on

endmodule
