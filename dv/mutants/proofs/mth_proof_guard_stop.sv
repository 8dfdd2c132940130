// Equivalence miter of the runaway stop against its unchanged copy, both driven by the block timer.
module mth_proof_guard_stop
  import mth_pkg::*;
#(
    parameter int unsigned M = 4,
    parameter int unsigned IN_W = 12
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input mth_cfg_t                                  i_cfg_next,
    input logic                                      i_base,
    input logic                                      i_diff,
    input logic                                      i_run_skew,
    input logic                                      i_trim_en,
    input logic     [ RUN_LIM_W-1:0]                 i_run_lim,
    input logic     [         M-1:0][DT_STATE_W-1:0] i_state_p,
    input logic     [         M-1:0][DT_STATE_W-1:0] i_state,
    input logic     [         M-1:0][    TRIM_W-1:0] i_code,
    input logic                                      i_est,
    input logic                                      i_load,
    input logic                                      i_acq_entry,
    input logic                                      i_event,
    input logic                                      i_adapted,
    input logic                                      i_moved,
    input logic     [  BLOCKS_W-1:0]                 i_stop_hold,
    input logic     [STOP_CAP_W-1:0]                 i_stop_cap,
    input logic     [  BLOCKS_W-1:0]                 i_stop_clean,
    input logic     [     ACC_W-1:0]                 i_rss,
    input logic     [ STAT_SQ_W-1:0]                 i_q1,
    input logic                                      i_sig_clean,
    input logic     [STOP_SIG_W-1:0]                 i_stop_sig,
    input logic                                      i_stat_valid,
    input logic     [       U_W-1:0]                 i_u,
    input logic                                      i_skew_block,
    input logic                                      i_jumped,
    input logic     [QUAL_LIM_W-1:0]                 i_qual_lim,
    input logic                                      i_drift
);

  localparam int unsigned LANES = 2 * M;

  typedef logic [BLK_CNT_W-1:0] count_t;

  logic blk_wrap;
  logic result_req;
  logic decide_req;
  logic commit_req;
  mth_cfg_t blk_cfg;
  mth_cfg_t prev_cfg;
  logic [LANES-1:0][IN_W-1:0] aligned_x;
  logic [LANES-1:0] aligned_ovr;
  mth_side_t aligned_side;

  logic runaway;
  logic [M-1:1][DT_STATE_W-1:0] event_state;
  logic [M-1:1][TRIM_W-1:0] event_code;
  logic stop;
  logic [STOP_CNT_W-1:0] stop_count;
  logic [STOP_CAP_W-1:0] stop_exp;
  logic stop_wait;
  logic stop_qual;

  logic gold_runaway;
  logic [M-1:1][DT_STATE_W-1:0] gold_event_state;
  logic [M-1:1][TRIM_W-1:0] gold_event_code;
  logic gold_stop;
  logic [STOP_CNT_W-1:0] gold_stop_count;
  logic [STOP_CAP_W-1:0] gold_stop_exp;
  logic gold_stop_wait;
  logic gold_stop_qual;

  // BLOCK TIMER
  // Decision and commit come from the timer as in mth_top. The samples
  // reach nothing here, so they are tied off.
  mth_ingress #(
      .M(M),
      .IN_W(IN_W)
  ) u_ingress (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b0),
      .i_data('0),
      .i_ovr('0),
      .i_cfg_next(i_cfg_next),
      .o_blk_wrap(blk_wrap),
      .o_result_req(result_req),
      .o_decide_req(decide_req),
      .o_commit_req(commit_req),
      .o_blk_cfg(blk_cfg),
      .o_prev_cfg(prev_cfg),
      .o_x(aligned_x),
      .o_ovr(aligned_ovr),
      .o_side(aligned_side)
  );

  // MUTATED STOP
  mth_guard_stop #(
      .M(M)
  ) u_stop (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_base(i_base),
      .i_diff(i_diff),
      .i_run_skew(i_run_skew),
      .i_trim_en(i_trim_en),
      .i_run_lim(i_run_lim),
      .i_state_p(i_state_p),
      .i_state(i_state),
      .i_code(i_code),
      .o_runaway(runaway),
      .o_event_state(event_state),
      .o_event_code(event_code),
      .i_commit(commit_req),
      .i_est(i_est),
      .i_load(i_load),
      .i_acq_entry(i_acq_entry),
      .i_event(i_event),
      .i_adapted(i_adapted),
      .i_moved(i_moved),
      .i_stop_hold(i_stop_hold),
      .i_stop_cap(i_stop_cap),
      .i_stop_clean(i_stop_clean),
      .o_stop(stop),
      .o_stop_count(stop_count),
      .o_stop_exp(stop_exp),
      .i_decide(decide_req),
      .i_rss(i_rss),
      .i_q1(i_q1),
      .i_sig_clean(i_sig_clean),
      .i_stop_sig(i_stop_sig),
      .o_stop_wait(stop_wait),
      .i_stat_valid(i_stat_valid),
      .i_u(i_u),
      .i_skew_block(i_skew_block),
      .i_jumped(i_jumped),
      .i_qual_lim(i_qual_lim),
      .i_drift(i_drift),
      .o_stop_qual(stop_qual)
  );

  // UNCHANGED STOP
  mth_guard_stop_gold #(
      .M(M)
  ) u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_base(i_base),
      .i_diff(i_diff),
      .i_run_skew(i_run_skew),
      .i_trim_en(i_trim_en),
      .i_run_lim(i_run_lim),
      .i_state_p(i_state_p),
      .i_state(i_state),
      .i_code(i_code),
      .o_runaway(gold_runaway),
      .o_event_state(gold_event_state),
      .o_event_code(gold_event_code),
      .i_commit(commit_req),
      .i_est(i_est),
      .i_load(i_load),
      .i_acq_entry(i_acq_entry),
      .i_event(i_event),
      .i_adapted(i_adapted),
      .i_moved(i_moved),
      .i_stop_hold(i_stop_hold),
      .i_stop_cap(i_stop_cap),
      .i_stop_clean(i_stop_clean),
      .o_stop(gold_stop),
      .o_stop_count(gold_stop_count),
      .o_stop_exp(gold_stop_exp),
      .i_decide(decide_req),
      .i_rss(i_rss),
      .i_q1(i_q1),
      .i_sig_clean(i_sig_clean),
      .i_stop_sig(i_stop_sig),
      .o_stop_wait(gold_stop_wait),
      .i_stat_valid(i_stat_valid),
      .i_u(i_u),
      .i_skew_block(i_skew_block),
      .i_jumped(i_jumped),
      .i_qual_lim(i_qual_lim),
      .i_drift(i_drift),
      .o_stop_qual(gold_stop_qual)
  );

  // FIRST CYCLE
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // REFERENCE BLOCK CYCLE
  count_t cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || blk_wrap) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + count_t'(1);
    end
  end

  function automatic logic cycle_in(input int unsigned first, input int unsigned last);
    return (cycle_r >= count_t'(first)) && (cycle_r <= count_t'(last));
  endfunction

  // SHARED STATE
  // Every register of the stop except the release reference, its change
  // count and the signature change computed from it.
  function automatic logic quality_same();
    return (u_gold.quality_stage_r == u_stop.quality_stage_r) &&
        (u_gold.quality_ready_r == u_stop.quality_ready_r) &&
        (u_gold.u_lead_r == u_stop.u_lead_r) && (u_gold.u_frac_r == u_stop.u_frac_r) &&
        (u_gold.u_log_r == u_stop.u_log_r) && (u_gold.u_lambda_r == u_stop.u_lambda_r) &&
        (u_gold.u_zero_r == u_stop.u_zero_r) &&
        (u_gold.quality_r == u_stop.quality_r) &&
        (u_gold.quality_valid_r == u_stop.quality_valid_r) &&
        (u_gold.quality_diff_r == u_stop.quality_diff_r) &&
        (u_gold.quality_bound_r == u_stop.quality_bound_r) &&
        (u_gold.level_diff_r == u_stop.level_diff_r) &&
        (u_gold.quality_over_r == u_stop.quality_over_r) &&
        (u_gold.quality_single_r == u_stop.quality_single_r) &&
        (u_gold.quality_lower_r == u_stop.quality_lower_r) &&
        (u_gold.level_moved_r == u_stop.level_moved_r) && (u_gold.qref_r == u_stop.qref_r) &&
        (u_gold.lref_r == u_stop.lref_r) && (u_gold.qref_valid_r == u_stop.qref_valid_r) &&
        (u_gold.over_flag_r == u_stop.over_flag_r) &&
        (u_gold.level_count_r == u_stop.level_count_r) &&
        (u_gold.qsnap_state_r == u_stop.qsnap_state_r) &&
        (u_gold.qsnap_code_r == u_stop.qsnap_code_r) && (u_gold.stop_qual_r == u_stop.stop_qual_r);
  endfunction

  function automatic logic shared_same();
    return (u_gold.rel_r == u_stop.rel_r) && (u_gold.wide_r == u_stop.wide_r) &&
        (u_gold.flag_stage_r == u_stop.flag_stage_r) &&
        (u_gold.quality_write_r == u_stop.quality_write_r) &&
        (u_gold.event_state_r == u_stop.event_state_r) &&
        (u_gold.event_code_r == u_stop.event_code_r) && (u_gold.sat_r == u_stop.sat_r) &&
        (u_gold.count_r == u_stop.count_r) && (u_gold.exp_r == u_stop.exp_r) &&
        (u_gold.clean_r == u_stop.clean_r) && (u_gold.wait_r == u_stop.wait_r) &&
        (u_gold.first_r == u_stop.first_r) && (u_gold.sig_stage_r == u_stop.sig_stage_r) &&
        (u_gold.sig_ready_r == u_stop.sig_ready_r) && (u_gold.r_neg_r == u_stop.r_neg_r) &&
        (u_gold.r_carry_r == u_stop.r_carry_r) && (u_gold.r_lo_r == u_stop.r_lo_r) &&
        (u_gold.r_hi_r == u_stop.r_hi_r) && (u_gold.r_mag_r == u_stop.r_mag_r) &&
        (u_gold.r_lead_r == u_stop.r_lead_r) && (u_gold.r_frac_r == u_stop.r_frac_r) &&
        (u_gold.r_log_r == u_stop.r_log_r) && (u_gold.r_zero_r == u_stop.r_zero_r) &&
        (u_gold.q_lead_r == u_stop.q_lead_r) && (u_gold.q_frac_r == u_stop.q_frac_r) &&
        (u_gold.q_log_r == u_stop.q_log_r) && (u_gold.q_lambda_r == u_stop.q_lambda_r) &&
        (u_gold.q_zero_r == u_stop.q_zero_r) && (u_gold.sigma_r == u_stop.sigma_r) &&
        (u_gold.sigma_valid_r == u_stop.sigma_valid_r) && quality_same();
  endfunction

  function automatic logic reference_same();
    return (u_gold.ref_r == u_stop.ref_r) && (u_gold.ref_valid_r == u_stop.ref_valid_r) &&
        (u_gold.changes_r == u_stop.changes_r);
  endfunction

  // ENVIRONMENT
  // Both copies power up in the same state, which is any state. Reset is
  // low in the first cycle and free after it.
  a_same_start :
  assume property (@(posedge i_clk) !init_r || (shared_same() && reference_same() &&
      (u_gold.delta_r == u_stop.delta_r) && (u_gold.changed_r == u_stop.changed_r)));

  a_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // STOP OUTPUTS EQUAL
  a_same_outputs :
  assert property (@(posedge i_clk)
      {gold_runaway, gold_event_state, gold_event_code, gold_stop, gold_stop_count,
       gold_stop_exp, gold_stop_wait, gold_stop_qual}
      == {runaway, event_state, event_code, stop, stop_count, stop_exp, stop_wait, stop_qual});

  // INDUCTION INVARIANTS
  // Block timer, as in the handoff proof
  a_cycle_count :
  assert property (@(posedge i_clk) init_r || (cycle_r == u_ingress.count_r));

  a_count_in_block :
  assert property (@(posedge i_clk) init_r || (u_ingress.count_r <= u_ingress.last_count));

  a_wrap_at_last :
  assert property (@(posedge i_clk)
      init_r || (blk_cfg.mode == MODE_OFF) || (blk_wrap == (u_ingress.count_r == u_ingress.last_count)));

  a_off_at_zero :
  assert property (@(posedge i_clk)
      init_r || (blk_cfg.mode != MODE_OFF) || (blk_wrap && (u_ingress.count_r == '0)));

  a_decide_req_cycle :
  assert property (@(posedge i_clk) init_r || (decide_req == (cycle_r == count_t'(DECIDE_CYCLE))));

  a_commit_req_cycle :
  assert property (@(posedge i_clk)
      init_r || (commit_req == (cycle_r == count_t'(COMMIT_CYCLE - 2))));

  // Signature stages, placed by block cycle
  a_sig_stages :
  assert property (@(posedge i_clk) init_r || (u_stop.sig_stage_r == {
      cycle_r == count_t'(DECIDE_CYCLE + 7),
      cycle_r == count_t'(DECIDE_CYCLE + 6),
      cycle_r == count_t'(DECIDE_CYCLE + 5),
      cycle_r == count_t'(DECIDE_CYCLE + 4),
      cycle_r == count_t'(DECIDE_CYCLE + 3),
      cycle_r == count_t'(DECIDE_CYCLE + 2),
      cycle_r == count_t'(DECIDE_CYCLE + 1)}));

  // The copies part only at a commit of a loop that is not stopped, and an
  // event makes the reference equal again before the stop can start. The
  // change flag is formed from that reference in every block before its
  // commit.
  a_shared_same :
  assert property (@(posedge i_clk) shared_same());

  a_reference_same :
  assert property (@(posedge i_clk) !stop || reference_same());

  a_delta_same :
  assert property (@(posedge i_clk) !stop || !cycle_in(
      DECIDE_CYCLE + 7, COMMIT_CYCLE - 2
  ) || (u_gold.delta_r == u_stop.delta_r));

  a_changed_same :
  assert property (@(posedge i_clk) !stop || !cycle_in(
      DECIDE_CYCLE + 8, COMMIT_CYCLE - 2
  ) || (u_gold.changed_r == u_stop.changed_r));

endmodule
