// =============================================================================
// ib_fft_case.sv : drives one FFT configuration and checks its blocks
// =============================================================================

module ib_fft_case
  import ib_pkg::*;
#(
  parameter int CASE      = 0,
  parameter int N         = 64,
  parameter int WD        = 11,
  parameter int WT        = 9,
  parameter bit INVERSE   = 1'b0,
  parameter bit ROUNDTRIP = 1'b0,
  parameter int RESET_AT  = -1
) (
  input  logic i_clk,
  input  logic i_rst_n,
  output logic o_done,
  output int   o_checks,
  output int   o_errors
);

  localparam int N7 = (N % 7 == 0) ? 7 : 1;
  localparam int N2 = N / N7;
  localparam int M = $clog2(N2) / 2;

  // Latency as the unit specification states it
  localparam int LATENCY = ((N7 > 1) ? 4 : 0) + 3 * M + 2;

  localparam int FULL_SCALE = 1 << (WD - 1);
  localparam int MAX_BLOCKS = 64;

  typedef logic [N-1:0][2*WD-1:0] block_t;

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  // The unit can be reset alone after block RESET_AT, in mid-traffic
  logic local_reset;
  logic dut_rst_n;

  assign dut_rst_n = i_rst_n && !local_reset;

  logic     in_valid;
  block_t   in_data;
  side_t    in_side;
  logic     out_valid;
  block_t   out_data;
  side_t    out_side;
  satword_t out_sat;
  int       first_clips;

  if (!ROUNDTRIP) begin : g_single
    ib_fft #(
      .N      (N),
      .N7     (N7),
      .WD     (WD),
      .WT     (WT),
      .INVERSE(INVERSE)
    ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(dut_rst_n),
      .i_valid(in_valid),
      .i_data (in_data),
      .i_side (in_side),
      .o_valid(out_valid),
      .o_data (out_data),
      .o_side (out_side),
      .o_sat  (out_sat)
    );
    assign first_clips = 0;
  end else begin : g_roundtrip
    logic     mid_valid;
    block_t   mid_data;
    block_t   mid_ports;
    side_t    mid_side;
    satword_t mid_sat;
    int       clips = 0;

    // Clips of the forward unit, read at its own output
    always @(posedge i_clk) if (dut_rst_n && mid_valid) clips <= clips + int'(mid_sat);
    assign first_clips = clips;

    ib_fft #(
      .N      (N),
      .N7     (N7),
      .WD     (WD),
      .WT     (WT),
      .INVERSE(1'b0)
    ) u_forward (
      .i_clk  (i_clk),
      .i_rst_n(dut_rst_n),
      .i_valid(in_valid),
      .i_data (in_data),
      .i_side (in_side),
      .o_valid(mid_valid),
      .o_data (mid_data),
      .o_side (mid_side),
      .o_sat  (mid_sat)
    );

    // Natural bins into the input order of the inverse unit
    for (genvar p = 0; p < N; p++) begin : g_map
      assign mid_ports[p] = mid_data[pfa_in_index(p, N, N7)];
    end

    ib_fft #(
      .N      (N),
      .N7     (N7),
      .WD     (WD),
      .WT     (WT),
      .INVERSE(1'b1)
    ) u_inverse (
      .i_clk  (i_clk),
      .i_rst_n(dut_rst_n),
      .i_valid(mid_valid),
      .i_data (mid_ports),
      .i_side (mid_side),
      .o_valid(out_valid),
      .o_data (out_data),
      .o_side (out_side),
      .o_sat  (out_sat)
    );
  end

  localparam int TOTAL_LATENCY = ROUNDTRIP ? 2 * LATENCY : LATENCY;

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  string builddir;
  string name;
  int    blocks;
  real   total_bound;
  real   total_pred;
  int    kind        [MAX_BLOCKS];
  int    side_of     [MAX_BLOCKS];
  int    gap         [MAX_BLOCKS];
  real   bound       [MAX_BLOCKS];
  real   pred        [MAX_BLOCKS];
  int    clips       [MAX_BLOCKS];
  bit    lost        [MAX_BLOCKS];
  int    fd_ref;

  function automatic int open_file(string suffix);
    int fd;
    fd = $fopen({builddir, "/", name, suffix}, "r");
    if (fd == 0) $fatal(1, "%s: cannot open %s%s", name, name, suffix);
    return fd;
  endfunction

  task automatic read_config();
    int fd;
    int got;
    fd  = open_file("_cfg.txt");
    got = $fscanf(fd, "%d %f %f", blocks, total_bound, total_pred);
    if (got != 3 || blocks < 1 || blocks > MAX_BLOCKS) $fatal(1, "%s: bad config header", name);
    for (int b = 0; b < blocks; b++) begin
      got = $fscanf(fd, "%d %d %d %f %f %d", kind[b], side_of[b], gap[b], bound[b], pred[b],
                    clips[b]);
      if (got != 6) $fatal(1, "%s: bad config line %0d", name, b);
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int sent_cycle[MAX_BLOCKS];
  int cycle = 0;

  always @(posedge i_clk) cycle <= cycle + 1;

  initial begin
    int     fd_in;
    int     re;
    int     im;
    block_t next;
    int     reset_cycle;
    in_valid    = 1'b0;
    local_reset = 1'b0;
    in_data     = '0;
    in_side     = '0;
    name        = $sformatf("%s%0d", ROUNDTRIP ? "r" : "c", CASE);
    if (!$value$plusargs("builddir=%s", builddir)) $fatal(1, "no +builddir given");
    read_config();
    fd_in = open_file("_in.txt");
    @(posedge i_clk iff i_rst_n);
    for (int b = 0; b < blocks; b++) begin
      for (int p = 0; p < N; p++) begin
        if ($fscanf(fd_in, "%d %d", re, im) != 2) $fatal(1, "%s: short input file", name);
        next[p] = {WD'(im), WD'(re)};
      end
      // Idle clocks carry a changing word to show that gaps are ignored
      for (int i = 0; i < gap[b]; i++) begin
        in_valid <= 1'b0;
        in_data  <= ~next;
        in_side  <= side_t'(~side_of[b]);
        @(posedge i_clk);
      end
      in_valid <= 1'b1;
      in_data  <= next;
      in_side  <= side_t'(side_of[b]);
      sent_cycle[b] = cycle + 1;
      lost[b]       = 1'b0;
      @(posedge i_clk);

      // Blocks whose output is due after the first reset edge are dropped
      if (b == RESET_AT) begin
        in_valid    <= 1'b0;
        local_reset <= 1'b1;
        reset_cycle = cycle + 1;
        for (int i = 0; i <= b; i++) lost[i] = sent_cycle[i] + TOTAL_LATENCY > reset_cycle;
        repeat (3) @(posedge i_clk);
        local_reset <= 1'b0;
      end
    end
    in_valid <= 1'b0;
    $fclose(fd_in);
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int  received;
  int  dropped;
  real random_signal;
  real random_error;

  function automatic real signed_part(logic [WD-1:0] bits);
    return real'($signed(bits));
  endfunction

  task automatic check(string what, bit ok);
    o_checks++;
    if (!ok) begin
      o_errors++;
      $error("%s block %0d: %s", name, received, what);
    end
  endtask

  // Step over the references of blocks that the reset dropped
  task automatic skip_lost();
    real discard;
    while (received < blocks && lost[received]) begin
      for (int k = 0; k < 2 * N; k++) begin
        if ($fscanf(fd_ref, "%f", discard) != 1) $fatal(1, "%s: short reference file", name);
      end
      $display("%s block %0d dropped by the reset", name, received);
      dropped++;
      received++;
    end
  endtask

  task automatic check_block();
    real   ref_re;
    real   ref_im;
    real   out_re;
    real   out_im;
    real   signal;
    real   error;
    real   snr;
    int    exceed;
    bit    jump;
    string first_jump;

    signal = 0.0;
    error  = 0.0;
    exceed = 0;
    jump   = 1'b0;
    for (int k = 0; k < N; k++) begin
      if ($fscanf(fd_ref, "%f %f", ref_re, ref_im) != 2)
        $fatal(1, "%s: short reference file", name);
      out_re = signed_part(out_data[k][WD-1:0]);
      out_im = signed_part(out_data[k][2*WD-1:WD]);
      signal += ref_re * ref_re + ref_im * ref_im;
      error += (out_re - ref_re) ** 2 + (out_im - ref_im) ** 2;
      if (ref_re > 1.05 * FULL_SCALE || ref_re < -1.05 * FULL_SCALE) exceed++;
      if (ref_im > 1.05 * FULL_SCALE || ref_im < -1.05 * FULL_SCALE) exceed++;
      // A wrapped result has the wrong sign
      if ((ref_re > FULL_SCALE / 2 && out_re <= 0) || (ref_re < -FULL_SCALE / 2 && out_re >= 0) ||
          (ref_im > FULL_SCALE / 2 && out_im <= 0) || (ref_im < -FULL_SCALE / 2 && out_im >= 0)) begin
        if (!jump)
          first_jump = $sformatf(
              "port %0d exact (%.1f, %.1f) output (%0.0f, %0.0f)", k, ref_re, ref_im, out_re, out_im
          );
        jump = 1'b1;
      end
    end
    snr = (error > 0.0) ? 10.0 * $log10(signal / error) : 999.0;

    check($sformatf("latency %0d, expected %0d", cycle - sent_cycle[received], TOTAL_LATENCY),
          cycle - sent_cycle[received] == TOTAL_LATENCY);
    check($sformatf("side %0d, expected %0d", out_side, side_of[received]),
          out_side == side_t'(side_of[received]));
    // Random overload clips inside the stages and may turn a sign legally
    if (kind[received] < 3) begin
      check({"output sign differs from the exact result at ", first_jump}, !jump);
    end

    if (kind[received] < 2) begin
      check($sformatf("clip count %0d on a block that must not clip", out_sat), out_sat == 0);
      check($sformatf("SNR %.2f dB below bound %.2f dB", snr, bound[received]),
            snr >= bound[received]);
      if (kind[received] == 0) begin
        random_signal += signal;
        random_error += error;
      end else begin
        $display("%s block %0d directed: SNR %.2f dB (predicted %.2f, bound %.2f)", name, received,
                 snr, pred[received], bound[received]);
      end
    end else begin
      if (clips[received] >= 0) begin
        check($sformatf("clip count %0d, expected %0d", out_sat, clips[received]),
              out_sat == satword_t'(clips[received]));
      end else begin
        check($sformatf("%0d components beyond full scale but clip count 0", exceed),
              exceed == 0 || out_sat > 0);
      end
      if (kind[received] == 3) check("random overload without a clip count", out_sat > 0);
      $display("%s block %0d %s overload: clip count %0d, %0d exact components beyond full scale",
               name, received, (kind[received] == 2) ? "coherent" : "random", out_sat, exceed);
    end
  endtask

  initial begin
    o_done        = 1'b0;
    o_checks      = 0;
    o_errors      = 0;
    received      = 0;
    dropped       = 0;
    random_signal = 0.0;
    random_error  = 0.0;
    wait (blocks > 0);
    fd_ref = open_file("_ref.txt");
    while (received < blocks) begin
      @(posedge i_clk);
      if (i_rst_n && out_valid) begin
        skip_lost();
        check_block();
        received++;
        skip_lost();
      end
    end
    $fclose(fd_ref);
    begin
      real snr;
      snr = (random_error > 0.0) ? 10.0 * $log10(random_signal / random_error) : 999.0;
      $display("%s N=%0d WD=%0d WT=%0d %s: random SNR %.2f dB (predicted %.2f, bound %.2f)", name,
               N, WD, WT, ROUNDTRIP ? "round trip" : (INVERSE ? "inverse" : "forward"), snr,
               total_pred, total_bound);
      check($sformatf("random SNR %.2f dB below bound %.2f dB", snr, total_bound),
            snr >= total_bound);
    end
    if (RESET_AT >= 0) check("reset in mid-traffic dropped no block", dropped > 0);
    check($sformatf("%0d clips in the forward unit of the round trip", first_clips),
          first_clips == 0);

    // Nothing more may come out
    repeat (2 * TOTAL_LATENCY) begin
      @(posedge i_clk);
      check("unexpected output block", !out_valid);
    end
    o_done = 1'b1;
  end

endmodule
