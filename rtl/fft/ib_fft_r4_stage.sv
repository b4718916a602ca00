// =============================================================================
// ib_fft_r4_stage.sv : one radix-4 DIF stage of a sub-FFT
// =============================================================================

module ib_fft_r4_stage
  import ib_fft_pkg::*;
#(
  parameter int N2      = 64,
  parameter int SPAN    = 64,
  parameter int WD      = 11,
  parameter int WT      = 9,
  parameter bit INVERSE = 1'b0
) (
  input  logic                                i_clk,
  input  logic [LAT_R4-1:0]                   i_enable,
  input  logic [    N2-1:0][        2*WD-1:0] i_data,
  output logic [    N2-1:0][        2*WD-1:0] o_data,
  output logic [  N2/4-1:0][W_LANE_COUNT-1:0] o_count
);

  localparam int QUARTER = SPAN / 4;
  localparam int BLOCKS = N2 / SPAN;

  for (genvar b = 0; b < BLOCKS; b++) begin : g_block
    for (genvar j = 0; j < QUARTER; j++) begin : g_lane
      localparam lane_kind_e KIND = lane_kind(SPAN, j);

      logic [3:0][2*WD-1:0] lane_in;
      logic [3:0][2*WD-1:0] lane_out;
      logic [3:1][2*WT-1:0] twiddle;

      for (genvar q = 0; q < 4; q++) begin : g_port
        assign lane_in[q]                 = i_data[b*SPAN+j+q*QUARTER];
        assign o_data[b*SPAN+j+q*QUARTER] = lane_out[q];
      end

      // Constant twiddles, unused where the lane rotates exactly
      for (genvar r = 1; r < 4; r++) begin : g_twiddle
        localparam logic [2*ib_pkg::WT_MAX-1:0] W = twiddle_value(
            WT, tw_index(SPAN, j, r), INVERSE
        );
        assign twiddle[r] = {W[ib_pkg::WT_MAX+WT-1:ib_pkg::WT_MAX], W[WT-1:0]};
      end

      ib_fft_r4_lane #(
        .WD     (WD),
        .WT     (WT),
        .INVERSE(INVERSE),
        .KIND   (KIND)
      ) u_lane (
        .i_clk    (i_clk),
        .i_enable (i_enable),
        .i_data   (lane_in),
        .i_twiddle(twiddle),
        .o_data   (lane_out),
        .o_count  (o_count[b*QUARTER+j])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (SPAN < 4 || N2 % SPAN != 0 || SPAN > ib_const_pkg::TW_GRID) begin : g_bad_span
    $error("ib_fft_r4_stage: SPAN must be a power of four dividing N2, at most the table grid");
  end

  if (WT < ib_const_pkg::TW_WT_MIN || WT > ib_const_pkg::TW_WT_MAX) begin : g_bad_wt
    $error("ib_fft_r4_stage: WT outside the twiddle tables");
  end

`ifndef SYNTHESIS
  function automatic bit counts_in_range(logic [N2/4-1:0][W_LANE_COUNT-1:0] count);
    for (int l = 0; l < N2 / 4; l++) begin
      if (count[l] > W_LANE_COUNT'(LANE_CLIPS_R4)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A lane counts at most its own components
  a_count :
  assert property (@(posedge i_clk) i_enable[LAT_R4-1] |=> $isunknown(
      o_count
  ) || counts_in_range(
      o_count
  ));

  // The output word moves only with the last stage enable
  a_hold :
  assert property (@(posedge i_clk) !i_enable[LAT_R4-1] |=> $stable(o_data) && $stable(o_count));
`endif

endmodule
