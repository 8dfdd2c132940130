// Commit status, event counters and interrupt causes of the register file.
module mth_regs_status
  import mth_pkg::*;
#(
    parameter int unsigned M = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // REGISTER WRITES
    input logic                  i_clear_counts,
    input logic                  i_irq_raw_write,
    input logic                  i_irq_enable_write,
    input logic [APB_DATA_W-1:0] i_write_word,
    input logic [APB_DATA_W-1:0] i_strobed_data,      // unstrobed bytes zero

    // BLOCK EVENTS
    input logic i_result_store,
    input logic i_capture,

    // COMMIT OUTCOME
    input mth_report_t       i_report,
    input mth_guard_status_t i_status,
    input mth_seq_status_t   i_seq_status,
    input logic              i_timeout_set,
    input logic              i_track_set,

    // READ WORDS
    output logic [APB_DATA_W-1:0] o_irq_raw_word,
    output logic [APB_DATA_W-1:0] o_irq_enable_word,
    output logic [APB_DATA_W-1:0] o_seq_status_word,
    output logic [APB_DATA_W-1:0] o_freeze_stat_word,
    output logic [APB_DATA_W-1:0] o_clamp_stat_word,
    output logic [APB_DATA_W-1:0] o_trim_stat_word,
    output logic [APB_DATA_W-1:0] o_count0_word,
    output logic [APB_DATA_W-1:0] o_count1_word,
    output logic [APB_DATA_W-1:0] o_stop_stat_word,

    output logic o_irq
);

  localparam int unsigned DATA_W = APB_DATA_W;

  // INTERRUPT CAUSES
  localparam int unsigned IRQ_W = 10;
  localparam int unsigned IRQ_BLK_BIT = 0;
  localparam int unsigned IRQ_CAPT_BIT = 1;
  localparam int unsigned IRQ_ROLL_BIT = 2;
  localparam int unsigned IRQ_DET_BIT = 3;
  localparam int unsigned IRQ_END_BIT = 4;
  localparam int unsigned IRQ_TOUT_BIT = 5;
  localparam int unsigned IRQ_CLAMP_BIT = 6;
  localparam int unsigned IRQ_TRACK_BIT = 7;
  localparam int unsigned IRQ_DTSAT_BIT = 8;
  localparam int unsigned IRQ_STOP_BIT = 9;

  // STATUS REGISTER FIELDS
  localparam int unsigned LOOPS = 3;
  localparam int unsigned FREEZE_W = $bits(mth_freeze_t);
  localparam int unsigned SEQ_PHASE_LSB = 0;
  localparam int unsigned SEQ_SETTLED_LSB = 4;
  localparam int unsigned SEQ_TIMEOUT_LSB = 8;
  localparam int unsigned SEQ_HOLD_BIT = 12;
  localparam int unsigned SEQ_EST_BIT = 13;
  localparam int unsigned SEQ_STOP_BIT = 14;
  localparam int unsigned FREEZE_WHY_LSB = 0;
  localparam int unsigned FREEZE_ADAPT_LSB = 8;
  localparam int unsigned FREEZE_HITS_LSB = 16;
  localparam int unsigned CLAMP_LSB = 0;
  localparam int unsigned SAT_LSB = 16;
  localparam int unsigned END_STOP_LSB = 0;
  localparam int unsigned REVERSE_LSB = 16;
  localparam int unsigned COUNT_W = 16;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam int unsigned STOP_COUNT_LSB = 0;
  localparam int unsigned STOP_WAIT_BIT = 15;
  localparam int unsigned STOP_EXP_LSB = 16;
  localparam int unsigned STOP_QUAL_BIT = 19;
  localparam int unsigned STOP_RUNS_LSB = 24;
  localparam logic [RUNS_W-1:0] RUNS_MAX = '1;

  // HELPERS
  // Freeze reasons in register order, quiet in bit 0. Clipping came last, so
  // it sits above hold to keep the older bit positions.
  function automatic logic [FREEZE_W-1:0] freeze_bits(input mth_freeze_t freeze);
    return {
      freeze.clipped,
      freeze.hold,
      freeze.frames,
      freeze.rss_low,
      freeze.ofs_implausible,
      freeze.det_even,
      freeze.det_odd,
      freeze.quiet
    };
  endfunction

  function automatic logic [COUNT_W-1:0] count_add(input logic [COUNT_W-1:0] count,
                                                   input logic [COUNT_W-1:0] increment);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + {1'b0, increment};
    return sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
  endfunction

  function automatic logic [COUNT_W-1:0] ones(input logic [M-1:0] bits);
    ones = '0;
    for (int c = 0; c < M; c++) begin
      ones = ones + COUNT_W'(bits[c]);
    end
  endfunction

  // COMMIT STATUS
  logic [FREEZE_W-1:0] freeze_why_r;
  logic [FREEZE_W-1:0] freeze_why_nxt;
  logic [LOOPS-1:0] freeze_adapt_r;
  logic [LOOPS-1:0] freeze_adapt_nxt;
  logic [M-1:0] hits_r;
  logic [M-1:0] hits_nxt;
  logic [M-1:0] clamp_r;
  logic [M-1:0] clamp_nxt;
  logic [M-1:0] sat_r;
  logic [M-1:0] sat_nxt;
  logic [M-1:0] end_stop_r;
  logic [M-1:0] end_stop_nxt;
  logic [M-1:0] reverse_r;
  logic [M-1:0] reverse_nxt;
  logic commit;
  logic est_commit;

  // COUNTERS
  logic [COUNT_W-1:0] freeze_count_r;
  logic [COUNT_W-1:0] freeze_count_nxt;
  logic [COUNT_W-1:0] clamp_count_r;
  logic [COUNT_W-1:0] clamp_count_nxt;
  logic [COUNT_W-1:0] rollback_count_r;
  logic [COUNT_W-1:0] rollback_count_nxt;
  logic [COUNT_W-1:0] move_count_r;
  logic [COUNT_W-1:0] move_count_nxt;
  logic [RUNS_W-1:0] runs_r;
  logic [RUNS_W-1:0] runs_nxt;

  // INTERRUPTS
  logic [IRQ_W-1:0] irq_raw_r;
  logic [IRQ_W-1:0] irq_raw_nxt;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_enable_nxt;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  // COMMIT STATUS UPDATE
  // FREEZE_STAT, CLAMP_STAT.CLAMP and TRIM_STAT follow estimation commits
  // only, CLAMP_STAT.SAT and the counters every commit. A commit that a load
  // or a rollback replaces clears TRIM_STAT, estimating or not.
  assign commit = i_report.valid;
  assign est_commit = i_report.valid && i_report.est;

  always_comb begin
    freeze_why_nxt = freeze_why_r;
    freeze_adapt_nxt = freeze_adapt_r;
    hits_nxt = hits_r;
    clamp_nxt = clamp_r;
    end_stop_nxt = end_stop_r;
    reverse_nxt = reverse_r;
    sat_nxt = sat_r;
    if (est_commit) begin
      freeze_why_nxt = freeze_bits(i_report.freeze);
      freeze_adapt_nxt = {i_report.adapted.skew, i_report.adapted.gain, i_report.adapted.offset};
      hits_nxt = M'(i_status.hits);
      clamp_nxt = M'(i_status.clamp);
      end_stop_nxt = M'(i_status.end_stop);
      reverse_nxt = M'(i_status.reverse);
    end
    if (commit && (i_report.load || i_report.rollback)) begin
      end_stop_nxt = '0;
      reverse_nxt  = '0;
    end
    if (commit) begin
      sat_nxt = M'(i_status.sat);
    end
  end

  // COUNTER UPDATE
  // CMD.CLR clears before the increment of the same cycle is added.
  always_comb begin
    freeze_count_nxt = i_clear_counts ? '0 : freeze_count_r;
    clamp_count_nxt = i_clear_counts ? '0 : clamp_count_r;
    rollback_count_nxt = i_clear_counts ? '0 : rollback_count_r;
    move_count_nxt = i_clear_counts ? '0 : move_count_r;
    runs_nxt = i_clear_counts ? '0 : runs_r;
    if (commit) begin
      freeze_count_nxt = count_add(freeze_count_nxt, COUNT_W'(i_report.est && i_report.frozen));
      clamp_count_nxt = count_add(clamp_count_nxt, COUNT_W'(i_report.clamp));
      rollback_count_nxt = count_add(rollback_count_nxt, COUNT_W'(i_report.rollback));
      move_count_nxt = count_add(move_count_nxt, ones(M'(i_status.moved)));
      if (i_report.runaway && (runs_nxt != RUNS_MAX)) begin
        runs_nxt = runs_nxt + RUNS_W'(1);
      end
    end
  end

  // CAUSES
  // DTSAT takes the guard's per-channel flags, which are set only where a
  // channel's own step or move left its loop state at a limit.
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_BLK_BIT] = i_result_store;
    irq_set[IRQ_CAPT_BIT] = i_capture;
    irq_set[IRQ_ROLL_BIT] = commit && i_report.rollback && !i_report.runaway;
    irq_set[IRQ_DET_BIT] = est_commit && (|M'(i_status.hits));
    irq_set[IRQ_END_BIT] = commit && (|M'(i_status.end_stop));
    irq_set[IRQ_TOUT_BIT] = i_timeout_set;
    irq_set[IRQ_CLAMP_BIT] = commit && i_report.clamp;
    irq_set[IRQ_TRACK_BIT] = i_track_set;
    irq_set[IRQ_DTSAT_BIT] = commit && (|M'(i_status.dtsat));
    irq_set[IRQ_STOP_BIT] = commit && i_report.runaway;
    irq_clear = i_irq_raw_write ? i_strobed_data[IRQ_W-1:0] : '0;
    irq_raw_nxt = (irq_raw_r & ~irq_clear) | irq_set;
    irq_enable_nxt = i_irq_enable_write ? i_write_word[IRQ_W-1:0] : irq_enable_r;
  end

  // STATUS REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freeze_why_r <= '0;
      freeze_adapt_r <= '0;
      hits_r <= '0;
      clamp_r <= '0;
      sat_r <= '0;
      end_stop_r <= '0;
      reverse_r <= '0;
      freeze_count_r <= '0;
      clamp_count_r <= '0;
      rollback_count_r <= '0;
      move_count_r <= '0;
      runs_r <= '0;
      irq_raw_r <= '0;
      irq_enable_r <= '0;
    end else begin
      freeze_why_r <= freeze_why_nxt;
      freeze_adapt_r <= freeze_adapt_nxt;
      hits_r <= hits_nxt;
      clamp_r <= clamp_nxt;
      sat_r <= sat_nxt;
      end_stop_r <= end_stop_nxt;
      reverse_r <= reverse_nxt;
      freeze_count_r <= freeze_count_nxt;
      clamp_count_r <= clamp_count_nxt;
      rollback_count_r <= rollback_count_nxt;
      move_count_r <= move_count_nxt;
      runs_r <= runs_nxt;
      irq_raw_r <= irq_raw_nxt;
      irq_enable_r <= irq_enable_nxt;
    end
  end

  // READ WORDS
  // SEQ_STATUS and its HOLD bit are live, the rest hold the last commit.
  always_comb begin
    o_irq_raw_word = '0;
    o_irq_raw_word[IRQ_W-1:0] = irq_raw_r;

    o_irq_enable_word = '0;
    o_irq_enable_word[IRQ_W-1:0] = irq_enable_r;

    o_seq_status_word = '0;
    o_seq_status_word[SEQ_PHASE_LSB+:$bits(mth_phase_e)] = i_seq_status.phase;
    o_seq_status_word[SEQ_SETTLED_LSB+:LOOPS] = i_seq_status.settled;
    o_seq_status_word[SEQ_TIMEOUT_LSB+:LOOPS] = i_seq_status.timeout;
    o_seq_status_word[SEQ_HOLD_BIT] = i_status.hold;
    o_seq_status_word[SEQ_EST_BIT] = i_seq_status.est;
    o_seq_status_word[SEQ_STOP_BIT] = i_status.stop;

    o_freeze_stat_word = '0;
    o_freeze_stat_word[FREEZE_WHY_LSB+:FREEZE_W] = freeze_why_r;
    o_freeze_stat_word[FREEZE_ADAPT_LSB+:LOOPS] = freeze_adapt_r;
    o_freeze_stat_word[FREEZE_HITS_LSB+:M] = hits_r;

    o_clamp_stat_word = '0;
    o_clamp_stat_word[CLAMP_LSB+:M] = clamp_r;
    o_clamp_stat_word[SAT_LSB+:M] = sat_r;

    o_trim_stat_word = '0;
    o_trim_stat_word[END_STOP_LSB+:M] = end_stop_r;
    o_trim_stat_word[REVERSE_LSB+:M] = reverse_r;

    o_count0_word = {clamp_count_r, freeze_count_r};
    o_count1_word = {move_count_r, rollback_count_r};

    o_stop_stat_word = '0;
    o_stop_stat_word[STOP_COUNT_LSB+:STOP_CNT_W] = i_status.stop_count;
    o_stop_stat_word[STOP_WAIT_BIT] = i_status.stop_wait;
    o_stop_stat_word[STOP_EXP_LSB+:STOP_CAP_W] = i_status.stop_exp;
    o_stop_stat_word[STOP_QUAL_BIT] = i_status.stop_qual;
    o_stop_stat_word[STOP_RUNS_LSB+:RUNS_W] = runs_r;
  end

  assign o_irq = i_rst_n && |(irq_raw_r & irq_enable_r);

  // UNUSED INPUTS
  // Only the IRQ bits of the write words are read, and the report fields that
  // the sequencer reads stay unused.
  logic unused;
  assign unused = ^{
    i_write_word[DATA_W-1:IRQ_W],
    i_strobed_data[DATA_W-1:IRQ_W],
    i_report.mode,
    i_report.phase,
    i_report.allowed,
    i_report.load,
    i_report.max_ofs_step,
    i_report.max_gain_step,
    i_report.max_skew_step,
    i_report.stopped,
    i_status
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  if ((M & (M - 1)) != 0 || M < 2 || M > MAX_M) begin : g_m_check
    $error("mth_regs_status: M must be a power of two from 2 to MAX_M");
  end

  a_status_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !commit |=> $stable(
      {freeze_why_r, freeze_adapt_r, hits_r, clamp_r, sat_r, end_stop_r, reverse_r}
  ));

  a_counts_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !commit && !i_clear_counts |=> $stable(
      {freeze_count_r, clamp_count_r, rollback_count_r, move_count_r, runs_r}
  ));

  a_runs_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit && i_report.runaway && !i_clear_counts && (runs_r != RUNS_MAX)
      |=> runs_r == $past(
      runs_r
  ) + RUNS_W'(1));

  a_runs_clear_increment_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_counts |=> runs_r == RUNS_W'($past(
      commit && i_report.runaway
  )));

  a_stop_cause_at_runaway :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      irq_set[IRQ_STOP_BIT] |-> commit && i_report.runaway);

  a_dtsat_cause_at_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      irq_set[IRQ_DTSAT_BIT] |-> commit && i_report.adapted.skew && !i_report.load
      && !i_report.rollback);

  a_roll_cause_drift_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      irq_set[IRQ_ROLL_BIT] |-> commit && i_report.rollback && !i_report.runaway);

  a_runaway_rolls_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit && i_report.runaway |-> i_report.rollback && !i_report.load);

  a_commit_causes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !commit |-> irq_set[IRQ_STOP_BIT:IRQ_ROLL_BIT] == '0 || i_timeout_set || i_track_set);

  a_timeout_with_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_timeout_set |-> commit);

  a_irq_causes_set_win :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_set != '0 |=> (irq_raw_r & $past(
      irq_set
  )) == $past(
      irq_set
  ));

  a_irq_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_store |=> irq_raw_r[IRQ_BLK_BIT]);

  a_irq_capture_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_capture |=> irq_raw_r[IRQ_CAPT_BIT]);
`endif

endmodule
