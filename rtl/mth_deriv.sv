// Antisymmetric FIR differentiator across the aggregate sample stream.
module mth_deriv
  import mth_pkg::*;
  import mth_deriv_coef_pkg::*;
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

  // INPUT RANGE
  // A shifted input is x' of the same table over LVL_W-bit levels, which
  // stays well inside IN_W bits. Its rounded samples and their pair
  // differences are sized from that range rather than from IN_W.

  function automatic longint coef_sum();
    longint sum = 0;
    longint coef;
    for (int unsigned i = 1; i <= HALF; i++) begin
      coef = longint'(deriv_coef(TAPS, i));
      sum += (coef < 0) ? -coef : coef;
    end
    return sum;
  endfunction

  function automatic longint first_stage_bound(bit negative);
    longint span = coef_sum() * ((longint'(1) << LVL_W) - 1);
    longint sum = (negative ? -span : span) + (longint'(1) << (DERIV_CF - 1));
    return sum >>> DERIV_CF;
  endfunction

  function automatic longint rounded_bound(bit negative);
    if (IN_SHIFT == 0)
      return negative ? -(longint'(1) << (IN_W - 1)) : (longint'(1) << (IN_W - 1)) - 1;
    return (first_stage_bound(negative) + ((longint'(1) << IN_SHIFT) >>> 1)) >>> IN_SHIFT;
  endfunction

  function automatic int unsigned signed_width(longint low, longint high);
    int unsigned width = 1;
    while (low < -(longint'(1) << (width - 1)) || high >= (longint'(1) << (width - 1))) width++;
    return width;
  endfunction

  function automatic int unsigned result_width(longint diff_max);
    longint span = coef_sum() * diff_max;
    longint low = (-span + (longint'(1) << (DERIV_CF - 1))) >>> DERIV_CF;
    longint high = (span + (longint'(1) << (DERIV_CF - 1))) >>> DERIV_CF;
    return signed_width(low, high);
  endfunction

  localparam longint X_LOW = rounded_bound(1'b1);
  localparam longint X_HIGH = rounded_bound(1'b0);
  localparam int unsigned XW = signed_width(X_LOW, X_HIGH);
  localparam longint DIFF_MAX = X_HIGH - X_LOW;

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
        .XW(XW),
        .DIFF_MAX(DIFF_MAX),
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

  // The pair differences cancel any offset common to the history, so this is
  // the only check that the history holds the rounded samples themselves.
  if (IN_SHIFT > 0) begin : g_round_check
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic signed [IN_W-1:0] sample;

      assign sample = $signed(in_r[l]);

      a_rounded :
      assert property (@(posedge i_clk) !$isunknown(
          sample
      ) |-> rounded[l] == XW'((sample >>> IN_SHIFT) + IN_W'(sample[IN_SHIFT-1])));
    end
  end

  // The skew stage reads x'' in its low X2_W bits.
  if (IN_SHIFT > 0 && result_width(DIFF_MAX) > X2_W) begin : g_width_check
    $error("mth_deriv: x'' needs %0d bits, more than X2_W", result_width(DIFF_MAX));
  end

`endif

endmodule
