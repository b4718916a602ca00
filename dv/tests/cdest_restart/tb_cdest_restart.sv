// =============================================================================
// tb_cdest_restart.sv : generator across estimates, resets and restarts
// =============================================================================

module tb_cdest_restart;

  timeunit 1ns; timeprecision 1ps;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  // ---------------------------------------------------------------------------
  // Episodes
  // ---------------------------------------------------------------------------
  localparam int KIND_CHAIN = 0;
  localparam int KIND_RESET = 1;
  localparam int KIND_DP_RESET = 2;
  localparam int KIND_INTERRUPT = 3;
  localparam int KIND_SCAN = 4;

  localparam int SCAN_LOAD = 0;
  localparam int SCAN_HOST_FIRST = 1;
  localparam int SCAN_HOST_OWNER = 2;
  localparam int SCAN_DP_AFTER_LOAD = 3;
  localparam int SCAN_DP_WAITING = 4;

  localparam int PARAMS = 6;
  localparam int MAX_RECORDS = 8;
  localparam int MAX_CYCLES = 1 << 16;
  localparam int PRE_CLOCKS = 3;
  localparam int WRITE_CLOCKS = 2 * N / G_COEF;
  localparam int PASS_CLOCKS = N / G_COEF;
  localparam int MAX_MESSAGES = 40;

  logic                            clk = 1'b0;
  logic                            rst_n;
  logic                            dp_rst_n;
  cd_cfg_t                         cfg;
  logic                            start;
  logic                            scan_start;
  logic                            bank;
  logic                            swap_pending;
  logic                            spec_valid;
  cd_t         [  NPOL-1:0][N-1:0] spec;
  coef_wr_t    [G_COEF-1:0]        wr;
  cd_sts_t                         sts;
  logic signed [      15:0]        scan_disp;

  always #1.5625 clk = ~clk;

  ib_cdest u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_cfg         (cfg),
    .i_start       (start),
    .i_bank        (bank),
    .o_wr          (wr),
    .o_sts         (sts),
    .i_dp_rst_n    (dp_rst_n),
    .i_scan_start  (scan_start),
    .i_swap_pending(swap_pending),
    .i_spec_valid  (spec_valid),
    .i_spec        (spec),
    .o_scan_disp   (scan_disp)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int checks = 0;
  int errors = 0;
  int episode = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= MAX_MESSAGES) $error("episode %0d: %s", episode, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  // Every clock is logged by its number, so that the episodes can check
  // ranges of clocks once they have run.
  int                   cycle = 0;
  logic                 tag = 1'b0;
  logic                 armed = 1'b0;
  logic                 accepted = 1'b0;
  logic                 accepted_tag = 1'b0;
  int                   accepted_cycle = 0;
  int                   span = 0;

  bit                   log_busy            [MAX_CYCLES];
  bit                   log_swap            [MAX_CYCLES];
  bit                   log_done            [MAX_CYCLES];
  bit                   log_clamp           [MAX_CYCLES];
  bit                   log_scan_busy       [MAX_CYCLES];
  bit                   log_scan_done       [MAX_CYCLES];
  int                   log_writes          [MAX_CYCLES];
  int                   log_used            [MAX_CYCLES];
  int                   log_scan_disp       [MAX_CYCLES];
  longint               log_tone            [MAX_CYCLES];

  logic signed [WF-1:0] got_re              [         2] [N];
  logic signed [WF-1:0] got_im              [         2] [N];
  int                   hits                [         2] [N];
  logic                 progress;

  always @(posedge clk) begin
    int writes;
    if (cycle >= MAX_CYCLES) $fatal(1, "more than %0d clocks", MAX_CYCLES);
    writes = 0;
    for (int i = 0; i < G_COEF; i++) begin
      if (armed && wr[i].valid) begin
        int j;
        writes++;
        j = cycle - (accepted_cycle + span - WRITE_CLOCKS);
        check(accepted, $sformatf("clock %0d: write with no generation running", cycle));
        check(j >= 0 && j < WRITE_CLOCKS, $sformatf(
              "clock %0d: write %0d clocks into the write-out of the start in clock %0d",
              cycle,
              j,
              accepted_cycle
              ));
        check(wr[i].bank == !accepted_tag, $sformatf(
              "clock %0d: write to bank %0d, tag at the start %0d", cycle, wr[i].bank, accepted_tag
              ));
        if (j >= 0 && j < WRITE_CLOCKS) begin
          check(
              int'(wr[i].pol) == j / PASS_CLOCKS && int'(wr[i].index) == G_COEF * (j % PASS_CLOCKS) + i,
              $sformatf(
              "clock %0d lane %0d: pol %0d bin %0d, expected pol %0d bin %0d",
              cycle,
              i,
              wr[i].pol,
              wr[i].index,
              j / PASS_CLOCKS,
              G_COEF * (j % PASS_CLOCKS) + i
              ));
        end
        if (int'(wr[i].index) < N) begin
          got_re[wr[i].pol][wr[i].index] = wr[i].re;
          got_im[wr[i].pol][wr[i].index] = wr[i].im;
          hits[wr[i].pol][wr[i].index]++;
        end
      end
    end
    log_busy[cycle]      = sts.gen_busy;
    log_swap[cycle]      = sts.swap_req;
    log_done[cycle]      = sts.gen_done;
    log_clamp[cycle]     = sts.clamp;
    log_scan_busy[cycle] = sts.scan_busy;
    log_scan_done[cycle] = sts.scan_done;
    log_writes[cycle]    = writes;
    log_used[cycle]      = int'(sts.disp_used);
    log_scan_disp[cycle] = int'(scan_disp);
    log_tone[cycle]      = longint'(sts.tone);

    // register side toggles the tag with the request
    if (rst_n && sts.swap_req) tag <= !tag;
    cycle <= cycle + 1;
  end

  assign progress = sts.gen_busy || sts.scan_busy || start || scan_start || !rst_n;

  ib_watchdog #(
    .IDLE_CYCLES (2000),
    .TOTAL_CYCLES(MAX_CYCLES)
  ) u_watchdog (
    .i_clk     (clk),
    .i_progress(progress)
  );

  // ---------------------------------------------------------------------------
  // Episode data
  // ---------------------------------------------------------------------------
  int     kind;
  int     n_records;
  int     param         [     PARAMS];
  int     record_disp   [MAX_RECORDS];
  int     record_window [MAX_RECORDS];
  int     record_used   [MAX_RECORDS];
  int     record_clamped[MAX_RECORDS];
  int     record_re     [MAX_RECORDS] [N];
  int     record_im     [MAX_RECORDS] [N];
  int     lead          [MAX_RECORDS];
  int     scan_base;
  int     scan_step;
  int     scan_count;
  int     scan_blocks;
  int     scan_result;
  int     scan_winner;
  int     scan_over;
  longint scan_tone;
  int     block_re      [          2] [N];
  int     block_im      [          2] [N];

  task automatic read_episode(input int fd);
    if ($fscanf(fd, "%d %d", kind, n_records) != 2) $fatal(1, "bad episode %0d", episode);
    if (n_records > MAX_RECORDS) $fatal(1, "episode %0d: %0d records", episode, n_records);
    for (int i = 0; i < PARAMS; i++) begin
      if ($fscanf(fd, "%d", param[i]) != 1) $fatal(1, "bad parameters of episode %0d", episode);
    end
    if (kind == KIND_CHAIN) begin
      for (int k = 0; k < n_records - 1; k++) begin
        if ($fscanf(fd, "%d", lead[k]) != 1) $fatal(1, "bad leads of episode %0d", episode);
      end
    end
    if (kind == KIND_SCAN) begin
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d",
              scan_base,
              scan_step,
              scan_count,
              scan_blocks,
              scan_result,
              scan_winner,
              scan_over,
              scan_tone
          ) != 8)
        $fatal(1, "bad scan line of episode %0d", episode);
      for (int pol = 0; pol < 2; pol++) begin
        for (int k = 0; k < N; k++) begin
          if ($fscanf(fd, "%d %d", block_re[pol][k], block_im[pol][k]) != 2)
            $fatal(1, "bad block of episode %0d", episode);
        end
      end
    end
    for (int r = 0; r < n_records; r++) begin
      if ($fscanf(
              fd, "%d %d %d %d", record_disp[r], record_window[r], record_used[r], record_clamped[r]
          ) != 4)
        $fatal(1, "bad record %0d of episode %0d", r, episode);
      for (int k = 0; k < N; k++) begin
        if ($fscanf(fd, "%d %d", record_re[r][k], record_im[r][k]) != 2)
          $fatal(1, "bad bank line %0d of record %0d, episode %0d", k, r, episode);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus steps
  // ---------------------------------------------------------------------------
  int base = 0;

  task automatic scramble();
    cfg         = cd_cfg_t'({$urandom(), $urandom(), $urandom()});
    cfg.src_gen = 1'b1;
  endtask

  task automatic settings(input int disp, input int window);
    scramble();
    cfg.disp   = 16'(disp);
    cfg.window = window[0];
  endtask

  // Called in the clock in which the start is to be accepted, after the
  // inputs of that clock are set
  task automatic accept();
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < N; k++) hits[p][k] = 0;
    end
    accepted_cycle = cycle;
    accepted_tag   = bank;
    accepted       = 1'b1;
  endtask

  task automatic compare_bank(input int r, input string what);
    int bad;
    bad = 0;
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < N; k++) begin
        if (hits[p][k] != 1 || int'(got_re[p][k]) != record_re[r][k] || int'(got_im[p][k]) != record_im[r][k]) begin
          if (bad < 3 && errors < MAX_MESSAGES)
            $display(
                "episode %0d %s pol %0d bin %0d: got %0d %0d (%0d writes), expected %0d %0d",
                episode,
                what,
                p,
                k,
                got_re[p][k],
                got_im[p][k],
                hits[p][k],
                record_re[r][k],
                record_im[r][k]
            );
          bad++;
        end
      end
    end
    check(bad == 0, $sformatf(
          "%s (disp %0d, window %0d): %0d bank entries differ",
          what,
          record_disp[r],
          record_window[r],
          bad
          ));
  endtask

  // Writes of a generation stopped after clock stop, against the expected bank
  task automatic compare_partial(input int r, input int a, input int stop);
    int bad;
    int total;
    int expected;
    bad      = 0;
    total    = 0;
    expected = 0;
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < N; k++) begin
        total += hits[p][k];
        if (hits[p][k] > 1) bad++;
        else if (hits[p][k] == 1 && (int'(got_re[p][k]) != record_re[r][k] || int'(got_im[p][k]) != record_im[r][k]))
          bad++;
      end
    end
    for (int c = a + 1; c <= stop; c++) expected += log_writes[base+c];
    check(bad == 0, $sformatf("%0d entries written before the reset differ from the model", bad));
    check(total == expected, $sformatf("%0d entries held, %0d writes logged", total, expected));
  endtask

  // ---------------------------------------------------------------------------
  // Log checks, clocks relative to the episode
  // ---------------------------------------------------------------------------
  function automatic int write_clock(input int a, input int c);
    return (c >= a + span - WRITE_CLOCKS && c < a + span) ? G_COEF : 0;
  endfunction

  task automatic check_generation(input int r, input int a, input int next, input bit own_clamp,
                                  input string what);
    int bad_busy;
    int bad_swap;
    int bad_writes;
    int bad_clamp;
    int bad_used;
    bad_busy   = 0;
    bad_swap   = 0;
    bad_writes = 0;
    bad_clamp  = 0;
    bad_used   = 0;
    for (int c = a + 1; c <= a + span; c++) begin
      if (!log_busy[base+c]) bad_busy++;
      if (log_swap[base+c] != (c == a + span) || log_done[base+c] != (c == a + span)) bad_swap++;
      if (log_writes[base+c] != write_clock(a, c)) bad_writes++;
      if (own_clamp && log_clamp[base+c] != (c == a + 2 && record_clamped[r] != 0)) bad_clamp++;
    end
    for (int c = a + 1; c <= next; c++) begin
      if (log_used[base+c] != record_used[r]) bad_used++;
    end
    check(bad_busy == 0 && !log_busy[base+a+span+1], $sformatf(
          "%s: busy wrong in %0d of clocks %0d to %0d, or high in clock %0d",
          what,
          bad_busy,
          a + 1,
          a + span,
          a + span + 1
          ));
    check(bad_swap == 0, $sformatf(
          "%s: swap request or done not alone in clock %0d after the start in clock %0d",
          what,
          a + span,
          a
          ));
    check(bad_writes == 0, $sformatf(
          "%s: write count wrong in %0d clocks of the estimate", what, bad_writes));
    check(bad_clamp == 0, $sformatf(
          "%s: clamp pulses wrong in %0d clocks, expected %0d in clock %0d",
          what,
          bad_clamp,
          record_clamped[r],
          a + 2
          ));
    check(bad_used == 0, $sformatf(
          "%s: dispersion in use not %0d in %0d of clocks %0d to %0d",
          what,
          record_used[r],
          bad_used,
          a + 1,
          next
          ));
  endtask

  task automatic check_quiet(input int from, input int to, input string what);
    int bad;
    bad = 0;
    for (int c = from; c <= to; c++) begin
      if (log_busy[base+c] || log_swap[base+c] || log_done[base+c] || log_writes[base+c] != 0)
        bad++;
    end
    check(bad == 0, $sformatf(
          "%s: generator active in %0d of clocks %0d to %0d", what, bad, from, to));
  endtask

  function automatic int clamps(input int from, input int to);
    int count;
    count = 0;
    for (int c = from; c <= to; c++) count += int'(log_clamp[base+c]);
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Inputs of an idle clock
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    rst_n        = 1'b1;
    dp_rst_n     = 1'b1;
    start        = 1'b0;
    scan_start   = 1'b0;
    swap_pending = 1'b0;
    spec_valid   = 1'b0;
    bank         = tag;
  endtask

  // One more clock, so that the log holds the last clock of the episode
  task automatic settle();
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic present_block();
    spec_valid = 1'b1;
    for (int pol = 0; pol < 2; pol++) begin
      for (int k = 0; k < N; k++) begin
        spec[pol][k].re = WD'(block_re[pol][k]);
        spec[pol][k].im = WD'(block_im[pol][k]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Back-to-back estimates
  // ---------------------------------------------------------------------------
  task automatic run_chain();
    int accept_at[MAX_RECORDS];
    int horizon;
    bit hold;
    bit mix;
    hold         = param[0] != 0;
    mix          = param[1] != 0;
    accept_at[0] = 0;
    for (int k = 1; k < n_records; k++) accept_at[k] = accept_at[k-1] + span + 1 + lead[k-1];
    horizon = accept_at[n_records-1] + span + 6;

    for (int t = -PRE_CLOCKS; t <= horizon; t++) begin
      @(negedge clk);
      if (t == 0) base = cycle;
      idle_inputs();
      if (mix) scramble();
      if (hold) start = (t >= 0 && t <= accept_at[n_records-1]);
      for (int k = 0; k < n_records; k++) begin
        if (t == accept_at[k] + span + 1) compare_bank(k, $sformatf("estimate %0d", k));
      end
      for (int k = 0; k < n_records; k++) begin
        if (t == accept_at[k]) begin
          settings(record_disp[k], record_window[k]);
          start = 1'b1;
          accept();
        end
      end
    end
    settle();

    for (int k = 0; k < n_records; k++) begin
      check_generation(k, accept_at[k], (k + 1 < n_records) ? accept_at[k+1] : horizon, 1'b1,
                       $sformatf("estimate %0d", k));
    end
    check_quiet(accept_at[n_records-1] + span + 1, horizon, "after the last estimate");
  endtask

  // ---------------------------------------------------------------------------
  // Chip reset in an estimate, then a full estimate
  // ---------------------------------------------------------------------------
  task automatic run_reset();
    int stop;
    int length;
    int again;
    int horizon;
    int bad_busy;
    int bad_used;
    int bad_writes;
    stop    = param[0];
    length  = param[1];
    again   = stop + length + param[2];
    horizon = again + span + 4;

    for (int t = -PRE_CLOCKS; t <= horizon; t++) begin
      @(negedge clk);
      if (t == 0) base = cycle;
      idle_inputs();
      scramble();
      if (t == 0) begin
        settings(record_disp[0], record_window[0]);
        start = 1'b1;
        accept();
      end
      if (t >= stop && t < stop + length) begin
        rst_n = 1'b0;
        tag   = 1'b0;
        bank  = 1'b0;
      end
      if (t == stop + 1) begin
        compare_partial(0, 0, stop);
        accepted = 1'b0;
      end
      if (t == again) begin
        settings(record_disp[1], record_window[1]);
        start = 1'b1;
        accept();
      end
      if (t == again + span + 1) compare_bank(1, "estimate after the reset");
    end
    settle();

    // stopped estimate
    bad_busy   = 0;
    bad_writes = 0;
    for (int c = 1; c < stop; c++) begin
      if (!log_busy[base+c] || log_swap[base+c] || log_done[base+c]) bad_busy++;
      if (log_writes[base+c] != write_clock(0, c)) bad_writes++;
    end
    check(bad_busy == 0, $sformatf("busy, swap or done wrong before the reset in clock %0d", stop));
    check(bad_writes == 0, $sformatf("writes wrong before the reset in clock %0d", stop));
    check(log_writes[base+stop] == 0 || log_writes[base+stop] == write_clock(0, stop),
          "writes of the reset clock");
    check_quiet(stop + 1, again, "after the reset");
    bad_used = 0;
    for (int c = 1; c < stop; c++) begin
      if (log_used[base+c] != record_used[0]) bad_used++;
    end
    check(bad_used == 0, $sformatf(
          "dispersion in use wrong in %0d clocks before the reset", bad_used));
    bad_used = 0;
    for (int c = stop + 1; c <= again; c++) begin
      if (log_used[base+c] != 0) bad_used++;
    end
    check(bad_used == 0, $sformatf(
          "dispersion in use not cleared in %0d clocks after the reset", bad_used));
    check_generation(1, again, horizon, 1'b1, "estimate after the reset");
    check_quiet(again + span + 1, horizon, "after the estimate");
  endtask

  // ---------------------------------------------------------------------------
  // Datapath reset during an estimate
  // ---------------------------------------------------------------------------
  task automatic run_dp_reset();
    int horizon;
    horizon = span + 5;
    for (int t = -PRE_CLOCKS; t <= horizon; t++) begin
      @(negedge clk);
      if (t == 0) base = cycle;
      idle_inputs();
      scramble();
      dp_rst_n = !(t >= param[0] && t < param[0] + param[1]);
      if (t == 0) begin
        settings(record_disp[0], record_window[0]);
        start = 1'b1;
        accept();
      end
      if (t == span + 1) compare_bank(0, "estimate across the datapath reset");
    end
    settle();
    check_generation(0, 0, horizon, 1'b1, "estimate across the datapath reset");
    check_quiet(span + 1, horizon, "after the estimate");
  endtask

  // ---------------------------------------------------------------------------
  // Start with other settings during an estimate
  // ---------------------------------------------------------------------------
  task automatic run_interrupt();
    int horizon;
    int from;
    int to;
    from    = param[0];
    to      = param[0] + param[1] - 1;
    horizon = span + 8;
    for (int t = -PRE_CLOCKS; t <= horizon; t++) begin
      @(negedge clk);
      if (t == 0) base = cycle;
      idle_inputs();
      scramble();
      if (t == 0) begin
        settings(record_disp[0], record_window[0]);
        start = 1'b1;
        accept();
      end
      if (t >= from && t <= to) begin
        settings(param[2], param[3]);
        start = 1'b1;
      end
      if (t == span + 1) compare_bank(0, "estimate with a second start");
    end
    settle();
    check_generation(0, 0, horizon, 1'b1, "estimate with a second start");
    check_quiet(span + 1, horizon, "after the estimate with a second start");
  endtask

  // ---------------------------------------------------------------------------
  // Scan, then generation
  // ---------------------------------------------------------------------------
  task automatic run_scan();
    int mode;
    int load;
    int host_at;
    int horizon;
    int expected_clamps;
    int bad;
    mode    = param[0];
    host_at = -1;
    case (mode)
      SCAN_HOST_FIRST: begin
        host_at = scan_result;
        load    = scan_result + span + param[1] + 1;
      end
      SCAN_HOST_OWNER: begin
        host_at = scan_result + 3;
        load    = scan_result;
      end
      default: load = scan_result;
    endcase
    horizon = (mode == SCAN_DP_WAITING) ? scan_result + 20 + span + 5 :
        (mode == SCAN_HOST_OWNER) ? host_at + span + 6 : load + span + 6;

    for (int t = -PRE_CLOCKS; t <= horizon; t++) begin
      @(negedge clk);
      if (t == 0) base = cycle;
      idle_inputs();
      scramble();
      cfg.scan_base   = 16'(scan_base);
      cfg.scan_step   = 16'(scan_step);
      cfg.scan_count  = 8'(scan_count);
      cfg.scan_blocks = 8'(scan_blocks);
      cfg.disp        = 16'(param[4]);
      cfg.window      = param[3][0];
      if (t >= 0) present_block();
      scan_start = (t == 0);

      case (mode)
        SCAN_LOAD, SCAN_DP_AFTER_LOAD: begin
          if (t >= scan_result / 2) cfg.window = record_window[0][0];
          if (mode == SCAN_DP_AFTER_LOAD)
            dp_rst_n = !(t >= load + 1 + param[1] && t < load + 1 + param[1] + param[2]);
          if (t == load) accept();
          if (t == load + span + 1) compare_bank(0, "estimate loaded by the scan");
        end
        SCAN_HOST_FIRST: begin
          if (t == host_at) begin
            cfg.window = param[5][0];
            start      = 1'b1;
            accept();
          end
          if (t > host_at) cfg.window = record_window[1][0];
          swap_pending = (t > host_at + span && t <= host_at + span + param[1]);
          if (t == host_at + span + 1) compare_bank(0, "host estimate during the scan load");
          if (t == load) accept();
          if (t == load + span + 1) compare_bank(1, "estimate loaded after the host estimate");
        end
        SCAN_HOST_OWNER: begin
          cfg.src_gen = (t > scan_result + 1);
          if (t == host_at) begin
            cfg.window = param[5][0];
            start      = 1'b1;
            accept();
          end
          if (t == host_at + span + 1) compare_bank(0, "host estimate after the scan");
        end
        default: begin
          swap_pending = (t >= 1 && t <= scan_result + 20);
          dp_rst_n     = (t != scan_result + param[1]);
        end
      endcase
    end
    settle();

    // scan
    if (mode == SCAN_DP_WAITING) begin
      bad = 0;
      for (int c = 1; c <= horizon; c++) begin
        if (log_scan_done[base+c]) bad++;
        if (c < scan_result + param[1] && !log_scan_busy[base+c]) bad++;
        if (c > scan_result + param[1] && log_scan_busy[base+c]) bad++;
      end
      check(bad == 0, $sformatf(
            "scan waiting for the swap: busy or done wrong in %0d clocks, datapath reset in clock %0d",
            bad,
            scan_result + param[1]
            ));
      check_quiet(1, horizon, "scan stopped before its load");
      return;
    end
    bad = 0;
    for (int c = 1; c <= horizon; c++) begin
      if (log_scan_busy[base+c] != (c <= load)) bad++;
      if (log_scan_done[base+c] != (c == load + 1)) bad++;
    end
    check(
        bad == 0, $sformatf(
        "scan busy through clock %0d and done in clock %0d: %0d clocks differ", load, load + 1, bad
        ));
    check(log_scan_disp[base+load+1] == scan_winner && log_tone[base+load+1] == scan_tone,
          $sformatf(
          "scan result %0d tone %0d, expected %0d tone %0d",
          log_scan_disp[base+load+1],
          log_tone[base+load+1],
          scan_winner,
          scan_tone
          ));

    // generations
    expected_clamps = scan_over;
    case (mode)
      SCAN_HOST_FIRST: begin
        check_generation(0, host_at, load, 1'b0, "host estimate during the scan load");
        check_generation(1, load, horizon, 1'b0, "estimate loaded after the host estimate");
        expected_clamps += record_clamped[0];
      end
      SCAN_HOST_OWNER: begin
        check_quiet(1, host_at, "scan with the host as owner");
        check_generation(0, host_at, horizon, 1'b1, "host estimate after the scan");
        expected_clamps += record_clamped[0];
      end
      default: begin
        check_quiet(1, load, "scan before its load");
        check_generation(0, load, horizon, 1'b0, "estimate loaded by the scan");
      end
    endcase
    check(clamps(1, horizon) == expected_clamps, $sformatf(
          "%0d clamp pulses, expected %0d", clamps(1, horizon), expected_clamps));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string builddir;
    int    fd;
    int    n_file;
    int    n_episodes;
    int    seed;

    if (!$value$plusargs("builddir=%s", builddir)) builddir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fd = $fopen({builddir, "/cdest_restart_cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cdest_restart_cases.txt", builddir);
    if ($fscanf(fd, "%d %d %d", n_file, span, n_episodes) != 3) $fatal(1, "bad header");
    if (n_file != N) $fatal(1, "cases are for N = %0d, build has N = %0d", n_file, N);

    idle_inputs();
    rst_n = 1'b0;
    spec  = '0;
    scramble();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    armed = 1'b1;
    @(negedge clk);
    check(!sts.gen_busy && !sts.swap_req && !wr[0].valid && sts.disp_used == '0,
          "outputs idle after reset");

    for (episode = 0; episode < n_episodes; episode++) begin
      read_episode(fd);
      case (kind)
        KIND_CHAIN:     run_chain();
        KIND_RESET:     run_reset();
        KIND_DP_RESET:  run_dp_reset();
        KIND_INTERRUPT: run_interrupt();
        KIND_SCAN:      run_scan();
        default:        $fatal(1, "unknown episode kind %0d", kind);
      endcase
    end
    $fclose(fd);

    $display("%0d episodes, %0d clocks", n_episodes, cycle);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED (%0d of %0d checks)", errors, checks);
    $finish;
  end

endmodule
