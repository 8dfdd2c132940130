// Random-stimulus testbench that runs every formal wrapper with its assertions on.
module mth_formal_tb
  import mth_pkg::*;
#(
    parameter int unsigned M = 4,
    parameter int unsigned CYCLES = 2_000_000,
    parameter int unsigned SEED = 1
);

  localparam int unsigned GAP_MAX = SETTLE_CYCLES + (1 << LLOG_MAX);
  localparam int unsigned ROUND = 40;  // guard event round, cycles
  localparam int unsigned ROUND_RESULT = 5;
  localparam int unsigned ROUND_DECIDE = 10;
  localparam int unsigned ROUND_MOVE = ROUND_DECIDE + 8;
  localparam int unsigned ROUND_COMMIT = 28;
  localparam int unsigned ROUND_CFG = 30;
  localparam int unsigned HANDOFF_RESULT = 100;  // block cycle of the handoff results

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bank_rst_n = 1'b0;
  logic guard_rst_n = 1'b0;
  logic duty_rst_n = 1'b0;
  logic valid;
  mth_cfg_t cfg_next;

  // COMMIT WRAPPER
  logic [M-1:0][OFS_W-1:0] set_offset;
  logic [M-1:0][GAIN_W-1:0] set_gain;
  logic [M-1:0][DT_W-1:0] set_dt;

  // PROPOSALS AND FACTORY SET
  // Entry 0 feeds the handoff wrapper and entry 1 the guard wrapper.
  logic [1:0][M-1:0][DT_STATE_W-1:0] step;
  logic [1:0][M-1:0][OFS_STEP_W-1:0] ofs_step;
  logic [1:0][M-1:0][GAIN_STEP_W-1:0] gain_step;
  mth_freeze_t [1:0] freeze;
  logic [1:0][M-1:0] hits;
  logic [1:0][ACC_W-1:0] rss;
  logic [1:0][STAT_SQ_W-1:0] q1;
  logic [1:0][U_W-1:0] u;
  logic [M-1:0][OFS_W-1:0] fact_offset;
  logic [M-1:0][GAIN_W-1:0] fact_gain;
  logic [M-1:0][DT_W-1:0] fact_dt;
  logic [M-1:0][TRIM_W-1:0] fact_code;

  // HANDOFF WRAPPER
  logic handoff_step_valid;
  logic handoff_result;

  // BANK WRAPPER
  logic commit;
  logic load;
  logic bank_rollback;
  mth_adapt_t update;
  logic snap_take;
  logic ref_take;
  logic [M-1:0][OFS_STATE_W-1:0] upd_ofs_state;
  logic [M-1:0][GAIN_W-1:0] upd_gain;
  logic [M-1:0][DT_STATE_W-1:0] upd_state;
  logic [M-1:0][TRIM_W-1:0] upd_code;

  // GUARD WRAPPER
  int unsigned round_cycle;
  logic guard_decide;
  logic guard_commit;
  logic guard_step_valid;
  logic guard_result;
  logic guard_move_valid;
  mth_cfg_t guard_blk_cfg;
  mth_cfg_t guard_prev_cfg;
  logic [M-1:0][MOVE_W-1:0] guard_move;
  logic [M-1:0] guard_end_stop;
  logic [M-1:0] guard_reverse;
  logic guard_jumped;

  // ORDER WRAPPER
  mth_cfg_t order_cfg;
  logic order_mode_req;
  logic [31:0] order_pick;  // arithmetic generator, because $random with a seed reseeds the shared one
  int order_seed = SEED;  // seed of the sample draws, which Verilator also applies to the shared stream
  logic [2*M-1:0][OUT_W-1:0] order_y;
  logic [2*M-1:0] order_ovr;

  // DUTY WRAPPER
  logic duty_wrap;
  mth_cfg_t duty_blk_cfg;
  mth_cfg_t duty_prev_cfg;
  mth_cfg_t duty_cfg_sw;
  logic duty_mode_req;

  always #5 clk = ~clk;

  // WRAPPERS
  mth_formal_timer #(
      .M(M)
  ) u_timer (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_cfg_next(cfg_next)
  );

  mth_formal_order #(
      .M(M)
  ) u_order (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_cfg_sw(order_cfg),
      .i_mode_req(order_mode_req),
      .i_y(order_y),
      .i_ovr(order_ovr)
  );

  mth_formal_handoff #(
      .M(M)
  ) u_handoff (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_cfg_next(cfg_next),
      .i_step_valid(handoff_step_valid),
      .i_step(step[0]),
      .i_stat_valid(handoff_result),
      .i_ofs_step(ofs_step[0]),
      .i_gain_step(gain_step[0]),
      .i_det_valid(handoff_result),
      .i_freeze(freeze[0]),
      .i_hits(hits[0]),
      .i_rss(rss[0]),
      .i_q1(q1[0]),
      .i_u(u[0]),
      .i_fact_offset(fact_offset),
      .i_fact_gain(fact_gain),
      .i_fact_dt(fact_dt),
      .i_fact_code(fact_code)
  );

  mth_formal_commit #(
      .M(M)
  ) u_commit (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_cfg_next(cfg_next),
      .i_set_offset(set_offset),
      .i_set_gain(set_gain),
      .i_set_dt(set_dt)
  );

  mth_formal_bank #(
      .M(M)
  ) u_bank (
      .i_clk(clk),
      .i_rst_n(bank_rst_n),
      .i_commit(commit),
      .i_load(load),
      .i_rollback(bank_rollback),
      .i_update(update),
      .i_snap_take(snap_take),
      .i_ref_take(ref_take),
      .i_upd_ofs_state(upd_ofs_state),
      .i_upd_gain(upd_gain),
      .i_upd_state(upd_state),
      .i_upd_code(upd_code),
      .i_fact_offset(fact_offset),
      .i_fact_gain(fact_gain),
      .i_fact_dt(fact_dt),
      .i_fact_code(fact_code)
  );

  mth_formal_guard #(
      .M(M)
  ) u_guard (
      .i_clk(clk),
      .i_rst_n(guard_rst_n),
      .i_decide(guard_decide),
      .i_commit(guard_commit),
      .i_blk_cfg(guard_blk_cfg),
      .i_prev_cfg(guard_prev_cfg),
      .i_step_valid(guard_step_valid),
      .i_step(step[1]),
      .i_stat_valid(guard_result),
      .i_ofs_step(ofs_step[1]),
      .i_gain_step(gain_step[1]),
      .i_det_valid(guard_result),
      .i_freeze(freeze[1]),
      .i_hits(hits[1]),
      .i_rss(rss[1]),
      .i_q1(q1[1]),
      .i_u(u[1]),
      .i_move_valid(guard_move_valid),
      .i_move(guard_move),
      .i_end_stop(guard_end_stop),
      .i_reverse(guard_reverse),
      .i_jumped(guard_jumped),
      .i_fact_offset(fact_offset),
      .i_fact_gain(fact_gain),
      .i_fact_dt(fact_dt),
      .i_fact_code(fact_code)
  );

  // The sequencer's enable assertions expect the block timer's spacing of
  // decide and commit, so both stay low, and the reports stay invalid and
  // the guard's stop low here.
  mth_formal_duty u_duty (
      .i_clk(clk),
      .i_rst_n(duty_rst_n),
      .i_blk_wrap(duty_wrap),
      .i_decide(1'b0),
      .i_commit(1'b0),
      .i_blk_cfg(duty_blk_cfg),
      .i_prev_cfg(duty_prev_cfg),
      .i_cfg_sw(duty_cfg_sw),
      .i_mode_req(duty_mode_req),
      .i_report('0),
      .i_ofs_step('0),
      .i_gain_step('0),
      .i_skew_step('0),
      .i_stop(1'b0)
  );

  // RANDOM CONFIGURATION
  localparam int unsigned CFG_WORDS = ($bits(mth_cfg_t) + 31) / 32;

  function automatic mth_cfg_t random_cfg();
    mth_cfg_t cfg;
    logic [32*CFG_WORDS-1:0] bits;
    int unsigned pick;
    for (int word = 0; word < CFG_WORDS; word++) begin
      bits[32*word+:32] = $urandom;
    end
    cfg  = mth_cfg_t'(bits[$bits(mth_cfg_t)-1:0]);
    pick = $urandom_range(99);
    if (pick < 10) cfg.mode = MODE_OFF;
    else if (pick < 25) cfg.mode = MODE_BYPASS;
    else if (pick < 55) cfg.mode = MODE_ACQUIRE;
    else if (pick < 75) cfg.mode = MODE_TRACK;
    else cfg.mode = MODE_HOLD;
    pick = $urandom_range(99);
    if (pick < 70) cfg.l_log2 = LLOG_W'(LLOG_MIN);
    else if (pick < 95) cfg.l_log2 = LLOG_W'($urandom_range(LLOG_MAX - 1, LLOG_MIN + 1));
    else cfg.l_log2 = LLOG_W'(LLOG_MAX);
    cfg.est = (cfg.mode inside {MODE_ACQUIRE, MODE_TRACK}) && ($urandom_range(3) != 0);
    cfg.track_entry = (cfg.mode == MODE_TRACK) && cfg.est && ($urandom_range(3) == 0);
    cfg.load = $urandom_range(15) == 0;
    cfg.loop.trim_en = $urandom_range(3) != 0;
    cfg.loop.duty = DUTY_W'($urandom_range(3));
    cfg.loop.step_lim = ($urandom_range(1) == 0) ? '0 : DT_STATE_W'($urandom_range(1 << 18));
    cfg.loop.hold = BLOCKS_W'($urandom_range(3));
    cfg.loop.window = BLOCKS_W'($urandom_range(3));
    cfg.loop.trim_count = BLOCKS_W'($urandom_range(2));
    cfg.loop.trim_holdoff = BLOCKS_W'($urandom_range(3));
    cfg.loop.acq_wait = BLOCKS_W'($urandom_range(2));
    cfg.loop.trim_thr = TRIM_THR_W'($urandom_range(2048));
    cfg.loop.drift_lim = ($urandom_range(3) == 0) ? '0 : DT_STATE_W'($urandom_range(1 << 20));
    return cfg;
  endfunction

  // Steps of up to a few trim codes, with channel 1 at zero.
  function automatic logic [M-1:0][DT_STATE_W-1:0] random_step();
    for (int c = 0; c < M; c++) begin
      logic signed [19:0] size;
      size = 20'($urandom);
      random_step[c] = (c == 0) ? '0 : DT_STATE_W'(size);
    end
  endfunction

  function automatic mth_freeze_t random_freeze();
    random_freeze = '0;
    if ($urandom_range(3) == 0) begin
      random_freeze = mth_freeze_t'(8'($urandom));
    end
  endfunction

  // Trim moves for the guard wrapper, kept inside the code range.
  function automatic logic [M-1:0][MOVE_W-1:0] random_move(input logic [M-1:0][TRIM_W-1:0] code);
    for (int c = 0; c < M; c++) begin
      int target;
      target = int'($signed(code[c])) + $urandom_range(4) - 2;
      if (target > TRIM_CODE_MAX) target = TRIM_CODE_MAX;
      if (target < TRIM_CODE_MIN) target = TRIM_CODE_MIN;
      random_move[c] = (c == 0) ? '0 : MOVE_W'(target - int'($signed(code[c])));
    end
  endfunction

  // DUTY BLOCKS
  // The duty wrapper's blocks take the sequencer's next configuration at
  // each boundary, as the block timer does.
  always_ff @(posedge clk) begin
    if (!duty_rst_n) begin
      duty_blk_cfg  <= CFG_RESET;
      duty_prev_cfg <= CFG_RESET;
    end else if (duty_wrap) begin
      duty_blk_cfg  <= u_duty.cfg_next;
      duty_prev_cfg <= duty_blk_cfg;
    end
  end

  // COVERAGE
  int unsigned level_markers = 0;
  int unsigned skew_g1_markers = 0;
  int unsigned trim_moves = 0;
  int unsigned move_commits = 0;
  int unsigned longest_gaps = 0;
  int unsigned off_cycles = 0;
  int unsigned bank_loads = 0;
  int unsigned bank_rollbacks = 0;
  int unsigned bank_updates = 0;
  int unsigned guard_rollbacks = 0;
  int unsigned guard_idle = 0;
  int unsigned guard_adapts = 0;
  int unsigned duty_gaps = 0;
  int unsigned order_decides = 0;
  int unsigned order_cuts = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      level_markers <= level_markers + 32'(u_commit.level_marker);
      skew_g1_markers <= skew_g1_markers + 32'(u_commit.skew_side.commit_g1);
      trim_moves <= trim_moves + 32'(u_handoff.trim_moved);
      move_commits <= move_commits
          + 32'(u_handoff.move_commit_past_r && (u_handoff.set_code != u_handoff.code_past_r));
      longest_gaps <= longest_gaps + 32'(u_timer.gap_r == 18'(GAP_MAX));
      off_cycles <= off_cycles + 32'(u_timer.blk_cfg.mode == MODE_OFF);
    end
    if (bank_rst_n && commit) begin
      bank_loads <= bank_loads + 32'(load);
      bank_rollbacks <= bank_rollbacks + 32'(!load && bank_rollback);
      bank_updates <= bank_updates + 32'(!load && !bank_rollback && (update != '0));
    end
    if (guard_rst_n && guard_commit && !guard_blk_cfg.load) begin
      guard_rollbacks <= guard_rollbacks + 32'(u_guard.report.rollback);
      guard_idle <= guard_idle + 32'(!u_guard.report.rollback && u_guard.idle_r);
      guard_adapts <= guard_adapts + 32'(u_guard.report.adapted != '0);
    end
    if (duty_rst_n && duty_wrap) begin
      duty_gaps <= duty_gaps + 32'(u_duty.gap_r != '0);
    end
    if (rst_n && u_order.decide_req && u_order.prev_cfg.est) begin
      order_decides <= order_decides + 1;
    end
    if (rst_n && (u_order.blk_cfg.mode == MODE_OFF) && u_order.prev_cfg.est) begin
      order_cuts <= order_cuts + 1;
    end
  end

  // STIMULUS
  // Inputs change on the falling edge. Each wrapper gets the event order its
  // units expect: results before the decision, none between the decision and
  // the commit, and zero steps and moves for the reference channel.
  initial begin
    void'($urandom(SEED));
    valid = 1'b0;
    cfg_next = CFG_RESET;
    order_cfg = CFG_RESET;
    order_mode_req = 1'b0;
    order_pick = 32'(SEED);
    {set_offset, set_gain, set_dt} = '0;
    {fact_offset, fact_gain, fact_dt, fact_code} = '0;
    {step, ofs_step, gain_step, freeze, hits, rss, q1, u} = '0;
    {handoff_step_valid, handoff_result} = '0;
    {commit, load, bank_rollback, update, snap_take, ref_take} = '0;
    {upd_ofs_state, upd_gain, upd_state, upd_code} = '0;
    round_cycle = 0;
    {guard_decide, guard_commit, guard_step_valid, guard_result, guard_move_valid} = '0;
    guard_blk_cfg = CFG_RESET;
    guard_prev_cfg = CFG_RESET;
    {guard_move, guard_end_stop, guard_reverse, guard_jumped} = '0;
    {duty_wrap, duty_mode_req} = '0;
    duty_cfg_sw = CFG_RESET;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = (cycle >= 2) && ($urandom_range(199_999) != 0);
      bank_rst_n = (cycle >= 2) && ($urandom_range(999) != 0);
      duty_rst_n = (cycle >= 2) && ($urandom_range(99_999) != 0);
      valid = $urandom_range(15) != 0;
      // A track entry follows a block of another mode, as the sequencer makes it.
      cfg_next = random_cfg();
      cfg_next.track_entry &= u_handoff.blk_cfg.mode != MODE_TRACK;
      // The order wrapper's sequencer takes the same configuration as its
      // software part. Off after an estimation block is rare in that
      // configuration, so it is asked for in half the cycles of such a block.
      order_pick = order_pick * 32'd1664525 + 32'd1013904223;
      order_cfg  = cfg_next;
      if (u_order.blk_cfg.est && order_pick[31]) order_cfg.mode = MODE_OFF;
      order_mode_req = order_pick[30];
      order_y = (2 * M * OUT_W)'({
        $random(order_seed), $random(order_seed), $random(order_seed), $random(order_seed)
      });
      order_ovr = ($random(order_seed) % 64 == 0) ? (2 * M)'($random(order_seed)) : '0;
      set_offset = (M * OFS_W)'({$urandom, $urandom, $urandom});
      set_gain = {$urandom, $urandom, $urandom};
      set_dt = (M * DT_W)'({$urandom, $urandom, $urandom});
      if ($urandom_range(7) == 0) begin
        fact_offset = (M * OFS_W)'({$urandom, $urandom, $urandom});
        fact_gain = {$urandom, $urandom, $urandom};
        // Mostly within the runaway limit, so that loaded states still make trim moves
        fact_dt = (M * DT_W)'({$urandom, $urandom, $urandom});
        if ($urandom_range(3) != 0) begin
          for (int c = 0; c < M; c++) fact_dt[c] = DT_W'($signed(15'($urandom)));
        end
        fact_code = (M * TRIM_W)'($urandom);
      end

      // Bank
      commit = $urandom_range(7) == 0;
      load = $urandom_range(3) == 0;
      bank_rollback = $urandom_range(3) == 0;
      update = mth_adapt_t'(3'($urandom));
      snap_take = ($urandom_range(3) == 0) && !bank_rollback;
      load = load && !bank_rollback;
      ref_take = $urandom_range(1) == 0;
      upd_ofs_state = (M * OFS_STATE_W)'({$urandom, $urandom, $urandom, $urandom});
      upd_gain = {$urandom, $urandom, $urandom};
      upd_state = {$urandom, $urandom, $urandom};
      upd_code = (M * TRIM_W)'($urandom);

      // Handoff, results once per block
      handoff_result = (u_handoff.cycle_r == 17'(HANDOFF_RESULT)) && !u_handoff.blk_wrap;
      handoff_step_valid = handoff_result && ($urandom_range(7) != 0);

      // Guard, one decision and one commit per round
      if (!guard_rst_n) begin
        round_cycle = 0;
      end else begin
        round_cycle = (round_cycle + 1) % ROUND;
      end
      guard_rst_n = (cycle >= 2) && !((round_cycle == 0) && ($urandom_range(99) == 0));
      guard_result = round_cycle == ROUND_RESULT;
      guard_step_valid = guard_result && ($urandom_range(7) != 0);
      guard_decide = round_cycle == ROUND_DECIDE;
      guard_move_valid = round_cycle == ROUND_MOVE;
      guard_commit = round_cycle == ROUND_COMMIT;
      if (round_cycle == ROUND_CFG) begin
        guard_prev_cfg = random_cfg();
        guard_blk_cfg  = random_cfg();
        if ($urandom_range(1) == 0) begin
          guard_prev_cfg.est  = 1'b1;
          guard_prev_cfg.mode = ($urandom_range(1) == 0) ? MODE_TRACK : MODE_ACQUIRE;
        end
        guard_blk_cfg.track_entry &= guard_prev_cfg.mode != MODE_TRACK;
        guard_jumped = $urandom_range(3) == 0;
      end
      if (guard_move_valid && u_guard.skew_adapt) begin
        guard_move = random_move(u_guard.code);
        guard_end_stop = M'($urandom) & ~M'(1);
        guard_reverse = M'($urandom) & ~M'(1);
      end else begin
        {guard_move, guard_end_stop, guard_reverse} = '0;
      end

      // Proposals, held from the results to the next results
      for (int unit = 0; unit < 2; unit++) begin
        if ((unit == 0) ? handoff_result : guard_result) begin
          step[unit] = random_step();
          ofs_step[unit] = (M * OFS_STEP_W)'({$urandom, $urandom, $urandom, $urandom});
          ofs_step[unit][0] = '0;
          gain_step[unit] = (M * GAIN_STEP_W)'({$urandom, $urandom, $urandom, $urandom});
          gain_step[unit][0] = '0;
          freeze[unit] = random_freeze();
          hits[unit] = M'($urandom);
          rss[unit] = ACC_W'($signed(ACC_W'({$urandom, $urandom})) >>> $urandom_range(ACC_W - 1));
          q1[unit] = STAT_SQ_W'({$urandom, $urandom}) >> $urandom_range(STAT_SQ_W - 1);
          u[unit] = U_W'({$urandom, $urandom}) >> $urandom_range(U_W - 1, 1);
          if ($urandom_range(31) == 0) u[unit] = {1'b0, {(U_W - 1) {1'b1}}};
        end
      end

      // Duty
      duty_wrap = $urandom_range(7) == 0;
      duty_mode_req = $urandom_range(63) == 0;
      if ($urandom_range(255) == 0) begin
        duty_cfg_sw = random_cfg();
      end
    end

    $display("level markers %0d, skew group 1 markers %0d, trim code changes %0d", level_markers,
             skew_g1_markers, trim_moves);
    $display("trim move commits %0d, longest gaps %0d, off cycles %0d", move_commits, longest_gaps,
             off_cycles);
    $display("bank loads %0d, rollbacks %0d, updates %0d", bank_loads, bank_rollbacks,
             bank_updates);
    $display("guard rollbacks %0d, idle commits %0d, adapting commits %0d", guard_rollbacks,
             guard_idle, guard_adapts);
    $display("duty gap blocks %0d, decisions after an estimation block %0d", duty_gaps,
             order_decides);
    $display("estimation blocks followed by off %0d", order_cuts);
    if (level_markers == 0 || skew_g1_markers == 0 || trim_moves == 0 || move_commits == 0 ||
        longest_gaps == 0 || off_cycles == 0 || bank_loads == 0 || bank_rollbacks == 0 ||
        bank_updates == 0 || guard_rollbacks == 0 || guard_idle == 0 || guard_adapts == 0 ||
        duty_gaps == 0 || order_decides == 0 || order_cuts == 0) begin
      $fatal(1, "mth_formal_tb: a property was never exercised");
    end
    $display("mth_formal_tb: %0d cycles, no assertion failed", CYCLES);
    $finish;
  end

endmodule
