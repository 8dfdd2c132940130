// Formal wrapper for the trim code handoff between the block timer, the guard and the trim unit.
module mth_formal_handoff
  import mth_pkg::*;
#(
    parameter int unsigned M = 4,
    parameter int unsigned IN_W = 12
) (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input logic                                         i_valid,
    input mth_cfg_t                                     i_cfg_next,
    input logic                                         i_step_valid,
    input logic        [        M-1:0][ DT_STATE_W-1:0] i_step,
    input logic                                         i_stat_valid,
    input logic        [        M-1:0][ OFS_STEP_W-1:0] i_ofs_step,
    input logic        [        M-1:0][GAIN_STEP_W-1:0] i_gain_step,
    input logic                                         i_det_valid,
    input mth_freeze_t                                  i_freeze,
    input logic        [        M-1:0]                  i_hits,
    input logic        [    ACC_W-1:0]                  i_rss,
    input logic        [STAT_SQ_W-1:0]                  i_q1,
    input logic        [      U_W-1:0]                  i_u,
    input logic        [        M-1:0][      OFS_W-1:0] i_fact_offset,
    input logic        [        M-1:0][     GAIN_W-1:0] i_fact_gain,
    input logic        [        M-1:0][       DT_W-1:0] i_fact_dt,
    input logic        [        M-1:0][     TRIM_W-1:0] i_fact_code
);

  localparam int unsigned LANES = 2 * M;
  localparam int unsigned FRAME_W = BLK_CNT_W + 1;
  localparam int unsigned WIDE_W = DT_STATE_W + 2;  // state plus a whole code move

  typedef logic [BLK_CNT_W-1:0] count_t;
  typedef logic [FRAME_W-1:0] frame_t;

  logic blk_wrap;
  logic result_req;
  logic decide_req;
  logic commit_req;
  mth_cfg_t blk_cfg;
  mth_cfg_t prev_cfg;
  logic [LANES-1:0][IN_W-1:0] aligned_x;
  logic [LANES-1:0] aligned_ovr;
  mth_side_t aligned_side;

  logic prop_valid;
  logic [M-1:0][DT_STATE_W-1:0] prop_state;
  logic skew_adapt;
  logic rollback;
  logic move_valid;
  logic [M-1:0][MOVE_W-1:0] move;
  logic [M-1:0] end_stop;
  logic [M-1:0] reverse;
  logic jumped;
  logic set_valid;
  logic [M-1:0][OFS_W-1:0] set_offset;
  logic [M-1:0][GAIN_W-1:0] set_gain;
  logic [M-1:0][DT_W-1:0] set_dt;
  logic [M-1:0][DT_STATE_W-1:0] set_dt_state;
  logic [M-1:0][TRIM_W-1:0] set_code;
  logic [M-1:0][TRIM_W-1:0] trim_code;
  mth_report_t report;
  mth_guard_status_t guard_status;

  // UNITS
  // Connected as in the top, with the guard clock ungated. The samples never
  // reach a property, so they are tied off.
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
      .o_decide_req(decide_req),
      .o_commit_req(commit_req),
      .o_blk_cfg(blk_cfg),
      .o_prev_cfg(prev_cfg),
      .o_x(aligned_x),
      .o_ovr(aligned_ovr),
      .o_side(aligned_side)
  );

  mth_guard #(
      .M(M)
  ) u_guard (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_decide(decide_req),
      .i_commit(commit_req),
      .i_blk_cfg(blk_cfg),
      .i_prev_cfg(prev_cfg),
      .i_step_valid(i_step_valid),
      .i_step(i_step),
      .i_stat_valid(i_stat_valid),
      .i_ofs_step(i_ofs_step),
      .i_gain_step(i_gain_step),
      .i_det_valid(i_det_valid),
      .i_freeze(i_freeze),
      .i_hits(i_hits),
      .i_rss(i_rss),
      .i_q1(i_q1),
      .i_u(i_u),
      .i_move_valid(move_valid),
      .i_move(move),
      .i_end_stop(end_stop),
      .i_reverse(reverse),
      .i_jumped(jumped),
      .i_fact_offset(i_fact_offset),
      .i_fact_gain(i_fact_gain),
      .i_fact_dt(i_fact_dt),
      .i_fact_code(i_fact_code),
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
      .o_trim_code(trim_code),
      .o_report(report),
      .o_status(guard_status)
  );

  mth_trim #(
      .M(M)
  ) u_trim (
      .i_clk(i_clk),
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

  // REFERENCE ARITHMETIC
  // A move of s codes shifts the loop state by s * 65536, saturated to 24 bits.
  function automatic logic [DT_STATE_W-1:0] shifted_state(input logic [DT_STATE_W-1:0] state,
                                                          input logic [TRIM_W-1:0] code_new,
                                                          input logic [TRIM_W-1:0] code_old);
    logic signed [WIDE_W-1:0] sum;
    logic signed [WIDE_W-1:0] state_max;
    logic signed [WIDE_W-1:0] state_min;
    sum = $signed(WIDE_W'($signed(state))) +
        ((WIDE_W'($signed(code_new)) - WIDE_W'($signed(code_old))) * WIDE_W'(TRIM_STATE_LSB));
    state_max = $signed(WIDE_W'((1 << (DT_STATE_W - 1)) - 1));
    state_min = -state_max - WIDE_W'(1);
    if (sum > state_max) begin
      shifted_state = state_max[DT_STATE_W-1:0];
    end else if (sum < state_min) begin
      shifted_state = state_min[DT_STATE_W-1:0];
    end else begin
      shifted_state = sum[DT_STATE_W-1:0];
    end
  endfunction

  function automatic logic moves_meet(
      input logic [M-1:0][DT_STATE_W-1:0] state_new, input logic [M-1:0][DT_STATE_W-1:0] state_p,
      input logic [M-1:0][TRIM_W-1:0] code_new, input logic [M-1:0][TRIM_W-1:0] code_old);
    moves_meet = 1'b1;
    for (int c = 0; c < M; c++) begin
      if (state_new[c] != shifted_state(state_p[c], code_new[c], code_old[c])) begin
        moves_meet = 1'b0;
      end
    end
  endfunction

  // FIRST CYCLE
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  function automatic logic trim_state_clear();
    return (u_trim.wait_r == '0) && (u_trim.jump_made_r == '0) && (u_trim.jump_down_r == '0) &&
        (u_trim.last_jump_r == '0) && (u_trim.bisect_r == '0) && (u_trim.width_r == '0) &&
        (u_trim.count_r == '0) &&
        (u_trim.negative_r == '0) && (u_trim.last_valid_r == '0) && (u_trim.last_down_r == '0) &&
        (u_trim.since_r == '0) && (u_trim.reversed_r == '0);
  endfunction

  // REFERENCE BLOCK CYCLE
  // Counted from the boundary output alone, so it does not share logic with
  // the timer.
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

  // PREVIOUS CYCLE
  logic [M-1:0][TRIM_W-1:0] trim_code_past_r;
  logic [M-1:0][TRIM_W-1:0] code_past_r;
  logic [M-1:0][DT_W-1:0] dt_past_r;
  logic [M-1:0][DT_STATE_W-1:0] prop_state_past_r;
  logic run_past_r = 1'b0;  // out of reset in the previous cycle
  logic commit_past_r;
  logic move_commit_past_r;  // a skew update was committed
  logic replace_commit_past_r;  // a load or a drift event replaced the commit

  always_ff @(posedge i_clk) begin
    trim_code_past_r <= trim_code;
    code_past_r <= set_code;
    dt_past_r <= set_dt;
    prop_state_past_r <= prop_state;
    run_past_r <= i_rst_n && !init_r;
    commit_past_r <= commit_req;
    move_commit_past_r <= commit_req && !blk_cfg.load && !report.rollback && report.adapted.skew;
    replace_commit_past_r <= commit_req && (blk_cfg.load || report.rollback);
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

  a_trim_follows :
  assert property (@(posedge i_clk) !run_past_r || !i_rst_n || (trim_code == code_past_r));

  a_set_valid :
  assert property (@(posedge i_clk) !run_past_r || (set_valid == commit_past_r));

  a_set_at_commit :
  assert property (@(posedge i_clk)
      !run_past_r || commit_past_r || ((set_code == code_past_r) && (set_dt == dt_past_r)));

  a_move_meets :
  assert property (@(posedge i_clk) !run_past_r || !move_commit_past_r || moves_meet(
      set_dt_state, prop_state_past_r, set_code, code_past_r
  ));

  a_marker_g0 :
  assert property (@(posedge i_clk) init_r || (aligned_side.commit_g0 == (frame_g0 == commit_frame)));

  a_marker_g1 :
  assert property (@(posedge i_clk) init_r || (aligned_side.commit_g1 == (frame_g1 == commit_frame)));

  // A replaced commit clears every trim field of every channel.
  a_replace_clears_trim :
  assert property (@(posedge i_clk) !run_past_r || !replace_commit_past_r || trim_state_clear());

  // INDUCTION INVARIANTS
  // Guard
  a_runaway_is_rollback :
  assert property (@(posedge i_clk) init_r || !u_guard.runaway_r || u_guard.rollback_r);

  // Block timer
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

  a_commit_req_cycle :
  assert property (@(posedge i_clk)
      init_r || (commit_req == (cycle_r == count_t'(COMMIT_CYCLE - 2))));

  a_trim_register :
  assert property (@(posedge i_clk)
      init_r || (cycle_r == count_t'(COMMIT_CYCLE - 1)) || (u_guard.u_bank.trim_code_r == set_code));

  // Proposal and move pipelines, placed by block cycle
  a_guard_stages :
  assert property (@(posedge i_clk)
      init_r || (u_guard.stage_r == {cycle_r == count_t'(DECIDE_CYCLE + 3),
                                     cycle_r == count_t'(DECIDE_CYCLE + 2),
                                     cycle_r == count_t'(DECIDE_CYCLE + 1)}));

  a_guard_proposals :
  assert property (@(posedge i_clk) init_r || (u_guard.prop_valid_r == cycle_in(
      DECIDE_CYCLE + 4, COMMIT_CYCLE - 2
  )));

  a_trim_stages :
  assert property (@(posedge i_clk) init_r || ((u_trim.prop_valid_q_r == cycle_in(
      DECIDE_CYCLE + 5, COMMIT_CYCLE - 1
  )) && (u_trim.round_valid_r == (cycle_r == count_t'(DECIDE_CYCLE + 5))) &&
      (u_trim.threshold_valid_r == (cycle_r == count_t'(DECIDE_CYCLE + 6))) &&
      (u_trim.decide_valid_r == (cycle_r == count_t'(DECIDE_CYCLE + 7))) &&
      (u_trim.move_valid_r == (cycle_r == count_t'(DECIDE_CYCLE + 8))) &&
      (u_trim.ready_r == cycle_in(
      DECIDE_CYCLE + 8, COMMIT_CYCLE - 2
  ))));

  // Replacement seen by the trim unit, and its pending fields
  a_trim_replace_flag :
  assert property (@(posedge i_clk) init_r || !cycle_in(
      DECIDE_CYCLE + 5, COMMIT_CYCLE - 2
  ) || ((u_trim.clear_r == (blk_cfg.load || u_guard.rollback_r)) &&
        (!u_trim.clear_r ||
         (u_trim.acquire_clear_r && !u_trim.count_en_r && !u_trim.idle_r && u_trim.forget_r))));

  a_trim_replace_pending :
  assert property (@(posedge i_clk) init_r || !cycle_in(
      DECIDE_CYCLE + 7, COMMIT_CYCLE - 2
  ) || !u_trim.clear_r || ((u_trim.count_pending_r == '0) && (u_trim.negative_pending_r == '0) &&
                           (u_trim.last_valid_pending_r == '0) && (u_trim.last_down_pending_r == '0)
                           && (u_trim.since_pending_r == '0) && (u_trim.reversed_pending_r == '0)));

  a_guard_moves :
  assert property (@(posedge i_clk) init_r || (u_guard.move_ready_r == cycle_in(
      DECIDE_CYCLE + 9, COMMIT_CYCLE - 2
  )));

  a_move_pending :
  assert property (@(posedge i_clk) init_r || !cycle_in(
      DECIDE_CYCLE + 9, COMMIT_CYCLE - 2
  ) || moves_meet(
      u_guard.upd_state_r, u_guard.state_p_r, u_guard.upd_code_r, set_code
  ));

`ifdef VERILATOR
  // CONCURRENT FORMS
  s_trim_at_commit_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$stable(
      trim_code
  ) |-> (cycle_r == count_t'(COMMIT_CYCLE)));

  s_trim_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (trim_code == $past(set_code)));

  s_set_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_req |=> set_valid);

  s_set_valid_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !commit_req |=> !set_valid);

  s_set_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !commit_req |=> $stable(
      set_code
  ) && $stable(
      set_dt
  ));

  s_move_meets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (commit_req && !blk_cfg.load && !report.rollback && report.adapted.skew) |=> moves_meet(
      set_dt_state, $past(prop_state), set_code, $past(set_code)
  ));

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
