// Lane alignment and the block timer.
module mth_ingress
  import mth_pkg::*;
#(
    parameter int unsigned M = 8,
    parameter int unsigned IN_W = 12,
    localparam int unsigned LANES = 2 * M
) (
    input logic i_clk,
    input logic i_rst_n,

    // INPUT STREAM
    input logic                       i_valid,
    input logic [LANES-1:0][IN_W-1:0] i_data,
    input logic [LANES-1:0]           i_ovr,

    // BLOCK TIMER
    input  mth_cfg_t i_cfg_next,
    output logic     o_blk_wrap,
    output logic     o_result_req,
    output logic     o_decide_req,
    output logic     o_commit_req,
    output mth_cfg_t o_blk_cfg,
    output mth_cfg_t o_prev_cfg,

    // ALIGNED STREAM
    output logic      [LANES-1:0][IN_W-1:0] o_x,
    output logic      [LANES-1:0]           o_ovr,
    output mth_side_t                       o_side
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned DEPTH = 2 ** DLY_W;  // input register plus the older copies

  localparam mth_side_t SIDE_RESET = '{
      bypass: CFG_RESET.mode == MODE_BYPASS,
      est: CFG_RESET.est,
      default: 1'b0
  };

  // Window length, L/2 cycles with both groups and L cycles in track
  function automatic logic [LLOG_W-1:0] window_log2(mth_mode_e mode, logic [LLOG_W-1:0] l_log2);
    return (mode == MODE_TRACK) ? l_log2 : l_log2 - LLOG_W'(1);
  endfunction

  // Block cycle of the boundary, G + WIN - 1
  function automatic mth_blk_count_t last_cycle(mth_mode_e mode, logic [LLOG_W-1:0] l_log2);
    return mth_blk_count_t'(SETTLE_CYCLES) + (mth_blk_count_t'(1) << window_log2(mode, l_log2)) -
        mth_blk_count_t'(1);
  endfunction

  // First block cycle of the window's second half
  function automatic mth_blk_count_t late_cycle(mth_mode_e mode, logic [LLOG_W-1:0] l_log2);
    return mth_blk_count_t'(SETTLE_CYCLES) +
        (mth_blk_count_t'(1) << (window_log2(mode, l_log2) - LLOG_W'(1)));
  endfunction

  // TIMER STATE
  mth_blk_count_t count_r;
  mth_blk_count_t count_nxt;
  mth_cfg_t blk_cfg_r;
  mth_cfg_t blk_cfg_nxt;  // configuration of the cycle that stage 2 prepares
  mth_cfg_t prev_cfg_r;
  logic wrap_r;
  logic result_req_r;
  logic decide_req_r;
  logic commit_req_r;

  // BLOCK EVENTS
  mth_blk_count_t count_inc;
  mth_blk_count_t last_count;
  mth_blk_count_t late_count;  // first cycle of the window's second half
  mth_blk_count_t commit_count;  // block cycle of the commit frame
  logic block_est;
  logic block_track;
  logic next_last;
  logic next_window;
  logic next_late;
  logic next_commit;
  logic next_result_req;
  logic next_decide_req;
  logic next_commit_req;
  logic next_est;

  // DELAY LINE
  logic [DEPTH-1:0][LANES-1:0][IN_W-1:0] hist_data_r;
  logic [DEPTH-1:0][LANES-1:0] hist_ovr_r;
  logic [DEPTH-1:0] hist_valid_r;

  // ALIGNMENT
  logic [LANES-1:0][IN_W-1:0] delayed_data;
  logic [LANES-1:0] delayed_ovr;
  logic [LANES-1:0] delayed_valid;
  logic [LANE_W-1:0] rot;
  logic [LANES-1:0][IN_W-1:0] aligned_data;
  logic [LANES-1:0] aligned_ovr;
  logic cycle_valid_nxt;
  mth_side_t side_nxt;

  // OUTPUT REGISTERS
  logic [LANES-1:0][IN_W-1:0] x_r;
  logic [LANES-1:0] ovr_r;
  mth_side_t side_r;

  // BLOCK TIMER
  // The new block's configuration is taken in its boundary cycle, so stage 2
  // aligns block cycle 0 with it as well.
  always_comb begin
    if (wrap_r) begin
      blk_cfg_nxt = i_cfg_next;
      count_nxt   = '0;
    end else begin
      blk_cfg_nxt = blk_cfg_r;
      count_nxt   = count_inc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      blk_cfg_r <= CFG_RESET;
      prev_cfg_r <= CFG_RESET;
      wrap_r <= CFG_RESET.mode == MODE_OFF;
      result_req_r <= 1'b0;
      decide_req_r <= 1'b0;
      commit_req_r <= 1'b0;
    end else begin
      count_r   <= count_nxt;
      blk_cfg_r <= blk_cfg_nxt;
      if (wrap_r) begin
        prev_cfg_r <= blk_cfg_r;
      end
      wrap_r <= (blk_cfg_nxt.mode == MODE_OFF) || next_last;
      result_req_r <= next_result_req;
      decide_req_r <= next_decide_req;
      commit_req_r <= next_commit_req;
    end
  end

  // BLOCK EVENTS
  // No event falls on block cycle 0, so the events of the next cycle are
  // taken from the current block and cleared after a boundary. This keeps
  // i_cfg_next out of the compare paths. In off every cycle is a boundary.
  assign count_inc = count_r + mth_blk_count_t'(1);
  assign last_count = last_cycle(blk_cfg_r.mode, blk_cfg_r.l_log2);
  assign late_count = late_cycle(blk_cfg_r.mode, blk_cfg_r.l_log2);
  assign commit_count = mth_blk_count_t'(COMMIT_CYCLE) + mth_blk_count_t'(blk_cfg_r.trim_lat[TRIM_LAT_W-1:1]);
  assign block_track = blk_cfg_r.mode == MODE_TRACK;
  assign block_est = blk_cfg_r.est;

  assign next_last = !wrap_r && (count_inc == last_count);
  assign next_window = !wrap_r && (count_inc >= mth_blk_count_t'(SETTLE_CYCLES));
  assign next_late = count_inc >= late_count;
  assign next_commit = !wrap_r && (count_inc == commit_count);
  assign next_result_req = !wrap_r && (count_inc == mth_blk_count_t'(RESULT_CYCLE));
  assign next_decide_req = !wrap_r && (count_inc == mth_blk_count_t'(DECIDE_CYCLE));
  assign next_commit_req = !wrap_r && (count_inc == mth_blk_count_t'(COMMIT_CYCLE - 2));
  assign next_est = blk_cfg_nxt.est;

  // INPUT REGISTER AND DELAY LINE
  always_ff @(posedge i_clk) begin
    hist_data_r <= {hist_data_r[DEPTH-2:0], i_data};
    hist_ovr_r  <= {hist_ovr_r[DEPTH-2:0], i_ovr};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_valid_r <= '0;
    end else begin
      hist_valid_r <= {hist_valid_r[DEPTH-2:0], i_valid};
    end
  end

  // LANE DELAY
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      delayed_data[lane]  = hist_data_r[blk_cfg_nxt.lane_dly[lane]][lane];
      delayed_ovr[lane]   = hist_ovr_r[blk_cfg_nxt.lane_dly[lane]][lane];
      delayed_valid[lane] = hist_valid_r[blk_cfg_nxt.lane_dly[lane]];
    end
  end

  // ROTATION
  // LANES is a power of two, so the low bits of ROT are ROT mod LANES.
  assign rot = blk_cfg_nxt.rot[LANE_W-1:0];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      aligned_data[lane] = delayed_data[LANE_W'(lane)+rot];
      aligned_ovr[lane]  = delayed_ovr[LANE_W'(lane)+rot];
    end
  end

  // CYCLE VALID AND SIDEBAND
  assign cycle_valid_nxt = (&delayed_valid) && (blk_cfg_nxt.mode != MODE_OFF);

  always_comb begin
    side_nxt = SIDE_IDLE;
    side_nxt.valid = cycle_valid_nxt;
    side_nxt.clean = cycle_valid_nxt;
    side_nxt.bypass = blk_cfg_nxt.mode == MODE_BYPASS;
    side_nxt.est = next_est;
    side_nxt.acc_g0 = block_est && next_window && !(block_track && next_late);
    side_nxt.acc_g1 = block_est && next_window && !(block_track && !next_late);
    side_nxt.late = block_est && next_window && next_late;
    side_nxt.blk_last = block_est && next_last;
    side_nxt.commit_g0 = next_commit && !blk_cfg_r.trim_lat[0];
    side_nxt.commit_g1 = next_commit && blk_cfg_r.trim_lat[0];
  end

  // STAGE 2 REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_r <= '0;
      ovr_r <= '0;
      side_r <= SIDE_RESET;
    end else begin
      x_r <= cycle_valid_nxt ? aligned_data : '0;
      ovr_r <= cycle_valid_nxt ? aligned_ovr : '0;
      side_r <= side_nxt;
    end
  end

  // OUTPUTS
  assign o_blk_wrap = wrap_r;
  assign o_result_req = result_req_r;
  assign o_decide_req = decide_req_r;
  assign o_commit_req = commit_req_r;
  assign o_blk_cfg = blk_cfg_r;
  assign o_prev_cfg = prev_cfg_r;
  assign o_x = x_r;
  assign o_ovr = ovr_r;
  assign o_side = side_r;

  // ASSERTIONS
  if (LANES != 2 ** LANE_W || LANES > MAX_LANES) begin : g_lanes_error
    $error("mth_ingress: LANES must be a power of two of at most MAX_LANES");
  end

  if (RESULT_CYCLE == 0 || COMMIT_CYCLE < 3) begin : g_event_error
    $error("mth_ingress: no block event may fall on block cycle 0");
  end

  if (COMMIT_CYCLE + (2 ** TRIM_LAT_W - 1) / 2 >= SETTLE_CYCLES) begin : g_commit_error
    $error("mth_ingress: the latest commit frame must lie in the settle interval");
  end

`ifndef SYNTHESIS
  logic commit_seen_r;  // commit request already given in this block

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || wrap_r) begin
      commit_seen_r <= 1'b0;
    end else if (commit_req_r) begin
      commit_seen_r <= 1'b1;
    end
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Block timer
  a_llog_min :
  assert property (blk_cfg_r.l_log2 >= LLOG_W'(LLOG_MIN));

  a_llog_max :
  assert property (blk_cfg_r.l_log2 <= LLOG_W'(LLOG_MAX));

  a_count_in_block :
  assert property (count_r <= last_count);

  a_wrap_at_last :
  assert property ((blk_cfg_r.mode != MODE_OFF) |-> (wrap_r == (count_r == last_count)));

  a_off_idle :
  assert property ((blk_cfg_r.mode == MODE_OFF) |-> wrap_r && (side_r == SIDE_IDLE));

  a_off_no_request :
  assert property ((blk_cfg_r.mode == MODE_OFF) |-> !result_req_r && !decide_req_r && !commit_req_r);

  a_count_restart :
  assert property (wrap_r |=> (count_r == '0));

  a_count_step :
  assert property (!wrap_r |=> (count_r == $past(count_r) + mth_blk_count_t'(1)));

  a_cfg_held :
  assert property (!wrap_r |=> $stable(blk_cfg_r));

  a_cfg_taken :
  assert property (wrap_r |=> (blk_cfg_r == $past(i_cfg_next)));

  a_cfg_moved :
  assert property (wrap_r |=> (prev_cfg_r == $past(blk_cfg_r)));

  // Sideband
  a_commit_after_request :
  assert property ((side_r.commit_g0 || side_r.commit_g1) |-> commit_seen_r);

  a_commit_one_group :
  assert property (!(side_r.commit_g0 && side_r.commit_g1));

  a_window_after_settle :
  assert property ((side_r.acc_g0 || side_r.acc_g1) |-> (count_r >= mth_blk_count_t'(SETTLE_CYCLES)));

  a_window_full :
  assert property (side_r.est && (count_r >= mth_blk_count_t'(SETTLE_CYCLES)) |->
                   side_r.acc_g0 || side_r.acc_g1);

  a_acc_in_est :
  assert property ((side_r.acc_g0 || side_r.acc_g1 || side_r.blk_last) |-> side_r.est);

  a_track_groups :
  assert property ((side_r.acc_g0 && side_r.acc_g1) |-> (blk_cfg_r.mode != MODE_TRACK));

  a_last_at_wrap :
  assert property (side_r.blk_last == (side_r.est && wrap_r));

  a_bypass_mode :
  assert property (side_r.bypass == (blk_cfg_r.mode == MODE_BYPASS));

  a_est_mode :
  assert property (side_r.est |-> (blk_cfg_r.mode inside {MODE_ACQUIRE, MODE_TRACK}));

  a_est_attribute :
  assert property (side_r.est == blk_cfg_r.est);

  a_late_in_window :
  assert property (side_r.late |-> side_r.acc_g0 || side_r.acc_g1);

  a_clean_is_valid :
  assert property (side_r.clean == side_r.valid);

  a_invalid_zero :
  assert property (!side_r.valid |-> (x_r == '0) && (ovr_r == '0));

  // Lane latency
  // Input lane l reaches aligned lane (l - ROT) mod LANES after INGRESS_LAT +
  // DLY[l] cycles. $past takes only a constant depth, hence one property per
  // delay value.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    logic [LANE_W-1:0] target;
    logic [IN_W-1:0] target_x;
    logic target_ovr;

    assign target = LANE_W'(lane) - blk_cfg_r.rot[LANE_W-1:0];
    assign target_x = x_r[target];
    assign target_ovr = ovr_r[target];

    for (genvar delay = 0; delay < DEPTH; delay++) begin : g_delay
      localparam int unsigned AGE = INGRESS_LAT + delay;

      logic selected;

      assign selected = side_r.valid && (blk_cfg_r.lane_dly[lane] == DLY_W'(delay));

      a_source_valid :
      assert property (selected |-> $past(i_valid, AGE));

      a_source_data :
      assert property (selected |-> (target_x == $past(i_data[lane], AGE)));

      a_source_ovr :
      assert property (selected |-> (target_ovr == $past(i_ovr[lane], AGE)));
    end
  end
`endif

endmodule
