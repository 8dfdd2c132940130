// Formal wrapper for the arrival of the block-end results before the decision cycle.
module mth_formal_order
  import mth_pkg::*;
#(
    parameter int unsigned M = 4,
    parameter int unsigned IN_W = 12,
    parameter int unsigned TAPS = 31,
    parameter bit DERIV2 = 1'b1
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_valid,
    input mth_cfg_t                      i_cfg_sw,
    input logic                          i_mode_req,
    input logic     [2*M-1:0][OUT_W-1:0] i_y,
    input logic     [2*M-1:0]            i_ovr
);

  localparam int unsigned LANES = 2 * M;
  localparam int unsigned TICK_RSS = 4 * M;  // the detector reads R'ss and the counts from here

  typedef logic [BLK_CNT_W-1:0] count_t;

  // BLOCK TIMER AND TAP
  logic blk_wrap;
  logic result_req;
  logic decide_req;
  logic commit_req;
  mth_cfg_t blk_cfg;
  mth_cfg_t prev_cfg;
  logic [LANES-1:0][IN_W-1:0] aligned_x;
  logic [LANES-1:0] aligned_ovr;
  mth_side_t aligned_side;
  logic [LANES-1:0][LVL_W-1:0] level_x;
  logic x2_busy;
  logic [LANES-1:0][OUT_W-1:0] tap_y;
  logic [LANES-1:0] tap_ovr;
  mth_side_t tap_side;
  logic out_valid;
  logic [LANES-1:0][OUT_W-1:0] out_data;
  logic [LANES-1:0] out_ovr;

  // ESTIMATOR
  logic blk_done;
  logic [M-2:0][ACC_W-1:0] blk_d;
  logic [ACC_W-1:0] blk_r;
  logic [U_W-1:0] blk_u;
  logic [M-1:0][CNT_W-1:0] blk_cnt;
  logic solve_done;
  logic [M-1:0][DT_STATE_W-1:0] solve_step;
  logic stat_done;
  logic [M-1:0][STAT_SUM_W-1:0] stat_sum;
  logic [M-1:0][STAT_SUM_W-1:0] stat_alt;
  logic [M-1:0][STAT_SQ_W-1:0] stat_sq;
  logic [CNT_W-1:0] stat_frames;
  logic [M-1:0][STAT_SUM_W-1:0] stat_half_sum;
  logic [M-1:0][STAT_SQ_W-1:0] stat_half_sq;
  logic [CNT_W-1:0] stat_half_frames;
  logic step_done;
  logic [M-1:0][OFS_STEP_W-1:0] ofs_step;
  logic [M-1:0][GAIN_STEP_W-1:0] gain_step;
  logic det_done;
  mth_freeze_t det_freeze;
  logic [M-1:0] det_hits;

  // SEQUENCER
  mth_cfg_t cfg_next;
  mth_seq_status_t seq_status;
  logic timeout_set;
  logic track_set;
  logic est_en;
  logic ctl_en;

  // UNITS
  // The correction path only carries the sideband to the estimator tap, so
  // its samples and coefficient sets are tied off. The estimator takes free
  // samples and overrange flags in place of the tap's, which covers every
  // value the tap can deliver. Every unit runs on the ungated clock. The
  // sequencer makes each block's configuration from a free software
  // configuration and mode request, as in the top, and its estimator clock
  // enable must be high whenever the estimator has work.
  mth_ingress #(
      .M(M),
      .IN_W(IN_W)
  ) u_ingress (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data('0),
      .i_ovr('0),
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
      .i_x('0),
      .i_ovr('0),
      .i_side(aligned_side),
      .o_level(level_x),
      .i_xd('0),
      .i_x2('0),
      .o_x2_busy(x2_busy),
      .i_set_valid(1'b0),
      .i_set_offset('0),
      .i_set_gain('0),
      .i_set_dt('0),
      .i_set_x2_en(blk_cfg.x2_en),
      .o_tap_y(tap_y),
      .o_tap_ovr(tap_ovr),
      .o_tap_side(tap_side),
      .o_valid(out_valid),
      .o_data(out_data),
      .o_ovr(out_ovr)
  );

  mth_xcorr #(
      .M(M)
  ) u_xcorr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_y(i_y),
      .i_ovr(i_ovr),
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
      .i_clk(i_clk),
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
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_y(i_y),
      .i_ovr(i_ovr),
      .i_side(tap_side),
      .i_prev_cfg(prev_cfg),
      .o_stat_done(stat_done),
      .o_sum(stat_sum),
      .o_alt(stat_alt),
      .o_sq(stat_sq),
      .o_frames(stat_frames),
      .o_half_sum(stat_half_sum),
      .o_half_sq(stat_half_sq),
      .o_half_frames(stat_half_frames),
      .o_step_done(step_done),
      .o_ofs_step(ofs_step),
      .o_gain_step(gain_step)
  );

  mth_guard_det #(
      .M(M)
  ) u_guard_det (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(stat_done),
      .i_sum(stat_sum),
      .i_alt(stat_alt),
      .i_sq(stat_sq),
      .i_half_sum(stat_half_sum),
      .i_half_sq(stat_half_sq),
      .i_half_frames(stat_half_frames),
      .i_frames(stat_frames),
      .i_r(blk_r),
      .i_cnt(blk_cnt),
      .i_prev_cfg(prev_cfg),
      .o_done(det_done),
      .o_freeze(det_freeze),
      .o_hits(det_hits)
  );

  // No loop reports a commit and the guard never stops, so the settle
  // windows stay empty.
  mth_pwrseq #(
      .M(M)
  ) u_pwrseq (
      .i_clk(i_clk),
      .i_ctl_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_blk_wrap(blk_wrap),
      .i_decide(decide_req),
      .i_commit(commit_req),
      .i_blk_cfg(blk_cfg),
      .i_prev_cfg(prev_cfg),
      .i_cfg_sw(i_cfg_sw),
      .i_mode_req(i_mode_req),
      .i_report('0),
      .i_ofs_step(ofs_step),
      .i_gain_step(gain_step),
      .i_skew_step(solve_step),
      .i_stop(1'b0),
      .o_cfg_next(cfg_next),
      .o_seq_status(seq_status),
      .o_timeout_set(timeout_set),
      .o_track_set(track_set),
      .o_est_en(est_en),
      .o_ctl_en(ctl_en)
  );

  // FIRST CYCLE
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // BLOCK CYCLE
  count_t cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || blk_wrap) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + count_t'(1);
    end
  end

  // RESULTS OF THIS BLOCK
  // Each flag is set by its unit's done strobe and cleared at every boundary
  // outside off. A run of off blocks thus counts as part of the block after
  // it, which receives the results of a window that off cut.
  localparam int unsigned RESULTS = 5;
  localparam int unsigned XCORR = 0;
  localparam int unsigned SOLVE = 1;
  localparam int unsigned STAT = 2;
  localparam int unsigned STEP = 3;
  localparam int unsigned DET = 4;

  logic [RESULTS-1:0] done;
  logic [RESULTS-1:0] seen_r;

  assign done[XCORR] = blk_done;
  assign done[SOLVE] = solve_done;
  assign done[STAT]  = stat_done;
  assign done[STEP]  = step_done;
  assign done[DET]   = det_done;

  // Detector walk position, widened so that no width of the unit is named here
  logic [15:0] det_tick;

  assign det_tick = 16'(u_guard_det.tick_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (blk_wrap && (blk_cfg.mode != MODE_OFF))) begin
      seen_r <= '0;
    end else begin
      seen_r <= seen_r | done;
    end
  end

  // WORK IN FLIGHT
  // Every result is owed from the last window cycle at the tap until its
  // done strobe.
  logic [RESULTS-1:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= (owed_r & ~done) | {RESULTS{tap_side.est && tap_side.blk_last}};
    end
  end

  // ENVIRONMENT
  // The register file clamps LLOG into the supported range, so every L
  // from 2^10 to 2^16 is covered.
  a_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  a_llog_legal :
  assume property (@(posedge i_clk)
      (i_cfg_sw.l_log2 >= LLOG_W'(LLOG_MIN)) && (i_cfg_sw.l_log2 <= LLOG_W'(LLOG_MAX)));

  // PROPERTIES
  // After an estimation block every result is in place when the guard
  // decides, and no unit delivers a result from the decision cycle on.
  a_results_by_decide :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !decide_req || !prev_cfg.est
      || (seen_r == '1));

  a_results_before_decide :
  assert property (@(posedge i_clk) init_r || !i_rst_n || (done == '0)
      || (cycle_r < count_t'(DECIDE_CYCLE)));

  a_one_result :
  assert property (@(posedge i_clk) init_r || !i_rst_n || ((done & seen_r) == '0));

  // The estimator clock is open while the tap carries an estimation block
  // and until every result of its window is delivered, whatever mode follows.
  a_clock_for_work :
  assert property (@(posedge i_clk) init_r || !i_rst_n || est_en
      || (!tap_side.est && (owed_r == '0)));

  // Each unit that starts on another's result is idle when it comes, and
  // the detectors read R'ss and the counts only after the correlators.
  a_solver_idle :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !blk_done
      || (u_solve.state_r == SOLVE_IDLE));

  a_detector_idle :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !stat_done || !u_guard_det.busy_r);

  a_detector_reads_late :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !u_guard_det.busy_r
      || (det_tick < 16'(TICK_RSS)) || seen_r[XCORR]);

  // INVARIANTS
  // Block timer, as in the handoff wrapper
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

  a_llog_held :
  assert property (@(posedge i_clk)
      init_r || ((blk_cfg.l_log2 >= LLOG_W'(LLOG_MIN)) && (blk_cfg.l_log2 <= LLOG_W'(LLOG_MAX))));

  a_decide_req_cycle :
  assert property (@(posedge i_clk) init_r || (decide_req == (cycle_r == count_t'(DECIDE_CYCLE))));

`ifdef VERILATOR
  // CONCURRENT FORMS
  s_results_by_decide :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide_req && prev_cfg.est |-> seen_r == '1);

  s_results_before_decide :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done != '0 |-> cycle_r < count_t'(DECIDE_CYCLE));

  s_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done & seen_r) == '0);

  s_clock_for_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tap_side.est || (owed_r != '0) |-> est_en);

  s_solver_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      blk_done |-> u_solve.state_r == SOLVE_IDLE);

  s_detector_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stat_done |-> !u_guard_det.busy_r);

  s_detector_reads_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_guard_det.busy_r && det_tick >= 16'(TICK_RSS)
      |-> seen_r[XCORR]);
`endif

endmodule
