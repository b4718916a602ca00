// =============================================================================
// tb_pkg_smoke.sv : build package helpers against Python vectors
// =============================================================================

module tb_pkg_smoke;

  import ib_pkg::*;

  localparam real CLK_PERIOD_NS = 3.125;

  logic  clk = 1'b0;
  logic  progress;
  string builddir;
  int    checks;
  int    errors;

  always #(CLK_PERIOD_NS / 2) clk = ~clk;

  ib_watchdog #(
    .IDLE_CYCLES (100),
    .TOTAL_CYCLES(100000)
  ) u_watchdog (
    .i_clk     (clk),
    .i_progress(progress)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic int open_vectors(string name);
    int fd;
    fd = $fopen({builddir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", builddir, name);
    return fd;
  endfunction

  task automatic expect_equal(string what, wide_t got, wide_t want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got %0d, expected %0d", what, got, want);
    end
  endtask

  task automatic check_maps();
    int fd;
    int n;
    int n7;
    int port;
    int index;
    int inverse;
    fd = open_vectors("maps.txt");
    while ($fscanf(
        fd, "%d %d %d %d %d", n, n7, port, index, inverse
    ) == 5) begin
      expect_equal($sformatf("pfa_in_index(%0d, %0d, %0d)", port, n, n7), wide_t'(pfa_in_index(
                   port, n, n7)), wide_t'(index));
      expect_equal($sformatf("pfa_in_port(%0d, %0d, %0d)", port, n, n7), wide_t'(pfa_in_port(
                   port, n, n7)), wide_t'(inverse));
      @(posedge clk);
    end
    $fclose(fd);
  endtask

  task automatic check_digit_rev();
    int fd;
    int m;
    int k;
    int want;
    fd = open_vectors("digit_rev.txt");
    while ($fscanf(
        fd, "%d %d %d", m, k, want
    ) == 3) begin
      expect_equal($sformatf("digit_rev4(%0d, %0d)", k, m), wide_t'(digit_rev4(k, m)),
                   wide_t'(want));
      @(posedge clk);
    end
    $fclose(fd);
  endtask

  task automatic check_round_sat();
    int          fd;
    logic [63:0] x;
    int          k;
    int          w;
    logic [63:0] rounded;
    logic [63:0] clipped;
    int          hit;
    fd = open_vectors("round_sat.txt");
    while ($fscanf(
        fd, "%h %d %d %h %h %d", x, k, w, rounded, clipped, hit
    ) == 6) begin
      expect_equal($sformatf("round_shift(%0d, %0d)", $signed(x), k), round_shift(wide_t'(x), k),
                   wide_t'(rounded));
      expect_equal($sformatf("saturate(%0d, %0d)", $signed(x), w), saturate(wide_t'(x), w),
                   wide_t'(clipped));
      expect_equal($sformatf("sat_hit(%0d, %0d)", $signed(x), w), wide_t'(sat_hit(wide_t'(x), w)),
                   wide_t'(hit));
      @(posedge clk);
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  assign progress = 1'b1;

  initial begin
    checks = 0;
    errors = 0;
    if (!$value$plusargs("builddir=%s", builddir)) $fatal(1, "no +builddir given");
    if (!build_ok()) $fatal(1, "build parameters out of range");

    check_maps();
    check_digit_rev();
    check_round_sat();

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
