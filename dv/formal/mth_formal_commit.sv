// Formal wrapper for the coefficient switch of the correction path at the commit frame.
module mth_formal_commit
  import mth_pkg::*;
#(
    parameter int unsigned M = 4,
    parameter int unsigned IN_W = 12,
    parameter int unsigned TAPS = 31,
    parameter bit DERIV2 = 1'b1
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_valid,
    input mth_cfg_t                     i_cfg_next,
    input logic     [M-1:0][ OFS_W-1:0] i_set_offset,
    input logic     [M-1:0][GAIN_W-1:0] i_set_gain,
    input logic     [M-1:0][  DT_W-1:0] i_set_dt
);

  localparam int unsigned LANES = 2 * M;
  localparam int unsigned DLAT = deriv_lookahead(LANES, TAPS) + DERIV_PIPE;
  localparam int unsigned SIDE_WAIT = LEVEL_LAT + DLAT * (1 + DERIV2);  // ingress output to skew input
  localparam int unsigned FRAME_W = BLK_CNT_W + 1;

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
  logic set_valid_r;
  logic [LANES-1:0][LVL_W-1:0] level_x;
  logic x2_busy;
  logic [LANES-1:0][OUT_W-1:0] tap_y;
  logic [LANES-1:0] tap_ovr;
  mth_side_t tap_side;
  logic out_valid;
  logic [LANES-1:0][OUT_W-1:0] out_data;
  logic [LANES-1:0] out_ovr;

  // UNITS
  // Samples and differentiator outputs never reach a property, so they are
  // tied off and their datapath drops out of the model. The coefficient set
  // is free and loads one cycle after the commit request, as the state bank
  // drives it.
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_valid_r <= 1'b0;
    end else begin
      set_valid_r <= commit_req;
    end
  end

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
      .i_xd('0),
      .i_x2('0),
      .o_x2_busy(x2_busy),
      .i_set_valid(set_valid_r),
      .i_set_offset(i_set_offset),
      .i_set_gain(i_set_gain),
      .i_set_dt(i_set_dt),
      .i_set_x2_en(blk_cfg.x2_en),
      .o_tap_y(tap_y),
      .o_tap_ovr(tap_ovr),
      .o_tap_side(tap_side),
      .o_valid(out_valid),
      .o_data(out_data),
      .o_ovr(out_ovr)
  );

  // FIRST CYCLE
  logic init_r = 1'b1;
  logic run_past_r = 1'b0;  // reset was high in the previous cycle

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    run_past_r <= i_rst_n && !init_r;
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

  // STAGE MARKERS
  // The skew stage sees the frames of block cycle cycle_r - SIDE_WAIT. The
  // commit frame lies in the settle interval, so the subtraction never
  // reaches into another block where a marker could be due.
  mth_side_t level_side;
  mth_side_t skew_side;
  frame_t commit_frame;
  frame_t level_frame;
  frame_t skew_frame;
  logic level_marker;
  logic skew_marker;
  logic level_g1_past_r;
  logic skew_g1_past_r;
  logic level_bypass_past_r;
  logic skew_bypass_past_r;
  logic level_marker_past_r;
  logic skew_marker_past_r;

  always_comb begin
    level_side = aligned_side;
    level_side.commit_g0 = u_correct.u_level.i_commit_g0;
    level_side.commit_g1 = u_correct.u_level.i_commit_g1;
    level_side.bypass = u_correct.u_level.i_bypass;
    skew_side = u_correct.u_skew.i_side;
  end

  assign commit_frame = frame_t'(2 * COMMIT_CYCLE) + frame_t'(blk_cfg.trim_lat);
  assign level_frame  = {cycle_r, 1'b0};
  assign skew_frame   = {cycle_r - count_t'(SIDE_WAIT), 1'b0};
  assign level_marker = level_side.commit_g0 || level_side.commit_g1;
  assign skew_marker  = skew_side.commit_g0 || skew_side.commit_g1;

  always_ff @(posedge i_clk) begin
    level_g1_past_r <= level_side.commit_g1;
    skew_g1_past_r <= skew_side.commit_g1;
    level_bypass_past_r <= level_side.bypass;
    skew_bypass_past_r <= skew_side.bypass;
    level_marker_past_r <= level_marker;
    skew_marker_past_r <= skew_marker;
  end

  // ACTIVE SETS
  localparam int unsigned LEVEL_SET_W = M * (OFS_W + GAIN_W);
  localparam int unsigned SKEW_SET_W = M * (DT_W + C2_W) + 1;

  logic [LEVEL_SET_W-1:0] level_set;
  logic [ SKEW_SET_W-1:0] skew_set;
  logic [LEVEL_SET_W-1:0] level_set_past_r;
  logic [ SKEW_SET_W-1:0] skew_set_past_r;

  assign level_set = {u_correct.u_level.active_offset_r, u_correct.u_level.active_gain_r};
  assign skew_set = {
    u_correct.u_skew.active_dt_r, u_correct.u_skew.active_c2_r, u_correct.u_skew.active_x2_en_r
  };

  always_ff @(posedge i_clk) begin
    level_set_past_r <= level_set;
    skew_set_past_r  <= skew_set;
  end

  // ENVIRONMENT
  a_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  a_llog_legal :
  assume property (@(posedge i_clk)
      (i_cfg_next.l_log2 >= LLOG_W'(LLOG_MIN)) && (i_cfg_next.l_log2 <= LLOG_W'(LLOG_MAX)));

  // ACTIVE SET PROPERTIES
  a_level_set_at_marker :
  assert property (@(posedge i_clk) !run_past_r || level_marker_past_r || (level_set == level_set_past_r));

  a_skew_set_at_marker :
  assert property (@(posedge i_clk) !run_past_r || skew_marker_past_r || (skew_set == skew_set_past_r));

  // MARKER PROPERTIES
  a_level_marker_g0 :
  assert property (@(posedge i_clk) init_r || (level_side.commit_g0 == (level_frame == commit_frame)));

  a_level_marker_g1 :
  assert property (@(posedge i_clk)
      init_r || (level_side.commit_g1 == ((level_frame | frame_t'(1)) == commit_frame)));

  a_skew_marker_g0 :
  assert property (@(posedge i_clk) init_r || (skew_side.commit_g0 == (skew_frame == commit_frame)));

  a_skew_marker_g1 :
  assert property (@(posedge i_clk)
      init_r || (skew_side.commit_g1 == ((skew_frame | frame_t'(1)) == commit_frame)));

  a_level_marker_settle :
  assert property (@(posedge i_clk)
      init_r || !level_marker || !(level_side.acc_g0 || level_side.acc_g1 || level_side.blk_last));

  a_skew_marker_settle :
  assert property (@(posedge i_clk)
      init_r || !skew_marker || !(skew_side.acc_g0 || skew_side.acc_g1 || skew_side.blk_last));

  a_level_set_ready :
  assert property (@(posedge i_clk) init_r || !level_marker || !set_valid_r);

  a_skew_set_ready :
  assert property (@(posedge i_clk)
      init_r || !skew_marker || (!set_valid_r && !u_correct.pending_busy));

  // LANE OPERANDS
  // A lane may switch when the commit frame or the first frame after it is
  // in the lane, or when the block changes bypass.
  localparam int unsigned LEVEL_OP_W = OFS_W + GAIN_W;
  localparam int unsigned SKEW_OP_W = DT_W + C2_W + 1;

  logic [LANES-1:0][LEVEL_OP_W-1:0] level_op;
  logic [LANES-1:0][ SKEW_OP_W-1:0] skew_op;

  for (genvar s = 0; s < LANES; s++) begin : g_lane
    localparam bit GROUP1 = s >= M;

    logic [LEVEL_OP_W-1:0] level_op_past_r;
    logic [SKEW_OP_W-1:0] skew_op_past_r;
    logic level_switch;
    logic skew_switch;
    logic level_acc;
    logic skew_acc;

    assign level_op[s] = {u_correct.u_level.g_lane[s].offset, u_correct.u_level.g_lane[s].gain_nxt};
    assign skew_op[s] = {
      u_correct.u_skew.g_lane[s].u_lane.dt_nxt,
      u_correct.u_skew.g_lane[s].u_lane.c2_nxt,
      u_correct.u_skew.g_lane[s].u_lane.x2_on
    };

    always_ff @(posedge i_clk) begin
      level_op_past_r <= level_op[s];
      skew_op_past_r  <= skew_op[s];
    end

    if (GROUP1) begin : g_upper
      assign level_switch = level_side.commit_g0 || level_side.commit_g1;
      assign skew_switch  = skew_side.commit_g0 || skew_side.commit_g1;
      assign level_acc    = level_side.acc_g1;
      assign skew_acc     = skew_side.acc_g1;
    end else begin : g_lower
      assign level_switch = level_side.commit_g0 || level_g1_past_r;
      assign skew_switch  = skew_side.commit_g0 || skew_g1_past_r;
      assign level_acc    = level_side.acc_g0;
      assign skew_acc     = skew_side.acc_g0;
    end

    a_level_lane :
    assert property (@(posedge i_clk)
        !run_past_r || (level_op[s] == level_op_past_r) || level_switch ||
        (level_side.bypass != level_bypass_past_r));

    a_skew_lane :
    assert property (@(posedge i_clk)
        !run_past_r || (skew_op[s] == skew_op_past_r) || skew_switch ||
        (skew_side.bypass != skew_bypass_past_r));

    a_level_lane_window :
    assert property (@(posedge i_clk) !run_past_r || (level_op[s] == level_op_past_r) || !level_acc);

    a_skew_lane_window :
    assert property (@(posedge i_clk) !run_past_r || (skew_op[s] == skew_op_past_r) || !skew_acc);
  end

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

`ifdef VERILATOR
  // CONCURRENT FORMS
  // The lane forms take whole vectors, because Verilator 5.052 gives every
  // iteration of a generate loop the $past of the first one.
  function automatic logic level_lanes_held(input logic [LANES-1:0][LEVEL_OP_W-1:0] now,
                                            input logic [LANES-1:0][LEVEL_OP_W-1:0] earlier,
                                            input logic [LANES-1:0] allowed);
    for (int lane = 0; lane < LANES; lane++) begin
      if (!allowed[lane] && (now[lane] != earlier[lane])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic skew_lanes_held(input logic [LANES-1:0][SKEW_OP_W-1:0] now,
                                           input logic [LANES-1:0][SKEW_OP_W-1:0] earlier,
                                           input logic [LANES-1:0] allowed);
    for (int lane = 0; lane < LANES; lane++) begin
      if (!allowed[lane] && (now[lane] != earlier[lane])) return 1'b0;
    end
    return 1'b1;
  endfunction

  s_level_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> level_lanes_held(
      level_op,
      $past(
          level_op
      ),
      {{M{level_marker}}, {M{level_side.commit_g0 || $past(
          level_side.commit_g1
      )}}} | {LANES{!$stable(
          level_side.bypass)}}
  ));

  s_skew_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> skew_lanes_held(
      skew_op,
      $past(
          skew_op
      ),
      {{M{skew_marker}}, {M{skew_side.commit_g0 || $past(
          skew_side.commit_g1
      )}}} | {LANES{!$stable(
          skew_side.bypass)}}
  ));

  s_level_lanes_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> level_lanes_held(
      level_op, $past(level_op), ~{{M{level_side.acc_g1}}, {M{level_side.acc_g0}}}
  ));

  s_skew_lanes_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> skew_lanes_held(
      skew_op, $past(skew_op), ~{{M{skew_side.acc_g1}}, {M{skew_side.acc_g0}}}
  ));

  s_level_set_at_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !level_marker |=> $stable(level_set));

  s_skew_set_at_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !skew_marker |=> $stable(skew_set));

  s_level_marker_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      level_marker |-> ((level_frame | frame_t'(level_side.commit_g1)) == commit_frame));

  s_skew_marker_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skew_marker |-> ((skew_frame | frame_t'(skew_side.commit_g1)) == commit_frame));

  s_skew_marker_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (commit_frame[FRAME_W-1:1] == skew_frame[FRAME_W-1:1]) |->
      (commit_frame[0] ? skew_side.commit_g1 : skew_side.commit_g0));

  s_marker_settle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      level_marker || skew_marker |->
      !(level_marker && (level_side.acc_g0 || level_side.acc_g1)) &&
      !(skew_marker && (skew_side.acc_g0 || skew_side.acc_g1)));

  s_set_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skew_marker |-> !set_valid_r && !u_correct.pending_busy);
`endif

endmodule
