// Test wrapper joining mth_xcorr and mth_solve, with a direct path into the solver.
module mth_xcorr_solve_tb
  import mth_pkg::*;
#(
    parameter int unsigned M = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // TAP
    input logic [2*M-1:0][OUT_W-1:0] i_y,
    input logic [2*M-1:0] i_ovr,
    input logic i_side_valid,
    input logic i_side_clean,
    input logic i_side_bypass,
    input logic i_side_est,
    input logic i_side_acc_g0,
    input logic i_side_acc_g1,
    input logic i_side_blk_last,
    input logic i_side_commit_g0,
    input logic i_side_commit_g1,

    // SOLVER SOURCE
    input logic i_direct,  // solver fed from the i_direct_* ports
    input logic i_direct_start,
    input logic [M-2:0][ACC_W-1:0] i_direct_d,
    input logic [ACC_W-1:0] i_direct_r,
    input logic [M-1:0][CNT_W-1:0] i_direct_cnt,
    input logic [MU_W-1:0] i_mu_k,

    output logic o_blk_done,
    output logic [M-2:0][ACC_W-1:0] o_d,
    output logic [ACC_W-1:0] o_r,
    output logic [U_W-1:0] o_u,
    output logic [M-1:0][CNT_W-1:0] o_cnt,
    output logic o_solve_done,
    output logic [M-1:0][DT_STATE_W-1:0] o_step
);

  mth_side_t side;
  logic solve_start;
  logic [M-2:0][ACC_W-1:0] solve_d;
  logic [ACC_W-1:0] solve_r;
  logic [M-1:0][CNT_W-1:0] solve_cnt;

  always_comb begin
    side = SIDE_IDLE;
    side.valid = i_side_valid;
    side.clean = i_side_clean;
    side.bypass = i_side_bypass;
    side.est = i_side_est;
    side.acc_g0 = i_side_acc_g0;
    side.acc_g1 = i_side_acc_g1;
    side.blk_last = i_side_blk_last;
    side.commit_g0 = i_side_commit_g0;
    side.commit_g1 = i_side_commit_g1;
  end

  assign solve_start = i_direct ? i_direct_start : o_blk_done;
  assign solve_d = i_direct ? i_direct_d : o_d;
  assign solve_r = i_direct ? i_direct_r : o_r;
  assign solve_cnt = i_direct ? i_direct_cnt : o_cnt;

  mth_xcorr #(
      .M(M)
  ) u_xcorr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_y(i_y),
      .i_ovr(i_ovr),
      .i_side(side),
      .o_blk_done(o_blk_done),
      .o_d(o_d),
      .o_r(o_r),
      .o_u(o_u),
      .o_cnt(o_cnt)
  );

  mth_solve #(
      .M(M)
  ) u_solve (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(solve_start),
      .i_d(solve_d),
      .i_r(solve_r),
      .i_cnt(solve_cnt),
      .i_mu_k(i_mu_k),
      .o_done(o_solve_done),
      .o_step(o_step)
  );

endmodule
