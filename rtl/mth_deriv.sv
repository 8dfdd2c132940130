// Antisymmetric FIR differentiator across the aggregate sample stream.
module mth_deriv
  import mth_pkg::*;
#(
    parameter int unsigned LANES    = 16,
    parameter int unsigned IN_W     = LVL_W,
    parameter int unsigned IN_SHIFT = 0,
    parameter int unsigned TAPS     = 23
) (
    input  logic                       i_clk,
    input  logic [LANES-1:0][IN_W-1:0] i_x,
    output logic [LANES-1:0][XD_W-1:0] o_xd
);

  localparam int unsigned HALF = (TAPS - 1) / 2;
  localparam int unsigned NB = (HALF + LANES - 1) / LANES;
  localparam int unsigned DLAT = NB + DERIV_PIPE;

  // A rounded full-scale positive input reaches 2^(IN_W-IN_SHIFT-1), so the
  // rounded sample keeps one more bit than the plain shift would give.
  localparam int unsigned XW = (IN_SHIFT == 0) ? IN_W : IN_W - IN_SHIFT + 1;

  // History holds the newest cycle plus everything back to HALF samples
  // before the oldest center sample. The window is its low WIN samples.
  localparam int unsigned HIST = (NB + 1) * LANES + HALF;
  localparam int unsigned WIN = LANES + 2 * HALF;

  logic [LANES-1:0][IN_W-1:0] in_r;
  logic [LANES-1:0][  XW-1:0] rounded;
  logic [ HIST-1:0][  XW-1:0] hist_nxt;
  logic [ HIST-1:0][  XW-1:0] hist_r;

  // INPUT REGISTER
  // The input is registered before the rounding add so that neither the add
  // nor the history load sits on a path from another unit.
  always_ff @(posedge i_clk) begin
    in_r <= i_x;
  end

  // INPUT ROUNDING
  for (genvar l = 0; l < LANES; l++) begin : g_round
    if (IN_SHIFT == 0) begin : g_pass
      assign rounded[l] = in_r[l];
    end else begin : g_shift
      logic [IN_W:0] widened;

      assign widened = {in_r[l][IN_W-1], in_r[l]} + (IN_W + 1)'(1 << (IN_SHIFT - 1));
      assign rounded[l] = XW'(widened >> IN_SHIFT);
    end
  end

  // SAMPLE HISTORY
  // Sample k of hist_r is sample LANES*c - HALF + k of the stream, where c is
  // the center cycle, NB cycles older than the newest one.
  assign hist_nxt = {rounded, hist_r[HIST-1:LANES]};

  always_ff @(posedge i_clk) begin
    hist_r <= hist_nxt;
  end

  // PER-SAMPLE FILTERS
  for (genvar s = 0; s < LANES; s++) begin : g_lane
    logic [HALF-1:0][XW-1:0] ahead;
    logic [HALF-1:0][XW-1:0] behind;

    for (genvar i = 1; i <= HALF; i++) begin : g_pair
      assign ahead[i-1]  = hist_r[HALF+s+i];
      assign behind[i-1] = hist_r[HALF+s-i];
    end

    mth_deriv_lane #(
        .XW  (XW),
        .TAPS(TAPS)
    ) u_lane (
        .i_clk(i_clk),
        .i_ahead(ahead),
        .i_behind(behind),
        .o_xd(o_xd[s])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The lane pipeline is the input register, the history register, the
  // carry-save register and the output register.
  if (DERIV_PIPE != 4) begin : g_pipe_check
    $error("mth_deriv: pipeline depth 4 does not match DERIV_PIPE = %0d", DERIV_PIPE);
  end

  if (TAPS < mth_deriv_coef_pkg::DERIV_TAPS_MIN || TAPS > mth_deriv_coef_pkg::DERIV_TAPS_MAX ||
      TAPS % 2 == 0) begin : g_taps_check
    $error("mth_deriv: no coefficient table for TAPS = %0d", TAPS);
  end

  if (DLAT != deriv_lookahead(LANES, TAPS) + DERIV_PIPE) begin : g_latency_check
    $error("mth_deriv: latency %0d differs from the specification's", DLAT);
  end

  if (WIN > HIST) begin : g_window_check
    $error("mth_deriv: window of %0d samples does not fit the history", WIN);
  end

  // The sum of 2|C_i| stays below 2^17, so the output needs three bits over the
  // rounded input's magnitude.
  if (IN_W - IN_SHIFT + 3 > XD_W) begin : g_width_check
    $error("mth_deriv: IN_W - IN_SHIFT = %0d leaves no headroom in XD_W", IN_W - IN_SHIFT);
  end

`endif

endmodule
