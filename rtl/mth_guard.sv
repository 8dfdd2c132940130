// Commit decision of the calibration loops: freeze, step limit, drift, runaway, snapshot and hold.
module mth_guard
  import mth_pkg::*;
#(
    parameter int unsigned M = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // BLOCK EVENTS
    input logic i_decide,
    input logic i_commit,
    // Only the load and entry bits of the current block, and the mode,
    // phase and loop fields of the ended block, are read here.
    // verilator lint_off UNUSEDSIGNAL
    input mth_cfg_t i_blk_cfg,
    input mth_cfg_t i_prev_cfg,
    // verilator lint_on UNUSEDSIGNAL

    // PROPOSALS
    input logic                                 i_step_valid,
    input logic        [M-1:0][ DT_STATE_W-1:0] i_step,
    input logic                                 i_stat_valid,
    input logic        [M-1:0][ OFS_STEP_W-1:0] i_ofs_step,
    input logic        [M-1:0][GAIN_STEP_W-1:0] i_gain_step,
    input logic                                 i_det_valid,
    input mth_freeze_t                          i_freeze,
    input logic        [M-1:0]                  i_hits,

    // BLOCK SIGNATURE AND QUALITY
    input logic [    ACC_W-1:0] i_rss,
    input logic [STAT_SQ_W-1:0] i_q1,
    input logic [      U_W-1:0] i_u,

    // TRIM MOVES
    input logic                     i_move_valid,
    input logic [M-1:0][MOVE_W-1:0] i_move,
    input logic [M-1:0]             i_end_stop,
    input logic [M-1:0]             i_reverse,
    input logic                     i_jumped,      // some channel's JSIGN not zero

    // FACTORY SET
    input logic [M-1:0][ OFS_W-1:0] i_fact_offset,
    input logic [M-1:0][GAIN_W-1:0] i_fact_gain,
    input logic [M-1:0][  DT_W-1:0] i_fact_dt,
    input logic [M-1:0][TRIM_W-1:0] i_fact_code,

    // PROPOSALS TO TRIM
    output logic                         o_prop_valid,
    output logic [M-1:0][DT_STATE_W-1:0] o_prop_state,
    output logic                         o_skew_adapt,
    output logic                         o_rollback,

    // CURRENT SET
    output logic                         o_set_valid,
    output logic [M-1:0][     OFS_W-1:0] o_offset,
    output logic [M-1:0][    GAIN_W-1:0] o_gain,
    output logic [M-1:0][      DT_W-1:0] o_dt,
    output logic [M-1:0][DT_STATE_W-1:0] o_dt_state,
    output logic [M-1:0][    TRIM_W-1:0] o_code,
    output logic [M-1:0][    TRIM_W-1:0] o_trim_code,

    // OUTCOME
    output mth_report_t       o_report,
    output mth_guard_status_t o_status
);

  localparam int unsigned GROUPS = (M + 3) / 4;  // max trees reduce by four per stage
  localparam int unsigned PROP_LAT = 4;  // i_decide to o_prop_valid
  localparam int unsigned CODE_SHIFT = $clog2(TRIM_STATE_LSB);
  localparam int unsigned ZC_W = STATIC_W + 1;  // z_ref plus the code in loop-state LSBs
  localparam int unsigned DIFF_W = STATIC_W + 2;
  localparam int unsigned HI_W = DT_STATE_W - CODE_SHIFT;  // state bits a trim move touches
  localparam int unsigned WIN_W = BLOCKS_W + 1;
  localparam logic [STEP_MAG_W-1:0] STEP_MAG_MAX = '1;

  // SATURATING ARITHMETIC
  function automatic logic [DT_STATE_W-1:0] add_state(input logic [DT_STATE_W-1:0] state,
                                                      input logic [DT_STATE_W-1:0] step);
    logic [DT_STATE_W:0] sum;
    sum = {state[DT_STATE_W-1], state} + {step[DT_STATE_W-1], step};
    if (sum[DT_STATE_W] != sum[DT_STATE_W-1]) begin
      add_state = {sum[DT_STATE_W], {(DT_STATE_W - 1) {~sum[DT_STATE_W]}}};
    end else begin
      add_state = sum[DT_STATE_W-1:0];
    end
  endfunction

  // A move changes the state by whole trim steps, so only the upper bits add.
  function automatic logic [DT_STATE_W-1:0] shift_state(input logic [DT_STATE_W-1:0] state,
                                                        input logic [MOVE_W-1:0] move);
    logic [HI_W:0] upper;
    upper = (HI_W + 1)'($signed(state[DT_STATE_W-1:CODE_SHIFT])) + (HI_W + 1)'($signed(move));
    if (upper[HI_W] != upper[HI_W-1]) begin
      shift_state = {upper[HI_W], {(DT_STATE_W - 1) {~upper[HI_W]}}};
    end else begin
      shift_state = {upper[HI_W-1:0], state[CODE_SHIFT-1:0]};
    end
  endfunction

  function automatic logic [OFS_STATE_W-1:0] add_offset(input logic [OFS_STATE_W-1:0] state,
                                                        input logic [OFS_STEP_W-1:0] step);
    logic [OFS_STATE_W:0] sum;
    sum = {state[OFS_STATE_W-1], state} + (OFS_STATE_W + 1)'($signed(step));
    if (sum[OFS_STATE_W] != sum[OFS_STATE_W-1]) begin
      add_offset = {sum[OFS_STATE_W], {(OFS_STATE_W - 1) {~sum[OFS_STATE_W]}}};
    end else begin
      add_offset = sum[OFS_STATE_W-1:0];
    end
  endfunction

  function automatic logic [GAIN_W-1:0] add_gain(input logic [GAIN_W-1:0] gain,
                                                 input logic [GAIN_STEP_W-1:0] step);
    logic [GAIN_W+1:0] sum;
    sum = {2'b00, gain} + {step[GAIN_STEP_W-1], step};
    if (sum[GAIN_W+1]) begin
      add_gain = '0;
    end else if (sum[GAIN_W]) begin
      add_gain = '1;
    end else begin
      add_gain = sum[GAIN_W-1:0];
    end
  endfunction

  // Both limit tests are sign checks of one add each, so the negated limit
  // is never formed.
  function automatic logic limit_high(input logic [DIFF_W-1:0] value,
                                      input logic [DT_STATE_W-1:0] limit);
    logic [DIFF_W:0] margin;
    margin = {1'b0, (DIFF_W)'(limit)} - {value[DIFF_W-1], value};
    limit_high = margin[DIFF_W];
  endfunction

  function automatic logic limit_low(input logic [DIFF_W-1:0] value,
                                     input logic [DT_STATE_W-1:0] limit);
    logic [DIFF_W:0] margin;
    margin = {value[DIFF_W-1], value} + {1'b0, (DIFF_W)'(limit)};
    limit_low = margin[DIFF_W];
  endfunction

  function automatic logic [DT_STATE_W-1:0] magnitude_state(input logic [DT_STATE_W-1:0] value);
    magnitude_state = value[DT_STATE_W-1] ? DT_STATE_W'(-value) : value;
  endfunction

  function automatic logic [OFS_STEP_W-1:0] magnitude_offset(input logic [OFS_STEP_W-1:0] value);
    magnitude_offset = value[OFS_STEP_W-1] ? OFS_STEP_W'(-value) : value;
  endfunction

  // Gain steps are reported in 16 bits, saturated.

  function automatic logic [STEP_MAG_W-1:0] magnitude_gain(input logic [GAIN_STEP_W-1:0] value);
    logic [GAIN_STEP_W-1:0] size;
    size = value[GAIN_STEP_W-1] ? GAIN_STEP_W'(-value) : value;
    magnitude_gain = (size[GAIN_STEP_W-1:STEP_MAG_W] != '0) ? STEP_MAG_MAX : size[STEP_MAG_W-1:0];
  endfunction

  // MAX TREES
  function automatic logic [STEP_MAG_W-1:0] max4_short(input logic [3:0][STEP_MAG_W-1:0] value);
    logic [STEP_MAG_W-1:0] low;
    logic [STEP_MAG_W-1:0] high;
    low = (value[0] > value[1]) ? value[0] : value[1];
    high = (value[2] > value[3]) ? value[2] : value[3];
    max4_short = (low > high) ? low : high;
  endfunction

  function automatic logic [OFS_STEP_W-1:0] max4_offset(input logic [3:0][OFS_STEP_W-1:0] value);
    logic [OFS_STEP_W-1:0] low;
    logic [OFS_STEP_W-1:0] high;
    low = (value[0] > value[1]) ? value[0] : value[1];
    high = (value[2] > value[3]) ? value[2] : value[3];
    max4_offset = (low > high) ? low : high;
  endfunction

  function automatic logic [DT_STATE_W-1:0] max4_state(input logic [3:0][DT_STATE_W-1:0] value);
    logic [DT_STATE_W-1:0] low;
    logic [DT_STATE_W-1:0] high;
    low = (value[0] > value[1]) ? value[0] : value[1];
    high = (value[2] > value[3]) ? value[2] : value[3];
    max4_state = (low > high) ? low : high;
  endfunction

  // Channels 4g to 4g+3, zero past the last channel
  function automatic logic [3:0][STEP_MAG_W-1:0] group_short(
      input logic [M-1:0][STEP_MAG_W-1:0] value, input int g);
    for (int k = 0; k < 4; k++) begin
      group_short[k] = (4 * g + k < M) ? value[(4*g+k)%M] : '0;
    end
  endfunction

  function automatic logic [3:0][OFS_STEP_W-1:0] group_offset(
      input logic [M-1:0][OFS_STEP_W-1:0] value, input int g);
    for (int k = 0; k < 4; k++) begin
      group_offset[k] = (4 * g + k < M) ? value[(4*g+k)%M] : '0;
    end
  endfunction

  function automatic logic [3:0][DT_STATE_W-1:0] group_state(
      input logic [M-1:0][DT_STATE_W-1:0] value, input int g);
    for (int k = 0; k < 4; k++) begin
      group_state[k] = (4 * g + k < M) ? value[(4*g+k)%M] : '0;
    end
  endfunction

  // BANK VIEW
  logic [M-1:0][OFS_STATE_W-1:0] live_ofs_state;
  logic [M-1:0][GAIN_W-1:0] live_gain;
  logic [M-1:0][DT_STATE_W-1:0] live_state;
  logic [M-1:0][TRIM_W-1:0] live_code;
  logic [M-1:0][STATIC_W-1:0] z_ref;
  logic [M-1:0] bank_sat;

  // RESULT ARRIVAL
  logic step_fresh_r;  // a solver result arrived after the previous commit

  // DECISION
  mth_adapt_t allowed;
  mth_adapt_t frozen;
  mth_adapt_t run;
  mth_freeze_t reasons;
  logic stop_all;
  logic stop_level;  // offset and gain loops
  logic [M-1:0][DT_STATE_W-1:0] step_clamped;
  logic [M-1:0] clamp;
  logic [M-1:0][ZC_W-1:0] zc;
  logic [M-1:0][OFS_STEP_W-1:0] ofs_size;
  logic [M-1:0][STEP_MAG_W-1:0] gain_size;

  mth_adapt_t allowed_r;
  mth_adapt_t frozen_r;
  mth_adapt_t run_r;
  mth_freeze_t reasons_r;
  logic track_r;
  logic jumped_r;  // acquire skew block after a jump of its phase
  logic [M-1:0] clamp_r;
  logic [M-1:0] hits_r;
  logic [M-1:0][DT_STATE_W-1:0] step_r;
  logic [M-1:0][ZC_W-1:0] zc_r;
  logic [M-1:0][OFS_STEP_W-1:0] ofs_size_r;
  logic [M-1:0][STEP_MAG_W-1:0] gain_size_r;

  // PROPOSAL PIPELINE
  logic [PROP_LAT-2:0] stage_r;
  logic [M-1:0][DT_STATE_W-1:0] state_p_r;
  logic [M-1:0][DT_STATE_W-1:0] skew_size_r;
  logic [M-1:0][DIFF_W-1:0] diff_r;
  logic [GROUPS-1:0][DT_STATE_W-1:0] skew_part_r;
  logic [GROUPS-1:0][OFS_STEP_W-1:0] ofs_part_r;
  logic [GROUPS-1:0][STEP_MAG_W-1:0] gain_part_r;
  logic [OFS_STEP_W-1:0] ofs_max_r;
  logic [STEP_MAG_W-1:0] gain_max_r;
  logic [DT_STATE_W-1:0] skew_max_r;
  logic drift;
  logic runaway;
  logic rollback_r;  // drift or runaway event replaces the commit
  logic runaway_r;
  logic prop_valid_r;

  // RUNAWAY STOP
  logic stop;  // stop counter not zero or waiting for an input change
  logic stop_wait;
  logic sig_clean;  // no freeze reason but ofs_implausible
  logic [M-1:1][DT_STATE_W-1:0] event_state;
  logic [M-1:1][TRIM_W-1:0] event_code;
  logic [STOP_CNT_W-1:0] stop_count;
  logic [STOP_CAP_W-1:0] stop_exp;
  logic stop_qual;

  // MOVES
  logic [M-1:0][MOVE_W-1:0] move;
  logic [M-1:0][DT_STATE_W-1:0] upd_state_r;
  logic [M-1:0][TRIM_W-1:0] upd_code_r;
  logic [M-1:0] moved_r;
  logic [M-1:0] end_stop_r;
  logic [M-1:0] reverse_r;
  logic move_ready_r;
  logic [M-1:0] stepped;  // nonzero step or move at this commit
  logic [M-1:0] dtsat;

  // COMMIT
  mth_adapt_t apply;
  mth_adapt_t bank_update;
  logic [M-1:0][DT_STATE_W-1:0] bank_state;
  logic [M-1:0][TRIM_W-1:0] bank_code;
  logic load;
  logic [M-1:0][OFS_STATE_W-1:0] upd_ofs_state;
  logic [M-1:0][GAIN_W-1:0] upd_gain;
  logic snap_take;
  logic ref_take;
  logic [BLOCKS_W-1:0] hold_r;
  logic [BLOCKS_W-1:0] hold_nxt;
  logic [BLOCKS_W-1:0] window_count_r;
  logic [BLOCKS_W-1:0] window_count_nxt;
  logic window_mark_r;
  logic window_mark_nxt;
  logic [WIN_W-1:0] window_limit;
  logic [WIN_W-1:0] window_count_inc;
  logic window_mark_inc;

  assign load = i_blk_cfg.load;

  // SOLVER RESULT ARRIVAL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_fresh_r <= 1'b0;
    end else if (i_step_valid) begin
      step_fresh_r <= 1'b1;
    end else if (i_commit) begin
      step_fresh_r <= 1'b0;
    end
  end

  // LOOPS BY MODE AND PHASE
  always_comb begin
    allowed = '0;
    if (i_prev_cfg.est) begin
      unique case (i_prev_cfg.mode)
        MODE_ACQUIRE: begin
          unique case (i_prev_cfg.phase)
            PHASE_OFFSET: allowed = '{offset: 1'b1, gain: 1'b0, skew: 1'b0};
            PHASE_GAIN: allowed = '{offset: 1'b1, gain: 1'b1, skew: 1'b0};
            PHASE_SKEW: allowed = '{offset: 1'b1, gain: 1'b1, skew: 1'b1};
            default: allowed = '0;
          endcase
        end
        MODE_TRACK: allowed = '{offset: 1'b1, gain: 1'b1, skew: 1'b1};
        default: allowed = '0;
      endcase
    end
  end

  // FREEZE
  // The hold reason comes from the hold counter, not from the detectors.
  always_comb begin
    reasons = i_freeze;
    reasons.hold = (hold_r != '0);
    if (!i_prev_cfg.est) begin
      reasons = '0;
    end
  end

  assign stop_all = reasons.quiet || reasons.det_odd || reasons.hold;
  assign stop_level = stop_all || reasons.clipped;
  assign frozen.offset = stop_level || (reasons.det_even && reasons.ofs_implausible);
  assign frozen.gain = stop_level || reasons.det_even;
  assign frozen.skew = stop_all || reasons.clipped || reasons.det_even || reasons.rss_low
      || reasons.frames || stop;

  assign run.offset = allowed.offset && !frozen.offset && !load;
  assign run.gain = allowed.gain && !frozen.gain && !load;
  assign run.skew = allowed.skew && step_fresh_r && !frozen.skew && !load;

  // STEP LIMIT
  always_comb begin
    for (int c = 0; c < M; c++) begin
      logic [DT_STATE_W-1:0] limit;
      logic high;
      logic low;
      limit = i_prev_cfg.loop.step_lim;
      high = limit_high(DIFF_W'($signed(i_step[c])), limit);
      low = limit_low(DIFF_W'($signed(i_step[c])), limit);
      step_clamped[c] = i_step[c];
      clamp[c] = 1'b0;
      if (c == 0 || !run.skew) begin
        step_clamped[c] = '0;
      end else if (limit != '0 && high) begin
        step_clamped[c] = limit;
        clamp[c] = 1'b1;
      end else if (limit != '0 && low) begin
        step_clamped[c] = DT_STATE_W'(-limit);
        clamp[c] = 1'b1;
      end
    end
  end

  // DRIFT REFERENCE IN STATE TERMS
  always_comb begin
    for (int c = 0; c < M; c++) begin
      zc[c] = ZC_W'($signed(z_ref[c])) + (ZC_W'($signed(live_code[c])) << CODE_SHIFT);
    end
  end

  // OFFSET AND GAIN STEP SIZES
  always_comb begin
    for (int c = 0; c < M; c++) begin
      ofs_size[c]  = '0;
      gain_size[c] = '0;
      if (c != 0 && run.offset) begin
        ofs_size[c] = magnitude_offset(i_ofs_step[c]);
      end
      if (c != 0 && run.gain) begin
        gain_size[c] = magnitude_gain(i_gain_step[c]);
      end
    end
  end

  // DECISION REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allowed_r <= '0;
      frozen_r <= '0;
      run_r <= '0;
      reasons_r <= '0;
      track_r <= 1'b0;
      jumped_r <= 1'b0;
      clamp_r <= '0;
      hits_r <= '0;
    end else if (i_decide) begin
      allowed_r <= allowed;
      frozen_r <= frozen;
      run_r <= run;
      reasons_r <= reasons;
      track_r <= (i_prev_cfg.mode == MODE_TRACK);
      jumped_r <= i_jumped && (i_prev_cfg.mode == MODE_ACQUIRE) && (i_prev_cfg.phase == PHASE_SKEW);
      clamp_r <= clamp;
      hits_r <= i_prev_cfg.est ? i_hits : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_decide) begin
      step_r <= step_clamped;
      zc_r <= zc;
      ofs_size_r <= ofs_size;
      gain_size_r <= gain_size;
    end
  end

  // PROPOSAL PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
      rollback_r <= 1'b0;
      runaway_r <= 1'b0;
      prop_valid_r <= 1'b0;
    end else begin
      stage_r <= {stage_r[PROP_LAT-3:0], i_decide};
      if (stage_r[PROP_LAT-2]) begin
        rollback_r <= drift || runaway;  // a runaway wins over a drift event
        runaway_r <= runaway;
        prop_valid_r <= 1'b1;
      end else if (i_commit) begin
        rollback_r <= 1'b0;
        runaway_r <= 1'b0;
        prop_valid_r <= 1'b0;
      end
    end
  end

  // Proposed state and the step sizes
  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      for (int c = 0; c < M; c++) begin
        state_p_r[c]   <= add_state(live_state[c], step_r[c]);
        skew_size_r[c] <= magnitude_state(step_r[c]);
      end
      for (int g = 0; g < GROUPS; g++) begin
        ofs_part_r[g]  <= max4_offset(group_offset(ofs_size_r, g));
        gain_part_r[g] <= max4_short(group_short(gain_size_r, g));
      end
    end
  end

  // Distance from the reference
  always_ff @(posedge i_clk) begin
    if (stage_r[1]) begin
      for (int c = 0; c < M; c++) begin
        diff_r[c] <= DIFF_W'($signed(state_p_r[c])) - DIFF_W'($signed(zc_r[c]));
      end
      for (int g = 0; g < GROUPS; g++) begin
        skew_part_r[g] <= max4_state(group_state(skew_size_r, g));
      end
      ofs_max_r  <= max4_offset((4 * OFS_STEP_W)'(ofs_part_r));
      gain_max_r <= max4_short((4 * STEP_MAG_W)'(gain_part_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[2]) begin
      skew_max_r <= max4_state((4 * DT_STATE_W)'(skew_part_r));
    end
  end

  // DRIFT CHECK
  always_comb begin
    logic [DT_STATE_W-1:0] limit;
    logic over;
    limit = i_prev_cfg.loop.drift_lim;
    over  = 1'b0;
    for (int c = 0; c < M; c++) begin
      over = over || limit_high(diff_r[c], limit) || limit_low(diff_r[c], limit);
    end
    drift = track_r && run_r.skew && (limit != '0) && over;
  end

  // MOVES
  // Moves are taken only when the skew loop adapts, and channel 1 never moves.
  always_comb begin
    for (int c = 0; c < M; c++) begin
      move[c] = (o_skew_adapt && c != 0) ? i_move[c] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moved_r <= '0;
      end_stop_r <= '0;
      reverse_r <= '0;
      move_ready_r <= 1'b0;
    end else if (i_move_valid) begin
      for (int c = 0; c < M; c++) begin
        moved_r[c] <= (move[c] != '0);
      end
      end_stop_r <= o_skew_adapt ? i_end_stop : '0;
      reverse_r <= o_skew_adapt ? i_reverse : '0;
      move_ready_r <= 1'b1;
    end else if (i_commit) begin
      move_ready_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_move_valid) begin
      for (int c = 0; c < M; c++) begin
        upd_state_r[c] <= shift_state(state_p_r[c], move[c]);
        upd_code_r[c]  <= live_code[c] + TRIM_W'(move[c]);
      end
    end
  end

  // COMMIT
  assign apply.offset = run_r.offset && !rollback_r;
  assign apply.gain   = run_r.gain && !rollback_r;
  assign apply.skew   = run_r.skew && !rollback_r;

  // A runaway event writes zero correction relative to channel 1 through the
  // update path.
  always_comb begin
    bank_update = apply;
    bank_update.skew = apply.skew || runaway_r;
    bank_state = upd_state_r;
    bank_code = upd_code_r;
    if (runaway_r) begin
      bank_state[0] = live_state[0];
      bank_code[0]  = live_code[0];
      for (int c = 1; c < M; c++) begin
        bank_state[c] = event_state[c];
        bank_code[c]  = event_code[c];
      end
    end
  end

  // The offset and gain proposals hold until the next block's statistics,
  // which come after this commit.
  always_comb begin
    for (int c = 0; c < M; c++) begin
      upd_ofs_state[c] = live_ofs_state[c];
      upd_gain[c] = live_gain[c];
      if (c != 0) begin
        upd_ofs_state[c] = add_offset(live_ofs_state[c], i_ofs_step[c]);
        upd_gain[c] = add_gain(live_gain[c], i_gain_step[c]);
      end
    end
  end

  // WINDOW AND HOLD
  assign window_limit = (i_prev_cfg.loop.window == '0) ? WIN_W'(1) : WIN_W'(i_prev_cfg.loop.window);
  assign window_count_inc = WIN_W'(window_count_r) + WIN_W'(1);
  assign window_mark_inc = window_mark_r || (clamp_r != '0);

  always_comb begin
    hold_nxt = hold_r;
    window_count_nxt = window_count_r;
    window_mark_nxt = window_mark_r;
    snap_take = 1'b0;
    ref_take = 1'b0;
    if (i_commit) begin
      if (runaway_r) begin
        snap_take = 1'b1;
        ref_take = 1'b1;
        window_count_nxt = '0;
        window_mark_nxt = 1'b0;
      end else if (rollback_r) begin
        ref_take = 1'b1;
        hold_nxt = i_prev_cfg.loop.hold;
        window_count_nxt = '0;
        window_mark_nxt = 1'b0;
      end else if (track_r && run_r.skew) begin
        if (window_count_inc >= window_limit) begin
          snap_take = !window_mark_inc;
          ref_take = 1'b1;
          window_count_nxt = '0;
          window_mark_nxt = 1'b0;
        end else begin
          window_count_nxt = window_count_inc[BLOCKS_W-1:0];
          window_mark_nxt  = window_mark_inc;
        end
      end

      // Hold blocks freeze every loop, so they never meet a drift event.
      if (i_prev_cfg.est && hold_r != '0) begin
        hold_nxt = hold_r - BLOCKS_W'(1);
        if (hold_r == BLOCKS_W'(1)) begin
          ref_take = 1'b1;
          window_count_nxt = '0;
          window_mark_nxt = 1'b0;
        end
      end

      if (i_blk_cfg.track_entry || load) begin
        snap_take = i_blk_cfg.track_entry;
        ref_take = 1'b1;
        hold_nxt = '0;
        window_count_nxt = '0;
        window_mark_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
      window_count_r <= '0;
      window_mark_r <= 1'b0;
    end else begin
      hold_r <= hold_nxt;
      window_count_r <= window_count_nxt;
      window_mark_r <= window_mark_nxt;
    end
  end

  // RUNAWAY STOP
  // The limit test runs over the two stages after the proposed state, so its
  // decision is ready with the drift check's. The quality figure is formed
  // from the statistics before i_decide.
  assign sig_clean = !(reasons_r.quiet || reasons_r.det_odd || reasons_r.det_even
      || reasons_r.rss_low || reasons_r.frames || reasons_r.clipped || reasons_r.hold);

  mth_guard_stop #(
      .M(M)
  ) u_stop (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_base(stage_r[0]),
      .i_diff(stage_r[1]),
      .i_run_skew(run_r.skew),
      .i_trim_en(i_prev_cfg.loop.trim_en),
      .i_run_lim(i_prev_cfg.loop.run_lim),
      .i_state_p(state_p_r),
      .i_state(live_state),
      .i_code(live_code),
      .o_runaway(runaway),
      .o_event_state(event_state),
      .o_event_code(event_code),
      .i_commit(i_commit),
      .i_est(i_prev_cfg.est),
      .i_load(load),
      .i_acq_entry(i_blk_cfg.acq_entry),
      .i_event(runaway_r && !load),
      .i_adapted(apply.skew),
      .i_moved(moved_r != '0),
      .i_stop_hold(i_prev_cfg.loop.stop_hold),
      .i_stop_cap(i_prev_cfg.loop.stop_cap),
      .i_stop_clean(i_prev_cfg.loop.stop_clean),
      .o_stop(stop),
      .o_stop_count(stop_count),
      .o_stop_exp(stop_exp),
      .i_decide(i_decide),
      .i_rss(i_rss),
      .i_q1(i_q1),
      .i_sig_clean(sig_clean),
      .i_stop_sig(i_prev_cfg.loop.stop_sig),
      .o_stop_wait(stop_wait),
      .i_stat_valid(i_stat_valid),
      .i_u(i_u),
      .i_skew_block(allowed_r.skew),
      .i_jumped(jumped_r),
      .i_qual_lim(i_prev_cfg.loop.qual_lim),
      .i_drift(rollback_r && !runaway_r),
      .o_stop_qual(stop_qual)
  );

  // STATE BANK
  mth_guard_bank #(
      .M(M)
  ) u_bank (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_commit(i_commit),
      .i_load(load),
      .i_rollback(rollback_r && !runaway_r),
      .i_update(bank_update),
      .i_snap_take(snap_take),
      .i_ref_take(ref_take),
      .i_upd_ofs_state(upd_ofs_state),
      .i_upd_gain(upd_gain),
      .i_upd_state(bank_state),
      .i_upd_code(bank_code),
      .i_fact_offset(i_fact_offset),
      .i_fact_gain(i_fact_gain),
      .i_fact_dt(i_fact_dt),
      .i_fact_code(i_fact_code),
      .o_set_valid(o_set_valid),
      .o_offset(o_offset),
      .o_ofs_state(live_ofs_state),
      .o_gain(live_gain),
      .o_dt(o_dt),
      .o_dt_state(live_state),
      .o_code(live_code),
      .o_trim_code(o_trim_code),
      .o_z_ref(z_ref),
      .o_sat(bank_sat)
  );

  // SATURATION CAUSE
  // A channel counts only when its own step or move leaves its state at a
  // limit, so a load, a rollback, a runaway and a state that stays at a limit
  // set nothing.
  always_comb begin
    for (int c = 0; c < M; c++) begin
      stepped[c] = (step_r[c] != '0) || moved_r[c];
    end
  end

  assign dtsat = (i_commit && apply.skew && !load) ? (stepped & bank_sat) : '0;

  // OUTPUTS
  assign o_prop_valid = prop_valid_r;
  assign o_prop_state = state_p_r;
  assign o_skew_adapt = prop_valid_r && apply.skew;
  assign o_rollback = prop_valid_r && rollback_r;

  assign o_gain = live_gain;
  assign o_dt_state = live_state;
  assign o_code = live_code;

  always_comb begin
    o_report = '0;
    o_report.valid = i_commit;
    o_report.est = i_prev_cfg.est;
    o_report.mode = i_prev_cfg.mode;
    o_report.phase = i_prev_cfg.phase;
    o_report.allowed = allowed_r;
    o_report.adapted = apply;
    o_report.freeze = reasons_r;
    o_report.frozen = (allowed_r & frozen_r) != '0;
    o_report.load = load;
    o_report.rollback = rollback_r;
    o_report.runaway = runaway_r && !load;
    o_report.stopped = i_prev_cfg.est && stop;
    o_report.clamp = (clamp_r != '0);
    o_report.max_ofs_step = apply.offset ? ofs_max_r : '0;
    o_report.max_gain_step = apply.gain ? gain_max_r : '0;
    o_report.max_skew_step = apply.skew ? skew_max_r : '0;
  end

  always_comb begin
    o_status = '0;
    o_status.clamp = MAX_M'(clamp_r);
    o_status.sat = MAX_M'(bank_sat);
    o_status.dtsat = MAX_M'(dtsat);
    o_status.end_stop = MAX_M'(end_stop_r);
    o_status.reverse = MAX_M'(reverse_r);
    o_status.moved = MAX_M'(moved_r);
    o_status.hits = MAX_M'(hits_r);
    o_status.hold = (hold_r != '0);
    o_status.stop = stop;
    o_status.stop_count = stop_count;
    o_status.stop_wait = stop_wait;
    o_status.stop_exp = stop_exp;
    o_status.stop_qual = stop_qual;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (M < 2 || M > MAX_M || GROUPS > 4) begin : g_size_check
    $error("mth_guard: M must lie between 2 and MAX_M");
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Block-end order
  logic stat_fresh_r;
  logic det_fresh_r;
  logic decided_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_fresh_r <= 1'b0;
      det_fresh_r <= 1'b0;
      decided_r <= 1'b0;
    end else begin
      if (i_commit) begin
        stat_fresh_r <= 1'b0;
        det_fresh_r <= 1'b0;
        decided_r <= 1'b0;
      end
      if (i_stat_valid) begin
        stat_fresh_r <= 1'b1;
      end
      if (i_det_valid) begin
        det_fresh_r <= 1'b1;
      end
      if (i_decide) begin
        decided_r <= 1'b1;
      end
    end
  end

  a_results_at_decide :
  assert property (i_decide && i_prev_cfg.est |-> stat_fresh_r && det_fresh_r);

  a_no_result_after_decide :
  assert property (i_step_valid || i_stat_valid || i_det_valid |-> !decided_r && !i_decide);

  a_one_decide :
  assert property (i_decide |-> !decided_r && !i_commit);

  a_prop_latency :
  assert property (o_prop_valid && !$past(o_prop_valid) |-> $past(i_decide, PROP_LAT));

  a_commit_after_proposals :
  assert property (i_commit |-> prop_valid_r);

  a_proposals_held :
  assert property (o_prop_valid && !i_commit |=> o_prop_valid && $stable(
      o_prop_state
  ) && $stable(
      o_skew_adapt
  ) && $stable(
      o_rollback
  ));

  // Trim handshake
  a_move_before_commit :
  assert property (i_commit |-> move_ready_r);

  a_move_after_proposals :
  assert property (i_move_valid |-> prop_valid_r && !move_ready_r && !i_commit);

  a_move_idle :
  assert property (i_move_valid && !o_skew_adapt |-> i_move == '0 && i_end_stop == '0
      && i_reverse == '0);

  localparam logic signed [MOVE_W:0] CODE_LOW = (MOVE_W + 1)'(TRIM_CODE_MIN);
  localparam logic signed [MOVE_W:0] CODE_HIGH = (MOVE_W + 1)'(TRIM_CODE_MAX);

  function automatic logic codes_in_range(input logic [M-1:0][TRIM_W-1:0] code,
                                          input logic [M-1:0][MOVE_W-1:0] step);
    logic signed [MOVE_W:0] target;
    codes_in_range = 1'b1;
    for (int c = 0; c < M; c++) begin
      target = (MOVE_W + 1)'($signed(code[c])) + (MOVE_W + 1)'($signed(step[c]));
      if (target < CODE_LOW || target > CODE_HIGH) begin
        codes_in_range = 1'b0;
      end
    end
  endfunction

  a_move_code_range :
  assert property (i_move_valid |-> codes_in_range(live_code, move));

  // Channel 1 is the reference
  a_reference_proposals :
  assert property (i_step_valid |-> i_step[0] == '0);

  a_reference_stat :
  assert property (i_stat_valid |-> i_ofs_step[0] == '0 && i_gain_step[0] == '0);

  a_reference_move :
  assert property (i_move_valid |-> i_move[0] == '0);

  // Frozen and idle loops keep their state bit for bit
  a_offset_kept :
  assert property (i_commit && !load && !rollback_r && !apply.offset |=> $stable(
      live_ofs_state
  ) && $stable(
      o_offset
  ));

  a_gain_kept :
  assert property (i_commit && !load && !rollback_r && !apply.gain |=> $stable(o_gain));

  a_skew_kept :
  assert property (i_commit && !load && !rollback_r && !apply.skew |=> $stable(
      o_dt_state
  ) && $stable(
      o_code
  ));

  a_frozen_kept :
  assert property (i_commit && !load && frozen_r.skew && allowed_r.skew |=> $stable(
      o_dt_state
  ) && $stable(
      o_code
  ));

  // Guard state moves in the commit cycle only
  a_counters_stable :
  assert property (!i_commit |=> $stable(
      hold_r
  ) && $stable(
      window_count_r
  ) && $stable(
      window_mark_r
  ));

  // Runaway stop
  a_stop_freezes :
  assert property (i_decide && stop |-> !run.skew);

  a_clipped_freezes :
  assert property (i_decide && reasons.clipped |-> run == '0);

  a_stop_at_commit :
  assert property (!i_commit |=> $stable(stop_count) && $stable(stop_exp) && $stable(stop_wait));

  a_stop_counts_down :
  assert property (i_commit && i_prev_cfg.est && stop_count != '0 && !load
      && !i_blk_cfg.acq_entry |=> stop_count == $past(
      stop_count
  ) - STOP_CNT_W'(1));

  a_stop_idle_kept :
  assert property (i_commit && !i_prev_cfg.est && !load && !i_blk_cfg.acq_entry |=> $stable(
      stop_count
  ));

  a_stop_cleared :
  assert property (i_commit && (load || i_blk_cfg.acq_entry) |=> {stop_count, stop_exp} == '0
      && !stop);

  a_stop_end_frozen :
  assert property (i_commit && i_prev_cfg.est && stop |-> !apply.skew);

  a_rollback_sets_hold :
  assert property (i_commit && rollback_r && !runaway_r && !load |=> hold_r == $past(
      i_prev_cfg.loop.hold
  ));

  localparam int unsigned TARGET_W = DT_STATE_W + TRIM_W + 2;
  localparam logic signed [TARGET_W-1:0] TARGET_MAX = TARGET_W'((1 << (DT_STATE_W - 1)) - 1);
  localparam logic signed [TARGET_W-1:0] TARGET_MIN = -TARGET_W'(1 << (DT_STATE_W - 1));

  // Channels 2 to M at zero correction relative to channel 1
  function automatic logic relative_set(
      input logic [M-1:0][DT_STATE_W-1:0] state, input logic [M-1:0][TRIM_W-1:0] code,
      input logic [DT_STATE_W-1:0] state_ref, input logic [M-1:0][TRIM_W-1:0] code_before,
      input logic trim_en);
    logic signed [TARGET_W-1:0] target;
    relative_set = (state[0] == state_ref) && (code[0] == code_before[0]);
    for (int c = 1; c < M; c++) begin
      target = TARGET_W'($signed(state_ref)) + (
          (TARGET_W'($signed(code_before[c])) - TARGET_W'($signed(code_before[0]))) <<< CODE_SHIFT);
      target = (target > TARGET_MAX) ? TARGET_MAX : (target < TARGET_MIN) ? TARGET_MIN : target;
      if (trim_en) begin
        relative_set = relative_set && (state[c] == state_ref) && (code[c] == code_before[0]);
      end else begin
        relative_set = relative_set && (state[c] == DT_STATE_W'(target))
            && (code[c] == code_before[c]);
      end
    end
  endfunction

  // A limit event writes zero correction relative to channel 1, and a
  // quality event alone the set of mth_guard_stop's quality snapshot.
  a_runaway_relative :
  assert property (i_commit && runaway_r && !load |=> o_status.stop_qual || relative_set(
      o_dt_state, o_code, $past(o_dt_state[0]), $past(o_code), $past(i_prev_cfg.loop.trim_en)
  ));

  a_runaway_event_set :
  assert property (i_commit && runaway_r && !load |=> o_dt_state[M-1:1] == $past(
      event_state
  ) && o_code[M-1:1] == $past(
      event_code
  ) && o_dt_state[0] == $past(
      o_dt_state[0]
  ) && o_code[0] == $past(
      o_code[0]
  ));

  // DTSAT
  function automatic logic [M-1:0] at_limit(input logic [M-1:0][DT_STATE_W-1:0] state);
    for (int c = 0; c < M; c++) begin
      at_limit[c] = (state[c] == {1'b0, {(DT_STATE_W - 1) {1'b1}}})
          || (state[c] == {1'b1, {(DT_STATE_W - 1) {1'b0}}});
    end
  endfunction

  a_dtsat_update_only :
  assert property (dtsat != '0 |-> i_commit && apply.skew && !rollback_r && !load);

  a_dtsat_own_step :
  assert property (i_commit && apply.skew && !load |=> $past(
      dtsat
  ) == ($past(
      stepped
  ) & at_limit(
      o_dt_state
  )));

  // COVER POINTS
  c_rollback :
  cover property (i_commit && o_report.rollback);

  c_clamp :
  cover property (i_commit && o_report.clamp);

  c_dtsat :
  cover property (i_commit && dtsat != '0);

  c_limit_without_step :
  cover property (i_commit && apply.skew && !load && (bank_sat & ~stepped) != '0);

  c_hold_end :
  cover property ($fell(o_status.hold));

  c_runaway :
  cover property (i_commit && runaway_r);

  c_runaway_trim_off :
  cover property (i_commit && runaway_r && !i_prev_cfg.loop.trim_en);

  c_runaway_quality :
  cover property (i_commit && runaway_r && !load ##1 o_status.stop_qual);

  c_clipped_frozen :
  cover property (i_commit && allowed_r.skew && reasons_r.clipped && step_fresh_r && !load
      && !stop);

  c_stop_expired :
  cover property (i_commit && i_prev_cfg.est && stop_count == STOP_CNT_W'(1) && !load
      && !i_blk_cfg.acq_entry);

  c_stop_released :
  cover property ($fell(stop_wait) && stop_count == '0 && !$past(load || i_blk_cfg.acq_entry));
`endif

endmodule
