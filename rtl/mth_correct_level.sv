// Level stage of the correction path, with its own active offset and gain set.
module mth_correct_level
  import mth_pkg::*;
#(
    parameter int unsigned M = 8,
    parameter int unsigned IN_W = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // ALIGNED STREAM
    input logic [2*M-1:0][IN_W-1:0] i_x,
    input logic [2*M-1:0]           i_ovr,
    input logic                     i_bypass,
    input logic                     i_commit_g0,
    input logic                     i_commit_g1,

    // PENDING SET
    input logic [M-1:0][ OFS_W-1:0] i_pending_offset,
    input logic [M-1:0][GAIN_W-1:0] i_pending_gain,

    // LEVEL OUTPUT
    output logic [2*M-1:0][LVL_W-1:0] o_level,
    output logic [2*M-1:0]            o_ovr     // tag or level saturation
);

  localparam int unsigned LFSR_W = 32;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 32'h8020_0003;  // x^32 + x^22 + x^2 + x + 1

  // DITHER LFSR
  function automatic logic [LFSR_W-1:0] lfsr_next(input logic [LFSR_W-1:0] state);
    lfsr_next = (state >> 1) ^ (state[0] ? LFSR_TAPS : '0);
  endfunction

  function automatic logic [LFSR_W-1:0] lfsr_back(input logic [LFSR_W-1:0] state,
                                                  input int unsigned steps);
    lfsr_back = state;
    for (int k = 0; k < steps; k++) begin
      lfsr_back = lfsr_back[LFSR_W-1] ? {lfsr_back[LFSR_W-2:0] ^ LFSR_TAPS[LFSR_W-2:0], 1'b1} :
          {lfsr_back[LFSR_W-2:0], 1'b0};
    end
  endfunction

  localparam int unsigned LANES = 2 * M;
  localparam int unsigned XS_SHIFT = OUT_W - IN_W;
  localparam int unsigned DIFF_W = OUT_W + OFS_FRAC + 1;  // xs * 2^4 minus offset
  localparam int unsigned GAIN_SPLIT = GAIN_W / 2;  // gain bits in the low partial product
  localparam int unsigned PART_W = DIFF_W + GAIN_SPLIT;
  localparam int unsigned SUM_W = PART_W + 1;
  localparam int unsigned SCALE_SHIFT = GAIN_FRAC + OFS_FRAC - GAIN_SPLIT;
  localparam int unsigned SCALED_W = SUM_W - SCALE_SHIFT;
  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1) << GAIN_FRAC;
  localparam int unsigned DITHER_W = 5;  // r = 2u + 1, 1 to 31
  localparam int unsigned DITHER_SHIFT = SCALE_SHIFT - DITHER_W;  // r * 2^21 in sum LSBs
  localparam int unsigned DITHER_LAG = LEVEL_LAT - 1;  // ingress output to the rounding add
  localparam logic [LFSR_W-1:0] LFSR_SEED = lfsr_back(LFSR_W'(1), DITHER_LAG);
  localparam logic signed [SCALED_W-1:0] LVL_MAX = SCALED_W'({1'b0, {(LVL_W - 1) {1'b1}}});
  localparam logic signed [SCALED_W-1:0] LVL_MIN = ~LVL_MAX;

  logic [LFSR_W-1:0] lfsr_r;
  logic [M-1:0][OFS_W-1:0] active_offset_r;
  logic [M-1:0][GAIN_W-1:0] active_gain_r;
  logic [LANES-1:0][LVL_W-1:0] level_r;
  logic [LANES-1:0][LVL_W-1:0] level_nxt;
  logic [LANES-1:0] tag_operand_r;
  logic [LANES-1:0] tag_product_r;
  logic [LANES-1:0] ovr_r;
  logic [LANES-1:0] ovr_nxt;

  // ACTIVE SET
  // Group 1 lanes take the pending set in a commit_g1 cycle. The switch of
  // the active set at the end of that cycle moves group 0 one cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_offset_r <= '0;
      active_gain_r   <= {M{GAIN_ONE}};
    end else if (i_commit_g0 || i_commit_g1) begin
      active_offset_r <= i_pending_offset;
      active_gain_r   <= i_pending_gain;
    end
  end

  // The register runs DITHER_LAG states behind the dither sequence, which
  // starts at 1 after reset. The rounding add then reads the state of the
  // cycle in which its samples left ingress, without a delay line.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r <= LFSR_SEED;
    end else begin
      lfsr_r <= lfsr_next(lfsr_r);
    end
  end

  for (genvar s = 0; s < LANES; s++) begin : g_lane
    localparam int unsigned CHANNEL = s % M;
    localparam bit GROUP1 = s >= M;

    logic use_pending;
    logic signed [DIFF_W-1:0] diff_r;
    logic signed [DIFF_W-1:0] diff_nxt;
    logic [GAIN_W-1:0] gain_r;
    logic [GAIN_W-1:0] gain_nxt;
    logic signed [PART_W-1:0] part_low_r;
    logic signed [PART_W-1:0] part_low_nxt;
    logic signed [PART_W-1:0] part_high_r;
    logic signed [PART_W-1:0] part_high_nxt;
    logic signed [OUT_W-1:0] xs;
    logic signed [OFS_W-1:0] offset;
    logic signed [GAIN_SPLIT:0] gain_low;
    logic signed [GAIN_W-GAIN_SPLIT:0] gain_high;
    logic [DITHER_W-1:0] dither;
    logic signed [SUM_W-1:0] sum;
    logic signed [SCALED_W-1:0] scaled;
    logic saturated;

    // OPERANDS
    // Bypass forces offset 0 and gain 1.0, so the level equals xs exactly.
    assign use_pending = i_commit_g0 || (GROUP1 && i_commit_g1);
    assign xs = {i_x[s], XS_SHIFT'(0)};

    always_comb begin
      if (i_bypass) begin
        offset   = '0;
        gain_nxt = GAIN_ONE;
      end else if (use_pending) begin
        offset   = i_pending_offset[CHANNEL];
        gain_nxt = i_pending_gain[CHANNEL];
      end else begin
        offset   = active_offset_r[CHANNEL];
        gain_nxt = active_gain_r[CHANNEL];
      end
      diff_nxt = DIFF_W'($signed({xs, OFS_FRAC'(0)})) - DIFF_W'(offset);
    end

    // PARTIAL PRODUCTS
    assign gain_low = $signed({1'b0, gain_r[GAIN_SPLIT-1:0]});
    assign gain_high = $signed({1'b0, gain_r[GAIN_W-1:GAIN_SPLIT]});
    assign part_low_nxt = PART_W'(diff_r) * PART_W'(gain_low);
    assign part_high_nxt = PART_W'(diff_r) * PART_W'(gain_high);

    always_ff @(posedge i_clk) begin
      diff_r <= diff_nxt;
      gain_r <= gain_nxt;
      part_low_r <= part_low_nxt;
      part_high_r <= part_high_nxt;
    end

    // ROUND AND SATURATE
    assign dither = {
      lfsr_r[(s+24)%LFSR_W], lfsr_r[(s+16)%LFSR_W], lfsr_r[(s+8)%LFSR_W], lfsr_r[s], 1'b1
    };
    assign sum = SUM_W'(part_high_r) + SUM_W'(part_low_r >>> GAIN_SPLIT)
        + (SUM_W'(dither) << DITHER_SHIFT);
    assign scaled = SCALED_W'(sum >>> SCALE_SHIFT);

    always_comb begin
      saturated = 1'b1;
      if (scaled > LVL_MAX) begin
        level_nxt[s] = LVL_W'(LVL_MAX);
      end else if (scaled < LVL_MIN) begin
        level_nxt[s] = LVL_W'(LVL_MIN);
      end else begin
        level_nxt[s] = LVL_W'(scaled);
        saturated = 1'b0;
      end
      ovr_nxt[s] = tag_product_r[s] || saturated;
    end
  end

  // PIPELINE
  always_ff @(posedge i_clk) begin
    tag_operand_r <= i_ovr;
    tag_product_r <= tag_operand_r;
    level_r <= level_nxt;
    ovr_r <= ovr_nxt;
  end

  assign o_level = level_r;
  assign o_ovr   = ovr_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_commit_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_commit_g0 && i_commit_g1))
  else $error("mth_correct_level: commit flagged in both groups of one cycle");

  // The pipeline registers have no reset, so the check waits until the
  // pipeline holds only samples taken after reset.
  logic [LEVEL_LAT-1:0] filled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
    end else begin
      filled_r <= {filled_r[LEVEL_LAT-2:0], 1'b1};
    end
  end

  // Dither sequence from state 1, seen DITHER_LAG cycles later
  logic [LFSR_W-1:0] lfsr_ref_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_ref_r <= LFSR_W'(1);
    end else begin
      lfsr_ref_r <= lfsr_next(lfsr_ref_r);
    end
  end

  a_dither_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filled_r[DITHER_LAG-1] |-> lfsr_r == $past(
      lfsr_ref_r, DITHER_LAG
  ));

  function automatic logic [LANES-1:0][LVL_W-1:0] bypass_level(input logic [LANES-1:0][IN_W-1:0] x);
    for (int k = 0; k < LANES; k++) begin
      bypass_level[k] = LVL_W'($signed({x[k], XS_SHIFT'(0)}));
    end
  endfunction

  a_bypass_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filled_r[LEVEL_LAT-1] && $past(
      i_bypass, LEVEL_LAT
  ) |-> o_level == bypass_level(
      $past(i_x, LEVEL_LAT)
  ));

  a_bypass_no_saturation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filled_r[LEVEL_LAT-1] && $past(
      i_bypass, LEVEL_LAT
  ) |-> o_ovr == $past(
      i_ovr, LEVEL_LAT
  ));
`endif

endmodule
