// =============================================================================
// ib_cdc_harness.svh : front end and CDC testbench body
// =============================================================================

// Included in the body of each CDC testbench module, so that every test keeps
// its own top and sequence while sharing the checkers.

import ib_pkg::*;
import ib_regs_pkg::*;

// -----------------------------------------------------------------------------
// Sizes
// -----------------------------------------------------------------------------
localparam real CLK_PERIOD_NS = 3.125;
localparam int ADC_BITS = NLANE * P * W_ADC;
localparam int FE_BITS = NPOL * P * 2 * WD;
localparam int SPEC_BITS = NPOL * N * 2 * WD;
localparam int OUT_BITS = NPOL * P * 2 * WE;
localparam int SEEN_TIMEOUT = 4000;

// Checked streams
localparam int STREAM_FE = 0;
localparam int STREAM_SPEC = 1;
localparam int STREAM_WSPEC = 2;
localparam int STREAM_OUT = 3;
localparam int STREAM_SAT_FFT = 4;
localparam int STREAM_SAT_CMUL = 5;
localparam int STREAM_SAT_IFFT = 6;
localparam int STREAM_SAT_IFO = 7;
localparam int NSTREAM = 8;

// -----------------------------------------------------------------------------
// Clock and stimulus
// -----------------------------------------------------------------------------
logic clk = 1'b0;
always #(CLK_PERIOD_NS / 2) clk = ~clk;

string                                     builddir;
int                                        seed;

logic                                      dp_rst_n = 1'b0;
logic                                      cfg_rst_n = 1'b0;
logic                                      drv_valid = 1'b0;
logic     [ADC_BITS-1:0]                   drv_adc = '0;
logic                                      src_valid;
logic     [ADC_BITS-1:0]                   src_adc;
logic                                      use_src = 1'b0;
logic                                      adc_valid;
logic     [   NLANE-1:0][P-1:0][W_ADC-1:0] adc;
fe_cfg_t                                   fe_cfg = '0;
logic                                      epoch = 1'b0;
logic                                      bank = 1'b0;
coef_wr_t                                  host_wr = '0;
coef_wr_t [  G_COEF-1:0]                   gen_wr;
logic                                      rd_pol = 1'b0;
logic     [   LOG2N-1:0]                   rd_index = '0;
cd_cfg_t                                   cd_cfg = '0;
logic                                      gen_start = 1'b0;

assign adc_valid = use_src ? src_valid : drv_valid;
assign adc       = use_src ? src_adc : drv_adc;

// -----------------------------------------------------------------------------
// Device under test
// -----------------------------------------------------------------------------
logic                       fe_valid;
cd_t      [NPOL-1:0][P-1:0] fe_data;
satword_t                   fe_sat;
fe_sts_t                    fe_sts;

logic     [2*WF-1:0]        rd_data;
logic                       bank_seen;
logic                       out_valid;
ce_t      [NPOL-1:0][P-1:0] out_data;
side_t                      out_side;
logic                       spec_valid;
cd_t      [NPOL-1:0][N-1:0] spec;
side_t                      spec_side;
logic                       wspec_valid;
cd_t      [NPOL-1:0][N-1:0] wspec;
side_t                      wspec_side;
logic                       sat_fft_valid;
satword_t                   sat_fft;
logic                       sat_cmul_valid;
satword_t                   sat_cmul;
logic                       sat_ifft_valid;
satword_t                   sat_ifft;
logic                       sat_ifo_valid;
satword_t                   sat_ifo;

ib_fe u_fe (
  .i_clk     (clk),
  .i_rst_n   (cfg_rst_n),
  .i_dp_rst_n(dp_rst_n),
  .i_valid   (adc_valid),
  .i_adc     (adc),
  .i_cfg     (fe_cfg),
  .i_epoch   (epoch),
  .o_valid   (fe_valid),
  .o_data    (fe_data),
  .o_sat     (fe_sat),
  .o_sts     (fe_sts)
);

cd_sts_t            gen_sts;
logic signed [15:0] scan_disp;

