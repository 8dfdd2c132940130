// Equivalence miter of the trim unit against its unchanged copy.
module mth_proof_trim
  import mth_pkg::*;
#(
    parameter int unsigned M = 4
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_commit,
    input logic                             i_prop_valid,
    input logic     [M-1:0][DT_STATE_W-1:0] i_prop_state,
    input logic     [M-1:0][    TRIM_W-1:0] i_code,
    input logic                             i_skew_adapt,
    input logic                             i_rollback,
    input logic                             i_load,
    input mth_cfg_t                         i_prev_cfg
);

  logic gold_move_valid;
  logic [M-1:0][MOVE_W-1:0] gold_move;
  logic [M-1:0] gold_end_stop;
  logic [M-1:0] gold_reverse;
  logic mut_move_valid;
  logic [M-1:0][MOVE_W-1:0] mut_move;
  logic [M-1:0] mut_end_stop;
  logic [M-1:0] mut_reverse;

  // UNITS
  mth_trim_gold #(
      .M(M)
  ) u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_commit(i_commit),
      .i_prop_valid(i_prop_valid),
      .i_prop_state(i_prop_state),
      .i_code(i_code),
      .i_skew_adapt(i_skew_adapt),
      .i_rollback(i_rollback),
      .i_load(i_load),
      .i_prev_cfg(i_prev_cfg),
      .o_move_valid(gold_move_valid),
      .o_move(gold_move),
      .o_end_stop(gold_end_stop),
      .o_reverse(gold_reverse)
  );

  mth_trim #(
      .M(M)
  ) u_mut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_commit(i_commit),
      .i_prop_valid(i_prop_valid),
      .i_prop_state(i_prop_state),
      .i_code(i_code),
      .i_skew_adapt(i_skew_adapt),
      .i_rollback(i_rollback),
      .i_load(i_load),
      .i_prev_cfg(i_prev_cfg),
      .o_move_valid(mut_move_valid),
      .o_move(mut_move),
      .o_end_stop(mut_end_stop),
      .o_reverse(mut_reverse)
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
      {gold_move_valid, gold_move, gold_end_stop, gold_reverse}
      == {mut_move_valid, mut_move, mut_end_stop, mut_reverse});

endmodule
