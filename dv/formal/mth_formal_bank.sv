// Formal wrapper for the commit rules of the coefficient state bank.
module mth_formal_bank
  import mth_pkg::*;
#(
    parameter int unsigned M = 4
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_commit,
    input logic                         i_load,
    input logic                         i_adapt,
    input logic                         i_step_valid,
    input logic [M-1:0][DT_STATE_W-1:0] i_step,
    input logic [M-1:0][     OFS_W-1:0] i_fact_offset,
    input logic [M-1:0][    GAIN_W-1:0] i_fact_gain,
    input logic [M-1:0][      DT_W-1:0] i_fact_dt,
    input logic [M-1:0][    TRIM_W-1:0] i_fact_code
);

  // Live set as one vector: offset, gain, dt, loop state, code.
  localparam int unsigned SET_W = M * (OFS_W + GAIN_W + DT_W + DT_STATE_W + TRIM_W);

  logic set_valid;
  logic [M-1:0][OFS_W-1:0] offset;
  logic [M-1:0][GAIN_W-1:0] gain;
  logic [M-1:0][DT_W-1:0] dt;
  logic [M-1:0][DT_STATE_W-1:0] dt_state;
  logic [M-1:0][TRIM_W-1:0] code;
  logic [M-1:0][TRIM_W-1:0] trim_code;

  mth_guard_bank #(
      .M(M)
  ) u_bank (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_commit(i_commit),
      .i_load(i_load),
      .i_adapt(i_adapt),
      .i_step_valid(i_step_valid),
      .i_step(i_step),
      .i_fact_offset(i_fact_offset),
      .i_fact_gain(i_fact_gain),
      .i_fact_dt(i_fact_dt),
      .i_fact_code(i_fact_code),
      .o_set_valid(set_valid),
      .o_offset(offset),
      .o_gain(gain),
      .o_dt(dt),
      .o_dt_state(dt_state),
      .o_code(code),
      .o_trim_code(trim_code)
  );

  // FIRST CYCLE
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // PREVIOUS CYCLE
  logic [SET_W-1:0] live_set;
  logic [SET_W-1:0] load_set;
  logic [M-1:0][DT_STATE_W-1:0] load_state;
  logic [SET_W-1:0] live_set_past_r;
  logic [SET_W-1:0] load_set_past_r;
  logic [M-1:0][TRIM_W-1:0] code_past_r;
  logic run_past_r = 1'b0;  // reset was high in the previous cycle
  logic commit_past_r;
  logic load_past_r;
  logic adapt_past_r;

  always_comb begin
    for (int c = 0; c < M; c++) begin
      load_state[c] = {i_fact_dt[c], DT_STATE_FRAC'(0)};
    end
  end

  assign live_set = {offset, gain, dt, dt_state, code};
  assign load_set = {i_fact_offset, i_fact_gain, i_fact_dt, load_state, i_fact_code};

  always_ff @(posedge i_clk) begin
    live_set_past_r <= live_set;
    load_set_past_r <= load_set;
    code_past_r <= code;
    run_past_r <= i_rst_n && !init_r;
    commit_past_r <= i_commit;
    load_past_r <= i_load;
    adapt_past_r <= i_adapt;
  end

  // ENVIRONMENT
  a_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // PROPERTIES
  a_hold_without_commit :
  assert property (@(posedge i_clk) !run_past_r || commit_past_r || (live_set == live_set_past_r));

  a_load_first :
  assert property (@(posedge i_clk)
      !run_past_r || !commit_past_r || !load_past_r || (live_set == load_set_past_r));

  a_frozen :
  assert property (@(posedge i_clk)
      !run_past_r || !commit_past_r || load_past_r || adapt_past_r || (live_set == live_set_past_r));

  a_set_valid :
  assert property (@(posedge i_clk) !run_past_r || (set_valid == commit_past_r));

  a_trim_follows :
  assert property (@(posedge i_clk) !run_past_r || !i_rst_n || (trim_code == code_past_r));

  a_trim_reset :
  assert property (@(posedge i_clk) i_rst_n || (trim_code == '0));

`ifdef VERILATOR
  // CONCURRENT FORMS
  s_hold_without_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit |=> $stable(live_set));

  s_load_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_commit && i_load) |=> (live_set == $past(
      load_set
  )));

  s_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_commit && !i_load && !i_adapt) |=> $stable(
      live_set
  ));

  s_set_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |=> set_valid);

  s_set_valid_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit |=> !set_valid);

  s_trim_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (trim_code == $past(code)));

  s_trim_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (trim_code == '0));
`endif

endmodule
