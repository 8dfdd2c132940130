// Runaway check of each channel's whole skew correction against channel 1, and the stop it starts.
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
    input  logic                                  i_base,         // proposals formed this cycle
    input  logic                                  i_diff,         // proposals registered
    input  logic                                  i_run_skew,
    input  logic                                  i_trim_en,
    input  logic [ RUN_LIM_W-1:0]                 i_run_lim,      // trim LSBs, 0 off
    input  logic [         M-1:0][DT_STATE_W-1:0] i_state_p,
    input  logic [DT_STATE_W-1:0]                 i_state_ref,    // channel 1
    input  logic [         M-1:0][    TRIM_W-1:0] i_code,
    output logic                                  o_runaway,      // valid in the cycle after i_diff
    output logic [         M-1:1][DT_STATE_W-1:0] o_event_state,
    output logic [         M-1:1][    TRIM_W-1:0] o_event_code,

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
    output logic                  o_stop_wait
);

  localparam int unsigned CODE_SHIFT = $clog2(TRIM_STATE_LSB);
  localparam int unsigned UPPER_W = DT_STATE_W - CODE_SHIFT + 1;  // upper state bits and a carry
  localparam int unsigned REL_W = DT_STATE_W + 1;
  localparam int unsigned WIDE_W = DT_STATE_W + 2;
  localparam int unsigned CLEAN_W = 8;
  localparam logic [CLEAN_W-1:0] CLEAN_MAX = '1;
  localparam int unsigned LOG_IN_W = (ACC_W > STAT_SQ_W) ? ACC_W : STAT_SQ_W;
  localparam int unsigned HALF_W = ACC_W / 2;
  localparam int unsigned LEAD_W = $clog2(LOG_IN_W);
  localparam int unsigned FRAC_W = $clog2(LOG_ENTRIES);
  localparam int unsigned LAMBDA_W = $clog2((LOG_IN_W << FRAC_W) + 1);  // λ = 64·e + LOG[f]
  localparam int unsigned SIGMA_W = LAMBDA_W + 1;
  localparam int unsigned DELTA_W = SIGMA_W + 1;
  localparam int unsigned SIG_STAGES = 7;  // cycles after i_decide up to the change flag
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
  logic [M-1:1][REL_W-1:0] rel;
  logic [M-1:1][REL_W-1:0] rel_r;
  logic [M-1:1][WIDE_W-1:0] wide_r;
  logic [M-1:1][DT_STATE_W-1:0] event_state_r;
  logic [M-1:1][TRIM_W-1:0] event_code_r;
  logic [M-1:1] sat_r;  // proposed state at its saturation
  logic outside_half;  // some channel past half the limit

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
  logic [LEAD_W-1:0] q_lead_r;
  logic [FRAC_W-1:0] q_frac_r;
  logic [LOG_ENTRY_W-1:0] q_log_r;
  logic [LAMBDA_W-1:0] q_lambda_r;
  logic q_zero_r;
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

  // ZERO RELATIVE CORRECTION
  always_comb begin
    for (int c = 1; c < M; c++) begin
      rel[c] = relative(i_state_ref, i_code[c], i_code[0]);
    end
  end

  // The bank changes only at a commit, so the set formed with the
  // proposals is still the live one when the event writes it.
  always_ff @(posedge i_clk) begin
    if (i_base) begin
      for (int c = 1; c < M; c++) begin
        rel_r[c] <= rel[c];
        event_state_r[c] <= i_trim_en ? i_state_ref : saturate(rel[c]);
        event_code_r[c] <= i_trim_en ? i_code[0] : i_code[c];
      end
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
    o_runaway = i_run_skew && (i_run_lim != '0) && over;
  end

  assign o_event_state = event_state_r;
  assign o_event_code  = event_code_r;

  // INPUT SIGNATURE
  // The block's R'ss and Q_1 hold from the block end until the next window
  // closes, so they are read in place. The negation of R'ss is split in two
  // halves as in the solver.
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
      q_lead_r <= leading_one(LOG_IN_W'(i_q1));
      q_zero_r <= (i_q1 == '0);
    end
    if (sig_stage_r[0]) begin
      r_mag_r  <= {(r_hi_r ^ {(ACC_W - HALF_W) {r_neg_r}}) + (ACC_W - HALF_W)'(r_carry_r), r_lo_r};
      q_frac_r <= mantissa(LOG_IN_W'(i_q1), q_lead_r);
    end
    if (sig_stage_r[1]) begin
      r_lead_r <= leading_one(LOG_IN_W'(r_mag_r));
      r_zero_r <= (r_mag_r == '0);
      q_log_r  <= LOG[q_frac_r];
    end
    if (sig_stage_r[2]) begin
      r_frac_r   <= mantissa(LOG_IN_W'(r_mag_r), r_lead_r);
      q_lambda_r <= LAMBDA_W'({q_lead_r, FRAC_W'(0)}) + LAMBDA_W'(q_log_r);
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

  // Only a commit well inside the limit with no code moving counts as clean,
  // so a code walk or a slow run past half the limit keeps the back-off.
  assign clean_commit = !i_moved && !outside_half;

  assign stopped = i_est && o_stop;
  assign sig_commit = stopped && i_sig_clean && sigma_valid_r;
  assign count_low = (count_r[STOP_CNT_W-1:1] == '0);

  assign sig_off = (i_stop_sig == '0) || (i_run_lim == '0);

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

      if (i_event) begin
        count_nxt = stop_length;
        if (i_stop_hold != '0) begin
          exp_nxt = (exp_used >= i_stop_cap) ? i_stop_cap : exp_used + STOP_CAP_W'(1);
        end
        clean_nxt = '0;
        wait_nxt = (i_stop_sig != '0) && (stop_length != '0);
        ref_nxt = '0;
        ref_valid_nxt = 1'b0;
        changes_nxt = '0;
        first_nxt = 1'b1;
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
    end else begin
      count_r <= count_nxt;
      exp_r <= exp_nxt;
      clean_r <= clean_nxt;
      wait_r <= wait_nxt;
      ref_r <= ref_nxt;
      ref_valid_r <= ref_valid_nxt;
      changes_r <= changes_nxt;
      first_r <= first_nxt;
    end
  end

  assign o_stop = (count_r != '0) || wait_r;
  assign o_stop_count = count_r;
  assign o_stop_exp = exp_r;
  assign o_stop_wait = wait_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (TRIM_W + 2 > UPPER_W || STOP_CNT_W < BLOCKS_W + (1 << STOP_CAP_W) - 1) begin : g_width_check
    $error("mth_guard_stop: the code difference or the stop length does not fit");
  end

  if (SIGMA_W <= STOP_SIG_W || SIG_STAGES >= COMMIT_CYCLE - 2 - DECIDE_CYCLE) begin : g_sig_check
    $error("mth_guard_stop: the signature does not fit or is late for the commit");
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

  a_sig_inputs_held :
  assert property (sig_stage_r[0] |-> $stable(i_q1));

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
  assert property (!wait_r ##1 wait_r |-> $past(i_commit && i_event && !i_load && !i_acq_entry));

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

  // Cover points
  c_release_on_change :
  cover property (i_commit && stopped && wait_r && count_low && changes_nxt == CHANGES_END);

  c_reference_follows :
  cover property (i_commit && sig_commit && ref_valid_r && !first_r && !changed_r
      && sigma_r != ref_r);
`endif

endmodule
