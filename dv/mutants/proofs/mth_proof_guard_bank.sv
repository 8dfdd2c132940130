// Equivalence miter of the coefficient bank inside the guard against its unchanged copy.
module mth_proof_guard_bank
  import mth_pkg::*;
#(
    parameter int unsigned M = 4
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_decide,
    input logic                                 i_commit,
    input mth_cfg_t                             i_blk_cfg,
    input mth_cfg_t                             i_prev_cfg,
    input logic                                 i_step_valid,
    input logic        [M-1:0][ DT_STATE_W-1:0] i_step,
    input logic                                 i_stat_valid,
    input logic        [M-1:0][ OFS_STEP_W-1:0] i_ofs_step,
    input logic        [M-1:0][GAIN_STEP_W-1:0] i_gain_step,
    input logic                                 i_det_valid,
    input mth_freeze_t                          i_freeze,
    input logic        [M-1:0]                  i_hits,
    input logic                                 i_move_valid,
    input logic        [M-1:0][     MOVE_W-1:0] i_move,
    input logic        [M-1:0]                  i_end_stop,
    input logic        [M-1:0]                  i_reverse,
    input logic        [M-1:0][      OFS_W-1:0] i_fact_offset,
    input logic        [M-1:0][     GAIN_W-1:0] i_fact_gain,
    input logic        [M-1:0][       DT_W-1:0] i_fact_dt,
    input logic        [M-1:0][     TRIM_W-1:0] i_fact_code
);

  logic prop_valid;
  logic [M-1:0][DT_STATE_W-1:0] prop_state;
  logic skew_adapt;
  logic rollback;
  logic set_valid;
  logic [M-1:0][OFS_W-1:0] offset;
  logic [M-1:0][GAIN_W-1:0] gain;
  logic [M-1:0][DT_W-1:0] dt;
  logic [M-1:0][DT_STATE_W-1:0] dt_state;
  logic [M-1:0][TRIM_W-1:0] code;
  logic [M-1:0][TRIM_W-1:0] trim_code;
  mth_report_t report;
  mth_guard_status_t status;

  logic gold_set_valid;
  logic [M-1:0][OFS_W-1:0] gold_offset;
  logic [M-1:0][OFS_STATE_W-1:0] gold_ofs_state;
  logic [M-1:0][GAIN_W-1:0] gold_gain;
  logic [M-1:0][DT_W-1:0] gold_dt;
  logic [M-1:0][DT_STATE_W-1:0] gold_dt_state;
  logic [M-1:0][TRIM_W-1:0] gold_code;
  logic [M-1:0][TRIM_W-1:0] gold_trim_code;
  logic [M-1:0][STATIC_W-1:0] gold_z_ref;
  logic [M-1:0] gold_sat;

  // GUARD WITH THE MUTATED BANK
  mth_guard #(
      .M(M)
  ) u_guard (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_decide(i_decide),
      .i_commit(i_commit),
      .i_blk_cfg(i_blk_cfg),
      .i_prev_cfg(i_prev_cfg),
      .i_step_valid(i_step_valid),
      .i_step(i_step),
      .i_stat_valid(i_stat_valid),
      .i_ofs_step(i_ofs_step),
      .i_gain_step(i_gain_step),
      .i_det_valid(i_det_valid),
      .i_freeze(i_freeze),
      .i_hits(i_hits),
      .i_move_valid(i_move_valid),
      .i_move(i_move),
      .i_end_stop(i_end_stop),
      .i_reverse(i_reverse),
      .i_fact_offset(i_fact_offset),
      .i_fact_gain(i_fact_gain),
      .i_fact_dt(i_fact_dt),
      .i_fact_code(i_fact_code),
      .o_prop_valid(prop_valid),
      .o_prop_state(prop_state),
      .o_skew_adapt(skew_adapt),
      .o_rollback(rollback),
      .o_set_valid(set_valid),
      .o_offset(offset),
      .o_gain(gain),
      .o_dt(dt),
      .o_dt_state(dt_state),
      .o_code(code),
      .o_trim_code(trim_code),
      .o_report(report),
      .o_status(status)
  );

  // UNCHANGED BANK IN LOCKSTEP
  // The unchanged bank sees exactly the inputs of the mutated one. While their
  // outputs agree, a guard built around either bank takes the same inputs in
  // every cycle, so equal bank outputs make the two guards equal.
  mth_guard_bank_gold #(
      .M(M)
  ) u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_commit(u_guard.u_bank.i_commit),
      .i_load(u_guard.u_bank.i_load),
      .i_rollback(u_guard.u_bank.i_rollback),
      .i_update(u_guard.u_bank.i_update),
      .i_snap_take(u_guard.u_bank.i_snap_take),
      .i_ref_take(u_guard.u_bank.i_ref_take),
      .i_upd_ofs_state(u_guard.u_bank.i_upd_ofs_state),
      .i_upd_gain(u_guard.u_bank.i_upd_gain),
      .i_upd_state(u_guard.u_bank.i_upd_state),
      .i_upd_code(u_guard.u_bank.i_upd_code),
      .i_fact_offset(u_guard.u_bank.i_fact_offset),
      .i_fact_gain(u_guard.u_bank.i_fact_gain),
      .i_fact_dt(u_guard.u_bank.i_fact_dt),
      .i_fact_code(u_guard.u_bank.i_fact_code),
      .o_set_valid(gold_set_valid),
      .o_offset(gold_offset),
      .o_ofs_state(gold_ofs_state),
      .o_gain(gold_gain),
      .o_dt(gold_dt),
      .o_dt_state(gold_dt_state),
      .o_code(gold_code),
      .o_trim_code(gold_trim_code),
      .o_z_ref(gold_z_ref),
      .o_sat(gold_sat)
  );

  // FIRST CYCLE
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  a_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // BLOCK ORDER
  // No block in track ends before a commit has started a track entry or a
  // factory load. The flag and the property are those of mth_formal_entry,
  // which proves a_track_after_entry for the sequencer and the block timer
  // as mth_top connects them to the guard.
  logic started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else if (i_commit && (i_blk_cfg.track_entry || i_blk_cfg.load)) begin
      started_r <= 1'b1;
    end
  end

  a_track_after_entry :
  assume property (@(posedge i_clk) init_r || started_r || (i_prev_cfg.mode != MODE_TRACK));

  // BANK OUTPUTS EQUAL
  // The first cycle shows the power-up state of both banks, which is not
  // cleared until its end.
  a_same_outputs :
  assert property (@(posedge i_clk) init_r ||
      {gold_set_valid, gold_offset, gold_ofs_state, gold_gain, gold_dt, gold_dt_state,
       gold_code, gold_trim_code, gold_z_ref, gold_sat}
      == {u_guard.u_bank.o_set_valid, u_guard.u_bank.o_offset, u_guard.u_bank.o_ofs_state,
          u_guard.u_bank.o_gain,
          u_guard.u_bank.o_dt, u_guard.u_bank.o_dt_state, u_guard.u_bank.o_code,
          u_guard.u_bank.o_trim_code, u_guard.u_bank.o_z_ref, u_guard.u_bank.o_sat});

  // INDUCTION INVARIANTS
  // The two banks hold the same registers except the snapshot state, which
  // may differ only until the commit that sets the flag. Before that commit
  // the guard has made no track decision, so it has no drift rollback, and
  // the commit itself takes the snapshot.
  a_track_started :
  assert property (@(posedge i_clk) init_r || started_r || !u_guard.track_r);

  a_rollback_started :
  assert property (@(posedge i_clk) init_r || started_r
      || !(u_guard.rollback_r && !u_guard.runaway_r));

  a_snapshot_same :
  assert property (@(posedge i_clk) init_r || !started_r
      || (u_gold.snap_state_r == u_guard.u_bank.snap_state_r));

  a_registers_same :
  assert property (@(posedge i_clk) init_r ||
      {u_gold.live_ofs_state_r, u_gold.live_offset_r, u_gold.live_gain_r, u_gold.live_state_r,
       u_gold.live_dt_r, u_gold.live_code_r, u_gold.snap_ofs_state_r, u_gold.snap_gain_r,
       u_gold.snap_code_r, u_gold.z_ref_r, u_gold.set_valid_r, u_gold.trim_code_r}
      == {u_guard.u_bank.live_ofs_state_r, u_guard.u_bank.live_offset_r,
          u_guard.u_bank.live_gain_r, u_guard.u_bank.live_state_r, u_guard.u_bank.live_dt_r,
          u_guard.u_bank.live_code_r, u_guard.u_bank.snap_ofs_state_r,
          u_guard.u_bank.snap_gain_r, u_guard.u_bank.snap_code_r, u_guard.u_bank.z_ref_r,
          u_guard.u_bank.set_valid_r, u_guard.u_bank.trim_code_r});

endmodule
