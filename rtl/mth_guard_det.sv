// Freeze checks of one block: quiet input, critical-frequency detectors, offsets, R'ss and counts.
module mth_guard_det
  import mth_pkg::*;
#(
    parameter int unsigned M = 8
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_start,
    input  logic        [    M-1:0][STAT_SUM_W-1:0] i_sum,
    input  logic        [    M-1:0][STAT_SUM_W-1:0] i_alt,
    input  logic        [    M-1:0][ STAT_SQ_W-1:0] i_sq,
    input  logic        [    M-1:0][STAT_SUM_W-1:0] i_half_sum,
    input  logic        [    M-1:0][ STAT_SQ_W-1:0] i_half_sq,
    input  logic        [ACC_W-1:0]                 i_r,
    input  logic        [CNT_W-1:0]                 i_frames,
    input  logic        [CNT_W-1:0]                 i_half_frames,
    input  logic        [    M-1:0][     CNT_W-1:0] i_cnt,
    input  mth_cfg_t                                i_prev_cfg,
    output logic                                    o_done,
    output mth_freeze_t                             o_freeze,
    output logic        [    M-1:0]                 o_hits
);

  localparam int unsigned CHAN_W = $clog2(M);

  // SCHEDULE
  // Pass 0 walks the channels for the offset check, the power sum and the
  // first window half of the quiet check. Passes 1 to 4 are the detector
  // rounds, pass 1 also takes the second half of the quiet check, and the
  // last pass reads the counts.
  localparam int unsigned MAC_LANES = M / 4;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned PASSES = ROUNDS + 1;
  localparam int unsigned PASS_W = 3;
  localparam int unsigned WALK_TICKS = PASSES * M;
  localparam int unsigned TICK_SUMQ = M + 1;  // pass 0 sums complete, carry resolved
  localparam int unsigned TICK_PPRIME = M + 2;
  localparam int unsigned TICK_DET_START = M + 3;
  localparam int unsigned TICK_RSS = ROUNDS * M;  // i_r and i_cnt are read late in the block
  localparam int unsigned TICK_FRAMES = WALK_TICKS + 1;
  localparam int unsigned TICK_FINISH = WALK_TICKS + 2 * MAC_LANES + 9;
  localparam int unsigned TICK_W = $clog2(TICK_FINISH + 1);
  localparam int unsigned DONE_LATENCY = TICK_FINISH + 2;
  localparam int unsigned START_CYCLE_MAX = LAT_MAX + 40;  // latest o_stat_done in the block

  localparam int unsigned QUIET_PASSES = 2;

  // OFFSET CHECK WIDTHS
  localparam int unsigned DIFF_W = STAT_SUM_W + 1;
  localparam int unsigned LIMIT_W = THR16_W + LLOG_MAX;
  localparam int unsigned CLIP_LOG2 = 6;  // at most L/64 frames may be lost

  // SCALE UNITS AND R'SS CHECK
  localparam int unsigned SCALE_WIDE_W = STAT_SQ_W;
  localparam int unsigned SCALE_W = RSS_THR_W + SCALE_WIDE_W;
  localparam int unsigned SUMQ_W = STAT_SQ_W + CHAN_W;
  localparam int unsigned SUMQ_LO_W = SUMQ_W / 2;
  localparam int unsigned SUMQ_HI_W = SUMQ_W - SUMQ_LO_W;
  localparam int unsigned R_LO_W = ACC_W / 2;
  localparam int unsigned R_HI_W = ACC_W - R_LO_W;
  localparam int unsigned RSS_SHIFT = RSS_THR_W;
  localparam int unsigned RCMP_LO_W = SCALE_W / 2;
  localparam int unsigned RCMP_HI_W = SCALE_W - RCMP_LO_W;

  // CONTROL
  logic                           busy_r;
  logic        [      TICK_W-1:0] tick_r;
  logic                           finish;
  logic                           done_r;
  logic        [      LLOG_W-1:0] l_log2_r;
  logic        [     QUIET_W-1:0] quiet_thr_r;
  logic        [   DET_THR_W-1:0] det_thr_r;
  logic        [   RSS_THR_W-1:0] rss_thr_r;
  logic        [     THR16_W-1:0] ofs_plaus_r;
  logic                           quiet_on;
  logic                           det_on;
  logic                           rss_on;

  // CHANNEL WALK
  logic                           walk;
  logic        [      CHAN_W-1:0] walk_chan;
  logic        [      PASS_W-1:0] walk_pass;
  logic                           sel_valid_r;
  logic        [      PASS_W-1:0] sel_pass_r;
  logic        [      CHAN_W-1:0] sel_chan_r;
  logic        [  STAT_SUM_W-1:0] sel_sum_r;
  logic        [  STAT_SUM_W-1:0] sel_alt_r;
  logic        [   STAT_SQ_W-1:0] sel_sq_r;
  logic        [  STAT_SUM_W-1:0] sel_half_sum_r;
  logic        [   STAT_SQ_W-1:0] sel_half_sq_r;
  logic        [       CNT_W-1:0] sel_cnt_r;
  logic                           walk_quiet;
  logic                           sel_scan;
  logic                           sel_quiet;
  logic                           sel_mac;
  logic                           sel_count;

  // QUIET INPUT
  logic                           quiet;
  logic                           quiet_done;
  logic                           quiet_busy;

  // OFFSET PLAUSIBILITY
  logic        [     LIMIT_W-1:0] limit_r;
  logic                           diff_valid_r;
  logic        [      DIFF_W-1:0] diff_r;
  logic                           dabs_valid_r;
  logic        [      DIFF_W-1:0] dabs_r;
  logic                           ofs_r;

  // POWER SUM AND DETECTOR THRESHOLD
  logic        [   SUMQ_LO_W-1:0] sumq_lo_r;
  logic        [   SUMQ_HI_W-1:0] sumq_hi_r;
  logic                           sumq_carry_r;
  logic        [      SUMQ_W-1:0] sumq_r;
  logic        [SCALE_WIDE_W-1:0] pprime_r;
  logic                           det_scale_start;

  // DETECTORS
  logic        [             1:0] mac_round;
  logic        [           M-1:0] mac_hits;
  logic                           mac_hit_valid;
  logic                           mac_busy;

  // LOW R'SS
  logic                           r_neg_r;
  logic        [      R_LO_W-1:0] r_lo_r;
  logic                           r_carry_r;
  logic        [       ACC_W-1:0] r_abs_r;
  logic                           rss_scale_start;
  logic                           rss_scale_done;
  logic        [     SCALE_W-1:0] rss_scale;
  logic        [      R_LO_W-1:0] r_ones_lo;
  logic        [      R_HI_W-1:0] r_ones_hi;
  logic        [     SCALE_W-1:0] rss_bound_n;
  logic        [     RCMP_LO_W:0] rcmp_low;
  logic                           rcmp_valid_r;
  logic                           rcmp_carry_r;
  logic        [   RCMP_HI_W-1:0] rcmp_scale_hi_r;
  logic        [   RCMP_HI_W-1:0] rcmp_bound_hi_r;
  logic                           rss_done_r;
  logic                           rss_r;

  // CLIPPING
  logic        [       CNT_W-1:0] clip_limit_r;
  logic                           clipped_r;

  // FRAME BALANCE
  logic        [       CNT_W-1:0] cnt_min_r;
  logic        [       CNT_W-1:0] cnt_max_r;
  logic                           frames_r;

  // OUTPUTS
  mth_freeze_t                    freeze_r;
  logic        [           M-1:0] out_hits_r;

  // Only L and the guard thresholds of the ended block are used.
  logic                           unused_cfg;
  assign unused_cfg = ^i_prev_cfg;

  // SEQUENCE
  assign finish = busy_r && (tick_r == TICK_W'(TICK_FINISH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      tick_r <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= finish;
      if (i_start) begin
        busy_r <= 1'b1;
        tick_r <= '0;
      end else if (finish) begin
        busy_r <= 1'b0;
      end else if (busy_r) begin
        tick_r <= tick_r + TICK_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l_log2_r    <= LLOG_W'(LLOG_MIN);
      quiet_thr_r <= '0;
      det_thr_r   <= '0;
      rss_thr_r   <= '0;
      ofs_plaus_r <= '0;
    end else if (i_start) begin
      l_log2_r    <= i_prev_cfg.l_log2;
      quiet_thr_r <= i_prev_cfg.loop.quiet_thr;
      det_thr_r   <= i_prev_cfg.loop.det_thr;
      rss_thr_r   <= i_prev_cfg.loop.rss_thr;
      ofs_plaus_r <= i_prev_cfg.loop.ofs_plaus;
    end
  end

  // A threshold of zero turns its check off.
  assign quiet_on  = quiet_thr_r != '0;
  assign det_on    = det_thr_r != '0;
  assign rss_on    = rss_thr_r != '0;

  // CHANNEL WALK
  assign walk      = busy_r && (tick_r < TICK_W'(WALK_TICKS));
  assign walk_chan = tick_r[CHAN_W-1:0];
  assign walk_pass = PASS_W'(tick_r >> CHAN_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
      sel_pass_r  <= '0;
      sel_chan_r  <= '0;
    end else begin
      sel_valid_r <= walk;
      sel_pass_r  <= walk_pass;
      sel_chan_r  <= walk_chan;
    end
  end

  // Each operand register loads only in the passes that read it.
  assign walk_quiet = walk && quiet_on && (walk_pass < PASS_W'(QUIET_PASSES));

  always_ff @(posedge i_clk) begin
    if (walk && (walk_pass == '0 || det_on || walk_quiet)) sel_sum_r <= i_sum[walk_chan];
    if (walk && walk_pass != '0 && det_on) sel_alt_r <= i_alt[walk_chan];
    if (walk && (walk_pass == '0 || walk_quiet)) sel_sq_r <= i_sq[walk_chan];
    if (walk_quiet) sel_half_sum_r <= i_half_sum[walk_chan];
    if (walk_quiet) sel_half_sq_r <= i_half_sq[walk_chan];
    if (walk && walk_pass == PASS_W'(PASSES - 1)) sel_cnt_r <= i_cnt[walk_chan];
  end

  assign sel_scan  = sel_valid_r && (sel_pass_r == '0);
  assign sel_quiet = sel_valid_r && quiet_on && (sel_pass_r < PASS_W'(QUIET_PASSES));
  assign sel_mac   = sel_valid_r && (sel_pass_r != '0) && det_on;
  assign sel_count = sel_valid_r && (sel_pass_r == PASS_W'(PASSES - 1));

  // QUIET INPUT
  mth_guard_det_quiet #(
      .M(M)
  ) u_quiet (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_on         (quiet_on),
      .i_thr        (quiet_thr_r),
      .i_frames     (i_frames),
      .i_half_frames(i_half_frames),
      .i_valid      (sel_quiet),
      .i_half       (sel_pass_r[0]),
      .i_chan       (sel_chan_r),
      .i_sum        (sel_sum_r),
      .i_sq         (sel_sq_r),
      .i_half_sum   (sel_half_sum_r),
      .i_half_sq    (sel_half_sq_r),
      .o_quiet      (quiet),
      .o_done       (quiet_done),
      .o_busy       (quiet_busy)
  );

  // OFFSET PLAUSIBILITY
  always_ff @(posedge i_clk) begin
    if (busy_r && tick_r == '0) limit_r <= LIMIT_W'(ofs_plaus_r) << l_log2_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_valid_r <= 1'b0;
      dabs_valid_r <= 1'b0;
    end else begin
      diff_valid_r <= sel_scan;
      dabs_valid_r <= diff_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_scan) diff_r <= DIFF_W'($signed(sel_sum_r)) - DIFF_W'($signed(i_sum[0]));
    if (diff_valid_r) dabs_r <= diff_r[DIFF_W-1] ? -diff_r : diff_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      ofs_r <= 1'b0;
    end else if (dabs_valid_r) begin
      if (dabs_r > DIFF_W'(limit_r)) ofs_r <= 1'b1;
    end
  end

  // POWER SUM
  // Split add with the upper half one cycle behind, resolved after the pass.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      sumq_lo_r    <= '0;
      sumq_hi_r    <= '0;
      sumq_carry_r <= 1'b0;
    end else if (sel_scan || sumq_carry_r) begin
      logic [  SUMQ_LO_W:0] low;
      logic [SUMQ_HI_W-1:0] high;
      low  = {1'b0, sumq_lo_r};
      high = sumq_hi_r + SUMQ_HI_W'(sumq_carry_r);
      if (sel_scan) begin
        low  = low + (SUMQ_LO_W + 1)'(sel_sq_r[SUMQ_LO_W-1:0]);
        high = high + SUMQ_HI_W'(sel_sq_r[STAT_SQ_W-1:SUMQ_LO_W]);
      end
      {sumq_carry_r, sumq_lo_r} <= low;
      sumq_hi_r <= high;
    end
  end

  always_ff @(posedge i_clk) begin
    if (busy_r && tick_r == TICK_W'(TICK_SUMQ)) begin
      sumq_r <= {sumq_hi_r + SUMQ_HI_W'(sumq_carry_r), sumq_lo_r};
    end
    if (busy_r && tick_r == TICK_W'(TICK_PPRIME)) begin
      pprime_r <= SCALE_WIDE_W'(sumq_r >> l_log2_r);
    end
  end

  // DETECTORS
  // T = DET_THR * P' * 2^(log2 M - 1), scaled while pass 1 starts.
  assign det_scale_start = busy_r && (tick_r == TICK_W'(TICK_DET_START));
  assign mac_round = 2'(sel_pass_r - PASS_W'(1));

  mth_guard_det_mac #(
      .M(M)
  ) u_mac (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_start),
      .i_valid    (sel_mac),
      .i_round    (mac_round),
      .i_chan     (sel_chan_r),
      .i_sum      (sel_sum_r),
      .i_alt      (sel_alt_r),
      .i_l_log2   (l_log2_r),
      .i_thr_start(det_scale_start),
      .i_det_thr  (det_thr_r),
      .i_power    (pprime_r),
      .o_hits     (mac_hits),
      .o_hit_valid(mac_hit_valid),
      .o_busy     (mac_busy)
  );

  // LOW R'SS
  // |R'ss| * 2^10 < RSS_THR * Q_1, with |R'ss| formed in two halves.
  assign rss_scale_start = busy_r && (tick_r == TICK_W'(TICK_RSS));

  assign r_ones_lo = i_r[ACC_W-1] ? ~i_r[R_LO_W-1:0] : i_r[R_LO_W-1:0];
  assign r_ones_hi = r_neg_r ? ~i_r[ACC_W-1:R_LO_W] : i_r[ACC_W-1:R_LO_W];

  always_ff @(posedge i_clk) begin
    if (rss_scale_start) begin
      r_neg_r <= i_r[ACC_W-1];
      {r_carry_r, r_lo_r} <= (R_LO_W + 1)'(r_ones_lo) + (R_LO_W + 1)'(i_r[ACC_W-1]);
    end
    if (busy_r && tick_r == TICK_W'(TICK_RSS + 1)) begin
      r_abs_r <= {r_ones_hi + R_HI_W'(r_carry_r), r_lo_r};
    end
  end

  mth_guard_det_scale #(
      .SHORT_W(RSS_THR_W),
      .WIDE_W (SCALE_WIDE_W),
      .CHUNK_W(16)
  ) u_rss_scale (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (rss_scale_start),
      .i_short  (rss_thr_r),
      .i_wide   (i_sq[0]),
      .o_done   (rss_scale_done),
      .o_product(rss_scale)
  );

  // The product exceeds the bound when product + ~bound carries out.
  assign rss_bound_n = ~{r_abs_r, RSS_SHIFT'(0)};

  assign rcmp_low = (RCMP_LO_W + 1)'(rss_scale[RCMP_LO_W-1:0])
      + (RCMP_LO_W + 1)'(rss_bound_n[RCMP_LO_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rcmp_valid_r <= 1'b0;
    end else begin
      rcmp_valid_r <= rss_scale_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rss_scale_done) begin
      rcmp_carry_r <= rcmp_low[RCMP_LO_W];
      rcmp_scale_hi_r <= rss_scale[SCALE_W-1:RCMP_LO_W];
      rcmp_bound_hi_r <= rss_bound_n[SCALE_W-1:RCMP_LO_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      rss_done_r <= 1'b0;
    end else if (rcmp_valid_r) begin
      rss_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      rss_r <= 1'b0;
    end else if (rcmp_valid_r && rss_on) begin
      logic [RCMP_HI_W:0] high;
      high = (RCMP_HI_W + 1)'(rcmp_scale_hi_r) + (RCMP_HI_W + 1)'(rcmp_bound_hi_r)
          + (RCMP_HI_W + 1)'(rcmp_carry_r);
      rss_r <= high[RCMP_HI_W];
    end
  end

  // CLIPPING
  // N < L - L/64
  always_ff @(posedge i_clk) begin
    if (busy_r && tick_r == '0) begin
      clip_limit_r <= (CNT_W'(1) << l_log2_r) - (CNT_W'(1) << (l_log2_r - LLOG_W'(CLIP_LOG2)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      clipped_r <= 1'b0;
    end else if (busy_r && tick_r == TICK_W'(1)) begin
      clipped_r <= i_frames < clip_limit_r;
    end
  end

  // FRAME BALANCE
  always_ff @(posedge i_clk) begin
    if (sel_count) begin
      if (sel_chan_r == '0 || sel_cnt_r < cnt_min_r) cnt_min_r <= sel_cnt_r;
      if (sel_chan_r == '0 || sel_cnt_r > cnt_max_r) cnt_max_r <= sel_cnt_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      frames_r <= 1'b0;
    end else if (busy_r && tick_r == TICK_W'(TICK_FRAMES)) begin
      frames_r <= (cnt_min_r < cnt_max_r - (cnt_max_r >> 3)) || (cnt_max_r == '0);
    end
  end

  // OUTPUTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freeze_r   <= '0;
      out_hits_r <= '0;
    end else if (finish) begin
      freeze_r.quiet           <= quiet;
      freeze_r.det_odd         <= |(mac_hits & M'({(M / 2) {2'b01}}));
      freeze_r.det_even        <= |(mac_hits & M'({(M / 2) {2'b10}}));
      freeze_r.ofs_implausible <= ofs_r;
      freeze_r.rss_low         <= rss_r;
      freeze_r.frames          <= frames_r;
      freeze_r.clipped         <= clipped_r;
      freeze_r.hold            <= 1'b0;
      out_hits_r               <= mac_hits;
    end
  end

  assign o_done   = done_r;
  assign o_freeze = freeze_r;
  assign o_hits   = out_hits_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (M != 4 && M != 8 && M != 16) begin : g_bad_m
    $error("mth_guard_det supports M = 4, 8 and 16");
  end

  if (START_CYCLE_MAX + DONE_LATENCY >= DECIDE_CYCLE) begin : g_late_done
    $error("mth_guard_det: o_done is not ready before DECIDE_CYCLE");
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_done_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##DONE_LATENCY o_done);
  a_inputs_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> $stable(
      i_sum
  ) && $stable(
      i_alt
  ) && $stable(
      i_sq
  ) && $stable(
      i_half_sum
  ) && $stable(
      i_half_sq
  ) && $stable(
      i_frames
  ) && $stable(
      i_half_frames
  ));
  a_late_inputs_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && tick_r >= TICK_W'(TICK_RSS) |-> $stable(
      i_r
  ) && $stable(
      i_cnt
  ));
  a_l_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> l_log2_r >= LLOG_W'(LLOG_MIN) && l_log2_r <= LLOG_W'(LLOG_MAX));
  a_finish_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> !mac_busy && !rcmp_valid_r
      && !quiet_busy && !dabs_valid_r);
  a_finish_after_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish && quiet_on |-> quiet_done);
  a_finish_after_energy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish && det_on |-> $past(
      mac_hit_valid
  ));
  a_finish_after_rss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> rss_done_r);
  a_hold_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_freeze.hold == 1'b0);

  // COVER POINTS
  c_quiet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && o_freeze.quiet);

  c_det_odd :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && o_freeze.det_odd);

  c_det_even :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && o_freeze.det_even);

  c_implausible :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && o_freeze.ofs_implausible);

  c_rss_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && o_freeze.rss_low);

  c_frames :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && o_freeze.frames);

  c_clipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_done && o_freeze.clipped);
`endif

endmodule
