// =============================================================================
// tb_fft_body.svh : shared body of the FFT unit testbenches
// =============================================================================

// The including module declares CASES and the case lists CASE_N, CASE_WD,
// CASE_WT, CASE_INVERSE, CASE_RESET and ROUNDTRIP before this file.

localparam real CLK_PERIOD_NS = 3.125;

logic             clk = 1'b0;
logic             rst_n;
logic [CASES-1:0] done;
int               checks     [CASES];
int               errors     [CASES];

always #(CLK_PERIOD_NS / 2) clk = ~clk;

ib_watchdog #(
  .IDLE_CYCLES (0),
  .TOTAL_CYCLES(5000)
) u_watchdog (
  .i_clk     (clk),
  .i_progress(1'b0)
);

// ---------------------------------------------------------------------------
// Cases
// ---------------------------------------------------------------------------
for (genvar c = 0; c < CASES; c++) begin : g_case
  ib_fft_case #(
    .CASE     (c),
    .N        (CASE_N[c]),
    .WD       (CASE_WD[c]),
    .WT       (CASE_WT[c]),
    .INVERSE  (CASE_INVERSE[c]),
    .ROUNDTRIP(ROUNDTRIP),
    .RESET_AT (CASE_RESET[c])
  ) u_case (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .o_done  (done[c]),
    .o_checks(checks[c]),
    .o_errors(errors[c])
  );
end

// ---------------------------------------------------------------------------
// Sequence
// ---------------------------------------------------------------------------
initial begin
  int total_checks;
  int total_errors;
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  wait (&done);
  total_checks = 0;
  total_errors = 0;
  for (int c = 0; c < CASES; c++) begin
    total_checks += checks[c];
    total_errors += errors[c];
  end
  $display("%0d checks, %0d errors", total_checks, total_errors);
  if (total_errors == 0 && total_checks > 0) $display("TEST PASSED");
  else $error("TEST FAILED");
  $finish;
end
