// =============================================================================
// ib_watchdog.sv : cycle watchdog for testbenches
// =============================================================================

module ib_watchdog #(
  parameter int IDLE_CYCLES  = 10000,
  parameter int TOTAL_CYCLES = 1000000
) (
  input logic i_clk,
  input logic i_progress
);

  int unsigned idle_count = 0;
  int unsigned total_count = 0;

  always @(posedge i_clk) begin
    total_count <= total_count + 1;
    idle_count  <= i_progress ? 0 : idle_count + 1;

    if (IDLE_CYCLES > 0 && idle_count >= IDLE_CYCLES) begin
      $fatal(1, "watchdog: no progress for %0d cycles", IDLE_CYCLES);
    end
    if (TOTAL_CYCLES > 0 && total_count >= TOTAL_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles in total", TOTAL_CYCLES);
    end
  end

endmodule
