// =============================================================================
// ib_demap_snr.sv : decision-directed SNR estimate and LLR scale
// =============================================================================

module ib_demap_snr
  import ib_pkg::*;
  import ib_demap_table_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic                    i_valid,
  input csym_t [NPOL-1:0][S-1:0] i_data,

  // Restart of the sliding sums per polarization, and a window to leave out
  input logic [NPOL-1:0] i_restart,
  input logic            i_stale,

  // Estimate of each window
  output logic                  o_valid,
  output logic [NPOL-1:0][15:0] o_snr_db,

  // Estimate over the last windows, and the SNR scale for the next input word
  output logic                  o_avg_valid,
  output logic [NPOL-1:0][15:0] o_avg_db,
  output logic [NPOL-1:0][15:0] o_scale
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int LOG2_WINDOW = 4;  // 16 words per window
  localparam int WINDOW = 1 << LOG2_WINDOW;
  localparam int K = WINDOW * S;  // symbols per window and polarization
  localparam int AVG_SYMBOLS = 12544;
  localparam int AVG_WINDOWS = (AVG_SYMBOLS + K - 1) / K;  // 28, 7 and 4 at N = 64, 256, 448
  localparam int AVG_K = AVG_WINDOWS * K;
  localparam int W_ERR = W_SYM_ERR_POW;
  localparam int W_SIG = W_SYM_SIG_POW;
  localparam int W_CORR = W_SYM_CORR;
  localparam int W_SUM = W_ERR + 12;  // K of up to 4095 symbols
  localparam int W_WORD = W_SUM - 2;
  localparam int W_AVG = W_ERR + $clog2(AVG_K + 1);
  localparam int W_LENGTH = 6;
  localparam int W_K = $clog2(AVG_K + 1);

  // The symbol count is a multiple of K, so its low zero bits stay out of the
  // scale product
  function automatic int trailing_zeros(int value);
    int zeros;
    zeros = 0;
    for (int b = 30; b >= 0; b--) begin
      if (value[b]) zeros = b;
    end
    return zeros;
  endfunction

  localparam int COUNT_ZEROS = trailing_zeros(K);
  localparam int W_COUNT_HIGH = W_K - COUNT_ZEROS;
  localparam int COUNT_SPLIT = (W_COUNT_HIGH + 1) / 2;
  localparam int W_COUNT_TOP = W_COUNT_HIGH - COUNT_SPLIT;
  localparam int W_DIFF = 20;
  localparam int W_DB_PROD = W_DIFF + 16;
  localparam int W_RECIP_X = W_K + DM_RECIP_W;
  localparam int DEPTH = 6;  // lane, three tree stages, accumulation
  localparam int ACC = 5;
  localparam int SCALE_SHIFT = 2 * LOG2_SYM_UNIT - 2;  // bit length with G = K RC(i)
  localparam int DB_SHIFT = 16;

  localparam logic [15:0] SCALE_ONE = 16'h1000;
  localparam logic [15:0] SCALE_MAX = 16'hFFFF;
  localparam logic signed [15:0] DB_MAX = 16'sh7FFF;
  localparam logic signed [15:0] DB_MIN = 16'sh8000;
  localparam logic [W_SUM-1:0] SUM_MAX = '1;
  localparam int DB_PER_BIT = 12330;  // 10 log10(2) in Q.12

  typedef logic [W_SUM-1:0] sum_t;
  typedef logic [W_AVG-1:0] avg_t;
  typedef logic [W_K-1:0] count_t;
  typedef logic signed [W_WORD-1:0] word_t;
  typedef logic [W_LENGTH-1:0] length_t;
  typedef logic [DM_INDEX_BITS-1:0] index_t;
  typedef logic signed [W_DIFF-1:0] diff_t;
  typedef logic signed [W_DB_PROD-1:0] db_prod_t;
  typedef logic [W_RECIP_X-1:0] recip_x_t;
  typedef logic [COUNT_SPLIT+DM_RECIP_W-1:0] part_low_t;
  typedef logic [W_COUNT_TOP+DM_RECIP_W-1:0] part_high_t;
  typedef logic [DM_CORR_W-1:0] corr_t;
  typedef logic [DM_CORR_BITS-1:0] corr_index_t;
  typedef logic [DM_SCALE_W-1:0] factor_t;
  typedef logic [16+DM_SCALE_W-1:0] scale_prod_t;

  localparam int SCALE_FRAC = DM_SCALE_W - 1;  // factor in Q1.15

  localparam int CORR_SPAN = 1 << (DM_CORR_BITS + DM_CORR_STEP);
  localparam diff_t CORR_BASE = diff_t'(DM_CORR_BASE);

  // The correlation sum is in grid units, so its logarithm gains LOG2_SYM_UNIT
  // octaves against the decided power
  localparam diff_t LEVEL_OFFSET = diff_t'(LOG2_SYM_UNIT <<< DM_LOG_W);
  localparam diff_t LEVEL_REF = diff_t'(DM_LEVEL_REF);

  // ---------------------------------------------------------------------------
  // Windows
  // ---------------------------------------------------------------------------
  logic [LOG2_WINDOW-1:0] index_r;
  logic                   has_previous_r;
  logic                   first;
  logic                   last;
  logic                   update;

  assign first  = (index_r == '0);
  assign last   = (index_r == '1);
  assign update = i_valid && last && has_previous_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r        <= '0;
      has_previous_r <= 1'b0;
    end else if (i_valid) begin
      index_r <= index_r + 1'b1;
      if (last) begin
        has_previous_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage valids and tags
  // ---------------------------------------------------------------------------
  logic [DEPTH:0] load;
  logic [DEPTH:0] first_tag;
  logic [DEPTH:0] last_tag;

  ib_stage_tag #(
    .DEPTH(DEPTH)
  ) u_stage_tag (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_load (i_valid),
    .i_first(first),
    .i_last (last),
    .o_load (load),
    .o_first(first_tag),
    .o_last (last_tag)
  );

  // ---------------------------------------------------------------------------
  // Symbol lanes and word sums
  // ---------------------------------------------------------------------------
  word_t [NPOL-1:0] word_err;
  word_t [NPOL-1:0] word_sig;
  word_t [NPOL-1:0] word_corr;

  for (genvar p = 0; p < NPOL; p++) begin : g_pol
    logic [S-1:0][ W_ERR:0] lane_err;
    logic [S-1:0][ W_SIG:0] lane_sig;
    logic [S-1:0][W_CORR:0] lane_corr;

    for (genvar s = 0; s < S; s++) begin : g_lane
      logic [ W_ERR-1:0] err;
      logic [ W_SIG-1:0] sig;
      logic [W_CORR-1:0] corr;

      ib_demap_snr_lane u_lane (
        .i_clk       (i_clk),
        .i_load_error(i_valid),
        .i_load_power(load[1]),
        .i_data      (i_data[p][s]),
        .o_err       (err),
        .o_sig       (sig),
        .o_corr      (corr)
      );

      assign lane_err[s]  = {1'b0, err};
      assign lane_sig[s]  = {1'b0, sig};
      assign lane_corr[s] = {1'b0, corr};
    end

    ib_sum_tree #(
      .NIN  (S),
      .W_IN (W_ERR + 1),
      .W_OUT(W_WORD)
    ) u_sum_err (
      .i_clk (i_clk),
      .i_load(load[4:2]),
      .i_data(lane_err),
      .o_sum (word_err[p])
    );

    ib_sum_tree #(
      .NIN  (S),
      .W_IN (W_SIG + 1),
      .W_OUT(W_WORD)
    ) u_sum_sig (
      .i_clk (i_clk),
      .i_load(load[4:2]),
      .i_data(lane_sig),
      .o_sum (word_sig[p])
    );

    ib_sum_tree #(
      .NIN  (S),
      .W_IN (W_CORR + 1),
      .W_OUT(W_WORD)
    ) u_sum_corr (
      .i_clk (i_clk),
      .i_load(load[4:2]),
      .i_data(lane_corr),
      .o_sum (word_corr[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Window accumulation
  // ---------------------------------------------------------------------------
  sum_t [NPOL-1:0] acc_err_r;
  sum_t [NPOL-1:0] acc_sig_r;
  sum_t [NPOL-1:0] acc_corr_r;

  function automatic sum_t accumulate(sum_t acc, word_t word, logic restart);
    logic [W_SUM:0] wide;
    wide = restart ? (W_SUM + 1)'(word) : (W_SUM + 1)'(acc) + (W_SUM + 1)'(word);
    return wide[W_SUM] ? SUM_MAX : wide[W_SUM-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_err_r  <= '0;
      acc_sig_r  <= '0;
      acc_corr_r <= '0;
    end else if (load[ACC]) begin
      for (int p = 0; p < NPOL; p++) begin
        acc_err_r[p]  <= accumulate(acc_err_r[p], word_err[p], first_tag[ACC]);
        acc_sig_r[p]  <= accumulate(acc_sig_r[p], word_sig[p], first_tag[ACC]);
        acc_corr_r[p] <= accumulate(acc_corr_r[p], word_corr[p], first_tag[ACC]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sliding sums
  // ---------------------------------------------------------------------------
  logic              window_done;
  logic              avg_ready_r;
  avg_t   [NPOL-1:0] avg_err;
  avg_t   [NPOL-1:0] avg_sig;
  avg_t   [NPOL-1:0] avg_corr;
  count_t [NPOL-1:0] avg_count;

  assign window_done = load[ACC+1] && last_tag[ACC+1];

  // The register side sets the stale bit of a window in the clock after its
  // last word, so the bit is settled when the window is loaded 6 clocks later
  ib_demap_snr_avg #(
    .NWIN   (AVG_WINDOWS),
    .K      (K),
    .W_IN   (W_SUM),
    .W_OUT  (W_AVG),
    .W_COUNT(W_K)
  ) u_avg (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_restart(i_restart),
    .i_load   (window_done && !i_stale),
    .i_err    (acc_err_r),
    .i_sig    (acc_sig_r),
    .i_corr   (acc_corr_r),
    .o_err    (avg_err),
    .o_sig    (avg_sig),
    .o_corr   (avg_corr),
    .o_count  (avg_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avg_ready_r <= 1'b0;
    end else begin
      avg_ready_r <= window_done;
    end
  end

  // The count is taken with the sums, because a restart can clear it while
  // their conversion is still in the pipeline
  count_t [NPOL-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (avg_ready_r) begin
      count_r <= avg_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Conversion, stage 1: source select and bit lengths
  // ---------------------------------------------------------------------------
  // The window sums enter in the clock after their last word is added, and
  // the sliding sums one clock later, so both share the conversion.
  function automatic length_t bit_length(avg_t value);
    length_t length;
    length = '0;
    for (int b = 0; b < W_AVG; b++) begin
      if (value[b]) length = length_t'(b + 1);
    end
    return length;
  endfunction

  logic            convert;
  avg_t [NPOL-1:0] convert_err;
  avg_t [NPOL-1:0] convert_sig;
  avg_t [NPOL-1:0] convert_corr;

  assign convert = window_done || avg_ready_r;

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      convert_err[p]  = avg_ready_r ? avg_err[p] : avg_t'(acc_err_r[p]);
      convert_sig[p]  = avg_ready_r ? avg_sig[p] : avg_t'(acc_sig_r[p]);
      convert_corr[p] = avg_ready_r ? avg_corr[p] : avg_t'(acc_corr_r[p]);
    end
  end

  logic               length_valid_r;
  logic               length_avg_r;
  avg_t    [NPOL-1:0] length_err_sum_r;
  avg_t    [NPOL-1:0] length_sig_sum_r;
  avg_t    [NPOL-1:0] length_corr_sum_r;
  length_t [NPOL-1:0] length_err_r;
  length_t [NPOL-1:0] length_sig_r;
  length_t [NPOL-1:0] length_corr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      length_valid_r <= 1'b0;
      length_avg_r   <= 1'b0;
    end else begin
      length_valid_r <= convert;
      length_avg_r   <= avg_ready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (convert) begin
      for (int p = 0; p < NPOL; p++) begin
        length_err_sum_r[p]  <= convert_err[p];
        length_sig_sum_r[p]  <= convert_sig[p];
        length_corr_sum_r[p] <= convert_corr[p];
        length_err_r[p]      <= bit_length(convert_err[p]);
        length_sig_r[p]      <= bit_length(convert_sig[p]);
        length_corr_r[p]     <= bit_length(convert_corr[p]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: table index, the eight bits after the leading one
  // ---------------------------------------------------------------------------
  avg_t [NPOL-1:0] normalized_err;
  avg_t [NPOL-1:0] normalized_sig;
  avg_t [NPOL-1:0] normalized_corr;

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      normalized_err[p]  = length_err_sum_r[p] << (W_AVG - int'(length_err_r[p]));
      normalized_sig[p]  = length_sig_sum_r[p] << (W_AVG - int'(length_sig_r[p]));
      normalized_corr[p] = length_corr_sum_r[p] << (W_AVG - int'(length_corr_r[p]));
    end
  end

  // The leading one and the bits below the index are not needed
  logic unused_normalized;
  assign unused_normalized = ^{normalized_err, normalized_sig, normalized_corr};

  logic               index_valid_r;
  logic               index_avg_r;
  index_t  [NPOL-1:0] index_err_r;
  index_t  [NPOL-1:0] index_sig_r;
  index_t  [NPOL-1:0] index_corr_r;
  length_t [NPOL-1:0] index_length_err_r;
  length_t [NPOL-1:0] index_length_sig_r;
  length_t [NPOL-1:0] index_length_corr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_valid_r <= 1'b0;
      index_avg_r   <= 1'b0;
    end else begin
      index_valid_r <= length_valid_r;
      index_avg_r   <= length_avg_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (length_valid_r) begin
      for (int p = 0; p < NPOL; p++) begin
        index_err_r[p]         <= normalized_err[p][W_AVG-2-:DM_INDEX_BITS];
        index_sig_r[p]         <= normalized_sig[p][W_AVG-2-:DM_INDEX_BITS];
        index_corr_r[p]        <= normalized_corr[p][W_AVG-2-:DM_INDEX_BITS];
        index_length_err_r[p]  <= length_err_r[p];
        index_length_sig_r[p]  <= length_sig_r[p];
        index_length_corr_r[p] <= length_corr_r[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: table lookup
  // ---------------------------------------------------------------------------
  logic                               lookup_valid_r;
  logic                               lookup_avg_r;
  logic    [NPOL-1:0][  DM_LOG_W-1:0] log_err_r;
  logic    [NPOL-1:0][  DM_LOG_W-1:0] log_sig_r;
  logic    [NPOL-1:0][  DM_LOG_W-1:0] log_corr_r;
  logic    [NPOL-1:0][DM_RECIP_W-1:0] recip_r;
  length_t [NPOL-1:0]                 lookup_length_err_r;
  length_t [NPOL-1:0]                 lookup_length_sig_r;
  length_t [NPOL-1:0]                 lookup_length_corr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= 1'b0;
      lookup_avg_r   <= 1'b0;
    end else begin
      lookup_valid_r <= index_valid_r;
      lookup_avg_r   <= index_avg_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (index_valid_r) begin
      for (int p = 0; p < NPOL; p++) begin
        log_err_r[p]            <= DM_LOG_W'(DM_LOG[index_err_r[p]]);
        log_sig_r[p]            <= DM_LOG_W'(DM_LOG[index_sig_r[p]]);
        log_corr_r[p]           <= DM_LOG_W'(DM_LOG[index_corr_r[p]]);
        recip_r[p]              <= DM_RECIP_W'(DM_RECIP[index_err_r[p]]);
        lookup_length_err_r[p]  <= index_length_err_r[p];
        lookup_length_sig_r[p]  <= index_length_sig_r[p];
        lookup_length_corr_r[p] <= index_length_corr_r[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: logarithm difference and reciprocal product
  // ---------------------------------------------------------------------------
  logic                                ratio_valid_r;
  logic                                ratio_avg_r;
  diff_t      [NPOL-1:0]               diff_r;
  diff_t      [NPOL-1:0]               level;
  diff_t      [NPOL-1:0]               level_offset_r;
  part_low_t  [NPOL-1:0]               recip_low_r;
  part_high_t [NPOL-1:0]               recip_high_r;
  logic       [NPOL-1:0]               zero_r;
  logic       [NPOL-1:0]               empty_r;
  logic       [NPOL-1:0]               scale_full_r;
  logic       [NPOL-1:0][W_LENGTH-1:0] scale_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ratio_valid_r <= 1'b0;
      ratio_avg_r   <= 1'b0;
    end else begin
      ratio_valid_r <= lookup_valid_r;
      ratio_avg_r   <= lookup_avg_r;
    end
  end

  logic [NPOL-1:0][W_COUNT_HIGH-1:0] count_high;
  logic [NPOL-1:0][ COUNT_ZEROS-1:0] unused_count;

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      {count_high[p], unused_count[p]} = count_r[p];
    end
  end

  // Power level of the symbols against the grid, (Rsum / Psum)^2, less the
  // reference level
  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      level[p] = ((((diff_t'(lookup_length_corr_r[p]) - diff_t'(lookup_length_sig_r[p])) <<< DM_LOG_W)
               + diff_t'(log_corr_r[p]) - diff_t'(log_sig_r[p]) + LEVEL_OFFSET) <<< 1) - LEVEL_REF;
    end
  end

  // The count times RC(i) is taken in two halves of the count, which the next
  // stage adds with its rounding offset. The product exceeds 65535 for every
  // symbol count, so a bit length of SCALE_SHIFT or less saturates the scale
  // directly. The scale of a window estimate is formed too, and dropped at
  // the output.
  always_ff @(posedge i_clk) begin
    if (lookup_valid_r) begin
      for (int p = 0; p < NPOL; p++) begin
        diff_r[p]        <= ((diff_t'(lookup_length_sig_r[p]) - diff_t'(lookup_length_err_r[p])) <<< DM_LOG_W)
                          + diff_t'(log_sig_r[p]) - diff_t'(log_err_r[p]);
        level_offset_r[p] <= (level[p] < 0 ? level[p] >>> DM_LEVEL_LOW_SHIFT : level[p]) - CORR_BASE;
        recip_low_r[p] <= part_low_t'(count_high[p][COUNT_SPLIT-1:0]) * part_low_t'(recip_r[p]);
        recip_high_r[p] <= part_high_t'(count_high[p][W_COUNT_HIGH-1:COUNT_SPLIT]) * part_high_t'(recip_r[p]);
        zero_r[p] <= (lookup_length_err_r[p] == '0);
        empty_r[p] <= (count_r[p] == '0);
        scale_full_r[p] <= (lookup_length_err_r[p] <= length_t'(SCALE_SHIFT));
        scale_shift_r[p] <= lookup_length_err_r[p] - length_t'(SCALE_SHIFT);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: dB product, bias lookup and rounding offsets
  // ---------------------------------------------------------------------------
  // The bias table is indexed by the logarithm difference with the level
  // term, and the dB value keeps the difference alone.
  function automatic corr_index_t corr_index(diff_t offset);
    if (offset < 0) begin
      return '0;
    end else if (offset >= diff_t'(CORR_SPAN)) begin
      return '1;
    end else begin
      return offset[DM_CORR_STEP+:DM_CORR_BITS];
    end
  endfunction

  logic                              round_valid_r;
  logic                              round_avg_r;
  db_prod_t [NPOL-1:0]               db_prod_r;
  corr_t    [NPOL-1:0]               corr_r;
  factor_t  [NPOL-1:0]               factor_r;
  recip_x_t [NPOL-1:0]               recip_round_r;
  logic     [NPOL-1:0]               round_zero_r;
  logic     [NPOL-1:0]               round_empty_r;
  logic     [NPOL-1:0]               round_full_r;
  logic     [NPOL-1:0][W_LENGTH-1:0] round_shift_r;
  diff_t    [NPOL-1:0]               corr_offset;

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      corr_offset[p] = diff_r[p] + level_offset_r[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_valid_r <= 1'b0;
      round_avg_r   <= 1'b0;
    end else begin
      round_valid_r <= ratio_valid_r;
      round_avg_r   <= ratio_avg_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ratio_valid_r) begin
      for (int p = 0; p < NPOL; p++) begin
        db_prod_r[p]     <= db_prod_t'(diff_r[p]) * db_prod_t'(DB_PER_BIT) + (db_prod_t'(1) <<< (DB_SHIFT - 1));
        corr_r[p] <= DM_CORR_W'(DM_CORR[corr_index(corr_offset[p])]);
        factor_r[p] <= DM_SCALE_W'(DM_CORR_SCALE[corr_index(corr_offset[p])]);
        recip_round_r[p] <= (recip_x_t'(recip_high_r[p]) << (COUNT_SPLIT + COUNT_ZEROS))
                          + (recip_x_t'(recip_low_r[p]) << COUNT_ZEROS)
                          + ((recip_x_t'(1) << scale_shift_r[p]) >> 1);
        round_zero_r[p] <= zero_r[p];
        round_empty_r[p] <= empty_r[p];
        round_full_r[p] <= scale_full_r[p];
        round_shift_r[p] <= scale_shift_r[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: shift, bias correction and saturation
  // ---------------------------------------------------------------------------
  logic                      result_valid_r;
  logic                      result_avg_r;
  logic     [NPOL-1:0][15:0] snr_db_r;
  logic     [NPOL-1:0][15:0] raw_scale_r;
  factor_t  [NPOL-1:0]       raw_factor_r;
  logic     [NPOL-1:0]       result_empty_r;
  db_prod_t [NPOL-1:0]       db_shifted;
  recip_x_t [NPOL-1:0]       scale_shifted;

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      db_shifted[p]    = (db_prod_r[p] >>> DB_SHIFT) - db_prod_t'(corr_r[p]);
      scale_shifted[p] = recip_round_r[p] >> round_shift_r[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
      result_avg_r   <= 1'b0;
      snr_db_r       <= '0;
      raw_scale_r    <= {NPOL{SCALE_ONE}};
      raw_factor_r   <= '0;
      result_empty_r <= '0;
    end else begin
      result_valid_r <= round_valid_r;
      result_avg_r   <= round_avg_r;
      if (round_valid_r) begin
        for (int p = 0; p < NPOL; p++) begin
          if (round_zero_r[p] || db_shifted[p] > db_prod_t'(DB_MAX)) begin
            snr_db_r[p] <= DB_MAX;
          end else if (db_shifted[p] < db_prod_t'(DB_MIN)) begin
            snr_db_r[p] <= DB_MIN;
          end else begin
            snr_db_r[p] <= db_shifted[p][15:0];
          end
          if (round_full_r[p] || scale_shifted[p] > recip_x_t'(SCALE_MAX)) begin
            raw_scale_r[p] <= SCALE_MAX;
          end else begin
            raw_scale_r[p] <= scale_shifted[p][15:0];
          end
          raw_factor_r[p]   <= factor_r[p];
          result_empty_r[p] <= round_empty_r[p];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: bias correction of the scale, outputs
  // ---------------------------------------------------------------------------
  // The scale from the decided error follows the corrected estimate, so it is
  // multiplied by 10^(-CR / 10) of the same step. The factor is at most one.
  // Sums that hold no window since a restart give the values of the reset.
  logic                         window_valid_r;
  logic                         avg_valid_r;
  logic        [NPOL-1:0][15:0] window_db_r;
  logic        [NPOL-1:0][15:0] avg_db_r;
  logic        [NPOL-1:0][15:0] result_scale_r;
  scale_prod_t [NPOL-1:0]       scale_prod;

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      scale_prod[p] = scale_prod_t'(raw_scale_r[p]) * scale_prod_t'(raw_factor_r[p])
                    + (scale_prod_t'(1) << (SCALE_FRAC - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_valid_r <= 1'b0;
      avg_valid_r    <= 1'b0;
      window_db_r    <= '0;
      avg_db_r       <= '0;
      result_scale_r <= {NPOL{SCALE_ONE}};
    end else begin
      window_valid_r <= result_valid_r && !result_avg_r;
      avg_valid_r    <= result_valid_r && result_avg_r;
      if (result_valid_r && !result_avg_r) begin
        window_db_r <= snr_db_r;
      end
      if (result_valid_r && result_avg_r) begin
        for (int p = 0; p < NPOL; p++) begin
          if (result_empty_r[p]) begin
            avg_db_r[p]       <= '0;
            result_scale_r[p] <= SCALE_ONE;
          end else begin
            avg_db_r[p]       <= snr_db_r[p];
            result_scale_r[p] <= 16'(scale_prod[p] >> SCALE_FRAC);
          end
        end
      end
    end
  end

  assign o_valid     = window_valid_r;
  assign o_snr_db    = window_db_r;
  assign o_avg_valid = avg_valid_r;
  assign o_avg_db    = avg_db_r;

  // ---------------------------------------------------------------------------
  // Scale in use
  // ---------------------------------------------------------------------------
  // The estimate over the windows up to n sets the scale at the last word of
  // window n + 1, so every word of window n + 2 sees it whatever the gaps.
  logic [NPOL-1:0][15:0] scale_r;
  logic                  result_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_r      <= {NPOL{SCALE_ONE}};
      result_new_r <= 1'b0;
    end else begin
      if (update) begin
        scale_r <= result_scale_r;
      end
      result_new_r <= avg_valid_r || (result_new_r && !update);
    end
  end

  assign o_scale = scale_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The correlation of a symbol is narrower than its error power, so the
  // error widths hold its sums too
  if (K >= (1 << (W_SUM - W_ERR)) || S >= (1 << (W_WORD - W_ERR - 1)) || W_CORR > W_ERR) begin : g_width_check
    $error("window sums do not fit their widths");
  end

  if (W_COUNT_TOP < 1) begin : g_count_check
    $error("symbol count too short for the split scale product");
  end

  // Accumulators move only with a word, and never wrap
  a_acc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      load[ACC]
  ) |-> $stable(
      acc_err_r
  ) && $stable(
      acc_sig_r
  ) && $stable(
      acc_corr_r
  ));

  for (genvar p = 0; p < NPOL; p++) begin : g_acc_check
    a_acc_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load[ACC] && !first_tag[ACC] |=> (acc_err_r[p] >= $past(
        acc_err_r[p]
    )) && (acc_sig_r[p] >= $past(
        acc_sig_r[p]
    )) && (acc_corr_r[p] >= $past(
        acc_corr_r[p]
    )));

    a_word_positive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load[ACC] |-> (word_err[p] >= 0) && (word_sig[p] > 0) && (word_corr[p] >= 0));

    // The bias falls with the estimate and is zero above the table
    a_corr_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      round_valid_r |-> corr_r[p] <= corr_t'(DM_CORR[0]));

    a_corr_top :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ratio_valid_r && (corr_offset[p] >= diff_t'(CORR_SPAN)) |=> corr_r[p] == '0);
  end

  // The count stays with its sums until their scale product is taken
  a_count_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_valid_r && lookup_avg_r |->
    $stable(
      count_r
  ) && $past(
      count_r, 2
  ) == count_r);

  // The window and sliding sums never meet in the conversion
  a_convert_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(window_done && avg_ready_r));

  // The estimate of the previous window is ready at every update word
  a_result_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update |-> result_new_r);

  // The scale in use changes only with a word
  a_scale_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_valid
  ) |-> $stable(
      scale_r
  ));

  a_valid_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |=> !o_valid);

  // Each window estimate is followed by the estimate over the last windows
  a_avg_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |=> o_avg_valid);
`endif

endmodule
