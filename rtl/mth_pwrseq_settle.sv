// Window sums of one loop's scaled steps, swept over the channels before the commit.
module mth_pwrseq_settle
  import mth_pkg::*;
#(
    parameter int unsigned M = 8,
    parameter int unsigned STEP_W = OFS_W,
    parameter int unsigned SHIFT_W = KSHIFT_W,
    parameter int unsigned THR_W = OFS_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // STEPS OF THE BLOCK THAT ENDED
    input logic                           i_decide,
    input logic [      M-1:0][STEP_W-1:0] i_step,
    input logic [SHIFT_W-1:0]             i_shift,
    input logic [  THR_W-1:0]             i_thr,
    input logic                           i_open,

    // COMMIT
    input  logic i_take,
    output logic o_fits,
    output logic o_peak
);

  localparam int unsigned CHAN_W = (M > 2) ? $clog2(M) : 1;
  localparam int unsigned PEAK_W = THR_W + 4;  // 16·THR
  localparam int unsigned SCALED_W = PEAK_W + 1;  // signed, at most 16·THR in magnitude
  localparam int unsigned SUM_W = SCALED_W + BLOCKS_W;  // up to 255 scaled steps
  localparam int unsigned BUDGET_W = THR_W + BLOCKS_W;  // THR of up to 255 commits
  localparam int unsigned CMP_W = (STEP_W > PEAK_W) ? STEP_W : PEAK_W;

  // SWEEP STATE
  logic busy_r;
  logic [CHAN_W-1:0] chan_r;
  logic [BUDGET_W-1:0] bound_r;  // budget with the THR of this commit

  // PIPELINE
  logic scaled_valid_r;
  logic [CHAN_W-1:0] scaled_chan_r;
  logic [SCALED_W-1:0] scaled_r;
  logic scaled_peak_r;
  logic cand_valid_r;
  logic [SUM_W-1:0] cand_last_r;
  logic fits_r;
  logic peak_r;

  // WINDOW SUMS AND BUDGET
  // A sum or the budget is read only while the window is open, so none of
  // them needs a reset or a clear at the window end.
  logic [M-1:1][SUM_W-1:0] sum_r;
  logic [M-1:1][SUM_W-1:0] cand_r;
  logic [BUDGET_W-1:0] budget_r;

  // CHANNEL SELECT
  // Channel 1 is the reference and never steps. The sweep takes channel 2
  // in the decide cycle and one channel per cycle after it.
  logic [CHAN_W-1:0] chan;
  logic sweep;

  assign sweep = i_decide || busy_r;
  assign chan  = i_decide ? CHAN_W'(1) : chan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      chan_r <= '0;
    end else if (sweep) begin
      busy_r <= (chan != CHAN_W'(M - 1));
      chan_r <= chan + CHAN_W'(1);
    end
  end

  // SCALED STEP
  // |step|·2^k is above 16·THR exactly when |step| is above floor(16·THR / 2^k),
  // and below that bound the scaled step fits SCALED_W bits. A negative step
  // is compared through its complement, ~step = |step| − 1, to avoid a negation.
  logic [STEP_W-1:0] step;
  logic [STEP_W-1:0] step_inverted;
  logic [PEAK_W-1:0] limit;
  logic negative;
  logic peak;
  logic [SCALED_W-1:0] scaled;

  // The complement is taken at the step's own width before it is widened.
  assign step = i_step[chan];
  assign step_inverted = ~step;
  assign limit = {i_thr, 4'b0000} >> i_shift;
  assign negative = step[STEP_W-1];
  assign peak = negative ? (CMP_W'(step_inverted) >= CMP_W'(limit))
      : (CMP_W'(step) > CMP_W'(limit));
  assign scaled = SCALED_W'($signed(step)) << i_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scaled_valid_r <= 1'b0;
    end else begin
      scaled_valid_r <= sweep;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sweep) begin
      scaled_chan_r <= chan;
      scaled_r <= peak ? '0 : scaled;
      scaled_peak_r <= peak;
    end
  end

  // CANDIDATE SUMS
  // The new sums wait in the candidate bank until the commit says whether
  // the loop adapted.
  logic [SUM_W-1:0] base;
  logic [SUM_W-1:0] cand;

  assign base = i_open ? sum_r[scaled_chan_r] : '0;
  assign cand = base + SUM_W'($signed(scaled_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= scaled_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (scaled_valid_r) begin
      cand_r[scaled_chan_r] <= cand;
      cand_last_r <= cand;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      sum_r <= cand_r;
      budget_r <= bound_r;
    end
  end

  // WINDOW CHECKS
  // |sum| <= budget, with a negative sum compared through its complement.
  logic [SUM_W-1:0] cand_inverted;
  logic bounded;

  assign cand_inverted = ~cand_last_r;
  assign bounded = cand_last_r[SUM_W-1] ? (cand_inverted < SUM_W'(bound_r))
      : (cand_last_r <= SUM_W'(bound_r));

  always_ff @(posedge i_clk) begin
    if (i_decide) begin
      bound_r <= (i_open ? budget_r : '0) + BUDGET_W'(i_thr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fits_r <= 1'b1;
      peak_r <= 1'b0;
    end else if (i_decide) begin
      fits_r <= 1'b1;
      peak_r <= 1'b0;
    end else begin
      if (cand_valid_r) begin
        fits_r <= fits_r && bounded;
      end
      if (scaled_valid_r) begin
        peak_r <= peak_r || scaled_peak_r;
      end
    end
  end

  assign o_fits = fits_r;
  assign o_peak = peak_r;

  // UNUSED INPUTS
  logic unused;
  assign unused = ^i_step[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); a_reference_still :
  assert property (i_decide |-> i_step[0] == '0);

  a_one_sweep :
  assert property (i_decide |-> !busy_r && !scaled_valid_r && !cand_valid_r);

  a_sweep_length :
  assert property (i_decide |-> ##(M+1) !busy_r && !scaled_valid_r && !cand_valid_r);

  a_take_after_sweep :
  assert property (i_take |-> !sweep && !scaled_valid_r && !cand_valid_r);
`endif

endmodule