ib_cdest u_cdest (
  .i_clk         (clk),
  .i_rst_n       (cfg_rst_n),
  .i_cfg         (cd_cfg),
  .i_start       (gen_start),
  .i_bank        (bank),
  .o_wr          (gen_wr),
  .o_sts         (gen_sts),
  .i_dp_rst_n    (dp_rst_n),
  .i_scan_start  (1'b0),
  .i_swap_pending(1'b0),
  .i_spec_valid  (spec_valid),
  .i_spec        (spec),
  .o_scan_disp   (scan_disp)
);

ib_cdc u_cdc (
  .i_clk           (clk),
  .i_rst_n         (cfg_rst_n),
  .i_dp_rst_n      (dp_rst_n),
  .i_valid         (fe_valid),
  .i_data          (fe_data),
  .i_bank          (bank),
  .i_epoch         (epoch),
  .i_host_wr       (host_wr),
  .i_gen_wr        (gen_wr),
  .i_src_gen       (cd_cfg.src_gen),
  .i_rd_pol        (rd_pol),
  .i_rd_index      (rd_index),
  .o_rd_data       (rd_data),
  .o_bank_seen     (bank_seen),
  .o_valid         (out_valid),
  .o_data          (out_data),
  .o_side          (out_side),
  .o_spec_valid    (spec_valid),
  .o_spec          (spec),
  .o_spec_side     (spec_side),
  .o_wspec_valid   (wspec_valid),
  .o_wspec         (wspec),
  .o_wspec_side    (wspec_side),
  .o_sat_fft_valid (sat_fft_valid),
  .o_sat_fft       (sat_fft),
  .o_sat_cmul_valid(sat_cmul_valid),
  .o_sat_cmul      (sat_cmul),
  .o_sat_ifft_valid(sat_ifft_valid),
  .o_sat_ifft      (sat_ifft),
  .o_sat_ifo_valid (sat_ifo_valid),
  .o_sat_ifo       (sat_ifo)
);

ib_adc_src u_src (
  .i_clk  (clk),
  .o_valid(src_valid),
  .o_adc  (src_adc)
);

logic progress;
assign progress = adc_valid | out_valid | !dp_rst_n;

ib_watchdog #(
  .IDLE_CYCLES (20000),
  .TOTAL_CYCLES(400000)
) u_watchdog (
  .i_clk     (clk),
  .i_progress(progress)
);

// -----------------------------------------------------------------------------
// Results
// -----------------------------------------------------------------------------
int checks = 0;
int errors = 0;

function automatic void fail(string what);
  errors++;
  if (errors <= 20) $error("%s", what);
endfunction

function automatic void check_int(string what, longint got, longint want);
  checks++;
  if (got != want) fail($sformatf("%s: got %0d, expected %0d", what, got, want));
endfunction

// -----------------------------------------------------------------------------
// Expected words
// -----------------------------------------------------------------------------
logic [  FE_BITS-1:0] exp_fe            [int];
int                   exp_fe_sat        [int];
logic [SPEC_BITS-1:0] exp_spec          [int];
logic [SPEC_BITS-1:0] exp_wspec         [int];
logic [ OUT_BITS-1:0] exp_out           [int];
int                   exp_side          [int];
int                   exp_sat           [int] [4];
bit                   check_spec = 1'b1;
bit                   check_sat = 1'b1;

function automatic int open_file(string name, string mode = "r");
  int fd;
  fd = $fopen({builddir, "/", name}, mode);
  if (fd == 0) $fatal(1, "cannot open %s/%s", builddir, name);
  return fd;
endfunction

task automatic load_expected();
  int                   fd;
  int                   index;
  int                   side;
  int                   sat       [4];
  logic [  FE_BITS-1:0] fe_word;
  logic [SPEC_BITS-1:0] spec_word;
  logic [ OUT_BITS-1:0] out_word;

  fd = open_file("exp_fe.txt");
  while ($fscanf(
      fd, "%d %h %d", index, fe_word, sat[0]
  ) == 3) begin
    exp_fe[index]     = fe_word;
    exp_fe_sat[index] = sat[0];
  end
  $fclose(fd);

  fd = open_file("exp_spec.txt");
  while ($fscanf(fd, "%d %h", index, spec_word) == 2) exp_spec[index] = spec_word;
  $fclose(fd);

  fd = open_file("exp_wspec.txt");
  while ($fscanf(fd, "%d %h", index, spec_word) == 2) exp_wspec[index] = spec_word;
  $fclose(fd);

  fd = open_file("exp_out.txt");
  while ($fscanf(
      fd, "%d %d %h %d %d %d %d", index, side, out_word, sat[0], sat[1], sat[2], sat[3]
  ) == 7) begin
    exp_out[index]  = out_word;
    exp_side[index] = side;
    for (int i = 0; i < 4; i++) exp_sat[index][i] = sat[i];
  end
  $fclose(fd);

  if (exp_out.num() == 0) $fatal(1, "no expected output word in %s", builddir);
endtask

// -----------------------------------------------------------------------------
// Monitors
// -----------------------------------------------------------------------------
// Every accepted ADC word gets an index and enters the queue of each stream.
// A datapath reset loses the words still in flight, so the queues are cleared
// on every edge that samples the reset low.
longint cycle = 0;
int presented = 0;
int accepted = 0;
int in_flight_index[NSTREAM][$];
longint in_flight_cycle[NSTREAM][$];
int latency[NSTREAM];
int seen_words[NSTREAM];
int lost_words = 0;
int swap_at[$];
bit swap_now = 1'b0;
int dump_fd = 0;
bit lost[int];
logic [OUT_BITS-1:0] got_out[int];
string stream_name[NSTREAM] = '{
    "fe",
    "spec",
    "wspec",
    "out",
    "sat_fft",
    "sat_cmul",
    "sat_ifft",
    "sat_ifo"
};

