// Block mode and acquire phase sequencing, settle tracking and clock enables.
module mth_pwrseq
  import mth_pkg::*;
(
    input logic i_clk,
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
    input mth_report_t i_report,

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

  localparam logic [BLOCKS_W-1:0] SETTLE_MAX = '1;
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
  logic [LOOPS-1:0] settled_r;
  logic [LOOPS-1:0] settled_nxt;
  logic [TIMEOUT_W-1:0] phase_count_r;
  logic [TIMEOUT_W-1:0] phase_count_nxt;
  logic [LOOPS-1:0] timeout_r;
  logic [LOOPS-1:0] timeout_nxt;

  // ENABLE STATE
  logic [COMMIT_DELAY-1:0] commit_delay_r;  // bit 1 is high in block cycle COMMIT_CYCLE
  logic commit_passed_r;  // this block has passed cycle COMMIT_CYCLE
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
  logic est_next;

  assign mode_now = i_blk_cfg.mode;
  assign phase_now = i_blk_cfg.phase;
  assign request = i_mode_req;

  assign auto_entry = !request && (mode_now == MODE_ACQUIRE) && (phase_now == PHASE_SKEW)
      && i_cfg_sw.loop.auto_track && (&settled_r);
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

  // SETTLE COUNTS
  // A step times 2^k is at or below a threshold exactly when the step is at
  // or below the threshold shifted right by k, which avoids a wide product.
  // The commit in the first block of an acquire run belongs to the block
  // before the entry, so it leaves the cleared counts alone.
  logic commit_counts;
  logic [LOOPS-1:0] adapted;
  logic [LOOPS-1:0] step_small;
  logic [BLOCKS_W-1:0] settle_k;

  assign commit_counts = i_report.valid && i_report.est && !i_blk_cfg.acq_entry;
  assign adapted[LOOP_OFFSET] = i_report.adapted.offset;
  assign adapted[LOOP_GAIN] = i_report.adapted.gain;
  assign adapted[LOOP_SKEW] = i_report.adapted.skew;
  assign step_small[LOOP_OFFSET] =
      i_report.max_ofs_step <= (OFS_STEP_W'(i_prev_cfg.loop.settle_ofs) >> i_prev_cfg.loop.k_off);
  assign step_small[LOOP_GAIN] =
      i_report.max_gain_step <= (i_prev_cfg.loop.settle_gain >> i_prev_cfg.loop.k_gain);
  assign step_small[LOOP_SKEW] = !i_report.clamp
      && (i_report.max_skew_step <= (i_prev_cfg.loop.settle_skew >> i_prev_cfg.mu_k));
  assign settle_k = (i_prev_cfg.loop.settle_k == '0) ? BLOCKS_W'(1) : i_prev_cfg.loop.settle_k;

  logic [LOOPS-1:0][BLOCKS_W-1:0] settle_count_commit;
  logic [LOOPS-1:0] settled_commit;

  always_comb begin
    for (int loop = 0; loop < LOOPS; loop++) begin
      settle_count_commit[loop] = settle_count_r[loop];
      settled_commit[loop] = settled_r[loop];
      if (adapted[loop]) begin
        if (!step_small[loop]) begin
          settle_count_commit[loop] = '0;
        end else if (settle_count_r[loop] != SETTLE_MAX) begin
          settle_count_commit[loop] = settle_count_r[loop] + BLOCKS_W'(1);
        end
        settled_commit[loop] = settle_count_commit[loop] >= settle_k;
      end
    end
  end

  // PHASE COUNT AND TIMEOUT
  // Only blocks of the present phase of the present acquire run count.
  logic phase_block;
  logic [1:0] phase_loop;
  logic phase_advance;
  logic [TIMEOUT_W-1:0] phase_count_inc;
  logic timeout_set;

  assign phase_loop = loop_of(phase_now);
  assign phase_block = (mode_now == MODE_ACQUIRE) && (phase_now != PHASE_NONE)
      && (i_prev_cfg.mode == MODE_ACQUIRE) && (i_prev_cfg.phase == phase_now);
  assign phase_advance = commit_counts && phase_block && adapted[phase_loop]
      && (phase_count_r != PHASE_COUNT_MAX);
  assign phase_count_inc = phase_count_r + TIMEOUT_W'(1);
  assign timeout_set = phase_advance && (phase_count_inc == i_prev_cfg.loop.timeout)
      && !settled_commit[phase_loop];

  always_comb begin
    settle_count_nxt = settle_count_r;
    settled_nxt = settled_r;
    phase_count_nxt = phase_count_r;
    timeout_nxt = timeout_r;

    if (commit_counts) begin
      settle_count_nxt = settle_count_commit;
      settled_nxt = settled_commit;
    end
    if (phase_advance) begin
      phase_count_nxt = phase_count_inc;
    end
    if (timeout_set) begin
      timeout_nxt[phase_loop] = 1'b1;
    end

    if (i_blk_wrap && acq_entry) begin
      settle_count_nxt = '0;
      settled_nxt = '0;
      phase_count_nxt = '0;
      timeout_nxt = '0;
    end else if (i_blk_wrap && phase_change) begin
      phase_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_index_r <= '0;
      settle_count_r <= '0;
      settled_r <= '0;
      phase_count_r <= '0;
      timeout_r <= '0;
    end else begin
      if (i_blk_wrap) begin
        track_index_r <= track_index_nxt;
      end
      settle_count_r <= settle_count_nxt;
      settled_r <= settled_nxt;
      phase_count_r <= phase_count_nxt;
      timeout_r <= timeout_nxt;
    end
  end

  // CLOCK ENABLES
  // The estimator runs from block cycle 0 of an estimation block through
  // cycle COMMIT_CYCLE of the next block, and the guard and trim logic from
  // DECIDE_CYCLE to COMMIT_CYCLE of every block outside off.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_delay_r <= '0;
      commit_passed_r <= 1'b0;
      decided_r <= 1'b0;
    end else begin
      commit_delay_r <= {commit_delay_r[COMMIT_DELAY-2:0], i_commit};
      if (i_blk_wrap) begin
        commit_passed_r <= 1'b0;
        decided_r <= 1'b0;
      end else if (commit_delay_r[COMMIT_DELAY-1]) begin
        commit_passed_r <= 1'b1;
        decided_r <= 1'b0;
      end else if (i_decide) begin
        decided_r <= 1'b1;
      end
    end
  end

  assign o_est_en = i_blk_cfg.est || (i_prev_cfg.est && !commit_passed_r);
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

  a_settled_held :
  assert property (!i_report.valid && !i_blk_wrap |=> $stable(settled_r) && $stable(timeout_r));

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
  assert property ((i_blk_cfg.mode == MODE_OFF) && !i_prev_cfg.est |-> !o_est_en && !o_ctl_en);

  // COVER POINTS
  c_track_entry :
  cover property (o_track_set);

  c_timeout :
  cover property (o_timeout_set);
`endif

endmodule
