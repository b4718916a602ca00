// =============================================================================
// ib_osc.sv : overlap-save commutator
// =============================================================================

module ib_osc
  import ib_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic                   i_valid,
  input cd_t  [NPOL-1:0][P-1:0] i_data,
  input logic                   i_bank,
  input logic                   i_epoch,

  output logic                    o_valid,
  output cd_t   [NPOL-1:0][N-1:0] o_data,
  output side_t                   o_side
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int LATENCY = 1;

  if (LATENCY > LAT_OSC) begin : g_latency_check
    $error("ib_osc latency exceeds its budget");
  end

  // ---------------------------------------------------------------------------
  // History of the previous valid word
  // ---------------------------------------------------------------------------
  cd_t [NPOL-1:0][P-1:0] history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int t = 0; t < P; t++) begin
          history_r[pol][t] <= '0;
        end
      end
    end else if (i_valid) begin
      history_r <= i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Block in FFT input order
  // ---------------------------------------------------------------------------
  cd_t [NPOL-1:0][N-1:0] block;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    for (genvar port = 0; port < N; port++) begin : g_port
      localparam int TIME = pfa_in_index(port, N, N7);

      if (TIME < P) begin : g_previous
        assign block[pol][port] = history_r[pol][TIME];
      end else begin : g_current
        assign block[pol][port] = i_data[pol][TIME-P];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  logic                    valid_r;
  cd_t   [NPOL-1:0][N-1:0] data_r;
  side_t                   side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      side_r  <= '0;
    end else begin
      valid_r <= i_valid;
      if (i_valid) begin
        side_r.bank  <= i_bank;
        side_r.epoch <= i_epoch;
      end
    end
  end

  // Data loads on valid words only and needs no reset
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      data_r <= block;
    end
  end

  assign o_valid = valid_r;
  assign o_data  = data_r;
  assign o_side  = side_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  // Input map is a permutation of the block
  function automatic bit map_is_permutation();
    bit [N-1:0] hit;
    hit = '0;
    for (int port = 0; port < N; port++) begin
      hit[pfa_in_index(port, N, N7)] = 1'b1;
      if (pfa_in_port(pfa_in_index(port, N, N7), N, N7) != port) return 1'b0;
    end
    return &hit;
  endfunction

  if (!map_is_permutation()) begin : g_map_check
    $error("FFT input map is not a permutation of the block");
  end

  // Reference copies for the checks
  logic                  started_r;
  cd_t [NPOL-1:0][P-1:0] last_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else if (o_valid) begin
      started_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      last_word_r <= i_data;
    end
  end

  // Block halves in time order, read back through the inverse map
  cd_t [NPOL-1:0][P-1:0] out_previous;
  cd_t [NPOL-1:0][P-1:0] out_current;
  cd_t [NPOL-1:0][P-1:0] prior_current_r;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_check_pol
    for (genvar t = 0; t < P; t++) begin : g_check_time
      assign out_previous[pol][t] = o_data[pol][pfa_in_port(t, N, N7)];
      assign out_current[pol][t]  = o_data[pol][pfa_in_port(t + P, N, N7)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_valid) begin
      prior_current_r <= out_current;
    end
  end

  // Valid and side travel
  // Checks look forward from a sampled reset level, so no register is judged
  // before the first reset edge has set it.
  a_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n |=> (o_valid == $past(i_valid)));

  a_side: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_valid |=> (o_side == {$past(i_bank), $past(i_epoch)}));

  // Each sample lands once in the current half, then once in the next previous half
  a_current_half: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (out_current == last_word_r));

  a_previous_half: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && started_r |-> (out_previous == prior_current_r));

  // First block after reset sees a zero history
  a_zero_history: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !started_r |-> !(|out_previous));

  a_history_reset: assert property (@(posedge i_clk)
    !i_rst_n |=> !(|history_r));
`endif
  // verilog_format: on

endmodule
