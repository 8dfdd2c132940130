// Differenced correlators, R'ss and the pair power U, with their block registers.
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
    output logic      [  U_W-1:0]            o_u,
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
  localparam int unsigned PAIR_W = OUT_W + 1;
  localparam int unsigned SQUARE_W = 2 * OUT_W + 1;  // (2^16)^2 at most
  localparam int unsigned PARTS = 4;  // partial sums of the first tree stage
  localparam int unsigned PART_TERMS = LANES / PARTS;
  localparam int unsigned PART_W = SQUARE_W + $clog2(PART_TERMS);
  localparam int unsigned TOTAL_W = PART_W + $clog2(PARTS);
  localparam int unsigned DONE_DELAY = 5;

  localparam logic [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam logic [U_W-1:0] U_MAX = {1'b0, {(U_W - 1) {1'b1}}};

  // The square is below 2^33, so its low SQUARE_W bits are exact.
  function automatic logic [SQUARE_W-1:0] square(input logic [PAIR_W-1:0] value);
    square = SQUARE_W'($signed(value) * $signed(value));
  endfunction

  // FRAME SAMPLES
  logic [ GROUPS-1:0]                           take;
  logic [  LANES-1:0]                           lane_bad;
  logic [ GROUPS-1:0][       M:0][   OUT_W-1:0] frame_y;
  logic [ GROUPS-1:0][       M:0]               frame_bad;
  logic [  OUT_W-1:0]                           edge_y_r;
  logic                                         edge_bad_r;
  logic [ GROUPS-1:0][       M:1][  PAIR_W-1:0] frame_pair;

  // TAP REGISTERS
  logic [ GROUPS-1:0]                           tap_take_r;
  logic                                         tap_last_r;
  logic [ GROUPS-1:0][       M:0][   OUT_W-1:0] tap_y_r;
  logic [ GROUPS-1:0][       M:0]               tap_bad_r;
  logic [ GROUPS-1:0][       M:1][  PAIR_W-1:0] tap_pair_r;  // y(m-1) + y(m)

  // OPERANDS
  logic [ GROUPS-1:0]                           op_take_r;
  logic                                         op_last_r;
  logic [ GROUPS-1:0][  SUMS-1:0]               op_inc_r;
  logic [ GROUPS-1:0][  SUMS-1:0]               op_inc_nxt;
  logic [ GROUPS-1:0][  SUMS-1:0][   OUT_W-1:0] op_a_r;
  logic [ GROUPS-1:0][  SUMS-1:0][  DIFF_W-1:0] op_b_r;
  logic [ GROUPS-1:0][       M:1]               pair_inc;
  logic                                         square_any_r;
  logic [ GROUPS-1:0][       M:1][SQUARE_W-1:0] square_r;

  // PRODUCTS
  logic                                         prod_last_r;
  logic [ GROUPS-1:0][  SUMS-1:0]               prod_inc_r;
  logic [ GROUPS-1:0][  SUMS-1:0][  PROD_W-1:0] prod_r;
  logic                                         part_any_r;
  logic [  PARTS-1:0][PART_W-1:0]               part_r;

  // GROUP SUM
  logic                                         term_last_r;
  logic [   SUMS-1:0][TERM_W-1:0]               term_r;
  logic [   SUMS-1:0][ INC_W-1:0]               term_inc_r;
  logic                                         total_any_r;
  logic [TOTAL_W-1:0]                           total_r;

  // ACCUMULATORS
  logic [   SUMS-1:0][ ACC_W-1:0]               acc_r;
  logic [   SUMS-1:0][ ACC_W-1:0]               acc_nxt;
  logic [   SUMS-1:0][ CNT_W-1:0]               cnt_r;
  logic [   SUMS-1:0][ CNT_W-1:0]               cnt_nxt;
  logic                                         done_r;
  logic [      M-2:0][ ACC_W-1:0]               d_r;
  logic [  ACC_W-1:0]                           r_r;
  logic [   SUMS-1:0][ CNT_W-1:0]               blk_cnt_r;
  logic [    U_W-1:0]                           u_acc_r;
  logic [    U_W-1:0]                           u_acc_nxt;
  logic [    U_W-1:0]                           u_r;

  // The commit and bypass fields of the sideband are not used here.
  logic                                         unused_side;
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

  // The pair sums are formed ahead of the tap register, so that the squares
  // and the two tree stages fit in the correlators' stages.
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int sample = 1; sample <= M; sample ++) begin
        frame_pair[group][sample] = PAIR_W'($signed(frame_y[group][sample-1])) +
            PAIR_W'($signed(frame_y[group][sample]));
      end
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
      if (take[group]) tap_pair_r[group] <= frame_pair[group];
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

  // PAIR SQUARES
  // Squares of excluded pairs are written as zero, so the tree adds every
  // entry of both groups.
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int sample = 1; sample <= M; sample ++) begin
        pair_inc[group][sample] = tap_take_r[group] && !tap_bad_r[group][sample-1]
            && !tap_bad_r[group][sample];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      square_any_r <= 1'b0;
    end else begin
      square_any_r <= |tap_take_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (|tap_take_r) begin
      for (int group = 0; group < GROUPS; group++) begin
        for (int sample = 1; sample <= M; sample ++) begin
          if (pair_inc[group][sample]) begin
            square_r[group][sample] <= square(tap_pair_r[group][sample]);
          end else begin
            square_r[group][sample] <= '0;
          end
        end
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

  // U TREE
  // The 2M squares are added in the stages of the products and the group
  // sums, first into PARTS partial sums and then into their total.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_any_r  <= 1'b0;
      total_any_r <= 1'b0;
    end else begin
      part_any_r  <= square_any_r;
      total_any_r <= part_any_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (square_any_r) begin
      for (int part = 0; part < PARTS; part++) begin
        logic [PART_W-1:0] sum;
        sum = '0;
        for (int term = 0; term < PART_TERMS; term++) begin
          sum = sum + PART_W'(square_r[(part*PART_TERMS+term)/M][(part*PART_TERMS+term)%M+1]);
        end
        part_r[part] <= sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (part_any_r) begin
      logic [TOTAL_W-1:0] sum;
      sum = '0;
      for (int part = 0; part < PARTS; part++) begin
        sum = sum + TOTAL_W'(part_r[part]);
      end
      total_r <= sum;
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

  // U holds squares only, so it saturates at the top alone.
  always_comb begin
    logic [U_W-1:0] total;
    total = u_acc_r + U_W'(total_r);
    u_acc_nxt = u_acc_r;
    if (total_any_r) u_acc_nxt = total[U_W-1] ? U_MAX : total;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r  <= '0;
      cnt_r  <= '0;
      done_r <= 1'b0;
      d_r    <= '0;
      r_r    <= '0;
      blk_cnt_r <= '0;
      u_acc_r <= '0;
      u_r <= '0;
    end else begin
      done_r <= term_last_r;
      if (term_last_r) begin
        acc_r   <= '0;
        cnt_r   <= '0;
        u_acc_r <= '0;
        for (int sum = 0; sum < R_SUM; sum++) begin
          d_r[sum] <= acc_nxt[sum];
        end
        r_r <= acc_nxt[R_SUM];
        blk_cnt_r <= cnt_nxt;
        u_r <= u_acc_nxt;
      end else begin
        acc_r   <= acc_nxt;
        cnt_r   <= cnt_nxt;
        u_acc_r <= u_acc_nxt;
      end
    end
  end

  assign o_blk_done = done_r;
  assign o_d = d_r;
  assign o_r = r_r;
  assign o_u = u_r;
  assign o_cnt = blk_cnt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (M < 4) begin : g_bad_m
    $error("mth_xcorr needs at least four channels");
  end

  if (LANES % PARTS != 0 || TOTAL_W >= U_W - 1) begin : g_u_check
    $error("mth_xcorr: the U tree does not split evenly or its total does not fit");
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
      o_blk_done |-> acc_r == '0 && cnt_r == '0 && u_acc_r == '0);

  a_u_in_est :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) square_any_r |-> $past(i_side.est, 2));

  a_u_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !u_acc_r[U_W-1] && !o_u[U_W-1]);

  a_u_saturation_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_acc_r == U_MAX && !term_last_r |=> u_acc_r == U_MAX);

  // The U tree reaches the accumulators with the group sums of its cycle.
  a_u_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |take |-> ##4 total_any_r);
`endif

endmodule
