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
  localparam int unsigned XD_SPLIT = XD_W / 2;  // bits in the low operand half
  localparam int unsigned XD_HIGH_W = XD_W - XD_SPLIT;
  localparam int unsigned C2_SCALE = 2;  // the x'' term is c2 * x2 / 4

  // Product widths, from |dt| <= 2^17, c2 <= 2^19 and |x| <= 2^20.
  localparam int unsigned XD_LOW_PRODUCT_W = DT_W + XD_SPLIT;  // |dt * low| < 2^27
  localparam int unsigned XD_HIGH_PRODUCT_W = DT_W + XD_HIGH_W;  // |dt * high| <= 2^27
  localparam int unsigned X2_LOW_PRODUCT_W = C2_W + XD_SPLIT;  // c2 * low < 2^29, unsigned
  localparam int unsigned X2_HIGH_PRODUCT_W = C2_W + XD_HIGH_W - 1;  // -2^29 <= c2 * high < 2^29
  localparam int unsigned HIGH_SUM_W = X2_HIGH_PRODUCT_W + 1;  // -2^30 <= x2 high - 4 xd high < 2^30
  localparam int unsigned LOW_SUM_W = XD_LOW_PRODUCT_W + 1;  // -2^27 < x2 low / 4 - xd low < 2^28

  // Result alignment. The sum is lvl * 2^19 - dt * xd + c2 * (-x2) / 4. The high
  // partial sums carry a weight of 2^LOW_SHIFT, so the low sum only adds its
  // bits from LOW_SHIFT up and the final add is done at that weight.
  localparam int unsigned LOW_SHIFT = XD_SPLIT - C2_SCALE;
  localparam int unsigned RESULT_SHIFT = DT_FRAC - LOW_SHIFT;
  localparam int unsigned FINAL_W = HIGH_SUM_W + 1;  // |final| < 2^31
  localparam int unsigned SCALED_W = FINAL_W - RESULT_SHIFT;
  localparam logic signed [SCALED_W-1:0] OUT_MAX = SCALED_W'({1'b0, {(OUT_W - 1) {1'b1}}});
  localparam logic signed [SCALED_W-1:0] OUT_MIN = ~OUT_MAX;

  logic [M-1:0][DT_W-1:0] active_dt_r;
  logic [M-1:0][C2_W-1:0] active_c2_r;
  logic active_x2_en_r;

  logic [LANES-1:0][XD_W-1:0] xd_r;
  logic [LANES-1:0][XD_W-1:0] x2_r;

  logic [LANES-1:0][OUT_W-1:0] y_r;
  logic [LANES-1:0][OUT_W-1:0] y_nxt;
  logic [LANES-1:0] ovr_r;
  logic [LANES-1:0] ovr_nxt;
  mth_side_t side_r;

  logic [PASS_DEPTH-1:0][LANES-1:0][LVL_W-1:0] level_pipe_r;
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
    logic signed [XD_LOW_PRODUCT_W-1:0] xd_low_r;
    logic signed [XD_LOW_PRODUCT_W-1:0] xd_low_nxt;
    logic signed [XD_HIGH_PRODUCT_W-1:0] xd_high_r;
    logic signed [XD_HIGH_PRODUCT_W-1:0] xd_high_nxt;
    logic [X2_LOW_PRODUCT_W-C2_SCALE-1:0] x2_quarter_r;
    logic [X2_LOW_PRODUCT_W-C2_SCALE-1:0] x2_quarter_nxt;
    logic signed [X2_HIGH_PRODUCT_W-1:0] x2_high_r;
    logic signed [X2_HIGH_PRODUCT_W-1:0] x2_high_nxt;
    logic signed [HIGH_SUM_W-1:0] high_sum_r;
    logic signed [HIGH_SUM_W-1:0] high_sum_nxt;
    logic signed [LOW_SUM_W-1:0] low_sum_r;
    logic signed [LOW_SUM_W-1:0] low_sum_nxt;
    logic signed [XD_SPLIT:0] xd_low_operand;
    logic signed [XD_HIGH_W-1:0] xd_high_operand;
    logic [XD_SPLIT-1:0] x2_low_operand;
    logic signed [XD_HIGH_W-1:0] x2_high_operand;
    logic signed [C2_W:0] c2_operand;
    logic signed [X2_LOW_PRODUCT_W-C2_SCALE:0] x2_quarter;
    // The floor of c2 * x2 / 4 drops the two low bits of this product.
    // verilator lint_off UNUSEDSIGNAL
    logic [X2_LOW_PRODUCT_W-1:0] x2_low_product;
    // verilator lint_on UNUSEDSIGNAL
    logic signed [LVL_W+RESULT_SHIFT-1:0] level_weighted;
    logic signed [FINAL_W-1:0] final_sum;
    logic signed [SCALED_W-1:0] scaled;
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

    // PARTIAL PRODUCTS
    assign xd_low_operand = $signed({1'b0, xd_r[s][XD_SPLIT-1:0]});
    assign xd_high_operand = $signed(xd_r[s][XD_W-1:XD_SPLIT]);
    assign x2_low_operand = x2_r[s][XD_SPLIT-1:0];
    assign x2_high_operand = $signed(x2_r[s][XD_W-1:XD_SPLIT]);
    assign c2_operand = $signed({1'b0, c2_r});

    assign xd_low_nxt = XD_LOW_PRODUCT_W'(dt_r) * XD_LOW_PRODUCT_W'(xd_low_operand);
    assign xd_high_nxt = XD_HIGH_PRODUCT_W'(dt_r) * XD_HIGH_PRODUCT_W'(xd_high_operand);
    assign x2_low_product = X2_LOW_PRODUCT_W'(c2_r) * X2_LOW_PRODUCT_W'(x2_low_operand);
    assign x2_quarter_nxt = x2_low_product[X2_LOW_PRODUCT_W-1:C2_SCALE];
    assign x2_high_nxt = X2_HIGH_PRODUCT_W'(c2_operand) * X2_HIGH_PRODUCT_W'(x2_high_operand);

    // PARTIAL SUMS
    assign x2_quarter = $signed({1'b0, x2_quarter_r});
    assign high_sum_nxt = HIGH_SUM_W'(x2_high_r) - (HIGH_SUM_W'(xd_high_r) <<< C2_SCALE);
    assign low_sum_nxt = LOW_SUM_W'(x2_quarter) - LOW_SUM_W'(xd_low_r);

    always_ff @(posedge i_clk) begin
      dt_r <= dt_nxt;
      c2_r <= c2_nxt;
      xd_low_r <= xd_low_nxt;
      xd_high_r <= xd_high_nxt;
      x2_quarter_r <= x2_quarter_nxt;
      x2_high_r <= x2_high_nxt;
      high_sum_r <= high_sum_nxt;
      low_sum_r <= low_sum_nxt;
    end

    // ROUND AND SATURATE
    // The level enters at weight 2^RESULT_SHIFT with the rounding half below it.
    assign level_weighted = {level_pipe_r[PASS_DEPTH-1][s], 1'b1, (RESULT_SHIFT - 1)'(0)};
    assign final_sum = FINAL_W'(level_weighted) + FINAL_W'(high_sum_r) +
        FINAL_W'(low_sum_r >>> LOW_SHIFT);
    assign scaled = SCALED_W'(final_sum >>> RESULT_SHIFT);

    always_comb begin
      saturated = 1'b1;
      if (scaled > OUT_MAX) begin
        y_nxt[s] = OUT_W'(OUT_MAX);
      end else if (scaled < OUT_MIN) begin
        y_nxt[s] = OUT_W'(OUT_MIN);
      end else begin
        y_nxt[s]  = OUT_W'(scaled);
        saturated = 1'b0;
      end
      ovr_nxt[s] = ovr_pipe_r[PASS_DEPTH-1][s] || saturated;
    end
  end

  // DATAPATH PIPELINE
  always_ff @(posedge i_clk) begin
    xd_r <= i_xd;
    // The x'' term is subtracted. Negating x2 here, lane by lane and where
    // |x2| < 2^20, gives floor(c2 * -x2 / 4) from the unsigned c2 products.
    for (int lane = 0; lane < LANES; lane++) begin
      x2_r[lane] <= DERIV2 ? -i_x2[lane] : '0;
    end
    y_r <= y_nxt;
    ovr_r <= ovr_nxt;
    level_pipe_r[0] <= i_level;
    ovr_pipe_r[0] <= i_ovr;
    for (int k = 1; k < PASS_DEPTH; k++) begin
      level_pipe_r[k] <= level_pipe_r[k-1];
      ovr_pipe_r[k]   <= ovr_pipe_r[k-1];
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
