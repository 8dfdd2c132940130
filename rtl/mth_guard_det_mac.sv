// Critical-frequency detectors: time-shared twiddle MAC lanes, energy squarer and threshold.
module mth_guard_det_mac
  import mth_pkg::*;
#(
    parameter int unsigned M = 8
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic                  i_valid,
    input  logic [           1:0] i_round,
    input  logic [ $clog2(M)-1:0] i_chan,
    input  logic [STAT_SUM_W-1:0] i_sum,
    input  logic [STAT_SUM_W-1:0] i_alt,
    input  logic [    LLOG_W-1:0] i_l_log2,
    input  logic                  i_thr_start,
    input  logic [ DET_THR_W-1:0] i_det_thr,
    input  logic [ STAT_SQ_W-1:0] i_power,
    output logic [         M-1:0] o_hits,
    output logic                  o_hit_valid,
    output logic                  o_busy
);

  localparam int unsigned CHAN_W = $clog2(M);
  localparam int unsigned MAC_LANES = M / 4;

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

  // THRESHOLD SCALE
  localparam int unsigned SCALE_WIDE_W = STAT_SQ_W;
  localparam int unsigned DSCALE_W = DET_THR_W + SCALE_WIDE_W;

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

  // DETECTOR THRESHOLD
  logic                                det_scale_done;
  logic [ DSCALE_W-1:0]                det_scale;
  logic                                thr_ready_r;
  logic                                thr_big_r;
  logic                                thr_big_top_r;  // for k = M
  logic [    CSA_W-1:0]                thr_neg_r;  // -T - 1
  logic [    CSA_W-1:0]                thr_neg_top_r;  // -(2T + 1) - 1

  // DETECTOR LANES
  logic [MAC_LANES-1:0][  PHASE_W-1:0] phase_nxt;
  logic                                v_valid_r;
  logic                                v_first_r;
  logic                                v_last_r;
  logic [          1:0]                v_round_r;
  logic [      V_W-1:0]                v_sum_r;
  logic [      V_W-1:0]                v_alt_r;
  logic [MAC_LANES-1:0][  PHASE_W-1:0] phase_r;
  logic                                op_valid_r;
  logic                                op_first_r;
  logic                                op_last_r;
  logic [          1:0]                op_round_r;
  logic [MAC_LANES-1:0][      V_W-1:0] op_v_r;
  logic [MAC_LANES-1:0][TWIDDLE_W-1:0] op_re_r;
  logic [MAC_LANES-1:0][TWIDDLE_W-1:0] op_im_r;
  logic                                mul_valid_r;
  logic                                mul_first_r;
  logic                                mul_last_r;
  logic [          1:0]                mul_round_r;
  logic [MAC_LANES-1:0][  MPROD_W-1:0] mul_re_r;
  logic [MAC_LANES-1:0][  MPROD_W-1:0] mul_im_r;
  logic                                acc_last_r;
  logic [          1:0]                acc_round_r;
  logic [MAC_LANES-1:0][     RE_W-1:0] acc_re_r;
  logic [MAC_LANES-1:0][     RE_W-1:0] acc_im_r;

  // ENERGIES
  logic [          1:0]                hold_round_r;
  logic [MAC_LANES-1:0][     RE_W-1:0] hold_re_r;
  logic [MAC_LANES-1:0][     RE_W-1:0] hold_im_r;
  logic                                seq_r;
  logic [   CHAN_W-1:0]                seq_index_r;  // lane and part, Im in bit 0
  logic [   CHAN_W-2:0]                seq_lane;
  logic                                sq_valid_r;
  logic                                sq_im_r;
  logic [      K_W-1:0]                sq_k_r;
  logic [     RE_W-1:0]                sq_x_r;
  logic                                pp_valid_r;
  logic                                pp_im_r;
  logic [      K_W-1:0]                pp_k_r;
  logic                                pp_top;
  logic [     HH_W-1:0]                pp_hh_r;
  logic [     HL_W-1:0]                pp_hl_r;
  logic [     LL_W-1:0]                pp_ll_r;
  logic [     HH_W-1:0]                re_hh_r;
  logic [     HL_W-1:0]                re_hl_r;
  logic [     LL_W-1:0]                re_ll_r;
  logic [          1:0][    CSA_W-1:0] level_1;
  logic [          1:0][    CSA_W-1:0] level_2;
  logic [          1:0][    CSA_W-1:0] level_3;
  logic                                cs_valid_r;
  logic [      K_W-1:0]                cs_k_r;
  logic [          1:0][    CSA_W-1:0] cs_r;
  logic                                cp_valid_r;
  logic [      K_W-1:0]                cp_k_r;
  logic                                cp_carry_r;
  logic [          1:0][ CPA_HI_W-1:0] cp_hi_r;
  logic [ CPA_HI_W-1:0]                cp_top;
  logic [        M-1:0]                hits_r;

  // DETECTOR THRESHOLD
  // T = DET_THR * P' * 2^(log2 M - 1). E_M is halved before its compare, so
  // k = M takes the bound 2T + 1 on the whole energy. A bound at or above
  // 2^(E_W - 1) exceeds every energy and only marks its detectors hit-free.
  mth_guard_det_scale #(
      .SHORT_W(DET_THR_W),
      .WIDE_W (SCALE_WIDE_W),
      .CHUNK_W(16)
  ) u_det_scale (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (i_thr_start),
      .i_short  (i_det_thr),
      .i_wide   (i_power),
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
      if (i_chan == '0) begin
        phase_nxt[lane] = '0;
      end else begin
        phase_nxt[lane] = phase_r[lane] + lane_step(i_round, lane);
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
      v_valid_r   <= i_valid;
      v_first_r   <= i_valid && (i_chan == '0);
      v_last_r    <= i_valid && (i_chan == CHAN_W'(M - 1));
      v_round_r   <= i_round;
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
    if (i_valid) begin
      v_sum_r <= V_W'($signed(i_sum) >>> i_l_log2);
      v_alt_r <= V_W'($signed(i_alt) >>> i_l_log2);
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

  // OUTPUTS
  assign o_hits = hits_r;
  assign o_hit_valid = cp_valid_r;
  assign o_busy = v_valid_r || op_valid_r || mul_valid_r || acc_last_r || seq_r || sq_valid_r
      || pp_valid_r || cs_valid_r || cp_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (M != 4 && M != 8 && M != 16) begin : g_bad_m
    $error("mth_guard_det_mac supports M = 4, 8 and 16");
  end

  // Each round's energies leave the hold registers before the next round.
  if (2 * MAC_LANES > M) begin : g_slow_squarer
    $error("mth_guard_det_mac: the squarer does not keep up with the lanes");
  end

  // value keeps its sign when cut to width bits
  function automatic logic fits_signed(logic [STAT_SUM_W-1:0] value, int unsigned width);
    logic [STAT_SUM_W-1:0] top;
    top = STAT_SUM_W'($signed(value) >>> (width - 1));
    return top == '0 || top == '1;
  endfunction

  a_threshold_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pp_valid_r && pp_im_r |-> thr_ready_r);
  a_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_last_r |-> !seq_r && !sq_valid_r);
  a_hit_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cp_valid_r |-> cp_k_r >= K_W'(1) && cp_k_r <= K_W'(M));
  a_mean_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> fits_signed(
      STAT_SUM_W'($signed(i_sum) >>> i_l_log2), V_W
  ) && fits_signed(
      STAT_SUM_W'($signed(i_alt) >>> i_l_log2), V_W
  ));
`endif

endmodule
