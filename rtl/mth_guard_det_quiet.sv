// Exact quiet-input check of both window halves, one channel per cycle.
module mth_guard_det_quiet
  import mth_pkg::*;
#(
    parameter int unsigned M = 8
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic                  i_on,
    input  logic [   QUIET_W-1:0] i_thr,
    input  logic [     CNT_W-1:0] i_frames,
    input  logic [     CNT_W-1:0] i_half_frames,
    input  logic                  i_valid,
    input  logic                  i_half,
    input  logic [ $clog2(M)-1:0] i_chan,
    input  logic [STAT_SUM_W-1:0] i_sum,
    input  logic [ STAT_SQ_W-1:0] i_sq,
    input  logic [STAT_SUM_W-1:0] i_half_sum,
    input  logic [ STAT_SQ_W-1:0] i_half_sq,
    output logic                  o_quiet,
    output logic                  o_done,
    output logic                  o_busy
);

  localparam int unsigned CHAN_W = $clog2(M);
  localparam int unsigned HALVES = 2;

  // OPERAND WIDTHS
  // A half holds at most 2^15 frames of 16-bit samples, so |S_c,h| < 2^32.
  localparam int unsigned FRAMES_W = 16;
  localparam int unsigned ABS_W = STAT_SUM_W - 1;
  localparam int unsigned PIECE_W = ABS_W / 2;
  localparam int unsigned TERM_W = 2 * PIECE_W;
  localparam int unsigned SQ_LO_W = STAT_SQ_W / 2;
  localparam int unsigned SQ_HI_W = STAT_SQ_W - SQ_LO_W;

  // HALF SUMS
  localparam int unsigned TSUM_W = TERM_W + CHAN_W;  // sum of one partial square
  localparam int unsigned QSUM_W = STAT_SQ_W + CHAN_W;
  localparam int unsigned X_W = QSUM_W + 1;  // signed
  localparam int unsigned SQSUM_W = 2 * TERM_W + CHAN_W + 1;

  // PRODUCTS
  localparam int unsigned WIDE_W = 64;
  localparam int unsigned PROD_W = FRAMES_W + WIDE_W;
  localparam int unsigned THR_N_W = QUIET_W + FRAMES_W;

  // CONTROL
  logic                                start_r;
  logic [    HALVES-1:0][FRAMES_W-1:0] frames_r;
  logic [    HALVES-1:0]               frames_zero;
  logic [     CNT_W-1:0]               second_frames;

  // DIFFERENCE STAGE
  logic [STAT_SUM_W-1:0]               sum_minuend;
  logic [STAT_SUM_W-1:0]               sum_subtrahend;
  logic [ STAT_SQ_W-1:0]               sq_minuend;
  logic [ STAT_SQ_W-1:0]               sq_subtrahend;
  logic                                diff_valid_r;
  logic                                diff_half_r;
  logic                                diff_first_r;
  logic                                diff_last_r;
  logic [STAT_SUM_W-1:0]               diff_sum_r;
  logic [   SQ_LO_W-1:0]               diff_sq_lo_r;
  logic                                diff_borrow_r;
  logic [   SQ_HI_W-1:0]               diff_minuend_hi_r;
  logic [   SQ_HI_W-1:0]               diff_subtrahend_hi_r;

  // MAGNITUDE STAGE
  logic                                mag_valid_r;
  logic                                mag_half_r;
  logic                                mag_first_r;
  logic                                mag_last_r;
  logic [     ABS_W-1:0]               mag_abs_r;
  logic [ STAT_SQ_W-1:0]               mag_sq_r;

  // SQUARER STAGE
  logic                                pp_valid_r;
  logic                                pp_half_r;
  logic                                pp_first_r;
  logic                                pp_last_r;
  logic [    TERM_W-1:0]               pp_hh_r;
  logic [    TERM_W-1:0]               pp_hl_r;
  logic [    TERM_W-1:0]               pp_ll_r;
  logic [ STAT_SQ_W-1:0]               pp_sq_r;

  // HALF ACCUMULATORS
  logic [    HALVES-1:0][  TSUM_W-1:0] hh_sum_r;
  logic [    HALVES-1:0][  TSUM_W-1:0] hl_sum_r;
  logic [    HALVES-1:0][  TSUM_W-1:0] ll_sum_r;
  logic [    HALVES-1:0][  QSUM_W-1:0] q_sum_r;
  logic [    HALVES-1:0]               summed_r;

  // HALF DECISIONS
  logic [    HALVES-1:0]               combine_r;
  logic [    HALVES-1:0][     X_W-1:0] x_r;
  logic [    HALVES-1:0][ SQSUM_W-1:0] sq_part_r;
  logic [    HALVES-1:0][ SQSUM_W-1:0] sq_total_r;
  logic [    HALVES-1:0]               mul_start;
  logic [    HALVES-1:0][  WIDE_W-1:0] mul_wide;
  logic [    HALVES-1:0]               mul_done;
  logic [    HALVES-1:0][  PROD_W-1:0] mul_product;
  logic [    HALVES-1:0]               second_run_r;  // N_h X_h, after QUIET_THR N_h
  logic [    HALVES-1:0]               running_r;
  logic [    HALVES-1:0]               decided_r;
  logic [    HALVES-1:0]               quiet_r;

  // HALF FRAME COUNTS
  // N_1 is the block count minus the first-half copy.
  assign second_frames = i_frames - i_half_frames;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      frames_r[0] <= FRAMES_W'(i_half_frames);
      frames_r[1] <= FRAMES_W'(second_frames);
    end
  end

  always_comb begin
    for (int half = 0; half < HALVES; half++) frames_zero[half] = frames_r[half] == '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
    end else begin
      start_r <= i_start;
    end
  end

  // DIFFERENCE STAGE
  // The first half is the copy, the second the block sum minus the copy.
  always_comb begin
    sum_minuend    = i_half_sum;
    sum_subtrahend = '0;
    sq_minuend     = i_half_sq;
    sq_subtrahend  = '0;
    if (i_half) begin
      sum_minuend    = i_sum;
      sum_subtrahend = i_half_sum;
      sq_minuend     = i_sq;
      sq_subtrahend  = i_half_sq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_valid_r <= 1'b0;
      diff_first_r <= 1'b0;
      diff_last_r  <= 1'b0;
      mag_valid_r  <= 1'b0;
      mag_first_r  <= 1'b0;
      mag_last_r   <= 1'b0;
      pp_valid_r   <= 1'b0;
      pp_first_r   <= 1'b0;
      pp_last_r    <= 1'b0;
    end else begin
      diff_valid_r <= i_valid;
      diff_first_r <= i_valid && (i_chan == '0);
      diff_last_r  <= i_valid && (i_chan == CHAN_W'(M - 1));
      mag_valid_r  <= diff_valid_r;
      mag_first_r  <= diff_first_r;
      mag_last_r   <= diff_last_r;
      pp_valid_r   <= mag_valid_r;
      pp_first_r   <= mag_first_r;
      pp_last_r    <= mag_last_r;
    end
  end

  // The 48-bit difference resolves its upper half a cycle later.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      diff_half_r <= i_half;
      diff_sum_r <= sum_minuend - sum_subtrahend;
      {diff_borrow_r, diff_sq_lo_r} <= {1'b0, sq_minuend[SQ_LO_W-1:0]}
          - {1'b0, sq_subtrahend[SQ_LO_W-1:0]};
      diff_minuend_hi_r <= sq_minuend[STAT_SQ_W-1:SQ_LO_W];
      diff_subtrahend_hi_r <= sq_subtrahend[STAT_SQ_W-1:SQ_LO_W];
    end
  end

  // MAGNITUDE STAGE
  always_ff @(posedge i_clk) begin
    if (diff_valid_r) begin
      mag_half_r <= diff_half_r;
      mag_abs_r <= ABS_W'(diff_sum_r[STAT_SUM_W-1] ? -diff_sum_r : diff_sum_r);
      mag_sq_r <= {
        diff_minuend_hi_r - diff_subtrahend_hi_r - SQ_HI_W'(diff_borrow_r), diff_sq_lo_r
      };
    end
  end

  // SQUARER
  // S^2 = hh 2^32 + hl 2^17 + ll from three 16 x 16 products.
  always_ff @(posedge i_clk) begin
    if (mag_valid_r) begin
      pp_half_r <= mag_half_r;
      pp_hh_r   <= mag_abs_r[ABS_W-1:PIECE_W] * mag_abs_r[ABS_W-1:PIECE_W];
      pp_hl_r   <= mag_abs_r[ABS_W-1:PIECE_W] * mag_abs_r[PIECE_W-1:0];
      pp_ll_r   <= mag_abs_r[PIECE_W-1:0] * mag_abs_r[PIECE_W-1:0];
      pp_sq_r   <= mag_sq_r;
    end
  end

  // HALF ACCUMULATORS
  // The three pieces of S^2 add up separately, so each add stays near 36 bits.
  always_ff @(posedge i_clk) begin
    for (int half = 0; half < HALVES; half++) begin
      if (pp_valid_r && pp_half_r == 1'(half)) begin
        hh_sum_r[half] <= (pp_first_r ? '0 : hh_sum_r[half]) + TSUM_W'(pp_hh_r);
        hl_sum_r[half] <= (pp_first_r ? '0 : hl_sum_r[half]) + TSUM_W'(pp_hl_r);
        ll_sum_r[half] <= (pp_first_r ? '0 : ll_sum_r[half]) + TSUM_W'(pp_ll_r);
        q_sum_r[half]  <= (pp_first_r ? '0 : q_sum_r[half]) + QSUM_W'(pp_sq_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      summed_r  <= '0;
      combine_r <= '0;
    end else begin
      for (int half = 0; half < HALVES; half++) begin
        summed_r[half] <= pp_valid_r && pp_last_r && pp_half_r == 1'(half);
      end
      combine_r <= summed_r;
    end
  end

  // HALF DECISIONS
  // Half h is quiet when N_h = 0 or sum(N_h Q_c,h - S_c,h^2) < M QUIET_THR N_h^2.
  // With X_h = sum Q_c,h - M QUIET_THR N_h this is X_h < 0 or
  // N_h X_h < sum S_c,h^2, which takes two serial products per half: QUIET_THR
  // N_h from the start, then N_h X_h once the half's sums are complete.
  for (genvar half = 0; half < HALVES; half++) begin : g_half
    logic [THR_N_W-1:0] thr_frames;

    assign thr_frames = mul_product[half][THR_N_W-1:0];

    always_ff @(posedge i_clk) begin
      if (summed_r[half]) begin
        x_r[half] <= X_W'(q_sum_r[half]) - (X_W'(thr_frames) << CHAN_W);
        sq_part_r[half] <= (SQSUM_W'(hh_sum_r[half]) << TERM_W) + SQSUM_W'(ll_sum_r[half]);
      end
      if (combine_r[half]) begin
        sq_total_r[half] <= sq_part_r[half] + (SQSUM_W'(hl_sum_r[half]) << (PIECE_W + 1));
      end
    end

    assign mul_start[half] = (start_r && i_on) || combine_r[half];
    assign mul_wide[half]  = second_run_r[half] ? WIDE_W'(x_r[half][X_W-2:0]) : WIDE_W'(i_thr);

    mth_guard_det_scale #(
        .SHORT_W(FRAMES_W),
        .WIDE_W (WIDE_W),
        .CHUNK_W(16)
    ) u_product (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_start  (mul_start[half]),
        .i_short  (frames_r[half]),
        .i_wide   (mul_wide[half]),
        .o_done   (mul_done[half]),
        .o_product(mul_product[half])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_start) begin
        second_run_r[half] <= 1'b0;
        running_r[half]    <= 1'b0;
        decided_r[half]    <= 1'b0;
        quiet_r[half]      <= 1'b0;
      end else begin
        if (mul_start[half]) begin
          running_r[half] <= 1'b1;
        end else if (mul_done[half]) begin
          running_r[half] <= 1'b0;
        end
        if (mul_done[half]) second_run_r[half] <= 1'b1;
        if (mul_done[half] && second_run_r[half]) begin
          decided_r[half] <= 1'b1;
          quiet_r[half] <= frames_zero[half] || x_r[half][X_W-1]
              || (mul_product[half] < PROD_W'(sq_total_r[half]));
        end
      end
    end
  end

  // OUTPUTS
  assign o_quiet = |quiet_r;
  assign o_done = &decided_r;
  assign o_busy  = start_r || diff_valid_r || mag_valid_r || pp_valid_r || (|summed_r)
      || (|combine_r) || (|running_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  if (M != 4 && M != 8 && M != 16) begin : g_bad_m
    $error("mth_guard_det_quiet supports M = 4, 8 and 16");
  end

  if (X_W - 1 > WIDE_W || QUIET_W > WIDE_W) begin : g_narrow_product
    $error("mth_guard_det_quiet: the product operand is too narrow");
  end

  // value keeps its sign when cut to width bits
  function automatic logic fits_signed(logic [STAT_SUM_W-1:0] value, int unsigned width);
    logic [STAT_SUM_W-1:0] top;
    top = STAT_SUM_W'($signed(value) >>> (width - 1));
    return top == '0 || top == '1;
  endfunction

  a_half_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_half_frames <= i_frames && i_half_frames <= CNT_W'(1 << (FRAMES_W - 1))
      && second_frames <= CNT_W'(1 << (FRAMES_W - 1)));
  a_sum_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) diff_valid_r |-> fits_signed(
      diff_sum_r, ABS_W
  ));
  a_threshold_product_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |summed_r |-> (summed_r & ~second_run_r) == '0 && (summed_r & running_r) == '0);
  a_decided_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |summed_r |-> (summed_r & decided_r) == '0);
  a_run_when_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_on);
`endif

endmodule
