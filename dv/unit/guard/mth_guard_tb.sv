// Test wrapper of mth_guard with the configuration and outcome structures on plain ports.
module mth_guard_tb
  import mth_pkg::*;
#(
    parameter  int unsigned M           = 8,
    localparam int unsigned SIGMA_OUT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // BLOCK EVENTS
    input logic i_decide,
    input logic i_commit,
    input logic i_load,
    input logic i_track_entry,
    input logic i_acq_entry,
    input logic [2:0] i_prev_mode,
    input logic [1:0] i_prev_phase,
    input logic i_prev_est,
    input logic [DT_STATE_W-1:0] i_step_lim,
    input logic [DT_STATE_W-1:0] i_drift_lim,
    input logic [BLOCKS_W-1:0] i_window,
    input logic [BLOCKS_W-1:0] i_hold,
    input logic i_trim_en,
    input logic [RUN_LIM_W-1:0] i_run_lim,
    input logic [BLOCKS_W-1:0] i_stop_hold,
    input logic [STOP_CAP_W-1:0] i_stop_cap,
    input logic [BLOCKS_W-1:0] i_stop_clean,
    input logic [STOP_SIG_W-1:0] i_stop_sig,
    input logic [QUAL_LIM_W-1:0] i_qual_lim,

    // PROPOSALS
    input logic i_step_valid,
    input logic [M-1:0][DT_STATE_W-1:0] i_step,
    input logic i_stat_valid,
    input logic [M-1:0][OFS_STEP_W-1:0] i_ofs_step,
    input logic [M-1:0][GAIN_STEP_W-1:0] i_gain_step,
    input logic i_det_valid,
    input logic [7:0] i_why,  // quiet, det_odd, det_even, ofs_implausible, rss_low, frames, hold, clipped
    input logic [M-1:0] i_hits,
    input logic [ACC_W-1:0] i_rss,
    input logic [STAT_SQ_W-1:0] i_q1,
    input logic [U_W-1:0] i_u,

    // TRIM MOVES
    input logic i_move_valid,
    input logic [M-1:0][MOVE_W-1:0] i_move,
    input logic [M-1:0] i_end_stop,
    input logic [M-1:0] i_reverse,
    input logic i_jumped,

    // FACTORY SET
    input logic [M-1:0][ OFS_W-1:0] i_fact_offset,
    input logic [M-1:0][GAIN_W-1:0] i_fact_gain,
    input logic [M-1:0][  DT_W-1:0] i_fact_dt,
    input logic [M-1:0][TRIM_W-1:0] i_fact_code,

    // PROPOSALS TO TRIM
    output logic o_prop_valid,
    output logic [M-1:0][DT_STATE_W-1:0] o_prop_state,
    output logic o_skew_adapt,
    output logic o_rollback,

    // CURRENT SET
    output logic o_set_valid,
    output logic [M-1:0][OFS_W-1:0] o_offset,
    output logic [M-1:0][OFS_STATE_W-1:0] o_ofs_state,
    output logic [M-1:0][GAIN_W-1:0] o_gain,
    output logic [M-1:0][DT_W-1:0] o_dt,
    output logic [M-1:0][DT_STATE_W-1:0] o_dt_state,
    output logic [M-1:0][TRIM_W-1:0] o_code,
    output logic [M-1:0][TRIM_W-1:0] o_trim_code,

    // REPORT
    output logic o_rep_valid,
    output logic o_rep_est,
    output logic [2:0] o_rep_mode,
    output logic [1:0] o_rep_phase,
    output logic [2:0] o_rep_allowed,  // offset, gain, skew
    output logic [2:0] o_rep_adapted,
    output logic [7:0] o_rep_why,
    output logic o_rep_frozen,
    output logic o_rep_load,
    output logic o_rep_rollback,
    output logic o_rep_runaway,
    output logic o_rep_stopped,
    output logic o_rep_clamp,
    output logic [OFS_STEP_W-1:0] o_rep_max_ofs,
    output logic [STEP_MAG_W-1:0] o_rep_max_gain,
    output logic [DT_STATE_W-1:0] o_rep_max_skew,

    // STATUS
    output logic [MAX_M-1:0] o_st_clamp,
    output logic [MAX_M-1:0] o_st_sat,
    output logic [MAX_M-1:0] o_st_dtsat,
    output logic [MAX_M-1:0] o_st_end_stop,
    output logic [MAX_M-1:0] o_st_reverse,
    output logic [MAX_M-1:0] o_st_moved,
    output logic [MAX_M-1:0] o_st_hits,
    output logic o_st_hold,
    output logic o_st_stop,
    output logic [STOP_CNT_W-1:0] o_st_stop_count,
    output logic [STOP_CAP_W-1:0] o_st_stop_exp,
    output logic o_st_stop_wait,
    output logic o_st_stop_qual,

    // SIGNATURE
    output logic [mth_solve_tab_pkg::LOG_ENTRIES-1:0][mth_solve_tab_pkg::LOG_ENTRY_W-1:0] o_log,
    output logic [SIGMA_OUT_W-1:0] o_sigma,
    output logic o_sigma_valid,

    // QUALITY
    output logic [SIGMA_OUT_W-1:0] o_quality,
    output logic o_quality_valid,
    output logic [SIGMA_OUT_W-1:0] o_qref,
    output logic [SIGMA_OUT_W-1:0] o_lref,
    output logic o_qref_valid,
    output logic o_over_flag,
    output logic [2:0] o_level_count
);


  mth_cfg_t blk_cfg;
  mth_cfg_t prev_cfg;
  mth_freeze_t freeze;
  mth_report_t report;
  mth_guard_status_t status;

  // CONFIGURATIONS
  always_comb begin
    blk_cfg = CFG_RESET;
    blk_cfg.load = i_load;
    blk_cfg.track_entry = i_track_entry;
    blk_cfg.acq_entry = i_acq_entry;
    prev_cfg = CFG_RESET;
    prev_cfg.mode = mth_mode_e'(i_prev_mode);
    prev_cfg.phase = mth_phase_e'(i_prev_phase);
    prev_cfg.est = i_prev_est;
    prev_cfg.loop.step_lim = i_step_lim;
    prev_cfg.loop.drift_lim = i_drift_lim;
    prev_cfg.loop.window = i_window;
    prev_cfg.loop.hold = i_hold;
    prev_cfg.loop.trim_en = i_trim_en;
    prev_cfg.loop.run_lim = i_run_lim;
    prev_cfg.loop.stop_hold = i_stop_hold;
    prev_cfg.loop.stop_cap = i_stop_cap;
    prev_cfg.loop.stop_clean = i_stop_clean;
    prev_cfg.loop.stop_sig = i_stop_sig;
    prev_cfg.loop.qual_lim = i_qual_lim;
  end

  assign freeze = '{
          quiet: i_why[0],
          det_odd: i_why[1],
          det_even: i_why[2],
          ofs_implausible: i_why[3],
          rss_low: i_why[4],
          frames: i_why[5],
          clipped: i_why[7],
          hold: i_why[6]
      };

  mth_guard #(
      .M(M)
  ) u_guard (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_decide(i_decide),
      .i_commit(i_commit),
      .i_blk_cfg(blk_cfg),
      .i_prev_cfg(prev_cfg),
      .i_step_valid(i_step_valid),
      .i_step(i_step),
      .i_stat_valid(i_stat_valid),
      .i_ofs_step(i_ofs_step),
      .i_gain_step(i_gain_step),
      .i_det_valid(i_det_valid),
      .i_freeze(freeze),
      .i_hits(i_hits),
      .i_rss(i_rss),
      .i_q1(i_q1),
      .i_u(i_u),
      .i_move_valid(i_move_valid),
      .i_move(i_move),
      .i_end_stop(i_end_stop),
      .i_reverse(i_reverse),
      .i_jumped(i_jumped),
      .i_fact_offset(i_fact_offset),
      .i_fact_gain(i_fact_gain),
      .i_fact_dt(i_fact_dt),
      .i_fact_code(i_fact_code),
      .o_prop_valid(o_prop_valid),
      .o_prop_state(o_prop_state),
      .o_skew_adapt(o_skew_adapt),
      .o_rollback(o_rollback),
      .o_set_valid(o_set_valid),
      .o_offset(o_offset),
      .o_gain(o_gain),
      .o_dt(o_dt),
      .o_dt_state(o_dt_state),
      .o_code(o_code),
      .o_trim_code(o_trim_code),
      .o_report(report),
      .o_status(status)
  );

  // The offset loop state has no port of its own
  assign o_ofs_state = u_guard.live_ofs_state;

  // OUTCOME
  assign o_rep_valid = report.valid;
  assign o_rep_est = report.est;
  assign o_rep_mode = report.mode;
  assign o_rep_phase = report.phase;
  assign o_rep_allowed = {report.allowed.skew, report.allowed.gain, report.allowed.offset};
  assign o_rep_adapted = {report.adapted.skew, report.adapted.gain, report.adapted.offset};
  assign o_rep_why = {
    report.freeze.clipped,
    report.freeze.hold,
    report.freeze.frames,
    report.freeze.rss_low,
    report.freeze.ofs_implausible,
    report.freeze.det_even,
    report.freeze.det_odd,
    report.freeze.quiet
  };
  assign o_rep_frozen = report.frozen;
  assign o_rep_load = report.load;
  assign o_rep_rollback = report.rollback;
  assign o_rep_runaway = report.runaway;
  assign o_rep_stopped = report.stopped;
  assign o_rep_clamp = report.clamp;
  assign o_rep_max_ofs = report.max_ofs_step;
  assign o_rep_max_gain = report.max_gain_step;
  assign o_rep_max_skew = report.max_skew_step;

  assign o_st_clamp = status.clamp;
  assign o_st_sat = status.sat;
  assign o_st_dtsat = status.dtsat;
  assign o_st_end_stop = status.end_stop;
  assign o_st_reverse = status.reverse;
  assign o_st_moved = status.moved;
  assign o_st_hits = status.hits;
  assign o_st_hold = status.hold;
  assign o_st_stop = status.stop;
  assign o_st_stop_count = status.stop_count;
  assign o_st_stop_exp = status.stop_exp;
  assign o_st_stop_wait = status.stop_wait;
  assign o_st_stop_qual = status.stop_qual;

  // The signature of the last block has no port of its own
  for (genvar f = 0; f < mth_solve_tab_pkg::LOG_ENTRIES; f++) begin : g_log
    assign o_log[f] = mth_solve_tab_pkg::LOG[f];
  end
  assign o_sigma = SIGMA_OUT_W'($signed(u_guard.u_stop.sigma_r));
  assign o_sigma_valid = u_guard.u_stop.sigma_valid_r;

  // The quality figure and its reference have no ports of their own
  assign o_quality = SIGMA_OUT_W'($signed(u_guard.u_stop.quality_r));
  assign o_quality_valid = u_guard.u_stop.quality_valid_r;
  assign o_qref = SIGMA_OUT_W'($signed(u_guard.u_stop.qref_r));
  assign o_lref = SIGMA_OUT_W'(u_guard.u_stop.lref_r);
  assign o_qref_valid = u_guard.u_stop.qref_valid_r;
  assign o_over_flag = u_guard.u_stop.over_flag_r;
  assign o_level_count = 3'(u_guard.u_stop.level_count_r);

endmodule
