// =============================================================================
// tb_osc_edges.sv : commutator blocks against the model
// =============================================================================

module tb_osc_edges;
  import ib_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    valid = 1'b0;
  logic                    bank = 1'b0;
  cd_t   [NPOL-1:0][P-1:0] data;
  logic                    o_valid;
  cd_t   [NPOL-1:0][N-1:0] o_data;
  side_t                   o_side;

  always #1 clk = ~clk;

  ib_osc u_dut (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_valid(valid),
    .i_data (data),
    .i_bank (bank),
    .i_epoch(1'b0),
    .o_valid(o_valid),
    .o_data (o_data),
    .o_side (o_side)
  );

  ib_watchdog #(
    .IDLE_CYCLES (1000),
    .TOTAL_CYCLES(100000)
  ) u_watchdog (
    .i_clk     (clk),
    .i_progress(valid)
  );

  string builddir;
  int    expect_fd;
  int    blocks = 0;
  int    checks = 0;
  int    errors = 0;

  function automatic int open_read(string name);
    int fd = $fopen({builddir, "/", name}, "r");
    if (fd == 0) $fatal(1, "tb_osc_edges: cannot open %s", name);
    return fd;
  endfunction

  // ---------------------------------------------------------------------------
  // Output blocks against the model, block for block
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && o_valid) begin
      int bank_expected;
      int re;
      int im;
      int bad = 0;
      if ($fscanf(expect_fd, "%d", bank_expected) != 1) begin
        errors++;
        $error("tb_osc_edges: block %0d has no model block", blocks);
      end else begin
        for (int pol = 0; pol < NPOL; pol++) begin
          for (int port = 0; port < N; port++) begin
            void'($fscanf(expect_fd, "%d %d", re, im));
            if (o_data[pol][port].re != WD'(re) || o_data[pol][port].im != WD'(im)) begin
              if (bad < 4)
                $display(
                    "  block %0d pol %0d port %0d: model %0d %0d, design %0d %0d",
                    blocks,
                    pol,
                    port,
                    re,
                    im,
                    o_data[pol][port].re,
                    o_data[pol][port].im
                );
              bad++;
            end
          end
        end
        checks += 2;
        if (bad != 0) begin
          errors++;
          $error("tb_osc_edges: block %0d differs from the model in %0d samples", blocks, bad);
        end
        if (o_side.bank != bank_expected[0]) begin
          errors++;
          $error("tb_osc_edges: block %0d bank %0d, model %0d", blocks, o_side.bank, bank_expected);
        end
      end
      blocks++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    int fd;
    int v;
    int b;
    int re;
    int im;
    int words = 0;
    int expected_blocks = 0;
    int dummy;

    if (!$value$plusargs("builddir=%s", builddir)) $fatal(1, "tb_osc_edges: +builddir missing");
    expect_fd = open_read("expect.txt");
    fd        = open_read("in.txt");
    data      = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    while ($fscanf(
        fd, "%d %d", v, b
    ) == 2) begin
      cd_t [NPOL-1:0][P-1:0] word;
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int k = 0; k < P; k++) begin
          void'($fscanf(fd, "%d %d", re, im));
          word[pol][k].re = WD'(re);
          word[pol][k].im = WD'(im);
        end
      end
      valid <= v[0];
      bank  <= b[0];
      data  <= word;
      words += v;
      @(posedge clk);
    end
    valid <= 1'b0;
    repeat (4) @(posedge clk);
    $fclose(fd);

    // Every model block came out
    checks++;
    if ($fscanf(expect_fd, "%d", dummy) == 1 || blocks != words) begin
      errors++;
      $error("tb_osc_edges: %0d blocks out for %0d words, or model blocks left over", blocks,
             words);
    end
    $fclose(expect_fd);
    $display("tb_osc_edges: N = %0d, %0d blocks compared", N, blocks);
    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
