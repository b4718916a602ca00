// =============================================================================
// ib_sym_harness.svh : symbol-path unit, control and word replay
// =============================================================================

// Included in the body of the equalizer, CFO and demapper testbenches after
// the packages are imported. The testbench defines IB_SYM_EQ, IB_SYM_CFO or
// IB_SYM_DEMAP for its unit, declares FEED_WORDS besides the parameters of
// the replay harness, and declares the task drive_unit. With FEED_WORDS set,
// data.hex holds one word per word taken, otherwise one word per clock.

`include "ib_replay_harness.svh"

localparam int MAX_TABLE = 16;

// -----------------------------------------------------------------------------
// Unit under test
// -----------------------------------------------------------------------------
logic     rst_n = 1'b0;
logic     valid = 1'b0;
side_t    side = '0;
logic     epoch = 1'b0;
logic     out_valid;
side_t    out_side;
satword_t out_sat;

`ifdef IB_SYM_EQ

localparam int LATENCY = 7;
localparam int W_TABLE = $bits(eq_taps_t);

cinterp_t [NPOL-1:0][S-1:0][1:0] data = '0;
eq_cfg_t                         cfg = '0;
eq_taps_t                        taps = '0;
acq_ctl_t                        acq = '0;
csym_t    [NPOL-1:0][   S-1:0]   out_data;
eq_taps_t                        out_taps;
eq_sts_t                         out_sts;

