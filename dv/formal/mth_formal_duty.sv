// Formal wrapper for the duty-cycle progress of the sequencer in track.
module mth_formal_duty
  import mth_pkg::*;
#(
    parameter int unsigned M = 4
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_blk_wrap,
    input logic                                 i_decide,
    input logic                                 i_commit,
    input mth_cfg_t                             i_blk_cfg,
    input mth_cfg_t                             i_prev_cfg,
    input mth_cfg_t                             i_cfg_sw,
    input logic                                 i_mode_req,
    input mth_report_t                          i_report,
    input logic        [M-1:0][ OFS_STEP_W-1:0] i_ofs_step,
    input logic        [M-1:0][GAIN_STEP_W-1:0] i_gain_step,
    input logic        [M-1:0][ DT_STATE_W-1:0] i_skew_step,
    input logic                                 i_stop
);

  localparam int unsigned INDEX_W = 2 ** DUTY_W - 1;
  localparam int unsigned GAP_W = INDEX_W + 1;

  typedef logic [INDEX_W-1:0] index_t;

  mth_cfg_t cfg_next;
  mth_seq_status_t seq_status;
  logic timeout_set;
  logic track_set;
  logic est_en;
  logic ctl_en;

  // Every input is free, the block boundaries and the current block
  // included, so the proof covers any block timer and any register file. The
  // settle sums run on the ungated clock here, which the duty index ignores.
  mth_pwrseq #(
      .M(M)
  ) u_pwrseq (
      .i_clk(i_clk),
      .i_ctl_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_blk_wrap(i_blk_wrap),
      .i_decide(i_decide),
      .i_commit(i_commit),
      .i_blk_cfg(i_blk_cfg),
      .i_prev_cfg(i_prev_cfg),
      .i_cfg_sw(i_cfg_sw),
      .i_mode_req(i_mode_req),
      .i_report(i_report),
      .i_ofs_step(i_ofs_step),
      .i_gain_step(i_gain_step),
      .i_skew_step(i_skew_step),
      .i_stop(i_stop),
      .o_cfg_next(cfg_next),
      .o_seq_status(seq_status),
      .o_timeout_set(timeout_set),
      .o_track_set(track_set),
      .o_est_en(est_en),
      .o_ctl_en(ctl_en)
  );

  // FIRST CYCLE
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // GAP SINCE THE LAST ESTIMATION BLOCK
  // gap_r counts consecutive track blocks that do not estimate, and
  // gap_duty_r keeps the largest DUTY among them.
  logic [GAP_W-1:0] gap_r;
  logic [DUTY_W-1:0] gap_duty_r;
  logic [DUTY_W-1:0] gap_duty_next;
  logic gap_next;

  assign gap_next = (cfg_next.mode == MODE_TRACK) && !cfg_next.est;
  assign gap_duty_next = (gap_duty_r > cfg_next.loop.duty) ? gap_duty_r : cfg_next.loop.duty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
      gap_duty_r <= '0;
    end else if (i_blk_wrap) begin
      gap_r <= gap_next ? gap_r + GAP_W'(1) : '0;
      gap_duty_r <= gap_next ? gap_duty_next : '0;
    end
  end

  function automatic index_t duty_mask(input logic [DUTY_W-1:0] duty);
    return index_t'((GAP_W'(1) << duty) - GAP_W'(1));
  endfunction

  // ENVIRONMENT
  a_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // PROPERTIES
  // A block that does not estimate in track is at most block 2^n - 1 of its
  // gap, so an estimation block follows within 2^n blocks.
  a_duty_progress :
  assert property (@(posedge i_clk)
      init_r || !i_rst_n || !i_blk_wrap || !gap_next
      || ((gap_r + GAP_W'(1)) < (GAP_W'(1) << gap_duty_next)));

  // INDUCTION INVARIANTS
  // No index of the gap is a multiple of 2^gap_duty_r, so the low bits of
  // the present index are at least the gap length.
  a_gap_index :
  assert property (@(posedge i_clk)
      init_r || (gap_r == '0)
      || (GAP_W'(u_pwrseq.track_index_r & duty_mask(
      gap_duty_r
  )) >= gap_r));

  a_gap_duty_idle :
  assert property (@(posedge i_clk) init_r || (gap_r != '0) || (gap_duty_r == '0));

`ifdef VERILATOR
  // CONCURRENT FORMS
  s_duty_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_wrap && gap_next |-> (gap_r + GAP_W'(1)) < (GAP_W'(1) << gap_duty_next));

  s_gap_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (gap_r != '0) |-> (GAP_W'(u_pwrseq.track_index_r & duty_mask(
      gap_duty_r
  )) >= gap_r));
`endif

endmodule
