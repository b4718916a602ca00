// =============================================================================
// ib_replay_harness.svh : clock, checks and script replay of unit tests
// =============================================================================

// The including testbench declares TB_NAME and MAX_CYCLES first, and the
// tasks read_script, check_cycle and check_totals that replay calls. The
// harness of the unit declares drive_cycle.

localparam real CLK_PERIOD_NS = 3.125;
localparam int ERROR_PRINTS = 20;

// -----------------------------------------------------------------------------
// Clock and watchdog
// -----------------------------------------------------------------------------
logic clk = 1'b0;

always #(CLK_PERIOD_NS / 2) clk = ~clk;

ib_watchdog #(
  .IDLE_CYCLES (0),
  .TOTAL_CYCLES(MAX_CYCLES + 100)
) u_watchdog (
  .i_clk     (clk),
  .i_progress(1'b1)
);

// -----------------------------------------------------------------------------
// Bookkeeping
// -----------------------------------------------------------------------------
string builddir = ".";
int    checks = 0;
int    errors = 0;
int    sizes              [$];
int    n_cycles = 0;
int    unnamed_errors = 0;
int    named_errors       [string];

// A failure outside a counted check
function automatic void fail(string what);
  errors++;
  unnamed_errors++;
  if (unnamed_errors <= ERROR_PRINTS) $error("%s: %s", TB_NAME, what);
endfunction

function automatic void check(bit ok, string what);
  checks++;
  if (!ok) fail(what);
endfunction

// A check with an id, whose failures print as CHECK-FAIL lines (Tests,
// section 3). The print limit is kept per id, so that the first failure of
// every id is in the log.
function automatic void check_id(bit ok, string id, string what);
  checks++;
  if (ok) return;
  errors++;
  if (!named_errors.exists(id)) named_errors[id] = 0;
  named_errors[id]++;
  if (named_errors[id] <= ERROR_PRINTS) $error("CHECK-FAIL %s: %s", id, what);
endfunction

// -----------------------------------------------------------------------------
// Script files
// -----------------------------------------------------------------------------
function automatic string path(string name);
  return {builddir, "/", name};
endfunction

function automatic int open_read(string name);
  int fd = $fopen(path(name), "r");
  if (fd == 0) $fatal(1, "%s: cannot open %s", TB_NAME, path(name));
  return fd;
endfunction

// One count per limit, the first being the length of the script in clocks.
// A limit of zero leaves its count unchecked.
task automatic read_sizes(string name, int limits[$]);
  int fd = open_read(name);
  int value;
  sizes = {};
  foreach (limits[i]) begin
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "%s: %s unreadable", TB_NAME, name);
    if (limits[i] > 0 && value > limits[i]) $fatal(1, "%s: %s: schedule too long", TB_NAME, name);
    sizes.push_back(value);
  end
  $fclose(fd);
  n_cycles = sizes[0];
endtask

// -----------------------------------------------------------------------------
// Replay and result
// -----------------------------------------------------------------------------
// The outputs are checked at each falling edge, before the inputs of the
// next clock are driven
task automatic replay();
  void'($value$plusargs("builddir=%s", builddir));
  read_script();
  for (int cycle = 0; cycle <= n_cycles; cycle++) begin
    @(negedge clk);
    check_cycle(cycle);
    if (cycle < n_cycles) drive_cycle(cycle);
  end
  check_totals();
  report_result();
  $finish;
endtask

// The test passes only if some check ran and none failed
function automatic void report_result();
  $display("%s: %0d checks, %0d errors", TB_NAME, checks, errors);
  if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
  else $error("TEST FAILED (%0d of %0d checks)", errors, checks);
endfunction
