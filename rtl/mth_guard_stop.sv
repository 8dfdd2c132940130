// Runaway checks of the skew correction and of the output quality, and the stop they start.
module mth_guard_stop
  import mth_pkg::*;
  import mth_solve_tab_pkg::LOG;
  import mth_solve_tab_pkg::LOG_ENTRIES;
  import mth_solve_tab_pkg::LOG_ENTRY_W;
#(
    parameter int unsigned M = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // CHECK
    input  logic                                 i_base,         // proposals formed this cycle
    input  logic                                 i_diff,         // proposals registered
    input  logic                                 i_run_skew,
    input  logic                                 i_trim_en,
    input  logic [RUN_LIM_W-1:0]                 i_run_lim,      // trim LSBs, 0 off
    input  logic [        M-1:0][DT_STATE_W-1:0] i_state_p,
    input  logic [        M-1:0][DT_STATE_W-1:0] i_state,        // live set, channel 1 first
    input  logic [        M-1:0][    TRIM_W-1:0] i_code,
    output logic                                 o_runaway,      // either test, after i_diff
    output logic [        M-1:1][DT_STATE_W-1:0] o_event_state,
    output logic [        M-1:1][    TRIM_W-1:0] o_event_code,

    // STOP
    input  logic                  i_commit,
    input  logic                  i_est,
    input  logic                  i_load,
    input  logic                  i_acq_entry,
    input  logic                  i_event,
    input  logic                  i_adapted,     // skew loop adapted, no event
    input  logic                  i_moved,       // a trim code moves at this commit
    input  logic [  BLOCKS_W-1:0] i_stop_hold,
    input  logic [STOP_CAP_W-1:0] i_stop_cap,
    input  logic [  BLOCKS_W-1:0] i_stop_clean,
    output logic                  o_stop,        // counter not zero or waiting
    output logic [STOP_CNT_W-1:0] o_stop_count,
    output logic [STOP_CAP_W-1:0] o_stop_exp,

    // RELEASE
    input  logic                  i_decide,
    input  logic [     ACC_W-1:0] i_rss,        // R'ss of the block that ended
    input  logic [ STAT_SQ_W-1:0] i_q1,         // Q_1 of the block that ended
    input  logic                  i_sig_clean,  // no freeze reason but ofs_implausible
    input  logic [STOP_SIG_W-1:0] i_stop_sig,   // 1/64 octave, 0 off
    output logic                  o_stop_wait,

    // QUALITY
    input  logic                  i_stat_valid,  // U and Q_1 are in place
    input  logic [       U_W-1:0] i_u,           // U of the block that ended
    input  logic                  i_skew_block,  // skew loop allowed in the block
    input  logic                  i_jumped,      // acquire skew block after a jump of its phase
    input  logic [QUAL_LIM_W-1:0] i_qual_lim,    // 1/64 octave, 0 off
    input  logic                  i_drift,       // drift event at this commit
    output logic                  o_stop_qual    // last event from the quality check alone
);

  localparam int unsigned CODE_SHIFT = $clog2(TRIM_STATE_LSB);
  localparam int unsigned UPPER_W = DT_STATE_W - CODE_SHIFT + 1;  // upper state bits and a carry
  localparam int unsigned REL_W = DT_STATE_W + 1;
  localparam int unsigned WIDE_W = DT_STATE_W + 2;
  localparam int unsigned CLEAN_W = 8;
  localparam logic [CLEAN_W-1:0] CLEAN_MAX = '1;
  localparam int unsigned SUM_W = (ACC_W > STAT_SQ_W) ? ACC_W : STAT_SQ_W;
  localparam int unsigned LOG_IN_W = (U_W > SUM_W) ? U_W : SUM_W;
  localparam int unsigned HALF_W = ACC_W / 2;
  localparam int unsigned LEAD_W = $clog2(LOG_IN_W);
  localparam int unsigned FRAC_W = $clog2(LOG_ENTRIES);
  localparam int unsigned LAMBDA_W = $clog2((LOG_IN_W << FRAC_W) + 1);  // λ = 64·e + LOG[f]
  localparam int unsigned SIGMA_W = LAMBDA_W + 1;
  localparam int unsigned DELTA_W = SIGMA_W + 1;
  localparam int unsigned LEVEL_W = LAMBDA_W + 1;  // λ(Q_1) − L_ref
  localparam int unsigned LEVEL_LIM = 64;  // λ(Q_1) step of a level move
  localparam int unsigned LEVEL_MOVES = 4;  // level moves in a row that take the reference
  localparam int unsigned LEVEL_COUNT_W = $clog2(LEVEL_MOVES);
  localparam logic [LEVEL_COUNT_W-1:0] LEVEL_LAST = LEVEL_COUNT_W'(LEVEL_MOVES - 1);
  localparam int unsigned SIG_STAGES = 7;  // cycles after i_decide up to the change flag
  localparam int unsigned QUAL_STAGES = 7;  // cycles after i_stat_valid up to the quality flags
  localparam int unsigned CHANGES_W = 3;
  localparam logic [CHANGES_W-1:0] CHANGES_END = CHANGES_W'(4);  // changes in a row that end a stop

  // Channel 1's state moved by the code difference. Only the bits from
  // CODE_SHIFT up take part in the add.
  function automatic logic [REL_W-1:0] relative(input logic [DT_STATE_W-1:0] state,
                                                input logic [TRIM_W-1:0] code,
                                                input logic [TRIM_W-1:0] code_ref);
    logic [UPPER_W-1:0] upper;
    upper = UPPER_W'($signed(state[DT_STATE_W-1:CODE_SHIFT])) + UPPER_W'($signed(code)) -
        UPPER_W'($signed(code_ref));
    relative = {upper, state[CODE_SHIFT-1:0]};
  endfunction

  function automatic logic [DT_STATE_W-1:0] saturate(input logic [REL_W-1:0] value);
    if (value[REL_W-1] != value[REL_W-2]) begin
      saturate = {value[REL_W-1], {(DT_STATE_W - 1) {~value[REL_W-1]}}};
    end else begin
      saturate = value[DT_STATE_W-1:0];
    end
  endfunction

  // Position of the leading one, zero for zero
  function automatic logic [LEAD_W-1:0] leading_one(input logic [LOG_IN_W-1:0] value);
    leading_one = '0;
    for (int position = 0; position < LOG_IN_W; position++) begin
      if (value[position]) leading_one = LEAD_W'(position);
    end
  endfunction

  // Six bits below the leading one, zero-filled
  function automatic logic [FRAC_W-1:0] mantissa(input logic [LOG_IN_W-1:0] value,
                                                 input logic [LEAD_W-1:0] lead);
    mantissa = FRAC_W'((value << (LEAD_W'(LOG_IN_W - 1) - lead)) >> (LOG_IN_W - 1 - FRAC_W));
  endfunction

  // CHECK
  logic [M-1:1][DT_STATE_W-1:0] base_state;  // channel 1, or the quality snapshot
  logic [M-1:1][TRIM_W-1:0] base_code;
  logic [M-1:1][REL_W-1:0] rel;
  logic [M-1:1][REL_W-1:0] rel_r;
  logic [M-1:1][WIDE_W-1:0] wide_r;
  logic [M-1:1][DT_STATE_W-1:0] event_state_r;
  logic [M-1:1][TRIM_W-1:0] event_code_r;
  logic [M-1:1] sat_r;  // proposed state at its saturation
  logic outside_half;  // some channel past half the limit
  logic flag_stage_r;  // runaway flags in place
  logic quality_write_r;  // the event set is formed again from the quality snapshot

  // STOP
  logic [STOP_CNT_W-1:0] count_r;
  logic [STOP_CNT_W-1:0] count_nxt;
  logic [STOP_CNT_W-1:0] stop_length;
  logic [STOP_CAP_W-1:0] exp_r;
  logic [STOP_CAP_W-1:0] exp_nxt;
  logic [CLEAN_W-1:0] clean_r;
  logic [CLEAN_W-1:0] clean_nxt;
  logic [CLEAN_W-1:0] clean_inc;
  logic [STOP_CAP_W-1:0] exp_used;
  logic clean_commit;
  logic stopped;  // estimation commit of a stopped loop
  logic count_low;  // counter zero after this commit
  logic wait_r;
  logic wait_nxt;
  logic first_r;  // no estimation commit since the event
  logic first_nxt;

  // SIGNATURE
  logic [SIG_STAGES-1:0] sig_stage_r;
  logic sig_ready_r;
  logic r_neg_r;
  logic r_carry_r;
  logic [HALF_W-1:0] r_lo_r;
  logic [ACC_W-HALF_W-1:0] r_hi_r;
  logic [ACC_W-1:0] r_mag_r;
  logic [LEAD_W-1:0] r_lead_r;
  logic [FRAC_W-1:0] r_frac_r;
  logic [LOG_ENTRY_W-1:0] r_log_r;
  logic r_zero_r;
  logic [LAMBDA_W-1:0] r_lambda;
  logic [SIGMA_W-1:0] sigma_r;
  logic sigma_valid_r;  // |R'ss| and Q_1 not zero
  logic [DELTA_W-1:0] delta_r;
  logic changed_r;  // |σ − σ_ref| > STOP_SIG
  logic sig_commit;
  logic [SIGMA_W-1:0] ref_r;
  logic [SIGMA_W-1:0] ref_nxt;
  logic ref_valid_r;
  logic ref_valid_nxt;
  logic [CHANGES_W-1:0] changes_r;
  logic [CHANGES_W-1:0] changes_nxt;
  logic sig_off;  // STOP_SIG or RUN_LIM zero
  logic release_now;  // counter zero and nothing left to wait for

  // QUALITY
  logic [QUAL_STAGES-2:0] quality_stage_r;
  logic quality_ready_r;
  logic [LEAD_W-1:0] u_lead_r;
  logic [FRAC_W-1:0] u_frac_r;
  logic [LOG_ENTRY_W-1:0] u_log_r;
  logic [LAMBDA_W-1:0] u_lambda_r;
  logic u_zero_r;
  logic [LEAD_W-1:0] q_lead_r;
  logic [FRAC_W-1:0] q_frac_r;
  logic [LOG_ENTRY_W-1:0] q_log_r;
  logic [LAMBDA_W-1:0] q_lambda_r;  // λ(Q_1), the level
  logic q_zero_r;
  logic [SIGMA_W-1:0] quality_r;  // V
  logic quality_valid_r;  // U and Q_1 not zero
  logic [DELTA_W-1:0] quality_diff_r;  // V − V_ref
  logic [SIGMA_W-1:0] quality_bound_r;  // V + QUAL_LIM
  logic [LEVEL_W-1:0] level_diff_r;  // λ(Q_1) − L_ref
  logic quality_over_r;  // V > V_ref + QUAL_LIM
  logic quality_single_r;  // V > V_ref + 2·QUAL_LIM
  logic quality_lower_r;  // V + QUAL_LIM < V_ref
  logic level_moved_r;  // |λ(Q_1) − L_ref| > 64
  logic quality_block;
  logic level_move;
  logic level_take;  // fourth level move in a row
  logic checked;
  logic limit_event;
  logic quality_event;
  logic quality_clear;  // event, drift event, load or acquire entry
  logic [SIGMA_W-1:0] qref_r;  // V_ref
  logic [SIGMA_W-1:0] qref_nxt;
  logic [LAMBDA_W-1:0] lref_r;  // L_ref
  logic [LAMBDA_W-1:0] lref_nxt;
  logic qref_valid_r;
  logic qref_valid_nxt;
  logic over_flag_r;  // the last checked commit was over
  logic over_flag_nxt;
  logic [LEVEL_COUNT_W-1:0] level_count_r;  // level moves in a row
  logic [LEVEL_COUNT_W-1:0] level_count_nxt;
  logic qref_take;
  logic qsnap_take;
  logic [M-1:1][DT_STATE_W-1:0] qsnap_state_r;  // quality snapshot
  logic [M-1:1][TRIM_W-1:0] qsnap_code_r;
  logic stop_qual_r;
  logic stop_qual_nxt;

  // EVENT SET
  // The adders form the zero relative correction with the proposals, and a
  // quality event alone uses them once more for the snapshot's set, which
  // replaces it before the commit.
  always_comb begin
    for (int c = 1; c < M; c++) begin
      base_state[c] = quality_write_r ? qsnap_state_r[c] : i_state[0];
      base_code[c] = quality_write_r ? qsnap_code_r[c] : i_code[0];
      rel[c] = relative(base_state[c], i_code[c], base_code[c]);
    end
  end

  // The bank changes only at a commit, so the set formed here is still the
  // live one when the event writes it.
  always_ff @(posedge i_clk) begin
    if (i_base) begin
      rel_r <= rel;
    end
    if (i_base || quality_write_r) begin
      for (int c = 1; c < M; c++) begin
        event_state_r[c] <= i_trim_en ? base_state[c] : saturate(rel[c]);
        event_code_r[c]  <= i_trim_en ? base_code[c] : i_code[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_stage_r <= 1'b0;
      quality_write_r <= 1'b0;
    end else begin
      flag_stage_r <= i_diff;
      quality_write_r <= flag_stage_r && quality_event && !limit_event;
    end
  end

  // Static skew relative to channel 1
  always_ff @(posedge i_clk) begin
    if (i_diff) begin
      for (int c = 1; c < M; c++) begin
        wide_r[c] <= WIDE_W'($signed(i_state_p[c])) - WIDE_W'($signed(rel_r[c]));
        sat_r[c] <= (i_state_p[c] == {1'b0, {(DT_STATE_W - 1) {1'b1}}})
            || (i_state_p[c] == {1'b1, {(DT_STATE_W - 1) {1'b0}}});
      end
    end
  end

  // Limit test, as sign checks of one add each
  always_comb begin
    logic [WIDE_W:0] limit;
    logic [WIDE_W:0] half;
    logic [WIDE_W:0] high;
    logic [WIDE_W:0] low;
    logic over;
    limit = (WIDE_W + 1)'({i_run_lim, CODE_SHIFT'(0)});
    half = limit >> 1;
    over = 1'b0;
    outside_half = 1'b0;
    for (int c = 1; c < M; c++) begin
      high = limit - {wide_r[c][WIDE_W-1], wide_r[c]};
      low = {wide_r[c][WIDE_W-1], wide_r[c]} + limit;
      over = over || high[WIDE_W] || low[WIDE_W] || sat_r[c];
      high = half - {wide_r[c][WIDE_W-1], wide_r[c]};
      low = {wide_r[c][WIDE_W-1], wide_r[c]} + half;
      outside_half = outside_half || high[WIDE_W] || low[WIDE_W];
    end
    limit_event = i_run_skew && (i_run_lim != '0) && over;
  end

  assign o_event_state = event_state_r;
  assign o_event_code  = event_code_r;

  // OUTPUT QUALITY
  // U and Q_1 hold from the block end until the next window closes, so they
  // are read in place. The pipeline starts with the statistics, well ahead of
  // i_decide, because the quality event must be ready with the limit test.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quality_stage_r <= '0;
      quality_ready_r <= 1'b0;
    end else begin
      quality_stage_r <= {quality_stage_r[QUAL_STAGES-3:0], i_stat_valid};
      if (quality_stage_r[QUAL_STAGES-2]) begin
        quality_ready_r <= 1'b1;
      end else if (i_commit) begin
        quality_ready_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_stat_valid) begin
      u_lead_r <= leading_one(LOG_IN_W'(i_u));
      u_zero_r <= (i_u == '0);
      q_lead_r <= leading_one(LOG_IN_W'(i_q1));
      q_zero_r <= (i_q1 == '0);
    end
    if (quality_stage_r[0]) begin
      u_frac_r <= mantissa(LOG_IN_W'(i_u), u_lead_r);
      q_frac_r <= mantissa(LOG_IN_W'(i_q1), q_lead_r);
    end
    if (quality_stage_r[1]) begin
      u_log_r <= LOG[u_frac_r];
      q_log_r <= LOG[q_frac_r];
    end
    if (quality_stage_r[2]) begin
      u_lambda_r <= LAMBDA_W'({u_lead_r, FRAC_W'(0)}) + LAMBDA_W'(u_log_r);
      q_lambda_r <= LAMBDA_W'({q_lead_r, FRAC_W'(0)}) + LAMBDA_W'(q_log_r);
    end
    if (quality_stage_r[3]) begin
      quality_r <= SIGMA_W'(u_lambda_r) - SIGMA_W'(q_lambda_r);
      quality_valid_r <= !u_zero_r && !q_zero_r;
    end
    if (quality_stage_r[4]) begin
      quality_diff_r  <= DELTA_W'($signed(quality_r)) - DELTA_W'($signed(qref_r));
      quality_bound_r <= quality_r + SIGMA_W'(i_qual_lim);
      level_diff_r    <= LEVEL_W'(q_lambda_r) - LEVEL_W'(lref_r);
    end
  end

  // Every compare as the sign of one add
  always_ff @(posedge i_clk) begin
    if (quality_stage_r[5]) begin
      logic [DELTA_W:0] diff;
      logic [DELTA_W:0] over;
      logic [DELTA_W:0] single;
      logic [DELTA_W:0] under;
      logic [LEVEL_W:0] level;
      logic [LEVEL_W:0] high;
      logic [LEVEL_W:0] low;
      diff = {quality_diff_r[DELTA_W-1], quality_diff_r};
      over = (DELTA_W + 1)'(i_qual_lim) - diff;
      single = (DELTA_W + 1)'({i_qual_lim, 1'b0}) - diff;
      under = diff + (DELTA_W + 1)'(i_qual_lim);
      level = {level_diff_r[LEVEL_W-1], level_diff_r};
      high = (LEVEL_W + 1)'(LEVEL_LIM) - level;
      low = level + (LEVEL_W + 1)'(LEVEL_LIM);
      quality_over_r <= over[DELTA_W];
      quality_single_r <= single[DELTA_W];
      quality_lower_r <= under[DELTA_W];
      level_moved_r <= high[LEVEL_W] || low[LEVEL_W];
    end
  end

  // QUALITY EVENT
  // A block that moved the input level by more than 3 dB is not checked.
  assign quality_block = i_skew_block && i_sig_clean && quality_valid_r;
  assign level_move = quality_block && qref_valid_r && level_moved_r;
  assign level_take = level_move && (level_count_r == LEVEL_LAST);
  assign checked = quality_block && !level_move && qref_valid_r && i_run_skew
      && (i_qual_lim != '0) && !i_jumped;
  assign quality_event = checked && (quality_single_r || (quality_over_r && over_flag_r));
  assign o_runaway = limit_event || quality_event;

  // INPUT SIGNATURE
  // The block's R'ss holds from the block end until the next window closes,
  // so it is read in place, and λ(Q_1) comes from the quality pipeline. The
  // negation of R'ss is split in two halves as in the solver.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sig_stage_r <= '0;
      sig_ready_r <= 1'b0;
    end else begin
      sig_stage_r <= {sig_stage_r[SIG_STAGES-2:0], i_decide};
      if (sig_stage_r[SIG_STAGES-1]) begin
        sig_ready_r <= 1'b1;
      end else if (i_commit) begin
        sig_ready_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_decide) begin
      r_neg_r <= i_rss[ACC_W-1];
      {r_carry_r, r_lo_r} <= (HALF_W + 1)'(i_rss[HALF_W-1:0] ^ {HALF_W{i_rss[ACC_W-1]}})
          + (HALF_W + 1)'(i_rss[ACC_W-1]);
      r_hi_r <= i_rss[ACC_W-1:HALF_W];
    end
    if (sig_stage_r[0]) begin
      r_mag_r <= {(r_hi_r ^ {(ACC_W - HALF_W) {r_neg_r}}) + (ACC_W - HALF_W)'(r_carry_r), r_lo_r};
    end
    if (sig_stage_r[1]) begin
      r_lead_r <= leading_one(LOG_IN_W'(r_mag_r));
      r_zero_r <= (r_mag_r == '0);
    end
    if (sig_stage_r[2]) begin
      r_frac_r <= mantissa(LOG_IN_W'(r_mag_r), r_lead_r);
    end
    if (sig_stage_r[3]) begin
      r_log_r <= LOG[r_frac_r];
    end
    if (sig_stage_r[4]) begin
      sigma_r <= SIGMA_W'(r_lambda) - SIGMA_W'(q_lambda_r);
      sigma_valid_r <= !r_zero_r && !q_zero_r;
    end
    if (sig_stage_r[5]) begin
      delta_r <= DELTA_W'($signed(sigma_r)) - DELTA_W'($signed(ref_r));
    end
  end

  assign r_lambda = LAMBDA_W'({r_lead_r, FRAC_W'(0)}) + LAMBDA_W'(r_log_r);

  // |delta| > STOP_SIG as two sign checks
  always_ff @(posedge i_clk) begin
    if (sig_stage_r[6]) begin
      logic [DELTA_W:0] high;
      logic [DELTA_W:0] low;
      high = (DELTA_W + 1)'(i_stop_sig) - {delta_r[DELTA_W-1], delta_r};
      low  = {delta_r[DELTA_W-1], delta_r} + (DELTA_W + 1)'(i_stop_sig);
      changed_r <= high[DELTA_W] || low[DELTA_W];
    end
  end

  // STOP COUNTER
  // A cap lowered below the exponent applies to the next stop at once.
  assign exp_used = (exp_r > i_stop_cap) ? i_stop_cap : exp_r;
  assign stop_length = STOP_CNT_W'(i_stop_hold) << exp_used;
  assign clean_inc = (clean_r == CLEAN_MAX) ? CLEAN_MAX : clean_r + CLEAN_W'(1);

  // Only a commit with no code moving counts as clean, so a code walk keeps
  // the back-off. A loop that settles past half the limit counts while the
  // quality check passes it.
  assign clean_commit = !i_moved && (!outside_half || (checked && !quality_over_r));

  assign stopped = i_est && o_stop;
  assign sig_commit = stopped && i_sig_clean && sigma_valid_r;
  assign count_low = (count_r[STOP_CNT_W-1:1] == '0);

  assign sig_off = (i_stop_sig == '0) || (i_run_lim == '0);

  assign quality_clear = i_event || i_drift || i_load || i_acq_entry;

  // A stopped loop cannot run away, so an event never meets a running stop.
  always_comb begin
    count_nxt = count_r;
    exp_nxt = exp_r;
    clean_nxt = clean_r;
    wait_nxt = wait_r;
    ref_nxt = ref_r;
    ref_valid_nxt = ref_valid_r;
    changes_nxt = changes_r;
    first_nxt = first_r;
    qref_nxt = qref_r;
    lref_nxt = lref_r;
    qref_valid_nxt = qref_valid_r;
    over_flag_nxt = over_flag_r;
    level_count_nxt = level_count_r;
    qref_take = 1'b0;
    qsnap_take = 1'b0;
    stop_qual_nxt = stop_qual_r;
    release_now = 1'b0;
    if (i_commit) begin
      if (i_est && count_r != '0) begin
        count_nxt = count_r - STOP_CNT_W'(1);
      end

      // Reference from the first stopped commit only, then one that follows
      // every step up to STOP_SIG
      if (stopped && first_r) begin
        ref_valid_nxt = sig_commit;
        changes_nxt   = '0;
        if (sig_commit) begin
          ref_nxt = sigma_r;
        end
      end else if (sig_commit && ref_valid_r && changed_r) begin
        if (changes_r != CHANGES_END) begin
          changes_nxt = changes_r + CHANGES_W'(1);
        end
      end else if (sig_commit && ref_valid_r) begin
        changes_nxt = '0;
        ref_nxt = sigma_r;
      end
      if (i_est) begin
        first_nxt = 1'b0;
      end

      // The wait ends at a zero counter once the stop has no reference, has
      // seen four changes in a row, or is no longer enabled. It reads the
      // reference after this commit's update, so it is formed in this block.
      release_now = count_low && (!ref_valid_nxt || changes_nxt == CHANGES_END || sig_off);
      if (stopped && release_now) begin
        wait_nxt = 1'b0;
      end

      // Quality reference. A level move only counts, and the fourth in a row
      // takes the reference. Otherwise the reference is taken when clear or
      // while the loop is stopped, and lowered at a checked commit. The
      // clears come last, below.
      if (level_move) begin
        level_count_nxt = level_count_r + LEVEL_COUNT_W'(1);
        qref_take = level_take;
      end else if (quality_block) begin
        level_count_nxt = '0;
        if (!i_event && (!qref_valid_r || o_stop)) begin
          qref_take = 1'b1;
        end else if (!i_event && checked) begin
          over_flag_nxt = quality_over_r;
          if (quality_lower_r) begin
            qref_nxt   = quality_bound_r;
            qsnap_take = 1'b1;
          end
        end
      end
      if (qref_take) begin
        qref_nxt = quality_r;
        lref_nxt = q_lambda_r;
        qref_valid_nxt = 1'b1;
        over_flag_nxt = 1'b0;
        level_count_nxt = '0;
        qsnap_take = 1'b1;
      end

      if (i_event) begin
        count_nxt = stop_length;
        if (i_stop_hold != '0) begin
          exp_nxt = (exp_used >= i_stop_cap) ? i_stop_cap : exp_used + STOP_CAP_W'(1);
        end
        clean_nxt = '0;
        wait_nxt = limit_event && (i_stop_sig != '0) && (stop_length != '0);
        ref_nxt = '0;
        ref_valid_nxt = 1'b0;
        changes_nxt = '0;
        first_nxt = 1'b1;
        stop_qual_nxt = !limit_event;
      end else if (i_adapted && !clean_commit) begin
        clean_nxt = '0;
        if (i_stop_clean == '0) begin
          exp_nxt = '0;
        end
      end else if (i_adapted) begin
        clean_nxt = clean_inc;
        if (clean_inc >= i_stop_clean) begin
          exp_nxt = '0;
        end
      end

      // An acquire entry clears after its own event.
      if (i_load || i_acq_entry) begin
        count_nxt = '0;
        exp_nxt = '0;
        clean_nxt = '0;
        wait_nxt = 1'b0;
        ref_nxt = '0;
        ref_valid_nxt = 1'b0;
        changes_nxt = '0;
        first_nxt = 1'b0;
      end

      if (quality_clear) begin
        qref_nxt = '0;
        lref_nxt = '0;
        qref_valid_nxt = 1'b0;
        over_flag_nxt = 1'b0;
        level_count_nxt = '0;
      end
    end
  end

  // QUALITY SNAPSHOT
  // The bank before the commit holds the set that the block was measured
  // with.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qsnap_state_r <= '0;
      qsnap_code_r  <= '0;
    end else if (i_commit && qsnap_take) begin
      qsnap_state_r <= i_state[M-1:1];
      qsnap_code_r  <= i_code[M-1:1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      exp_r <= '0;
      clean_r <= '0;
      wait_r <= 1'b0;
      ref_r <= '0;
      ref_valid_r <= 1'b0;
      changes_r <= '0;
      first_r <= 1'b0;
      qref_r <= '0;
      lref_r <= '0;
      qref_valid_r <= 1'b0;
      over_flag_r <= 1'b0;
      level_count_r <= '0;
      stop_qual_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      exp_r <= exp_nxt;
      clean_r <= clean_nxt;
      wait_r <= wait_nxt;
      ref_r <= ref_nxt;
      ref_valid_r <= ref_valid_nxt;
      changes_r <= changes_nxt;
      first_r <= first_nxt;
      qref_r <= qref_nxt;
      lref_r <= lref_nxt;
      qref_valid_r <= qref_valid_nxt;
      over_flag_r <= over_flag_nxt;
      level_count_r <= level_count_nxt;
      stop_qual_r <= stop_qual_nxt;
    end
  end

  assign o_stop = (count_r != '0) || wait_r;
  assign o_stop_count = count_r;
  assign o_stop_exp = exp_r;
  assign o_stop_wait = wait_r;
  assign o_stop_qual = stop_qual_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (TRIM_W + 2 > UPPER_W || STOP_CNT_W < BLOCKS_W + (1 << STOP_CAP_W) - 1) begin : g_width_check
    $error("mth_guard_stop: the code difference or the stop length does not fit");
  end

  if (SIGMA_W <= STOP_SIG_W || SIG_STAGES >= COMMIT_CYCLE - 2 - DECIDE_CYCLE) begin : g_sig_check
    $error("mth_guard_stop: the signature does not fit or is late for the commit");
  end

  // V + 2·QUAL_LIM must fit the reference, λ being at most 64·LOG_IN_W.
  if ((LOG_IN_W << FRAC_W) + (2 << QUAL_LIM_W) > (1 << (SIGMA_W - 1))) begin : g_quality_check
    $error("mth_guard_stop: the quality reference does not fit");
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Event and stop
  a_event_alone :
  assert property (i_commit && i_event |-> !i_load && !o_stop);

  a_event_adapts_nothing :
  assert property (i_commit && i_event |-> !i_adapted);

  a_clean_at_commit :
  assert property (!i_commit |=> $stable(clean_r));

  a_stop_length :
  assert property (i_commit && i_event && !i_acq_entry |=> count_r == $past(stop_length));

  a_exp_capped :
  assert property (i_commit && i_event && !i_acq_entry && i_stop_hold != '0 |=> exp_r <= $past(
      i_stop_cap
  ));

  a_walk_not_clean :
  assert property (i_commit && i_adapted && i_moved |=> clean_r == '0);

  // Release
  a_sig_ready :
  assert property (i_commit |-> sig_ready_r && sig_stage_r == '0 && !i_decide);

  a_sig_after_quality :
  assert property (sig_stage_r[4] && i_est |-> quality_ready_r);

  a_release_at_commit :
  assert property (!i_commit |=> $stable(
      count_r
  ) && $stable(
      wait_r
  ) && $stable(
      ref_r
  ) && $stable(
      ref_valid_r
  ) && $stable(
      changes_r
  ));

  a_wait_needs_sig :
  assert property (!wait_r && i_stop_sig == '0 |=> !wait_r);

  a_wait_only_at_event :
  assert property (!wait_r ##1 wait_r |-> $past(
      i_commit && i_event && limit_event && !i_load && !i_acq_entry
  ));

  a_no_end_while_counting :
  assert property (wait_r ##1 !wait_r |-> count_r == '0);

  a_end_needs_release :
  assert property (i_commit && wait_r && i_stop_sig != '0 && i_run_lim != '0 && !i_load
      && !i_acq_entry |=> wait_r || !ref_valid_r || changes_r == CHANGES_END);

  a_changes_capped :
  assert property (changes_r <= CHANGES_END);

  a_changes_need_ref :
  assert property (changes_r != '0 |-> ref_valid_r);

  a_ref_at_first_commit :
  assert property (i_commit && !ref_valid_r && !(stopped && first_r && sig_commit) |=> !ref_valid_r);

  a_ref_kept_on_change :
  assert property (i_commit && sig_commit && ref_valid_r && !first_r && changed_r && !i_event
      && !i_load && !i_acq_entry |=> $stable(
      ref_r
  ) && ref_valid_r);

  // Quality check
  // The pipeline ends before the runaway flag is read, and its compares read
  // the references that the commit uses. The limit is checked only in the
  // block after an estimation block. In off the loop fields follow every
  // COMMIT, while the result of the block before off, which is never
  // committed, can still be in the pipeline.
  int quality_value;
  int qref_value;
  int limit_value;
  int level_value;
  int lref_value;

  assign quality_value = int'($signed(quality_r));
  assign qref_value = int'($signed(qref_r));
  assign limit_value = int'(i_qual_lim);
  assign level_value = int'(q_lambda_r);
  assign lref_value = int'(lref_r);

  a_quality_ready :
  assert property (i_diff && i_est |=> quality_ready_r && quality_stage_r == '0);

  a_quality_inputs_held :
  assert property (quality_stage_r[0] |-> $stable(i_q1) && $stable(i_u));

  a_quality_limit_held :
  assert property ((quality_stage_r != '0 || quality_ready_r) && i_est |-> $stable(i_qual_lim));

  a_quality_compares :
  assert property (quality_ready_r && i_est
      |-> quality_over_r == (quality_value > qref_value + limit_value)
      && quality_single_r == (quality_value > qref_value + 2 * limit_value)
      && quality_lower_r == (quality_value + limit_value < qref_value)
      && level_moved_r == (level_value > lref_value + 64 || level_value < lref_value - 64));

  a_quality_block_est :
  assert property (i_commit && quality_block |-> i_est);

  a_quality_at_commit :
  assert property (!i_commit |=> $stable(
      qref_r
  ) && $stable(
      lref_r
  ) && $stable(
      qref_valid_r
  ) && $stable(
      over_flag_r
  ) && $stable(
      level_count_r
  ) && $stable(
      stop_qual_r
  ));

  a_cleared_reference_zero :
  assert property (!qref_valid_r |-> qref_r == '0 && lref_r == '0 && !over_flag_r
      && level_count_r == '0);

  a_unchecked_no_event :
  assert property (!qref_valid_r || i_qual_lim == '0 || i_jumped || level_move |-> !quality_event);

  a_quality_event_checked :
  assert property (quality_ready_r && quality_event |-> i_run_skew && i_skew_block && i_sig_clean
      && !u_zero_r && !q_zero_r && qref_valid_r && !level_moved_r && i_qual_lim != '0 && !i_jumped);

  a_single_event :
  assert property (quality_ready_r && checked && quality_single_r |-> o_runaway);

  a_second_over_event :
  assert property (quality_ready_r && checked && quality_over_r && over_flag_r |-> o_runaway);

  a_event_needs_over :
  assert property (quality_ready_r && quality_event |-> quality_over_r);

  a_event_held_to_commit :
  assert property (i_commit && i_event |-> o_runaway);

  a_reference_cleared :
  assert property (i_commit && quality_clear |=> !qref_valid_r);

  // Level moves count, and the fourth in a row takes the reference.
  a_level_counts :
  assert property (i_commit && level_move && !level_take && !quality_clear |=> qref_valid_r
      && level_count_r == $past(
      level_count_r
  ) + LEVEL_COUNT_W'(1) && $stable(
      qref_r
  ) && $stable(
      lref_r
  ) && $stable(
      over_flag_r
  ) && $stable(
      qsnap_state_r
  ) && $stable(
      qsnap_code_r
  ));

  a_level_fourth_takes :
  assert property (i_commit && level_move && level_count_r == LEVEL_COUNT_W'(LEVEL_MOVES - 1)
      && !quality_clear |=> qref_valid_r && qref_r == $past(
      quality_r
  ) && lref_r == $past(
      q_lambda_r
  ) && !over_flag_r && level_count_r == '0);

  a_level_count_cleared :
  assert property (i_commit && quality_block && !level_move |=> level_count_r == '0);

  a_reference_follows_stop :
  assert property (i_commit && o_stop && quality_block && !level_move && !quality_clear
      |=> qref_valid_r && qref_r == $past(
      quality_r
  ) && lref_r == $past(
      q_lambda_r
  ) && !over_flag_r);

  a_reference_only_lowered :
  assert property (i_commit && qref_valid_r && !o_stop && !level_take && !quality_clear
      |=> qref_valid_r && qref_value <= $past(
      qref_value
  ) && $stable(
      lref_r
  ));

  // The over flag moves at a checked commit or when the reference is taken.
  a_over_flag_kept :
  assert property (i_commit && !checked && !level_take && !quality_clear
      && !(quality_block && !level_move && (!qref_valid_r || o_stop)) |=> $stable(
      over_flag_r
  ));

  a_over_flag_takes_over :
  assert property (i_commit && checked && !quality_clear |=> over_flag_r == $past(quality_over_r));

  a_over_flag_needs_ref :
  assert property (over_flag_r |-> qref_valid_r);

  a_other_blocks_keep :
  assert property (i_commit && !quality_block && !quality_clear |=> $stable(
      qref_r
  ) && $stable(
      lref_r
  ) && $stable(
      qref_valid_r
  ) && $stable(
      over_flag_r
  ) && $stable(
      level_count_r
  ) && $stable(
      qsnap_state_r
  ) && $stable(
      qsnap_code_r
  ));

  // The snapshot is the set before the commit, and it moves only when the
  // reference is taken or lowered.
  a_qsnap_taken :
  assert property (i_commit && qsnap_take |=> qsnap_state_r == $past(
      i_state[M-1:1]
  ) && qsnap_code_r == $past(
      i_code[M-1:1]
  ));

  a_qsnap_kept :
  assert property (!(i_commit && qsnap_take) |=> $stable(qsnap_state_r) && $stable(qsnap_code_r));

  a_qsnap_with_reference :
  assert property (i_commit && qsnap_take && !quality_clear |=> qref_valid_r && ((qref_r == $past(
      quality_r
  ) && lref_r == $past(
      q_lambda_r
  )) || qref_value < $past(
      qref_value
  )));

  a_qsnap_at_take :
  assert property (i_commit && !quality_clear && (qref_take || (checked && quality_lower_r))
      |-> qsnap_take);

  // Event sets
  localparam int unsigned TARGET_W = DT_STATE_W + TRIM_W + 2;
  localparam logic signed [TARGET_W-1:0] TARGET_MAX = TARGET_W'((1 << (DT_STATE_W - 1)) - 1);
  localparam logic signed [TARGET_W-1:0] TARGET_MIN = -TARGET_W'(1 << (DT_STATE_W - 1));

  // Channels 2 to M at the base set, moved by the code difference when the
  // codes are kept
  function automatic logic set_from(
      input logic [M-1:1][DT_STATE_W-1:0] state, input logic [M-1:1][TRIM_W-1:0] code,
      input logic [M-1:1][DT_STATE_W-1:0] from_state, input logic [M-1:1][TRIM_W-1:0] from_code,
      input logic [M-1:0][TRIM_W-1:0] live_code, input logic trim_en);
    logic signed [TARGET_W-1:0] target;
    set_from = 1'b1;
    for (int c = 1; c < M; c++) begin
      target = TARGET_W'($signed(from_state[c])) +
          ((TARGET_W'($signed(live_code[c])) - TARGET_W'($signed(from_code[c]))) <<< CODE_SHIFT);
      target = (target > TARGET_MAX) ? TARGET_MAX : (target < TARGET_MIN) ? TARGET_MIN : target;
      if (trim_en) begin
        set_from = set_from && (state[c] == from_state[c]) && (code[c] == from_code[c]);
      end else begin
        set_from = set_from && (state[c] == DT_STATE_W'(target)) && (code[c] == live_code[c]);
      end
    end
  endfunction

  a_limit_event_set :
  assert property (i_commit && i_event && limit_event |-> set_from(
      o_event_state, o_event_code, {(M - 1) {i_state[0]}}, {(M - 1) {i_code[0]}}, i_code, i_trim_en
  ));

  a_quality_event_set :
  assert property (i_commit && i_event && !limit_event |-> set_from(
      o_event_state, o_event_code, qsnap_state_r, qsnap_code_r, i_code, i_trim_en
  ));

  a_quality_write_once :
  assert property (quality_write_r |-> $past(flag_stage_r) && !i_base && !i_commit);

  // Stop after a quality event
  a_no_wait_after_quality :
  assert property (i_commit && i_event && !limit_event |=> !wait_r);

  a_checked_commit_clean :
  assert property (i_commit && i_adapted && !i_moved && checked && !quality_over_r && !i_load
      && !i_acq_entry |=> clean_r != '0);

  a_stop_qual_at_event :
  assert property (!(i_commit && i_event) |=> $stable(stop_qual_r));

  a_stop_qual_cause :
  assert property (i_commit && i_event |=> stop_qual_r == !$past(limit_event));

  // Cover points
  c_quality_event :
  cover property (i_commit && i_event && !limit_event);

  c_quality_event_trim_off :
  cover property (i_commit && i_event && !limit_event && !i_trim_en);

  c_quality_single :
  cover property (i_commit && i_event && !limit_event && quality_single_r && !over_flag_r);

  c_quality_second_over :
  cover property (i_commit && i_event && !limit_event && !quality_single_r && over_flag_r);

  c_quality_with_limit :
  cover property (i_commit && i_event && limit_event && quality_event);

  c_over_flag_set :
  cover property (i_commit && checked && quality_over_r && !over_flag_r && !i_event);

  c_over_flag_cleared :
  cover property (i_commit && checked && !quality_over_r && over_flag_r);

  c_over_flag_kept :
  cover property (i_commit && over_flag_r && quality_block && !checked && !level_move && !o_stop
      && !quality_clear);

  c_over_flag_kept_level :
  cover property (i_commit && over_flag_r && level_move && !level_take && !quality_clear);

  c_quality_lowered :
  cover property (i_commit && checked && quality_lower_r && !i_event);

  c_level_counted :
  cover property (i_commit && level_move && !level_take && level_count_r != '0 && !quality_clear);

  c_level_take :
  cover property (i_commit && level_take && i_run_skew && !quality_clear);

  c_level_count_cleared :
  cover property (i_commit && quality_block && !level_move && level_count_r != '0);

  c_level_kept :
  cover property (i_commit && checked && level_diff_r != '0 && !i_event);

  c_quality_after_jump :
  cover property (i_commit && quality_block && !level_move && i_run_skew && qref_valid_r
      && i_qual_lim != '0 && i_jumped && quality_over_r);

  c_quality_follows_stop :
  cover property (i_commit && o_stop && quality_block && qref_valid_r && quality_r != qref_r);

  c_clean_by_quality :
  cover property (i_commit && i_adapted && !i_moved && outside_half && checked && !quality_over_r);

  c_drift_clears :
  cover property (i_commit && i_drift && qref_valid_r);

  c_release_on_change :
  cover property (i_commit && stopped && wait_r && count_low && changes_nxt == CHANGES_END);

  c_reference_follows :
  cover property (i_commit && sig_commit && ref_valid_r && !first_r && !changed_r
      && sigma_r != ref_r);
`endif

endmodule
