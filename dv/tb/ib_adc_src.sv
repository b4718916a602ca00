// =============================================================================
// ib_adc_src.sv : ADC source BFM with gap patterns
// =============================================================================

module ib_adc_src
  import ib_pkg::*;
#(
  parameter int WORD_BITS = NLANE * P * W_ADC
) (
  input  logic                 i_clk,
  output logic                 o_valid,
  output logic [WORD_BITS-1:0] o_adc
);

  // ---------------------------------------------------------------------------
  // Gap patterns
  // ---------------------------------------------------------------------------
  typedef enum int {
    GAP_NONE,
    GAP_PERIODIC,
    GAP_RANDOM,
    GAP_BURST,
    GAP_LIST
  } gap_e;

  logic        [WORD_BITS-1:0] words                        [$];
  gap_e                        gap_mode = GAP_NONE;
  int                          gap_on = 1;
  int                          gap_period = 1;
  int unsigned                 gap_state = 1;
  int                          gap_duty_ppm = 1000000;
  bit                          gap_cycles                   [int];
  bit                          repeat_file = 1'b0;
  bit                          busy = 1'b0;
  int                          cycle = 0;
  int                          words_sent = 0;
  int unsigned                 filler_state = 32'h1234_5678;

  initial begin
    o_valid = 1'b0;
    o_adc   = '0;
  end

  // xorshift32, the same on every simulator
  function automatic int unsigned xorshift(int unsigned x);
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic bit cycle_valid();
    case (gap_mode)
      GAP_PERIODIC, GAP_BURST: return (cycle % gap_period) < gap_on;
      GAP_RANDOM: begin
        gap_state = xorshift(gap_state);
        return (gap_state % 1000000) < gap_duty_ppm;
      end
      GAP_LIST:                return !gap_cycles.exists(cycle);
      default:                 return 1'b1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  task automatic load(string path);
    int                    fd;
    string                 line;
    logic  [WORD_BITS-1:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "adc_src: cannot open %s", path);
    words.delete();
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%h", word) != 1) $fatal(1, "adc_src: bad line in %s: %s", path, line);
      words.push_back(word);
    end
    $fclose(fd);
    if (words.size() == 0) $fatal(1, "adc_src: no word in %s", path);
  endtask

  task automatic set_gaps_none();
    gap_mode = GAP_NONE;
  endtask

  // on valid cycles out of every period (22 of 23 is 95.7 percent)
  task automatic set_gaps_periodic(int on, int period);
    gap_mode   = GAP_PERIODIC;
    gap_on     = on;
    gap_period = period;
  endtask

  task automatic set_gaps_random(int seed, int duty_ppm);
    gap_mode     = GAP_RANDOM;
    gap_state    = (seed == 0) ? 32'h9e37_79b9 : seed;
    gap_duty_ppm = duty_ppm;
  endtask

  task automatic set_gaps_burst(int on, int off);
    gap_mode   = GAP_BURST;
    gap_on     = on;
    gap_period = on + off;
  endtask

  // Gaps on the listed cycles, counted from the start of play
  task automatic set_gaps_list(int gaps[$]);
    gap_mode = GAP_LIST;
    gap_cycles.delete();
    foreach (gaps[i]) gap_cycles[gaps[i]] = 1'b1;
  endtask

  task automatic set_repeat(bit on);
    repeat_file = on;
  endtask

  // Send count words (all of the file if count < 0), gaps included
  task automatic play(int count = -1);
    int index;
    int sent;
    if (count < 0) count = words.size();
    busy  = 1'b1;
    index = 0;
    sent  = 0;
    cycle = 0;
    while (sent < count) begin
      @(posedge i_clk);
      if (cycle_valid()) begin
        if (index >= words.size()) begin
          if (!repeat_file) $fatal(1, "adc_src: file ends after %0d words", words.size());
          index = 0;
        end
        o_valid <= 1'b1;
        o_adc   <= words[index];
        index++;
        sent++;
        words_sent++;
      end else begin
        // Gaps carry noise, to catch data taken without valid
        filler_state = xorshift(filler_state);
        o_valid <= 1'b0;
        o_adc   <= {(WORD_BITS + 31) / 32{filler_state}};
      end
      cycle++;
    end
    @(posedge i_clk);
    o_valid <= 1'b0;
    busy = 1'b0;
  endtask

  // Idle cycles with valid low
  task automatic idle(int cycles);
    repeat (cycles) begin
      @(posedge i_clk);
      o_valid <= 1'b0;
    end
  endtask

endmodule
