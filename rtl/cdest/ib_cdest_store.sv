// =============================================================================
// ib_cdest_store.sv : shift-register working store of the transform
// =============================================================================

module ib_cdest_store
  import ib_pkg::*;
  import ib_cdest_pkg::*;
(
  input  logic                i_clk,
  input  shift_e              i_shift,
  input  gen_row_t [RMAX-1:0] i_rows,
  output gen_row_t [RMAX-1:0] o_chain,
  output gen_row_t [     3:0] o_seg4,
  output gen_row_t [RMAX-1:0] o_seg7
);

  localparam int SEG4 = NROW / 4;
  localparam int SEG7 = (N7 == 7) ? NROW / 7 : 1;

  // Data only, no reset: every row is written by the fill before it is read
  gen_row_t [NROW-1:0] rows_r;
  gen_row_t [NROW-1:0] rows_nxt;

  // ---------------------------------------------------------------------------
  // Shift
  // ---------------------------------------------------------------------------
  always_comb begin
    rows_nxt = rows_r;
    unique case (i_shift)
      SHIFT_CHAIN4: begin
        for (int i = 0; i < NROW - 4; i++) rows_nxt[i] = rows_r[i+4];
        for (int j = 0; j < 4; j++) rows_nxt[NROW-4+j] = i_rows[j];
      end
      SHIFT_SEG4: begin
        for (int j = 0; j < 4; j++) begin
          for (int i = 0; i < SEG4 - 1; i++) rows_nxt[j*SEG4+i] = rows_r[j*SEG4+i+1];
          rows_nxt[j*SEG4+SEG4-1] = i_rows[j];
        end
      end
      SHIFT_OUT: begin
        for (int i = 0; i < NROW - OUT_ROWS; i++) rows_nxt[i] = rows_r[i+OUT_ROWS];
        for (int j = 0; j < OUT_ROWS; j++) rows_nxt[NROW-OUT_ROWS+j] = i_rows[j];
      end
      SHIFT_CHAIN7: begin
        if (N7 == 7) begin
          for (int i = 0; i < NROW - RMAX; i++) rows_nxt[i] = rows_r[i+RMAX];
          for (int j = 0; j < RMAX; j++) rows_nxt[NROW-RMAX+j] = i_rows[j];
        end
      end
      SHIFT_SEG7: begin
        if (N7 == 7) begin
          for (int j = 0; j < RMAX; j++) begin
            for (int i = 0; i < SEG7 - 1; i++) rows_nxt[j*SEG7+i] = rows_r[j*SEG7+i+1];
            rows_nxt[j*SEG7+SEG7-1] = i_rows[j];
          end
        end
      end
      default: rows_nxt = rows_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    rows_r <= rows_nxt;
  end

  // ---------------------------------------------------------------------------
  // Heads
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int j = 0; j < RMAX; j++) begin
      o_chain[j] = rows_r[j];
      o_seg7[j]  = (N7 == 7) ? rows_r[j*SEG7] : rows_r[0];
    end
    for (int j = 0; j < 4; j++) o_seg4[j] = rows_r[j*SEG4];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (NROW % 4 == 0 && NROW % RMAX == 0)
    else $fatal(1, "store rows %0d do not split into segments", NROW);
    assert (OUT_ROWS >= 1 && OUT_ROWS * ROW == G_COEF && OUT_ROWS <= RMAX)
    else $fatal(1, "bank writes of %0d do not fill whole rows", G_COEF);
  end

  if (N7 != 7) begin : g_no_radix7
    a_no_radix7_shift :
    assert property (@(posedge i_clk) !(i_shift inside {SHIFT_CHAIN7, SHIFT_SEG7}));
  end
`endif

endmodule
