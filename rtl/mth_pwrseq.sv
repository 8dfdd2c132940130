// Block mode and acquire phase sequencing, settle tracking and clock enables.
module mth_pwrseq
  import mth_pkg::*;
#(
    parameter int unsigned M = 8
) (
    input logic i_clk,
    input logic i_ctl_clk,
    input logic i_rst_n,

    // BLOCK EVENTS
    input logic     i_blk_wrap,
    input logic     i_decide,
    input logic     i_commit,
    input mth_cfg_t i_blk_cfg,
    input mth_cfg_t i_prev_cfg,

    // SOFTWARE CONFIGURATION
    input mth_cfg_t i_cfg_sw,
    input logic     i_mode_req,

    // COMMIT OUTCOME
    input mth_report_t                          i_report,
    input logic        [M-1:0][ OFS_STEP_W-1:0] i_ofs_step,
    input logic        [M-1:0][GAIN_STEP_W-1:0] i_gain_step,
    input logic        [M-1:0][ DT_STATE_W-1:0] i_skew_step,
    input logic                                 i_stop,       // skew loop stopped by the guard

    // NEXT BLOCK AND STATUS
    output mth_cfg_t        o_cfg_next,
    output mth_seq_status_t o_seq_status,
    output logic            o_timeout_set,
    output logic            o_track_set,

    // CLOCK ENABLES
    output logic o_est_en,
    output logic o_ctl_en
);

  localparam int unsigned LOOPS = 3;
  localparam int unsigned LOOP_OFFSET = 0;
  localparam int unsigned LOOP_GAIN = 1;
  localparam int unsigned LOOP_SKEW = 2;
  localparam int unsigned INDEX_W = 2 ** DUTY_W - 1;  // track block index, period of the longest duty
  localparam int unsigned COMMIT_DELAY = 2;  // commit request to block cycle COMMIT_CYCLE
  localparam int unsigned DRAIN_CYCLES = COMMIT_CYCLE + 1;  // block cycles 0 to COMMIT_CYCLE
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  localparam logic [TIMEOUT_W-1:0] PHASE_COUNT_MAX = '1;

  typedef logic [INDEX_W-1:0] index_t;

  // Low DUTY bits of the track index, which are zero in an estimating block.
  function automatic index_t duty_mask(input logic [DUTY_W-1:0] duty);
    return index_t'((INDEX_W + 1)'(1) << duty) - index_t'(1);
  endfunction

  // Acquire phases share their encoding with the loop index.
  function automatic logic [1:0] loop_of(input mth_phase_e phase);
    return 2'(phase);
  endfunction

  // SEQUENCER STATE
  index_t track_index_r;  // blocks since the track entry, modulo the longest duty period
  index_t track_index_nxt;
  logic [LOOPS-1:0][BLOCKS_W-1:0] settle_count_r;
  logic [LOOPS-1:0][BLOCKS_W-1:0] settle_count_nxt;
  logic [LOOPS-1:0] mark_r;  // a scaled step of the window above 16·THR, or a skew clamp
  logic [LOOPS-1:0] mark_nxt;
  logic [LOOPS-1:0] settled_r;
  logic [LOOPS-1:0] settled_nxt;
  logic [TIMEOUT_W-1:0] phase_count_r;
  logic [TIMEOUT_W-1:0] phase_count_nxt;
  logic [LOOPS-1:0] timeout_r;
  logic [LOOPS-1:0] timeout_nxt;

  // ENABLE STATE
  logic [COMMIT_DELAY-1:0] commit_delay_r;  // bit 1 is high in block cycle COMMIT_CYCLE
  logic [DRAIN_W-1:0] drain_r;  // cycles left of the last estimation block's block-end work
  logic decided_r;  // between DECIDE_CYCLE and COMMIT_CYCLE

  // NEXT BLOCK
  mth_mode_e mode_now;
  mth_phase_e phase_now;
  mth_mode_e mode_next;
  mth_phase_e phase_next;
  logic request;
  logic acq_entry;
  logic track_entry;
  logic auto_entry;
  logic phase_change;
  logic mode_change;
  logic est_next;

  assign mode_now = i_blk_cfg.mode;
  assign phase_now = i_blk_cfg.phase;
  assign request = i_mode_req;

  // A stopped skew loop cannot settle, so the stop stands in for its flag.
  assign auto_entry = !request && (mode_now == MODE_ACQUIRE) && (phase_now == PHASE_SKEW)
      && i_cfg_sw.loop.auto_track && settled_r[LOOP_OFFSET] && settled_r[LOOP_GAIN]
      && (settled_r[LOOP_SKEW] || i_stop);
  assign acq_entry = request && (i_cfg_sw.mode == MODE_ACQUIRE);
  assign track_entry = (request && (i_cfg_sw.mode == MODE_TRACK) && (mode_now != MODE_TRACK))
      || auto_entry;

  always_comb begin
    if (request) begin
      mode_next = i_cfg_sw.mode;
    end else if (auto_entry) begin
      mode_next = MODE_TRACK;
    end else begin
      mode_next = mode_now;
    end
  end

  // PHASE ADVANCE
  always_comb begin
    phase_next = PHASE_NONE;
    if (acq_entry) begin
      phase_next = PHASE_OFFSET;
    end else if (mode_next == MODE_ACQUIRE) begin
      unique case (phase_now)
        PHASE_OFFSET: phase_next = settled_r[LOOP_OFFSET] ? PHASE_GAIN : PHASE_OFFSET;
        PHASE_GAIN: phase_next = settled_r[LOOP_GAIN] ? PHASE_SKEW : PHASE_GAIN;
        default: phase_next = phase_now;
      endcase
    end
  end

  assign phase_change = !acq_entry && (mode_next == MODE_ACQUIRE) && (phase_next != phase_now);
  assign mode_change  = (mode_next != mode_now);

  // DUTY CYCLE
  // The index only moves at boundaries into track, which keeps it still in
  // off, where every cycle is a boundary.
  always_comb begin
    track_index_nxt = track_index_r;
    if (mode_next == MODE_TRACK) begin
      track_index_nxt = track_entry ? '0 : track_index_r + index_t'(1);
    end
  end

  assign est_next = (mode_next == MODE_ACQUIRE)
      || ((mode_next == MODE_TRACK) && ((track_index_nxt & duty_mask(
      i_cfg_sw.loop.duty
  )) == '0));

  always_comb begin
    o_cfg_next = i_cfg_sw;
    o_cfg_next.mode = mode_next;
    o_cfg_next.phase = phase_next;
    o_cfg_next.est = est_next;
    o_cfg_next.track_entry = track_entry;
    o_cfg_next.acq_entry = acq_entry;
  end

  // SETTLE WINDOWS
  // Each loop counts its adapted commits until the count reaches the K of
  // the block that ended. Then the settled flag takes the window's outcome
  // and the window restarts. Only a commit on a block of the present mode
  // and phase counts. The commit in the first block of an acquire run
  // belongs to the block before the entry, so it leaves the cleared counts
  // alone even when the modes and phases match.
  logic restart;
  logic commit_counts;
  logic [LOOPS-1:0] adapted;
  logic [LOOPS-1:0] take;
  logic [LOOPS-1:0] open;
  logic [LOOPS-1:0] fits;
  logic [LOOPS-1:0] peak;
  logic [LOOPS-1:0] window_end;
  logic [LOOPS-1:0] window_mark;
  logic [BLOCKS_W-1:0] settle_k;

  // A load or a rollback writes a set that was never measured, so its
  // commit counts nowhere and restarts every window with the flags clear.
  assign restart = i_report.valid && (i_report.load || i_report.rollback);
  assign commit_counts = i_report.valid && i_report.est && !restart && !i_blk_cfg.acq_entry
      && (i_prev_cfg.mode == mode_now) && (i_prev_cfg.phase == phase_now);
  assign adapted[LOOP_OFFSET] = i_report.adapted.offset;
  assign adapted[LOOP_GAIN] = i_report.adapted.gain;
  assign adapted[LOOP_SKEW] = i_report.adapted.skew;
  assign settle_k = (i_prev_cfg.loop.settle_k == '0) ? BLOCKS_W'(1) : i_prev_cfg.loop.settle_k;

  always_comb begin
    for (int loop = 0; loop < LOOPS; loop++) begin
      take[loop] = commit_counts && adapted[loop];
      open[loop] = (settle_count_r[loop] != '0);
      window_end[loop] =
          ((BLOCKS_W + 1)'(settle_count_r[loop]) + (BLOCKS_W + 1)'(1)) >= (BLOCKS_W + 1)'(settle_k);
    end
  end

  // The skew loop's clamp shares the peak mark, since either fails the window.
  assign window_mark[LOOP_OFFSET] = mark_r[LOOP_OFFSET] || peak[LOOP_OFFSET];
  assign window_mark[LOOP_GAIN]   = mark_r[LOOP_GAIN] || peak[LOOP_GAIN];
  assign window_mark[LOOP_SKEW]   = mark_r[LOOP_SKEW] || peak[LOOP_SKEW] || i_report.clamp;

  // Window sums
  mth_pwrseq_settle #(
      .M(M),
      .STEP_W(OFS_STEP_W),
      .SHIFT_W(KSHIFT_W),
      .THR_W($bits(i_prev_cfg.loop.settle_ofs))
  ) u_settle_offset (
      .i_clk(i_ctl_clk),
      .i_rst_n(i_rst_n),
      .i_decide(i_decide),
      .i_step(i_ofs_step),
      .i_shift(i_prev_cfg.loop.k_off),
      .i_thr(i_prev_cfg.loop.settle_ofs),
      .i_open(open[LOOP_OFFSET]),
      .i_take(take[LOOP_OFFSET]),
      .o_fits(fits[LOOP_OFFSET]),
      .o_peak(peak[LOOP_OFFSET])
  );

  mth_pwrseq_settle #(
      .M(M),
      .STEP_W(GAIN_STEP_W),
      .SHIFT_W(KSHIFT_W),
      .THR_W($bits(i_prev_cfg.loop.settle_gain))
  ) u_settle_gain (
      .i_clk(i_ctl_clk),
      .i_rst_n(i_rst_n),
      .i_decide(i_decide),
      .i_step(i_gain_step),
      .i_shift(i_prev_cfg.loop.k_gain),
      .i_thr(i_prev_cfg.loop.settle_gain),
      .i_open(open[LOOP_GAIN]),
      .i_take(take[LOOP_GAIN]),
      .o_fits(fits[LOOP_GAIN]),
      .o_peak(peak[LOOP_GAIN])
  );

  mth_pwrseq_settle #(
      .M(M),
      .STEP_W(DT_STATE_W),
      .SHIFT_W(MU_W),
      .THR_W($bits(i_prev_cfg.loop.settle_skew))
  ) u_settle_skew (
      .i_clk(i_ctl_clk),
      .i_rst_n(i_rst_n),
      .i_decide(i_decide),
      .i_step(i_skew_step),
      .i_shift(i_prev_cfg.mu_k),
      .i_thr(i_prev_cfg.loop.settle_skew),
      .i_open(open[LOOP_SKEW]),
      .i_take(take[LOOP_SKEW]),
      .o_fits(fits[LOOP_SKEW]),
      .o_peak(peak[LOOP_SKEW])
  );

  // Window end
  logic [LOOPS-1:0][BLOCKS_W-1:0] settle_count_commit;
  logic [LOOPS-1:0] mark_commit;
  logic [LOOPS-1:0] settled_commit;

  always_comb begin
    for (int loop = 0; loop < LOOPS; loop++) begin
      settle_count_commit[loop] = settle_count_r[loop];
      mark_commit[loop] = mark_r[loop];
      settled_commit[loop] = settled_r[loop];
      if (adapted[loop]) begin
        if (window_end[loop]) begin
          settle_count_commit[loop] = '0;
          mark_commit[loop] = 1'b0;
          settled_commit[loop] = fits[loop] && !window_mark[loop];
        end else begin
          settle_count_commit[loop] = settle_count_r[loop] + BLOCKS_W'(1);
          mark_commit[loop] = window_mark[loop];
        end
      end
    end
  end

  // PHASE COUNT AND TIMEOUT
  // Only blocks of the present phase of the present acquire run count, and
  // a frozen commit counts as well as an adapting one. A loop that clipping,
  // a quiet input, a detector or the runaway stop keeps frozen never
  // settles, so it has to time out too.
  logic phase_block;
  logic [1:0] phase_loop;
  logic phase_advance;
  logic [TIMEOUT_W-1:0] phase_count_inc;
  logic timeout_set;

  assign phase_loop = loop_of(phase_now);
  assign phase_block = (mode_now == MODE_ACQUIRE) && (phase_now != PHASE_NONE)
      && (i_prev_cfg.mode == MODE_ACQUIRE) && (i_prev_cfg.phase == phase_now);
  assign phase_advance = commit_counts && phase_block && (phase_count_r != PHASE_COUNT_MAX);
  assign phase_count_inc = phase_count_r + TIMEOUT_W'(1);
  assign timeout_set = phase_advance && (phase_count_inc == i_prev_cfg.loop.timeout)
      && !settled_commit[phase_loop];

  always_comb begin
    settle_count_nxt = settle_count_r;
    mark_nxt = mark_r;
    settled_nxt = settled_r;
    phase_count_nxt = phase_count_r;
    timeout_nxt = timeout_r;

    if (commit_counts) begin
      settle_count_nxt = settle_count_commit;
      mark_nxt = mark_commit;
      settled_nxt = settled_commit;
    end
    if (restart) begin
      settle_count_nxt = '0;
      mark_nxt = '0;
      settled_nxt = '0;
    end
    if (phase_advance) begin
      phase_count_nxt = phase_count_inc;
    end
    if (timeout_set) begin
      timeout_nxt[phase_loop] = 1'b1;
    end

    if (i_blk_wrap && acq_entry) begin
      settle_count_nxt = '0;
      mark_nxt = '0;
      settled_nxt = '0;
      phase_count_nxt = '0;
      timeout_nxt = '0;
    end else begin
      if (i_blk_wrap && mode_change) begin
        settle_count_nxt = '0;
        mark_nxt = '0;
      end
      if (i_blk_wrap && phase_change) begin
        phase_count_nxt = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_index_r <= '0;
      settle_count_r <= '0;
      mark_r <= '0;
      settled_r <= '0;
      phase_count_r <= '0;
      timeout_r <= '0;
    end else begin
      if (i_blk_wrap) begin
        track_index_r <= track_index_nxt;
      end
      settle_count_r <= settle_count_nxt;
      mark_r <= mark_nxt;
      settled_r <= settled_nxt;
      phase_count_r <= phase_count_nxt;
      timeout_r <= timeout_nxt;
    end
  end

  // CLOCK ENABLES
  // The estimator runs from block cycle 0 of an estimation block for
  // COMMIT_CYCLE + 1 cycles past its end, whatever the next mode, and the
  // guard and trim logic from DECIDE_CYCLE to COMMIT_CYCLE of every block
  // outside off.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_delay_r <= '0;
      decided_r <= 1'b0;
    end else begin
      commit_delay_r <= {commit_delay_r[COMMIT_DELAY-2:0], i_commit};
      if (i_blk_wrap || commit_delay_r[COMMIT_DELAY-1]) begin
        decided_r <= 1'b0;
      end else if (i_decide) begin
        decided_r <= 1'b1;
      end
    end
  end

  // Count the block-end work in clock cycles rather than block cycles. Off
  // wraps the block timer every cycle while the last window cycles are still
  // on their way to the estimator tap.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= '0;
    end else if (i_blk_wrap && i_blk_cfg.est) begin
      drain_r <= DRAIN_W'(DRAIN_CYCLES);
    end else if (drain_r != '0) begin
      drain_r <= drain_r - DRAIN_W'(1);
    end
  end

  assign o_est_en = i_blk_cfg.est || (drain_r != '0);
  assign o_ctl_en = o_est_en || i_decide || decided_r;

  // OUTPUTS
  assign o_timeout_set = timeout_set;
  assign o_track_set = i_blk_wrap && auto_entry;

  always_comb begin
    o_seq_status = '0;
    o_seq_status.phase = i_blk_cfg.phase;
    o_seq_status.est = i_blk_cfg.est;
    o_seq_status.settled = settled_r;
    o_seq_status.timeout = timeout_r;
  end

  // UNUSED INPUTS
  // Of the block configurations and the report only the sequencing fields
  // are read here.
  logic unused;
  assign unused = ^{i_blk_cfg, i_prev_cfg, i_report};

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Duty-cycle progress. Over a run of track blocks that do not estimate,
  // gap_r counts the blocks and gap_duty_r keeps their largest DUTY. Any
  // 2^n consecutive track blocks hold an index that is a multiple of 2^n.
  localparam int unsigned GAP_W = INDEX_W + 1;

  logic [GAP_W-1:0] gap_r;
  logic [DUTY_W-1:0] gap_duty_r;
  logic [DUTY_W-1:0] gap_duty_next;
  logic gap_next;

  assign gap_next = (o_cfg_next.mode == MODE_TRACK) && !o_cfg_next.est;
  assign gap_duty_next = (gap_duty_r > i_cfg_sw.loop.duty) ? gap_duty_r : i_cfg_sw.loop.duty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
      gap_duty_r <= '0;
    end else if (i_blk_wrap) begin
      gap_r <= gap_next ? gap_r + GAP_W'(1) : '0;
      gap_duty_r <= gap_next ? gap_duty_next : '0;
    end
  end

  a_duty_progress :
  assert property (i_blk_wrap && gap_next |-> (gap_r + GAP_W'(1)) < (GAP_W'(1) << gap_duty_next));

  // Next block
  a_phase_outside_acquire :
  assert property ((o_cfg_next.mode != MODE_ACQUIRE) |-> (o_cfg_next.phase == PHASE_NONE));

  a_phase_in_acquire :
  assert property ((o_cfg_next.mode == MODE_ACQUIRE) |-> (o_cfg_next.phase != PHASE_NONE));

  a_est_modes :
  assert property (o_cfg_next.est |-> (o_cfg_next.mode inside {MODE_ACQUIRE, MODE_TRACK}));

  a_entry_estimates :
  assert property (o_cfg_next.track_entry |-> (o_cfg_next.mode == MODE_TRACK) && o_cfg_next.est);

  a_acquire_entry :
  assert property (o_cfg_next.acq_entry |-> (o_cfg_next.phase == PHASE_OFFSET));

  a_track_set_auto :
  assert property (o_track_set |-> !i_mode_req && o_cfg_next.track_entry);

  a_auto_entry_settled :
  assert property (o_track_set |-> settled_r[LOOP_OFFSET] && settled_r[LOOP_GAIN]
      && (settled_r[LOOP_SKEW] || i_stop));

  a_request_wins :
  assert property (i_mode_req |-> (o_cfg_next.mode == i_cfg_sw.mode));

  // The block timer latches o_cfg_next at every boundary.
  a_block_track_index :
  assert property ((i_blk_cfg.mode == MODE_TRACK) |-> (i_blk_cfg.est == ((track_index_r & duty_mask(
      i_blk_cfg.loop.duty
  )) == '0)));

  // Commits
  a_report_with_commit :
  assert property (i_report.valid |-> i_commit);

  a_commit_inside_block :
  assert property (i_commit |-> !i_blk_wrap);

  a_timeout_in_acquire :
  assert property (o_timeout_set |-> (i_blk_cfg.mode == MODE_ACQUIRE));

  // Phase counter
  a_phase_commit_advances :
  assert property (i_report.valid && i_report.est && !restart && !i_blk_cfg.acq_entry
      && phase_block && (phase_count_r != PHASE_COUNT_MAX) |=> phase_count_r == $past(
      phase_count_inc
  ));

  a_phase_count_held :
  assert property (!phase_advance && !i_blk_wrap |=> $stable(phase_count_r));

  a_phase_advance_in_acquire :
  assert property (phase_advance |-> (mode_now == MODE_ACQUIRE) && !restart);

  a_stopped_frozen :
  assert property (i_report.valid && i_report.stopped |-> i_report.est && !i_report.adapted.skew);

  a_settled_held :
  assert property (!i_report.valid && !i_blk_wrap |=> $stable(settled_r) && $stable(timeout_r));

  // Settle windows
  a_settled_at_window_end :
  assert property (!i_blk_wrap && !restart && ((take & window_end) == '0) |=> $stable(settled_r));

  a_windows_at_commit :
  assert property (!i_commit && !i_blk_wrap |=> $stable(settle_count_r) && $stable(mark_r));

  a_restart_adapts_none :
  assert property (restart |-> (i_report.adapted == '0));

  a_restart_clears :
  assert property (restart && !i_blk_wrap |=> (settle_count_r == '0) && (settled_r == '0));

  a_mode_change_clears :
  assert property (i_blk_wrap && mode_change |=> (settle_count_r == '0) && (mark_r == '0));

  a_window_room :
  assert property ((settle_count_r[LOOP_OFFSET] != '1) && (settle_count_r[LOOP_GAIN] != '1)
      && (settle_count_r[LOOP_SKEW] != '1));

  // Clock enables
  a_est_at_commit :
  assert property (i_commit && i_prev_cfg.est |-> o_est_en);

  a_ctl_at_decide :
  assert property (i_decide |-> o_ctl_en);

  a_ctl_at_commit :
  assert property (i_commit |-> o_ctl_en ##1 o_ctl_en ##1 o_ctl_en);

  a_est_in_block :
  assert property (i_blk_cfg.est |-> o_est_en);

  a_off_gated :
  assert property ((i_blk_cfg.mode == MODE_OFF) && (drain_r == '0) |-> !o_est_en && !o_ctl_en);

  a_drain_open :
  assert property (i_blk_wrap && i_blk_cfg.est |=> o_est_en [* DRAIN_CYCLES]);

  // COVER POINTS
  c_track_entry :
  cover property (o_track_set);

  c_timeout :
  cover property (o_timeout_set);

  c_stopped_timeout :
  cover property (o_timeout_set && (phase_now == PHASE_SKEW) && i_report.stopped);

  c_frozen_timeout :
  cover property (o_timeout_set && !adapted[phase_loop]);

  c_stopped_track_entry :
  cover property (o_track_set && !settled_r[LOOP_SKEW]);
`endif

endmodule
