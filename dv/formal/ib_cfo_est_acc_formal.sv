// =============================================================================
// ib_cfo_est_acc_formal.sv : proof wrapper of the accumulator reset value
// =============================================================================

module ib_cfo_est_acc_formal
  import ib_pkg::*;
  import ib_regs_pkg::*;
  import ib_cfo_pkg::*;
(
  input logic                                     i_clk,
  input logic                                     i_rst_n,
  input logic                                     i_valid,
  input csym_t                  [NPOL-1:0][S-1:0] i_data,
  input side_t                                    i_side,
  input cfo_cfg_t                                 i_cfg,
  input logic                                     i_epoch,
  input logic                                     i_cma_met,
  input logic                                     i_singular,
  input acq_ctl_t                                 i_acq,
  input ib_cpr_pkg::cpr_phase_t                   i_phase
);

  localparam int ACC = 9;
  localparam int NVEC = NPOL + 1;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // ---------------------------------------------------------------------------
  // Two copies
  // ---------------------------------------------------------------------------
  // The proof script changes the reset value of the estimator accumulator of
  // u_alt between all zeros and all ones. Nothing below depends on which copy
  // holds which value.
  logic                       ref_valid;
  logic                       alt_valid;
  csym_t    [NPOL-1:0][S-1:0] ref_data;
  csym_t    [NPOL-1:0][S-1:0] alt_data;
  side_t                      ref_side;
  side_t                      alt_side;
  satword_t                   ref_sat;
  satword_t                   alt_sat;
  cfo_sts_t                   ref_sts;
  cfo_sts_t                   alt_sts;

  ib_cfo u_ref (
    .i_clk     (i_clk),
    .i_rst_n   (1'b1),
    .i_dp_rst_n(i_rst_n),
    .i_valid   (i_valid),
    .i_data    (i_data),
    .i_side    (i_side),
    .i_cfg     (i_cfg),
    .i_epoch   (i_epoch),
    .i_cma_met (i_cma_met),
    .i_singular(i_singular),
    .i_acq     (i_acq),
    .i_phase   (i_phase),
    .o_valid   (ref_valid),
    .o_data    (ref_data),
    .o_side    (ref_side),
    .o_sat     (ref_sat),
    .o_sts     (ref_sts)
  );

  ib_cfo u_alt (
    .i_clk     (i_clk),
    .i_rst_n   (1'b1),
    .i_dp_rst_n(i_rst_n),
    .i_valid   (i_valid),
    .i_data    (i_data),
    .i_side    (i_side),
    .i_cfg     (i_cfg),
    .i_epoch   (i_epoch),
    .i_cma_met (i_cma_met),
    .i_singular(i_singular),
    .i_acq     (i_acq),
    .i_phase   (i_phase),
    .o_valid   (alt_valid),
    .o_data    (alt_data),
    .o_side    (alt_side),
    .o_sat     (alt_sat),
    .o_sts     (alt_sts)
  );

  // ---------------------------------------------------------------------------
  // Registers of both copies
  // ---------------------------------------------------------------------------
  // Every register except the accumulator, unit by unit
  logic                 top_same;
  logic                 loop_same;
  logic                 fine_same;
  logic                 keep_same;
  logic                 est_same;
  logic [        S-1:0] lane_same;
  logic [CFO_PAIRS-1:0] fourth_same;
  logic [     NPOL-1:0] tree_same;
  logic [     NVEC-1:0] cordic_same;
  logic                 state_same;
  logic                 acc_same;

  assign top_same = ({u_ref.valid_r, u_ref.side_r, u_ref.cfg_r, u_ref.epoch_r, u_ref.freq_r,
                      u_ref.phase_r, u_ref.in_data_r, u_ref.in_first_r, u_ref.in_last_r,
                      u_ref.hold_data_r, u_ref.hold_clip_r, u_ref.out_data_r, u_ref.out_sat_r} ==
                     {u_alt.valid_r, u_alt.side_r, u_alt.cfg_r, u_alt.epoch_r, u_alt.freq_r,
                      u_alt.phase_r, u_alt.in_data_r, u_alt.in_first_r, u_alt.in_last_r,
                      u_alt.hold_data_r, u_alt.hold_clip_r, u_alt.out_data_r, u_alt.out_sat_r});

  assign loop_same = ({u_ref.u_loop.acq_pending_r, u_ref.u_loop.arm_r, u_ref.u_loop.loss_r,
                       u_ref.u_loop.index_r, u_ref.u_loop.length_log2_r,
                       u_ref.u_loop.has_previous_r, u_ref.u_loop.est_r, u_ref.u_loop.est_new_r,
                       u_ref.u_loop.diff_r, u_ref.u_loop.gap_r, u_ref.u_loop.agree_r,
                       u_ref.u_loop.refused_r, u_ref.u_loop.mode_r, u_ref.u_loop.gear_r,
                       u_ref.u_loop.gear_count_r, u_ref.u_loop.gear_shift_r,
                       u_ref.u_loop.target_r, u_ref.u_loop.target_valid_r,
                       u_ref.u_loop.target_step_r, u_ref.u_loop.load_due_r} ==
                      {u_alt.u_loop.acq_pending_r, u_alt.u_loop.arm_r, u_alt.u_loop.loss_r,
                       u_alt.u_loop.index_r, u_alt.u_loop.length_log2_r,
                       u_alt.u_loop.has_previous_r, u_alt.u_loop.est_r, u_alt.u_loop.est_new_r,
                       u_alt.u_loop.diff_r, u_alt.u_loop.gap_r, u_alt.u_loop.agree_r,
                       u_alt.u_loop.refused_r, u_alt.u_loop.mode_r, u_alt.u_loop.gear_r,
                       u_alt.u_loop.gear_count_r, u_alt.u_loop.gear_shift_r,
                       u_alt.u_loop.target_r, u_alt.u_loop.target_valid_r,
                       u_alt.u_loop.target_step_r, u_alt.u_loop.load_due_r});

  assign fine_same = ({u_ref.u_fine.phase_r, u_ref.u_fine.previous_r, u_ref.u_fine.phase_valid_r,
                       u_ref.u_fine.diff_r, u_ref.u_fine.diff_valid_r, u_ref.u_fine.advance_r,
                       u_ref.u_fine.advance_valid_r, u_ref.u_fine.product_r,
                       u_ref.u_fine.product_valid_r, u_ref.u_fine.flight_r,
                       u_ref.u_fine.blank_r, u_ref.u_fine.step_r, u_ref.u_fine.pending_r} ==
                      {u_alt.u_fine.phase_r, u_alt.u_fine.previous_r, u_alt.u_fine.phase_valid_r,
                       u_alt.u_fine.diff_r, u_alt.u_fine.diff_valid_r, u_alt.u_fine.advance_r,
                       u_alt.u_fine.advance_valid_r, u_alt.u_fine.product_r,
                       u_alt.u_fine.product_valid_r, u_alt.u_fine.flight_r,
                       u_alt.u_fine.blank_r, u_alt.u_fine.step_r, u_alt.u_fine.pending_r});

  assign keep_same = ({u_ref.u_keep.last_r, u_ref.u_keep.depart_r, u_ref.u_keep.depart_valid_r,
                       u_ref.u_keep.report_r, u_ref.u_keep.report_advance_r,
                       u_ref.u_keep.depart_sum_r, u_ref.u_keep.advance_sum_r,
                       u_ref.u_keep.depart_total_r, u_ref.u_keep.advance_total_r,
                       u_ref.u_keep.count_r, u_ref.u_keep.done_r, u_ref.u_keep.keep_r} ==
                      {u_alt.u_keep.last_r, u_alt.u_keep.depart_r, u_alt.u_keep.depart_valid_r,
                       u_alt.u_keep.report_r, u_alt.u_keep.report_advance_r,
                       u_alt.u_keep.depart_sum_r, u_alt.u_keep.advance_sum_r,
                       u_alt.u_keep.depart_total_r, u_alt.u_keep.advance_total_r,
                       u_alt.u_keep.count_r, u_alt.u_keep.done_r, u_alt.u_keep.keep_r});

  assign est_same = ({u_ref.u_est.u_stage_tag.load_r, u_ref.u_est.u_stage_tag.first_r,
                      u_ref.u_est.u_stage_tag.last_r, u_ref.u_est.start_r, u_ref.u_est.vector_r,
                      u_ref.u_est.est_valid_r, u_ref.u_est.est_r, u_ref.u_est.est_combined_r} ==
                     {u_alt.u_est.u_stage_tag.load_r, u_alt.u_est.u_stage_tag.first_r,
                      u_alt.u_est.u_stage_tag.last_r, u_alt.u_est.start_r, u_alt.u_est.vector_r,
                      u_alt.u_est.est_valid_r, u_alt.u_est.est_r, u_alt.u_est.est_combined_r});

  for (genvar k = 0; k < S; k++) begin : g_lane
    assign lane_same[k] = ({u_ref.g_lane[k].u_lane.grid_r, u_ref.g_lane[k].u_lane.index_data_r,
                            u_ref.g_lane[k].u_lane.cos_r, u_ref.g_lane[k].u_lane.sin_r,
                            u_ref.g_lane[k].u_lane.phasor_data_r,
                            u_ref.g_lane[k].u_lane.re_cos_r, u_ref.g_lane[k].u_lane.re_sin_r,
                            u_ref.g_lane[k].u_lane.im_cos_r, u_ref.g_lane[k].u_lane.im_sin_r,
                            u_ref.g_lane[k].u_lane.o_data, u_ref.g_lane[k].u_lane.o_clip} ==
                           {u_alt.g_lane[k].u_lane.grid_r, u_alt.g_lane[k].u_lane.index_data_r,
                            u_alt.g_lane[k].u_lane.cos_r, u_alt.g_lane[k].u_lane.sin_r,
                            u_alt.g_lane[k].u_lane.phasor_data_r,
                            u_alt.g_lane[k].u_lane.re_cos_r, u_alt.g_lane[k].u_lane.re_sin_r,
                            u_alt.g_lane[k].u_lane.im_cos_r, u_alt.g_lane[k].u_lane.im_sin_r,
                            u_alt.g_lane[k].u_lane.o_data, u_alt.g_lane[k].u_lane.o_clip});
  end

  for (genvar j = 0; j < CFO_PAIRS; j++) begin : g_fourth
    assign fourth_same[j] = ({u_ref.u_est.g_lane[j].u_lane.z_re_r,
                              u_ref.u_est.g_lane[j].u_lane.z_im_r,
                              u_ref.u_est.g_lane[j].u_lane.z_re_clip_r,
                              u_ref.u_est.g_lane[j].u_lane.z_im_clip_r,
                              u_ref.u_est.g_lane[j].u_lane.w_re_r,
                              u_ref.u_est.g_lane[j].u_lane.w_im_r,
                              u_ref.u_est.g_lane[j].u_lane.w_re_clip_r,
                              u_ref.u_est.g_lane[j].u_lane.w_im_clip_r,
                              u_ref.u_est.g_lane[j].u_lane.q_re_r,
                              u_ref.u_est.g_lane[j].u_lane.q_im_r,
                              u_ref.u_est.g_lane[j].u_lane.o_fourth} ==
                             {u_alt.u_est.g_lane[j].u_lane.z_re_r,
                              u_alt.u_est.g_lane[j].u_lane.z_im_r,
                              u_alt.u_est.g_lane[j].u_lane.z_re_clip_r,
                              u_alt.u_est.g_lane[j].u_lane.z_im_clip_r,
                              u_alt.u_est.g_lane[j].u_lane.w_re_r,
                              u_alt.u_est.g_lane[j].u_lane.w_im_r,
                              u_alt.u_est.g_lane[j].u_lane.w_re_clip_r,
                              u_alt.u_est.g_lane[j].u_lane.w_im_clip_r,
                              u_alt.u_est.g_lane[j].u_lane.q_re_r,
                              u_alt.u_est.g_lane[j].u_lane.q_im_r,
                              u_alt.u_est.g_lane[j].u_lane.o_fourth});
  end

  for (genvar p = 0; p < NPOL; p++) begin : g_tree
    assign tree_same[p] = ({u_ref.u_est.g_tree[p].u_sum_re.stage1_r,
                            u_ref.u_est.g_tree[p].u_sum_re.stage2_r,
                            u_ref.u_est.g_tree[p].u_sum_re.stage3_r,
                            u_ref.u_est.g_tree[p].u_sum_im.stage1_r,
                            u_ref.u_est.g_tree[p].u_sum_im.stage2_r,
                            u_ref.u_est.g_tree[p].u_sum_im.stage3_r} ==
                           {u_alt.u_est.g_tree[p].u_sum_re.stage1_r,
                            u_alt.u_est.g_tree[p].u_sum_re.stage2_r,
                            u_alt.u_est.g_tree[p].u_sum_re.stage3_r,
                            u_alt.u_est.g_tree[p].u_sum_im.stage1_r,
                            u_alt.u_est.g_tree[p].u_sum_im.stage2_r,
                            u_alt.u_est.g_tree[p].u_sum_im.stage3_r});
  end

  for (genvar v = 0; v < NVEC; v++) begin : g_cordic
    assign cordic_same[v] = ({u_ref.u_est.g_cordic[v].u_cordic.length_valid_r,
                              u_ref.u_est.g_cordic[v].u_cordic.length_vector_r,
                              u_ref.u_est.g_cordic[v].u_cordic.zero_r,
                              u_ref.u_est.g_cordic[v].u_cordic.shift_r,
                              u_ref.u_est.g_cordic[v].u_cordic.busy_r,
                              u_ref.u_est.g_cordic[v].u_cordic.count_r,
                              u_ref.u_est.g_cordic[v].u_cordic.x_r,
                              u_ref.u_est.g_cordic[v].u_cordic.y_r,
                              u_ref.u_est.g_cordic[v].u_cordic.angle_r,
                              u_ref.u_est.g_cordic[v].u_cordic.zero_iter_r,
                              u_ref.u_est.g_cordic[v].u_cordic.done_r} ==
                             {u_alt.u_est.g_cordic[v].u_cordic.length_valid_r,
                              u_alt.u_est.g_cordic[v].u_cordic.length_vector_r,
                              u_alt.u_est.g_cordic[v].u_cordic.zero_r,
                              u_alt.u_est.g_cordic[v].u_cordic.shift_r,
                              u_alt.u_est.g_cordic[v].u_cordic.busy_r,
                              u_alt.u_est.g_cordic[v].u_cordic.count_r,
                              u_alt.u_est.g_cordic[v].u_cordic.x_r,
                              u_alt.u_est.g_cordic[v].u_cordic.y_r,
                              u_alt.u_est.g_cordic[v].u_cordic.angle_r,
                              u_alt.u_est.g_cordic[v].u_cordic.zero_iter_r,
                              u_alt.u_est.g_cordic[v].u_cordic.done_r});
  end

  assign state_same = top_same && loop_same && fine_same && keep_same && est_same &&
      (&lane_same) && (&fourth_same) && (&tree_same) && (&cordic_same);
  assign acc_same = (u_ref.u_est.acc_r == u_alt.u_est.acc_r);

  // Registers without reset start from the same free value in both copies,
  // because the fault changes a reset value and nothing else. A register left
  // out of the lists above only weakens this assumption, and the induction
  // fails if that register matters.
  always_comb begin
    if (first_r) assume (state_same && acc_same);
  end

  // ---------------------------------------------------------------------------
  // Words since reset
  // ---------------------------------------------------------------------------
  // Stage 0 of the estimator tags is the input register of ib_cfo, and stage
  // ACC loads the accumulator. A word has entered once i_valid was seen, and
  // the accumulator is loaded once a word reached stage ACC.
  logic [ACC:0] stage_load;
  logic [ACC:0] stage_first;
  logic         entered_r;
  logic         loaded_r;

  assign stage_load  = u_ref.u_est.load[ACC:0];
  assign stage_first = u_ref.u_est.first[ACC:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entered_r <= 1'b0;
      loaded_r  <= 1'b0;
    end else begin
      if (i_valid) entered_r <= 1'b1;
      if (stage_load[ACC]) loaded_r <= 1'b1;
    end
  end

  // Oldest word in the pipeline before the accumulator is loaded
  logic [ACC:0] oldest;

  always_comb begin
    for (int d = 0; d <= ACC; d++) begin
      oldest[d] = stage_load[d] && !loaded_r;
      for (int e = d + 1; e <= ACC; e++) begin
        if (stage_load[e]) oldest[d] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Equal outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    p_valid : assert (ref_valid == alt_valid);
    p_data : assert (ref_data == alt_data);
    p_side : assert (ref_side == alt_side);
    p_sat : assert (ref_sat == alt_sat);
    p_sts : assert (ref_sts == alt_sts);
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // Every register but the accumulator is equal, and the accumulators are
  // equal once loaded. Before that the oldest word in flight starts an
  // interval, and the interval counter waits at zero until a word arrives.
  // These are immediate assertions on the state of their own clock. Written
  // in a clocked block they check the state one clock late, and the induction
  // step then did not finish.
  always_comb begin
    p_state : assert (state_same);
    if (!first_r) begin
      p_acc : assert (!loaded_r || acc_same);
      p_vector : assert (!u_ref.u_est.load[ACC+1] || loaded_r);
      p_oldest_first : assert ((oldest & ~stage_first) == '0);
      p_in_flight : assert (!entered_r || loaded_r || (stage_load != '0));
      p_idle :
      assert (entered_r || ((stage_load == '0) && !loaded_r && (u_ref.u_loop.index_r == '0)));
    end
  end

endmodule
