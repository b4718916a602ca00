// =============================================================================
// tb_demap_snr.sv : SNR estimate and LLR scale against the model and channel
// =============================================================================

module tb_demap_snr;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int LATENCY  = 5;
  localparam int MAX_CYC  = 1024;
  localparam int MAX_WIN  = 64;
  localparam int MAX_STEP = 8;
  localparam int W_DATA   = NPOL * S * 2 * W_SYM;
  localparam int W_LLRS   = NPOL * S * 4 * W_LLR;
  localparam int W_EXPECT = W_LLRS + 16;

  // ---------------------------------------------------------------------------
  // Stimulus and expected values
  // ---------------------------------------------------------------------------
  logic [31:0]         ctrl_mem   [MAX_CYC];
  logic [W_DATA-1:0]   data_mem   [MAX_CYC];
  logic [W_EXPECT-1:0] expect_mem [MAX_CYC];
  logic [31:0]         scale_mem  [MAX_CYC];
  logic [31:0]         snr_mem    [MAX_WIN];
  logic [63:0]         step_mem   [MAX_STEP];
  int                  n_cycles;
  int                  n_words;
  int                  n_expect;
  int                  n_windows;
  int                  n_steps;
  int                  tolerance;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic                            clk   = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            valid = 1'b0;
  csym_t    [NPOL-1:0][S-1:0]      data  = '0;
  side_t                           side  = '0;
  dm_cfg_t                         cfg   = '0;
  logic                            epoch = 1'b0;
  logic                            out_valid;
  llr_t     [NPOL-1:0][S-1:0][3:0] out_data;
  side_t                           out_side;
  satword_t                        out_sat;
  snr_sts_t                        out_snr;

  always #1.5625 clk = ~clk;

  ib_demap u_dut (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_valid (valid),
    .i_data  (data),
    .i_side  (side),
    .i_cfg   (cfg),
    .i_epoch (epoch),
    .o_valid (out_valid),
    .o_data  (out_data),
    .o_side  (out_side),
    .o_sat   (out_sat),
    .o_snr   (out_snr)
  );

  ib_watchdog #(
    .IDLE_CYCLES  (0),
    .TOTAL_CYCLES (MAX_CYC + 100)
  ) u_watchdog (
    .i_clk      (clk),
    .i_progress (1'b1)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int checks  = 0;
  int errors  = 0;
  int outputs = 0;
  int inputs  = 0;
  int windows = 0;
  int db_sum [MAX_WIN];

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%s", what);
    end
  endtask

  task automatic check_output();
    logic [W_EXPECT-1:0] expected;
    expected = expect_mem[outputs];
    check(out_data == W_LLRS'(expected), $sformatf("word %0d: LLRs differ", outputs));
    check(out_sat == expected[W_LLRS+:16],
          $sformatf("word %0d: clip count %0d, expected %0d", outputs, out_sat, expected[W_LLRS+:16]));
    outputs++;
  endtask

  // The scales of the word taken in the previous clock
  task automatic check_scale();
    check(out_snr.scale == scale_mem[inputs],
          $sformatf("word %0d: scales %h, expected %h", inputs, out_snr.scale, scale_mem[inputs]));
    inputs++;
  endtask

  task automatic check_window();
    if (windows < n_windows) begin
      check(out_snr.snr_db[0] == snr_mem[windows][15:0] && out_snr.snr_db[1] == snr_mem[windows][31:16],
            $sformatf("window %0d: %h %h, expected %h %h", windows, out_snr.snr_db[0], out_snr.snr_db[1],
                      snr_mem[windows][15:0], snr_mem[windows][31:16]));
      db_sum[windows] = int'($signed(out_snr.snr_db[0])) + int'($signed(out_snr.snr_db[1]));
    end
    windows++;
  endtask

  // Mean of both polarizations over the windows of each SNR step
  task automatic check_steps();
    for (int i = 0; i < n_steps; i++) begin
      int start;
      int count;
      int mean;
      int channel;
      start   = int'(step_mem[i][63:32]);
      count   = int'(step_mem[i][31:16]);
      channel = int'(step_mem[i][15:0]);
      mean    = 0;
      for (int w = start; w < start + count; w++) mean += db_sum[w];
      mean = mean / (2 * count);
      check((mean - channel <= tolerance) && (channel - mean <= tolerance),
            $sformatf("step %0d: mean estimate %0d/256 dB, channel %0d/256 dB", i, mean, channel));
      $display("channel %0d/256 dB: mean estimate %0d/256 dB over %0d windows", channel, mean, count);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Replay
  // ---------------------------------------------------------------------------
  string dir;
  int    fd;
  int    data_index;
  logic  took_word;

  initial begin
    if (!$value$plusargs("builddir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/sizes.txt"}, "r");
    if (fd == 0) $fatal(1, "sizes.txt missing");
    if ($fscanf(fd, "%d %d %d %d %d %d", n_cycles, n_words, n_expect, n_windows, n_steps, tolerance) != 6) begin
      $fatal(1, "sizes.txt unreadable");
    end
    $fclose(fd);
    if (n_cycles > MAX_CYC || n_windows > MAX_WIN || n_steps > MAX_STEP) $fatal(1, "schedule too long");
    $readmemh({dir, "/ctrl.hex"}, ctrl_mem);
    $readmemh({dir, "/data.hex"}, data_mem);
    $readmemh({dir, "/expect.hex"}, expect_mem);
    $readmemh({dir, "/scale.hex"}, scale_mem);
    $readmemh({dir, "/snr.hex"}, snr_mem);
    $readmemh({dir, "/steps.hex"}, step_mem);

    data_index = 0;
    took_word  = 1'b0;
    for (int cycle = 0; cycle <= n_cycles; cycle++) begin
      @(negedge clk);
      if (took_word) check_scale();
      if (rst_n && out_valid) check_output();
      if (rst_n && out_snr.valid) check_window();
      if (cycle < n_cycles) begin
        rst_n         = ctrl_mem[cycle][0];
        valid         = ctrl_mem[cycle][1];
        side.epoch    = ctrl_mem[cycle][2];
        side.bank     = 1'b0;
        epoch         = ctrl_mem[cycle][2];
        cfg           = '0;
        cfg.scale_ovr = ctrl_mem[cycle][3];
        cfg.scale     = ctrl_mem[cycle][31:16];
        took_word     = rst_n && valid;
        if (took_word) begin
          data = data_mem[data_index];
          data_index++;
        end else begin
          data = '0;
        end
      end else begin
        took_word = 1'b0;
      end
    end

    check(outputs == n_expect, $sformatf("%0d output words, expected %0d", outputs, n_expect));
    check(inputs == n_words, $sformatf("%0d input words, expected %0d", inputs, n_words));
    check(windows == n_windows, $sformatf("%0d windows, expected %0d", windows, n_windows));
    check_steps();
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks, %0d words, %0d windows)", checks, outputs, windows);
    end else begin
      $error("TEST FAILED (%0d of %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
