// =============================================================================
// ib_fft_count_tree.sv : two-clock sum of lane clip counts
// =============================================================================

module ib_fft_count_tree #(
  parameter int NUM  = 16,
  parameter int WIN  = 4,
  parameter int WOUT = 16
) (
  input  logic                     i_clk,
  input  logic [     1:0]          i_enable,
  input  logic [ NUM-1:0][WIN-1:0] i_count,
  input  logic [WOUT-1:0]          i_carry,
  output logic [WOUT-1:0]          o_sum
);

  // The carry adds one level in the second clock, so the first clock takes
  // the larger half of the levels
  localparam int LEVELS = $clog2(NUM);
  localparam int SPLIT = (LEVELS + 2) / 2;
  localparam int PAD = 1 << LEVELS;
  localparam int WTOP = WIN + LEVELS;

  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    logic [WIN+l-1:0] node[PAD>>l];

    if (l == 0) begin : g_leaf
      for (genvar i = 0; i < PAD; i++) begin : g_node
        assign node[i] = (i < NUM) ? i_count[i%NUM] : '0;
      end
    end else begin : g_sum
      for (genvar i = 0; i < (PAD >> l); i++) begin : g_node
        logic [WIN+l-1:0] sum;
        assign sum = (WIN + l)'(g_level[l-1].node[2*i]) + (WIN + l)'(g_level[l-1].node[2*i+1]);

        if (l == SPLIT) begin : g_reg
          logic [WIN+l-1:0] sum_r;
          always_ff @(posedge i_clk) begin
            if (i_enable[0]) sum_r <= sum;
          end
          assign node[i] = sum_r;
        end else begin : g_comb
          assign node[i] = sum;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable[1]) o_sum <= i_carry + WOUT'(g_level[LEVELS].node[0]);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (NUM < 2 || SPLIT > LEVELS || WTOP >= WOUT) begin : g_bad_size
    $error("ib_fft_count_tree: NUM must be at least 2 and the sum fit WOUT");
  end

`ifndef SYNTHESIS
  localparam int W_REF = WOUT + 1;

  typedef logic [W_REF-1:0] ref_t;

  function automatic ref_t total(logic [NUM-1:0][WIN-1:0] count);
    ref_t sum;
    sum = '0;
    for (int i = 0; i < NUM; i++) begin
      sum += ref_t'(count[i]);
    end
    return sum;
  endfunction

  // Carry plus every lane count of the word, one clock after the second
  // enable, and never past the output width
  a_sum :
  assert property (@(posedge i_clk) i_enable[0] ##1 i_enable[1] |=> $isunknown(
      {$past(i_count, 2), $past(i_carry)}
  ) || (ref_t'(o_sum) == ref_t'($past(
      i_carry
  )) + total(
      $past(i_count, 2)
  )));
`endif

endmodule
