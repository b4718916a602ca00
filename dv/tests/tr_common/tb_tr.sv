// =============================================================================
// tb_tr.sv : timing recovery testbench, replays a schedule against the model
// =============================================================================

module tb_tr;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam string TB_NAME = "tb_tr";
  localparam int MAX_CYCLES = 4096;
  localparam int MAX_WORDS = 4096;

  `include "ib_tr_harness.svh"

  localparam int OUT_BITS = NPOL * S * 2 * 2 * W_INTERP;
  localparam int EXP_BITS = OUT_BITS + 16 + 2 + 32;

  // ---------------------------------------------------------------------------
  // Expected words and events of the model
  // ---------------------------------------------------------------------------
  logic   [EXP_BITS-1:0] expect_word  [MAX_WORDS];
  int                    drop_at      [int];
  longint                tone_at      [int];
  longint                period_at    [int];
  int                    nwords;
  bit                    debug = 1'b0;

  // The schedules leave the loop bits clear, so the NCO runs as preset and
  // the model needs no loop
  task automatic read_script();
    int     fd;
    string  kind;
    int     t;
    longint value;
    open_seed_folder();
    read_sizes("counts.txt", {MAX_CYCLES, MAX_WORDS, MAX_CFGS});
    nwords = sizes[1];
    read_schedule(sizes[2]);
    if (nwords > 0) $readmemh(path("exp_words.hex"), expect_word, 0, nwords - 1);
    fd = open_read("exp_events.txt");
    while ($fscanf(
        fd, "%s %d %d", kind, t, value
    ) == 3) begin
      case (kind)
        "D":     drop_at[t] = int'(value);
        "T":     tone_at[t] = value;
        "P":     period_at[t] = value;
        default: $fatal(1, "bad event %s", kind);
      endcase
    end
    $fclose(fd);
    debug = $test$plusargs("debug");
  endtask

  // ---------------------------------------------------------------------------
  // Checks of one clock
  // ---------------------------------------------------------------------------
  int word_index = 0;

  function automatic void show_difference(logic [EXP_BITS-1:0] e);
    for (int p = 0; p < NPOL; p++) begin
      for (int s = 0; s < S; s++) begin
        for (int h = 0; h < 2; h++) begin
          if (out_data[p][s][h] !== e[((p*S+s)*2+h)*2*W_INTERP+:2*W_INTERP]) begin
            $display("  pol %0d symbol %0d interp %0d: %0d %0d, expected %0d %0d", p, s, h,
                     out_data[p][s][h].re, out_data[p][s][h].im,
                     $signed(e[((p*S+s)*2+h)*2*W_INTERP+:W_INTERP]),
                     $signed(e[((p*S+s)*2+h)*2*W_INTERP+W_INTERP+:W_INTERP]));
          end
        end
      end
    end
  endfunction

  task automatic check_cycle(int t);
    logic [EXP_BITS-1:0] e;
    int                  drop_expect;
    drop_expect = drop_at.exists(t) ? drop_at[t] : 0;
    check(sts.drop === (drop_expect != 0) && int'(sts.drop_count) == drop_expect, $sformatf(
          "clock %0d: drop %0b count %0d, expected %0d", t, sts.drop, sts.drop_count, drop_expect));

    if (sts.tone_valid !== tone_at.exists(t)) begin
      fail($sformatf("clock %0d: tone valid %0b, expected %0b", t, sts.tone_valid, tone_at.exists(t)
           ));
    end
    if (tone_at.exists(t)) begin
      check(sts.tone === 32'(tone_at[t]), $sformatf(
            "clock %0d: tone %08x, expected %08x", t, sts.tone, 32'(tone_at[t])));
    end
    if (period_at.exists(t)) begin
      check(sts.period === 32'(period_at[t]), $sformatf(
            "clock %0d: period %08x, expected %08x", t, sts.period, 32'(period_at[t])));
    end

    e = (word_index < nwords) ? expect_word[word_index] : '0;
    if (debug && (out_valid || sts.drop)) begin
      $display("clock %0d: valid %0b drop %0d", t, out_valid, sts.drop_count);
    end

    // One check per output word, which may fail on several counts
    if (out_valid) begin
      if (word_index >= nwords) begin
        check(1'b0, $sformatf("clock %0d: output word beyond the %0d expected", t, nwords));
      end else begin
        check(int'(e[OUT_BITS+18+:32]) == t, $sformatf(
              "clock %0d: word %0d expected at clock %0d", t, word_index, e[OUT_BITS+18+:32]));
        if (out_data !== e[OUT_BITS-1:0]) begin
          fail($sformatf("clock %0d: word %0d data differs", t, word_index));
          show_difference(e);
        end
        if (out_sat !== e[OUT_BITS+:16] || out_side !== e[OUT_BITS+16+:2]) begin
          fail($sformatf(
               "clock %0d: word %0d sat %0d side %0d, expected %0d %0d",
               t,
               word_index,
               out_sat,
               out_side,
               e[OUT_BITS+:16],
               e[OUT_BITS+16+:2]
               ));
        end
      end
      word_index++;
    end else if (word_index < nwords && int'(e[OUT_BITS+18+:32]) == t) begin
      fail($sformatf("clock %0d: word %0d missing", t, word_index));
      word_index++;
    end
  endtask

  task automatic check_totals();
    if (word_index != nwords) fail($sformatf("%0d output words, expected %0d", word_index, nwords));
    if (nwords == 0) fail("no output word expected");
    $display("%s: %0d output words", TB_NAME, word_index);
  endtask

  initial replay();

endmodule
