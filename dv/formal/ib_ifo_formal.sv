// =============================================================================
// ib_ifo_formal.sv : proof wrapper of the overlap-save discard
// =============================================================================

module ib_ifo_formal
  import ib_pkg::*;
(
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic                    i_valid,
  input cd_t   [NPOL-1:0][N-1:0] i_data,
  input side_t                   i_side
);

  logic                       o_valid;
  ce_t      [NPOL-1:0][P-1:0] o_data;
  side_t                      o_side;
  satword_t                   o_sat;

  ib_ifo u_dut (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_data (i_data),
    .i_side (i_side),
    .o_valid(o_valid),
    .o_data (o_data),
    .o_side (o_side),
    .o_sat  (o_sat)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first clock
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // ---------------------------------------------------------------------------
  // Reference requantization
  // ---------------------------------------------------------------------------
  // Round half up by WD - WE bits, or widen, then clip to WE bits (discard
  // datasheet, section 2.2)
  localparam int E_TOP = (1 << (WE - 1)) - 1;
  localparam int E_BOTTOM = -(1 << (WE - 1));

  function automatic int scaled(logic signed [WD-1:0] value);
    if (WD > WE) return (int'(value) + (1 << (WD - WE - 1))) >>> (WD - WE);
    return int'(value) <<< (WE - WD);
  endfunction

  function automatic int clipped(int value);
    return (value > E_TOP) ? E_TOP : ((value < E_BOTTOM) ? E_BOTTOM : value);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference pipeline of three clocks
  // ---------------------------------------------------------------------------
  cd_t   [NPOL-1:0][N-1:0] block_r;
  cd_t   [NPOL-1:0][N-1:0] round_block_r;
  cd_t   [NPOL-1:0][N-1:0] out_block_r;
  side_t                   side_r;
  side_t                   round_side_r;
  side_t                   out_side_r;
  logic  [     2:0]        valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
    if (i_valid) begin
      block_r <= i_data;
      side_r  <= i_side;
    end
    if (valid_r[0]) begin
      round_block_r <= block_r;
      round_side_r  <= side_r;
    end
    if (valid_r[1]) begin
      out_block_r <= round_block_r;
      out_side_r  <= round_side_r;
    end
  end

  // Output sample i of a polarization is time index N - P + i, and the first
  // N - P time indices reach no output
  logic [NPOL-1:0][P-1:0]      sample_ok;
  logic [NPOL-1:0][P-1:0][1:0] sample_clip;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    for (genvar i = 0; i < P; i++) begin : g_sample
      int exact_re;
      int exact_im;

      assign exact_re = scaled(out_block_r[pol][N-P+i].re);
      assign exact_im = scaled(out_block_r[pol][N-P+i].im);
      assign sample_ok[pol][i] = (int'(o_data[pol][i].re) == clipped(
          exact_re
      )) && (int'(o_data[pol][i].im) == clipped(
          exact_im
      ));
      assign sample_clip[pol][i] = {clipped(exact_im) != exact_im, clipped(exact_re) != exact_re};
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      p_valid : assert (o_valid == valid_r[2]);
      if (o_valid) begin
        p_kept : assert (&sample_ok);
        p_side : assert (o_side == out_side_r);
        p_sat_count : assert (int'(o_sat) == $countones(sample_clip));
      end
    end
  end

endmodule
