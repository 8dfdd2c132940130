// Correction path from the level stage to the output register.
module mth_correct
  import mth_pkg::*;
#(
    parameter int unsigned M = 8,
    parameter int unsigned IN_W = 12,
    parameter int unsigned TAPS = 23,
    parameter bit DERIV2 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // ALIGNED STREAM
    input logic      [2*M-1:0][IN_W-1:0] i_x,
    input logic      [2*M-1:0]           i_ovr,
    input mth_side_t                     i_side,

    // DIFFERENTIATORS
    output logic [2*M-1:0][LVL_W-1:0] o_level,
    input  logic [2*M-1:0][ XD_W-1:0] i_xd,
    input  logic [2*M-1:0][ XD_W-1:0] i_x2,
    output logic                      o_x2_busy,

    // COEFFICIENT SET
    input logic                     i_set_valid,
    input logic [M-1:0][ OFS_W-1:0] i_set_offset,
    input logic [M-1:0][GAIN_W-1:0] i_set_gain,
    input logic [M-1:0][  DT_W-1:0] i_set_dt,
    input logic                     i_set_x2_en,

    // ESTIMATOR TAP
    output logic      [2*M-1:0][OUT_W-1:0] o_tap_y,
    output logic      [2*M-1:0]            o_tap_ovr,
    output mth_side_t                      o_tap_side,

    // OUTPUT
    output logic                      o_valid,
    output logic [2*M-1:0][OUT_W-1:0] o_data,
    output logic [2*M-1:0]            o_ovr
);

  localparam int unsigned LANES = 2 * M;
  localparam int unsigned HALF = (TAPS - 1) / 2;
  localparam int unsigned NB = (HALF + LANES - 1) / LANES;
  localparam int unsigned DLAT = NB + DERIV_PIPE;
  localparam int unsigned W = NB * (1 + DERIV2);  // clean window half width
  localparam int unsigned LEVEL_WAIT = DLAT * (1 + DERIV2);  // level output to skew input
  localparam int unsigned SIDE_WAIT = LEVEL_LAT + LEVEL_WAIT;  // ingress output to skew input
  localparam int unsigned XD_WAIT = DERIV2 ? DLAT : 0;  // x' arrival to skew input

  // The clean rule reads 2W older valid bits from the sideband delay line.
  if (2 * W >= SIDE_WAIT) begin : g_bad_window
    $error("mth_correct: clean window longer than the sideband delay line");
  end

  // PENDING SET
  logic [M-1:0][OFS_W-1:0] pending_offset;
  logic [M-1:0][GAIN_W-1:0] pending_gain;
  logic [M-1:0][DT_W-1:0] pending_dt;
  logic [M-1:0][C2_W-1:0] pending_c2;
  logic pending_x2_en;
  logic pending_busy;

  // LEVEL STAGE
  logic [LANES-1:0][LVL_W-1:0] level;
  logic [LANES-1:0] level_ovr;

  // ALIGNMENT
  logic [LEVEL_WAIT-1:0][LANES-1:0][LVL_W-1:0] level_line_r;
  logic [LEVEL_WAIT-1:0][LANES-1:0] ovr_line_r;
  mth_side_t [SIDE_WAIT-1:0] side_line_r;
  mth_side_t clean_side;
  logic window_valid;
  logic [LANES-1:0][XD_W-1:0] skew_xd;

  // SKEW STAGE AND OUTPUT
  logic active_x2_en;
  logic [LANES-1:0][OUT_W-1:0] tap_y;
  logic [LANES-1:0] tap_ovr;
  mth_side_t tap_side;
  logic valid_r;
  logic [LANES-1:0][OUT_W-1:0] data_r;
  logic [LANES-1:0][OUT_W-1:0] data_nxt;
  logic [LANES-1:0] ovr_r;
  logic [LANES-1:0] ovr_nxt;

  mth_correct_coef #(
      .M(M),
      .DERIV2(DERIV2)
  ) u_coef (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_set_valid(i_set_valid),
      .i_set_offset(i_set_offset),
      .i_set_gain(i_set_gain),
      .i_set_dt(i_set_dt),
      .i_set_x2_en(i_set_x2_en),
      .o_offset(pending_offset),
      .o_gain(pending_gain),
      .o_dt(pending_dt),
      .o_c2(pending_c2),
      .o_x2_en(pending_x2_en),
      .o_busy(pending_busy)
  );

  mth_correct_level #(
      .M(M),
      .IN_W(IN_W)
  ) u_level (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_x(i_x),
      .i_ovr(i_ovr),
      .i_bypass(i_side.bypass),
      .i_commit_g0(i_side.commit_g0),
      .i_commit_g1(i_side.commit_g1),
      .i_pending_offset(pending_offset),
      .i_pending_gain(pending_gain),
      .o_level(level),
      .o_ovr(level_ovr)
  );

  assign o_level = level;

  // LEVEL AND TAG DELAY
  always_ff @(posedge i_clk) begin
    level_line_r[0] <= level;
    ovr_line_r[0]   <= level_ovr;
    for (int k = 1; k < LEVEL_WAIT; k++) begin
      level_line_r[k] <= level_line_r[k-1];
      ovr_line_r[k]   <= ovr_line_r[k-1];
    end
  end

  // X' DELAY
  if (XD_WAIT > 0) begin : g_xd_line
    logic [XD_WAIT-1:0][LANES-1:0][XD_W-1:0] xd_line_r;

    always_ff @(posedge i_clk) begin
      xd_line_r[0] <= i_xd;
      for (int k = 1; k < XD_WAIT; k++) begin
        xd_line_r[k] <= xd_line_r[k-1];
      end
    end

    assign skew_xd = xd_line_r[XD_WAIT-1];
  end else begin : g_xd_direct
    assign skew_xd = i_xd;
  end

  // SIDEBAND DELAY AND CLEAN RULE
  // The input carries cycle a+W and entries 0 to 2W-1 carry cycles a+W-1
  // down to a-W. Cycle a sits in entry W-1, so its clean bit is widened on the
  // way into entry W.
  always_comb begin
    window_valid = i_side.valid;
    for (int k = 0; k < 2 * W; k++) begin
      window_valid = window_valid && side_line_r[k].valid;
    end
    clean_side = side_line_r[W-1];
    clean_side.clean = side_line_r[W-1].clean && window_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < SIDE_WAIT; k++) begin
        side_line_r[k] <= SIDE_IDLE;
      end
    end else begin
      side_line_r[0] <= i_side;
      for (int k = 1; k < SIDE_WAIT; k++) begin
        side_line_r[k] <= (k == W) ? clean_side : side_line_r[k-1];
      end
    end
  end

  mth_correct_skew #(
      .M(M),
      .DERIV2(DERIV2)
  ) u_skew (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_level(level_line_r[LEVEL_WAIT-1]),
      .i_xd(skew_xd),
      .i_x2(i_x2),
      .i_ovr(ovr_line_r[LEVEL_WAIT-1]),
      .i_side(side_line_r[SIDE_WAIT-1]),
      .i_pending_dt(pending_dt),
      .i_pending_c2(pending_c2),
      .i_pending_x2_en(pending_x2_en),
      .o_x2_en(active_x2_en),
      .o_y(tap_y),
      .o_ovr(tap_ovr),
      .o_side(tap_side)
  );

  assign o_tap_y = tap_y;
  assign o_tap_ovr = tap_ovr;
  assign o_tap_side = tap_side;
  assign o_x2_busy = pending_x2_en || active_x2_en;

  // OUTPUT REGISTER
  assign data_nxt = tap_side.valid ? tap_y : '0;
  assign ovr_nxt = tap_side.valid ? tap_ovr : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      data_r  <= '0;
      ovr_r   <= '0;
    end else begin
      valid_r <= tap_side.valid;
      data_r  <= data_nxt;
      ovr_r   <= ovr_nxt;
    end
  end

  assign o_valid = valid_r;
  assign o_data  = data_r;
  assign o_ovr   = ovr_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic skew_commit;

  assign skew_commit = side_line_r[SIDE_WAIT-1].commit_g0 || side_line_r[SIDE_WAIT-1].commit_g1;

  a_output_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> (o_data == '0 && o_ovr == '0))
  else $error("mth_correct: output not zero in an invalid cycle");

  a_level_set_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_side.commit_g0 || i_side.commit_g1) |-> !i_set_valid)
  else $error("mth_correct: commit frame at the level stage in the cycle the pending set loads");

  a_skew_set_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skew_commit |-> !i_set_valid && !pending_busy)
  else $error("mth_correct: commit frame at the skew stage before c2 was complete");

  a_clean_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tap_side.clean |-> o_tap_side.valid);

  if (!DERIV2) begin : g_x2_not_built
    a_x2_not_built :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_x2_busy);
  end
`endif

endmodule
