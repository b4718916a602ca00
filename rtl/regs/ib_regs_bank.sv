// =============================================================================
// ib_regs_bank.sv : coefficient bank tag, swap lock and window
// =============================================================================

module ib_regs_bank
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic                 i_dp_active_nxt,
  input  logic     [     31:0] i_word,
  input  logic                 i_ctrl_wr,
  input  logic                 i_host_swap,
  input  logic                 i_gen_swap,
  input  logic                 i_gen_start,
  input  logic                 i_index_wr,
  input  logic                 i_data_wr,
  input  logic                 i_bank_seen,
  output logic                 o_src_gen,
  output logic                 o_window,
  output logic                 o_scan,
  output logic                 o_bank,
  output logic                 o_swap_pending,
  output logic                 o_swap_done,
  output coef_wr_t             o_host_wr,
  output logic                 o_rd_pol,
  output logic     [LOG2N-1:0] o_rd_index,
  output logic                 o_gen_start
);

  localparam int WIN_INDEX_LSB = 0;
  localparam int WIN_POL = 16;
  localparam int WORD_RE_LSB = 0;
  localparam int WORD_IM_LSB = 16;

  logic                 src_r;
  logic                 window_r;
  logic                 scan_r;
  logic                 bank_r;
  logic                 swap_pending_r;
  logic                 gen_start_r;
  logic     [LOG2N-1:0] index_r;
  logic                 pol_r;
  coef_wr_t             host_wr_r;

  // ---------------------------------------------------------------------------
  // Swap and lock
  // ---------------------------------------------------------------------------
  // A generator request while a swap is pending cannot occur, since the
  // generator starts only with no swap pending. It is dropped if it does.
  logic                 swap_now;
  logic                 swap_pending_nxt;
  logic                 bank_match;

  assign bank_match       = (i_bank_seen == bank_r);
  assign swap_now         = i_host_swap || (i_gen_swap && !swap_pending_r);
  assign swap_pending_nxt = i_dp_active_nxt && (swap_now || (swap_pending_r && !bank_match));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_r          <= 1'b0;
      window_r       <= 1'b0;
      scan_r         <= 1'b0;
      bank_r         <= 1'b0;
      swap_pending_r <= 1'b0;
      gen_start_r    <= 1'b0;
    end else begin
      bank_r         <= bank_r ^ swap_now;
      swap_pending_r <= swap_pending_nxt;
      gen_start_r    <= i_gen_start;
      if (i_ctrl_wr) begin
        src_r    <= i_word[CD_CTRL_SRC];
        window_r <= i_word[CD_CTRL_WINDOW];
        scan_r   <= i_word[CD_CTRL_SCAN];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // The index runs through the bins, then on to the other polarization
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r   <= '0;
      pol_r     <= 1'b0;
      host_wr_r <= '0;
    end else begin
      if (i_index_wr) begin
        index_r <= i_word[WIN_INDEX_LSB+:LOG2N];
        pol_r   <= i_word[WIN_POL];
      end else if (i_data_wr) begin
        if (index_r == LOG2N'(N - 1)) begin
          index_r <= '0;
          pol_r   <= !pol_r;
        end else begin
          index_r <= index_r + 1'b1;
        end
      end

      host_wr_r.valid <= i_data_wr;
      if (i_data_wr) begin
        host_wr_r.bank  <= !bank_r;
        host_wr_r.pol   <= pol_r;
        host_wr_r.index <= index_r;
        host_wr_r.re    <= i_word[WORD_RE_LSB+:WF];
        host_wr_r.im    <= i_word[WORD_IM_LSB+:WF];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_src_gen      = src_r;
  assign o_window       = window_r;
  assign o_scan         = scan_r;
  assign o_bank         = bank_r;
  assign o_swap_pending = swap_pending_r;
  assign o_swap_done    = (swap_now && !i_dp_active_nxt) || (swap_pending_r && !swap_pending_nxt);
  assign o_host_wr      = host_wr_r;
  assign o_rd_pol       = pol_r;
  assign o_rd_index     = index_r;
  assign o_gen_start    = gen_start_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Window writes reach the inactive bank only, with the host as owner
  a_host_write_owned :
  assert property (o_host_wr.valid |-> $past(
      !swap_pending_r && !src_r
  ) && o_host_wr.bank == !o_bank);

  a_host_write_unlocked :
  assert property (i_data_wr |-> !swap_pending_r && !src_r && !swap_now);

  a_index_range :
  assert property (32'(index_r) < 32'(N));

  a_bank_change :
  assert property (##1 $changed(o_bank) |-> $past(swap_now));

  a_one_swap :
  assert property (!(i_host_swap && (swap_pending_r || i_gen_swap)));

  a_no_lock_in_reset :
  assert property (!i_dp_active_nxt |=> !swap_pending_r);

  a_gen_start_owned :
  assert property (i_gen_start |-> !swap_pending_r && !i_host_swap);

endmodule
