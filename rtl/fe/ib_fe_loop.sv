// =============================================================================
// ib_fe_loop.sv : front-end loop state and smoothing update
// =============================================================================

module ib_fe_loop #(
  parameter int WIDTH     = 32,
  parameter int START     = 0,
  parameter int READ_HIGH = WIDTH - 1,
  parameter int READ_LOW  = 0
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic signed [         WIDTH-1:0] i_reset_value,
  input  logic                             i_advance,
  input  logic                             i_reload,
  input  logic signed [         WIDTH-1:0] i_init,
  input  logic                             i_freeze,
  input  logic                             i_preset,
  input  logic        [               3:0] i_mu,
  input  logic signed [         WIDTH-1:0] i_estimate,
  output logic        [READ_HIGH:READ_LOW] o_read,
  output logic        [              15:0] o_status
);

  localparam int W_COUNT = $clog2(START + 2);
  localparam int W_SUM = WIDTH + 2;

  logic        [W_COUNT-1:0] count_r;
  logic        [W_COUNT-1:0] count_nxt;
  logic                      first_r;
  logic                      first_nxt;
  logic signed [  WIDTH-1:0] state_r;
  logic signed [  WIDTH-1:0] state_nxt;
  logic                      apply;
  logic        [        3:0] shift;
  logic signed [  W_SUM-1:0] update;
  logic signed [  WIDTH-1:0] read;

  // ---------------------------------------------------------------------------
  // Value for the current word
  // ---------------------------------------------------------------------------
  assign read     = i_reload ? i_init : state_r;
  assign o_read   = read[READ_HIGH:READ_LOW];
  assign o_status = state_r[READ_HIGH-:16];

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  assign apply    = i_advance && (count_r == W_COUNT'(START)) && !i_freeze;
  assign shift    = (first_r && !i_preset) ? 4'd0 : i_mu;
  assign update   = W_SUM'(read) - W_SUM'(read >>> shift) + W_SUM'(i_estimate >>> shift);

  always_comb begin
    state_nxt = state_r;
    count_nxt = count_r;
    first_nxt = first_r;
    if (i_advance) begin
      state_nxt = apply ? WIDTH'(update) : read;
      if (count_r != W_COUNT'(START)) count_nxt = count_r + 1'b1;
      if (apply) first_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= i_reset_value;
      count_r <= '0;
      first_r <= 1'b1;
    end else begin
      state_r <= state_nxt;
      count_r <= count_nxt;
      first_r <= first_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The update is a weighted mean of two in-range values
  a_update_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   apply |-> (update == W_SUM'(WIDTH'(update))));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= W_COUNT'(START));

  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(state_r));
`endif

endmodule
