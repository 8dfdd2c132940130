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
  localparam int unsigned LEVEL_DEPTH = SKEW_LAT - 2;  // stages ahead of the sum register
  localparam int unsigned C2_SCALE = 2;  // the x'' term is c2 * x2 / 4

  // Widths from |dt| <= 2^17, |xd| < 2^20, c2 <= 2^19, |x2| < 2^19 and |lvl| <= 2^17
  localparam int unsigned XD_PRODUCT_W = DT_W + XD_W - 1;  // |dt * xd| < 2^37
  localparam int unsigned X2_PRODUCT_W = C2_W + X2_W - 1;  // |c2 * x2| < 2^38
  localparam int unsigned X2_QUARTER_W = X2_PRODUCT_W - C2_SCALE;
  localparam int unsigned SUM_W = X2_PRODUCT_W;  // |sum| < 2^36 + 2^37 + 2^36
  localparam int unsigned SCALED_W = SUM_W - DT_FRAC;
  localparam logic signed [SCALED_W-1:0] OUT_MAX = SCALED_W'({1'b0, {(OUT_W - 1) {1'b1}}});
  localparam logic signed [SCALED_W-1:0] OUT_MIN = ~OUT_MAX;

  logic [M-1:0][DT_W-1:0] active_dt_r;
  logic [M-1:0][C2_W-1:0] active_c2_r;
  logic active_x2_en_r;

  logic [LANES-1:0][XD_W-1:0] xd_r;
  logic [LANES-1:0][X2_W-1:0] x2_negated_r;

  logic [LANES-1:0][OUT_W-1:0] y_r;
  logic [LANES-1:0][OUT_W-1:0] y_nxt;
  logic [LANES-1:0] ovr_r;
  logic [LANES-1:0] ovr_nxt;
  mth_side_t side_r;

  logic [LEVEL_DEPTH-1:0][LANES-1:0][LVL_W-1:0] level_pipe_r;
  logic [PASS_DEPTH-1:0][LANES-1:0] ovr_pipe_r;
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

  for (genvar s = 0; s < LANES; s++) begin : g_lane
    localparam int unsigned CHANNEL = s % M;
    localparam bit GROUP1 = s >= M;

    logic use_pending;
    logic x2_on;
    logic signed [DT_W-1:0] dt_r;
    logic signed [DT_W-1:0] dt_nxt;
    logic [C2_W-1:0] c2_r;
    logic [C2_W-1:0] c2_nxt;
    logic signed [XD_PRODUCT_W-1:0] xd_product_r;
    logic signed [XD_PRODUCT_W-1:0] xd_product_nxt;
    logic signed [X2_QUARTER_W-1:0] x2_quarter_r;
    logic signed [X2_QUARTER_W-1:0] x2_quarter_nxt;
    logic signed [SCALED_W-1:0] scaled_r;
    logic signed [SCALED_W-1:0] scaled_nxt;
    logic signed [XD_W-1:0] xd_operand;
    logic signed [X2_W-1:0] x2_operand;
    logic signed [C2_W:0] c2_operand;
    // The floor of c2 * x2 / 4 drops the two low bits of this product.
    // verilator lint_off UNUSEDSIGNAL
    logic signed [X2_PRODUCT_W-1:0] x2_product;
    // verilator lint_on UNUSEDSIGNAL
    logic signed [LVL_W+DT_FRAC-1:0] level_weighted;
    logic signed [SUM_W-1:0] sum;
    logic saturated;

    // OPERANDS
    // Bypass forces dt 0 and no x'' term, so y equals the level, which is xs.
    assign use_pending = i_side.commit_g0 || (GROUP1 && i_side.commit_g1);
    assign x2_on = DERIV2 && !i_side.bypass && (use_pending ? i_pending_x2_en : active_x2_en_r);

    always_comb begin
      if (i_side.bypass) begin
        dt_nxt = '0;
      end else if (use_pending) begin
        dt_nxt = i_pending_dt[CHANNEL];
      end else begin
        dt_nxt = active_dt_r[CHANNEL];
      end

      if (!x2_on) begin
        c2_nxt = '0;
      end else if (use_pending) begin
        c2_nxt = i_pending_c2[CHANNEL];
      end else begin
        c2_nxt = active_c2_r[CHANNEL];
      end
    end

    // PRODUCTS
    assign xd_operand = $signed(xd_r[s]);
    assign x2_operand = $signed(x2_negated_r[s]);
    assign c2_operand = $signed({1'b0, c2_r});
    assign xd_product_nxt = XD_PRODUCT_W'(dt_r) * XD_PRODUCT_W'(xd_operand);
    assign x2_product = X2_PRODUCT_W'(c2_operand) * X2_PRODUCT_W'(x2_operand);
    assign x2_quarter_nxt = x2_product[X2_PRODUCT_W-1:C2_SCALE];

    // SUM AND ROUNDING
    // The level enters at weight 2^DT_FRAC with the rounding half below it.
    assign level_weighted = {level_pipe_r[LEVEL_DEPTH-1][s], 1'b1, (DT_FRAC - 1)'(0)};
    assign sum = SUM_W'(level_weighted) + SUM_W'(x2_quarter_r) - SUM_W'(xd_product_r);
    assign scaled_nxt = SCALED_W'(sum >>> DT_FRAC);

    always_ff @(posedge i_clk) begin
      dt_r <= dt_nxt;
      c2_r <= c2_nxt;
      xd_product_r <= xd_product_nxt;
      x2_quarter_r <= x2_quarter_nxt;
      scaled_r <= scaled_nxt;
    end

    // SATURATION
    always_comb begin
      saturated = 1'b1;
      if (scaled_r > OUT_MAX) begin
        y_nxt[s] = OUT_W'(OUT_MAX);
      end else if (scaled_r < OUT_MIN) begin
        y_nxt[s] = OUT_W'(OUT_MIN);
      end else begin
        y_nxt[s]  = OUT_W'(scaled_r);
        saturated = 1'b0;
      end
      ovr_nxt[s] = ovr_pipe_r[PASS_DEPTH-1][s] || saturated;
    end
  end

  // DATAPATH PIPELINE
  always_ff @(posedge i_clk) begin
    xd_r <= i_xd;
    // The x'' term is subtracted. Negating x2 here gives floor(c2 * -x2 / 4)
    // from the c2 product. The upper bits of i_x2 only repeat the sign.
    for (int lane = 0; lane < LANES; lane++) begin
      x2_negated_r[lane] <= DERIV2 ? -i_x2[lane][X2_W-1:0] : '0;
    end
    y_r <= y_nxt;
    ovr_r <= ovr_nxt;
    level_pipe_r[0] <= i_level;
    ovr_pipe_r[0] <= i_ovr;
    for (int k = 1; k < LEVEL_DEPTH; k++) begin
      level_pipe_r[k] <= level_pipe_r[k-1];
    end
    for (int k = 1; k < PASS_DEPTH; k++) begin
      ovr_pipe_r[k] <= ovr_pipe_r[k-1];
    end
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
  assign o_y = y_r;
  assign o_ovr = ovr_r;
  assign o_side = side_r;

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