initial begin
  for (int s = 0; s < NSTREAM; s++) begin
    latency[s]    = -1;
    seen_words[s] = 0;
  end
end

function automatic int take(int stream);
  int     index;
  longint taken;
  if (in_flight_index[stream].size() == 0) begin
    fail($sformatf("%s: valid word with no accepted input word", stream_name[stream]));
    return -1;
  end
  index = in_flight_index[stream].pop_front();
  taken = in_flight_cycle[stream].pop_front();
  checks++;
  if (latency[stream] < 0) latency[stream] = int'(cycle - taken);
  else if (latency[stream] != int'(cycle - taken))
    fail($sformatf(
         "%s: word %0d latency %0d, earlier words %0d",
         stream_name[stream],
         index,
         cycle - taken,
         latency[stream]
         ));
  seen_words[stream]++;
  return index;
endfunction

function automatic void compare_wide(string what, int index, logic [SPEC_BITS-1:0] got,
                                     logic [SPEC_BITS-1:0] want, int width);
  checks++;
  if (got !== want) begin
    fail($sformatf("%s word %0d differs from the model", what, index));
    if (errors <= 4) begin
      for (int i = 0; i < width / 32 + 1; i++) begin
        if (got[i*32+:32] !== want[i*32+:32]) begin
          $display("  bits [%0d +: 32] got %h expected %h", i * 32, got[i*32+:32], want[i*32+:32]);
          break;
        end
      end
    end
  end
endfunction

// Outputs are random until the first edge that samples the reset
bit armed = 1'b0;

always @(posedge clk) begin
  if (!dp_rst_n) armed <= 1'b1;
end

always @(posedge clk) begin
  int index;
  cycle <= cycle + 1;
  if (!armed) begin
    if (swap_now) begin
      swap_now = 1'b0;
      bank <= ~bank;
    end
    if (gen_sts.swap_req) bank <= ~bank;
    if (!cfg_rst_n) bank <= 1'b0;
  end else begin

    // Front end output, and swaps tied to its words
    if (fe_valid) begin
      index = take(STREAM_FE);
      if (index >= 0) begin
        if (!exp_fe.exists(index)) fail($sformatf("fe: no expected word %0d", index));
        else begin
          compare_wide("fe", index, SPEC_BITS'(fe_data), SPEC_BITS'(exp_fe[index]), FE_BITS);
          check_int($sformatf("fe saturation, word %0d", index), fe_sat, exp_fe_sat[index]);
        end
        if (dump_fd != 0) $fdisplay(dump_fd, "fe %0d %h %0d", index, fe_data, fe_sat);
        if (swap_at.size() > 0 && swap_at[0] == index) begin
          void'(swap_at.pop_front());
          bank <= ~bank;
        end
      end
    end
    if (swap_now) begin
      swap_now = 1'b0;
      bank <= ~bank;
    end
    if (gen_sts.swap_req) bank <= ~bank;
    if (!cfg_rst_n) bank <= 1'b0;

    // Spectra
    if (spec_valid) begin
      index = take(STREAM_SPEC);
      if (index >= 0 && check_spec) begin
        compare_wide("spectrum", index, SPEC_BITS'(spec), exp_spec[index], SPEC_BITS);
        check_int($sformatf("spectrum side, word %0d", index), spec_side, exp_side[index]);
      end
    end
    if (wspec_valid) begin
      index = take(STREAM_WSPEC);
      if (index >= 0 && check_spec) begin
        compare_wide("weighted spectrum", index, SPEC_BITS'(wspec), exp_wspec[index], SPEC_BITS);
        check_int($sformatf("weighted spectrum side, word %0d", index), wspec_side,
                  exp_side[index]);
      end
    end

    // Saturation counts
    if (sat_fft_valid) begin
      index = take(STREAM_SAT_FFT);
      if (index >= 0 && check_sat)
        check_int($sformatf("fft saturation, word %0d", index), sat_fft, exp_sat[index][0]);
    end
    if (sat_cmul_valid) begin
      index = take(STREAM_SAT_CMUL);
      if (index >= 0 && check_sat)
        check_int($sformatf("cmul saturation, word %0d", index), sat_cmul, exp_sat[index][1]);
    end
    if (sat_ifft_valid) begin
      index = take(STREAM_SAT_IFFT);
      if (index >= 0 && check_sat)
        check_int($sformatf("ifft saturation, word %0d", index), sat_ifft, exp_sat[index][2]);
    end
    if (sat_ifo_valid) begin
      index = take(STREAM_SAT_IFO);
      if (index >= 0 && check_sat)
        check_int($sformatf("ifo saturation, word %0d", index), sat_ifo, exp_sat[index][3]);
    end

    // Compensated output
    if (out_valid) begin
      index = take(STREAM_OUT);
      if (index >= 0) begin
        if (!exp_out.exists(index)) fail($sformatf("out: no expected word %0d", index));
        else begin
          compare_wide("output", index, SPEC_BITS'(out_data), SPEC_BITS'(exp_out[index]), OUT_BITS);
          check_int($sformatf("output side, word %0d", index), out_side, exp_side[index]);
        end
        got_out[index] = out_data;
        if (dump_fd != 0) $fdisplay(dump_fd, "out %0d %h", index, out_data);
      end
    end

    // Words accepted on this edge
    if (dp_rst_n && adc_valid) begin
      for (int s = 0; s < NSTREAM; s++) begin
        in_flight_index[s].push_back(accepted);
        in_flight_cycle[s].push_back(cycle);
      end
      accepted++;
    end
    if (adc_valid) presented++;

    // Words lost to a datapath reset
    if (!dp_rst_n) begin
      lost_words += in_flight_index[STREAM_OUT].size();
      foreach (in_flight_index[STREAM_OUT][i]) lost[in_flight_index[STREAM_OUT][i]] = 1'b1;
      for (int s = 0; s < NSTREAM; s++) begin
        in_flight_index[s].delete();
        in_flight_cycle[s].delete();
      end
    end
  end
end

// Generator status since the last start
int     gen_clamps = 0;
int     gen_requests = 0;
int     gen_done = 0;
int     gen_busy_clocks = 0;
longint gen_start_cycle = 0;
longint gen_request_cycle = 0;

always @(posedge clk) begin
  if (gen_start) begin
    gen_start_cycle <= cycle;
    gen_clamps      <= 0;
    gen_requests    <= 0;
    gen_done        <= 0;
    gen_busy_clocks <= 0;
  end else begin
    if (gen_sts.clamp) gen_clamps <= gen_clamps + 1;
    if (gen_sts.gen_done) gen_done <= gen_done + 1;
    if (gen_sts.gen_busy) gen_busy_clocks <= gen_busy_clocks + 1;
    if (gen_sts.swap_req) begin
      gen_requests      <= gen_requests + 1;
      gen_request_cycle <= cycle;
    end
  end
end

// -----------------------------------------------------------------------------
// Command driver
// -----------------------------------------------------------------------------
// One command a line. A, G, P and Q advance the clock, the others set state
// for the clocks that follow.
//   A hex          one valid ADC word
//   G n            n clocks without a word
//   R dp cfg       datapath and chip reset levels
//   F hex          front end configuration
//   E e            epoch bit
//   H pol i re im  host write to the inactive bank on the next clock
//   K n            swap on the clock the front end delivers word n
//   B              swap on the next clock
//   Q              clocks without a word until the multiplier reports the bank
//   L file         load the ADC source with a file
//   M mode ...     gap pattern of the ADC source
//   P n            play n words of the loaded file
//   C pol i re im  read back an inactive bank entry
task automatic drive_idle();
  drv_valid = 1'b0;
  drv_adc   = {(ADC_BITS + 31) / 32{$urandom()}};
endtask

task automatic next_clock();
  @(negedge clk);
  drive_idle();
  host_wr.valid = 1'b0;
endtask

task automatic run_script(string name);
  int                   fd;
  int                   code;
  string                line;
  string                command;
  string                text;
  int                   a;
  int                   b;
  int                   c;
  int                   d;
  int                   gaps    [$];
  logic  [ADC_BITS-1:0] word;
  logic  [      1023:0] wide;

  fd = open_file(name);
  while ($fgets(
      line, fd
  ) > 0) begin
    if (line.len() < 2 || line[0] == "#") continue;
    code = $sscanf(line, "%s", command);
    case (command)
      "A": begin
        if ($sscanf(line, "%s %h", command, word) != 2) $fatal(1, "bad line: %s", line);
        drv_valid = 1'b1;
        drv_adc   = word;
        @(negedge clk);
        drive_idle();
        host_wr.valid = 1'b0;
      end
      "G": begin
        void'($sscanf(line, "%s %d", command, a));
        repeat (a) next_clock();
      end
      "R": begin
        void'($sscanf(line, "%s %d %d", command, a, b));
        dp_rst_n  = a[0];
        cfg_rst_n = b[0];
      end
      "F": begin
        void'($sscanf(line, "%s %h", command, wide));
        fe_cfg = fe_cfg_t'(wide);
      end
      "E": begin
        void'($sscanf(line, "%s %d", command, a));
        epoch = a[0];
      end
      "H": begin
        if (host_wr.valid) next_clock();
        void'($sscanf(line, "%s %d %d %d %d", command, a, b, c, d));
        host_wr.valid = 1'b1;
        host_wr.bank  = ~bank;
        host_wr.pol   = a[0];
        host_wr.index = LOG2N'(b);
        host_wr.re    = WF'(c);
        host_wr.im    = WF'(d);
      end
      "K": begin
        void'($sscanf(line, "%s %d", command, a));
        swap_at.push_back(a);
      end
      "B":     swap_now = 1'b1;
      "Q": begin
        a = 0;
        next_clock();
        while (swap_at.size() > 0 && a < SEEN_TIMEOUT) begin
          next_clock();
          a++;
        end
        check_int("swaps tied to front end words done", swap_at.size(), 0);
        while (bank_seen !== bank && a < SEEN_TIMEOUT) begin
          next_clock();
          a++;
        end
        check_int("multiplier reports the requested bank", bank_seen, bank);
        if ($sscanf(line, "%s %d", command, b) == 2)
          check_int($sformatf("bank reported within %0d clocks", b), a <= b, 1);
      end
      "L": begin
        void'($sscanf(line, "%s %s", command, text));
        u_src.load({builddir, "/", text});
      end
      "M": begin
        void'($sscanf(line, "%s %s", command, text));
        case (text)
          "none":  u_src.set_gaps_none();
          "periodic": begin
            void'($sscanf(line, "%s %s %d %d", command, text, a, b));
            u_src.set_gaps_periodic(a, b);
          end
          "random": begin
            void'($sscanf(line, "%s %s %d %d", command, text, a, b));
            u_src.set_gaps_random(a, b);
          end
          "burst": begin
            void'($sscanf(line, "%s %s %d %d", command, text, a, b));
            u_src.set_gaps_burst(a, b);
          end
          "list": begin
            void'($sscanf(line, "%s %s %d", command, text, a));
            gaps.delete();
            gaps.push_back(a);
            u_src.set_gaps_list(gaps);
          end
          default: $fatal(1, "bad gap mode: %s", line);
        endcase
      end
      "P": begin
        void'($sscanf(line, "%s %d", command, a));
        use_src = 1'b1;
        u_src.play(a);
        @(negedge clk);
        use_src = 1'b0;
      end
      "C": begin
        void'($sscanf(line, "%s %d %d %d %d", command, a, b, c, d));
        rd_pol   = a[0];
        rd_index = LOG2N'(b);
        next_clock();
        next_clock();
        check_int($sformatf("bank read back, pol %0d index %0d, real", a, b), longint'($signed(
                  rd_data[WF-1:0])), c);
        check_int($sformatf("bank read back, pol %0d index %0d, imaginary", a, b), longint'($signed(
                  rd_data[2*WF-1:WF])), d);
      end
      "O": begin
        void'($sscanf(line, "%s %d %d %d", command, a, b, c));
        cd_cfg.src_gen = a[0];
        cd_cfg.window  = b[0];
        cd_cfg.disp    = 16'(c);
      end
      "S": begin
        gen_start = 1'b1;
        next_clock();
        gen_start = 1'b0;
      end
      "J": begin
        void'($sscanf(line, "%s %d %d %d", command, a, b, c));
        d = 0;
        while (gen_requests == 0 && d < 20 * N) begin
          next_clock();
          d++;
        end
        next_clock();
        check_int("generator swap requests", gen_requests, 1);
        check_int("generator done pulses", gen_done, 1);
        check_int("generator clamp pulses", gen_clamps, a);
        check_int("generator value in use", longint'($signed(gen_sts.disp_used)), b);
        check_int("generator clocks from start to swap request",
                  gen_request_cycle - gen_start_cycle, c);
        check_int("generator busy clocks", gen_busy_clocks, c);
        $display("generator: %0d clocks from start to swap request",
                 gen_request_cycle - gen_start_cycle);
      end
      "Y": begin
        // A start that must be ignored: no busy, no write, no request
        gen_start = 1'b1;
        next_clock();
        gen_start = 1'b0;
        for (int i = 0; i < 4 * N; i++) begin
          checks++;
          if (gen_sts.gen_busy || gen_sts.swap_req) fail("generator ran on an ignored start");
          for (int g = 0; g < G_COEF; g++)
          if (gen_wr[g].valid) fail("generator wrote on an ignored start");
          next_clock();
        end
      end
      default: $fatal(1, "bad command: %s", line);
    endcase
  end
  $fclose(fd);
endtask

// Clocks until every accepted word has left the last stream
task automatic drain();
  int waited;
  waited = 0;
  while (waited < 4 * LAT_CDC_LIMIT) begin
    next_clock();
    waited++;
    if (in_flight_index[STREAM_OUT].size() == 0 && in_flight_index[STREAM_SAT_IFO].size() == 0
        && in_flight_index[STREAM_FE].size() == 0)
      break;
  end
  for (int s = 0; s < NSTREAM; s++) begin
    check_int($sformatf("%s: words left in flight", stream_name[s]), in_flight_index[s].size(), 0);
  end
endtask

task automatic start();
  if (!$value$plusargs("builddir=%s", builddir)) $fatal(1, "no +builddir given");
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!build_ok()) $fatal(1, "build parameters out of range");
  void'($urandom(seed));
  dp_rst_n  = 1'b0;
  cfg_rst_n = 1'b0;
  use_src   = 1'b0;
  epoch     = 1'b0;
  fe_cfg    = '0;
  host_wr   = '0;
  rd_pol    = 1'b0;
  rd_index  = '0;
  drive_idle();
  load_expected();
  if ($test$plusargs("dump")) dump_fd = open_file("dump.txt", "w");
