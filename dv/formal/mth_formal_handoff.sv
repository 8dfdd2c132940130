// Formal wrapper for the trim code handoff between the block timer and the state bank.
module mth_formal_handoff
  import mth_pkg::*;
#(
    parameter int unsigned M = 4,
    parameter int unsigned IN_W = 12
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_valid,
    input mth_cfg_t                         i_cfg_next,
    input logic                             i_step_valid,
    input logic     [M-1:0][DT_STATE_W-1:0] i_step,
    input logic     [M-1:0][     OFS_W-1:0] i_fact_offset,
    input logic     [M-1:0][    GAIN_W-1:0] i_fact_gain,
    input logic     [M-1:0][      DT_W-1:0] i_fact_dt,
    input logic     [M-1:0][    TRIM_W-1:0] i_fact_code
);

  localparam int unsigned LANES = 2 * M;
  localparam int unsigned FRAME_W = BLK_CNT_W + 1;

  typedef logic [BLK_CNT_W-1:0] count_t;
  typedef logic [FRAME_W-1:0] frame_t;

  logic blk_wrap;
  logic result_req;
  logic commit_req;
  mth_cfg_t blk_cfg;
  mth_cfg_t prev_cfg;
  logic [LANES-1:0][IN_W-1:0] aligned_x;
  logic [LANES-1:0] aligned_ovr;
  mth_side_t aligned_side;
  logic prev_est;
  logic set_valid;
  logic [M-1:0][OFS_W-1:0] set_offset;
  logic [M-1:0][GAIN_W-1:0] set_gain;
  logic [M-1:0][DT_W-1:0] set_dt;
  logic [M-1:0][DT_STATE_W-1:0] set_dt_state;
  logic [M-1:0][TRIM_W-1:0] set_code;
  logic [M-1:0][TRIM_W-1:0] trim_code;

  // UNITS
  // The samples never reach a property, so they are tied off. The solver
  // steps and the factory set are free.
  mth_ingress #(
      .M(M),
      .IN_W(IN_W)
  ) u_ingress (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data('0),
      .i_ovr('0),
      .i_cfg_next(i_cfg_next),
      .o_blk_wrap(blk_wrap),
      .o_result_req(result_req),
      .o_commit_req(commit_req),
      .o_blk_cfg(blk_cfg),
      .o_prev_cfg(prev_cfg),
      .o_x(aligned_x),
      .o_ovr(aligned_ovr),
      .o_side(aligned_side)
  );

  assign prev_est = (prev_cfg.mode == MODE_ACQUIRE) || (prev_cfg.mode == MODE_TRACK);

  mth_guard_bank #(
      .M(M)
  ) u_bank (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_commit(commit_req),
      .i_load(blk_cfg.load),
      .i_adapt(prev_est),
      .i_step_valid(i_step_valid),
      .i_step(i_step),
      .i_fact_offset(i_fact_offset),
      .i_fact_gain(i_fact_gain),
      .i_fact_dt(i_fact_dt),
      .i_fact_code(i_fact_code),
      .o_set_valid(set_valid),
      .o_offset(set_offset),
      .o_gain(set_gain),
      .o_dt(set_dt),
      .o_dt_state(set_dt_state),
      .o_code(set_code),
      .o_trim_code(trim_code)
  );

  // FIRST CYCLE
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // REFERENCE BLOCK CYCLE
  // Counted from the boundary output alone, so it does not share logic with
  // the timer.
  count_t cycle_r;
  logic [M-1:0][TRIM_W-1:0] trim_code_past_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || blk_wrap) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + count_t'(1);
    end
    trim_code_past_r <= trim_code;
  end

  // COMMIT FRAME
  // Block frame f is group f mod 2 of block cycle f / 2.
  frame_t commit_frame;
  frame_t frame_g0;
  frame_t frame_g1;
  logic   trim_moved;

  assign commit_frame = frame_t'(2 * COMMIT_CYCLE) + frame_t'(blk_cfg.trim_lat);
  assign frame_g0 = {cycle_r, 1'b0};
  assign frame_g1 = {cycle_r, 1'b1};
  assign trim_moved = trim_code != trim_code_past_r;

  // ENVIRONMENT
  a_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  a_llog_legal :
  assume property (@(posedge i_clk)
      (i_cfg_next.l_log2 >= LLOG_W'(LLOG_MIN)) && (i_cfg_next.l_log2 <= LLOG_W'(LLOG_MAX)));

  // PROPERTIES
  a_trim_at_commit_cycle :
  assert property (@(posedge i_clk)
      init_r || !i_rst_n || !trim_moved || (cycle_r == count_t'(COMMIT_CYCLE)));

  a_marker_g0 :
  assert property (@(posedge i_clk) init_r || (aligned_side.commit_g0 == (frame_g0 == commit_frame)));

  a_marker_g1 :
  assert property (@(posedge i_clk) init_r || (aligned_side.commit_g1 == (frame_g1 == commit_frame)));

  // INDUCTION INVARIANTS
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

  a_commit_req_cycle :
  assert property (@(posedge i_clk)
      init_r || (commit_req == (u_ingress.count_r == count_t'(COMMIT_CYCLE - 2))));

  a_trim_follows :
  assert property (@(posedge i_clk)
      init_r || (u_ingress.count_r == count_t'(COMMIT_CYCLE - 1)) || (u_bank.trim_code_r == set_code));

`ifdef VERILATOR
  // CONCURRENT FORMS
  s_trim_at_commit_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$stable(
      trim_code
  ) |-> (cycle_r == count_t'(COMMIT_CYCLE)));

  s_marker_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (aligned_side.commit_g0 || aligned_side.commit_g1) |->
      ({cycle_r, aligned_side.commit_g1} == commit_frame));

  s_marker_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (commit_frame[FRAME_W-1:1] == cycle_r) |->
      (commit_frame[0] ? aligned_side.commit_g1 : aligned_side.commit_g0));
`endif

endmodule
