// Latch-based clock gate, held open in reset and in test mode.
module mth_clk_gate (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_en,
    input  logic i_test_mode,
    output logic o_gclk
);

  logic enable;

  // Reset forces the gate open so that one reset cycle reaches every gated register.
  assign enable = i_en || !i_rst_n;

  // MTH_ASAP7_CELLS is defined by the synthesis flow.
`ifdef MTH_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (enable),
      .SE  (i_test_mode),
      .GCLK(o_gclk)
  );
`else
  logic enable_r;  // transparent while i_clk is low

  always_latch begin
    if (!i_clk) begin
      enable_r = enable || i_test_mode;
    end
  end

  assign o_gclk = i_clk && enable_r;
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef MTH_ASAP7_CELLS
  // The latch holds the enable of the low phase through the high phase.
  a_latch_follows_enable :
  assert property (@(posedge i_clk) enable_r == (enable || i_test_mode));
`endif

  // Test mode is checked at the gate output, so that the cell variant is
  // covered too. At a falling edge the sampled output is that of the high
  // phase just ended, and test mode is sampled at this falling edge and the
  // one before, which bracket the low phase that latched the enable.
  a_open_in_test_mode :
  assert property (@(negedge i_clk) i_test_mode && $past(i_test_mode) |-> o_gclk);
`endif

endmodule
