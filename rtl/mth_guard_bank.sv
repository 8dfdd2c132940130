// Coefficient state bank, its snapshot and the drift references, written at the commit only.
module mth_guard_bank
  import mth_pkg::*;
#(
    parameter int unsigned M = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // COMMIT CONTROL
    input logic       i_commit,
    input logic       i_load,
    input logic       i_rollback,
    input mth_adapt_t i_update,
    input logic       i_snap_take,
    input logic       i_ref_take,

    // UPDATED SET
    input logic [M-1:0][OFS_STATE_W-1:0] i_upd_ofs_state,
    input logic [M-1:0][     GAIN_W-1:0] i_upd_gain,
    input logic [M-1:0][ DT_STATE_W-1:0] i_upd_state,
    input logic [M-1:0][     TRIM_W-1:0] i_upd_code,

    // FACTORY SET
    input logic [M-1:0][ OFS_W-1:0] i_fact_offset,
    input logic [M-1:0][GAIN_W-1:0] i_fact_gain,
    input logic [M-1:0][  DT_W-1:0] i_fact_dt,
    input logic [M-1:0][TRIM_W-1:0] i_fact_code,

    // CURRENT SET
    output logic                          o_set_valid,
    output logic [M-1:0][      OFS_W-1:0] o_offset,
    output logic [M-1:0][OFS_STATE_W-1:0] o_ofs_state,
    output logic [M-1:0][     GAIN_W-1:0] o_gain,
    output logic [M-1:0][       DT_W-1:0] o_dt,
    output logic [M-1:0][ DT_STATE_W-1:0] o_dt_state,
    output logic [M-1:0][     TRIM_W-1:0] o_code,
    output logic [M-1:0][     TRIM_W-1:0] o_trim_code,

    // DRIFT REFERENCE
    output logic [M-1:0][STATIC_W-1:0] o_z_ref,
    output logic [M-1:0]               o_sat     // state written by this cycle is saturated
);

  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1) << GAIN_FRAC;
  localparam logic [DT_STATE_W-1:0] STATE_MAX = {1'b0, {(DT_STATE_W - 1) {1'b1}}};
  localparam logic [DT_STATE_W-1:0] STATE_MIN = {1'b1, {(DT_STATE_W - 1) {1'b0}}};
  localparam int unsigned CODE_SHIFT = $clog2(TRIM_STATE_LSB);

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

  // Applied offset, floor((state + 32) / 64) saturated, as for dt.
  function automatic logic [OFS_W-1:0] state_to_offset(input logic [OFS_STATE_W-1:0] state);
    logic [OFS_W:0] scaled;
    scaled = {state[OFS_STATE_W-1], state[OFS_STATE_W-1:OFS_STATE_FRAC]}
        + (OFS_W + 1)'(state[OFS_STATE_FRAC-1]);
    if (scaled[OFS_W] != scaled[OFS_W-1]) begin
      state_to_offset = {scaled[OFS_W], {(OFS_W - 1) {~scaled[OFS_W]}}};
    end else begin
      state_to_offset = scaled[OFS_W-1:0];
    end
  endfunction

  // Static skew, state minus the trim code in loop-state LSBs. Only the bits
  // from CODE_SHIFT up take part in the subtraction.
  function automatic logic [STATIC_W-1:0] static_skew(input logic [DT_STATE_W-1:0] state,
                                                      input logic [TRIM_W-1:0] code);
    logic [STATIC_W-CODE_SHIFT-1:0] upper;
    upper = (STATIC_W - CODE_SHIFT)'($signed(state[DT_STATE_W-1:CODE_SHIFT])) -
        (STATIC_W - CODE_SHIFT)'($signed(code));
    static_skew = {upper, state[CODE_SHIFT-1:0]};
  endfunction

  // LIVE SET
  logic [M-1:0][OFS_STATE_W-1:0] live_ofs_state_r;
  logic [M-1:0][OFS_STATE_W-1:0] live_ofs_state_nxt;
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

  // SNAPSHOT AND DRIFT REFERENCE
  logic [M-1:0][OFS_STATE_W-1:0] snap_ofs_state_r;
  logic [M-1:0][OFS_STATE_W-1:0] snap_ofs_state_nxt;
  logic [M-1:0][GAIN_W-1:0] snap_gain_r;
  logic [M-1:0][GAIN_W-1:0] snap_gain_nxt;
  logic [M-1:0][DT_STATE_W-1:0] snap_state_r;
  logic [M-1:0][DT_STATE_W-1:0] snap_state_nxt;
  logic [M-1:0][TRIM_W-1:0] snap_code_r;
  logic [M-1:0][TRIM_W-1:0] snap_code_nxt;
  logic [M-1:0][STATIC_W-1:0] z_ref_r;
  logic [M-1:0][STATIC_W-1:0] z_ref_nxt;

  // OUTPUT TIMING
  logic set_valid_r;
  logic [M-1:0][TRIM_W-1:0] trim_code_r;

  // COMMIT
  always_comb begin
    live_ofs_state_nxt = live_ofs_state_r;
    live_offset_nxt = live_offset_r;
    live_gain_nxt = live_gain_r;
    live_state_nxt = live_state_r;
    live_dt_nxt = live_dt_r;
    live_code_nxt = live_code_r;
    if (i_commit) begin
      for (int c = 0; c < M; c++) begin
        if (i_load) begin
          live_ofs_state_nxt[c] = {i_fact_offset[c], OFS_STATE_FRAC'(0)};
          live_offset_nxt[c] = i_fact_offset[c];
          live_gain_nxt[c] = i_fact_gain[c];
          live_state_nxt[c] = {i_fact_dt[c], DT_STATE_FRAC'(0)};
          live_dt_nxt[c] = i_fact_dt[c];
          live_code_nxt[c] = i_fact_code[c];
        end else if (i_rollback) begin
          live_ofs_state_nxt[c] = snap_ofs_state_r[c];
          live_offset_nxt[c] = state_to_offset(snap_ofs_state_r[c]);
          live_gain_nxt[c] = snap_gain_r[c];
          live_state_nxt[c] = snap_state_r[c];
          live_dt_nxt[c] = state_to_dt(snap_state_r[c]);
          live_code_nxt[c] = snap_code_r[c];
        end else begin
          if (i_update.offset) begin
            live_ofs_state_nxt[c] = i_upd_ofs_state[c];
            live_offset_nxt[c] = state_to_offset(i_upd_ofs_state[c]);
          end
          if (i_update.gain) begin
            live_gain_nxt[c] = i_upd_gain[c];
          end
          if (i_update.skew) begin
            live_state_nxt[c] = i_upd_state[c];
            live_dt_nxt[c] = state_to_dt(i_upd_state[c]);
            live_code_nxt[c] = i_upd_code[c];
          end
        end
      end
    end
  end

  // A load writes the snapshot and the references from the loaded set, and a
  // rollback rebases the references on the snapshot it restores.
  always_comb begin
    snap_ofs_state_nxt = snap_ofs_state_r;
    snap_gain_nxt = snap_gain_r;
    snap_state_nxt = snap_state_r;
    snap_code_nxt = snap_code_r;
    z_ref_nxt = z_ref_r;
    if (i_commit && (i_load || i_snap_take)) begin
      snap_ofs_state_nxt = live_ofs_state_nxt;
      snap_gain_nxt = live_gain_nxt;
      snap_state_nxt = live_state_nxt;
      snap_code_nxt = live_code_nxt;
    end
    if (i_commit && (i_load || i_ref_take)) begin
      for (int c = 0; c < M; c++) begin
        z_ref_nxt[c] = static_skew(live_state_nxt[c], live_code_nxt[c]);
      end
    end
  end

  // SATURATION FLAGS
  // Each source is compared on its own, so the commit only selects a flag.
  function automatic logic saturated(input logic [DT_STATE_W-1:0] state);
    saturated = (state == STATE_MAX) || (state == STATE_MIN);
  endfunction

  always_comb begin
    for (int c = 0; c < M; c++) begin
      o_sat[c] = saturated(live_state_r[c]);
      if (i_commit) begin
        if (i_load) begin
          o_sat[c] = saturated({i_fact_dt[c], DT_STATE_FRAC'(0)});
        end else if (i_rollback) begin
          o_sat[c] = saturated(snap_state_r[c]);
        end else if (i_update.skew) begin
          o_sat[c] = saturated(i_upd_state[c]);
        end
      end
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_ofs_state_r <= '0;
      live_offset_r <= '0;
      live_gain_r <= {M{GAIN_ONE}};
      live_state_r <= '0;
      live_dt_r <= '0;
      live_code_r <= '0;
      snap_ofs_state_r <= '0;
      snap_gain_r <= {M{GAIN_ONE}};
      snap_state_r <= '0;
      snap_code_r <= '0;
      z_ref_r <= '0;
      set_valid_r <= 1'b0;
      trim_code_r <= '0;
    end else begin
      live_ofs_state_r <= live_ofs_state_nxt;
      live_offset_r <= live_offset_nxt;
      live_gain_r <= live_gain_nxt;
      live_state_r <= live_state_nxt;
      live_dt_r <= live_dt_nxt;
      live_code_r <= live_code_nxt;
      snap_ofs_state_r <= snap_ofs_state_nxt;
      snap_gain_r <= snap_gain_nxt;
      snap_state_r <= snap_state_nxt;
      snap_code_r <= snap_code_nxt;
      z_ref_r <= z_ref_nxt;
      set_valid_r <= i_commit;
      trim_code_r <= live_code_r;
    end
  end

  // OUTPUTS
  assign o_set_valid = set_valid_r;
  assign o_offset = live_offset_r;
  assign o_ofs_state = live_ofs_state_r;
  assign o_gain = live_gain_r;
  assign o_dt = live_dt_r;
  assign o_dt_state = live_state_r;
  assign o_code = live_code_r;
  assign o_z_ref = z_ref_r;

  // The trim codes leave the chip and must read zero while reset is low,
  // which includes the first reset cycle before the register has cleared.
  assign o_trim_code = i_rst_n ? trim_code_r : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (DT_STATE_W - DT_STATE_FRAC != DT_W) begin : g_format_check
    $error("mth_guard_bank: the loop state must be dt plus DT_STATE_FRAC bits");
  end

  if (OFS_STATE_W - OFS_STATE_FRAC != OFS_W) begin : g_offset_format_check
    $error("mth_guard_bank: the offset state must be the offset plus OFS_STATE_FRAC bits");
  end

  if ((1 << CODE_SHIFT) != TRIM_STATE_LSB) begin : g_code_shift_check
    $error("mth_guard_bank: one trim step must be a power of two in loop-state LSBs");
  end

  function automatic logic [M-1:0][DT_W-1:0] state_to_dt_all(
      input logic [M-1:0][DT_STATE_W-1:0] state);
    for (int c = 0; c < M; c++) begin
      state_to_dt_all[c] = state_to_dt(state[c]);
    end
  endfunction

  function automatic logic [M-1:0][OFS_W-1:0] state_to_offset_all(
      input logic [M-1:0][OFS_STATE_W-1:0] state);
    for (int c = 0; c < M; c++) begin
      state_to_offset_all[c] = state_to_offset(state[c]);
    end
  endfunction

  function automatic logic [M-1:0][OFS_STATE_W-1:0] fact_offset_all(
      input logic [M-1:0][OFS_W-1:0] offset);
    for (int c = 0; c < M; c++) begin
      fact_offset_all[c] = {offset[c], OFS_STATE_FRAC'(0)};
    end
  endfunction

  function automatic logic [M-1:0][DT_STATE_W-1:0] fact_state_all(input logic [M-1:0][DT_W-1:0] dt);
    for (int c = 0; c < M; c++) begin
      fact_state_all[c] = {dt[c], DT_STATE_FRAC'(0)};
    end
  endfunction

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); a_set_valid_after_commit :
  assert property (i_commit |=> o_set_valid);

  a_set_valid_only_after_commit :
  assert property (!i_commit |=> !o_set_valid);

  // State moves in the commit cycle only
  a_live_stable :
  assert property (!i_commit |=> $stable(
      live_state_r
  ) && $stable(
      live_ofs_state_r
  ) && $stable(
      live_offset_r
  ) && $stable(
      live_gain_r
  ) && $stable(
      live_code_r
  ));

  a_snapshot_stable :
  assert property (!i_commit |=> $stable(
      snap_state_r
  ) && $stable(
      snap_ofs_state_r
  ) && $stable(
      snap_gain_r
  ) && $stable(
      snap_code_r
  ) && $stable(
      z_ref_r
  ));

  a_trim_follows_code :
  assert property (1'b1 |=> o_trim_code == $past(o_code));

  a_dt_matches_state :
  assert property (o_dt == state_to_dt_all(live_state_r));

  a_offset_matches_state :
  assert property (o_offset == state_to_offset_all(live_ofs_state_r));

  // Rollback and load
  a_rollback_alone :
  assert property (i_commit && i_rollback |-> !i_load && !i_snap_take);

  a_rollback_exact :
  assert property (i_commit && i_rollback |=> live_ofs_state_r == $past(
      snap_ofs_state_r
  ) && live_gain_r == $past(
      snap_gain_r
  ) && live_state_r == $past(
      snap_state_r
  ) && live_code_r == $past(
      snap_code_r
  ));

  a_load_exact :
  assert property (i_commit && i_load |=> live_offset_r == $past(
      i_fact_offset
  ) && live_ofs_state_r == fact_offset_all(
      $past(i_fact_offset)
  ) && snap_ofs_state_r == live_ofs_state_r && live_gain_r == $past(
      i_fact_gain
  ) && live_state_r == fact_state_all(
      $past(i_fact_dt)
  ) && live_code_r == $past(
      i_fact_code
  ) && snap_state_r == live_state_r && snap_code_r == live_code_r);
`endif

endmodule
