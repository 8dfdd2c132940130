// Differenced correlators and R'ss with their block registers.
module mth_xcorr
  import mth_pkg::*;
#(
    parameter int unsigned M = 8
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic      [  2*M-1:0][OUT_W-1:0] i_y,
    input  logic      [  2*M-1:0]            i_ovr,
    input  mth_side_t                        i_side,
    output logic                             o_blk_done,
    output logic      [    M-2:0][ACC_W-1:0] o_d,
    output logic      [ACC_W-1:0]            o_r,
    output logic      [    M-1:0][CNT_W-1:0] o_cnt
);

  localparam int unsigned LANES = 2 * M;
  localparam int unsigned GROUPS = 2;
  localparam int unsigned SUMS = M;  // d_1 to d_{M-1}, then R'ss
  localparam int unsigned R_SUM = M - 1;
  localparam int unsigned DIFF_W = OUT_W + 1;
  localparam int unsigned PROD_W = OUT_W + DIFF_W;
  localparam int unsigned TERM_W = PROD_W + 1;
  localparam int unsigned INC_W = 2;  // frames added to a count per cycle
  localparam int unsigned DONE_DELAY = 5;

  localparam logic [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  // FRAME SAMPLES
  logic [GROUPS-1:0]                         take;
  logic [ LANES-1:0]                         lane_bad;
  logic [GROUPS-1:0][       M:0][ OUT_W-1:0] frame_y;
  logic [GROUPS-1:0][       M:0]             frame_bad;
  logic [ OUT_W-1:0]                         edge_y_r;
  logic                                      edge_bad_r;

  // TAP REGISTERS
  logic [GROUPS-1:0]                         tap_take_r;
  logic                                      tap_last_r;
  logic [GROUPS-1:0][       M:0][ OUT_W-1:0] tap_y_r;
  logic [GROUPS-1:0][       M:0]             tap_bad_r;

  // OPERANDS
  logic [GROUPS-1:0]                         op_take_r;
  logic                                      op_last_r;
  logic [GROUPS-1:0][  SUMS-1:0]             op_inc_r;
  logic [GROUPS-1:0][  SUMS-1:0]             op_inc_nxt;
  logic [GROUPS-1:0][  SUMS-1:0][ OUT_W-1:0] op_a_r;
  logic [GROUPS-1:0][  SUMS-1:0][DIFF_W-1:0] op_b_r;

  // PRODUCTS
  logic                                      prod_last_r;
  logic [GROUPS-1:0][  SUMS-1:0]             prod_inc_r;
  logic [GROUPS-1:0][  SUMS-1:0][PROD_W-1:0] prod_r;

  // GROUP SUM
  logic                                      term_last_r;
  logic [  SUMS-1:0][TERM_W-1:0]             term_r;
  logic [  SUMS-1:0][ INC_W-1:0]             term_inc_r;

  // ACCUMULATORS
  logic [  SUMS-1:0][ ACC_W-1:0]             acc_r;
  logic [  SUMS-1:0][ ACC_W-1:0]             acc_nxt;
  logic [  SUMS-1:0][ CNT_W-1:0]             cnt_r;
  logic [  SUMS-1:0][ CNT_W-1:0]             cnt_nxt;
  logic                                      done_r;
  logic [     M-2:0][ ACC_W-1:0]             d_r;
  logic [ ACC_W-1:0]                         r_r;
  logic [  SUMS-1:0][ CNT_W-1:0]             blk_cnt_r;

  // The commit and bypass fields of the sideband are not used here.
  logic                                      unused_side;
  assign unused_side = ^{i_side.valid, i_side.bypass, i_side.late, i_side.commit_g0, i_side.commit_g1};

  // FRAME ASSEMBLY
  // y(0) of group 0 is channel M of the previous tap cycle, y(0) of group 1 is
  // channel M of group 0 in the same cycle.
  assign take[0] = i_side.est && i_side.acc_g0;
  assign take[1] = i_side.est && i_side.acc_g1;
  assign lane_bad = i_ovr | {LANES{!i_side.clean}};

  always_comb begin
    frame_y[0][0]   = edge_y_r;
    frame_bad[0][0] = edge_bad_r;
    frame_y[1][0]   = i_y[M-1];
    frame_bad[1][0] = lane_bad[M-1];
    for (int sample = 1; sample <= M; sample ++) begin
      frame_y[0][sample]   = i_y[sample-1];
      frame_bad[0][sample] = lane_bad[sample-1];
      frame_y[1][sample]   = i_y[M+sample-1];
      frame_bad[1][sample] = lane_bad[M+sample-1];
    end
  end

  // The previous cycle counts as bad after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_y_r   <= '0;
      edge_bad_r <= 1'b1;
    end else begin
      edge_y_r   <= i_y[LANES-1];
      edge_bad_r <= lane_bad[LANES-1];
    end
  end

  // TAP STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_take_r <= '0;
      tap_last_r <= 1'b0;
      tap_bad_r  <= '1;
    end else begin
      tap_take_r <= take;
      tap_last_r <= i_side.blk_last;
      for (int group = 0; group < GROUPS; group++) begin
        if (take[group]) tap_bad_r[group] <= frame_bad[group];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      if (take[group]) tap_y_r[group] <= frame_y[group];
    end
  end

  // OPERAND STAGE
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int sum = 0; sum < R_SUM; sum++) begin
        op_inc_nxt[group][sum] = tap_take_r[group] && !tap_bad_r[group][sum]
            && !tap_bad_r[group][sum+1] && !tap_bad_r[group][sum+2];
      end
      op_inc_nxt[group][R_SUM] = tap_take_r[group] && !tap_bad_r[group][1]
          && !tap_bad_r[group][2] && !tap_bad_r[group][3];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_take_r <= '0;
      op_last_r <= 1'b0;
      op_inc_r  <= '0;
    end else begin
      op_take_r <= tap_take_r;
      op_last_r <= tap_last_r;
      op_inc_r  <= op_inc_nxt;
    end
  end

  // P_m = y(m) * (y(m+1) - y(m-1)) and R = y(1) * (y(3) - y(1))
  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      if (tap_take_r[group]) begin
        for (int sum = 0; sum < R_SUM; sum++) begin
          op_a_r[group][sum] <= tap_y_r[group][sum+1];
          op_b_r[group][sum] <= DIFF_W'($signed(
              tap_y_r[group][sum+2]
          )) - DIFF_W'($signed(
              tap_y_r[group][sum]
          ));
        end
        op_a_r[group][R_SUM] <= tap_y_r[group][1];
        op_b_r[group][R_SUM] <= DIFF_W'($signed(
            tap_y_r[group][3]
        )) - DIFF_W'($signed(
            tap_y_r[group][1]
        ));
      end
    end
  end

  // PRODUCT STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_last_r <= 1'b0;
      prod_inc_r  <= '0;
    end else begin
      prod_last_r <= op_last_r;
      prod_inc_r  <= op_inc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      if (op_take_r[group]) begin
        for (int sum = 0; sum < SUMS; sum++) begin
          prod_r[group][sum] <= PROD_W'($signed(op_a_r[group][sum]) * $signed(op_b_r[group][sum]));
        end
      end
    end
  end

  // GROUP SUM STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_last_r <= 1'b0;
      term_inc_r  <= '0;
    end else begin
      term_last_r <= prod_last_r;
      for (int sum = 0; sum < SUMS; sum++) begin
        term_inc_r[sum] <= INC_W'(prod_inc_r[0][sum]) + INC_W'(prod_inc_r[1][sum]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int sum = 0; sum < SUMS; sum++) begin
      if (prod_inc_r[0][sum] || prod_inc_r[1][sum]) begin
        term_r[sum] <= (prod_inc_r[0][sum] ? TERM_W'($signed(prod_r[0][sum])) : '0) +
            (prod_inc_r[1][sum] ? TERM_W'($signed(prod_r[1][sum])) : '0);
      end
    end
  end

  // ACCUMULATE AND SATURATE
  // The 48-bit add and the saturation select share one cycle, because a split
  // add cannot saturate exactly. Both operands come straight from registers.
  always_comb begin
    for (int sum = 0; sum < SUMS; sum++) begin
      logic signed [ACC_W:0] total;
      logic [CNT_W:0] count;
      total = (ACC_W + 1)'($signed(acc_r[sum]));
      if (term_inc_r[sum] != '0) total = total + (ACC_W + 1)'($signed(term_r[sum]));
      if (total[ACC_W] != total[ACC_W-1]) acc_nxt[sum] = total[ACC_W] ? ACC_MIN : ACC_MAX;
      else acc_nxt[sum] = total[ACC_W-1:0];
      count = (CNT_W + 1)'(cnt_r[sum]) + (CNT_W + 1)'(term_inc_r[sum]);
      cnt_nxt[sum] = count[CNT_W] ? '1 : count[CNT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r  <= '0;
      cnt_r  <= '0;
      done_r <= 1'b0;
      d_r    <= '0;
      r_r    <= '0;
      blk_cnt_r <= '0;
    end else begin
      done_r <= term_last_r;
      if (term_last_r) begin
        acc_r <= '0;
        cnt_r <= '0;
        for (int sum = 0; sum < R_SUM; sum++) begin
          d_r[sum] <= acc_nxt[sum];
        end
        r_r <= acc_nxt[R_SUM];
        blk_cnt_r <= cnt_nxt;
      end else begin
        acc_r <= acc_nxt;
        cnt_r <= cnt_nxt;
      end
    end
  end

  assign o_blk_done = done_r;
  assign o_d = d_r;
  assign o_r = r_r;
  assign o_cnt = blk_cnt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (M < 4) begin : g_bad_m
    $error("mth_xcorr needs at least four channels");
  end

  a_done_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_side.blk_last |-> ##DONE_DELAY o_blk_done);
  a_done_has_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_blk_done |-> $past(
      i_side.blk_last, DONE_DELAY
  ));
  a_accumulate_in_est :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |op_inc_r |-> $past(i_side.est, 2));
  a_cleared_after_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_blk_done |-> acc_r == '0 && cnt_r == '0);
`endif

endmodule
