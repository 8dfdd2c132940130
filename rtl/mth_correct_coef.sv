// Pending coefficient set of the correction path, with its c2 squarer.
module mth_correct_coef
  import mth_pkg::*;
#(
    parameter int unsigned M = 8,
    parameter bit DERIV2 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // NEW SET
    input logic                     i_set_valid,
    input logic [M-1:0][ OFS_W-1:0] i_set_offset,
    input logic [M-1:0][GAIN_W-1:0] i_set_gain,
    input logic [M-1:0][  DT_W-1:0] i_set_dt,
    input logic                     i_set_x2_en,

    // PENDING SET
    output logic [M-1:0][ OFS_W-1:0] o_offset,
    output logic [M-1:0][GAIN_W-1:0] o_gain,
    output logic [M-1:0][  DT_W-1:0] o_dt,
    output logic [M-1:0][  C2_W-1:0] o_c2,
    output logic                     o_x2_en,
    output logic                     o_busy     // c2 not complete yet
);

  localparam int unsigned SQUARE_STEPS = 4;
  localparam int unsigned SQUARERS = M / SQUARE_STEPS;
  localparam int unsigned MAG_W = DT_W - 1;  // |dt| - 1 for negative dt, else dt
  localparam int unsigned SQUARE_W = 2 * DT_W - 1;  // dt squared is at most 2^34
  localparam int unsigned SQUARE_LOW = C2_SHIFT - 1;  // bits below the rounding half
  localparam int unsigned KEPT_W = SQUARE_W - SQUARE_LOW;
  localparam int unsigned STEP_W = $clog2(SQUARE_STEPS + 1);
  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1) << GAIN_FRAC;

  if (M % SQUARE_STEPS != 0) begin : g_bad_m
    $error("mth_correct_coef: M must be a multiple of %0d", SQUARE_STEPS);
  end

  logic [M-1:0][OFS_W-1:0] offset_r;
  logic [M-1:0][GAIN_W-1:0] gain_r;
  logic [M-1:0][DT_W-1:0] dt_r;
  logic [M-1:0][C2_W-1:0] c2_r;
  logic x2_en_r;
  logic [STEP_W-1:0] steps_r;
  logic [STEP_W-1:0] steps_nxt;
  logic square_valid_r;
  logic square_valid_nxt;
  logic [SQUARERS-1:0][KEPT_W-1:0] square_r;
  logic [SQUARERS-1:0][KEPT_W-1:0] square_nxt;
  logic [SQUARERS-1:0][C2_W-1:0] c2_group;

  // STEP CONTROL
  always_comb begin
    steps_nxt = steps_r;
    if (i_set_valid) begin
      steps_nxt = STEP_W'(SQUARE_STEPS);
    end else if (steps_r != '0) begin
      steps_nxt = steps_r - 1'b1;
    end
    square_valid_nxt = (steps_r != '0) && !i_set_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r <= '0;
      square_valid_r <= 1'b0;
    end else begin
      steps_r <= steps_nxt;
      square_valid_r <= square_valid_nxt;
    end
  end

  // PENDING SET
  // The dt set rotates through the squarers one group per step. After
  // SQUARE_STEPS steps it is back in channel order, and it is only read at a
  // commit, which comes after the last step.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_r <= '0;
      gain_r <= {M{GAIN_ONE}};
      dt_r <= '0;
      x2_en_r <= DERIV2;
    end else if (i_set_valid) begin
      offset_r <= i_set_offset;
      gain_r <= i_set_gain;
      dt_r <= i_set_dt;
      x2_en_r <= DERIV2 && i_set_x2_en;
    end else if (steps_r != '0) begin
      dt_r <= {dt_r[SQUARERS-1:0], dt_r[M-1:SQUARERS]};
    end
  end

  // SQUARERS
  // A negative dt is squared as its complement a = |dt| - 1, and 2a + 1 is
  // added back. Each pair of bits of a enters the sum once, at twice its
  // weight, so the array has about half the rows of a multiplier. Only the
  // bits from the rounding half up are kept, as no carry leaves the bits
  // below when the half is added.
  for (genvar u = 0; u < SQUARERS; u++) begin : g_square
    logic negative;
    logic [MAG_W-1:0] magnitude;
    logic [SQUARE_W-1:0] square;

    assign negative  = dt_r[u][DT_W-1];
    assign magnitude = negative ? ~dt_r[u][MAG_W-1:0] : dt_r[u][MAG_W-1:0];

    always_comb begin
      square = negative ? SQUARE_W'({magnitude, 1'b1}) : '0;
      for (int unsigned i = 0; i < MAG_W; i++) begin
        square += {SQUARE_W{magnitude[i]}} &
            ((SQUARE_W'(magnitude >> (i + 1)) << (2 * i + 2)) | (SQUARE_W'(1) << (2 * i)));
      end
    end

    assign square_nxt[u] = square[SQUARE_W-1:SQUARE_LOW];
    assign c2_group[u]   = C2_W'((square_r[u] + 1'b1) >> 1);
  end

  always_ff @(posedge i_clk) begin
    square_r <= square_nxt;
  end

  // C2 SET
  // Each rounded group enters at the top and moves down, so after
  // SQUARE_STEPS writes the first group sits at channel 0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_r <= '0;
    end else if (square_valid_r) begin
      c2_r <= {c2_group, c2_r[M-1:SQUARERS]};
    end
  end

  assign o_offset = offset_r;
  assign o_gain = gain_r;
  assign o_dt = dt_r;
  assign o_c2 = c2_r;
  assign o_x2_en = x2_en_r;
  assign o_busy = (steps_r != '0) || square_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_set_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_set_valid |-> !o_busy)
  else $error("mth_correct_coef: new set before c2 of the previous one was complete");

  a_steps_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steps_r <= STEP_W'(SQUARE_STEPS));

  if (!DERIV2) begin : g_x2_not_built
    a_x2_not_built :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_x2_en);
  end
`endif

endmodule
