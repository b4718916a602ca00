// =============================================================================
// tb_top_lock.sv : carrier loop, SNR estimate and lock through the ports
// =============================================================================

module tb_top_lock;

  localparam string TB_NAME = "tb_top_lock";
  localparam int WATCHDOG_CYCLES = 20000000;
  localparam bit RESET_CHECKS = 1'b0;

  `include "ib_top_harness.svh"

  localparam logic [11:0] A_STATUS_REG = 12'h014;
  localparam logic [11:0] A_SNR_EST = 12'h260;
  localparam logic [11:0] A_STATS_CTRL = 12'h240;
  localparam logic [11:0] A_SLIP_X = 12'h24C;
  localparam logic [11:0] A_SLIP_Y = 12'h250;
  localparam int SNR_WINDOW_WORDS = 16;

  // ---------------------------------------------------------------------------
  // Play position and slips
  // ---------------------------------------------------------------------------
  int play_base = 0;
  int mark_base = 0;
  int slips         [NPOL];

  function automatic int words_played();
    return u_adc.words_sent - play_base;
  endfunction

  // ---------------------------------------------------------------------------
  // Check ids
  // ---------------------------------------------------------------------------
  // A check is named by the NAME of its script line, or by the stem of the
  // file it reads, with .x or .y for one polarization
  function automatic string pol_id(string name, int p);
    return {name, p ? ".y" : ".x"};
  endfunction

  function automatic string stem(string file);
    for (int i = file.len() - 1; i > 0; i--) if (file[i] == ".") return file.substr(0, i - 1);
    return file;
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  task automatic wait_words(int count);
    while (words_played() < count) begin
      if (!u_adc.busy)
        $fatal(1, "tb_top_lock: play ended at %0d words, %0d awaited", words_played(), count);
      @(posedge clk);
    end
  endtask

  // Field of a register within [lo, hi]
  task automatic check_field(logic [11:0] addr, int shift, int width, bit is_signed, longint lo,
                             longint hi, string name);
    logic   [31:0] data;
    longint        value;
    u_apb.read(AW'(addr), data);
    value = longint'((data >> shift) & ((64'd1 << width) - 1));
    if (is_signed && value[width-1]) value = value - (longint'(1) << width);
    $display("tb_top_lock: %s = %0d at word %0d, allowed %0d to %0d", name, value, words_played(),
             lo, hi);
    check_id(value >= lo && value <= hi, name, $sformatf(
             "%s = %0d outside %0d to %0d", name, value, lo, hi));
  endtask

  // Read until the masked value matches; limit in words from base. The
  // earliest bound is checked only when the first read comes before it,
  // because a poll that starts at or past it cannot fail the bound.
  task automatic poll(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask, int base,
                      int limit, int earliest, string name);
    logic [31:0] data;
    int          seen;
    int          first = words_played() - base;
    forever begin
      u_apb.read(AW'(addr), data);
      if ((data & mask) == (expected & mask)) break;
      if (words_played() - base > limit || !u_adc.busy) break;
    end
    seen = words_played() - base;
    $display("tb_top_lock: %s after %0d words (0x%08h), allowed %0d to %0d", name, seen, data,
             earliest, limit);
    check_id((data & mask) == (expected & mask), name, $sformatf(
             "%s not reached within %0d words: 0x%08h", name, limit, data));
    if (earliest > first)
      check_id(seen >= earliest, {name, ".early"}, $sformatf(
               "%s after %0d words, earlier than %0d", name, seen, earliest));
    else $display("tb_top_lock: %s polled from word %0d, no earliest bound to check", name, first);
  endtask

  // Read until the masked value differs from a given one; limit in words from now
  task automatic poll_change(logic [11:0] addr, logic [31:0] initial_value, logic [31:0] mask,
                             int limit, string name);
    logic [31:0] data;
    int          base = words_played();
    forever begin
      u_apb.read(AW'(addr), data);
      if ((data & mask) != (initial_value & mask)) break;
      if (words_played() - base > limit || !u_adc.busy) break;
    end
    $display("tb_top_lock: %s changed after %0d words (0x%08h), allowed %0d", name,
             words_played() - base, data, limit);
    check_id((data & mask) != (initial_value & mask), name, $sformatf(
             "%s still 0x%08h after %0d words", name, data, limit));
  endtask

  // Chip reset with a read started while it is held, which must complete in
  // the first cycle after the release
  task automatic reset_with_access(int cycles, logic [11:0] addr, logic [31:0] expected,
                                   logic [31:0] mask);
    logic [31:0] data;
    bit          slverr;
    int          held;
    @(posedge clk);
    rst_n <= 1'b0;
    fork
      begin
        repeat (cycles) @(posedge clk);
        rst_n <= 1'b1;
      end
      begin
        @(posedge clk);
        u_apb.transfer_across_reset(1'b0, AW'(addr), '0, data, slverr, held);
      end
    join
    $display("tb_top_lock: read 0x%03h across the chip reset = 0x%08h after %0d waits", addr, data,
             held);
    check_id(!slverr && ((data & mask) == (expected & mask)), "reset_read", $sformatf(
             "read 0x%03h across the chip reset: 0x%08h error %0d, expected 0x%08h under 0x%08h",
             addr,
             data,
             slverr,
             expected,
             mask
             ));
  endtask

  // Mean of SNR_EST over windows, Q8.8 per polarization
  task automatic read_snr(int count, output real mean[NPOL]);
    logic [31:0] data;
    int          next;
    mean[0] = 0.0;
    mean[1] = 0.0;
    next    = words_played();
    for (int i = 0; i < count; i++) begin
      next += SNR_WINDOW_WORDS;
      wait_words(next);
      u_apb.write(AW'(A_STATS_CTRL), 32'h1);
      u_apb.read(AW'(A_SNR_EST), data);
      mean[0] += real'($signed(data[15:0])) / count;
      mean[1] += real'($signed(data[31:16])) / count;
    end
  endtask

  task automatic snr_mean(int count, int lo_x, int hi_x, int lo_y, int hi_y);
    real means[NPOL];
    read_snr(count, means);
    for (int p = 0; p < NPOL; p++) begin
      real mean = means[p];
      int  lo = p ? lo_y : lo_x;
      int  hi = p ? hi_y : hi_x;
      $display("tb_top_lock: SNR_EST pol %0d mean %0.2f dB over %0d reads, allowed %0.2f to %0.2f",
               p, mean / 256.0, count, lo / 256.0, hi / 256.0);
      check_id(mean >= lo && mean <= hi, pol_id("snr_mean", p), $sformatf(
               "SNR_EST pol %0d mean %0.2f dB outside %0.2f to %0.2f",
               p,
               mean / 256.0,
               lo / 256.0,
               hi / 256.0
               ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lock times and SNR shortfall per group of cases
  // ---------------------------------------------------------------------------
  // A case that does not lock is kept one word past its limit and counted
  // as not locked
  string group_now = "all";
  string lock_group        [$];
  int    lock_words        [$];
  bit    lock_missed       [$];
  string short_group       [$];
  real   short_db          [$];

  task automatic poll_lock(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask, int limit,
                           string name, output bit hit);
    logic [31:0] data;
    int          seen;
    forever begin
      u_apb.read(AW'(addr), data);
      if ((data & mask) == (expected & mask)) break;
      if (words_played() > limit || !u_adc.busy) break;
    end
    seen = words_played();
    hit  = (data & mask) == (expected & mask);
    $display("tb_top_lock: %s after %0d words (0x%08h), allowed 0 to %0d", name, seen, data, limit);
    check_id(hit, name, $sformatf("%s not reached within %0d words: 0x%08h", name, limit, data));
    lock_group.push_back(group_now);
    lock_missed.push_back(!hit);
    lock_words.push_back(hit ? seen : limit + 1);
  endtask

  // A field read in the poll that first shows the lock. The read starts in
  // the clock in which the matching STATUS read ends, as the next read of the
  // same poll would. Without a lock there is nothing to read, and the check
  // fails.
  task automatic poll_lock_field(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask,
                                 int limit, string name, logic [11:0] field_addr, int shift,
                                 int width, longint lo, longint hi, string field_name);
    logic   [31:0] data;
    longint        value;
    bit            hit;
    poll_lock(addr, expected, mask, limit, name, hit);
    u_apb.read(AW'(field_addr), data);
    value = longint'((data >> shift) & ((64'd1 << width) - 1));
    $display("tb_top_lock: %s = %0d at word %0d, in the poll of %s, allowed %0d to %0d",
             field_name, value, words_played(), name, lo, hi);
    check_id(hit && value >= lo && value <= hi, field_name, $sformatf(
             "%s = %0d %s, allowed %0d to %0d",
             field_name,
             value,
             hit ? "at the lock" : "with no lock",
             lo,
             hi
             ));
  endtask

  // Read until LIMIT words of the play; every read must show the masked bits clear
  task automatic no_lock(logic [11:0] addr, logic [31:0] mask, int limit, string name);
    logic [31:0] data;
    int          reads = 0;
    int          seen = -1;
    while (words_played() <= limit && u_adc.busy) begin
      u_apb.read(AW'(addr), data);
      reads++;
      if ((data & mask) != 0 && seen < 0) seen = words_played();
    end
    $display("tb_top_lock: %s: %0d reads up to word %0d, first set at %0d (-1 never)", name, reads,
             words_played(), seen);
    check_id(reads > 0 && words_played() > limit, {name, ".play"}, $sformatf(
             "%s: play ended at word %0d, before %0d", name, words_played(), limit));
    check_id(seen < 0, name, $sformatf("%s: set at word %0d", name, seen));
  endtask

  function automatic int median_of(int values[$]);
    int sorted[$] = values;
    for (int i = 1; i < sorted.size(); i++) begin
      int v = sorted[i];
      int j = i - 1;
      while (j >= 0 && sorted[j] > v) begin
        sorted[j+1] = sorted[j];
        j--;
      end
      sorted[j+1] = v;
    end
    if (sorted.size() == 0) return -1;
    return sorted[(sorted.size()-1)/2];
  endfunction

  // Worst and median lock time, and worst SNR shortfall at the mark, of one
  // group. A case that did not lock counts past its limit, marked ">".
  task automatic summary_of(string group);
    int  times                [$];
    int  missed = 0;
    int  worst = -1;
    bit  worst_missed = 1'b0;
    int  median;
    bit  median_missed = 1'b0;
    real short_worst = 0.0;
    int  shorts = 0;
    for (int i = 0; i < lock_words.size(); i++) begin
      if (group != "" && lock_group[i] != group) continue;
      times.push_back(lock_words[i]);
      if (lock_missed[i]) missed++;
      if (lock_words[i] > worst) begin
        worst        = lock_words[i];
        worst_missed = lock_missed[i];
      end
    end
    median = median_of(times);
    for (int i = 0; i < lock_words.size(); i++)
      if ((group == "" || lock_group[i] == group) && lock_words[i] == median && lock_missed[i])
        median_missed = 1'b1;
    for (int i = 0; i < short_db.size(); i++) begin
      if (group != "" && short_group[i] != group) continue;
      shorts++;
      if (short_db[i] > short_worst) short_worst = short_db[i];
    end
    $display(
        "tb_top_lock: summary %s: %0d cases, %0d not locked, worst %s%0d words, median %s%0d words, SNR at the mark at most %0.2f dB from final over %0d reads",
        (group == "") ? "of the build" : group, times.size(), missed, worst_missed ? ">" : "",
        worst_missed ? worst - 1 : worst, median_missed ? ">" : "",
        median_missed ? median - 1 : median, short_worst, shorts);
  endtask

  task automatic lock_summary();
    string seen[$];
    for (int i = 0; i < lock_group.size(); i++) begin
      bit known = 1'b0;
      foreach (seen[k]) if (seen[k] == lock_group[i]) known = 1'b1;
      if (!known) seen.push_back(lock_group[i]);
    end
    foreach (seen[k]) summary_of(seen[k]);
    summary_of("");
    check_id(lock_words.size() > 0, "lock_summary", "no lock time to summarize");
  endtask

  // SNR_EST now against the value stored by snrmark, within tolerance in Q8.8
  real snr_marked[NPOL];

  // One mean SNR_EST within tolerance of the final mean, both in Q8.8. The
  // distance goes into the summary of the group when RECORD is set.
  function automatic void check_final(real value, real final_mean, int tolerance, bit record,
                                      string id, string what);
    real diff = value - final_mean;
    if (record) begin
      short_group.push_back(group_now);
      short_db.push_back((diff < 0.0 ? -diff : diff) / 256.0);
    end
    check_id(diff <= tolerance && -diff <= tolerance, id, $sformatf(
             "%s %0.2f dB, final %0.2f dB", what, value / 256.0, final_mean / 256.0));
  endfunction

  task automatic snr_compare(int count, int tolerance, string name);
    real means[NPOL];
    read_snr(count, means);
    for (int p = 0; p < NPOL; p++) begin
      $display("tb_top_lock: SNR_EST pol %0d %0.2f dB at the mark, %0.2f dB now", p,
               snr_marked[p] / 256.0, means[p] / 256.0);
      check_final(snr_marked[p], means[p], tolerance, 1'b1, pol_id(name, p), $sformatf(
                  "pol %0d: SNR at the mark", p));
    end
  endtask

  // SNR_EST after the lock and at the lock-time target, each the mean over
  // COUNT windows. The first starts WAIT words from now, and the second at
  // word TARGET of the play, or now if the poll has passed it. The reads
  // are taken in the order of their words, and a read that falls on the
  // same word serves both means.
  real snr_target      [NPOL];
  int  snr_target_word;

  task automatic snr_lock_target(int delay, int count, int target);
    logic [31:0] data;
    int          lock_start = words_played() + delay;
    int          lock_reads = 0;
    int          target_reads = 0;
    snr_target_word = (target > words_played()) ? target : words_played();
    for (int p = 0; p < NPOL; p++) begin
      snr_marked[p] = 0.0;
      snr_target[p] = 0.0;
    end
    while (lock_reads < count || target_reads < count) begin
      int lock_at = lock_start + (lock_reads + 1) * SNR_WINDOW_WORDS;
      int target_at = snr_target_word + (target_reads + 1) * SNR_WINDOW_WORDS;
      bit take_lock = lock_reads < count && (target_reads >= count || lock_at <= target_at);
      bit take_target = target_reads < count && (lock_reads >= count || target_at <= lock_at);
      wait_words(take_lock ? lock_at : target_at);
      u_apb.write(AW'(A_STATS_CTRL), 32'h1);
      u_apb.read(AW'(A_SNR_EST), data);
      for (int p = 0; p < NPOL; p++) begin
        real value = real'($signed(p ? data[31:16] : data[15:0])) / count;
        if (take_lock) snr_marked[p] += value;
        if (take_target) snr_target[p] += value;
      end
      if (take_lock) lock_reads++;
      if (take_target) target_reads++;
    end
    $display(
        "tb_top_lock: SNR_EST %0.2f / %0.2f dB from word %0d after the lock, %0.2f / %0.2f dB from word %0d at the target",
        snr_marked[0] / 256.0, snr_marked[1] / 256.0, lock_start, snr_target[0] / 256.0,
        snr_target[1] / 256.0, snr_target_word);
  endtask

  // Final SNR_EST against both values of snr_lock_target, within tolerance in Q8.8
  task automatic snr_final(int count, int tolerance, string lock_name, string target_name);
    real means[NPOL];
    read_snr(count, means);
    for (int p = 0; p < NPOL; p++) begin
      $display(
          "tb_top_lock: SNR_EST pol %0d %0.2f dB after the lock, %0.2f dB at the target, %0.2f dB final",
          p, snr_marked[p] / 256.0, snr_target[p] / 256.0, means[p] / 256.0);
      check_final(snr_marked[p], means[p], tolerance, 1'b1, pol_id(lock_name, p), $sformatf(
                  "pol %0d: SNR after the lock", p));
      check_final(snr_target[p], means[p], tolerance, 1'b0, pol_id(target_name, p), $sformatf(
                  "pol %0d: SNR at the target (word %0d)", p, snr_target_word));
    end
  endtask

  // Lines "symbol xbits ybits", bit = 1 where the LLR must be negative. The
  // comparison must reach LLR word LEAST - 1, the last that the model gives
  // for the words played.
  task automatic check_ber(string name, int allowed, int least);
    int    fd = open_read(name);
    int    m;
    string xb;
    string yb;
    int    bits = 0;
    int    bad = 0;
    int    reached = 0;
    while ($fscanf(
        fd, "%d %s %s\n", m, xb, yb
    ) == 3) begin
      int w = m / S;
      int s = m % S;
      if (w >= u_mon.count) break;
      reached = w + 1;
      for (int p = 0; p < NPOL; p++) begin
        for (int b = 0; b < 4; b++) begin
          logic signed [W_LLR-1:0] l = u_mon.llr(w, p, s, b);
          bit                      expected = ((p == 0) ? xb[b] : yb[b]) == "1";
          bits++;
          if (l == 0 || (l < 0) != expected) begin
            bad++;
            if (bad <= 8)
              $display(
                  "  symbol %0d pol %0d bit %0d: LLR %0d, transmitted %0d", m, p, b, l, expected
              );
          end
        end
      end
    end
    $fclose(fd);
    check_id(bits > 0, {stem(name), ".none"}, "no bit to check");
    check_id(bad <= allowed, stem(name), $sformatf(
             "%0d bit errors in %0d bits, %0d allowed", bad, bits, allowed));
    $display(
        "tb_top_lock: BER check %0d errors in %0d bits, over %0d of %0d LLR words, %0d required",
        bad, bits, reached, u_mon.count, least);
    check_id(reached >= least, {stem(name), ".count"}, $sformatf(
             "bits compared over %0d LLR words, the model gives %0d for the play", reached, least));
  endtask

  // Lines "symbol qx qy" of transmitted quadrants. The rotation of each block
  // is the one that most decided quadrants agree with, and a change of it
  // between blocks is a slip.
  task automatic count_slips(string name, int block, int allowed);
    int fd = open_read(name);
    int m;
    int q                    [NPOL];
    int votes                [NPOL] [4];
    int rotation             [NPOL];
    int in_block = 0;
    int blocks = 0;
    for (int p = 0; p < NPOL; p++) begin
      slips[p]    = 0;
      rotation[p] = -1;
      for (int r = 0; r < 4; r++) votes[p][r] = 0;
    end
    while ($fscanf(
        fd, "%d %d %d\n", m, q[0], q[1]
    ) == 3) begin
      int w = m / S;
      int s = m % S;
      if (w >= u_mon.count) break;
      for (int p = 0; p < NPOL; p++) begin
        bit i_pos = u_mon.llr(w, p, s, 0) < 0;
        bit q_pos = u_mon.llr(w, p, s, 2) < 0;
        int decided = i_pos ? (q_pos ? 0 : 3) : (q_pos ? 1 : 2);
        votes[p][(decided-q[p]+4)%4]++;
      end
      if (++in_block == block) begin
        for (int p = 0; p < NPOL; p++) begin
          int best = 0;
          for (int r = 1; r < 4; r++) if (votes[p][r] > votes[p][best]) best = r;
          if (rotation[p] >= 0 && best != rotation[p]) slips[p]++;
          rotation[p] = best;
          for (int r = 0; r < 4; r++) votes[p][r] = 0;
        end
        in_block = 0;
        blocks++;
      end
    end
    $fclose(fd);
    check_id(blocks > 0, {stem(name), ".none"}, "no block to count slips on");
    $display("tb_top_lock: %0d slips X, %0d slips Y in %0d blocks of %0d symbols", slips[0],
             slips[1], blocks, block);
    for (int p = 0; p < NPOL; p++)
      check_id(slips[p] <= allowed, pol_id(stem(name), p), $sformatf(
               "pol %0d: %0d slips, %0d allowed", p, slips[p], allowed));
  endtask

  // Quadrant decided from the LLR signs of output symbol m
  function automatic int decided_quadrant(int m, int p);
    bit i_pos = u_mon.llr(m / S, p, m % S, 0) < 0;
    bit q_pos = u_mon.llr(m / S, p, m % S, 2) < 0;
    return i_pos ? (q_pos ? 0 : 3) : (q_pos ? 1 : 2);
  endfunction

  // Votes of the best rotation in one block of output symbols, with output
  // polarization p taken from transmitted polarization source, shift symbols on
  function automatic int block_votes(int first, int block, int p, int source, int shift,
                                     ref int sent[NPOL][$], output int rotation);
    int votes[4] = '{0, 0, 0, 0};
    for (int m = first; m < first + block; m++)
    votes[(decided_quadrant(m, p)-sent[source][m+shift]+4)%4]++;
    rotation = 0;
    for (int r = 1; r < 4; r++) if (votes[r] > votes[rotation]) rotation = r;
    return votes[rotation];
  endfunction

  // Slips after acquisition from reset, where the equalizer picks its own
  // output order and centre tap. The source polarization and symbol shift of
  // each output are those that agree best over the first blocks.
  task automatic count_slips_aligned(string name, int block, int allowed, int max_shift);
    int fd = open_read(name);
    int m;
    int q                    [NPOL];
    int first = -1;
    int sent                 [NPOL] [$];
    int usable;
    int blocks;
    while ($fscanf(
        fd, "%d %d %d\n", m, q[0], q[1]
    ) == 3) begin
      if (first < 0) first = m;
      if (m / S >= u_mon.count) break;
      for (int p = 0; p < NPOL; p++) sent[p].push_back(q[p]);
    end
    $fclose(fd);
    usable = sent[0].size() - 2 * max_shift;
    blocks = usable / block;
    check_id(blocks > 16, {stem(name), ".none"}, $sformatf("%0d blocks to count slips on", blocks));
    if (blocks <= 16) return;
    for (int p = 0; p < NPOL; p++) begin
      int best_votes = -1;
      int best_source = 0;
      int best_shift = 0;
      int rotation;
      int previous;
      for (int source = 0; source < NPOL; source++) begin
        for (int shift = -max_shift; shift <= max_shift; shift++) begin
          int total = 0;
          for (int k = 0; k < 16; k++)
          total += block_votes(
              first + max_shift + k * block, block, p, source, shift - first, sent, rotation
          );
          if (total > best_votes) begin
            best_votes  = total;
            best_source = source;
            best_shift  = shift;
          end
        end
      end
      slips[p] = 0;
      previous = -1;
      for (int k = 0; k < blocks; k++) begin
        void'(block_votes(
            first + max_shift + k * block, block, p, best_source, best_shift - first, sent, rotation
        ));
        if (previous >= 0 && rotation != previous) slips[p]++;
        previous = rotation;
      end
      $display("tb_top_lock: pol %0d from sent pol %0d shifted %0d, %0d of %0d agree at first", p,
               best_source, best_shift, best_votes, 16 * block);
      $display("tb_top_lock: pol %0d %0d slips in %0d blocks of %0d symbols", p, slips[p], blocks,
               block);
      check_id(best_votes > 16 * block / 2, pol_id({stem(name), ".align"}, p), $sformatf(
               "pol %0d: no alignment agrees with the transmitted symbols", p));
      check_id(slips[p] <= allowed, pol_id(stem(name), p), $sformatf(
               "pol %0d: %0d slips, %0d allowed", p, slips[p], allowed));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Bit errors after the lock against the SNR of the model
  // ---------------------------------------------------------------------------
  int llr_marked = 0;

  // erfc by Abramowitz and Stegun 7.1.26, within 1.5e-7
  function automatic real erfc_of(real x);
    real t = 1.0 / (1.0 + 0.3275911 * x);
    real poly = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 + t * (-1.453152027 +
        t * 1.061405429))));
    return poly * $exp(-x * x);
  endfunction

  // Bit error rate of Gray 16-QAM at an SNR in dB, doubled for the
  // differential decoding, which turns one symbol error into two
  function automatic real ber_16qam(real snr_db);
    real snr = 10.0 ** (snr_db / 10.0);
    return 2.0 * 0.375 * erfc_of($sqrt(snr / 10.0));
  endfunction

  // Transmitted bits of output symbol m, polarization p, from source pol
  // source shifted by shift symbols; the block repeats every sent.size() symbols
  function automatic bit [3:0] sent_bits(ref bit [7:0] sent[$], input int m, input int source,
                                         input int shift);
    int period = sent.size();
    int index = ((m + shift) % period + period) % period;
    return source ? sent[index][7:4] : sent[index][3:0];
  endfunction

  function automatic int agree(ref bit [7:0] sent[$], input int first, input int count, input int p,
                               input int source, input int shift);
    int total = 0;
    for (int m = first; m < first + count; m++) begin
      bit [3:0] want = sent_bits(sent, m, source, shift);
      for (int b = 0; b < 4; b++) begin
        logic signed [W_LLR-1:0] l = u_mon.llr(m / S, p, m % S, b);
        if (l != 0 && (l < 0) == want[b]) total++;
      end
    end
    return total;
  endfunction

  // The source and shift of each output are those that agree best with the
  // last symbols captured, searched over [LO, HI]. Errors are counted over
  // WORDS LLR words from the one kept by llrmark, and may be at most MARGIN
  // times the rate at 0.5 dB below SNR_DB, plus a few. SNR_DB is the
  // demapper-input SNR that the generator takes from the model, and the
  // 0.5 dB is the shortfall that a lock may leave.
  task automatic ber_after_lock(string name, int words, int lo, int hi, real margin, real snr_db);
    int          fd = open_read(name);
    int          period;
    string       xb;
    string       yb;
    bit    [7:0] sent                            [$];
    int          total = u_mon.count * S;
    int          tail = 1024;
    int          first = llr_marked * S;
    int          last = (llr_marked + words) * S;
    int          bits = 0;
    int          bad = 0;
    real         rate;
    int          allowed;
    void'($fscanf(fd, "%d\n", period));
    while ($fscanf(
        fd, "%s %s\n", xb, yb
    ) == 2) begin
      bit [7:0] v;
      for (int b = 0; b < 4; b++) begin
        v[b]   = xb[b] == "1";
        v[4+b] = yb[b] == "1";
      end
      sent.push_back(v);
    end
    $fclose(fd);
    check_id(sent.size() == period, {stem(name), ".period"}, $sformatf(
             "%s: %0d of %0d symbols", name, sent.size(), period));
    check_id(last <= total - tail, {stem(name), ".span"}, $sformatf(
             "BER words end at symbol %0d, past the alignment block at %0d", last, total - tail));
    if (sent.size() != period || last > total - tail) return;
    for (int p = 0; p < NPOL; p++) begin
      int best = -1;
      int best_source = 0;
      int best_shift = 0;
      for (int source = 0; source < NPOL; source++) begin
        for (int shift = lo; shift <= hi; shift++) begin
          int votes = agree(sent, total - tail, 32, p, source, shift);
          if (votes > best) begin
            best        = votes;
            best_source = source;
            best_shift  = shift;
          end
        end
      end
      best = agree(sent, total - tail, tail, p, best_source, best_shift);
      $display(
          "tb_top_lock: pol %0d from sent pol %0d shifted %0d, %0d of %0d bits agree at the end",
          p, best_source, best_shift, best, 4 * tail);
      check_id(best > 4 * tail * 9 / 10, pol_id({stem(name), ".align"}, p), $sformatf(
               "pol %0d: no alignment agrees at the end", p));
      for (int m = first; m < last; m++) begin
        bit [3:0] want = sent_bits(sent, m, best_source, best_shift);
        for (int b = 0; b < 4; b++) begin
          logic signed [W_LLR-1:0] l = u_mon.llr(m / S, p, m % S, b);
          bits++;
          if (l == 0 || (l < 0) != want[b]) bad++;
        end
      end
    end
    rate    = ber_16qam(snr_db - 0.5);
    allowed = int'(margin * rate * bits) + 8;
    $display(
        "tb_top_lock: %0d bit errors in %0d bits from LLR word %0d (BER %0.2e), %0d allowed at %0.2f dB",
        bad, bits, llr_marked, real'(bad) / bits, allowed, snr_db);
    check_id(bits > 0, {stem(name), ".none"}, "no bit to check");
    check_id(bad <= allowed, stem(name), $sformatf(
             "%0d bit errors in %0d bits after the lock, %0d allowed at %0.2f dB",
             bad,
             bits,
             allowed,
             snr_db
             ));
  endtask

  // Every slip counted against the transmitted symbols is also a candidate
  task automatic compare_slips();
    logic [31:0] data[NPOL];
    u_apb.read(AW'(A_SLIP_X), data[0]);
    u_apb.read(AW'(A_SLIP_Y), data[1]);
    for (int p = 0; p < NPOL; p++) begin
      $display("tb_top_lock: pol %0d SLIP register %0d, counted %0d", p, data[p], slips[p]);
      check_id(data[p] >= slips[p], pol_id("slip_register", p), $sformatf(
               "pol %0d: %0d slips counted, SLIP register %0d", p, slips[p], data[p]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Loop probes
  // ---------------------------------------------------------------------------
  // Hierarchical reads of the loop states, printed every few words by the
  // probe command. The phase-search advance and metric are summed between
  // two lines. The metric sits inside a hierarchical block of the Verilator
  // build, so it is read in the simulator only.
  localparam int NSEG_CPR = ib_cpr_pkg::NSEG;

  bit     probe_on = 1'b0;
  longint probe_advance          [NPOL];
  int     probe_reports = 0;
  longint probe_metric           [NPOL];
  int     probe_metric_count = 0;
  int     probe_slips            [NPOL];
  real    probe_snr              [NPOL];
  int     probe_windows = 0;

  always @(posedge clk) begin
    if (probe_on && u_dut.u_cfo.u_fine.diff_valid_r) begin
      for (int p = 0; p < NPOL; p++)
      for (int i = 0; i < NSEG_CPR; i++)
      probe_advance[p] += longint'($signed(u_dut.u_cfo.u_fine.diff_r[p][i]));
      probe_reports++;
    end
    if (probe_on && u_dut.cpr_sts.slip != '0)
      for (int p = 0; p < NPOL; p++) probe_slips[p] += int'(u_dut.cpr_sts.slip[p]);
    if (probe_on && u_dut.snr_sts.valid) begin
      for (int p = 0; p < NPOL; p++)
      probe_snr[p] += real'($signed(u_dut.snr_sts.snr_db[p])) / 256.0;
      probe_windows++;
    end
  end

`ifndef VERILATOR
  for (genvar p = 0; p < NPOL; p++) begin : g_probe_metric
    always @(posedge clk) begin
      if (probe_on && u_dut.u_cpr.o_valid) begin
        automatic longint least = -1;
        for (int b = 0; b < BPS_FINE; b++) begin
          automatic
          longint
          value = longint'(u_dut.u_cpr.g_pol[p].u_pol.g_fine_min[0].u_argmin.i_value[b]);
          if (least < 0 || value < least) least = value;
        end
        probe_metric[p] += least;
      end
    end
  end

  always @(posedge clk) if (probe_on && u_dut.u_cpr.o_valid) probe_metric_count++;