endtask

task automatic report_latency();
  $display("latency in clocks: front end %0d, output %0d (limit %0d)", latency[STREAM_FE],
           latency[STREAM_OUT], LAT_CDC_LIMIT);
  for (int s = 0; s < NSTREAM; s++) $display("  %-9s %0d words", stream_name[s], seen_words[s]);
endtask

// Output samples against the independent convolution, within a tolerance
task automatic check_conv();
  int                    fd;
  int                    index;
  int                    pol;
  int                    k;
  int                    lines;
  real                   want_re;
  real                   want_im;
  real                   tol;
  real                   got_re;
  real                   got_im;
  ce_t [NPOL-1:0][P-1:0] word;
  fd    = open_file("exp_conv.txt");
  lines = 0;
  while ($fscanf(
      fd, "%d %d %d %f %f %f", index, pol, k, want_re, want_im, tol
  ) == 6) begin
    if (lost.exists(index)) continue;
    lines++;
    checks++;
    if (!got_out.exists(index)) begin
      fail($sformatf("convolution check: output word %0d never seen", index));
      continue;
    end
    word   = got_out[index];
    got_re = real'(word[pol][k].re);
    got_im = real'(word[pol][k].im);
    if (got_re - want_re > tol || want_re - got_re > tol || got_im - want_im > tol
        || want_im - got_im > tol)
      fail($sformatf(
           "word %0d pol %0d sample %0d: got (%0.0f, %0.0f), convolution (%0.2f, %0.2f), tolerance %0.2f",
           index,
           pol,
           k,
           got_re,
           got_im,
           want_re,
           want_im,
           tol
           ));
  end
  $fclose(fd);
  check_int("convolution samples compared", lines > 0, 1);
  $display("convolution check: %0d samples", lines);
