// Gain and offset statistics of whole frames, their block registers and the loop steps.
module mth_gainoff
  import mth_pkg::*;
#(
    parameter int unsigned M = 8
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic      [  2*M-1:0][      OUT_W-1:0] i_y,
    input  logic      [  2*M-1:0]                  i_ovr,
    input  mth_side_t                              i_side,
    input  mth_cfg_t                               i_prev_cfg,
    output logic                                   o_stat_done,
    output logic      [    M-1:0][ STAT_SUM_W-1:0] o_sum,
    output logic      [    M-1:0][ STAT_SUM_W-1:0] o_alt,
    output logic      [    M-1:0][  STAT_SQ_W-1:0] o_sq,
    output logic      [CNT_W-1:0]                  o_frames,
    output logic      [CNT_W-1:0]                  o_half_frames,
    output logic      [    M-1:0][ STAT_SUM_W-1:0] o_half_sum,
    output logic      [    M-1:0][  STAT_SQ_W-1:0] o_half_sq,
    output logic                                   o_step_done,
    output logic      [    M-1:0][ OFS_STEP_W-1:0] o_ofs_step,
    output logic      [    M-1:0][GAIN_STEP_W-1:0] o_gain_step
);

  localparam int unsigned GROUPS = 2;
  localparam int unsigned CHAN_W = $clog2(M);
  localparam int unsigned PAIR_W = OUT_W + 1;  // sum or difference of the two groups
  localparam int unsigned SQ_W = 2 * OUT_W - 1;  // y^2, at most 2^30
  localparam int unsigned SQ_PAIR_W = SQ_W + 1;
  localparam int unsigned INC_W = 2;  // frames per cycle

  // The 48-bit sums of squares add in two halves, the upper one a cycle behind.
  localparam int unsigned SQ_LO_W = STAT_SQ_W / 2;
  localparam int unsigned SQ_HI_W = STAT_SQ_W - SQ_LO_W;

  // PROPOSAL WIDTHS
  localparam int unsigned DIFF_W = STAT_SUM_W + 1;  // S_c - S_1
  localparam int unsigned GDIFF_W = STAT_SQ_W + 1;  // Q_1 - Q_c
  localparam int unsigned GDIFF_HI_W = GDIFF_W - SQ_LO_W;
  localparam int unsigned LEAD_W = $clog2(STAT_SQ_W);
  localparam int unsigned OFS_SHIFT_W = LLOG_W;  // sh = l + k_off - 10, 0 to 12
  localparam int unsigned GAIN_SHIFT_W = LEAD_W + 1;  // e + k_gain, at most 62
  localparam int unsigned GAIN_PRE = GAIN_FRAC + 1;  // g is scaled up so one right shift covers s <= 0
  localparam int unsigned GAIN_WIDE_W = GDIFF_W + GAIN_PRE;
  localparam int unsigned OFS_WIDE_W = DIFF_W + 1;  // twice S_c - S_1, so sh = 0 needs no case of its own
  localparam int unsigned OFS_Z_W = OFS_STEP_W + 2;  // before the final halving and saturation
  localparam int unsigned GAIN_Z_W = GAIN_STEP_W + 2;

  // LATENCIES
  localparam int unsigned DONE_DELAY = 5;  // last window cycle at the tap to o_stat_done
  localparam int unsigned PREP_CYCLES = 2;  // leading one, then the shift amounts
  localparam int unsigned WALK_STAGES = 5;  // select, low difference, high difference, shift, round
  localparam int unsigned STEP_DELAY = PREP_CYCLES + (M - 1) + WALK_STAGES - 1;
  localparam int unsigned STAT_DONE_BUDGET = 40;

  // Saturating rounding step: floor((z + 1) / 2) clamped to width bits.
  function automatic logic [OFS_STEP_W-1:0] round_ofs(logic [OFS_Z_W-1:0] z);
    logic [OFS_Z_W:0] half;
    half = ({z[OFS_Z_W-1], z} + (OFS_Z_W + 1)'(1)) >> 1;
    if (half[OFS_Z_W-1:OFS_STEP_W-1] != '0 && half[OFS_Z_W-1:OFS_STEP_W-1] != '1) begin
      return {half[OFS_Z_W-1], {(OFS_STEP_W - 1) {!half[OFS_Z_W-1]}}};
    end
    return half[OFS_STEP_W-1:0];
  endfunction

  function automatic logic [GAIN_STEP_W-1:0] round_gain(logic [GAIN_Z_W-1:0] z);
    logic [GAIN_Z_W:0] half;
    half = ({z[GAIN_Z_W-1], z} + (GAIN_Z_W + 1)'(1)) >> 1;
    if (half[GAIN_Z_W-1:GAIN_STEP_W-1] != '0 && half[GAIN_Z_W-1:GAIN_STEP_W-1] != '1) begin
      return {half[GAIN_Z_W-1], {(GAIN_STEP_W - 1) {!half[GAIN_Z_W-1]}}};
    end
    return half[GAIN_STEP_W-1:0];
  endfunction

  function automatic logic [LEAD_W-1:0] leading_one(logic [STAT_SQ_W-1:0] value);
    logic [LEAD_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < STAT_SQ_W; bit_index++) begin
      if (value[bit_index]) position = LEAD_W'(bit_index);
    end
    return position;
  endfunction

  // FRAME SELECTION
  logic [      GROUPS-1:0]                             take;
  logic [      GROUPS-1:0]                             whole;
  logic [      GROUPS-1:0]                             inc_nxt;

  // TAP STAGE
  logic [      GROUPS-1:0]                             tap_inc_r;
  logic                                                tap_late_r;
  logic                                                tap_last_r;
  logic [      GROUPS-1:0][          M-1:0][OUT_W-1:0] tap_y_r;

  // PRODUCT STAGE
  logic [      GROUPS-1:0]                             prod_inc_r;
  logic                                                prod_any_r;
  logic                                                prod_late_r;
  logic                                                prod_last_r;
  logic [       INC_W-1:0]                             prod_frames_r;
  logic [      GROUPS-1:0][          M-1:0][ SQ_W-1:0] prod_sq_r;
  logic [           M-1:0][     PAIR_W-1:0]            prod_sum_r;
  logic [           M-1:0][     PAIR_W-1:0]            prod_alt_r;

  // SQUARE PAIR STAGE
  logic                                                pair_any_r;
  logic                                                pair_late_r;
  logic                                                pair_last_r;
  logic [           M-1:0][  SQ_PAIR_W-1:0]            pair_sq_r;

  // ACCUMULATORS
  logic                                                flush_r;
  logic [           M-1:0][ STAT_SUM_W-1:0]            sum_acc_r;
  logic [           M-1:0][ STAT_SUM_W-1:0]            alt_acc_r;
  logic [       CNT_W-1:0]                             frames_acc_r;
  logic [           M-1:0][    SQ_LO_W-1:0]            sq_lo_r;
  logic [           M-1:0][    SQ_HI_W-1:0]            sq_hi_r;
  logic [           M-1:0]                             sq_carry_r;
  logic [           M-1:0][    SQ_HI_W-1:0]            sq_hi_carried;
  logic [           M-1:0][  STAT_SQ_W-1:0]            sq_total;

  // FIRST-HALF SNAPSHOTS
  logic                                                sum_edge;
  logic                                                sq_edge_r;
  logic [           M-1:0][ STAT_SUM_W-1:0]            half_sum_r;
  logic [           M-1:0][  STAT_SQ_W-1:0]            half_sq_r;
  logic [       CNT_W-1:0]                             half_frames_r;

  // BLOCK REGISTERS
  logic                                                done_r;
  logic [           M-1:0][ STAT_SUM_W-1:0]            blk_sum_r;
  logic [           M-1:0][ STAT_SUM_W-1:0]            blk_alt_r;
  logic [           M-1:0][  STAT_SQ_W-1:0]            blk_sq_r;
  logic [       CNT_W-1:0]                             blk_frames_r;
  logic [      LLOG_W-1:0]                             l_log2_r;
  logic [    KSHIFT_W-1:0]                             k_off_r;
  logic [    KSHIFT_W-1:0]                             k_gain_r;

  // PROPOSAL CONTROL
  logic                                                prep_r;
  logic [      LEAD_W-1:0]                             lead_r;
  logic                                                q1_zero_r;
  logic [ OFS_SHIFT_W-1:0]                             ofs_shift_r;
  logic [GAIN_SHIFT_W-1:0]                             gain_shift_r;
  logic                                                walk_r;
  logic [      CHAN_W-1:0]                             walk_chan_r;

  // PROPOSAL DATAPATH
  logic                                                sel_valid_r;
  logic [      CHAN_W-1:0]                             sel_chan_r;
  logic [  STAT_SUM_W-1:0]                             sel_sum_r;
  logic [   STAT_SQ_W-1:0]                             sel_sq_r;
  logic                                                diff_valid_r;
  logic [      CHAN_W-1:0]                             diff_chan_r;
  logic [      DIFF_W-1:0]                             diff_r;
  logic [       SQ_LO_W:0]                             gdiff_lo_r;  // with the borrow on top
  logic [     SQ_HI_W-1:0]                             gdiff_sq_hi_r;
  logic                                                full_valid_r;
  logic [      CHAN_W-1:0]                             full_chan_r;
  logic [      DIFF_W-1:0]                             full_diff_r;
  logic [     GDIFF_W-1:0]                             full_gdiff_r;
  logic [  GDIFF_HI_W-1:0]                             gdiff_hi;
  logic [  OFS_WIDE_W-1:0]                             ofs_shifted;
  logic [ GAIN_WIDE_W-1:0]                             gain_shifted;
  logic                                                clamp_valid_r;
  logic [      CHAN_W-1:0]                             clamp_chan_r;
  logic [     OFS_Z_W-1:0]                             ofs_z_r;
  logic [    GAIN_Z_W-1:0]                             gain_z_r;
  logic                                                step_done_r;
  logic [           M-1:1][ OFS_STEP_W-1:0]            ofs_step_r;
  logic [           M-1:1][GAIN_STEP_W-1:0]            gain_step_r;

  // The commit and bypass fields and the valid bit are not used here.
  logic                                                unused_side;
  assign unused_side = ^{i_side.valid, i_side.bypass, i_side.commit_g0, i_side.commit_g1};

  // Only the loop fields and L of the ended block are used.
  logic unused_cfg;
  assign unused_cfg = ^i_prev_cfg;

  // WHOLE FRAMES
  assign take[0] = i_side.est && i_side.acc_g0;
  assign take[1] = i_side.est && i_side.acc_g1;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      whole[group] = i_side.clean && !(|i_ovr[group*M+:M]);
    end
  end

  assign inc_nxt = take & whole;

  // TAP STAGE
  // The squarer operands load only for frames that enter the sums, so the
  // squarers hold still outside the window.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_inc_r  <= '0;
      tap_late_r <= 1'b0;
      tap_last_r <= 1'b0;
    end else begin
      tap_inc_r  <= inc_nxt;
      tap_late_r <= i_side.late;
      tap_last_r <= i_side.blk_last;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      if (inc_nxt[group]) tap_y_r[group] <= i_y[group*M+:M];
    end
  end

  // SQUARES, GROUP SUM AND GROUP DIFFERENCE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_inc_r    <= '0;
      prod_any_r    <= 1'b0;
      prod_late_r   <= 1'b0;
      prod_last_r   <= 1'b0;
      prod_frames_r <= '0;
    end else begin
      prod_inc_r    <= tap_inc_r;
      prod_any_r    <= |tap_inc_r;
      prod_late_r   <= tap_late_r;
      prod_last_r   <= tap_last_r;
      prod_frames_r <= INC_W'(tap_inc_r[0]) + INC_W'(tap_inc_r[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      if (tap_inc_r[group]) begin
        for (int chan = 0; chan < M; chan++) begin
          prod_sq_r[group][chan] <=
              SQ_W'($signed(tap_y_r[group][chan]) * $signed(tap_y_r[group][chan]));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (|tap_inc_r) begin
      for (int chan = 0; chan < M; chan++) begin
        logic [PAIR_W-1:0] even;
        logic [PAIR_W-1:0] odd;
        even = tap_inc_r[0] ? PAIR_W'($signed(tap_y_r[0][chan])) : '0;
        odd  = tap_inc_r[1] ? PAIR_W'($signed(tap_y_r[1][chan])) : '0;
        prod_sum_r[chan] <= even + odd;
        prod_alt_r[chan] <= even - odd;
      end
    end
  end

  // SUM OF SQUARES OF BOTH GROUPS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_any_r  <= 1'b0;
      pair_late_r <= 1'b0;
      pair_last_r <= 1'b0;
    end else begin
      pair_any_r  <= prod_any_r;
      pair_late_r <= prod_late_r;
      pair_last_r <= prod_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_any_r) begin
      for (int chan = 0; chan < M; chan++) begin
        pair_sq_r[chan] <= (prod_inc_r[0] ? SQ_PAIR_W'(prod_sq_r[0][chan]) : '0) +
            (prod_inc_r[1] ? SQ_PAIR_W'(prod_sq_r[1][chan]) : '0);
      end
    end
  end

  // LINEAR SUMS AND FRAME COUNT
  // They take their terms a cycle before the squares and then hold until
  // the flush, because no window starts within G cycles of a block end.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush_r) begin
      sum_acc_r    <= '0;
      alt_acc_r    <= '0;
      frames_acc_r <= '0;
    end else if (prod_any_r) begin
      for (int chan = 0; chan < M; chan++) begin
        sum_acc_r[chan] <= sum_acc_r[chan] + STAT_SUM_W'($signed(prod_sum_r[chan]));
        alt_acc_r[chan] <= alt_acc_r[chan] + STAT_SUM_W'($signed(prod_alt_r[chan]));
      end
      frames_acc_r <= frames_acc_r + CNT_W'(prod_frames_r);
    end
  end

  // SUMS OF SQUARES
  always_comb begin
    for (int chan = 0; chan < M; chan++) begin
      sq_hi_carried[chan] = sq_hi_r[chan] + SQ_HI_W'(sq_carry_r[chan]);
      sq_total[chan] = {sq_hi_carried[chan], sq_lo_r[chan]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush_r) begin
      sq_lo_r    <= '0;
      sq_hi_r    <= '0;
      sq_carry_r <= '0;
    end else begin
      for (int chan = 0; chan < M; chan++) begin
        logic [  SQ_LO_W:0] low;
        logic [SQ_HI_W-1:0] high;
        low  = {1'b0, sq_lo_r[chan]};
        high = sq_hi_carried[chan];
        if (pair_any_r) begin
          low  = low + (SQ_LO_W + 1)'(pair_sq_r[chan][SQ_LO_W-1:0]);
          high = high + SQ_HI_W'(pair_sq_r[chan][SQ_PAIR_W-1:SQ_LO_W]);
        end
        if (pair_any_r || sq_carry_r[chan]) begin
          {sq_carry_r[chan], sq_lo_r[chan]} <= low;
          sq_hi_r[chan] <= high;
        end
      end
    end
  end

  // FIRST-HALF SNAPSHOTS
  // The running sums are copied where the window's second half reaches each
  // accumulator, the linear sums and the frame count a cycle before the
  // squares. The second half is the block sum minus this copy, formed by
  // mth_guard_det.
  assign sum_edge = prod_late_r && !pair_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_edge_r <= 1'b0;
    end else begin
      sq_edge_r <= sum_edge;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_sum_r    <= '0;
      half_frames_r <= '0;
    end else if (sum_edge) begin
      half_sum_r    <= sum_acc_r;
      half_frames_r <= frames_acc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_sq_r <= '0;
    end else if (sq_edge_r) begin
      half_sq_r <= sq_total;
    end
  end

  // BLOCK REGISTERS
  // The flush cycle adds the last pending carry of the squares on the way in.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
      done_r  <= 1'b0;
    end else begin
      flush_r <= pair_last_r;
      done_r  <= flush_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_sum_r    <= '0;
      blk_alt_r    <= '0;
      blk_sq_r     <= '0;
      blk_frames_r <= '0;
      l_log2_r     <= LLOG_W'(LLOG_MIN);
      k_off_r      <= '0;
      k_gain_r     <= '0;
    end else if (flush_r) begin
      blk_sum_r    <= sum_acc_r;
      blk_alt_r    <= alt_acc_r;
      blk_frames_r <= frames_acc_r;
      blk_sq_r     <= sq_total;
      l_log2_r     <= i_prev_cfg.l_log2;
      k_off_r      <= i_prev_cfg.loop.k_off;
      k_gain_r     <= i_prev_cfg.loop.k_gain;
    end
  end

  // PROPOSAL SEQUENCE
  // Leading one of Q_1, then the shift amounts, then one channel per cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep_r      <= 1'b0;
      walk_r      <= 1'b0;
      walk_chan_r <= '0;
    end else begin
      prep_r <= done_r;
      if (prep_r) begin
        walk_r      <= 1'b1;
        walk_chan_r <= CHAN_W'(1);
      end else if (walk_r) begin
        walk_r      <= walk_chan_r != CHAN_W'(M - 1);
        walk_chan_r <= walk_chan_r + CHAN_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_r) begin
      lead_r    <= leading_one(blk_sq_r[0]);
      q1_zero_r <= blk_sq_r[0] == '0;
    end
    if (prep_r) begin
      ofs_shift_r  <= OFS_SHIFT_W'(l_log2_r) + OFS_SHIFT_W'(k_off_r) - OFS_SHIFT_W'(OFS_FRAC + OFS_STATE_FRAC);
      gain_shift_r <= GAIN_SHIFT_W'(lead_r) + GAIN_SHIFT_W'(k_gain_r);
    end
  end

  // CHANNEL SELECT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r   <= 1'b0;
      diff_valid_r  <= 1'b0;
      full_valid_r  <= 1'b0;
      clamp_valid_r <= 1'b0;
    end else begin
      sel_valid_r   <= walk_r;
      diff_valid_r  <= sel_valid_r;
      full_valid_r  <= diff_valid_r;
      clamp_valid_r <= full_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_r) begin
      sel_chan_r <= walk_chan_r;
      sel_sum_r  <= blk_sum_r[walk_chan_r];
      sel_sq_r   <= blk_sq_r[walk_chan_r];
    end
  end

  // DIFFERENCES TO CHANNEL 1
  always_ff @(posedge i_clk) begin
    if (sel_valid_r) begin
      diff_chan_r <= sel_chan_r;
      diff_r <= DIFF_W'($signed(sel_sum_r)) - DIFF_W'($signed(blk_sum_r[0]));
      gdiff_lo_r <= {1'b0, blk_sq_r[0][SQ_LO_W-1:0]} - {1'b0, sel_sq_r[SQ_LO_W-1:0]};
      gdiff_sq_hi_r <= sel_sq_r[STAT_SQ_W-1:SQ_LO_W];
    end
  end

  assign gdiff_hi = GDIFF_HI_W'(blk_sq_r[0][STAT_SQ_W-1:SQ_LO_W]) - GDIFF_HI_W'(gdiff_sq_hi_r)
      - GDIFF_HI_W'(gdiff_lo_r[SQ_LO_W]);

  always_ff @(posedge i_clk) begin
    if (diff_valid_r) begin
      full_chan_r  <= diff_chan_r;
      full_diff_r  <= diff_r;
      full_gdiff_r <= {gdiff_hi, gdiff_lo_r[SQ_LO_W-1:0]};
    end
  end

  // SHIFT AND CLAMP
  // A clamp to two bits above the step width keeps the saturated result of
  // the rounding step exact.
  assign ofs_shifted  = $signed({full_diff_r, 1'b0}) >>> ofs_shift_r;
  assign gain_shifted = $signed({full_gdiff_r, GAIN_PRE'(0)}) >>> gain_shift_r;

  always_ff @(posedge i_clk) begin
    if (full_valid_r) begin
      clamp_chan_r <= full_chan_r;
      if ($signed(ofs_shifted) > $signed(OFS_WIDE_W'((1 << (OFS_Z_W - 1)) - 1))) begin
        ofs_z_r <= {1'b0, {(OFS_Z_W - 1) {1'b1}}};
      end else if ($signed(ofs_shifted) < -$signed(OFS_WIDE_W'(1 << (OFS_Z_W - 1)))) begin
        ofs_z_r <= {1'b1, {(OFS_Z_W - 1) {1'b0}}};
      end else begin
        ofs_z_r <= ofs_shifted[OFS_Z_W-1:0];
      end
      if (gain_shifted[GAIN_WIDE_W-1:GAIN_Z_W-1] != '0 && gain_shifted[GAIN_WIDE_W-1:GAIN_Z_W-1] != '1) begin
        gain_z_r <= gain_shifted[GAIN_WIDE_W-1] ? {1'b1, {(GAIN_Z_W - 1) {1'b0}}} :
            {1'b0, {(GAIN_Z_W - 1) {1'b1}}};
      end else begin
        gain_z_r <= gain_shifted[GAIN_Z_W-1:0];
      end
    end
  end

  // ROUND AND SATURATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_done_r <= 1'b0;
      ofs_step_r  <= '0;
      gain_step_r <= '0;
    end else begin
      step_done_r <= clamp_valid_r && (clamp_chan_r == CHAN_W'(M - 1));
      if (clamp_valid_r) begin
        ofs_step_r[clamp_chan_r]  <= round_ofs(ofs_z_r);
        gain_step_r[clamp_chan_r] <= q1_zero_r ? '0 : round_gain(gain_z_r);
      end
    end
  end

  // OUTPUTS
  assign o_stat_done = done_r;
  assign o_sum = blk_sum_r;
  assign o_alt = blk_alt_r;
  assign o_sq = blk_sq_r;
  assign o_frames = blk_frames_r;
  assign o_half_frames = half_frames_r;
  assign o_half_sum = half_sum_r;
  assign o_half_sq = half_sq_r;
  assign o_step_done = step_done_r;
  assign o_ofs_step = {ofs_step_r, OFS_STEP_W'(0)};
  assign o_gain_step = {gain_step_r, GAIN_STEP_W'(0)};

  // ASSERTIONS
`ifndef SYNTHESIS
  if (M != 4 && M != 8 && M != 16) begin : g_bad_m
    $error("mth_gainoff supports M = 4, 8 and 16");
  end

  // The tap trails the block boundary by less than LAT_MAX cycles.
  if (DONE_DELAY > STAT_DONE_BUDGET || LAT_MAX + DONE_DELAY + STEP_DELAY >= DECIDE_CYCLE)
  begin : g_late_steps
    $error("mth_gainoff: the proposals are not ready before DECIDE_CYCLE");
  end

  int unsigned since_stat_r;  // cycles since the last o_stat_done

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_stat_r <= STEP_DELAY + 1;
    end else if (o_stat_done) begin
      since_stat_r <= 1;
    end else if (since_stat_r <= STEP_DELAY) begin
      since_stat_r <= since_stat_r + 1;
    end
  end

  a_done_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_side.blk_last |-> ##DONE_DELAY o_stat_done);
  a_done_has_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stat_done |-> $past(
      i_side.blk_last, DONE_DELAY
  ));
  a_step_after_stat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stat_done |-> ##STEP_DELAY o_step_done);
  a_step_has_stat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_step_done |-> since_stat_r == STEP_DELAY);
  a_no_last_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_side.blk_last |-> !(prep_r || walk_r || sel_valid_r || diff_valid_r || full_valid_r));
  a_accumulate_in_est :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |tap_inc_r |-> $past(i_side.est));
  a_flush_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> !prod_any_r && !pair_any_r);
  a_cleared_after_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stat_done |-> sum_acc_r == '0 &&
      alt_acc_r == '0 && sq_lo_r == '0 && sq_hi_r == '0 && sq_carry_r == '0 && frames_acc_r == '0);
  a_snapshot_before_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sq_edge_r |-> !flush_r && !done_r);
  a_frames_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_frames <= CNT_W'(1 << LLOG_MAX));
  a_half_frames_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_half_frames <= CNT_W'(1 << (LLOG_MAX - 1)));
  for (genvar group = 0; group < GROUPS; group++) begin : g_hold
    a_operands_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !inc_nxt[group] |=> $stable(
        tap_y_r[group]
    ));
  end
  a_l_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prep_r |-> l_log2_r >= LLOG_W'(LLOG_MIN) && l_log2_r <= LLOG_W'(LLOG_MAX));
  a_step0_zero :
  assert property (@(posedge i_clk) o_ofs_step[0] == '0 && o_gain_step[0] == '0);
`endif

endmodule