`endif

  function automatic real tap_energy(int row);
    real total = 0.0;
    for (int f = 2 * row; f < 2 * row + 2; f++)
    for (int k = 0; k < EQ_TAPS_MAX; k++)
    for (int c = 0; c < 2; c++) begin
      real value = real'($signed(u_dut.u_eq.u_adapt.o_taps[f][k][c])) / 16384.0;
      total += value * value;
    end
    return total;
  endfunction

  // Frequencies in MHz at 60 GBd
  function automatic real freq_mhz(logic [31:0] code);
    return real'($signed(code)) / 4294967296.0 * 60000.0;
  endfunction

  task automatic probe_line();
    for (int p = 0; p < NPOL; p++) begin
      real residual = 0.0;
      real metric = 0.0;
      real snr = 0.0;
      if (probe_reports > 0)
        residual = real'(probe_advance[p]) / probe_reports / 2048.0 / S * 60000.0;
      if (probe_metric_count > 0) metric = real'(probe_metric[p]) / probe_metric_count;
      if (probe_windows > 0) snr = probe_snr[p] / probe_windows;
      $display(
          "tb_top_lock: probe word %0d pol %0d eq err %0d sig %0d taps %0.4f mode %0d gear %0d rde %0d sep %0d tr period %0d cfo nco %0.3f MHz est %0.3f MHz track %0d mode %0d gear %0d keep %0d residual %0.3f MHz metric %0.1f slips %0d snr %0.2f dB",
          words_played(), p, u_dut.u_eq.o_sts.err_pow[p], u_dut.u_eq.o_sts.sig_pow[p], tap_energy(p
          ), u_dut.u_eq.o_sts.mode, u_dut.u_eq.u_adapt.u_mode.o_gear,
          u_dut.u_eq.u_adapt.u_mode.o_rde, u_dut.u_eq.o_sts.sep, u_dut.u_tr.o_sts.period, freq_mhz(
          u_dut.u_cfo.o_sts.freq), freq_mhz(u_dut.u_cfo.o_sts.est[p]), u_dut.u_cfo.u_loop.o_track,
          u_dut.u_cfo.u_loop.mode_r, u_dut.u_cfo.u_loop.gear_r, u_dut.u_cfo.o_sts.keep, residual,
          metric, probe_slips[p], snr);
      probe_advance[p] = 0;
      probe_metric[p]  = 0;
      probe_slips[p]   = 0;
      probe_snr[p]     = 0.0;
    end
    probe_reports      = 0;
    probe_metric_count = 0;
    probe_windows      = 0;
  endtask

  task automatic probe_loops(int every);
    int next = every;
    for (int p = 0; p < NPOL; p++) begin
      probe_advance[p] = 0;
      probe_metric[p]  = 0;
      probe_slips[p]   = 0;
      probe_snr[p]     = 0.0;
    end
    probe_on = 1'b1;
    while (u_adc.busy) begin
      if (words_played() >= next) begin
        probe_line();
        next += every;
      end
      @(posedge clk);
    end
    probe_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Single SNR_EST reads and the scale of the same estimate
  // ---------------------------------------------------------------------------
  localparam logic [11:0] A_DM_SCALE_RD = 12'h1C8;
  localparam logic [11:0] A_CFO_EST = 12'h148;
  localparam real SCALE_LIMIT = 65535.0;

  int    single_seen  [NPOL];
  string single_group [   $];
  int    single_hits  [   $];
  int    single_reads [   $];
  int    single_hits_x[   $];
  int    single_hits_y[   $];

  task automatic snapshot_snr(output logic [31:0] data);
    u_apb.write(AW'(A_STATS_CTRL), 32'h1);
    u_apb.read(AW'(A_SNR_EST), data);
  endtask

  function automatic int single_index(string group);
    foreach (single_group[i]) if (single_group[i] == group) return i;
    single_group.push_back(group);
    single_hits.push_back(0);
    single_reads.push_back(0);
    single_hits_x.push_back(0);
    single_hits_y.push_back(0);
    return single_group.size() - 1;
  endfunction

  // One snapshot of SNR_EST, counted within [LO, HI] per polarization. The
  // sliding sums change little from one window to the next, and two
  // estimates in a row can be equal, so the script times the snapshot
  // instead of waiting for a change.
  task automatic snr_single(string name, int lo[NPOL], int hi[NPOL]);
    logic [31:0] data;
    int          index = single_index(group_now);
    snapshot_snr(data);
    for (int p = 0; p < NPOL; p++) begin
      int value = p ? $signed(data[31:16]) : $signed(data[15:0]);
      bit hit = value >= lo[p] && value <= hi[p];
      single_seen[p] = value;
      single_reads[index]++;
      if (hit) begin
        single_hits[index]++;
        if (p) single_hits_y[index]++;
        else single_hits_x[index]++;
      end
      $display("tb_top_lock: %s pol %0d SNR_EST %0.2f dB at word %0d, within %0.2f to %0.2f: %0d",
               name, p, value / 256.0, words_played(), lo[p] / 256.0, hi[p] / 256.0, hit);
    end
  endtask

  // DM_SCALE_RD against the scale of the estimate last read. With P the mean
  // decided power of the same span in squared grid units, the scale is
  // 2 / E = 2 SNR / P, or 8192 SNR / P in Q4.12, and saturates at 65535.
  task automatic scale_single(string name, real power[NPOL], int tolerance_mdb);
    logic [31:0] data;
    u_apb.read(AW'(A_DM_SCALE_RD), data);
    for (int p = 0; p < NPOL; p++) begin
      real scale = real'(p ? data[31:16] : data[15:0]);
      real expected = 8192.0 * $pow(10.0, single_seen[p] / 2560.0) / power[p];
      real diff;
      if (expected > SCALE_LIMIT) expected = SCALE_LIMIT;
      diff = (scale > 0.0) ? 10.0 * $log10(scale / expected) : -99.0;
      $display("tb_top_lock: %s pol %0d DM_SCALE_RD %0.0f, %0.0f from SNR_EST %0.2f dB and P %0.3f",
               name, p, scale, expected, single_seen[p] / 256.0, power[p]);
      check_id(
          diff <= tolerance_mdb / 1000.0 && -diff <= tolerance_mdb / 1000.0, pol_id(name, p),
          $sformatf(
          "%s pol %0d: DM_SCALE_RD %0.0f is %0.3f dB from %0.0f", name, p, scale, diff, expected));
    end
  endtask

  // Fraction of single reads within the bound, in the current group
  task automatic snr_fraction(int least_permil);
    int index = single_index(group_now);
    int reads = single_reads[index];
    int hits = single_hits[index];
    $display(
        "tb_top_lock: summary %s: %0d of %0d single reads within the bound (%0.1f %%), X %0d, Y %0d, %0.1f %% required",
        group_now, hits, reads, reads ? 100.0 * hits / reads : 0.0, single_hits_x[index],
        single_hits_y[index], least_permil / 10.0);
    check_id(reads > 0, {group_now, "_single.none"}, $sformatf("%s: no single read", group_now));
    check_id(1000 * hits >= least_permil * reads, {group_now, "_single"}, $sformatf(
             "%s: %0d of %0d single reads within the bound, %0.1f %% required",
             group_now,
             hits,
             reads,
             least_permil / 10.0
             ));
  endtask

  // ---------------------------------------------------------------------------
  // NCO and lock held over a stretch of words
  // ---------------------------------------------------------------------------
  longint nco_mark;

  task automatic mark_nco(string name);
    logic [31:0] data;
    u_apb.read(AW'(A_CFO_EST), data);
    nco_mark = longint'($signed(data));
    $display("tb_top_lock: %s CFO_EST %0d at word %0d", name, nco_mark, words_played());
  endtask

  // Until COUNT words from now, every STATUS read shows the masked bits equal
  // to DATA and every CFO_EST read lies within TOLERANCE of the mark
  task automatic hold_nco(int count, logic [31:0] expected, logic [31:0] mask, longint tolerance,
                          string name);
    logic   [31:0] status;
    logic   [31:0] data;
    longint        value;
    longint        worst = 0;
    int            reads = 0;
    int            bad_status = -1;
    int            bad_nco = -1;
    int            base = words_played();
    while (words_played() - base < count && u_adc.busy) begin
      u_apb.read(AW'(A_STATUS_REG), status);
      u_apb.read(AW'(A_CFO_EST), data);
      value = longint'($signed(data)) - nco_mark;
      if (value < 0) value = -value;
      if (value > worst) worst = value;
      if ((status & mask) != (expected & mask) && bad_status < 0) begin
        bad_status = words_played() - base;
        $display("tb_top_lock: %s STATUS 0x%08h at word %0d after the start", name, status,
                 bad_status);
      end
      if (value > tolerance && bad_nco < 0) begin
        bad_nco = words_played() - base;
        $display("tb_top_lock: %s CFO_EST %0d at word %0d after the start, mark %0d", name,
                 $signed(data), bad_nco, nco_mark);
      end
      reads++;
    end
    $display(
        "tb_top_lock: %s: %0d reads over %0d words, CFO_EST at most %0d from the mark, %0d allowed",
        name, reads, words_played() - base, worst, tolerance);
    check_id(
        reads > 0 && words_played() - base >= count, {name, ".play"}, $sformatf(
        "%s: play ended %0d words after the start, before %0d", name, words_played() - base, count
        ));
    check_id(bad_status < 0, {name, ".status"}, $sformatf(
             "%s: STATUS off 0x%08h under 0x%08h from word %0d", name, expected, mask, bad_status));
    check_id(bad_nco < 0, {name, ".nco"}, $sformatf(
             "%s: CFO_EST moved %0d from the mark by word %0d", name, worst, bad_nco));
  endtask

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------
  // The generator writes script.txt, one command a line:
  //
  //   rst CYCLES                       chip reset
  //   load FILE                        ADC words for the following plays
  //   prog FILE                        register writes, "ADDR DATA" per line
  //   w ADDR DATA                      write, no error expected
  //   r ADDR DATA MASK                 read and compare under the mask
  //   play COUNT | playbg COUNT        send words, in the background for playbg
  //   waitdone                         wait for a background play to end
  //   wait CYCLES                      idle clocks
  //   waitw WORDS                      wait until WORDS words of the play were sent
  //   flush CYCLES                     wait until no LLR word came for CYCLES clocks
  //   clear                            forget captured LLR words
  //   field ADDR SHIFT WIDTH SIGNED LO HI NAME
  //                                    field within [LO, HI]
  //   poll ADDR DATA MASK LIMIT NAME EARLIEST
  //                                    read until equal, within LIMIT words of the
  //                                    play and not before EARLIEST
  //   pollrel ADDR DATA MASK LIMIT NAME
  //                                    the same, counted from now
  //   snrmean COUNT LOX HIX LOY HIY    mean SNR_EST over COUNT windows, Q8.8
  //   snrmark COUNT                    keep the mean SNR_EST over COUNT windows
  //   snrcmp COUNT TOL NAME            mean SNR_EST within TOL (Q8.8) of the mark
  //   snrlock WAIT COUNT TARGET        keep the mean SNR_EST over COUNT windows from WAIT
  //                                    words on, and over COUNT windows from word TARGET
  //   snrfinal COUNT TOL NAME TNAME    mean SNR_EST within TOL (Q8.8) of both values kept
  //                                    by snrlock, NAME after the lock, TNAME at the target
  //   ber FILE ALLOWED WORDS           hard decisions against transmitted bits, compared
  //                                    up to LLR word WORDS - 1 at least
  //   slips FILE BLOCK ALLOWED         count slips against transmitted quadrants
  //   slipcmp                          SLIP_X and SLIP_Y at least the counted slips
  //   show ADDR NAME                   print a register, no check
  //   slipsalign FILE BLOCK ALLOWED SHIFT
  //                                    slips after the best polarization and shift
  //   mark                             keep the play position
  //   pollm ADDR DATA MASK LIMIT NAME EARLIEST
  //                                    poll, counted from the mark
  //   pollchg ADDR DATA MASK LIMIT NAME
  //                                    read until the masked value differs from DATA
  //   irq LEVEL                        o_irq at LEVEL
  //   rstacc CYCLES ADDR DATA MASK     chip reset with a read held across its release
  //   group NAME                       group of the lock times and SNR reads that follow
  //   polllock ADDR DATA MASK LIMIT NAME
  //                                    poll within LIMIT words of the play, lock time kept
  //   polllockfield ADDR DATA MASK LIMIT NAME FADDR SHIFT WIDTH LO HI FNAME
  //                                    polllock, then a field of FADDR read in the same
  //                                    poll, unsigned, within [LO, HI]
  //   locksummary                      worst and median lock time per group and in all
  //   nolock ADDR MASK LIMIT NAME      masked bits clear in every read up to word LIMIT
  //   nolockrel ADDR MASK WORDS NAME   the same, up to WORDS words from now
  //   llrmark                          keep the count of LLR words captured
  //   berlock FILE WORDS LO HI MARGIN SNR
  //                                    bit errors over WORDS LLR words from the llrmark,
  //                                    aligned over shifts LO to HI, against SNR dB
  //   probe WORDS                      print the loop states every WORDS words of the play
  //   snrone NAME LOX HIX LOY HIY      SNR_EST snapshot, counted within [LO, HI]
  //   scaleone NAME PX PY TOL          DM_SCALE_RD within TOL milli-dB of the scale of the
  //                                    last snrone, P the decided power in grid units
  //   snrfrac PERMIL                   at least PERMIL / 1000 of the snrone reads in bounds
  //   ncomark NAME                     keep CFO_EST
  //   ncohold COUNT DATA MASK TOL NAME STATUS masked equal to DATA and CFO_EST within
  //                                    TOL of the mark, over COUNT words
  initial begin
    int     fd;
    string  command;
    bit     handled;
    string  name;
    int     a;
    int     b;
    int     c;
    int     d;
    int     e;
    longint lo;
    longint hi;

    if (!$value$plusargs("builddir=%s", builddir)) $fatal(1, "tb_top_lock: +builddir missing");
    u_adc.idle(1);
    fd = open_read("script.txt");

    while ($fscanf(
        fd, "%s", command
    ) == 1) begin
      case (command)
        "play": begin
          void'($fscanf(fd, "%d\n", a));
          play_base = u_adc.words_sent;
          u_adc.play(a);
        end
        "playbg": begin
          void'($fscanf(fd, "%d\n", a));
          play_base = u_adc.words_sent;
          fork
            u_adc.play(a);
          join_none
          @(posedge clk);
        end
        "waitw": begin
          void'($fscanf(fd, "%d\n", a));
          wait_words(a);
        end
        "waitrel": begin
          void'($fscanf(fd, "%d\n", a));
          wait_words(words_played() + a);
        end
        "flush": begin
          void'($fscanf(fd, "%d\n", a));
          flush(a);
        end
        "clear": begin
          u_mon.clear();
        end
        "field": begin
          void'($fscanf(fd, "%h %d %d %d %d %d %s\n", a, b, c, d, lo, hi, name));
          check_field(12'(a), b, c, d[0], lo, hi, name);
        end
        "poll": begin
          void'($fscanf(fd, "%h %h %h %d %s %d\n", a, b, c, d, name, e));
          poll(12'(a), b, c, 0, d, e, name);
        end
        "pollrel": begin
          void'($fscanf(fd, "%h %h %h %d %s\n", a, b, c, d, name));
          poll(12'(a), b, c, words_played(), d, 0, name);
        end
        "snrmean": begin
          int lo_x, hi_x, lo_y, hi_y;
          void'($fscanf(fd, "%d %d %d %d %d\n", a, lo_x, hi_x, lo_y, hi_y));
          snr_mean(a, lo_x, hi_x, lo_y, hi_y);
        end
        "snrmark": begin
          void'($fscanf(fd, "%d\n", a));
          read_snr(a, snr_marked);
        end
        "snrcmp": begin
          void'($fscanf(fd, "%d %d %s\n", a, b, name));
          snr_compare(a, b, name);
        end
        "snrlock": begin
          if ($fscanf(fd, "%d %d %d\n", a, b, c) != 3)
            $fatal(1, "tb_top_lock: snrlock takes WAIT COUNT TARGET");
          snr_lock_target(a, b, c);
        end
        "snrfinal": begin
          string target_name;
          if ($fscanf(fd, "%d %d %s %s\n", a, b, name, target_name) != 4)
            $fatal(1, "tb_top_lock: snrfinal takes COUNT TOL NAME TNAME");
          snr_final(a, b, name, target_name);
        end
        "ber": begin
          if ($fscanf(fd, "%s %d %d\n", name, a, b) != 3)
            $fatal(1, "tb_top_lock: ber takes FILE ALLOWED WORDS");
          check_ber(name, a, b);
        end
        "slips": begin
          void'($fscanf(fd, "%s %d %d\n", name, a, b));
          count_slips(name, a, b);
        end
        "slipsalign": begin
          void'($fscanf(fd, "%s %d %d %d\n", name, a, b, c));
          count_slips_aligned(name, a, b, c);
        end
        "mark": begin
          mark_base = words_played();
        end
        "pollm": begin
          void'($fscanf(fd, "%h %h %h %d %s %d\n", a, b, c, d, name, e));
          poll(12'(a), b, c, mark_base, d, e, name);
        end
        "slipcmp": begin
          compare_slips();
        end
        "pollchg": begin
          void'($fscanf(fd, "%h %h %h %d %s\n", a, b, c, d, name));
          poll_change(12'(a), b, c, d, name);
        end
        "irq": begin
          void'($fscanf(fd, "%d\n", a));
          // o_irq is registered behind IRQ_STATUS and IRQ_ENABLE
          repeat (2) @(posedge clk);
          @(negedge clk);
          $display("tb_top_lock: o_irq %b at word %0d, expected %0d", irq, words_played(), a);
          check_id(irq === a[0], "irq", $sformatf("o_irq %b, expected %0d", irq, a));
        end
        "rstacc": begin
          void'($fscanf(fd, "%d %h %h %h\n", a, b, c, d));
          reset_with_access(a, 12'(b), c, d);
        end
        "group": begin
          void'($fscanf(fd, "%s\n", name));
          group_now = name;
        end
        "polllock": begin
          bit hit;
          void'($fscanf(fd, "%h %h %h %d %s\n", a, b, c, d, name));
          poll_lock(12'(a), b, c, d, name, hit);
        end
        "polllockfield": begin
          int    field_addr;
          int    width;
          string field_name;
          void'($fscanf(
              fd,
              "%h %h %h %d %s %h %d %d %d %d %s\n",
              a,
              b,
              c,
              d,
              name,
              field_addr,
              e,
              width,
              lo,
              hi,
              field_name
          ));
          poll_lock_field(12'(a), b, c, d, name, 12'(field_addr), e, width, lo, hi, field_name);
        end
        "nolock": begin
          void'($fscanf(fd, "%h %h %d %s\n", a, b, c, name));
          no_lock(12'(a), b, c, name);
        end
        "nolockrel": begin
          void'($fscanf(fd, "%h %h %d %s\n", a, b, c, name));
          no_lock(12'(a), b, words_played() + c, name);
        end
        "llrmark": begin
          llr_marked = u_mon.count;
          $display("tb_top_lock: %0d LLR words captured at word %0d", llr_marked, words_played());
        end
        "berlock": begin
          real margin;
          real snr_db;
          if ($fscanf(fd, "%s %d %d %d %f %f\n", name, a, b, c, margin, snr_db) != 6)
            $fatal(1, "tb_top_lock: berlock takes FILE WORDS LO HI MARGIN SNR");
          ber_after_lock(name, a, b, c, margin, snr_db);
        end
        "locksummary": begin
          lock_summary();
        end
        "probe": begin
          void'($fscanf(fd, "%d\n", a));
          fork
            automatic int every = a;
            probe_loops(every);
          join_none
        end
        "snrone": begin
          int lo_single[NPOL];
          int hi_single[NPOL];
          void'($fscanf(
              fd, "%s %d %d %d %d\n", name, lo_single[0], hi_single[0], lo_single[1], hi_single[1]
          ));
          snr_single(name, lo_single, hi_single);
        end
        "scaleone": begin
          real power[NPOL];
          void'($fscanf(fd, "%s %f %f %d\n", name, power[0], power[1], a));
          scale_single(name, power, a);
        end
        "snrfrac": begin
          void'($fscanf(fd, "%d\n", a));
          snr_fraction(a);
        end
        "ncomark": begin
          void'($fscanf(fd, "%s\n", name));
          mark_nco(name);
        end
        "ncohold": begin
          void'($fscanf(fd, "%d %h %h %d %s\n", a, b, c, lo, name));
          hold_nco(a, b, c, lo, name);
        end
        "show": begin
          logic [31:0] data;
          void'($fscanf(fd, "%h %s\n", a, name));
          u_apb.read(AW'(a), data);
          $display("tb_top_lock: %s = 0x%08h (%0d) at word %0d", name, data, $signed(data),
                   words_played());
        end
        default: begin
          run_common(fd, command, handled);
          if (!handled) $fatal(1, "tb_top_lock: unknown command %s", command);
        end
      endcase
    end
    $fclose(fd);

    checks += u_apb.checks;
    errors += u_apb.errors + u_mon.unknown_words;
    if (checks > 0 && errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
