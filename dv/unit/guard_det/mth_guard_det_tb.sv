// Test wrapper of mth_gainoff feeding mth_guard_det as wired in the top.
module mth_guard_det_tb
  import mth_pkg::*;
#(
    parameter int unsigned M = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // TAP
    input logic [2*M-1:0][OUT_W-1:0] i_y,
    input logic [2*M-1:0] i_ovr,
    input logic i_clean,
    input logic i_est,
    input logic i_acc_g0,
    input logic i_acc_g1,
    input logic i_late,
    input logic i_blk_last,

    // BLOCK CONFIGURATION
    input logic [LLOG_W-1:0] i_l_log2,
    input logic [KSHIFT_W-1:0] i_k_off,
    input logic [KSHIFT_W-1:0] i_k_gain,
    input logic [QUIET_W-1:0] i_quiet_thr,
    input logic [DET_THR_W-1:0] i_det_thr,
    input logic [RSS_THR_W-1:0] i_rss_thr,
    input logic [THR16_W-1:0] i_ofs_plaus,

    // CORRELATOR RESULTS
    input logic [ACC_W-1:0] i_r,
    input logic [M-1:0][CNT_W-1:0] i_cnt,

    // STATISTICS
    output logic o_stat_done,
    output logic [M-1:0][STAT_SUM_W-1:0] o_sum,
    output logic [M-1:0][STAT_SUM_W-1:0] o_alt,
    output logic [M-1:0][STAT_SQ_W-1:0] o_sq,
    output logic [CNT_W-1:0] o_frames,
    output logic [CNT_W-1:0] o_half_frames,
    output logic [M-1:0][STAT_SUM_W-1:0] o_half_sum,
    output logic [M-1:0][STAT_SQ_W-1:0] o_half_sq,
    output logic o_step_done,
    output logic [M-1:0][OFS_STEP_W-1:0] o_ofs_step,
    output logic [M-1:0][GAIN_STEP_W-1:0] o_gain_step,

    // FREEZE CHECKS
    output logic o_det_done,
    output logic [7:0] o_freeze,  // quiet, det_odd, det_even, ofs_implausible, rss_low, frames, clipped, hold
    output logic [M-1:0] o_hits
);

  mth_side_t side;
  mth_cfg_t cfg;
  mth_freeze_t freeze;

  // SIDEBAND AND CONFIGURATION
  always_comb begin
    side = SIDE_IDLE;
    side.valid = i_clean;
    side.clean = i_clean;
    side.est = i_est;
    side.acc_g0 = i_acc_g0;
    side.acc_g1 = i_acc_g1;
    side.late = i_late;
    side.blk_last = i_blk_last;
    cfg = CFG_RESET;
    cfg.mode = MODE_ACQUIRE;
    cfg.l_log2 = i_l_log2;
    cfg.loop.k_off = i_k_off;
    cfg.loop.k_gain = i_k_gain;
    cfg.loop.quiet_thr = i_quiet_thr;
    cfg.loop.det_thr = i_det_thr;
    cfg.loop.rss_thr = i_rss_thr;
    cfg.loop.ofs_plaus = i_ofs_plaus;
  end

  // UNITS
  mth_gainoff #(
      .M(M)
  ) u_gainoff (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_y(i_y),
      .i_ovr(i_ovr),
      .i_side(side),
      .i_prev_cfg(cfg),
      .o_stat_done(o_stat_done),
      .o_sum(o_sum),
      .o_alt(o_alt),
      .o_sq(o_sq),
      .o_frames(o_frames),
      .o_half_frames(o_half_frames),
      .o_half_sum(o_half_sum),
      .o_half_sq(o_half_sq),
      .o_step_done(o_step_done),
      .o_ofs_step(o_ofs_step),
      .o_gain_step(o_gain_step)
  );

  mth_guard_det #(
      .M(M)
  ) u_guard_det (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(o_stat_done),
      .i_sum(o_sum),
      .i_alt(o_alt),
      .i_sq(o_sq),
      .i_half_sum(o_half_sum),
      .i_half_sq(o_half_sq),
      .i_r(i_r),
      .i_frames(o_frames),
      .i_half_frames(o_half_frames),
      .i_cnt(i_cnt),
      .i_prev_cfg(cfg),
      .o_done(o_det_done),
      .o_freeze(freeze),
      .o_hits(o_hits)
  );

  assign o_freeze = {
    freeze.hold,
    freeze.clipped,
    freeze.frames,
    freeze.rss_low,
    freeze.ofs_implausible,
    freeze.det_even,
    freeze.det_odd,
    freeze.quiet
  };

endmodule
