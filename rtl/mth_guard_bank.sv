// Coefficient state bank, updated once per block at the commit.
module mth_guard_bank
  import mth_pkg::*;
#(
    parameter int unsigned M = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // COMMIT CONTROL
    input logic i_commit,
    input logic i_load,
    input logic i_adapt,

    // SOLVER STEPS
    input logic                         i_step_valid,
    input logic [M-1:0][DT_STATE_W-1:0] i_step,

    // FACTORY SET
    input logic [M-1:0][ OFS_W-1:0] i_fact_offset,
    input logic [M-1:0][GAIN_W-1:0] i_fact_gain,
    input logic [M-1:0][  DT_W-1:0] i_fact_dt,
    input logic [M-1:0][TRIM_W-1:0] i_fact_code,

    // CURRENT SET
    output logic                         o_set_valid,
    output logic [M-1:0][     OFS_W-1:0] o_offset,
    output logic [M-1:0][    GAIN_W-1:0] o_gain,
    output logic [M-1:0][      DT_W-1:0] o_dt,
    output logic [M-1:0][DT_STATE_W-1:0] o_dt_state,
    output logic [M-1:0][    TRIM_W-1:0] o_code,
    output logic [M-1:0][    TRIM_W-1:0] o_trim_code
);

  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1) << GAIN_FRAC;

  // SATURATING ARITHMETIC
  function automatic logic [DT_STATE_W-1:0] add_state(input logic [DT_STATE_W-1:0] state,
                                                      input logic [DT_STATE_W-1:0] step);
    logic [DT_STATE_W:0] sum;
    sum = {state[DT_STATE_W-1], state} + {step[DT_STATE_W-1], step};
    if (sum[DT_STATE_W] != sum[DT_STATE_W-1]) begin
      add_state = {sum[DT_STATE_W], {(DT_STATE_W - 1) {~sum[DT_STATE_W]}}};
    end else begin
      add_state = sum[DT_STATE_W-1:0];
    end
  endfunction

  // Adding the first dropped bit is the same as adding half an LSB before
  // the floor.
  function automatic logic [DT_W-1:0] state_to_dt(input logic [DT_STATE_W-1:0] state);
    logic [DT_W:0] scaled;
    scaled = {state[DT_STATE_W-1], state[DT_STATE_W-1:DT_STATE_FRAC]}
        + (DT_W + 1)'(state[DT_STATE_FRAC-1]);
    if (scaled[DT_W] != scaled[DT_W-1]) begin
      state_to_dt = {scaled[DT_W], {(DT_W - 1) {~scaled[DT_W]}}};
    end else begin
      state_to_dt = scaled[DT_W-1:0];
    end
  endfunction

  // LIVE SET
  logic [M-1:0][OFS_W-1:0] live_offset_r;
  logic [M-1:0][OFS_W-1:0] live_offset_nxt;
  logic [M-1:0][GAIN_W-1:0] live_gain_r;
  logic [M-1:0][GAIN_W-1:0] live_gain_nxt;
  logic [M-1:0][DT_STATE_W-1:0] live_state_r;
  logic [M-1:0][DT_STATE_W-1:0] live_state_nxt;
  logic [M-1:0][DT_W-1:0] live_dt_r;
  logic [M-1:0][DT_W-1:0] live_dt_nxt;
  logic [M-1:0][TRIM_W-1:0] live_code_r;
  logic [M-1:0][TRIM_W-1:0] live_code_nxt;

  // ADAPTED STATE
  logic adapt_ready_r;
  logic adapt_ready_nxt;
  logic [M-1:0][DT_STATE_W-1:0] adapt_state_r;
  logic [M-1:0][DT_STATE_W-1:0] adapt_state_nxt;

  // OUTPUT TIMING
  logic set_valid_r;
  logic [M-1:0][TRIM_W-1:0] trim_code_r;

  // STEP ACCUMULATION
  // The adapted state is summed when the steps arrive, so the commit cycle
  // only has to round it. The live state cannot move in between, because a
  // step set always lands between two commits.
  always_comb begin
    adapt_state_nxt = adapt_state_r;
    if (i_step_valid) begin
      for (int c = 0; c < M; c++) begin
        adapt_state_nxt[c] = add_state(live_state_r[c], i_step[c]);
      end
    end
  end

  always_comb begin
    adapt_ready_nxt = adapt_ready_r;
    if (i_commit) begin
      adapt_ready_nxt = 1'b0;
    end
    if (i_step_valid) begin
      adapt_ready_nxt = 1'b1;
    end
  end

  // COMMIT
  always_comb begin
    live_offset_nxt = live_offset_r;
    live_gain_nxt = live_gain_r;
    live_state_nxt = live_state_r;
    live_dt_nxt = live_dt_r;
    live_code_nxt = live_code_r;
    if (i_commit && i_load) begin
      for (int c = 0; c < M; c++) begin
        live_offset_nxt[c] = i_fact_offset[c];
        live_gain_nxt[c] = i_fact_gain[c];
        live_state_nxt[c] = {i_fact_dt[c], DT_STATE_FRAC'(0)};
        live_dt_nxt[c] = i_fact_dt[c];
        live_code_nxt[c] = i_fact_code[c];
      end
    end else if (i_commit && i_adapt && adapt_ready_r) begin
      for (int c = 0; c < M; c++) begin
        live_state_nxt[c] = adapt_state_r[c];
        live_dt_nxt[c] = state_to_dt(adapt_state_r[c]);
      end
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_offset_r <= '0;
      live_gain_r <= {M{GAIN_ONE}};
      live_state_r <= '0;
      live_dt_r <= '0;
      live_code_r <= '0;
      adapt_ready_r <= 1'b0;
      set_valid_r <= 1'b0;
      trim_code_r <= '0;
    end else begin
      live_offset_r <= live_offset_nxt;
      live_gain_r <= live_gain_nxt;
      live_state_r <= live_state_nxt;
      live_dt_r <= live_dt_nxt;
      live_code_r <= live_code_nxt;
      adapt_ready_r <= adapt_ready_nxt;
      set_valid_r <= i_commit;
      trim_code_r <= live_code_r;
    end
  end

  // Datapath only, never read before adapt_ready_r is set.
  always_ff @(posedge i_clk) begin
    adapt_state_r <= adapt_state_nxt;
  end

  // OUTPUTS
  assign o_set_valid = set_valid_r;
  assign o_offset = live_offset_r;
  assign o_gain = live_gain_r;
  assign o_dt = live_dt_r;
  assign o_dt_state = live_state_r;
  assign o_code = live_code_r;

  // The trim codes leave the chip and must read zero while reset is low,
  // which includes the first reset cycle before the register has cleared.
  assign o_trim_code = i_rst_n ? trim_code_r : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (DT_STATE_W - DT_STATE_FRAC != DT_W) begin : g_format_check
    $error("mth_guard_bank: the loop state must be dt plus DT_STATE_FRAC bits");
  end

  function automatic logic [M-1:0][DT_W-1:0] state_to_dt_all(
      input logic [M-1:0][DT_STATE_W-1:0] state);
    for (int c = 0; c < M; c++) begin
      state_to_dt_all[c] = state_to_dt(state[c]);
    end
  endfunction

  a_set_valid_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |=> o_set_valid);

  a_set_valid_only_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit |=> !o_set_valid);

  a_state_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit |=> $stable(live_state_r));

  a_offset_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit |=> $stable(live_offset_r));

  a_gain_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit |=> $stable(live_gain_r));

  a_code_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit |=> $stable(live_code_r));

  a_trim_follows_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_trim_code == $past(o_code));

  a_dt_matches_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dt == state_to_dt_all(live_state_r));

  // The solver finishes ahead of the commit, so a step set never arrives
  // in the commit cycle itself.
  a_step_before_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_step_valid && i_commit));

  a_reference_step_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step_valid |-> i_step[0] == '0);
`endif

endmodule
