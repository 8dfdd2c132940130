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
    input  logic        [      1:0][STAT_SUM_W-1:0] i_half_sum,
    input  logic        [      1:0][ STAT_SQ_W-1:0] i_half_sq,
    input  logic        [ACC_W-1:0]                 i_r,
    input  logic        [CNT_W-1:0]                 i_frames,
    input  logic        [    M-1:0][     CNT_W-1:0] i_cnt,
    input  mth_cfg_t                                i_prev_cfg,
    output logic                                    o_done,
    output mth_freeze_t                             o_freeze,
    output logic        [    M-1:0]                 o_hits
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned CHAN_W = $clog2(M);

  // SCHEDULE
  // Pass 0 walks the channels for the offset check and the power sum, passes
  // 1 to 4 are the detector rounds, and the last pass also reads the counts.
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

  // QUIET CHECK WIDTHS
  // Each half holds at most L/2 frames of channel 1, which bounds both terms.
  localparam int unsigned HMEAN_W = OUT_W;
  localparam int unsigned HPOW_W = 2 * OUT_W - 1;
  localparam int unsigned AC_W = 2 * OUT_W;

  // OFFSET CHECK WIDTHS
  localparam int unsigned DIFF_W = STAT_SUM_W + 1;
  localparam int unsigned LIMIT_W = THR16_W + LLOG_MAX;
  localparam int unsigned CLIP_LOG2 = 6;  // at most L/64 frames may be lost

  // DETECTOR WIDTHS
  localparam int unsigned V_W = OUT_W;  // V'_c, at most L frames of 16-bit samples over L
  localparam int unsigned MPROD_W = V_W + TWIDDLE_W;
  localparam int unsigned RE_W = MPROD_W + CHAN_W;
  localparam int unsigned SPLIT_W = RE_W / 2;  // squarer low part
  localparam int unsigned HIGH_W = RE_W - SPLIT_W;
  localparam int unsigned HH_W = 2 * HIGH_W - 1;
  localparam int unsigned LL_W = 2 * SPLIT_W;
  localparam int unsigned HL_W = RE_W;
  localparam int unsigned E_W = 2 * RE_W;  // E_k < 2^(E_W - 1) + 1
  localparam int unsigned CSA_W = E_W + 1;
  localparam int unsigned CPA_LO_W = CSA_W / 2;
  localparam int unsigned CPA_HI_W = CSA_W - CPA_LO_W;
  localparam int unsigned DET_SHIFT = CHAN_W - 1;
  localparam int unsigned K_W = CHAN_W + 1;
  localparam int unsigned PHASE_W = 5;
  localparam int unsigned J_LOG2 = 4 - CHAN_W;  // J = 16 / M
  localparam int unsigned IM_OFFSET = 24;

  // SCALE UNITS AND R'SS CHECK
  localparam int unsigned SCALE_WIDE_W = STAT_SQ_W;
  localparam int unsigned DSCALE_W = DET_THR_W + SCALE_WIDE_W;
  localparam int unsigned SCALE_W = RSS_THR_W + SCALE_WIDE_W;
  localparam int unsigned SUMQ_W = STAT_SQ_W + CHAN_W;
  localparam int unsigned SUMQ_LO_W = SUMQ_W / 2;
  localparam int unsigned SUMQ_HI_W = SUMQ_W - SUMQ_LO_W;
  localparam int unsigned R_LO_W = ACC_W / 2;
  localparam int unsigned R_HI_W = ACC_W - R_LO_W;
  localparam int unsigned RSS_SHIFT = RSS_THR_W;
  localparam int unsigned RCMP_LO_W = SCALE_W / 2;
  localparam int unsigned RCMP_HI_W = SCALE_W - RCMP_LO_W;

  // TW[j] = round(256 cos(pi j / 16))
  localparam int TWIDDLE[32] = '{
      256,
      251,
      237,
      213,
      181,
      142,
      98,
      50,
      0,
      -50,
      -98,
      -142,
      -181,
      -213,
      -237,
      -251,
      -256,
      -251,
      -237,
      -213,
      -181,
      -142,
      -98,
      -50,
      0,
      50,
      98,
      142,
      181,
      213,
      237,
      251
  };

  function automatic logic [TWIDDLE_W-1:0] twiddle(logic [PHASE_W-1:0] index);
    return TWIDDLE_W'(TWIDDLE[index]);
  endfunction

  // Detector k of MAC lane in a round, and its twiddle step k * J mod 32
  function automatic logic [K_W-1:0] lane_k(logic [1:0] round, int unsigned lane);
    return K_W'(round) * K_W'(MAC_LANES) + K_W'(lane + 1);
  endfunction

  function automatic logic [PHASE_W-1:0] lane_step(logic [1:0] round, int unsigned lane);
    return PHASE_W'(lane_k(round, lane)) << J_LOG2;
  endfunction

  // Three-to-two compressor, carry already moved up one place.
  function automatic logic [1:0][CSA_W-1:0] compress(logic [CSA_W-1:0] a, logic [CSA_W-1:0] b,
                                                     logic [CSA_W-1:0] c);
    logic [1:0][CSA_W-1:0] result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // CONTROL
  logic                                          busy_r;
  logic        [      TICK_W-1:0]                tick_r;
  logic                                          finish;
  logic                                          done_r;
  logic        [      LLOG_W-1:0]                l_log2_r;
  logic        [     QUIET_W-1:0]                quiet_thr_r;
  logic        [   DET_THR_W-1:0]                det_thr_r;
  logic        [   RSS_THR_W-1:0]                rss_thr_r;
  logic        [     THR16_W-1:0]                ofs_plaus_r;
  logic                                          quiet_on;
  logic                                          det_on;
  logic                                          rss_on;

  // CHANNEL WALK
  logic                                          walk;
  logic        [      CHAN_W-1:0]                walk_chan;
  logic        [      PASS_W-1:0]                walk_pass;
  logic                                          sel_valid_r;
  logic        [      PASS_W-1:0]                sel_pass_r;
  logic        [      CHAN_W-1:0]                sel_chan_r;
  logic        [  STAT_SUM_W-1:0]                sel_sum_r;
  logic        [  STAT_SUM_W-1:0]                sel_alt_r;
  logic        [   STAT_SQ_W-1:0]                sel_sq_r;
  logic        [       CNT_W-1:0]                sel_cnt_r;
  logic                                          sel_scan;
  logic                                          sel_mac;
  logic                                          sel_count;

  // QUIET INPUT
  logic                                          hq_issue;
  logic                                          hq_half;
  logic        [  STAT_SUM_W-1:0]                hq_mean_full;
  logic        [   STAT_SQ_W-1:0]                hq_pow_full;
  logic                                          hq_valid_r;
  logic        [     HMEAN_W-1:0]                hq_mean_r;
  logic        [      HPOW_W-1:0]                hq_pow_r;
  logic                                          hq_sq_valid_r;
  logic        [      HPOW_W-1:0]                hq_sq_r;
  logic        [      HPOW_W-1:0]                hq_pow2_r;
  logic                                          ac_valid_r;
  logic        [        AC_W-1:0]                ac_r;
  logic                                          quiet_r;

  // OFFSET PLAUSIBILITY
  logic        [     LIMIT_W-1:0]                limit_r;
  logic                                          diff_valid_r;
  logic        [      DIFF_W-1:0]                diff_r;
  logic                                          dabs_valid_r;
  logic        [      DIFF_W-1:0]                dabs_r;
  logic                                          ofs_r;

  // POWER SUM AND DETECTOR THRESHOLD
  logic        [   SUMQ_LO_W-1:0]                sumq_lo_r;
  logic        [   SUMQ_HI_W-1:0]                sumq_hi_r;
  logic                                          sumq_carry_r;
  logic        [      SUMQ_W-1:0]                sumq_r;
  logic        [SCALE_WIDE_W-1:0]                pprime_r;
  logic                                          det_scale_start;
  logic                                          det_scale_done;
  logic        [    DSCALE_W-1:0]                det_scale;
  logic                                          thr_ready_r;
  logic                                          thr_big_r;
  logic                                          thr_big_top_r;  // for k = M
  logic        [       CSA_W-1:0]                thr_neg_r;  // -T - 1
  logic        [       CSA_W-1:0]                thr_neg_top_r;  // -(2T + 1) - 1

  // DETECTOR LANES
  logic        [   MAC_LANES-1:0][  PHASE_W-1:0] phase_nxt;
  logic                                          v_valid_r;
  logic                                          v_first_r;
  logic                                          v_last_r;
  logic        [             1:0]                v_round_r;
  logic        [         V_W-1:0]                v_sum_r;
  logic        [         V_W-1:0]                v_alt_r;
  logic        [   MAC_LANES-1:0][  PHASE_W-1:0] phase_r;
  logic                                          op_valid_r;
  logic                                          op_first_r;
  logic                                          op_last_r;
  logic        [             1:0]                op_round_r;
  logic        [   MAC_LANES-1:0][      V_W-1:0] op_v_r;
  logic        [   MAC_LANES-1:0][TWIDDLE_W-1:0] op_re_r;
  logic        [   MAC_LANES-1:0][TWIDDLE_W-1:0] op_im_r;
  logic                                          mul_valid_r;
  logic                                          mul_first_r;
  logic                                          mul_last_r;
  logic        [             1:0]                mul_round_r;
  logic        [   MAC_LANES-1:0][  MPROD_W-1:0] mul_re_r;
  logic        [   MAC_LANES-1:0][  MPROD_W-1:0] mul_im_r;
  logic                                          acc_last_r;
  logic        [             1:0]                acc_round_r;
  logic        [   MAC_LANES-1:0][     RE_W-1:0] acc_re_r;
  logic        [   MAC_LANES-1:0][     RE_W-1:0] acc_im_r;

  // ENERGIES
  logic        [             1:0]                hold_round_r;
  logic        [   MAC_LANES-1:0][     RE_W-1:0] hold_re_r;
  logic        [   MAC_LANES-1:0][     RE_W-1:0] hold_im_r;
  logic                                          seq_r;
  logic        [      CHAN_W-1:0]                seq_index_r;  // lane and part, Im in bit 0
  logic        [      CHAN_W-2:0]                seq_lane;
  logic                                          sq_valid_r;
  logic                                          sq_im_r;
  logic        [         K_W-1:0]                sq_k_r;
  logic        [        RE_W-1:0]                sq_x_r;
  logic                                          pp_valid_r;
  logic                                          pp_im_r;
  logic        [         K_W-1:0]                pp_k_r;
  logic                                          pp_top;
  logic        [        HH_W-1:0]                pp_hh_r;
  logic        [        HL_W-1:0]                pp_hl_r;
  logic        [        LL_W-1:0]                pp_ll_r;
  logic        [        HH_W-1:0]                re_hh_r;
  logic        [        HL_W-1:0]                re_hl_r;
  logic        [        LL_W-1:0]                re_ll_r;
  logic        [             1:0][    CSA_W-1:0] level_1;
  logic        [             1:0][    CSA_W-1:0] level_2;
  logic        [             1:0][    CSA_W-1:0] level_3;
  logic                                          cs_valid_r;
  logic        [         K_W-1:0]                cs_k_r;
  logic        [             1:0][    CSA_W-1:0] cs_r;
  logic                                          cp_valid_r;
  logic        [         K_W-1:0]                cp_k_r;
  logic                                          cp_carry_r;
  logic        [             1:0][ CPA_HI_W-1:0] cp_hi_r;
  logic        [    CPA_HI_W-1:0]                cp_top;
  logic        [           M-1:0]                hits_r;

  // LOW R'SS
  logic                                          r_neg_r;
  logic        [      R_LO_W-1:0]                r_lo_r;
  logic                                          r_carry_r;
  logic        [       ACC_W-1:0]                r_abs_r;
  logic                                          rss_scale_start;
  logic                                          rss_scale_done;
  logic        [     SCALE_W-1:0]                rss_scale;
  logic        [      R_LO_W-1:0]                r_ones_lo;
  logic        [      R_HI_W-1:0]                r_ones_hi;
  logic        [     SCALE_W-1:0]                rss_bound_n;
  logic        [     RCMP_LO_W:0]                rcmp_low;
  logic                                          rcmp_valid_r;
  logic                                          rcmp_carry_r;
  logic        [   RCMP_HI_W-1:0]                rcmp_scale_hi_r;
  logic        [   RCMP_HI_W-1:0]                rcmp_bound_hi_r;
  logic                                          rss_done_r;
  logic                                          rss_r;

  // CLIPPING
  logic        [       CNT_W-1:0]                clip_limit_r;
  logic                                          clipped_r;

  // FRAME BALANCE
  logic        [       CNT_W-1:0]                cnt_min_r;
  logic        [       CNT_W-1:0]                cnt_max_r;
  logic                                          frames_r;

  // OUTPUTS
  mth_freeze_t                                   freeze_r;
  logic        [           M-1:0]                out_hits_r;

  // Only L and the guard thresholds of the ended block are used.
  logic                                          unused_cfg;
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
  always_ff @(posedge i_clk) begin
    if (walk && (walk_pass == '0 || det_on)) sel_sum_r <= i_sum[walk_chan];
    if (walk && walk_pass != '0 && det_on) sel_alt_r <= i_alt[walk_chan];
    if (walk && walk_pass == '0) sel_sq_r <= i_sq[walk_chan];
    if (walk && walk_pass == PASS_W'(PASSES - 1)) sel_cnt_r <= i_cnt[walk_chan];
  end

  assign sel_scan     = sel_valid_r && (sel_pass_r == '0);
  assign sel_mac      = sel_valid_r && (sel_pass_r != '0) && det_on;
  assign sel_count    = sel_valid_r && (sel_pass_r == PASS_W'(PASSES - 1));

  // QUIET INPUT
  // AC_h = floor(Q1_h / 2^(l-1)) - floor(S1_h / 2^(l-1))^2, one half per cycle
  assign hq_issue     = busy_r && (tick_r < TICK_W'(HALVES));
  assign hq_half      = tick_r[0];
  assign hq_mean_full = $signed(i_half_sum[hq_half]) >>> (l_log2_r - LLOG_W'(1));
  assign hq_pow_full  = i_half_sq[hq_half] >> (l_log2_r - LLOG_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hq_valid_r    <= 1'b0;
      hq_sq_valid_r <= 1'b0;
      ac_valid_r    <= 1'b0;
    end else begin
      hq_valid_r    <= hq_issue;
      hq_sq_valid_r <= hq_valid_r;
      ac_valid_r    <= hq_sq_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hq_issue) begin
      hq_mean_r <= hq_mean_full[HMEAN_W-1:0];
      hq_pow_r  <= hq_pow_full[HPOW_W-1:0];
    end
    if (hq_valid_r) begin
      hq_sq_r   <= HPOW_W'($signed(hq_mean_r) * $signed(hq_mean_r));
      hq_pow2_r <= hq_pow_r;
    end
    if (hq_sq_valid_r) begin
      ac_r <= AC_W'(hq_pow2_r) - AC_W'(hq_sq_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      quiet_r <= 1'b0;
    end else if (ac_valid_r && quiet_on) begin
      if ($signed({ac_r[AC_W-1], ac_r}) < $signed({1'b0, quiet_thr_r})) quiet_r <= 1'b1;
    end
  end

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

  // DETECTOR THRESHOLD
  // T = DET_THR * P' * 2^(log2 M - 1). E_M is halved before its compare, so
  // k = M takes the bound 2T + 1 on the whole energy. A bound at or above
  // 2^(E_W - 1) exceeds every energy and only marks its detectors hit-free.
  assign det_scale_start = busy_r && (tick_r == TICK_W'(TICK_DET_START));

  mth_guard_det_scale #(
      .SHORT_W(DET_THR_W),
      .WIDE_W (SCALE_WIDE_W),
      .CHUNK_W(16)
  ) u_det_scale (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (det_scale_start),
      .i_short  (det_thr_r),
      .i_wide   (pprime_r),
      .o_done   (det_scale_done),
      .o_product(det_scale)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      thr_ready_r <= 1'b0;
    end else if (det_scale_done) begin
      thr_ready_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (det_scale_done) begin
      thr_big_r <= det_scale[DSCALE_W-1:E_W-1-DET_SHIFT] != '0;
      thr_big_top_r <= det_scale[DSCALE_W-1:E_W-2-DET_SHIFT] != '0;
      thr_neg_r <= ~CSA_W'({det_scale[E_W-2-DET_SHIFT:0], DET_SHIFT'(0)});
      thr_neg_top_r <= ~CSA_W'({det_scale[E_W-3-DET_SHIFT:0], DET_SHIFT'(0), 1'b1});
    end
  end

  // DETECTOR LANES
  // Lane i of round r forms Re_k and Im_k for k = r * MAC_LANES + i + 1, one
  // channel per cycle, with the twiddle phase k * c * J mod 32 kept as a sum.
  always_comb begin
    for (int lane = 0; lane < MAC_LANES; lane++) begin
      if (sel_chan_r == '0) begin
        phase_nxt[lane] = '0;
      end else begin
        phase_nxt[lane] = phase_r[lane] + lane_step(2'(sel_pass_r - PASS_W'(1)), lane);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_valid_r   <= 1'b0;
      v_first_r   <= 1'b0;
      v_last_r    <= 1'b0;
      v_round_r   <= '0;
      op_valid_r  <= 1'b0;
      op_first_r  <= 1'b0;
      op_last_r   <= 1'b0;
      op_round_r  <= '0;
      mul_valid_r <= 1'b0;
      mul_first_r <= 1'b0;
      mul_last_r  <= 1'b0;
      mul_round_r <= '0;
      acc_last_r  <= 1'b0;
      acc_round_r <= '0;
    end else begin
      v_valid_r   <= sel_mac;
      v_first_r   <= sel_mac && (sel_chan_r == '0);
      v_last_r    <= sel_mac && (sel_chan_r == CHAN_W'(M - 1));
      v_round_r   <= 2'(sel_pass_r - PASS_W'(1));
      op_valid_r  <= v_valid_r;
      op_first_r  <= v_first_r;
      op_last_r   <= v_last_r;
      op_round_r  <= v_round_r;
      mul_valid_r <= op_valid_r;
      mul_first_r <= op_first_r;
      mul_last_r  <= op_last_r;
      mul_round_r <= op_round_r;
      acc_last_r  <= mul_last_r;
      acc_round_r <= mul_round_r;
    end
  end

  // V'_c = floor(V_c / 2^l)
  always_ff @(posedge i_clk) begin
    if (sel_mac) begin
      v_sum_r <= V_W'($signed(sel_sum_r) >>> l_log2_r);
      v_alt_r <= V_W'($signed(sel_alt_r) >>> l_log2_r);
      phase_r <= phase_nxt;
    end
  end

  // V_c is A_c for odd k and S_c for even k.
  always_ff @(posedge i_clk) begin
    if (v_valid_r) begin
      for (int lane = 0; lane < MAC_LANES; lane++) begin
        op_v_r[lane]  <= lane_k(v_round_r, lane) % 2 == 1 ? v_alt_r : v_sum_r;
        op_re_r[lane] <= twiddle(phase_r[lane]);
        op_im_r[lane] <= twiddle(phase_r[lane] + PHASE_W'(IM_OFFSET));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_valid_r) begin
      for (int lane = 0; lane < MAC_LANES; lane++) begin
        mul_re_r[lane] <= $signed(op_v_r[lane]) * $signed(op_re_r[lane]);
        mul_im_r[lane] <= $signed(op_v_r[lane]) * $signed(op_im_r[lane]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mul_valid_r) begin
      for (int lane = 0; lane < MAC_LANES; lane++) begin
        acc_re_r[lane] <= (mul_first_r ? '0 : acc_re_r[lane]) + RE_W'($signed(mul_re_r[lane]));
        acc_im_r[lane] <= (mul_first_r ? '0 : acc_im_r[lane]) + RE_W'($signed(mul_im_r[lane]));
      end
    end
  end

  // ROUND RESULTS
  // The next round overwrites the accumulators a cycle after the last channel,
  // so each round's results wait here for the squarer.
  always_ff @(posedge i_clk) begin
    if (acc_last_r) begin
      hold_round_r <= acc_round_r;
      hold_re_r    <= acc_re_r;
      hold_im_r    <= acc_im_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r       <= 1'b0;
      seq_index_r <= '0;
    end else if (acc_last_r) begin
      seq_r       <= 1'b1;
      seq_index_r <= '0;
    end else if (seq_r) begin
      seq_r       <= seq_index_r != CHAN_W'(2 * MAC_LANES - 1);
      seq_index_r <= seq_index_r + CHAN_W'(1);
    end
  end

  // ENERGY SQUARER
  // x^2 = hh * 2^(2 SPLIT_W) + hl * 2^(SPLIT_W + 1) + ll from three products
  // of at most 16 x 16 bits. Re_k and Im_k follow each other.
  assign seq_lane = seq_index_r[CHAN_W-1:1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_valid_r <= 1'b0;
      pp_valid_r <= 1'b0;
      cs_valid_r <= 1'b0;
      cp_valid_r <= 1'b0;
    end else begin
      sq_valid_r <= seq_r;
      pp_valid_r <= sq_valid_r;
      cs_valid_r <= pp_valid_r && pp_im_r;
      cp_valid_r <= cs_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_r) begin
      sq_im_r <= seq_index_r[0];
      sq_k_r  <= lane_k(hold_round_r, 0) + K_W'(seq_lane);
      sq_x_r  <= seq_index_r[0] ? hold_im_r[seq_lane] : hold_re_r[seq_lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (sq_valid_r) begin
      logic signed [HIGH_W-1:0] high;
      logic signed [ SPLIT_W:0] low;
      high = $signed(sq_x_r[RE_W-1:SPLIT_W]);
      low  = $signed({1'b0, sq_x_r[SPLIT_W-1:0]});
      pp_im_r <= sq_im_r;
      pp_k_r  <= sq_k_r;
      pp_hh_r <= HH_W'(high * high);
      pp_hl_r <= HL_W'(high * low);
      pp_ll_r <= sq_x_r[SPLIT_W-1:0] * sq_x_r[SPLIT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (pp_valid_r && !pp_im_r) begin
      re_hh_r <= pp_hh_r;
      re_hl_r <= pp_hl_r;
      re_ll_r <= pp_ll_r;
    end
  end

  // E_k - T - 1 in carry-save form, hit when it is not negative
  assign pp_top = pp_k_r == K_W'(M);

  assign level_1 = compress(
      CSA_W'({
        re_hh_r, re_ll_r
      }),
      CSA_W'({
        pp_hh_r, pp_ll_r
      }),
      CSA_W'({
        {(CSA_W - HL_W - SPLIT_W - 1) {re_hl_r[HL_W-1]}}, re_hl_r, (SPLIT_W + 1)'(0)
      })
  );
  assign level_2 = compress(
      level_1[0],
      level_1[1],
      CSA_W'({
        {(CSA_W - HL_W - SPLIT_W - 1) {pp_hl_r[HL_W-1]}}, pp_hl_r, (SPLIT_W + 1)'(0)
      })
  );
  assign level_3 = compress(level_2[0], level_2[1], pp_top ? thr_neg_top_r : thr_neg_r);

  always_ff @(posedge i_clk) begin
    if (pp_valid_r && pp_im_r) begin
      cs_k_r <= pp_k_r;
      cs_r   <= level_3;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cs_valid_r) begin
      logic [CPA_LO_W:0] low;
      low = (CPA_LO_W + 1)'(cs_r[0][CPA_LO_W-1:0]) + (CPA_LO_W + 1)'(cs_r[1][CPA_LO_W-1:0]);
      cp_k_r     <= cs_k_r;
      cp_carry_r <= low[CPA_LO_W];
      cp_hi_r[0] <= cs_r[0][CSA_W-1:CPA_LO_W];
      cp_hi_r[1] <= cs_r[1][CSA_W-1:CPA_LO_W];
    end
  end

  assign cp_top = cp_hi_r[0] + cp_hi_r[1] + CPA_HI_W'(cp_carry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      hits_r <= '0;
    end else if (cp_valid_r) begin
      hits_r[CHAN_W'(cp_k_r-K_W'(1))] <= !cp_top[CPA_HI_W-1] &&
          !(cp_k_r == K_W'(M) ? thr_big_top_r : thr_big_r);
    end
  end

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
      freeze_r.quiet           <= quiet_r;
      freeze_r.det_odd         <= |(hits_r & M'({(M / 2) {2'b01}}));
      freeze_r.det_even        <= |(hits_r & M'({(M / 2) {2'b10}}));
      freeze_r.ofs_implausible <= ofs_r;
      freeze_r.rss_low         <= rss_r;
      freeze_r.frames          <= frames_r;
      freeze_r.clipped         <= clipped_r;
      freeze_r.hold            <= 1'b0;
      out_hits_r               <= hits_r;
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

  // Each round's energies leave the hold registers before the next round.
  if (2 * MAC_LANES > M) begin : g_slow_squarer
    $error("mth_guard_det: the squarer does not keep up with the lanes");
  end

  // value keeps its sign when cut to width bits
  function automatic logic fits_signed(logic [STAT_SUM_W-1:0] value, int unsigned width);
    logic [STAT_SUM_W-1:0] top;
    top = STAT_SUM_W'($signed(value) >>> (width - 1));
    return top == '0 || top == '1;
  endfunction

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
  a_threshold_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pp_valid_r && pp_im_r |-> thr_ready_r);
  a_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_last_r |-> !seq_r && !sq_valid_r);
  a_finish_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> !seq_r && !sq_valid_r &&
      !pp_valid_r && !cs_valid_r && !cp_valid_r && !rcmp_valid_r && !ac_valid_r && !dabs_valid_r);
  a_finish_after_energy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish && det_on |-> $past(cp_valid_r));
  a_finish_after_rss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> rss_done_r);
  a_hit_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cp_valid_r |-> cp_k_r >= K_W'(1) && cp_k_r <= K_W'(M));

  // The narrow terms rely on every window half holding at most L/2 frames
  // of channel 1 and the window at most L frames per channel.
  a_half_mean_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hq_issue |-> fits_signed(
      hq_mean_full, HMEAN_W
  ));
  a_half_power_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hq_issue |-> hq_pow_full >> HPOW_W == '0);
  a_mean_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_mac |-> fits_signed(
      STAT_SUM_W'($signed(sel_sum_r) >>> l_log2_r), V_W
  ) && fits_signed(
      STAT_SUM_W'($signed(sel_alt_r) >>> l_log2_r), V_W
  ));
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
