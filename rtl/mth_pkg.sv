// Shared number formats, block timing constants and stream types.
package mth_pkg;

  // NUMBER FORMATS
  localparam int unsigned OUT_W = 16;  // corrected sample
  localparam int unsigned LVL_W = 18;  // level-stage sample, output scale plus two headroom bits
  localparam int unsigned XD_W = 21;  // differentiator output
  localparam int unsigned X2_W = 20;  // x'' range, below 2^19 for every table
  localparam int unsigned X2_IN_SHIFT = 3;  // x' is rounded by this shift before the x'' stage
  localparam int unsigned DERIV_CF = 14;  // fractional bits of the differentiator coefficients
  localparam int unsigned DT_W = 18;  // skew, LSB 2^-19 T
  localparam int unsigned DT_FRAC = 19;
  localparam int unsigned DT_STATE_W = 24;  // skew loop integrator
  localparam int unsigned DT_STATE_FRAC = 6;  // integrator bits below the Δt LSB
  localparam int unsigned C2_W = 20;  // ½Δt², unsigned, LSB 2^-24 T²
  localparam int unsigned C2_SHIFT = 15;  // c2 = round(dt² / 2^C2_SHIFT)
  localparam int unsigned GAIN_W = 24;  // unsigned, 1.0 = 2^GAIN_FRAC
  localparam int unsigned GAIN_FRAC = 22;
  localparam int unsigned OFS_W = 20;  // signed, LSB 2^-OFS_FRAC output LSB
  localparam int unsigned OFS_FRAC = 4;
  localparam int unsigned OFS_STATE_W = 26;  // offset loop state, LSB 2^-10 output LSB
  localparam int unsigned OFS_STATE_FRAC = 6;  // state bits below the offset LSB
  localparam int unsigned OFS_STEP_W = OFS_STATE_W;  // signed offset step, state LSBs
  localparam int unsigned THR16_W = 16;  // offset and gain settle thresholds, OFS_PLAUS
  localparam int unsigned STEP_MAG_W = 16;  // reported step magnitudes, saturated
  localparam int unsigned TRIM_W = 7;  // trim DAC code
  localparam int unsigned TRIM_DT_LSB = 1024;  // Δt LSBs per nominal trim step
  localparam int unsigned ACC_W = 48;  // correlator and R'ss accumulators
  localparam int unsigned U_W = 56;  // pair power U, never negative
  localparam int unsigned CNT_W = 17;  // included-frame counters, up to 2^16
  localparam int unsigned RECIP_ENTRIES = 64;
  localparam int unsigned RECIP_W = 14;  // reciprocal table entry
  localparam int unsigned STAT_SUM_W = 33;  // per-channel sum of y over up to 2^16 frames
  localparam int unsigned STAT_SQ_W = 48;  // per-channel sum of y^2
  localparam int unsigned GAIN_STEP_W = GAIN_W + 1;  // signed gain step
  localparam int unsigned TRIM_STATE_LSB = TRIM_DT_LSB << DT_STATE_FRAC;  // loop-state LSBs per code
  localparam int unsigned STATIC_W = DT_STATE_W + 2;  // static skew, state - TRIM_STATE_LSB * code
  localparam int signed TRIM_CODE_MIN = -64;
  localparam int signed TRIM_CODE_MAX = 63;
  localparam int unsigned MOVE_W = TRIM_W + 1;  // signed code move, -127..127
  localparam int unsigned TWIDDLE_W = 10;  // signed detector twiddle, 8 fractional bits
  localparam int unsigned TWIDDLE_FRAC = 8;

  // APB4
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned APB_PROT_W = 3;

  // REGISTER FILE
  localparam int unsigned RELEASE_MAJOR = 1;  // ID[7:4]
  localparam int unsigned RELEASE_MINOR = 0;  // ID[3:0]
  localparam int unsigned LOOP_WORDS = 11;  // LOOP_CFG to TRIM_CFG
  localparam int unsigned COEF_FIELDS = 4;  // offset, gain, dt and trim code of a channel

  // CONFIGURATION FIELDS
  localparam int unsigned MU_W = 4;  // μ = 2^-k, k 0..15
  localparam int unsigned LLOG_W = 5;  // L = 2^l, l 10..16
  localparam int unsigned LLOG_MIN = 10;
  localparam int unsigned LLOG_MAX = 16;
  localparam int unsigned TRIM_LAT_W = 7;  // frames, 0..127
  localparam int unsigned ROT_W = 5;  // lane rotation, up to 32 lanes
  localparam int unsigned DLY_W = 2;  // per-lane delay, 0..3 cycles
  localparam int unsigned MAX_LANES = 32;
  localparam int unsigned MAX_M = 16;
  localparam int unsigned KSHIFT_W = 4;  // k_off and k_gain, steps 2^-k
  localparam int unsigned DUTY_W = 3;  // track duty 2^-n, n 0..7
  localparam int unsigned BLOCKS_W = 8;  // block counts: settle, window, hold, trim count
  localparam int unsigned TIMEOUT_W = 16;  // phase timeout in blocks
  localparam int unsigned DET_THR_W = 16;  // detector power fraction, LSB 2^-16
  localparam int unsigned RSS_THR_W = 10;  // R'ss fraction, LSB 2^-10
  localparam int unsigned QUIET_W = 32;  // AC power, output LSB^2
  localparam int unsigned TRIM_THR_W = 16;  // Δt LSBs
  localparam int unsigned RUN_LIM_W = 8;  // runaway limit, trim LSBs
  localparam int unsigned STOP_CAP_W = 3;  // doublings of the stop length, 0..7
  localparam int unsigned STOP_SIG_W = 5;  // input change that ends a stop, 1/64 octave
  localparam int unsigned QUAL_LIM_W = 8;  // quality limit of the runaway stop, 1/64 octave
  localparam int unsigned STOP_CNT_W = BLOCKS_W + (1 << STOP_CAP_W) - 1;  // STOP_HOLD << 7
  localparam int unsigned RUNS_W = 8;  // runaway events, saturating

  // BLOCK TIMING (block cycles, counted at the ingress output)
  localparam int unsigned SETTLE_CYCLES = 512;  // G
  localparam int unsigned RESULT_CYCLE = 63;  // previous block's results stored
  localparam int unsigned COMMIT_CYCLE = 320;  // o_trim_code and pending sets change here
  localparam int unsigned DECIDE_CYCLE = 300;  // every block-end result is ready by this cycle
  localparam int unsigned BLK_CNT_W = 17;  // settle plus the longest window

  // PIPELINE DEPTHS
  localparam int unsigned INGRESS_LAT = 2;
  localparam int unsigned LEVEL_LAT = 3;
  localparam int unsigned DERIV_PIPE = 4;  // after the look-ahead cycles
  localparam int unsigned SKEW_LAT = 4;
  localparam int unsigned OUT_LAT = 1;
  localparam int unsigned LAT_MAX = 24;  // input to output, lane delay included

  // BUILD-DEPENDENT TIMING
  function automatic int unsigned deriv_lookahead(int unsigned lanes, int unsigned taps);
    return ((taps - 1) / 2 + lanes - 1) / lanes;
  endfunction

  function automatic int unsigned latency(int unsigned m, int unsigned taps, bit deriv2);
    int unsigned dlat;
    dlat = deriv_lookahead(2 * m, taps) + DERIV_PIPE;
    return INGRESS_LAT + LEVEL_LAT + dlat * (deriv2 ? 2 : 1) + SKEW_LAT + OUT_LAT;
  endfunction

  // Largest lane delay that keeps every sample within LAT_MAX.
  function automatic int unsigned lane_delay_max(int unsigned m, int unsigned taps, bit deriv2);
    int unsigned spare;
    spare = LAT_MAX - latency(m, taps, deriv2);
    return (spare < 3) ? spare : 3;
  endfunction

  // Runaway limit at reset, about 1.24 times the whole correction that a
  // loop settles at for a relative skew of 0.04 T at 252/512, and at most
  // 120 so that it stays below the loop state's saturation. The
  // differentiator's gain there falls with fewer taps.
  function automatic logic [RUN_LIM_W-1:0] run_lim_reset(int unsigned taps);
    if (taps <= 19) begin
      return RUN_LIM_W'(120);
    end else if (taps <= 21) begin
      return RUN_LIM_W'(112);
    end else if (taps <= 25) begin
      return RUN_LIM_W'(104);
    end else if (taps <= 29) begin
      return RUN_LIM_W'(96);
    end
    return RUN_LIM_W'(88);
  endfunction

  typedef logic [BLK_CNT_W-1:0] mth_blk_count_t;

  // SOLVER STATES
  typedef enum logic [1:0] {
    SOLVE_IDLE,
    SOLVE_ROWS,
    SOLVE_DRAIN
  } mth_solve_state_e;

  // MODES
  typedef enum logic [2:0] {
    MODE_OFF     = 3'd0,
    MODE_BYPASS  = 3'd1,
    MODE_ACQUIRE = 3'd2,
    MODE_TRACK   = 3'd3,
    MODE_HOLD    = 3'd4
  } mth_mode_e;

  // ACQUIRE PHASES
  typedef enum logic [1:0] {
    PHASE_OFFSET = 2'd0,
    PHASE_GAIN   = 2'd1,
    PHASE_SKEW   = 2'd2,
    PHASE_NONE   = 2'd3   // every mode but acquire
  } mth_phase_e;

  // LOOP CONFIGURATION
  // Software fields of the gain, offset, guard, trim and sequencing rules.
  typedef struct packed {
    logic [KSHIFT_W-1:0] k_off;
    logic [KSHIFT_W-1:0] k_gain;
    logic [DUTY_W-1:0] duty;
    logic auto_track;
    logic trim_en;
    logic [BLOCKS_W-1:0] settle_k;
    logic [TIMEOUT_W-1:0] timeout;
    logic [THR16_W-1:0] settle_ofs;  // offset state LSBs
    logic [THR16_W-1:0] settle_gain;
    logic [DT_STATE_W-1:0] settle_skew;
    logic [QUIET_W-1:0] quiet_thr;
    logic [DET_THR_W-1:0] det_thr;
    logic [RSS_THR_W-1:0] rss_thr;
    logic [THR16_W-1:0] ofs_plaus;  // output LSBs
    logic [DT_STATE_W-1:0] step_lim;
    logic [DT_STATE_W-1:0] drift_lim;
    logic [BLOCKS_W-1:0] window;
    logic [BLOCKS_W-1:0] hold;
    logic [TRIM_THR_W-1:0] trim_thr;
    logic [BLOCKS_W-1:0] trim_count;
    logic [BLOCKS_W-1:0] trim_holdoff;
    logic [BLOCKS_W-1:0] acq_wait;
    logic [RUN_LIM_W-1:0] run_lim;  // trim LSBs, 0 off
    logic [BLOCKS_W-1:0] stop_hold;  // estimation commits
    logic [STOP_CAP_W-1:0] stop_cap;
    logic [BLOCKS_W-1:0] stop_clean;  // adapting commits
    logic [STOP_SIG_W-1:0] stop_sig;  // 1/64 octave of |R'ss|/Q_1, 0 off
    logic [QUAL_LIM_W-1:0] qual_lim;  // 1/64 octave of U/Q_1, 0 off
  } mth_loop_cfg_t;

  localparam mth_loop_cfg_t LOOP_CFG_RESET = '{
      k_off: KSHIFT_W'(2),
      k_gain: KSHIFT_W'(3),
      duty: DUTY_W'(4),
      auto_track: 1'b0,
      trim_en: 1'b0,
      settle_k: BLOCKS_W'(4),
      timeout: TIMEOUT_W'(64),
      settle_ofs: THR16_W'(1024),
      settle_gain: THR16_W'(256),
      settle_skew: DT_STATE_W'(65536),
      quiet_thr: QUIET_W'(256),
      det_thr: DET_THR_W'(1024),
      rss_thr: '0,
      ofs_plaus: THR16_W'(128),
      step_lim: DT_STATE_W'(131072),
      drift_lim: '0,
      window: BLOCKS_W'(16),
      hold: BLOCKS_W'(8),
      trim_thr: TRIM_THR_W'(512),
      trim_count: BLOCKS_W'(4),
      trim_holdoff: BLOCKS_W'(16),
      acq_wait: BLOCKS_W'(8),
      run_lim: RUN_LIM_W'(96),  // mth_regs_config applies run_lim_reset(TAPS)
      stop_hold: BLOCKS_W'(64),
      stop_cap: STOP_CAP_W'(4),
      stop_clean: BLOCKS_W'(255),
      stop_sig: STOP_SIG_W'(16),
      qual_lim: QUAL_LIM_W'(8)
  };

  // BLOCK CONFIGURATION
  // One copy is active per block, latched by the block timer at the boundary.
  typedef struct packed {
    mth_mode_e mode;
    mth_phase_e phase;  // acquire phase, PHASE_NONE outside acquire
    logic est;  // the estimator accumulates in this block
    logic track_entry;  // first block of track after another mode
    logic acq_entry;  // first block of acquire after another mode or a mode request
    mth_loop_cfg_t loop;
    logic [LLOG_W-1:0] l_log2;
    logic [MU_W-1:0] mu_k;
    logic [TRIM_LAT_W-1:0] trim_lat;
    logic x2_en;
    logic [ROT_W-1:0] rot;
    logic [MAX_LANES-1:0][DLY_W-1:0] lane_dly;
    logic load;  // factory load served by this block's commit
    logic capture;  // readback capture served by this block's commit
  } mth_cfg_t;

  localparam mth_cfg_t CFG_RESET = '{
      mode: MODE_BYPASS,
      phase: PHASE_NONE,
      est: 1'b0,
      track_entry: 1'b0,
      acq_entry: 1'b0,
      loop: LOOP_CFG_RESET,
      l_log2: LLOG_W'(13),
      mu_k: MU_W'(6),
      trim_lat: TRIM_LAT_W'(4),  // floor of 2*(2 + max DLY) with no lane delay
      x2_en: 1'b1,
      rot: '0,
      lane_dly: '0,
      load: 1'b0,
      capture: 1'b0
  };

  // STREAM SIDEBAND
  // Travels with every aligned cycle from ingress to the output register.
  typedef struct packed {
    logic valid;  // every sample came from a valid input cycle
    logic clean;  // valid over every cycle that feeds x' and x''
    logic bypass;
    logic est;  // estimator active in this block
    logic acc_g0;  // frame 2a is accumulated
    logic acc_g1;  // frame 2a+1 is accumulated
    logic late;  // second half of the accumulation window
    logic blk_last;  // last cycle of the accumulation window
    logic commit_g0;  // frame 2a is the commit frame
    logic commit_g1;  // frame 2a+1 is the commit frame
  } mth_side_t;

  localparam mth_side_t SIDE_IDLE = '0;

  // BLOCK-END INTERFACES
  // Freeze reasons of one block, decided from its statistics.
  typedef struct packed {
    logic quiet;  // mean AC power of the channels below QUIET_THR in a window half
    logic det_odd;  // odd-k critical-frequency hit
    logic det_even;  // even-k critical-frequency hit
    logic ofs_implausible;  // a channel-mean difference above OFS_PLAUS
    logic rss_low;  // |R'ss| below RSS_THR of channel 1's power
    logic frames;  // included-frame counts out of balance
    logic clipped;  // too few whole frames for the gain and offset sums
    logic hold;  // post-rollback hold
  } mth_freeze_t;

  // Which loops a block's commit moves.
  typedef struct packed {
    logic offset;
    logic gain;
    logic skew;    // skew loop state and trim codes
  } mth_adapt_t;

  // Outcome of one commit, for sequencing, status and interrupts.
  typedef struct packed {
    logic valid;  // pulses with the commit
    logic est;  // the block that ended was an estimation block
    mth_mode_e mode;  // mode of the block that ended
    mth_phase_e phase;  // phase of the block that ended
    mth_adapt_t allowed;  // loops the mode and phase let adapt
    mth_adapt_t adapted;  // loops that moved, after freeze
    mth_freeze_t freeze;
    logic frozen;  // an allowed loop was frozen
    logic load;
    logic rollback;  // drift or runaway event
    logic runaway;  // runaway event
    logic stopped;  // skew loop frozen by the stop (counter or wait)
    logic clamp;  // a skew step was clamped
    logic [OFS_STEP_W-1:0] max_ofs_step;  // largest |offset step| applied
    logic [STEP_MAG_W-1:0] max_gain_step;  // largest |gain step| applied, saturated
    logic [DT_STATE_W-1:0] max_skew_step;  // largest |skew step| applied, after clamp
  } mth_report_t;

  // Per-channel flags of one commit, bit c for channel c+1.
  typedef struct packed {
    logic [MAX_M-1:0] clamp;  // skew step clamped
    logic [MAX_M-1:0] sat;  // loop state at its saturation after the commit
    logic [MAX_M-1:0] dtsat;  // own nonzero step or move left the state at its saturation
    logic [MAX_M-1:0] end_stop;  // trim move shortened by an end stop
    logic [MAX_M-1:0] reverse;  // trim move blocked as a reverse move
    logic [MAX_M-1:0] moved;  // trim code changed by a move
    logic [MAX_M-1:0] hits;  // detector hit, bit k-1 for k
    logic hold;  // post-rollback hold counter not zero
    logic stop;  // skew loop stopped: stop counter not zero or waiting
    logic stop_wait;  // the stop waits for a change of the input signature
    logic [STOP_CNT_W-1:0] stop_count;  // estimation commits left in the stop
    logic [STOP_CAP_W-1:0] stop_exp;  // doublings of the next stop
    logic stop_qual;  // the last runaway event came from the quality check alone
  } mth_guard_status_t;

  // Sequencer state for the status register.
  typedef struct packed {
    mth_phase_e phase;  // of the current block
    logic est;  // the current block estimates
    logic [2:0] settled;  // offset, gain, skew (bit 0 to 2)
    logic [2:0] timeout;  // offset, gain, skew phase
  } mth_seq_status_t;

endpackage