endtask

// SNR of the output and of the double-precision filter against the ideal
// output, each after its best complex gain, per polarization
task automatic check_snr(real limit_db);
  int                    fd;
  int                    index;
  int                    pol;
  int                    k;
  int                    samples     [NPOL];
  real                   ref_re;
  real                   ref_im;
  real                   flt_re;
  real                   flt_im;
  real                   y_re;
  real                   y_im;
  real                   ref_power   [NPOL];
  real                   out_power   [NPOL];
  real                   out_cross_re[NPOL];
  real                   out_cross_im[NPOL];
  real                   flt_power   [NPOL];
  real                   flt_cross_re[NPOL];
  real                   flt_cross_im[NPOL];
  real                   out_err;
  real                   flt_err;
  real                   out_snr;
  real                   flt_snr;
  ce_t [NPOL-1:0][P-1:0] word;

  for (int i = 0; i < NPOL; i++) begin
    samples[i]      = 0;
    ref_power[i]    = 0.0;
    out_power[i]    = 0.0;
    out_cross_re[i] = 0.0;
    out_cross_im[i] = 0.0;
    flt_power[i]    = 0.0;
    flt_cross_re[i] = 0.0;
    flt_cross_im[i] = 0.0;
  end
  fd = open_file("exp_snr.txt");
  while ($fscanf(
      fd, "%d %d %d %f %f %f %f", index, pol, k, ref_re, ref_im, flt_re, flt_im
  ) == 7) begin
    if (lost.exists(index)) continue;
    if (!got_out.exists(index)) begin
      fail($sformatf("SNR: output word %0d never seen", index));
      continue;
    end
    word = got_out[index];
    y_re = real'(word[pol][k].re);
    y_im = real'(word[pol][k].im);
    samples[pol]++;
    ref_power[pol] += ref_re * ref_re + ref_im * ref_im;
    out_power[pol] += y_re * y_re + y_im * y_im;
    out_cross_re[pol] += y_re * ref_re + y_im * ref_im;
    out_cross_im[pol] += y_re * ref_im - y_im * ref_re;
    flt_power[pol] += flt_re * flt_re + flt_im * flt_im;
    flt_cross_re[pol] += flt_re * ref_re + flt_im * ref_im;
    flt_cross_im[pol] += flt_re * ref_im - flt_im * ref_re;
  end
  $fclose(fd);

  for (int i = 0; i < NPOL; i++) begin
    checks++;
    if (samples[i] == 0 || out_power[i] <= 0.0 || flt_power[i] <= 0.0) begin
      fail($sformatf("SNR: no usable sample on polarization %0d", i));
      continue;
    end
    out_err = ref_power[i]
              - (out_cross_re[i] * out_cross_re[i] + out_cross_im[i] * out_cross_im[i]) / out_power[i];
    flt_err = ref_power[i]
              - (flt_cross_re[i] * flt_cross_re[i] + flt_cross_im[i] * flt_cross_im[i]) / flt_power[i];
    out_snr = 10.0 * $log10(ref_power[i] / out_err);
    flt_snr = 10.0 * $log10(ref_power[i] / flt_err);
    $display(
        "SNR polarization %0d: output %0.3f dB, double precision %0.3f dB, penalty %0.3f dB (limit %0.2f dB, %0d samples)",
        i, out_snr, flt_snr, flt_snr - out_snr, limit_db, samples[i]);
    if (flt_snr - out_snr > limit_db)
      fail($sformatf(
           "SNR penalty %0.3f dB on polarization %0d exceeds %0.2f dB",
           flt_snr - out_snr,
           i,
           limit_db
           ));
  end
endtask

task automatic finish();
  check_int("output latency within the limit", latency[STREAM_OUT] <= LAT_CDC_LIMIT, 1);
  check_int("accepted words agree with the model", accepted, exp_out.num());
  check_int("every accepted word left or was lost to a reset", seen_words[STREAM_OUT] + lost_words,
            accepted);
  report_latency();
  $display("%0d checks, %0d errors, %0d words accepted, %0d lost to resets", checks, errors,
           accepted, lost_words);
  if (errors == 0 && checks > 0) $display("TEST PASSED");
  else $display("TEST FAILED");
  $finish;
endtask
