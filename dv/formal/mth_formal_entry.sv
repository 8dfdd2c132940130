// Formal wrapper for the order of track entries and commits that the guard's snapshot relies on.
module mth_formal_entry
  import mth_pkg::*;
#(
    parameter int unsigned M = 4,
    parameter int unsigned IN_W = 12
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_valid,
    input mth_cfg_t                             i_cfg_sw,
    input logic                                 i_mode_req,
    input mth_report_t                          i_report,
    input logic        [M-1:0][ OFS_STEP_W-1:0] i_ofs_step,
    input logic        [M-1:0][GAIN_STEP_W-1:0] i_gain_step,
    input logic        [M-1:0][ DT_STATE_W-1:0] i_skew_step,
    input logic                                 i_stop
);

  localparam int unsigned LANES = 2 * M;

  logic blk_wrap;
  logic result_req;
  logic decide_req;
  logic commit_req;
  mth_cfg_t blk_cfg;
  mth_cfg_t prev_cfg;
  mth_cfg_t cfg_next;
  logic [LANES-1:0][IN_W-1:0] aligned_x;
  logic [LANES-1:0] aligned_ovr;
  mth_side_t aligned_side;
  mth_seq_status_t seq_status;
  logic timeout_set;
  logic track_set;
  logic est_en;
  logic ctl_en;

  // UNITS
  // The sequencer and the block timer are wired as in mth_top. The register
  // file and the guard report are free inputs, and the samples are tied off.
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
      .i_report(i_report),
      .i_ofs_step(i_ofs_step),
      .i_gain_step(i_gain_step),
      .i_skew_step(i_skew_step),
      .i_stop(i_stop),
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

  // STARTED
  // Set by the first commit that the guard sees with a track entry or a
  // factory load, as in the snapshot miter of mth_guard_bank.
  logic started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else if (commit_req && (blk_cfg.track_entry || blk_cfg.load)) begin
      started_r <= 1'b1;
    end
  end

  // ENVIRONMENT
  // The register file clamps LLOG into the supported range.
  a_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  a_llog_legal :
  assume property (@(posedge i_clk)
      (i_cfg_sw.l_log2 >= LLOG_W'(LLOG_MIN)) && (i_cfg_sw.l_log2 <= LLOG_W'(LLOG_MAX)));

  // PROPERTIES
  a_track_after_entry :
  assert property (@(posedge i_clk) init_r || started_r || (prev_cfg.mode != MODE_TRACK));

  // INDUCTION INVARIANTS
  // A track block that is not an entry follows a track block, and an entry
  // block has had its commit once its count is past the commit request.
  a_track_follows_track :
  assert property (@(posedge i_clk)
      init_r || (blk_cfg.mode != MODE_TRACK) || blk_cfg.track_entry || (prev_cfg.mode == MODE_TRACK));

  a_entry_committed :
  assert property (@(posedge i_clk)
      init_r || !blk_cfg.track_entry || started_r
      || (u_ingress.count_r < mth_blk_count_t'(COMMIT_CYCLE - 1)));

  a_commit_cycle :
  assert property (@(posedge i_clk)
      init_r || (commit_req == ((blk_cfg.mode != MODE_OFF)
      && (u_ingress.count_r == mth_blk_count_t'(COMMIT_CYCLE - 2)))));

  a_count_in_block :
  assert property (@(posedge i_clk) init_r || (u_ingress.count_r <= u_ingress.last_count));

  a_wrap_at_last :
  assert property (@(posedge i_clk)
      init_r || (blk_cfg.mode == MODE_OFF) || (blk_wrap == (u_ingress.count_r == u_ingress.last_count)));

  a_off_at_zero :
  assert property (@(posedge i_clk) init_r || (blk_cfg.mode != MODE_OFF) || (u_ingress.count_r == '0));

  a_llog_held :
  assert property (@(posedge i_clk)
      init_r || ((blk_cfg.l_log2 >= LLOG_W'(LLOG_MIN)) && (blk_cfg.l_log2 <= LLOG_W'(LLOG_MAX))));

endmodule
