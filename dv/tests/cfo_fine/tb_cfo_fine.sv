// =============================================================================
// tb_cfo_fine.sv : frequency loop closed through the phase search
// =============================================================================

module tb_cfo_fine;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam int MAX_WORDS = 8192;
  localparam int MAX_CHECK = 32;
  localparam int W_DATA = NPOL * S * 2 * W_SYM;
  localparam int BAUD_MHZ = 60000;

  // ---------------------------------------------------------------------------
  // Clock and units
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;

  always #1.5625 clk = ~clk;

  logic                                     rst_n = 1'b0;
  logic                                     valid = 1'b0;
  csym_t                  [NPOL-1:0][S-1:0] data = '0;
  side_t                                    side = '0;
  cfo_cfg_t                                 cfo_cfg = '0;
  cpr_cfg_t                                 cpr_cfg = '0;
  logic                                     cma_met = 1'b0;
  acq_ctl_t                                 acq = '0;

  logic                                     cfo_valid;
  csym_t                  [NPOL-1:0][S-1:0] cfo_data;
  side_t                                    cfo_side;
  satword_t                                 cfo_sat;
  cfo_sts_t                                 cfo_sts;
  logic                                     cpr_valid;
  csym_t                  [NPOL-1:0][S-1:0] cpr_data;
  side_t                                    cpr_side;
  satword_t                                 cpr_sat;
  cpr_sts_t                                 cpr_sts;
  ib_cpr_pkg::cpr_phase_t                   cpr_phase;

  ib_cfo u_cfo (
    .i_clk     (clk),
    .i_rst_n   (1'b1),
    .i_dp_rst_n(rst_n),
    .i_valid   (valid),
    .i_data    (data),
    .i_side    (side),
    .i_cfg     (cfo_cfg),
    .i_epoch   (1'b0),
    .i_cma_met (cma_met),
    .i_singular(1'b0),
    .i_acq     (acq),
    .i_phase   (cpr_phase),
    .o_valid   (cfo_valid),
    .o_data    (cfo_data),
    .o_side    (cfo_side),
    .o_sat     (cfo_sat),
    .o_sts     (cfo_sts)
  );

  ib_cpr u_cpr (
    .i_clk     (clk),
    .i_rst_n   (1'b1),
    .i_dp_rst_n(rst_n),
    .i_valid   (cfo_valid),
    .i_data    (cfo_data),
    .i_side    (cfo_side),
    .i_cfg     (cpr_cfg),
    .i_epoch   (1'b0),
    .o_valid   (cpr_valid),
    .o_data    (cpr_data),
    .o_side    (cpr_side),
    .o_sat     (cpr_sat),
    .o_sts     (cpr_sts),
    .o_phase   (cpr_phase)
  );

  ib_watchdog #(
    .IDLE_CYCLES (200),
    .TOTAL_CYCLES(2 * MAX_WORDS)
  ) u_watchdog (
    .i_clk     (clk),
    .i_progress(cfo_valid)
  );

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------
  // Check rows: word, model frequency, channel offset and tolerance, each 32 bits
  string               builddir;
  logic   [W_DATA-1:0] data_mem    [MAX_WORDS];
  logic   [     127:0] check_mem   [MAX_CHECK];
  int                  n_words;
  int                  n_check;
  int                  cma_word;
  int                  avg;
  int                  gain;
  int                  fine;
  int                  commit_word;
  longint              commit_freq;

  task automatic read_script();
    int fd;
    if (!$value$plusargs("builddir=%s", builddir)) begin
      $fatal(1, "tb_cfo_fine: no +builddir");
    end
    fd = $fopen({builddir, "/sizes.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "tb_cfo_fine: no sizes.txt");
    end
    void'($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d",
        n_words,
        n_check,
        cma_word,
        avg,
        gain,
        fine,
        commit_word,
        commit_freq
    ));
    $fclose(fd);
    if (n_words > MAX_WORDS || n_check > MAX_CHECK || n_check == 0) begin
      $fatal(1, "tb_cfo_fine: script sizes out of range");
    end
    $readmemh({builddir, "/data.hex"}, data_mem);
    $readmemh({builddir, "/check.hex"}, check_mem);
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  int next_check = 0;

  function automatic int khz(logic signed [31:0] turns);
    return int'(real'(turns) / 4294967296.0 * real'(BAUD_MHZ) * 1000.0);
  endfunction

  // Frequency that word w used, read in the clock after it entered
  task automatic check_word(int w);
    logic signed [31:0] to_model;
    logic signed [31:0] to_channel;
    logic signed [31:0] tolerance;
    if (next_check < n_check && check_mem[next_check][127:96] == w) begin
      to_model   = cfo_sts.freq - check_mem[next_check][95:64];
      to_channel = cfo_sts.freq - check_mem[next_check][63:32];
      tolerance  = check_mem[next_check][31:0];
      checks++;
      $display("tb_cfo_fine: word %0d: %0d kHz off the channel, %0d kHz off the model, %s %0d kHz",
               w, khz(to_channel), khz(to_model), "tolerance", khz(tolerance));
      if ((to_model > tolerance) || (-to_model > tolerance)) begin
        errors++;
        $error("tb_cfo_fine: word %0d: %0d kHz off the model, tolerance %0d kHz", w, khz(to_model),
               khz(tolerance));
      end
      next_check++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    read_script();
    cfo_cfg.avg      = 4'(avg);
    cfo_cfg.gain     = 4'(gain);
    cfo_cfg.fine     = 4'(fine);
    cpr_cfg.slip_thr = 8'd16;
    acq.run          = 1'b1;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int w = 0; w < n_words; w++) begin
      // Commit of PRESET and CFO_FREQ, which leaves the NCO to the loop
      if (w == commit_word) begin
        cfo_cfg.preset <= 1'b1;
        cfo_cfg.freq   <= 32'(commit_freq);
        side.epoch     <= 1'b1;
      end
      valid       <= 1'b1;
      data        <= data_mem[w];
      cma_met     <= (w == cma_word);
      acq.cfo_run <= (w > cma_word);
      @(posedge clk);
      valid   <= 1'b0;
      cma_met <= 1'b0;
      #0.1;
      check_word(w);
    end

    repeat (60) @(posedge clk);
    if (next_check != n_check) begin
      errors++;
      $error("tb_cfo_fine: %0d of %0d checks ran", next_check, n_check);
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
