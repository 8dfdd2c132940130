// Formal wrapper for the progress of the ingress block timer.
module mth_formal_timer
  import mth_pkg::*;
#(
    parameter int unsigned M = 4,
    parameter int unsigned IN_W = 12
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_valid,
    input mth_cfg_t i_cfg_next
);

  localparam int unsigned LANES = 2 * M;
  localparam int unsigned GAP_W = BLK_CNT_W + 1;
  localparam logic [GAP_W-1:0] GAP_MAX = GAP_W'(SETTLE_CYCLES) + (GAP_W'(1) << LLOG_MAX);

  logic blk_wrap;
  logic result_req;
  logic decide_req;
  logic commit_req;
  mth_cfg_t blk_cfg;
  mth_cfg_t prev_cfg;
  logic [LANES-1:0][IN_W-1:0] aligned_x;
  logic [LANES-1:0] aligned_ovr;
  mth_side_t aligned_side;

  // The samples never reach a property, so they are tied off.
  mth_ingress #(
      .M(M),
      .IN_W(IN_W)
  ) u_ingress (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data('0),
      .i_ovr('0),
      .i_cfg_next(i_cfg_next),
      .o_blk_wrap(blk_wrap),
      .o_result_req(result_req),
      .o_decide_req(decide_req),
      .o_commit_req(commit_req),
      .o_blk_cfg(blk_cfg),
      .o_prev_cfg(prev_cfg),
      .o_x(aligned_x),
      .o_ovr(aligned_ovr),
      .o_side(aligned_side)
  );

  // FIRST CYCLE
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // GAP SINCE THE LAST BOUNDARY
  // A reset counts as a boundary, because the block timer restarts there.
  logic [GAP_W-1:0] gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || blk_wrap) begin
      gap_r <= GAP_W'(1);
    end else begin
      gap_r <= gap_r + GAP_W'(1);
    end
  end

  // ENVIRONMENT
  // The register file clamps LLOG into the supported range.
  a_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  a_llog_legal :
  assume property (@(posedge i_clk)
      (i_cfg_next.l_log2 >= LLOG_W'(LLOG_MIN)) && (i_cfg_next.l_log2 <= LLOG_W'(LLOG_MAX)));

  // PROPERTIES
  a_gap_bounded :
  assert property (@(posedge i_clk) init_r || (gap_r <= GAP_MAX));

  a_off_wraps :
  assert property (@(posedge i_clk) init_r || (blk_cfg.mode != MODE_OFF) || blk_wrap);

  // INDUCTION INVARIANTS
  a_gap_count :
  assert property (@(posedge i_clk) init_r || (gap_r == GAP_W'(u_ingress.count_r) + GAP_W'(1)));

  a_count_in_block :
  assert property (@(posedge i_clk) init_r || (u_ingress.count_r <= u_ingress.last_count));

  a_wrap_at_last :
  assert property (@(posedge i_clk)
      init_r || (blk_cfg.mode == MODE_OFF) || (blk_wrap == (u_ingress.count_r == u_ingress.last_count)));

  a_off_at_zero :
  assert property (@(posedge i_clk) init_r || (blk_cfg.mode != MODE_OFF) || (u_ingress.count_r == '0));

  a_llog_held :
  assert property (@(posedge i_clk)
      init_r || ((blk_cfg.l_log2 >= LLOG_W'(LLOG_MIN)) && (blk_cfg.l_log2 <= LLOG_W'(LLOG_MAX))));

`ifdef VERILATOR
  // CONCURRENT FORMS
  s_gap_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !blk_wrap |-> ##1 (gap_r <= GAP_MAX));

  s_gap_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (gap_r == GAP_MAX) |-> blk_wrap);

  s_off_wraps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (blk_cfg.mode == MODE_OFF) |-> blk_wrap);
`endif

endmodule
