// Trim code moves of channels 2 to M, decided between the proposals and the commit.
module mth_trim
  import mth_pkg::*;
#(
    parameter int unsigned M = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // BLOCK EVENTS
    input logic i_commit,
    input logic i_prop_valid,

    // PROPOSALS
    input logic     [M-1:0][DT_STATE_W-1:0] i_prop_state,
    input logic     [M-1:0][    TRIM_W-1:0] i_code,
    input logic                             i_skew_adapt,
    input logic                             i_rollback,
    input logic                             i_load,
    input mth_cfg_t                         i_prev_cfg,

    // APPLIED MOVES
    output logic                     o_move_valid,
    output logic [M-1:0][MOVE_W-1:0] o_move,
    output logic [M-1:0]             o_end_stop,
    output logic [M-1:0]             o_reverse,

    // ACQUIRE STATE
    output logic o_jumped  // some channel's JSIGN is not zero
);

  // WIDTHS
  localparam int unsigned JUMP_SHIFT = $clog2(TRIM_DT_LSB);
  localparam int unsigned JUMP_W = DT_W - JUMP_SHIFT + 1;  // -trunc(dt / 1024) reaches +128
  localparam int unsigned SUM_W = JUMP_W + 1;
  localparam int unsigned THR_CMP_W = DT_W + 1;
  localparam int unsigned SIZE_W = MOVE_W - 1;  // an applied move is at most 127 codes
  localparam int unsigned HALF_W = SIZE_W - 1;
  localparam int unsigned BOUND_W = JUMP_W + 1;
  localparam int unsigned LATENCY = 4;  // i_prop_valid edge to o_move_valid

  localparam logic [BLOCKS_W-1:0] BLOCKS_MAX = '1;
  localparam logic [MOVE_W-1:0] MOVE_CODE_MAX = MOVE_W'(TRIM_CODE_MAX);
  localparam logic [MOVE_W-1:0] MOVE_CODE_MIN = MOVE_W'(TRIM_CODE_MIN);
  localparam logic [JUMP_W-1:0] STEP_UP = JUMP_W'(1);
  localparam logic [JUMP_W-1:0] STEP_DOWN = '1;

  // CHANNEL STATE
  // Entry c is channel c+1. Channel 1 has no state and never moves.
  logic [M-1:1][BLOCKS_W-1:0] wait_r;  // adapting skew-phase commits since any jump
  logic [M-1:1] jump_made_r;  // a jump was made in this skew phase
  logic [M-1:1] jump_down_r;  // that jump lowered the code
  logic [M-1:1][SIZE_W-1:0] last_jump_r;  // size of that jump
  logic [M-1:1] bisect_r;  // the skew is bracketed
  logic [M-1:1][SIZE_W-1:0] width_r;  // width of the bracket, valid with bisect_r
  logic [M-1:1][BLOCKS_W-1:0] count_r;  // consecutive blocks past the threshold
  logic [M-1:1] negative_r;  // sign of the counted dt_p
  logic [M-1:1] last_valid_r;  // a track move is remembered
  logic [M-1:1] last_down_r;  // direction of that move
  logic [M-1:1][BLOCKS_W-1:0] since_r;  // adapting track blocks since that move
  logic [M-1:1] reversed_r;  // that move was a reverse move

  // BLOCK DECISIONS
  logic acquire_block;
  logic skew_phase_block;
  logic track_block;
  logic replaced;
  logic adapting;
  logic start;
  logic prop_valid_q_r;

  // ROUND STAGE
  logic round_valid_r;
  logic jump_en_r;  // acquire jump allowed
  logic acquire_run_r;  // an adapting skew-phase block, so the waits count
  logic acquire_clear_r;  // acquire state clears at this commit
  logic clear_r;  // a load or a drift event replaces this commit
  logic count_en_r;  // track counting allowed
  logic track_adapt_r;  // an adapting track block, so hold-off counts
  logic idle_r;  // no track field changes at this commit
  logic forget_r;  // last track moves are forgotten
  logic fresh_r;  // first commit of a track entry
  logic [M-1:1][DT_W-1:0] dt_r;
  logic [M-1:1][DT_W-1:0] dt_round;

  // THRESHOLD STAGE
  logic threshold_valid_r;
  logic [M-1:1] above_r;
  logic [M-1:1] dt_negative_r;
  logic [M-1:1][JUMP_W-1:0] jump_r;
  logic [M-1:1] above;
  logic [M-1:1] negative;
  logic [M-1:1][JUMP_W-1:0] jump;

  // DECIDE STAGE
  logic decide_valid_r;
  logic [BLOCKS_W-1:0] count_target;
  logic holdoff_forever;
  logic [M-1:1][JUMP_W-1:0] step_r;
  logic [M-1:1][JUMP_W-1:0] step;
  logic [M-1:1] reverse_r;
  logic [M-1:1] reverse;
  logic [M-1:1] bisect_pending_r;
  logic [M-1:1] bisect_pending;
  logic [M-1:1][SIZE_W-1:0] width_pending_r;
  logic [M-1:1][SIZE_W-1:0] width_pending;
  logic [M-1:1][BLOCKS_W-1:0] count_pending_r;
  logic [M-1:1][BLOCKS_W-1:0] count_pending;
  logic [M-1:1] negative_pending_r;
  logic [M-1:1] negative_pending;
  logic [M-1:1] last_valid_pending_r;
  logic [M-1:1] last_valid_pending;
  logic [M-1:1] last_down_pending_r;
  logic [M-1:1] last_down_pending;
  logic [M-1:1][BLOCKS_W-1:0] since_pending_r;
  logic [M-1:1][BLOCKS_W-1:0] since_pending;
  logic [M-1:1] reversed_pending_r;
  logic [M-1:1] reversed_pending;

  // END STOP STAGE
  logic move_valid_r;
  logic ready_r;  // a decision waits for the commit
  logic [M-1:1][MOVE_W-1:0] move_r;
  logic [M-1:1][MOVE_W-1:0] move;
  logic [M-1:1] end_stop_r;
  logic [M-1:1] end_stop;
  logic [M-1:1] reverse_out_r;
  logic [M-1:1][MOVE_W-1:0] jump_size;
  logic [M-1:1] jumped;
  logic any_jump;

  // Channel 1 never moves, and most block fields belong to other units.
  logic unused_inputs;
  assign unused_inputs = ^{i_prop_state[0], i_code[0], i_prev_cfg};

  function automatic logic [BLOCKS_W-1:0] count_up(input logic [BLOCKS_W-1:0] value);
    count_up = (value == BLOCKS_MAX) ? value : value + BLOCKS_W'(1);
  endfunction

  function automatic logic [MOVE_W-1:0] size_of(input logic [MOVE_W-1:0] value);
    size_of = value[MOVE_W-1] ? -value : value;
  endfunction

  // BLOCK CLASS
  assign acquire_block = i_prev_cfg.mode == MODE_ACQUIRE;
  assign skew_phase_block = acquire_block && (i_prev_cfg.phase == PHASE_SKEW);
  assign track_block = i_prev_cfg.mode == MODE_TRACK;
  assign replaced = i_load || i_rollback;
  assign adapting = i_skew_adapt && !replaced;

  // The proposals are held until the commit, so only their first cycle starts
  // a decision.
  assign start = i_prop_valid && !prop_valid_q_r;

  // ROUND
  always_comb begin
    for (int c = 1; c < M; c++) begin
      logic [DT_W:0] scaled;
      scaled = {i_prop_state[c][DT_STATE_W-1], i_prop_state[c][DT_STATE_W-1:DT_STATE_FRAC]}
          + (DT_W + 1)'(i_prop_state[c][DT_STATE_FRAC-1]);
      if (scaled[DT_W] != scaled[DT_W-1]) begin
        dt_round[c] = {scaled[DT_W], {(DT_W - 1) {~scaled[DT_W]}}};
      end else begin
        dt_round[c] = scaled[DT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prop_valid_q_r <= 1'b0;
      round_valid_r <= 1'b0;
      jump_en_r <= 1'b0;
      acquire_run_r <= 1'b0;
      acquire_clear_r <= 1'b0;
      clear_r <= 1'b0;
      count_en_r <= 1'b0;
      track_adapt_r <= 1'b0;
      idle_r <= 1'b0;
      forget_r <= 1'b0;
      fresh_r <= 1'b0;
    end else begin
      prop_valid_q_r <= i_prop_valid;
      round_valid_r  <= start;
      if (start) begin
        jump_en_r <= skew_phase_block && adapting && i_prev_cfg.loop.trim_en;
        acquire_run_r <= skew_phase_block && adapting;
        acquire_clear_r <= !skew_phase_block || replaced;
        clear_r <= replaced;
        count_en_r <= track_block && i_prev_cfg.est && adapting && i_prev_cfg.loop.trim_en;
        track_adapt_r <= track_block && i_prev_cfg.est && adapting;
        idle_r <= track_block && !i_prev_cfg.est && !replaced;
        forget_r <= acquire_block || replaced;
        // A track entry counts from zero even if the commit before it was not
        // clocked here.
        fresh_r <= track_block && i_prev_cfg.track_entry;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      dt_r <= dt_round;
    end
  end

  // THRESHOLD AND JUMP
  // |dt_p| > TRIM_THR is tested as two parallel compares to keep the negation
  // off the path.
  always_comb begin
    for (int c = 1; c < M; c++) begin
      logic signed [THR_CMP_W-1:0] dt_wide;
      logic signed [THR_CMP_W-1:0] thr_wide;
      logic signed [THR_CMP_W-1:0] high_margin;
      logic signed [THR_CMP_W-1:0] low_margin;
      logic [DT_W-JUMP_SHIFT-1:0] floor_part;
      logic inexact_negative;

      dt_wide = $signed({dt_r[c][DT_W-1], dt_r[c]});
      thr_wide = $signed(THR_CMP_W'(i_prev_cfg.loop.trim_thr));
      high_margin = thr_wide - dt_wide;
      low_margin = dt_wide + thr_wide;
      above[c] = high_margin[THR_CMP_W-1] || low_margin[THR_CMP_W-1];
      negative[c] = dt_r[c][DT_W-1];

      // -trunc(dt / 1024) = ~floor(dt / 1024) + 1, less one for an inexact
      // negative dt.
      floor_part = dt_r[c][DT_W-1:JUMP_SHIFT];
      inexact_negative = dt_r[c][DT_W-1] && (|dt_r[c][JUMP_SHIFT-1:0]);
      jump[c] = ~{floor_part[DT_W-JUMP_SHIFT-1], floor_part} + JUMP_W'(!inexact_negative);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      threshold_valid_r <= 1'b0;
    end else begin
      threshold_valid_r <= round_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (round_valid_r) begin
      above_r <= above;
      dt_negative_r <= negative;
      jump_r <= jump;
    end
  end

  // DECIDE
  assign count_target = (i_prev_cfg.loop.trim_count == '0) ? BLOCKS_W'(1)
      : i_prev_cfg.loop.trim_count;
  assign holdoff_forever = i_prev_cfg.loop.trim_holdoff == BLOCKS_MAX;

  always_comb begin
    for (int c = 1; c < M; c++) begin
      logic eligible;
      logic turned;
      logic [SIZE_W:0] narrowed;
      logic [SIZE_W-1:0] bracket;
      logic [HALF_W-1:0] half;
      logic signed [BOUND_W-1:0] jump_wide;
      logic signed [BOUND_W-1:0] half_wide;
      logic signed [BOUND_W-1:0] high_room;
      logic signed [BOUND_W-1:0] low_room;
      logic [JUMP_W-1:0] halved;
      logic [BLOCKS_W-1:0] count_base;
      logic [BLOCKS_W:0] count_run;
      logic counting;
      logic reached;
      logic [BLOCKS_W-1:0] since_now;
      logic opposite;
      logic reverse_move;
      logic holdoff_active;
      logic want;
      logic track_move;

      // Acquire jump
      // A jump against the last one brackets the skew between the last two
      // codes, and a jump along it while bracketed shows that the last jump
      // fell short. The bracket is chosen before eligibility is known, so
      // only the final select waits for the wait compare.
      eligible = jump_en_r && (wait_r[c] >= i_prev_cfg.loop.acq_wait) && (jump_r[c] != '0);
      turned   = jump_made_r[c] && (jump_down_r[c] != jump_r[c][JUMP_W-1]);
      narrowed = {1'b0, width_r[c]} - {1'b0, last_jump_r[c]};
      if (turned) begin
        bracket = last_jump_r[c];
      end else if (bisect_r[c]) begin
        // The last size is taken again when no jump followed it, so the width
        // stops at zero.
        bracket = narrowed[SIZE_W] ? '0 : narrowed[SIZE_W-1:0];
      end else begin
        bracket = width_r[c];
      end
      bisect_pending[c] = bisect_r[c] || (eligible && turned);
      width_pending[c] = eligible ? bracket : width_r[c];

      // Clamp to half the bracket, two parallel compares as for the threshold
      half = bracket[SIZE_W-1:1];
      jump_wide = $signed({jump_r[c][JUMP_W-1], jump_r[c]});
      half_wide = $signed(BOUND_W'(half));
      high_room = half_wide - jump_wide;
      low_room = jump_wide + half_wide;
      if (high_room[BOUND_W-1]) begin
        halved = JUMP_W'(half);
      end else if (low_room[BOUND_W-1]) begin
        halved = -JUMP_W'(half);
      end else begin
        halved = jump_r[c];
      end

      // Track count
      count_base = fresh_r ? '0 : count_r[c];
      if (count_base != '0 && negative_r[c] == dt_negative_r[c]) begin
        count_run = {1'b0, count_base} + (BLOCKS_W + 1)'(1);
      end else begin
        count_run = (BLOCKS_W + 1)'(1);
      end
      counting = count_en_r && above_r[c];
      reached = count_run >= {1'b0, count_target};
      want = counting && reached;

      // Reverse moves
      // The block that ends counts among those passed since the last move.
      since_now = count_up(since_r[c]);
      opposite = last_valid_r[c] && (last_down_r[c] == dt_negative_r[c]);
      reverse_move = want && opposite;
      holdoff_active = holdoff_forever || (since_now < i_prev_cfg.loop.trim_holdoff)
          || reversed_r[c];
      reverse[c] = reverse_move && holdoff_active;
      track_move = want && !reverse[c];

      // A positive dt_p is corrected by a lower code.
      if (eligible) begin
        step[c] = bisect_pending[c] ? halved : jump_r[c];
      end else if (track_move) begin
        step[c] = dt_negative_r[c] ? STEP_UP : STEP_DOWN;
      end else begin
        step[c] = '0;
      end

      if (idle_r) begin
        count_pending[c] = count_r[c];
      end else if (!counting) begin
        count_pending[c] = '0;
      end else if (!reached) begin
        count_pending[c] = count_run[BLOCKS_W-1:0];
      end else if (reverse[c]) begin
        count_pending[c] = count_target;
      end else begin
        count_pending[c] = '0;
      end

      if (clear_r) begin
        negative_pending[c] = 1'b0;
      end else if (counting) begin
        negative_pending[c] = dt_negative_r[c];
      end else begin
        negative_pending[c] = negative_r[c];
      end

      // A move that an end stop shortens is still the last move.
      if (track_move) begin
        last_valid_pending[c] = 1'b1;
        last_down_pending[c] = !dt_negative_r[c];
        since_pending[c] = '0;
        reversed_pending[c] = reverse_move;
      end else if (forget_r) begin
        last_valid_pending[c] = 1'b0;
        last_down_pending[c] = 1'b0;
        since_pending[c] = '0;
        reversed_pending[c] = 1'b0;
      end else begin
        last_valid_pending[c] = last_valid_r[c];
        last_down_pending[c] = last_down_r[c];
        since_pending[c] = track_adapt_r ? since_now : since_r[c];
        reversed_pending[c] = reversed_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decide_valid_r <= 1'b0;
    end else begin
      decide_valid_r <= threshold_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (threshold_valid_r) begin
      step_r <= step;
      reverse_r <= reverse;
      bisect_pending_r <= bisect_pending;
      width_pending_r <= width_pending;
      count_pending_r <= count_pending;
      negative_pending_r <= negative_pending;
      last_valid_pending_r <= last_valid_pending;
      last_down_pending_r <= last_down_pending;
      since_pending_r <= since_pending;
      reversed_pending_r <= reversed_pending;
    end
  end

  // END STOPS
  // The distances to both stops are formed beside the sum, so the clamp is a
  // range test on the sum's top bits and one select.
  always_comb begin
    for (int c = 1; c < M; c++) begin
      logic [SUM_W-1:0] sum;
      logic [MOVE_W-1:0] code_wide;
      logic [MOVE_W-1:0] to_max;
      logic [MOVE_W-1:0] to_min;
      logic high;
      logic low;

      code_wide = {i_code[c][TRIM_W-1], i_code[c]};
      sum = {{(SUM_W - MOVE_W) {code_wide[MOVE_W-1]}}, code_wide}
          + {step_r[c][JUMP_W-1], step_r[c]};
      to_max = MOVE_CODE_MAX - code_wide;
      to_min = MOVE_CODE_MIN - code_wide;
      high = !sum[SUM_W-1] && (|sum[SUM_W-2:TRIM_W-1]);
      low = sum[SUM_W-1] && !(&sum[SUM_W-2:TRIM_W-1]);
      end_stop[c] = high || low;
      if (high) begin
        move[c] = to_max;
      end else if (low) begin
        move[c] = to_min;
      end else begin
        move[c] = step_r[c][MOVE_W-1:0];
      end

    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_valid_r <= 1'b0;
      ready_r <= 1'b0;
      move_r <= '0;
      end_stop_r <= '0;
      reverse_out_r <= '0;
    end else begin
      move_valid_r <= decide_valid_r;
      if (decide_valid_r) begin
        ready_r <= 1'b1;
        move_r <= move;
        end_stop_r <= end_stop;
        reverse_out_r <= reverse_r;
      end else if (i_commit) begin
        ready_r <= 1'b0;
        move_r <= '0;
        end_stop_r <= '0;
        reverse_out_r <= '0;
      end
    end
  end

  // COMMIT
  // The acquire fields follow the applied jump, so they are formed from the
  // held move in the commit cycle.
  always_comb begin
    for (int c = 1; c < M; c++) begin
      jump_size[c] = size_of(move_r[c]);
      jumped[c] = move_r[c] != '0;
    end
  end

  assign any_jump = |jumped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      jump_made_r <= '0;
      jump_down_r <= '0;
      last_jump_r <= '0;
      bisect_r <= '0;
      width_r <= '0;
    end else if (i_commit && ready_r) begin
      for (int c = 1; c < M; c++) begin
        if (acquire_clear_r) begin
          wait_r[c] <= '0;
          jump_made_r[c] <= 1'b0;
          jump_down_r[c] <= 1'b0;
          last_jump_r[c] <= '0;
          bisect_r[c] <= 1'b0;
          width_r[c] <= '0;
        end else if (acquire_run_r) begin
          bisect_r[c] <= bisect_pending_r[c];
          width_r[c]  <= width_pending_r[c];

          // In acquire the end-stop flag needs a step, so it marks an
          // eligible jump, cut to zero when no channel jumped.
          if (any_jump || end_stop_r[c]) begin
            wait_r[c] <= '0;
          end else begin
            wait_r[c] <= count_up(wait_r[c]);
          end

          if (jumped[c]) begin
            jump_made_r[c] <= 1'b1;
            jump_down_r[c] <= move_r[c][MOVE_W-1];
            last_jump_r[c] <= jump_size[c][SIZE_W-1:0];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      negative_r <= '0;
      last_valid_r <= '0;
      last_down_r <= '0;
      since_r <= '0;
      reversed_r <= '0;
    end else if (i_commit && ready_r) begin
      count_r <= count_pending_r;
      negative_r <= negative_pending_r;
      last_valid_r <= last_valid_pending_r;
      last_down_r <= last_down_pending_r;
      since_r <= since_pending_r;
      reversed_r <= reversed_pending_r;
    end
  end

  // JUMPS OF THE PHASE
  // Read by the guard's quality check, which takes the state before the commit.
  assign o_jumped = |jump_made_r;

  // OUTPUTS
  assign o_move_valid = move_valid_r;
  assign o_move = {move_r, MOVE_W'(0)};
  assign o_end_stop = {end_stop_r, 1'b0};
  assign o_reverse = {reverse_out_r, 1'b0};

  // ASSERTIONS
`ifndef SYNTHESIS
  if (M != 4 && M != 8 && M != 16) begin : g_bad_m
    $error("mth_trim supports M = 4, 8 and 16");
  end

  function automatic logic moves_within_one(input logic [M-1:0][MOVE_W-1:0] moves);
    moves_within_one = 1'b1;
    for (int c = 0; c < M; c++) begin
      if ($signed(moves[c]) > 1 || $signed(moves[c]) < -1) moves_within_one = 1'b0;
    end
  endfunction

  function automatic logic codes_in_range(input logic [M-1:0][TRIM_W-1:0] codes,
                                          input logic [M-1:0][MOVE_W-1:0] moves);
    codes_in_range = 1'b1;
    for (int c = 0; c < M; c++) begin
      int target;
      target = int'($signed(codes[c])) + int'($signed(moves[c]));
      if (target > TRIM_CODE_MAX || target < TRIM_CODE_MIN) codes_in_range = 1'b0;
    end
  endfunction

  function automatic logic [M-1:0] moved(input logic [M-1:0][MOVE_W-1:0] moves);
    for (int c = 0; c < M; c++) begin
      moved[c] = moves[c] != '0;
    end
  endfunction

  logic busy;
  assign busy = round_valid_r || threshold_valid_r || decide_valid_r || ready_r;

  a_reference_still :
  assert property (@(posedge i_clk) o_move[0] == '0 && !o_end_stop[0] && !o_reverse[0]);

  a_track_single_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_move_valid && i_prev_cfg.mode == MODE_TRACK |-> moves_within_one(
      o_move
  ));

  a_code_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_move_valid |-> codes_in_range(
      i_code, o_move
  ));

  a_no_move_when_replaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_move_valid && (i_load || i_rollback || !i_skew_adapt || !i_prev_cfg.loop.trim_en)
      |-> o_move == '0 && o_end_stop == '0 && o_reverse == '0);

  a_reverse_in_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reverse != '0 |-> i_prev_cfg.mode == MODE_TRACK);

  a_reverse_not_moved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_reverse & moved(o_move)) == '0);

  a_move_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> ##LATENCY o_move_valid);

  a_move_before_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> ready_r);

  a_one_decision_per_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !busy);

  a_proposals_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy |-> $stable(
      i_prop_state
  ) && $stable(
      i_code
  ) && $stable(
      {i_skew_adapt, i_rollback, i_load}
  ) && $stable(
      i_prev_cfg
  ));

  a_adapt_excludes_replace :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prop_valid |-> !(i_skew_adapt && (i_load || i_rollback)));

  a_outputs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit |=> o_move_valid || ($stable(
      o_move
  ) && $stable(
      o_end_stop
  ) && $stable(
      o_reverse
  )));

  a_state_at_commit_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit |=> $stable(
      count_r
  ) && $stable(
      negative_r
  ) && $stable(
      last_valid_r
  ) && $stable(
      last_down_r
  ) && $stable(
      since_r
  ) && $stable(
      reversed_r
  ) && $stable(
      wait_r
  ) && $stable(
      jump_made_r
  ) && $stable(
      jump_down_r
  ) && $stable(
      last_jump_r
  ) && $stable(
      bisect_r
  ) && $stable(
      width_r
  ));

  a_jumped_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit && ready_r && acquire_clear_r |=> !o_jumped);

  a_jumped_after_jump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit && ready_r && !acquire_clear_r && acquire_run_r && any_jump |=> o_jumped);

  a_jump_restarts_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit && ready_r && i_prev_cfg.mode == MODE_ACQUIRE && o_move != '0 |=> wait_r == '0);

  // Per channel
  for (genvar c = 1; c < M; c++) begin : g_channel
    a_jump_after_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_move_valid && o_move[c] != '0 && i_prev_cfg.mode == MODE_ACQUIRE
        |-> wait_r[c] >= i_prev_cfg.loop.acq_wait);

    a_bisect_within_width :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_move_valid && i_prev_cfg.mode == MODE_ACQUIRE && bisect_pending_r[c]
        |-> size_of(
        o_move[c]
    ) <= MOVE_W'(width_pending_r[c][SIZE_W-1:1]));

    a_blocked_holds_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_commit && ready_r && reverse_out_r[c] |=> count_r[c] == $past(
        count_target
    ));

    a_acquire_forgets_track :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_commit && ready_r && i_prev_cfg.mode == MODE_ACQUIRE |=> count_r[c] == '0
        && !last_valid_r[c] && since_r[c] == '0 && !reversed_r[c]);

    a_no_second_reverse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_commit && ready_r && i_prev_cfg.mode == MODE_TRACK && last_valid_r[c] && reversed_r[c]
        && move_r[c] != '0 |-> move_r[c][MOVE_W-1] == last_down_r[c]);
  end

  // COVER POINTS
  c_acquire_jump :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit && (i_prev_cfg.mode == MODE_ACQUIRE) && (o_move != '0));

  c_track_move :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit && (i_prev_cfg.mode == MODE_TRACK) && (o_move != '0));

  c_end_stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit && (|o_end_stop));

  c_reverse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit && (|o_reverse));

  c_commit_after_jump :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit && (i_prev_cfg.mode == MODE_ACQUIRE) && o_jumped);
`endif

endmodule