ib_eq u_dut (
    .i_clk     (clk),
    .i_rst_n   (1'b1),
    .i_dp_rst_n(rst_n),
    .i_valid   (valid),
    .i_data    (data),
    .i_side    (side),
    .i_cfg     (cfg),
    .i_epoch   (epoch),
    .i_taps    (taps),
    .i_acq     (acq),
    .o_valid   (out_valid),
    .o_data    (out_data),
    .o_side    (out_side),
    .o_sat     (out_sat),
    .o_taps    (out_taps),
    .o_sts     (out_sts)
);

`elsif IB_SYM_CFO

localparam int LATENCY = 7;
localparam int W_TABLE = 32;

csym_t    [NPOL-1:0][S-1:0] data = '0;
cfo_cfg_t                   cfg = '0;
logic                       cma_met = 1'b0;
logic                       singular = 1'b0;
acq_ctl_t                   acq = '0;
csym_t    [NPOL-1:0][S-1:0] out_data;
cfo_sts_t                   out_sts;

ib_cfo u_dut (
    .i_clk     (clk),
    .i_rst_n   (1'b1),
    .i_dp_rst_n(rst_n),
    .i_valid   (valid),
    .i_data    (data),
    .i_side    (side),
    .i_cfg     (cfg),
    .i_epoch   (epoch),
    .i_cma_met (cma_met),
    .i_singular(singular),
    .i_acq     (acq),
    .i_phase   ('0),
    .o_valid   (out_valid),
    .o_data    (out_data),
    .o_side    (out_side),
    .o_sat     (out_sat),
    .o_sts     (out_sts)
);

`elsif IB_SYM_DEMAP

localparam int LATENCY = 5;
localparam int W_TABLE = 16;

csym_t    [NPOL-1:0][S-1:0]      data = '0;
dm_cfg_t                         cfg = '0;
snr_ctl_t                        snr_ctl = '0;
llr_t     [NPOL-1:0][S-1:0][3:0] out_data;
snr_sts_t                        out_snr;

ib_demap u_dut (
    .i_clk     (clk),
    .i_rst_n   (1'b1),
    .i_dp_rst_n(rst_n),
    .i_valid   (valid),
    .i_data    (data),
    .i_side    (side),
    .i_cfg     (cfg),
    .i_epoch   (epoch),
    .i_snr_ctl (snr_ctl),
    .o_valid   (out_valid),
    .o_data    (out_data),
    .o_side    (out_side),
    .o_sat     (out_sat),
    .o_snr     (out_snr)
);

`endif

localparam int W_DATA   = $bits(data);
localparam int W_OUT    = $bits(out_data);
localparam int W_EXPECT = W_OUT + 18;

// -----------------------------------------------------------------------------
// Control and words
// -----------------------------------------------------------------------------
logic [W_DATA-1:0] data_mem   [MAX_CYCLES];
int                data_index = 0;
logic              took_word = 1'b0;

// Reset, valid, side epoch, side bank and pending epoch, from bit 0 up
function automatic void drive_control(logic [4:0] control);
  rst_n      = control[0];
  valid      = control[1];
  side.epoch = control[2];
  side.bank  = control[3];
  epoch      = control[4];
endfunction

task automatic drive_cycle(int cycle);
  drive_unit(cycle);
  took_word = rst_n && valid;
  if (!FEED_WORDS) begin
    data = data_mem[cycle];
  end else if (took_word) begin
    data = data_mem[data_index];
    data_index++;
  end else begin
    data = '0;
  end
endtask

// -----------------------------------------------------------------------------
// Schedule against expected words
// -----------------------------------------------------------------------------
// The schedule is sizes.txt (clocks, expected words, table entries), ctrl.hex
// with the control bits above, the unit flags in bits 5 to 7 and the table
// entry in bits 8 to 15, data.hex, table.hex and expect.hex. An expected word
// holds the output, then the side in two bits and the clip count in 16.
logic [        15:0] ctrl_mem   [MAX_CYCLES];
logic [W_EXPECT-1:0] expect_mem [MAX_CYCLES];
logic [ W_TABLE-1:0] table_mem  [ MAX_TABLE];
int                  n_expect = 0;
int                  seen = 0;

task automatic read_schedule();
  read_sizes("sizes.txt", {MAX_CYCLES, MAX_CYCLES, MAX_TABLE});
  n_expect = sizes[1];
  $readmemh(path("ctrl.hex"), ctrl_mem);
  $readmemh(path("data.hex"), data_mem);
  $readmemh(path("expect.hex"), expect_mem);
  $readmemh(path("table.hex"), table_mem);
endtask

// Output valid expected from the latency and the reset
function automatic bit valid_expected(int cycle);
  if (cycle < LATENCY) return 1'b0;
  for (int u = cycle - LATENCY; u < cycle; u++) begin
    if (!ctrl_mem[u][0]) return 1'b0;
  end
  return ctrl_mem[cycle-LATENCY][1];
endfunction

function automatic void show_difference(logic [W_OUT-1:0] expected);
  for (int p = 0; p < NPOL; p++) begin
    for (int s = 0; s < S; s++) begin
`ifdef IB_SYM_DEMAP
      for (int b = 0; b < 4; b++) begin
        if (out_data[p][s][b] != expected[(4*(p*S+s)+b)*W_LLR+:W_LLR]) begin
          $display("  pol %0d symbol %0d bit %0d: %0d, expected %0d", p, s, b, out_data[p][s][b],
                   $signed(expected[(4*(p*S+s)+b)*W_LLR+:W_LLR]));
        end
      end
`else
      if (out_data[p][s] != expected[(p*S+s)*2*W_SYM+:2*W_SYM]) begin
        $display("  pol %0d symbol %0d: %0d %0d, expected %0d %0d", p, s, out_data[p][s].re,
                 out_data[p][s].im, $signed(expected[(p*S+s)*2*W_SYM+:W_SYM]),
                 $signed(expected[(p*S+s)*2*W_SYM+W_SYM+:W_SYM]));
      end
`endif
    end
  end
endfunction

function automatic void check_output(int cycle);
  logic [W_EXPECT-1:0] expected;
  check(out_valid == valid_expected(cycle), $sformatf("cycle %0d: valid %0b", cycle, out_valid));
  if (out_valid && seen < n_expect) begin
    expected = expect_mem[seen];
    check(out_data == W_OUT'(expected), $sformatf("word %0d: output differs", seen));
    check(out_side == expected[W_OUT+:2], $sformatf("word %0d: side differs", seen));
    check(out_sat == expected[W_OUT+2+:16], $sformatf(
          "word %0d: clip count %0d, expected %0d", seen, out_sat, expected[W_OUT+2+:16]));
    if (out_data != W_OUT'(expected)) show_difference(W_OUT'(expected));
  end
  if (out_valid) seen++;
endfunction

function automatic void check_words();
  check(seen == n_expect, $sformatf("%0d output words, expected %0d", seen, n_expect));
  $display("%s: %0d output words", TB_NAME, seen);
endfunction
