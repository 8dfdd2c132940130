// Matterhorn-TIADC background calibration subsystem.
module mth_top
  import mth_pkg::*;
#(
    parameter int unsigned M = 8,
    parameter int unsigned IN_W = 12,
    parameter int unsigned TAPS = 23,
    parameter bit DERIV2 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    // SAMPLE STREAM
    input  logic                       i_valid,
    input  logic [2*M-1:0][  IN_W-1:0] i_data,
    input  logic [2*M-1:0]             i_ovr,
    output logic                       o_valid,
    output logic [2*M-1:0][ OUT_W-1:0] o_data,
    output logic [2*M-1:0]             o_ovr,
    output logic [  M-1:0][TRIM_W-1:0] o_trim_code,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_STRB_W-1:0] i_pstrb,
    input  logic [APB_PROT_W-1:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    output logic o_irq
);

  localparam int unsigned LANES = 2 * M;

  // CONFIGURATION AND BLOCK TIMER
  mth_cfg_t cfg_sw;
  mth_cfg_t cfg_next;
  mth_cfg_t blk_cfg;
  mth_cfg_t prev_cfg;
  logic mode_req;
  logic blk_wrap;
  logic result_req;
  logic decide_req;
  logic commit_req;

  // SEQUENCER
  mth_seq_status_t seq_status;
  logic timeout_set;
  logic track_set;
  logic est_en;
  logic ctl_en;
  logic est_clk;
  logic ctl_clk;

  // ALIGNED STREAM
  logic [LANES-1:0][IN_W-1:0] aligned_x;
  logic [LANES-1:0] aligned_ovr;
  mth_side_t aligned_side;

  // DIFFERENTIATORS
  logic [LANES-1:0][LVL_W-1:0] level_x;
  logic [LANES-1:0][XD_W-1:0] deriv_xd;
  logic [LANES-1:0][XD_W-1:0] deriv_x2;
  logic x2_busy;

  // ESTIMATOR TAP
  logic [LANES-1:0][OUT_W-1:0] tap_y;
  logic [LANES-1:0] tap_ovr;
  mth_side_t tap_side;

  // CORRELATORS AND SOLVER
  logic blk_done;
  logic [M-2:0][ACC_W-1:0] blk_d;
  logic [ACC_W-1:0] blk_r;
  logic [U_W-1:0] blk_u;
  logic [M-1:0][CNT_W-1:0] blk_cnt;
  logic solve_done;
  logic [M-1:0][DT_STATE_W-1:0] solve_step;

  // GAIN AND OFFSET STATISTICS
  logic stat_done;
  logic [M-1:0][STAT_SUM_W-1:0] stat_sum;
  logic [M-1:0][STAT_SUM_W-1:0] stat_alt;
  logic [M-1:0][STAT_SQ_W-1:0] stat_sq;
  logic [CNT_W-1:0] stat_frames;
  logic [M-1:0][STAT_SUM_W-1:0] stat_half_sum;
  logic [M-1:0][STAT_SQ_W-1:0] stat_half_sq;
  logic [CNT_W-1:0] stat_half_frames;
  logic gainoff_done;
  logic [M-1:0][OFS_STEP_W-1:0] ofs_step;
  logic [M-1:0][GAIN_STEP_W-1:0] gain_step;

  // FREEZE CHECKS
  logic det_done;
  mth_freeze_t det_freeze;
  logic [M-1:0] det_hits;

  // GUARD AND TRIM
  logic prop_valid;
  logic [M-1:0][DT_STATE_W-1:0] prop_state;
  logic skew_adapt;
  logic rollback;
  logic move_valid;
  logic [M-1:0][MOVE_W-1:0] move;
  logic [M-1:0] end_stop;
  logic [M-1:0] reverse;
  logic jumped;
  mth_report_t report;
  mth_guard_status_t guard_status;

  // COEFFICIENT SETS
  logic [M-1:0][OFS_W-1:0] fact_offset;
  logic [M-1:0][GAIN_W-1:0] fact_gain;
  logic [M-1:0][DT_W-1:0] fact_dt;
  logic [M-1:0][TRIM_W-1:0] fact_code;
  logic set_valid;
  logic [M-1:0][OFS_W-1:0] set_offset;
  logic [M-1:0][GAIN_W-1:0] set_gain;
  logic [M-1:0][DT_W-1:0] set_dt;
  logic [M-1:0][DT_STATE_W-1:0] set_dt_state;
  logic [M-1:0][TRIM_W-1:0] set_code;

  mth_regs #(
      .M(M),
      .IN_W(IN_W),
      .TAPS(TAPS),
      .DERIV2(DERIV2)
  ) u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .i_pstrb(i_pstrb),
      .i_pprot(i_pprot),
      .o_prdata(o_prdata),
      .o_pready(o_pready),
      .o_pslverr(o_pslverr),
      .i_blk_wrap(blk_wrap),
      .i_blk_cfg(blk_cfg),
      .o_cfg_sw(cfg_sw),
      .o_mode_req(mode_req),
      .o_fact_offset(fact_offset),
      .o_fact_gain(fact_gain),
      .o_fact_dt(fact_dt),
      .o_fact_code(fact_code),
      .i_set_valid(set_valid),
      .i_set_offset(set_offset),
      .i_set_gain(set_gain),
      .i_set_dt_state(set_dt_state),
      .i_set_code(set_code),
      .i_result_req(result_req),
      .i_prev_est(prev_cfg.est),
      .i_blk_d(blk_d),
      .i_blk_r(blk_r),
      .i_blk_cnt(blk_cnt),
      .i_report(report),
      .i_status(guard_status),
      .i_seq_status(seq_status),
      .i_timeout_set(timeout_set),
      .i_track_set(track_set),
      .o_irq(o_irq)
  );

  mth_pwrseq #(
      .M(M)
  ) u_pwrseq (
      .i_clk(i_clk),
      .i_ctl_clk(ctl_clk),
      .i_rst_n(i_rst_n),
      .i_blk_wrap(blk_wrap),
      .i_decide(decide_req),
      .i_commit(commit_req),
      .i_blk_cfg(blk_cfg),
      .i_prev_cfg(prev_cfg),
      .i_cfg_sw(cfg_sw),
      .i_mode_req(mode_req),
      .i_report(report),
      .i_ofs_step(ofs_step),
      .i_gain_step(gain_step),
      .i_skew_step(solve_step),
      .i_stop(guard_status.stop),
      .o_cfg_next(cfg_next),
      .o_seq_status(seq_status),
      .o_timeout_set(timeout_set),
      .o_track_set(track_set),
      .o_est_en(est_en),
      .o_ctl_en(ctl_en)
  );

  mth_ingress #(
      .M(M),
      .IN_W(IN_W)
  ) u_ingress (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data(i_data),
      .i_ovr(i_ovr),
      .i_cfg_next(cfg_next),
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

  mth_correct #(
      .M(M),
      .IN_W(IN_W),
      .TAPS(TAPS),
      .DERIV2(DERIV2)
  ) u_correct (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_x(aligned_x),
      .i_ovr(aligned_ovr),
      .i_side(aligned_side),
      .o_level(level_x),
      .i_xd(deriv_xd),
      .i_x2(deriv_x2),
      .o_x2_busy(x2_busy),
      .i_set_valid(set_valid),
      .i_set_offset(set_offset),
      .i_set_gain(set_gain),
      .i_set_dt(set_dt),
      .i_set_x2_en(blk_cfg.x2_en),
      .o_tap_y(tap_y),
      .o_tap_ovr(tap_ovr),
      .o_tap_side(tap_side),
      .o_valid(o_valid),
      .o_data(o_data),
      .o_ovr(o_ovr)
  );

  mth_deriv #(
      .LANES(LANES),
      .IN_W(LVL_W),
      .IN_SHIFT(0),
      .TAPS(TAPS)
  ) u_deriv (
      .i_clk(i_clk),
      .i_x  (level_x),
      .o_xd (deriv_xd)
  );

  // SECOND DERIVATIVE
  if (DERIV2) begin : g_deriv2
    logic x2_clk;

    mth_clk_gate u_x2_gate (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_en(x2_busy),
        .i_test_mode(i_test_mode),
        .o_gclk(x2_clk)
    );

    mth_deriv #(
        .LANES(LANES),
        .IN_W(XD_W),
        .IN_SHIFT(X2_IN_SHIFT),
        .TAPS(TAPS)
    ) u_deriv2 (
        .i_clk(x2_clk),
        .i_x  (deriv_xd),
        .o_xd (deriv_x2)
    );
  end else begin : g_no_deriv2
    // Without the x'' stage no clock gate is built, so these go unused.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_gate;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_gate = i_test_mode ^ x2_busy;
    assign deriv_x2 = '0;
  end

  // ESTIMATOR CLOCK
  mth_clk_gate u_est_gate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_en(est_en),
      .i_test_mode(i_test_mode),
      .o_gclk(est_clk)
  );

  mth_xcorr #(
      .M(M)
  ) u_xcorr (
      .i_clk(est_clk),
      .i_rst_n(i_rst_n),
      .i_y(tap_y),
      .i_ovr(tap_ovr),
      .i_side(tap_side),
      .o_blk_done(blk_done),
      .o_d(blk_d),
      .o_r(blk_r),
      .o_u(blk_u),
      .o_cnt(blk_cnt)
  );

  mth_solve #(
      .M(M)
  ) u_solve (
      .i_clk(est_clk),
      .i_rst_n(i_rst_n),
      .i_start(blk_done),
      .i_d(blk_d),
      .i_r(blk_r),
      .i_cnt(blk_cnt),
      .i_mu_k(prev_cfg.mu_k),
      .o_done(solve_done),
      .o_step(solve_step)
  );

  mth_gainoff #(
      .M(M)
  ) u_gainoff (
      .i_clk(est_clk),
      .i_rst_n(i_rst_n),
      .i_y(tap_y),
      .i_ovr(tap_ovr),
      .i_side(tap_side),
      .i_prev_cfg(prev_cfg),
      .o_stat_done(stat_done),
      .o_sum(stat_sum),
      .o_alt(stat_alt),
      .o_sq(stat_sq),
      .o_frames(stat_frames),
      .o_half_frames(stat_half_frames),
      .o_half_sum(stat_half_sum),
      .o_half_sq(stat_half_sq),
      .o_step_done(gainoff_done),
      .o_ofs_step(ofs_step),
      .o_gain_step(gain_step)
  );

  mth_guard_det #(
      .M(M)
  ) u_guard_det (
      .i_clk(est_clk),
      .i_rst_n(i_rst_n),
      .i_start(stat_done),
      .i_sum(stat_sum),
      .i_alt(stat_alt),
      .i_sq(stat_sq),
      .i_half_sum(stat_half_sum),
      .i_half_sq(stat_half_sq),
      .i_frames(stat_frames),
      .i_half_frames(stat_half_frames),
      .i_r(blk_r),
      .i_cnt(blk_cnt),
      .i_prev_cfg(prev_cfg),
      .o_done(det_done),
      .o_freeze(det_freeze),
      .o_hits(det_hits)
  );

  // GUARD AND TRIM CLOCK
  mth_clk_gate u_ctl_gate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_en(ctl_en),
      .i_test_mode(i_test_mode),
      .o_gclk(ctl_clk)
  );

  mth_guard #(
      .M(M)
  ) u_guard (
      .i_clk(ctl_clk),
      .i_rst_n(i_rst_n),
      .i_decide(decide_req),
      .i_commit(commit_req),
      .i_blk_cfg(blk_cfg),
      .i_prev_cfg(prev_cfg),
      .i_step_valid(solve_done),
      .i_step(solve_step),
      .i_stat_valid(gainoff_done),
      .i_ofs_step(ofs_step),
      .i_gain_step(gain_step),
      .i_det_valid(det_done),
      .i_freeze(det_freeze),
      .i_hits(det_hits),
      .i_rss(blk_r),
      .i_q1(stat_sq[0]),
      .i_u(blk_u),
      .i_move_valid(move_valid),
      .i_move(move),
      .i_end_stop(end_stop),
      .i_reverse(reverse),
      .i_jumped(jumped),
      .i_fact_offset(fact_offset),
      .i_fact_gain(fact_gain),
      .i_fact_dt(fact_dt),
      .i_fact_code(fact_code),
      .o_prop_valid(prop_valid),
      .o_prop_state(prop_state),
      .o_skew_adapt(skew_adapt),
      .o_rollback(rollback),
      .o_set_valid(set_valid),
      .o_offset(set_offset),
      .o_gain(set_gain),
      .o_dt(set_dt),
      .o_dt_state(set_dt_state),
      .o_code(set_code),
      .o_trim_code(o_trim_code),
      .o_report(report),
      .o_status(guard_status)
  );

  mth_trim #(
      .M(M)
  ) u_trim (
      .i_clk(ctl_clk),
      .i_rst_n(i_rst_n),
      .i_commit(commit_req),
      .i_prop_valid(prop_valid),
      .i_prop_state(prop_state),
      .i_code(set_code),
      .i_skew_adapt(skew_adapt),
      .i_rollback(rollback),
      .i_load(blk_cfg.load),
      .i_prev_cfg(prev_cfg),
      .o_move_valid(move_valid),
      .o_move(move),
      .o_end_stop(end_stop),
      .o_reverse(reverse),
      .o_jumped(jumped)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_pready_in_reset :
  assert property (o_pready == i_rst_n);

  a_pslverr_in_access :
  assert property (o_pslverr |-> i_psel && i_penable);

  a_data_idle :
  assert property (disable iff (!i_rst_n) !o_valid |-> (o_data == '0) && (o_ovr == '0));

  // The x'' stage holds still while its gate is closed.
  if (DERIV2) begin : g_x2_gate_check
    a_x2_gated :
    assert property (i_rst_n && !i_test_mode && !x2_busy |=> $stable(deriv_x2));
  end

  // Registered outputs are cleared from the first edge of a reset on. The
  // sequence form avoids $past, which has no defined value at the first edge.
  a_reset_outputs :
  assert property (!i_rst_n ##1 !i_rst_n |-> !o_valid && !o_irq && (o_trim_code == '0));

  // The estimator and the guard hold still while their gates are closed.
  a_est_gated :
  assert property (i_rst_n && !i_test_mode && !est_en |=> $stable(blk_d) && $stable(solve_step));

  a_ctl_gated :
  assert property (i_rst_n && !i_test_mode && !ctl_en |=> $stable(
      set_dt_state
  ) && $stable(
      set_code
  ));

  // Every block-end result is in place when the guard decides.
  a_results_by_decide :
  assert property (disable iff (!i_rst_n) decide_req && prev_cfg.est |-> est_en && ctl_en);
`endif

endmodule
