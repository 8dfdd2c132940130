// One lane of the skew stage, y = level - dt * x' - c2 * x'' / 4, saturated.
module mth_correct_skew_lane
  import mth_pkg::*;
#(
    parameter bit DERIV2 = 1'b1
) (
    input logic i_clk,

    // SIDE BITS
    input logic i_bypass,
    input logic i_commit,  // commit frame in this lane, the pending set applies

    // CHANNEL SETS
    input logic [DT_W-1:0] i_active_dt,
    input logic [C2_W-1:0] i_active_c2,
    input logic            i_active_x2_en,
    input logic [DT_W-1:0] i_pending_dt,
    input logic [C2_W-1:0] i_pending_c2,
    input logic            i_pending_x2_en,

    // ALIGNED OPERANDS
    input logic [LVL_W-1:0] i_level,
    input logic [ XD_W-1:0] i_xd,
    input logic [ X2_W-1:0] i_x2,
    input logic             i_ovr,

    // RESULT
    output logic [OUT_W-1:0] o_y,
    output logic             o_ovr
);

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

  logic x2_on;
  logic signed [DT_W-1:0] dt_r;
  logic signed [DT_W-1:0] dt_nxt;
  logic [C2_W-1:0] c2_r;
  logic [C2_W-1:0] c2_nxt;

  logic [XD_W-1:0] xd_r;
  logic [X2_W-1:0] x2_negated_r;
  logic [LEVEL_DEPTH-1:0][LVL_W-1:0] level_pipe_r;
  logic [PASS_DEPTH-1:0] ovr_pipe_r;

  logic signed [XD_W-1:0] xd_operand;
  logic signed [X2_W-1:0] x2_operand;
  logic signed [C2_W:0] c2_operand;
  logic signed [XD_PRODUCT_W-1:0] xd_product_r;
  logic signed [XD_PRODUCT_W-1:0] xd_product_nxt;
  // The floor of c2 * x2 / 4 drops the two low bits of this product.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [X2_PRODUCT_W-1:0] x2_product;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [X2_QUARTER_W-1:0] x2_quarter_r;
  logic signed [X2_QUARTER_W-1:0] x2_quarter_nxt;

  logic signed [LVL_W+DT_FRAC-1:0] level_weighted;
  logic signed [SUM_W-1:0] sum;
  logic signed [SCALED_W-1:0] scaled_r;
  logic signed [SCALED_W-1:0] scaled_nxt;
  logic saturated;
  logic [OUT_W-1:0] y_r;
  logic [OUT_W-1:0] y_nxt;
  logic ovr_r;
  logic ovr_nxt;

  // OPERANDS
  // Bypass forces dt 0 and no x'' term, so y equals the level, which is xs.
  assign x2_on = DERIV2 && !i_bypass && (i_commit ? i_pending_x2_en : i_active_x2_en);

  always_comb begin
    if (i_bypass) begin
      dt_nxt = '0;
    end else if (i_commit) begin
      dt_nxt = i_pending_dt;
    end else begin
      dt_nxt = i_active_dt;
    end

    if (!x2_on) begin
      c2_nxt = '0;
    end else if (i_commit) begin
      c2_nxt = i_pending_c2;
    end else begin
      c2_nxt = i_active_c2;
    end
  end

  // INPUT REGISTERS
  // The x'' term is subtracted. Negating x2 here gives floor(c2 * -x2 / 4)
  // from the c2 product.
  always_ff @(posedge i_clk) begin
    dt_r <= dt_nxt;
    c2_r <= c2_nxt;
    xd_r <= i_xd;
    x2_negated_r <= DERIV2 ? -i_x2 : '0;
    level_pipe_r[0] <= i_level;
    ovr_pipe_r[0] <= i_ovr;
    for (int k = 1; k < LEVEL_DEPTH; k++) begin
      level_pipe_r[k] <= level_pipe_r[k-1];
    end
    for (int k = 1; k < PASS_DEPTH; k++) begin
      ovr_pipe_r[k] <= ovr_pipe_r[k-1];
    end
  end

  // PRODUCTS
  assign xd_operand = $signed(xd_r);
  assign x2_operand = $signed(x2_negated_r);
  assign c2_operand = $signed({1'b0, c2_r});
  assign xd_product_nxt = XD_PRODUCT_W'(dt_r) * XD_PRODUCT_W'(xd_operand);
  assign x2_product = X2_PRODUCT_W'(c2_operand) * X2_PRODUCT_W'(x2_operand);
  assign x2_quarter_nxt = x2_product[X2_PRODUCT_W-1:C2_SCALE];

  // SUM AND ROUNDING
  // The level enters at weight 2^DT_FRAC with the rounding half below it.
  assign level_weighted = {level_pipe_r[LEVEL_DEPTH-1], 1'b1, (DT_FRAC - 1)'(0)};
  assign sum = SUM_W'(level_weighted) + SUM_W'(x2_quarter_r) - SUM_W'(xd_product_r);
  assign scaled_nxt = SCALED_W'(sum >>> DT_FRAC);

  always_ff @(posedge i_clk) begin
    xd_product_r <= xd_product_nxt;
    x2_quarter_r <= x2_quarter_nxt;
    scaled_r <= scaled_nxt;
  end

  // SATURATION
  always_comb begin
    saturated = 1'b1;
    if (scaled_r > OUT_MAX) begin
      y_nxt = OUT_W'(OUT_MAX);
    end else if (scaled_r < OUT_MIN) begin
      y_nxt = OUT_W'(OUT_MIN);
    end else begin
      y_nxt = OUT_W'(scaled_r);
      saturated = 1'b0;
    end
    ovr_nxt = ovr_pipe_r[PASS_DEPTH-1] || saturated;
  end

  always_ff @(posedge i_clk) begin
    y_r   <= y_nxt;
    ovr_r <= ovr_nxt;
  end

  assign o_y   = y_r;
  assign o_ovr = ovr_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (SKEW_LAT < 3) begin : g_depth_check
    $error("mth_correct_skew_lane: SKEW_LAT = %0d leaves no level pipe", SKEW_LAT);
  end

  // The sum is kept in SUM_W bits, so it must equal the exact sum of the
  // three terms for every operand in range.
  localparam int unsigned WIDE_W = SUM_W + 2;

  logic signed [WIDE_W-1:0] wide_sum;

  assign wide_sum = WIDE_W'(level_weighted) + WIDE_W'(x2_quarter_r) - WIDE_W'(xd_product_r);

  a_sum_range :
  assert property (@(posedge i_clk) !$isunknown(wide_sum) |-> wide_sum == WIDE_W'(sum))
  else $error("mth_correct_skew_lane: sum of the three terms overflows %0d bits", SUM_W);
`endif

endmodule
