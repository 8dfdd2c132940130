// Equivalence miter of the freeze checks against their unchanged copy.
module mth_proof_guard_det
  import mth_pkg::*;
#(
    parameter int unsigned M = 4
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_start,
    input logic     [    M-1:0][STAT_SUM_W-1:0] i_sum,
    input logic     [    M-1:0][STAT_SUM_W-1:0] i_alt,
    input logic     [    M-1:0][ STAT_SQ_W-1:0] i_sq,
    input logic     [    M-1:0][STAT_SUM_W-1:0] i_half_sum,
    input logic     [    M-1:0][ STAT_SQ_W-1:0] i_half_sq,
    input logic     [ACC_W-1:0]                 i_r,
    input logic     [CNT_W-1:0]                 i_frames,
    input logic     [CNT_W-1:0]                 i_half_frames,
    input logic     [    M-1:0][     CNT_W-1:0] i_cnt,
    input mth_cfg_t                             i_prev_cfg
);

  logic gold_done;
  mth_freeze_t gold_freeze;
  logic [M-1:0] gold_hits;
  logic mut_done;
  mth_freeze_t mut_freeze;
  logic [M-1:0] mut_hits;

  // UNITS
  mth_guard_det_gold #(
      .M(M)
  ) u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_sum(i_sum),
      .i_alt(i_alt),
      .i_sq(i_sq),
      .i_half_sum(i_half_sum),
      .i_half_sq(i_half_sq),
      .i_r(i_r),
      .i_frames(i_frames),
      .i_half_frames(i_half_frames),
      .i_cnt(i_cnt),
      .i_prev_cfg(i_prev_cfg),
      .o_done(gold_done),
      .o_freeze(gold_freeze),
      .o_hits(gold_hits)
  );

  mth_guard_det #(
      .M(M)
  ) u_mut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_sum(i_sum),
      .i_alt(i_alt),
      .i_sq(i_sq),
      .i_half_sum(i_half_sum),
      .i_half_sq(i_half_sq),
      .i_r(i_r),
      .i_frames(i_frames),
      .i_half_frames(i_half_frames),
      .i_cnt(i_cnt),
      .i_prev_cfg(i_prev_cfg),
      .o_done(mut_done),
      .o_freeze(mut_freeze),
      .o_hits(mut_hits)
  );

  // FIRST CYCLE
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  a_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // OUTPUTS EQUAL
  // The first cycle shows the power-up state of both copies, which is not
  // cleared until its end.
  a_same_outputs :
  assert property (@(posedge i_clk) init_r ||
      {gold_done, gold_freeze, gold_hits} == {mut_done, mut_freeze, mut_hits});

endmodule
