// Skew stage of the correction path, with its own active dt, c2 and x'' enable.
module mth_correct_skew
  import mth_pkg::*;
#(
    parameter int unsigned M = 8,
    parameter bit DERIV2 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // ALIGNED OPERANDS
    input logic      [2*M-1:0][LVL_W-1:0] i_level,
    input logic      [2*M-1:0][ XD_W-1:0] i_xd,
    input logic      [2*M-1:0][ XD_W-1:0] i_x2,
    input logic      [2*M-1:0]            i_ovr,
    input mth_side_t                      i_side,

    // PENDING SET
    input logic [M-1:0][DT_W-1:0] i_pending_dt,
    input logic [M-1:0][C2_W-1:0] i_pending_c2,
    input logic                   i_pending_x2_en,

    // RESULT
    output logic                           o_x2_en,  // active x'' enable
    output logic      [2*M-1:0][OUT_W-1:0] o_y,
    output logic      [2*M-1:0]            o_ovr,
    output mth_side_t                      o_side
);

  localparam int unsigned LANES = 2 * M;
  localparam int unsigned PASS_DEPTH = SKEW_LAT - 1;  // stages ahead of the result register

  logic [M-1:0][DT_W-1:0] active_dt_r;
  logic [M-1:0][C2_W-1:0] active_c2_r;
  logic active_x2_en_r;

  mth_side_t side_r;
  mth_side_t [PASS_DEPTH-1:0] side_pipe_r;

  // ACTIVE SET
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_dt_r <= '0;
      active_c2_r <= '0;
      active_x2_en_r <= DERIV2;
    end else if (i_side.commit_g0 || i_side.commit_g1) begin
      active_dt_r <= i_pending_dt;
      active_c2_r <= i_pending_c2;
      active_x2_en_r <= DERIV2 && i_pending_x2_en;
    end
  end

  // LANES
  // A lane of the second frame also takes the pending set when the commit
  // falls on that frame. The choice is made here, so every lane is the same
  // module and one layout serves them all. The upper bits of i_x2 only repeat
  // the sign, so a lane takes X2_W bits.
  for (genvar s = 0; s < LANES; s++) begin : g_lane
    localparam int unsigned CHANNEL = s % M;

    logic commit;

    assign commit = i_side.commit_g0 || (s >= M && i_side.commit_g1);

    mth_correct_skew_lane #(
        .DERIV2(DERIV2)
    ) u_lane (
        .i_clk(i_clk),
        .i_bypass(i_side.bypass),
        .i_commit(commit),
        .i_active_dt(active_dt_r[CHANNEL]),
        .i_active_c2(active_c2_r[CHANNEL]),
        .i_active_x2_en(active_x2_en_r),
        .i_pending_dt(i_pending_dt[CHANNEL]),
        .i_pending_c2(i_pending_c2[CHANNEL]),
        .i_pending_x2_en(i_pending_x2_en),
        .i_level(i_level[s]),
        .i_xd(i_xd[s]),
        .i_x2(i_x2[s][X2_W-1:0]),
        .i_ovr(i_ovr[s]),
        .o_y(o_y[s]),
        .o_ovr(o_ovr[s])
    );
  end

  // SIDEBAND PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < PASS_DEPTH; k++) begin
        side_pipe_r[k] <= SIDE_IDLE;
      end
      side_r <= SIDE_IDLE;
    end else begin
      side_pipe_r[0] <= i_side;
      for (int k = 1; k < PASS_DEPTH; k++) begin
        side_pipe_r[k] <= side_pipe_r[k-1];
      end
      side_r <= side_pipe_r[PASS_DEPTH-1];
    end
  end

  assign o_x2_en = active_x2_en_r;
  assign o_side  = side_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_commit_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_side.commit_g0 && i_side.commit_g1))
  else $error("mth_correct_skew: commit flagged in both groups of one cycle");

  if (!DERIV2) begin : g_x2_not_built
    a_x2_not_built :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_x2_en);
  end
`endif

endmodule
