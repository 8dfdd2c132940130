// Formal wrapper for the rollback, runaway, stop and freeze rules of the guard and its bank.
module mth_formal_guard
  import mth_pkg::*;
#(
    parameter int unsigned M = 4
) (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input logic                                         i_decide,
    input logic                                         i_commit,
    input mth_cfg_t                                     i_blk_cfg,
    input mth_cfg_t                                     i_prev_cfg,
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
    input logic                                         i_move_valid,
    input logic        [        M-1:0][     MOVE_W-1:0] i_move,
    input logic        [        M-1:0]                  i_end_stop,
    input logic        [        M-1:0]                  i_reverse,
    input logic                                         i_jumped,
    input logic        [        M-1:0][      OFS_W-1:0] i_fact_offset,
    input logic        [        M-1:0][     GAIN_W-1:0] i_fact_gain,
    input logic        [        M-1:0][       DT_W-1:0] i_fact_dt,
    input logic        [        M-1:0][     TRIM_W-1:0] i_fact_code
);

  // Current set as one vector: offset state, gain, loop state, code.
  localparam int unsigned SET_W = M * (OFS_STATE_W + GAIN_W + DT_STATE_W + TRIM_W);
  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1) << GAIN_FRAC;

  typedef logic [SET_W-1:0] set_t;

  logic prop_valid;
  logic [M-1:0][DT_STATE_W-1:0] prop_state;
  logic skew_adapt;
  logic rollback;
  logic set_valid;
  logic [M-1:0][OFS_W-1:0] offset;
  logic [M-1:0][GAIN_W-1:0] gain;
  logic [M-1:0][DT_W-1:0] dt;
  logic [M-1:0][DT_STATE_W-1:0] dt_state;
  logic [M-1:0][TRIM_W-1:0] code;
  logic [M-1:0][TRIM_W-1:0] trim_code;
  mth_report_t report;
  mth_guard_status_t status;

  // Block events, proposals and moves are free in every cycle, so the proof
  // holds for any order of them.
  mth_guard #(
      .M(M)
  ) u_guard (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_decide(i_decide),
      .i_commit(i_commit),
      .i_blk_cfg(i_blk_cfg),
      .i_prev_cfg(i_prev_cfg),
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
      .i_move_valid(i_move_valid),
      .i_move(i_move),
      .i_end_stop(i_end_stop),
      .i_reverse(i_reverse),
      .i_jumped(i_jumped),
      .i_fact_offset(i_fact_offset),
      .i_fact_gain(i_fact_gain),
      .i_fact_dt(i_fact_dt),
      .i_fact_code(i_fact_code),
      .o_prop_valid(prop_valid),
      .o_prop_state(prop_state),
      .o_skew_adapt(skew_adapt),
      .o_rollback(rollback),
      .o_set_valid(set_valid),
      .o_offset(offset),
      .o_gain(gain),
      .o_dt(dt),
      .o_dt_state(dt_state),
      .o_code(code),
      .o_trim_code(trim_code),
      .o_report(report),
      .o_status(status)
  );

  // FIRST CYCLE
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // LOOPS THAT MAY ADAPT
  // Taken from the tables of allowed and frozen loops, with the hold reason
  // read from the status output.
  mth_adapt_t allowed;
  mth_adapt_t frozen;
  logic idle;  // no allowed loop is left running
  logic idle_r;

  always_comb begin
    allowed = '0;
    if (i_prev_cfg.est && (i_prev_cfg.mode == MODE_TRACK)) begin
      allowed = '{offset: 1'b1, gain: 1'b1, skew: 1'b1};
    end else if (i_prev_cfg.est && (i_prev_cfg.mode == MODE_ACQUIRE)) begin
      allowed.offset = (i_prev_cfg.phase == PHASE_OFFSET) || (i_prev_cfg.phase == PHASE_GAIN)
          || (i_prev_cfg.phase == PHASE_SKEW);
      allowed.gain = (i_prev_cfg.phase == PHASE_GAIN) || (i_prev_cfg.phase == PHASE_SKEW);
      allowed.skew = i_prev_cfg.phase == PHASE_SKEW;
    end
  end

  always_comb begin
    logic all_loops;
    all_loops = i_freeze.quiet || i_freeze.det_odd || status.hold;
    frozen.offset = all_loops || i_freeze.clipped || (i_freeze.det_even && i_freeze.ofs_implausible);
    frozen.gain = all_loops || i_freeze.clipped || i_freeze.det_even;
    frozen.skew = all_loops || i_freeze.clipped || i_freeze.det_even || i_freeze.rss_low
        || i_freeze.frames || status.stop;
  end

  assign idle = (allowed & ~frozen) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b1;
    end else if (i_decide) begin
      idle_r <= idle;
    end
  end

  // REFERENCE SNAPSHOT
  // Copied from the outputs in the cycle after a commit that loads or takes
  // a snapshot. Only the moment of the copy comes from the guard.
  set_t live_set;
  set_t snap_ref_r;
  set_t snap_ref;
  logic take_past_r;

  assign live_set = {u_guard.live_ofs_state, gain, dt_state, code};
  assign snap_ref = take_past_r ? live_set : snap_ref_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_ref_r <= {
        {(M * OFS_STATE_W) {1'b0}}, {M{GAIN_ONE}}, {(M * (DT_STATE_W + TRIM_W)) {1'b0}}
      };
      take_past_r <= 1'b0;
    end else begin
      snap_ref_r  <= snap_ref;
      take_past_r <= i_commit && (i_blk_cfg.load || u_guard.snap_take);
    end
  end

  // QUALITY SNAPSHOT
  // Channels 2 to M of the set before a commit at which the stop takes it.
  // Only the moment of the copy comes from the guard.
  typedef logic [M-1:1][DT_STATE_W-1:0] qsnap_state_t;
  typedef logic [M-1:1][TRIM_W-1:0] qsnap_code_t;

  qsnap_state_t qsnap_state_r;
  qsnap_code_t  qsnap_code_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qsnap_state_r <= '0;
      qsnap_code_r  <= '0;
    end else if (i_commit && u_guard.u_stop.qsnap_take) begin
      qsnap_state_r <= dt_state[M-1:1];
      qsnap_code_r  <= code[M-1:1];
    end
  end

  // RUNAWAY BASE
  // Copied from the outputs when the guard forms the set that an event
  // writes, at zero relative correction with the proposals and again from
  // the quality snapshot when a quality event comes alone. The bank changes
  // only at a commit, so in the block-end order this is the set before the
  // event's commit.
  set_t base_r;
  logic base_trim_en_r;
  logic base_quality_r;  // the base is the quality snapshot's
  qsnap_state_t base_qsnap_state_r;
  qsnap_code_t base_qsnap_code_r;
  logic base_valid_r = 1'b0;
  logic base_take;
  set_t base_event;

  assign base_take = u_guard.stage_r[0] || u_guard.u_stop.quality_write_r;

  // The first cycle forgets the base, and a base taken in it, so that
  // induction cannot start from a base that the design never took or from
  // a snapshot copy that is not yet the design's.
  always_ff @(posedge i_clk) begin
    if (base_take) begin
      base_r <= live_set;
      base_trim_en_r <= i_prev_cfg.loop.trim_en;
      base_quality_r <= u_guard.u_stop.quality_write_r;
      base_qsnap_state_r <= qsnap_state_r;
      base_qsnap_code_r <= qsnap_code_r;
    end
    base_valid_r <= !init_r && (base_valid_r || base_take);
  end

  // PREVIOUS CYCLE
  set_t live_past_r;
  set_t snap_past_r;
  logic run_past_r = 1'b0;  // out of reset in the previous cycle
  logic rollback_commit_past_r;  // a drift event restored the snapshot
  logic runaway_commit_past_r;
  logic idle_commit_past_r;
  logic commit_past_r;
  set_t base_past_r;
  logic base_trim_en_past_r;
  logic base_quality_past_r;
  qsnap_state_t base_qsnap_state_past_r;
  qsnap_code_t base_qsnap_code_past_r;
  logic stop_clear_past_r;  // a load or an acquire entry cleared the stop
  logic stop_step_past_r;  // an estimation commit with the counter running, with no event
  logic [STOP_CNT_W-1:0] stop_count_past_r;
  logic [STOP_CAP_W-1:0] stop_exp_past_r;

  always_ff @(posedge i_clk) begin
    live_past_r <= live_set;
    snap_past_r <= snap_ref;
    run_past_r <= i_rst_n && !init_r;
    rollback_commit_past_r <= i_commit && !i_blk_cfg.load && report.rollback && !u_guard.runaway_r;
    runaway_commit_past_r <= i_commit && !i_blk_cfg.load && u_guard.runaway_r;
    idle_commit_past_r <= i_commit && !i_blk_cfg.load && !report.rollback && idle_r;
    commit_past_r <= i_commit;
    base_past_r <= base_r;
    base_trim_en_past_r <= base_trim_en_r;
    base_quality_past_r <= base_quality_r;
    base_qsnap_state_past_r <= base_qsnap_state_r;
    base_qsnap_code_past_r <= base_qsnap_code_r;
    stop_clear_past_r <= i_commit && (i_blk_cfg.load || i_blk_cfg.acq_entry);
    stop_step_past_r <= i_commit && i_prev_cfg.est && status.stop_count != '0 && !report.runaway;
    stop_count_past_r <= status.stop_count;
    stop_exp_past_r <= status.stop_exp;
  end

  // Set after a runaway: channel 1 and the level states as before, and
  // channels 2 to M at zero correction relative to channel 1 of the base
  localparam int unsigned TARGET_W = DT_STATE_W + TRIM_W + 2;
  localparam logic signed [TARGET_W-1:0] TARGET_MAX = TARGET_W'((1 << (DT_STATE_W - 1)) - 1);
  localparam logic signed [TARGET_W-1:0] TARGET_MIN = -TARGET_W'(1 << (DT_STATE_W - 1));

  function automatic set_t relative_skew(input set_t set, input set_t base, input logic trim_en);
    logic [DT_STATE_W-1:0] state_ref;
    logic [TRIM_W-1:0] code_ref;
    logic [TRIM_W-1:0] code;
    logic signed [TARGET_W-1:0] target;
    relative_skew = set;
    state_ref = base[M*TRIM_W+:DT_STATE_W];
    code_ref = base[0+:TRIM_W];
    for (int c = 1; c < M; c++) begin
      code = base[c*TRIM_W+:TRIM_W];
      target = TARGET_W'($signed(state_ref)) +
          (TARGET_W'($signed(code)) - TARGET_W'($signed(code_ref))) * TARGET_W'(TRIM_STATE_LSB);
      target = (target > TARGET_MAX) ? TARGET_MAX : (target < TARGET_MIN) ? TARGET_MIN : target;
      relative_skew[M*TRIM_W+c*DT_STATE_W+:DT_STATE_W] = trim_en ? state_ref : DT_STATE_W'(target);
      relative_skew[c*TRIM_W+:TRIM_W] = trim_en ? code_ref : code;
    end
  endfunction

  // Set after a quality event alone: channels 2 to M at the quality
  // snapshot, or with the codes of the base kept and the snapshot's state
  // moved by the code difference
  function automatic set_t snapshot_skew(input set_t set, input set_t base,
                                         input qsnap_state_t qsnap_state,
                                         input qsnap_code_t qsnap_code, input logic trim_en);
    logic [TRIM_W-1:0] code;
    logic signed [TARGET_W-1:0] target;
    snapshot_skew = set;
    for (int c = 1; c < M; c++) begin
      code = base[c*TRIM_W+:TRIM_W];
      target = TARGET_W'($signed(qsnap_state[c])) + (
          TARGET_W'($signed(code)) - TARGET_W'($signed(qsnap_code[c]))) * TARGET_W'(TRIM_STATE_LSB);
      target = (target > TARGET_MAX) ? TARGET_MAX : (target < TARGET_MIN) ? TARGET_MIN : target;
      snapshot_skew[M*TRIM_W+c*DT_STATE_W+:DT_STATE_W] =
          trim_en ? qsnap_state[c] : DT_STATE_W'(target);
      snapshot_skew[c*TRIM_W+:TRIM_W] = trim_en ? qsnap_code[c] : code;
    end
  endfunction

  function automatic set_t event_skew(input set_t set, input set_t base, input logic trim_en,
                                      input logic quality, input qsnap_state_t qsnap_state,
                                      input qsnap_code_t qsnap_code);
    event_skew = quality ? snapshot_skew(set, base, qsnap_state, qsnap_code, trim_en) :
        relative_skew(set, base, trim_en);
  endfunction

  assign base_event = event_skew(
      base_r, base_r, base_trim_en_r, base_quality_r, base_qsnap_state_r, base_qsnap_code_r
  );

  // The live set with the event's channels written, for the concurrent form
  set_t runaway_set;

  assign runaway_set = event_skew(
      live_set, base_r, base_trim_en_r, base_quality_r, base_qsnap_state_r, base_qsnap_code_r
  );

  // SATURATION CAUSE
  function automatic logic [M-1:0] at_limit(input logic [M-1:0][DT_STATE_W-1:0] state);
    for (int c = 0; c < M; c++) begin
      at_limit[c] = (state[c] == {1'b0, {(DT_STATE_W - 1) {1'b1}}})
          || (state[c] == {1'b1, {(DT_STATE_W - 1) {1'b0}}});
    end
  endfunction

  logic [M-1:0] dtsat_past_r;

  always_ff @(posedge i_clk) begin
    dtsat_past_r <= status.dtsat[M-1:0];
  end

  // ENVIRONMENT
  a_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // PROPERTIES
  a_rollback_exact :
  assert property (@(posedge i_clk)
      !run_past_r || !rollback_commit_past_r || (live_set == snap_past_r));

  a_runaway_set :
  assert property (@(posedge i_clk)
      !run_past_r || !runaway_commit_past_r
      || (live_set == event_skew(
      live_past_r,
      base_past_r,
      base_trim_en_past_r,
      base_quality_past_r,
      base_qsnap_state_past_r,
      base_qsnap_code_past_r
  )));

  a_stop_at_commit :
  assert property (@(posedge i_clk)
      !run_past_r || commit_past_r
      || (status.stop_count == stop_count_past_r && status.stop_exp == stop_exp_past_r));

  a_stop_counts_down :
  assert property (@(posedge i_clk)
      !run_past_r || !stop_step_past_r || stop_clear_past_r
      || (status.stop_count == stop_count_past_r - STOP_CNT_W'(1)));

  a_stop_cleared :
  assert property (@(posedge i_clk)
      !run_past_r || !stop_clear_past_r || (status.stop_count == '0 && status.stop_exp == '0));

  a_frozen_kept :
  assert property (@(posedge i_clk)
      !run_past_r || !idle_commit_past_r || (live_set == live_past_r));

  // DTSAT comes only from a commit that writes the skew loop's own update,
  // and a flagged channel's state is then at a limit.
  a_dtsat_update_only :
  assert property (@(posedge i_clk)
      init_r || (status.dtsat == '0)
      || (i_commit && !i_blk_cfg.load && !report.rollback && report.adapted.skew && !idle_r));

  a_dtsat_at_limit :
  assert property (@(posedge i_clk) !run_past_r || ((dtsat_past_r & ~at_limit(dt_state)) == '0));

  // INDUCTION INVARIANTS
  a_snapshot_matches :
  assert property (@(posedge i_clk)
      init_r || (snap_ref == {u_guard.u_bank.snap_ofs_state_r, u_guard.u_bank.snap_gain_r,
                              u_guard.u_bank.snap_state_r, u_guard.u_bank.snap_code_r}));

  a_idle_decision :
  assert property (@(posedge i_clk) init_r || !idle_r || (u_guard.run_r == '0));

  a_runaway_is_rollback :
  assert property (@(posedge i_clk) init_r || !u_guard.runaway_r || u_guard.rollback_r);

  a_base_taken :
  assert property (@(posedge i_clk)
      init_r || base_valid_r || !(u_guard.stage_r[1] || u_guard.stage_r[2] || u_guard.runaway_r));

  a_qsnap_matches :
  assert property (@(posedge i_clk)
      init_r || ({qsnap_state_r, qsnap_code_r} == {u_guard.u_stop.qsnap_state_r,
                                                   u_guard.u_stop.qsnap_code_r}));

  a_event_set_matches :
  assert property (@(posedge i_clk)
      init_r || !base_valid_r || ({u_guard.event_state, u_guard.event_code} == {
        base_event[M*TRIM_W+DT_STATE_W+:(M-1)*DT_STATE_W], base_event[TRIM_W+:(M-1)*TRIM_W]
      }));

`ifdef VERILATOR
  // CONCURRENT FORMS
  s_rollback_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_commit && !i_blk_cfg.load && report.rollback && !u_guard.runaway_r) |=> (live_set == $past(
      snap_ref
  )));

  s_runaway_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_commit && !i_blk_cfg.load && u_guard.runaway_r) |=> (live_set == $past(
      runaway_set
  )));

  s_dtsat_at_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (($past(
      status.dtsat[M-1:0]
  ) & ~at_limit(
      dt_state
  )) == '0));

  s_frozen_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_commit && !i_blk_cfg.load && !report.rollback && idle_r) |=> $stable(
      live_set
  ));

  s_snapshot_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (snap_ref == {
      u_guard.u_bank.snap_ofs_state_r,
      u_guard.u_bank.snap_gain_r,
      u_guard.u_bank.snap_state_r,
      u_guard.u_bank.snap_code_r
  }));
`endif

endmodule
