// =============================================================================
// ib_tr_ted.sv : Godard timing detector on the weighted spectrum
// =============================================================================

module ib_tr_ted
  import ib_pkg::*;
  import ib_tr_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_valid,
  input  cd_t  [ NPOL-1:0][N-1:0] i_spec,
  input  logic [W_BIN-1:0]        i_bin_lo,
  input  logic [W_BIN-1:0]        i_bin_hi,
  output logic                    o_tone_valid,
  output logic [     31:0]        o_tone
);

  localparam int OFFSET = N / 8;
  localparam int NSTAGE = LAT_TED;

  typedef logic signed [W_PROD-1:0] prod_t;
  typedef logic signed [W_ZSUM-1:0] zsum_t;

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  logic [NSTAGE-2:0] valid_r;
  logic [NSTAGE-1:0] load;

  assign load = i_rst_n ? {valid_r, i_valid} : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= load[NSTAGE-2:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: spectrum and bin window
  // ---------------------------------------------------------------------------
  cd_t  [NPOL-1:0][N-1:0] spec_r;
  logic [   N-1:0]        inside_r;

  always_ff @(posedge i_clk) begin
    if (load[0]) begin
      spec_r <= i_spec;
      for (int k = 0; k < N; k++) begin
        inside_r[k] <= (W_BIN'(k) >= i_bin_lo) && (W_BIN'(k) <= i_bin_hi);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: products X(k) conj X(k + N/8)
  // ---------------------------------------------------------------------------
  prod_t [NPOL*N-1:0] prod_re_r;
  prod_t [NPOL*N-1:0] prod_im_r;

  always_ff @(posedge i_clk) begin
    if (load[1]) begin
      for (int p = 0; p < NPOL; p++) begin
        for (int k = 0; k < N; k++) begin
          if (inside_r[k]) begin
            prod_re_r[p*N+k] <= prod_t'(spec_r[p][k].re) * prod_t'(spec_r[p][(k+OFFSET)%N].re)
                              + prod_t'(spec_r[p][k].im) * prod_t'(spec_r[p][(k+OFFSET)%N].im);
            prod_im_r[p*N+k] <= prod_t'(spec_r[p][k].im) * prod_t'(spec_r[p][(k+OFFSET)%N].re)
                              - prod_t'(spec_r[p][k].re) * prod_t'(spec_r[p][(k+OFFSET)%N].im);
          end else begin
            prod_re_r[p*N+k] <= '0;
            prod_im_r[p*N+k] <= '0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 3 on: sum over bins and polarizations
  // ---------------------------------------------------------------------------
  zsum_t sum_re;
  zsum_t sum_im;

  ib_tr_sum #(
    .NTERM (NPOL * N),
    .W_IN  (W_PROD),
    .W_OUT (W_ZSUM),
    .GROUP (8),
    .STAGES(TED_STAGES)
  ) u_sum_re (
    .i_clk (i_clk),
    .i_load(load[2+:TED_STAGES]),
    .i_term(prod_re_r),
    .o_sum (sum_re)
  );

  ib_tr_sum #(
    .NTERM (NPOL * N),
    .W_IN  (W_PROD),
    .W_OUT (W_ZSUM),
    .GROUP (8),
    .STAGES(TED_STAGES)
  ) u_sum_im (
    .i_clk (i_clk),
    .i_load(load[2+:TED_STAGES]),
    .i_term(prod_im_r),
    .o_sum (sum_im)
  );

  // ---------------------------------------------------------------------------
  // Block-floating tone: exponent, then shift and pack
  // ---------------------------------------------------------------------------
  localparam int ST_EXP = 2 + TED_STAGES;
  localparam int ST_PACK = ST_EXP + 1;

  zsum_t             sign_change;
  logic  [W_EXP-1:0] exponent;
  zsum_t             re_r;
  zsum_t             im_r;
  logic  [W_EXP-1:0] exponent_r;
  zsum_t             re_shift;
  zsum_t             im_shift;

  // A value needs b + 2 bits when bit b is its highest bit that differs from the next
  always_comb begin
    sign_change = (sum_re ^ (sum_re >>> 1)) | (sum_im ^ (sum_im >>> 1));
    exponent    = '0;
    for (int b = TONE_BITS - 1; b < W_ZSUM - 1; b++) begin
      if (sign_change[b]) exponent = W_EXP'(b - TONE_BITS + 2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load[ST_EXP]) begin
      re_r       <= sum_re;
      im_r       <= sum_im;
      exponent_r <= exponent;
    end
  end

  assign re_shift = re_r >>> exponent_r;
  assign im_shift = im_r >>> exponent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tone       <= '0;
      o_tone_valid <= 1'b0;
    end else begin
      o_tone_valid <= load[ST_PACK];
      if (load[ST_PACK]) begin
        o_tone <= {exponent_r, im_shift[TONE_BITS-1:0], re_shift[TONE_BITS-1:0]};
      end
    end
  end

  if (W_EXP + 2 * TONE_BITS != 32) begin : g_tone_check
    $error("tone fields do not fill 32 bits");
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Packed parts are the shifted sums without loss of range
  a_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load[ST_PACK] |-> (re_shift == zsum_t'(signed'(re_shift[TONE_BITS-1:0])))
                   && (im_shift == zsum_t'(signed'(im_shift[TONE_BITS-1:0]))));

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_tone, o_tone_valid}));
`endif

endmodule
