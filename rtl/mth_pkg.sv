// Shared number formats, block timing constants and stream types.
package mth_pkg;

  // NUMBER FORMATS
  localparam int unsigned OUT_W = 16;  // corrected sample
  localparam int unsigned LVL_W = 18;  // level-stage sample, output scale plus two headroom bits
  localparam int unsigned XD_W = 21;  // differentiator output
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
  localparam int unsigned OFS_W = 16;  // output LSBs
  localparam int unsigned TRIM_W = 7;  // trim DAC code
  localparam int unsigned TRIM_DT_LSB = 1024;  // Δt LSBs per nominal trim step
  localparam int unsigned ACC_W = 48;  // correlator and R'ss accumulators
  localparam int unsigned CNT_W = 17;  // included-frame counters, up to 2^16
  localparam int unsigned RECIP_ENTRIES = 64;
  localparam int unsigned RECIP_W = 14;  // reciprocal table entry

  // APB4
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned APB_PROT_W = 3;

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

  // BLOCK TIMING (block cycles, counted at the ingress output)
  localparam int unsigned SETTLE_CYCLES = 512;  // G
  localparam int unsigned RESULT_CYCLE = 63;  // previous block's results stored
  localparam int unsigned COMMIT_CYCLE = 320;  // o_trim_code and pending sets change here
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

  // BLOCK CONFIGURATION
  // One copy is active per block, latched by the block timer at the boundary.
  typedef struct packed {
    mth_mode_e mode;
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
      l_log2: LLOG_W'(13),
      mu_k: MU_W'(6),
      trim_lat: '0,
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
    logic blk_last;  // last cycle of the accumulation window
    logic commit_g0;  // frame 2a is the commit frame
    logic commit_g1;  // frame 2a+1 is the commit frame
  } mth_side_t;

  localparam mth_side_t SIDE_IDLE = '0;

endpackage
