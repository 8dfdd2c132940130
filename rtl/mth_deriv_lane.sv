// One output sample of the differentiator, a constant CSD filter with a carry-save tree.
module mth_deriv_lane
  import mth_pkg::*;
  import mth_deriv_coef_pkg::*;
#(
    parameter int unsigned XW = 18,  // input sample width
    parameter longint DIFF_MAX = (longint'(1) << XW) - 1,  // largest |x[n+i] - x[n-i]|
    parameter int unsigned TAPS = 23
) (
    input  logic                          i_clk,
    input  logic [(TAPS-1)/2-1:0][XW-1:0] i_ahead,   // x[n+i] in entry i-1
    input  logic [(TAPS-1)/2-1:0][XW-1:0] i_behind,  // x[n-i] in entry i-1
    output logic [      XD_W-1:0]         o_xd
);

  localparam int unsigned HALF = (TAPS - 1) / 2;
  localparam int unsigned DW = XW + 1;  // pair difference

  // RESULT RANGE
  // The result stays within the sum of |C_i| times DIFF_MAX, so the product
  // sum is kept modulo 2^SUM_W and only its result bits are registered.

  function automatic longint result_bound(bit negative);
    longint span = 0;
    longint coef;
    for (int unsigned i = 1; i <= HALF; i++) begin
      coef = longint'(deriv_coef(TAPS, i));
      span += ((coef < 0) ? -coef : coef) * DIFF_MAX;
    end
    return ((negative ? -span : span) + (longint'(1) << (DERIV_CF - 1))) >>> DERIV_CF;
  endfunction

  function automatic int unsigned result_width();
    longint low = result_bound(1'b1);
    longint high = result_bound(1'b0);
    int unsigned width = 1;
    while (low < -(longint'(1) << (width - 1)) || high >= (longint'(1) << (width - 1))) width++;
    return width;
  endfunction

  localparam int unsigned RESULT_W = result_width();
  localparam int unsigned SUM_W = RESULT_W + DERIV_CF;  // product sum, kept modulo 2^SUM_W

  // ROW TABLE
  // Rows 0 to DIGITS-1 hold one CSD digit each, and row DIGITS is a constant.

  function automatic int unsigned digit_count();
    int unsigned count = 0;
    for (int unsigned i = 1; i <= HALF; i++) begin
      count += $countones(deriv_csd_pos(TAPS, i)) + $countones(deriv_csd_neg(TAPS, i));
    end
    return count;
  endfunction

  localparam int unsigned DIGITS = digit_count();
  localparam int unsigned ROWS = DIGITS + 1;

  // Row r as a flat digit index, (i - 1) * DERIV_CSD_W + k for digit k of C_i
  function automatic int unsigned row_digit(int unsigned row);
    int unsigned count = 0;
    logic [DERIV_CSD_W-1:0] digits;
    for (int unsigned i = 1; i <= HALF; i++) begin
      digits = deriv_csd_pos(TAPS, i) | deriv_csd_neg(TAPS, i);
      for (int unsigned k = 0; k < DERIV_CSD_W; k++) begin
        if (digits[k]) begin
          if (count == row) return (i - 1) * DERIV_CSD_W + k;
          count++;
        end
      end
    end
    return 0;
  endfunction

  function automatic int unsigned row_coef(int unsigned row);
    return row_digit(row) / DERIV_CSD_W + 1;
  endfunction

  function automatic int unsigned row_shift(int unsigned row);
    return row_digit(row) % DERIV_CSD_W;
  endfunction

  function automatic bit row_neg(int unsigned row);
    logic [DERIV_CSD_W-1:0] negative = deriv_csd_neg(TAPS, row_coef(row));
    return negative[row_shift(row)];
  endfunction

  // Every digit row carries d with its sign bit inverted, which reads as the
  // unsigned value d + 2^(DW-1). A negative digit uses ~d, worth -d - 1. The
  // constant row takes back the offsets and adds the rounding half.
  function automatic logic [SUM_W-1:0] constant_row();
    logic [SUM_W-1:0] value = SUM_W'(1) << (DERIV_CF - 1);
    for (int unsigned r = 0; r < DIGITS; r++) begin
      value -= SUM_W'(1) << (DW - 1 + row_shift(r));
      if (row_neg(r)) value += SUM_W'(1) << row_shift(r);
    end
    return value;
  endfunction

  // CARRY-SAVE TREE SHAPE
  // Each level turns every group of three rows into two and passes the rest.

  function automatic int unsigned level_rows(int unsigned level);
    int unsigned rows = ROWS;
    for (int unsigned l = 0; l < level; l++) rows = 2 * (rows / 3) + rows % 3;
    return rows;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels = 0;
    while (level_rows(levels) > 2) levels++;
    return levels;
  endfunction

  function automatic int unsigned level_base(int unsigned level);
    int unsigned base = 0;
    for (int unsigned l = 0; l < level; l++) base += level_rows(l);
    return base;
  endfunction

  localparam int unsigned LEVELS = level_count();
  localparam int unsigned TREE_ROWS = level_base(LEVELS + 1);
  localparam int unsigned LAST = level_base(LEVELS);
  localparam logic [SUM_W-1:0] ROW_CONST = constant_row();

  logic [HALF-1:0][DW-1:0] diff;
  logic [TREE_ROWS-1:0][SUM_W-1:0] tree;
  logic [DERIV_CF:0] fraction_sum;
  logic [RESULT_W-1:0] sum_r;
  logic [RESULT_W-1:0] carry_r;
  logic fraction_carry_r;
  logic [RESULT_W-1:0] xd_nxt;
  logic [RESULT_W-1:0] xd_r;

  // PAIR DIFFERENCES
  for (genvar i = 0; i < HALF; i++) begin : g_diff
    assign diff[i] = {i_ahead[i][XW-1], i_ahead[i]} - {i_behind[i][XW-1], i_behind[i]};
  end

  // DIGIT ROWS
  for (genvar r = 0; r < DIGITS; r++) begin : g_row
    localparam int unsigned COEF = row_coef(r) - 1;
    localparam int unsigned SHIFT = row_shift(r);
    logic [DW-1:0] biased;

    if (row_neg(r)) begin : g_neg
      assign biased = {diff[COEF][DW-1], ~diff[COEF][DW-2:0]};
    end else begin : g_pos
      assign biased = {~diff[COEF][DW-1], diff[COEF][DW-2:0]};
    end
    assign tree[r] = SUM_W'(biased) << SHIFT;
  end
  assign tree[DIGITS] = ROW_CONST;

  // 3:2 COMPRESSOR LEVELS
  for (genvar l = 1; l <= LEVELS; l++) begin : g_level
    localparam int unsigned IN_BASE = level_base(l - 1);
    localparam int unsigned IN_ROWS = level_rows(l - 1);
    localparam int unsigned OUT_BASE = level_base(l);
    localparam int unsigned GROUPS = IN_ROWS / 3;

    for (genvar g = 0; g < GROUPS; g++) begin : g_csa
      logic [SUM_W-1:0] a;
      logic [SUM_W-1:0] b;
      logic [SUM_W-1:0] c;

      assign a = tree[IN_BASE+3*g];
      assign b = tree[IN_BASE+3*g+1];
      assign c = tree[IN_BASE+3*g+2];
      assign tree[OUT_BASE+2*g] = a ^ b ^ c;
      assign tree[OUT_BASE+2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
    end

    for (genvar p = 0; p < IN_ROWS % 3; p++) begin : g_pass
      assign tree[OUT_BASE+2*GROUPS+p] = tree[IN_BASE+3*GROUPS+p];
    end
  end

  // CARRY-SAVE REGISTER
  // The fractional columns are added before the register and only their
  // carry is kept, so both rows are registered from bit DERIV_CF up.
  assign fraction_sum = (DERIV_CF + 1)'(tree[LAST][DERIV_CF-1:0]) +
      (DERIV_CF + 1)'(tree[LAST+1][DERIV_CF-1:0]);

  always_ff @(posedge i_clk) begin
    sum_r <= tree[LAST][SUM_W-1:DERIV_CF];
    carry_r <= tree[LAST+1][SUM_W-1:DERIV_CF];
    fraction_carry_r <= fraction_sum[DERIV_CF];
  end

  // FINAL ADD
  assign xd_nxt = sum_r + carry_r + RESULT_W'(fraction_carry_r);

  always_ff @(posedge i_clk) begin
    xd_r <= xd_nxt;
  end

  assign o_xd = XD_W'($signed(xd_r));

  // ASSERTIONS
`ifndef SYNTHESIS
  if (RESULT_W > XD_W) begin : g_width_check
    $error("mth_deriv_lane: result of %0d bits does not fit XD_W", RESULT_W);
  end

  // The tree must add up to the exact product sum of the same window.
  logic signed [SUM_W-1:0] tree_total;
  logic signed [SUM_W-1:0] expected_total;

  always_comb begin
    expected_total = SUM_W'(1) << (DERIV_CF - 1);
    for (int unsigned i = 1; i <= HALF; i++) begin
      expected_total += SUM_W'(deriv_coef(TAPS, i)) * SUM_W'($signed(diff[i-1]));
    end
  end

  assign tree_total = tree[LAST] + tree[LAST+1];

  a_tree_sum :
  assert property (@(posedge i_clk) !$isunknown(diff) |-> tree_total == expected_total);
`endif

endmodule
