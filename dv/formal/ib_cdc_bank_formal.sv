// =============================================================================
// ib_cdc_bank_formal.sv : proof wrapper of the coefficient bank swap
// =============================================================================

module ib_cdc_bank_formal
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input logic        i_clk,
  input logic        i_cfg_rst_n,
  input logic        i_dp_active_nxt,
  input logic        i_valid,
  input logic        i_epoch,
  input logic [31:0] i_word,
  input logic        i_ctrl_wr,
  input logic        i_host_swap,
  input logic        i_index_wr,
  input logic        i_data_wr
);

  // ---------------------------------------------------------------------------
  // Register side, host owner
  // ---------------------------------------------------------------------------
  logic     bank;
  logic     bank_seen;
  logic     swap_pending;
  logic     src_gen;
  coef_wr_t host_wr;

  ib_regs_bank u_bank (
    .i_clk          (i_clk),
    .i_rst_n        (i_cfg_rst_n),
    .i_dp_active_nxt(i_dp_active_nxt),
    .i_word         (i_word),
    .i_ctrl_wr      (i_ctrl_wr),
    .i_host_swap    (i_host_swap),
    .i_gen_swap     (1'b0),
    .i_gen_start    (1'b0),
    .i_index_wr     (i_index_wr),
    .i_data_wr      (i_data_wr),
    .i_bank_seen    (bank_seen),
    .o_src_gen      (src_gen),
    .o_window       (),
    .o_scan         (),
    .o_bank         (bank),
    .o_swap_pending (swap_pending),
    .o_swap_done    (),
    .o_host_wr      (host_wr),
    .o_rd_pol       (),
    .o_rd_index     (),
    .o_gen_start    ()
  );

  // ---------------------------------------------------------------------------
  // Datapath: commutator stamp, forward FFT as a delay, multiply
  // ---------------------------------------------------------------------------
  // The forward FFT moves valid and sideband through a fixed number of
  // clocks and does not read them, so it is a delay line here. The datapath
  // leaves reset one clock after the register side asks for it.
  localparam int FFT_DELAY = 3;

  logic                  dp_rst_n;
  logic                  stamp_valid_r;
  side_t                 stamp_side_r;
  logic  [FFT_DELAY-1:0] fft_valid_r;
  side_t [FFT_DELAY-1:0] fft_side_r;

  always_ff @(posedge i_clk) begin
    if (!i_cfg_rst_n) dp_rst_n <= 1'b0;
    else dp_rst_n <= i_dp_active_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      stamp_valid_r <= 1'b0;
      stamp_side_r  <= '0;
      fft_valid_r   <= '0;
      fft_side_r    <= '0;
    end else begin
      stamp_valid_r <= i_valid;
      if (i_valid) stamp_side_r <= '{bank: bank, epoch: i_epoch};
      fft_valid_r <= {fft_valid_r[FFT_DELAY-2:0], stamp_valid_r};
      fft_side_r  <= {fft_side_r[FFT_DELAY-2:0], stamp_side_r};
    end
  end

  ib_cmul u_cmul (
    .i_clk      (i_clk),
    .i_rst_n    (dp_rst_n),
    .i_cfg_rst_n(i_cfg_rst_n),
    .i_valid    (fft_valid_r[FFT_DELAY-1]),
    .i_data     ('0),
    .i_side     (fft_side_r[FFT_DELAY-1]),
    .i_bank     (bank),
    .i_host_wr  (host_wr),
    .i_gen_wr   ('0),
    .i_src_gen  (src_gen),
    .i_rd_pol   (1'b0),
    .i_rd_index ('0),
    .o_rd_data  (),
    .o_valid    (),
    .o_data     (),
    .o_side     (),
    .o_sat      (),
    .o_bank_seen(bank_seen)
  );

  // ---------------------------------------------------------------------------
  // Register decoder rules
  // ---------------------------------------------------------------------------
  // Reset in the first clock. The host owns the banks, a swap is refused
  // while one is pending, and a window write is refused while a swap is
  // pending or requested.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_cfg_rst_n);
    if (i_ctrl_wr) assume (!i_word[CD_CTRL_SRC]);
    if (i_host_swap) assume (!swap_pending && i_dp_active_nxt);
    if (i_data_wr) assume (!swap_pending && !src_gen && !i_host_swap && !i_index_wr);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A write reaches neither the bank of a block in the multiplier, nor the
  // bank of the last block seen, nor the bank stamped on new blocks.
  logic [FFT_DELAY-1:0] in_fft;
  logic                 in_use;

  for (genvar d = 0; d < FFT_DELAY; d++) begin : g_fft
    assign in_fft[d] = fft_valid_r[d] && host_wr.bank == fft_side_r[d].bank;
  end

  assign in_use = (host_wr.bank == bank)
               || (dp_rst_n && host_wr.bank == bank_seen)
               || (stamp_valid_r && host_wr.bank == stamp_side_r.bank)
               || (|in_fft)
               || (u_cmul.select_valid_r && host_wr.bank == u_cmul.select_side_r.bank)
               || (u_cmul.product_valid_r && host_wr.bank == u_cmul.product_side_r.bank)
               || (u_cmul.out_valid_r && host_wr.bank == u_cmul.out_side_r.bank);

  // Blocks in flight, oldest first, are named so that k-induction needs no
  // window longer than the pipeline: their tags turn from the old bank to the
  // stamped bank at most once, and all carry the stamped bank once it is seen
  // or no swap is pending.
  localparam int STAGES = FFT_DELAY + 4;

  logic [STAGES-1:0] flight_valid;
  logic [STAGES-1:0] flight_bank;
  logic [STAGES-1:0] flight_new;
  logic [STAGES-1:0] flight_old;
  logic              order_ok;

  always_comb begin
    flight_valid = {
      stamp_valid_r,
      fft_valid_r[0],
      fft_valid_r[1],
      fft_valid_r[2],
      u_cmul.select_valid_r,
      u_cmul.product_valid_r,
      u_cmul.out_valid_r
    };
    flight_bank = {
      stamp_side_r.bank,
      fft_side_r[0].bank,
      fft_side_r[1].bank,
      fft_side_r[2].bank,
      u_cmul.select_side_r.bank,
      u_cmul.product_side_r.bank,
      u_cmul.out_side_r.bank
    };
    flight_new = flight_valid & ~(flight_bank ^{STAGES{bank}});
    flight_old = flight_valid & (flight_bank ^ {STAGES{bank}});
    order_ok = 1'b1;
    for (int older = 0; older < STAGES; older++) begin
      for (int newer = older + 1; newer < STAGES; newer++) begin
        if (flight_new[older] && flight_old[newer]) order_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_cfg_rst_n) begin
      if (host_wr.valid) p_write_inactive : assert (!in_use);
      if (dp_rst_n) begin
        p_order : assert (order_ok);
        if (!swap_pending || bank_seen == bank) p_settled : assert (flight_old == '0);
        if (!swap_pending) p_seen : assert (bank_seen == bank);
      end
    end
  end

endmodule
