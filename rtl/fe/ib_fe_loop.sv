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
  input  logic                             i_preset_next,
  input  logic        [               3:0] i_mu_next,
  input  logic signed [         WIDTH-1:0] i_estimate,
  output logic        [READ_HIGH:READ_LOW] o_read,
  output logic        [              15:0] o_status
);

  localparam int W_COUNT = $clog2(START + 2);
  localparam int W_SUM = WIDTH + 2;
  localparam int GEAR_MAX = 15;
  localparam int W_UPDATES = GEAR_MAX + 1;

  logic        [  W_COUNT-1:0] count_r;
  logic        [  W_COUNT-1:0] count_nxt;
  logic        [W_UPDATES-1:0] updates_r;
  logic        [W_UPDATES-1:0] updates_nxt;
  logic        [          3:0] gear_r;
  logic        [          3:0] gear_nxt;
  logic                        gear_edge;
  logic signed [    WIDTH-1:0] state_r;
  logic signed [    WIDTH-1:0] state_nxt;
  logic                        apply;
  logic        [          3:0] shift_r;
  logic        [          3:0] shift_nxt;
  logic signed [    W_SUM-1:0] update;
  logic signed [    WIDTH-1:0] read;

  // ---------------------------------------------------------------------------
  // Value for the current word
  // ---------------------------------------------------------------------------
  assign read      = i_reload ? i_init : state_r;
  assign o_read    = read[READ_HIGH:READ_LOW];
  assign o_status  = state_r[READ_HIGH-:16];

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  assign apply     = i_advance && (count_r == W_COUNT'(START)) && !i_freeze;
  assign update    = W_SUM'(read) - W_SUM'(read >>> shift_r) + W_SUM'(i_estimate >>> shift_r);

  // Gear shift
  // updates_r holds k + 1 for k applied updates, and gear_r its leading one.
  // Both stop counting at the last gear.
  assign gear_edge = (updates_r == ((W_UPDATES'(2) << gear_r) - 1'b1));

  always_comb begin
    updates_nxt = updates_r;
    gear_nxt    = gear_r;
    if (apply && gear_r != 4'(GEAR_MAX)) begin
      updates_nxt = updates_r + 1'b1;
      if (gear_edge) gear_nxt = gear_r + 1'b1;
    end
  end

  // The shift is registered from the settings of the next word, which keeps
  // the gear comparison out of the update path. shift_r always equals
  // min(i_mu, gear_r), or i_mu with i_preset set.
  assign shift_nxt = (!i_preset_next && gear_nxt < i_mu_next) ? gear_nxt : i_mu_next;

  // State and word count
  always_comb begin
    state_nxt = state_r;
    count_nxt = count_r;
    if (i_advance) begin
      state_nxt = apply ? WIDTH'(update) : read;
      if (count_r != W_COUNT'(START)) count_nxt = count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= i_reset_value;
      count_r   <= '0;
      updates_r <= W_UPDATES'(1);
      gear_r    <= '0;
      shift_r   <= i_preset_next ? i_mu_next : 4'd0;
    end else begin
      state_r   <= state_nxt;
      count_r   <= count_nxt;
      updates_r <= updates_nxt;
      gear_r    <= gear_nxt;
      shift_r   <= shift_nxt;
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

  // The gear is the leading one of k + 1
  a_gear_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (updates_r >> gear_r) == W_UPDATES'(1));

  a_shift_retimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   shift_r == ((!i_preset && gear_r < i_mu) ? gear_r : i_mu));

  a_gear_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !apply |=> $stable(
      updates_r
  ) && $stable(
      gear_r
  ));
`endif

endmodule
