// Formal wrapper for the commit rules of the coefficient state bank.
module mth_formal_bank
  import mth_pkg::*;
#(
    parameter int unsigned M = 4
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_commit,
    input logic                               i_load,
    input logic                               i_rollback,
    input mth_adapt_t                         i_update,
    input logic                               i_snap_take,
    input logic                               i_ref_take,
    input logic       [M-1:0][OFS_STATE_W-1:0] i_upd_ofs_state,
    input logic       [M-1:0][    GAIN_W-1:0] i_upd_gain,
    input logic       [M-1:0][DT_STATE_W-1:0] i_upd_state,
    input logic       [M-1:0][    TRIM_W-1:0] i_upd_code,
    input logic       [M-1:0][     OFS_W-1:0] i_fact_offset,
    input logic       [M-1:0][    GAIN_W-1:0] i_fact_gain,
    input logic       [M-1:0][      DT_W-1:0] i_fact_dt,
    input logic       [M-1:0][    TRIM_W-1:0] i_fact_code
);

  // Snapshot as one vector: offset state, gain, loop state, code.
  localparam int unsigned SNAP_W = M * (OFS_STATE_W + GAIN_W + DT_STATE_W + TRIM_W);
  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1) << GAIN_FRAC;

  typedef logic [SNAP_W-1:0] snap_t;

  logic set_valid;
  logic [M-1:0][OFS_W-1:0] offset;
  logic [M-1:0][OFS_STATE_W-1:0] ofs_state;
  logic [M-1:0][GAIN_W-1:0] gain;
  logic [M-1:0][DT_W-1:0] dt;
  logic [M-1:0][DT_STATE_W-1:0] dt_state;
  logic [M-1:0][TRIM_W-1:0] code;
  logic [M-1:0][TRIM_W-1:0] trim_code;
  logic [M-1:0][STATIC_W-1:0] z_ref;
  logic [M-1:0] sat;

  mth_guard_bank #(
      .M(M)
  ) u_bank (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_commit(i_commit),
      .i_load(i_load),
      .i_rollback(i_rollback),
      .i_update(i_update),
      .i_snap_take(i_snap_take),
      .i_ref_take(i_ref_take),
      .i_upd_ofs_state(i_upd_ofs_state),
      .i_upd_gain(i_upd_gain),
      .i_upd_state(i_upd_state),
      .i_upd_code(i_upd_code),
      .i_fact_offset(i_fact_offset),
      .i_fact_gain(i_fact_gain),
      .i_fact_dt(i_fact_dt),
      .i_fact_code(i_fact_code),
      .o_set_valid(set_valid),
      .o_offset(offset),
      .o_ofs_state(ofs_state),
      .o_gain(gain),
      .o_dt(dt),
      .o_dt_state(dt_state),
      .o_code(code),
      .o_trim_code(trim_code),
      .o_z_ref(z_ref),
      .o_sat(sat)
  );

  // REFERENCE ARITHMETIC
  // Δt is floor((state + 32) / 64), saturated to 18 bits.
  function automatic logic [DT_W-1:0] rounded_dt(input logic [DT_STATE_W-1:0] state);
    logic signed [DT_STATE_W:0] biased;
    logic signed [DT_STATE_W:0] scaled;
    biased = $signed({state[DT_STATE_W-1], state}) + (DT_STATE_W + 1)'(32);
    scaled = biased >>> DT_STATE_FRAC;
    if (scaled > $signed((DT_STATE_W + 1)'((1 << (DT_W - 1)) - 1))) begin
      rounded_dt = {1'b0, {(DT_W - 1) {1'b1}}};
    end else begin
      rounded_dt = scaled[DT_W-1:0];
    end
  endfunction

  function automatic logic [M-1:0][DT_W-1:0] rounded_all(input logic [M-1:0][DT_STATE_W-1:0] state);
    for (int c = 0; c < M; c++) begin
      rounded_all[c] = rounded_dt(state[c]);
    end
  endfunction

  // The offset is floor((state + 32) / 64), saturated to 20 bits.
  function automatic logic [M-1:0][OFS_W-1:0] rounded_offset(
      input logic [M-1:0][OFS_STATE_W-1:0] state);
    logic signed [OFS_STATE_W:0] scaled;
    for (int c = 0; c < M; c++) begin
      scaled = ($signed({state[c][OFS_STATE_W-1], state[c]}) + (OFS_STATE_W + 1)'(32))
          >>> OFS_STATE_FRAC;
      if (scaled > $signed((OFS_STATE_W + 1)'((1 << (OFS_W - 1)) - 1))) begin
        rounded_offset[c] = {1'b0, {(OFS_W - 1) {1'b1}}};
      end else begin
        rounded_offset[c] = scaled[OFS_W-1:0];
      end
    end
  endfunction

  // FIRST CYCLE
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // PREVIOUS CYCLE
  snap_t snap_ref_r;
  snap_t snap_ref;
  snap_t live_set;
  logic [M-1:0][DT_STATE_W-1:0] load_state;
  logic [M-1:0][OFS_STATE_W-1:0] load_ofs_state;
  logic [M-1:0][OFS_STATE_W-1:0] ofs_state_past_r;
  logic [M-1:0][GAIN_W-1:0] gain_past_r;
  logic [M-1:0][DT_W-1:0] dt_past_r;
  logic [M-1:0][DT_STATE_W-1:0] state_past_r;
  logic [M-1:0][TRIM_W-1:0] code_past_r;
  logic [M-1:0][OFS_STATE_W-1:0] upd_ofs_state_past_r;
  logic [M-1:0][GAIN_W-1:0] upd_gain_past_r;
  logic [M-1:0][DT_STATE_W-1:0] upd_state_past_r;
  logic [M-1:0][TRIM_W-1:0] upd_code_past_r;
  logic [M-1:0][OFS_STATE_W-1:0] load_ofs_state_past_r;
  logic [M-1:0][GAIN_W-1:0] fact_gain_past_r;
  logic [M-1:0][DT_W-1:0] fact_dt_past_r;
  logic [M-1:0][DT_STATE_W-1:0] load_state_past_r;
  logic [M-1:0][TRIM_W-1:0] fact_code_past_r;
  logic run_past_r = 1'b0;  // out of reset in the previous cycle
  logic commit_past_r;
  logic load_past_r;
  logic rollback_past_r;
  mth_adapt_t update_past_r;
  logic take_past_r;
  snap_t snap_before_r;

  always_comb begin
    for (int c = 0; c < M; c++) begin
      load_state[c] = {i_fact_dt[c], DT_STATE_FRAC'(0)};
      load_ofs_state[c] = {i_fact_offset[c], OFS_STATE_FRAC'(0)};
    end
  end

  always_ff @(posedge i_clk) begin
    ofs_state_past_r <= ofs_state;
    gain_past_r <= gain;
    dt_past_r <= dt;
    state_past_r <= dt_state;
    code_past_r <= code;
    upd_ofs_state_past_r <= i_upd_ofs_state;
    upd_gain_past_r <= i_upd_gain;
    upd_state_past_r <= i_upd_state;
    upd_code_past_r <= i_upd_code;
    load_ofs_state_past_r <= load_ofs_state;
    fact_gain_past_r <= i_fact_gain;
    fact_dt_past_r <= i_fact_dt;
    load_state_past_r <= load_state;
    fact_code_past_r <= i_fact_code;
    run_past_r <= i_rst_n && !init_r;
    commit_past_r <= i_commit;
    load_past_r <= i_load;
    rollback_past_r <= i_rollback;
    update_past_r <= i_update;
    snap_before_r <= snap_ref;
  end

  // REFERENCE SNAPSHOT
  // The snapshot is copied from the outputs in the cycle after each commit
  // that takes one, so it shares no register with the bank.
  assign live_set = {ofs_state, gain, dt_state, code};
  assign snap_ref = take_past_r ? live_set : snap_ref_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_ref_r  <= {{(M * OFS_STATE_W) {1'b0}}, {M{GAIN_ONE}}, {(M * (DT_STATE_W + TRIM_W)) {1'b0}}};
      take_past_r <= 1'b0;
    end else begin
      snap_ref_r  <= snap_ref;
      take_past_r <= i_commit && (i_load || i_snap_take);
    end
  end

  // ENVIRONMENT
  a_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // PROPERTIES
  // Conditions refer to the previous cycle, in which the commit was seen.
  logic commit_load;
  logic commit_rollback;
  logic commit_update;

  assign commit_load = run_past_r && commit_past_r && load_past_r;
  assign commit_rollback = run_past_r && commit_past_r && !load_past_r && rollback_past_r;
  assign commit_update = run_past_r && commit_past_r && !load_past_r && !rollback_past_r;

  a_hold_without_commit :
  assert property (@(posedge i_clk)
      !run_past_r || commit_past_r
      || ((ofs_state == ofs_state_past_r) && (gain == gain_past_r) && (dt == dt_past_r)
          && (dt_state == state_past_r) && (code == code_past_r)));

  a_load :
  assert property (@(posedge i_clk)
      !commit_load
      || ((ofs_state == load_ofs_state_past_r) && (gain == fact_gain_past_r) && (dt == fact_dt_past_r)
          && (dt_state == load_state_past_r) && (code == fact_code_past_r)));

  a_rollback_exact :
  assert property (@(posedge i_clk) !commit_rollback || (live_set == snap_before_r));

  a_offset_update :
  assert property (@(posedge i_clk)
      !commit_update
      || (ofs_state == (update_past_r.offset ? upd_ofs_state_past_r : ofs_state_past_r)));

  a_gain_update :
  assert property (@(posedge i_clk)
      !commit_update || (gain == (update_past_r.gain ? upd_gain_past_r : gain_past_r)));

  a_skew_update :
  assert property (@(posedge i_clk)
      !commit_update || (update_past_r.skew
      ? ((dt_state == upd_state_past_r) && (code == upd_code_past_r))
      : ((dt_state == state_past_r) && (code == code_past_r))));

  a_dt_rounded :
  assert property (@(posedge i_clk) init_r || (dt == rounded_all(dt_state)));

  a_offset_rounded :
  assert property (@(posedge i_clk) init_r || (offset == rounded_offset(ofs_state)));

  a_set_valid :
  assert property (@(posedge i_clk) !run_past_r || (set_valid == commit_past_r));

  a_trim_follows :
  assert property (@(posedge i_clk) !run_past_r || !i_rst_n || (trim_code == code_past_r));

  a_trim_reset :
  assert property (@(posedge i_clk) i_rst_n || (trim_code == '0));

  // INDUCTION INVARIANTS
  a_snapshot_matches :
  assert property (@(posedge i_clk)
      init_r || (snap_ref == {u_bank.snap_ofs_state_r, u_bank.snap_gain_r, u_bank.snap_state_r,
                              u_bank.snap_code_r}));

`ifdef VERILATOR
  // CONCURRENT FORMS
  s_hold_without_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit |=> $stable(
      {ofs_state, offset, gain, dt, dt_state, code}
  ));

  s_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_commit && i_load) |=> ({ofs_state, offset, gain, dt, dt_state, code} == $past(
      {load_ofs_state, i_fact_offset, i_fact_gain, i_fact_dt, load_state, i_fact_code}
  )));

  s_rollback_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_commit && !i_load && i_rollback) |=> (live_set == $past(
      snap_ref
  )));

  s_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_commit && !i_load && !i_rollback && (i_update == '0)) |=> $stable(
      {ofs_state, offset, gain, dt, dt_state, code}
  ));

  s_dt_rounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (dt == rounded_all(dt_state)));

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
