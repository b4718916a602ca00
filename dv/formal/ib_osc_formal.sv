// =============================================================================
// ib_osc_formal.sv : proof wrapper of the overlap-save commutator
// =============================================================================

module ib_osc_formal
  import ib_pkg::*;
(
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_valid,
  input cd_t  [NPOL-1:0][P-1:0] i_data,
  input logic                   i_bank,
  input logic                   i_epoch
);

  logic                    o_valid;
  cd_t   [NPOL-1:0][N-1:0] o_data;
  side_t                   o_side;

  ib_osc u_dut (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_data (i_data),
    .i_bank (i_bank),
    .i_epoch(i_epoch),
    .o_valid(o_valid),
    .o_data (o_data),
    .o_side (o_side)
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
  // Reference block in time order
  // ---------------------------------------------------------------------------
  // Time index t of the block is the previous word for t < P and the current
  // word above it (commutator datasheet, section 2.1).
  cd_t   [NPOL-1:0][P-1:0] previous_r;
  cd_t   [NPOL-1:0][P-1:0] current_r;
  logic                    valid_r;
  side_t                   side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      previous_r <= '0;
      current_r  <= '0;
      valid_r    <= 1'b0;
    end else begin
      valid_r <= i_valid;
      if (i_valid) begin
        previous_r <= current_r;
        current_r  <= i_data;
        side_r     <= '{bank: i_bank, epoch: i_epoch};
      end
    end
  end

  // Output port p carries time index (N2 (p mod N7) + N7 floor(p / N7)) mod N
  // (section 2.2), written here from the formula and not from the package
  function automatic int port_time(int port);
    return ((N / N7) * (port % N7) + N7 * (port / N7)) % N;
  endfunction

  // Ports that carry each time index, counted at elaboration
  function automatic bit map_one_to_one();
    int hits[N];
    for (int t = 0; t < N; t++) hits[t] = 0;
    for (int port = 0; port < N; port++) hits[port_time(port)]++;
    for (int t = 0; t < N; t++) if (hits[t] != 1) return 1'b0;
    return 1'b1;
  endfunction

  localparam bit MAP_ONE_TO_ONE = map_one_to_one();

  logic [NPOL-1:0][N-1:0] port_ok;

  for (genvar pol = 0; pol < NPOL; pol++) begin : g_pol
    for (genvar port = 0; port < N; port++) begin : g_port
      localparam int TIME = port_time(port);

      if (TIME < P) begin : g_previous
        assign port_ok[pol][port] = o_data[pol][port] == previous_r[pol][TIME];
      end else begin : g_current
        assign port_ok[pol][port] = o_data[pol][port] == current_r[pol][TIME-P];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The history is named, so that k-induction needs no window longer than one
  // word. It holds the reference word before the block.
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      p_map_one_to_one : assert (MAP_ONE_TO_ONE);
      p_valid : assert (o_valid == valid_r);
      p_history : assert (u_dut.history_r == current_r);
      if (o_valid) begin
        p_block : assert (&port_ok);
        p_side : assert (o_side == side_r);
      end
    end
  end

endmodule
