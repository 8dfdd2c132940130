// Shadow, active and factory configuration of the register file.
module mth_regs_config
  import mth_pkg::*;
#(
    parameter int unsigned M = 8,
    parameter int unsigned TAPS = 23,
    parameter bit DERIV2 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // REGISTER WRITES
    input logic                                i_mode_write,
    input mth_mode_e                           i_mode,
    input logic                                i_commit_req,
    input logic                                i_load_req,
    input logic                                i_capture_req,
    input logic                                i_config_write,
    input logic                                i_align_write,
    input logic                                i_dly0_write,
    input logic                                i_dly1_write,
    input logic                                i_loop_write,
    input logic      [ $clog2(LOOP_WORDS)-1:0] i_loop_index,
    input logic                                i_run_write,
    input logic                                i_qual_write,
    input logic                                i_fact_write,
    input logic      [      $clog2(MAX_M)-1:0] i_channel,
    input logic      [$clog2(COEF_FIELDS)-1:0] i_field,
    input logic      [         APB_DATA_W-1:0] i_write_word,

    // BLOCK CONFIGURATION
    input  logic      i_blk_wrap,
    input  mth_mode_e i_blk_mode,
    output mth_cfg_t  o_cfg_sw,
    output logic      o_mode_req,

    // FACTORY SET
    output logic [M-1:0][ OFS_W-1:0] o_fact_offset,
    output logic [M-1:0][GAIN_W-1:0] o_fact_gain,
    output logic [M-1:0][  DT_W-1:0] o_fact_dt,
    output logic [M-1:0][TRIM_W-1:0] o_fact_code,

    // CAPTURE
    input logic                         i_capture,
    input logic [M-1:0][     OFS_W-1:0] i_set_offset,
    input logic [M-1:0][    GAIN_W-1:0] i_set_gain,
    input logic [M-1:0][DT_STATE_W-1:0] i_set_dt_state,
    input logic [M-1:0][    TRIM_W-1:0] i_set_code,

    // READ WORDS
    output logic [APB_DATA_W-1:0]                                  o_ctrl_word,
    output logic [APB_DATA_W-1:0]                                  o_status_word,
    output logic [APB_DATA_W-1:0]                                  o_block_count_word,
    output logic [APB_DATA_W-1:0]                                  o_config_word,
    output logic [APB_DATA_W-1:0]                                  o_align_word,
    output logic [APB_DATA_W-1:0]                                  o_dly0_word,
    output logic [APB_DATA_W-1:0]                                  o_dly1_word,
    output logic [LOOP_WORDS-1:0][ APB_DATA_W-1:0]                 o_loop_word,
    output logic [APB_DATA_W-1:0]                                  o_run_word,
    output logic [APB_DATA_W-1:0]                                  o_qual_word,
    output logic [         M-1:0][COEF_FIELDS-1:0][APB_DATA_W-1:0] o_fact_word,
    output logic [         M-1:0][COEF_FIELDS-1:0][APB_DATA_W-1:0] o_rb_word
);

  localparam int unsigned LANES = 2 * M;
  localparam int unsigned DATA_W = APB_DATA_W;
  localparam int unsigned CHANNEL_W = (M > 1) ? $clog2(M) : 1;
  localparam int unsigned MODE_W = $bits(mth_mode_e);
  localparam int unsigned BLOCK_COUNT_W = 32;
  localparam int unsigned FIELD_W = $clog2(COEF_FIELDS);

  localparam logic [FIELD_W-1:0] FIELD_OFFSET = 2'd0;
  localparam logic [FIELD_W-1:0] FIELD_GAIN = 2'd1;
  localparam logic [FIELD_W-1:0] FIELD_DT = 2'd2;
  localparam logic [FIELD_W-1:0] FIELD_CODE = 2'd3;

  // FIELDS
  localparam logic [DLY_W-1:0] DLY_LIMIT = DLY_W'(lane_delay_max(M, TAPS, DERIV2));
  localparam int unsigned STATUS_CFGP_BIT = 0;
  localparam int unsigned STATUS_LOADP_BIT = 1;
  localparam int unsigned STATUS_CAPTP_BIT = 2;
  localparam int unsigned STATUS_MODEP_BIT = 3;
  localparam int unsigned STATUS_BMODE_LSB = 4;
  localparam int unsigned CONFIG_LLOG_LSB = 0;
  localparam int unsigned CONFIG_MUK_LSB = 8;
  localparam int unsigned CONFIG_X2EN_BIT = 16;
  localparam int unsigned CONFIG_TLAT_LSB = 24;
  localparam int unsigned ALIGN_ROT_LSB = 0;
  localparam int unsigned DLY_PER_WORD = DATA_W / DLY_W;

  // LOOP REGISTERS
  // LOOP_CFG to TRIM_CFG are consecutive words that hold mth_loop_cfg_t.
  localparam int unsigned LOOP_CFG_WORD = 0;
  localparam int unsigned SETTLE_CFG_WORD = 1;
  localparam int unsigned SETTLE_THR_WORD = 2;
  localparam int unsigned SETTLE_SKEW_WORD = 3;
  localparam int unsigned QUIET_THR_WORD = 4;
  localparam int unsigned DET_CFG_WORD = 5;
  localparam int unsigned OFS_PLAUS_WORD = 6;
  localparam int unsigned STEP_LIM_WORD = 7;
  localparam int unsigned DRIFT_LIM_WORD = 8;
  localparam int unsigned WINDOW_CFG_WORD = 9;
  localparam int unsigned TRIM_CFG_WORD = 10;
  localparam int unsigned RUN_CFG_WORD = LOOP_WORDS;  // decoded apart, at 0x074
  localparam int unsigned QUAL_CFG_WORD = LOOP_WORDS + 1;  // decoded apart, at 0x07C
  localparam int unsigned LOOP_KOFF_LSB = 0;
  localparam int unsigned LOOP_KGAIN_LSB = 4;
  localparam int unsigned LOOP_DUTY_LSB = 8;
  localparam int unsigned LOOP_AUTO_BIT = 12;
  localparam int unsigned LOOP_TRIM_BIT = 13;
  localparam logic [KSHIFT_W-1:0] KOFF_MAX = KSHIFT_W'(6);  // offset dead band 1/32 output LSB
  localparam logic [KSHIFT_W-1:0] KGAIN_MIN = KSHIFT_W'(2);  // gain loop unstable below
  localparam int unsigned SETTLE_K_LSB = 0;
  localparam int unsigned SETTLE_TOUT_LSB = 16;
  localparam int unsigned SETTLE_OFS_LSB = 0;
  localparam int unsigned SETTLE_GAIN_LSB = 16;
  localparam int unsigned DET_THR_LSB = 0;
  localparam int unsigned DET_RSS_LSB = 16;
  localparam int unsigned WINDOW_WIN_LSB = 0;
  localparam int unsigned WINDOW_HOLD_LSB = 8;
  localparam int unsigned WINDOW_WAIT_LSB = 16;
  localparam int unsigned TRIM_THR_LSB = 0;
  localparam int unsigned TRIM_COUNT_LSB = 16;
  localparam int unsigned TRIM_HOFF_LSB = 24;
  localparam int unsigned RUN_LIM_LSB = 0;
  localparam int unsigned RUN_HOLD_LSB = 8;
  localparam int unsigned RUN_CAP_LSB = 16;
  localparam int unsigned RUN_SIG_LSB = 19;
  localparam int unsigned RUN_CLEAN_LSB = 24;
  localparam int unsigned QUAL_LIM_LSB = 0;

  // RESET VALUES
  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1) << GAIN_FRAC;
  localparam logic X2EN_RESET = CFG_RESET.x2_en && DERIV2;
  localparam logic [ROT_W-1:0] ROT_MASK = ROT_W'(LANES - 1);
  localparam logic [RUN_LIM_W-1:0] RUN_LIM_RESET = run_lim_reset(TAPS);

  function automatic logic [MAX_LANES-1:0][DLY_W-1:0] built_lanes();
    for (int lane = 0; lane < MAX_LANES; lane++) begin
      built_lanes[lane] = (lane < LANES) ? '1 : '0;
    end
  endfunction

  localparam logic [MAX_LANES-1:0][DLY_W-1:0] DLY_MASK = built_lanes();

  // The latency limit covers the lane delay, so long delays are clamped.
  function automatic logic [DLY_W-1:0] clamp_dly(logic [DLY_W-1:0] value);
    return (value < DLY_LIMIT) ? value : DLY_LIMIT;
  endfunction

  // TRIM LATENCY FLOOR
  // A latency below the path through ingress, 2·(2 + max DLY) frames, can
  // match no DAC, so the block never uses less. CONFIG.TLAT keeps the value
  // as written. The largest delay is formed as one OR tree per delay value
  // rather than as a chain of compares.
  localparam int unsigned INGRESS_CYCLES = 2;  // input register and alignment stage

  function automatic logic [DLY_W-1:0] largest_dly(input logic [MAX_LANES-1:0][DLY_W-1:0] dly);
    logic reached;
    largest_dly = '0;
    for (int value = 1; value < 2 ** DLY_W; value++) begin
      reached = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        reached = reached || (dly[lane] >= DLY_W'(value));
      end
      if (reached) begin
        largest_dly = DLY_W'(value);
      end
    end
  endfunction

  function automatic logic [TRIM_LAT_W-1:0] block_lat(input logic [TRIM_LAT_W-1:0] tlat,
                                                      input logic [MAX_LANES-1:0][DLY_W-1:0] dly);
    logic [TRIM_LAT_W-1:0] floor_lat;
    floor_lat = TRIM_LAT_W'(2) * (TRIM_LAT_W'(INGRESS_CYCLES) + TRIM_LAT_W'(largest_dly(dly)));
    return (tlat > floor_lat) ? tlat : floor_lat;
  endfunction

  localparam logic [TRIM_LAT_W-1:0] TLAT_RESET = '0;  // CONFIG.TLAT
  localparam logic [TRIM_LAT_W-1:0] BLOCK_LAT_RESET = block_lat(
      CFG_RESET.trim_lat, CFG_RESET.lane_dly
  );

  // HELPERS
  function automatic logic [LLOG_W-1:0] clamp_llog(input logic [LLOG_W-1:0] value);
    if (value < LLOG_W'(LLOG_MIN)) begin
      clamp_llog = LLOG_W'(LLOG_MIN);
    end else if (value > LLOG_W'(LLOG_MAX)) begin
      clamp_llog = LLOG_W'(LLOG_MAX);
    end else begin
      clamp_llog = value;
    end
  endfunction

  typedef logic [QUAL_CFG_WORD:0][DATA_W-1:0] loop_words_t;

  function automatic loop_words_t loop_pack(input mth_loop_cfg_t cfg);
    loop_pack = '0;
    loop_pack[LOOP_CFG_WORD][LOOP_KOFF_LSB+:KSHIFT_W] = cfg.k_off;
    loop_pack[LOOP_CFG_WORD][LOOP_KGAIN_LSB+:KSHIFT_W] = cfg.k_gain;
    loop_pack[LOOP_CFG_WORD][LOOP_DUTY_LSB+:DUTY_W] = cfg.duty;
    loop_pack[LOOP_CFG_WORD][LOOP_AUTO_BIT] = cfg.auto_track;
    loop_pack[LOOP_CFG_WORD][LOOP_TRIM_BIT] = cfg.trim_en;
    loop_pack[SETTLE_CFG_WORD][SETTLE_K_LSB+:BLOCKS_W] = cfg.settle_k;
    loop_pack[SETTLE_CFG_WORD][SETTLE_TOUT_LSB+:TIMEOUT_W] = cfg.timeout;
    loop_pack[SETTLE_THR_WORD][SETTLE_OFS_LSB+:THR16_W] = cfg.settle_ofs;
    loop_pack[SETTLE_THR_WORD][SETTLE_GAIN_LSB+:THR16_W] = cfg.settle_gain;
    loop_pack[SETTLE_SKEW_WORD][DT_STATE_W-1:0] = cfg.settle_skew;
    loop_pack[QUIET_THR_WORD][QUIET_W-1:0] = cfg.quiet_thr;
    loop_pack[DET_CFG_WORD][DET_THR_LSB+:DET_THR_W] = cfg.det_thr;
    loop_pack[DET_CFG_WORD][DET_RSS_LSB+:RSS_THR_W] = cfg.rss_thr;
    loop_pack[OFS_PLAUS_WORD][THR16_W-1:0] = cfg.ofs_plaus;
    loop_pack[STEP_LIM_WORD][DT_STATE_W-1:0] = cfg.step_lim;
    loop_pack[DRIFT_LIM_WORD][DT_STATE_W-1:0] = cfg.drift_lim;
    loop_pack[WINDOW_CFG_WORD][WINDOW_WIN_LSB+:BLOCKS_W] = cfg.window;
    loop_pack[WINDOW_CFG_WORD][WINDOW_HOLD_LSB+:BLOCKS_W] = cfg.hold;
    loop_pack[WINDOW_CFG_WORD][WINDOW_WAIT_LSB+:BLOCKS_W] = cfg.acq_wait;
    loop_pack[TRIM_CFG_WORD][TRIM_THR_LSB+:TRIM_THR_W] = cfg.trim_thr;
    loop_pack[TRIM_CFG_WORD][TRIM_COUNT_LSB+:BLOCKS_W] = cfg.trim_count;
    loop_pack[TRIM_CFG_WORD][TRIM_HOFF_LSB+:BLOCKS_W] = cfg.trim_holdoff;
    loop_pack[RUN_CFG_WORD][RUN_LIM_LSB+:RUN_LIM_W] = cfg.run_lim;
    loop_pack[RUN_CFG_WORD][RUN_HOLD_LSB+:BLOCKS_W] = cfg.stop_hold;
    loop_pack[RUN_CFG_WORD][RUN_CAP_LSB+:STOP_CAP_W] = cfg.stop_cap;
    loop_pack[RUN_CFG_WORD][RUN_SIG_LSB+:STOP_SIG_W] = cfg.stop_sig;
    loop_pack[RUN_CFG_WORD][RUN_CLEAN_LSB+:BLOCKS_W] = cfg.stop_clean;
    loop_pack[QUAL_CFG_WORD][QUAL_LIM_LSB+:QUAL_LIM_W] = cfg.qual_lim;
  endfunction

  function automatic mth_loop_cfg_t loop_unpack(input loop_words_t words);
    loop_unpack.k_off = words[LOOP_CFG_WORD][LOOP_KOFF_LSB+:KSHIFT_W];
    loop_unpack.k_gain = words[LOOP_CFG_WORD][LOOP_KGAIN_LSB+:KSHIFT_W];
    loop_unpack.duty = words[LOOP_CFG_WORD][LOOP_DUTY_LSB+:DUTY_W];
    loop_unpack.auto_track = words[LOOP_CFG_WORD][LOOP_AUTO_BIT];
    loop_unpack.trim_en = words[LOOP_CFG_WORD][LOOP_TRIM_BIT];
    loop_unpack.settle_k = words[SETTLE_CFG_WORD][SETTLE_K_LSB+:BLOCKS_W];
    loop_unpack.timeout = words[SETTLE_CFG_WORD][SETTLE_TOUT_LSB+:TIMEOUT_W];
    loop_unpack.settle_ofs = words[SETTLE_THR_WORD][SETTLE_OFS_LSB+:THR16_W];
    loop_unpack.settle_gain = words[SETTLE_THR_WORD][SETTLE_GAIN_LSB+:THR16_W];
    loop_unpack.settle_skew = words[SETTLE_SKEW_WORD][DT_STATE_W-1:0];
    loop_unpack.quiet_thr = words[QUIET_THR_WORD][QUIET_W-1:0];
    loop_unpack.det_thr = words[DET_CFG_WORD][DET_THR_LSB+:DET_THR_W];
    loop_unpack.rss_thr = words[DET_CFG_WORD][DET_RSS_LSB+:RSS_THR_W];
    loop_unpack.ofs_plaus = words[OFS_PLAUS_WORD][THR16_W-1:0];
    loop_unpack.step_lim = words[STEP_LIM_WORD][DT_STATE_W-1:0];
    loop_unpack.drift_lim = words[DRIFT_LIM_WORD][DT_STATE_W-1:0];
    loop_unpack.window = words[WINDOW_CFG_WORD][WINDOW_WIN_LSB+:BLOCKS_W];
    loop_unpack.hold = words[WINDOW_CFG_WORD][WINDOW_HOLD_LSB+:BLOCKS_W];
    loop_unpack.acq_wait = words[WINDOW_CFG_WORD][WINDOW_WAIT_LSB+:BLOCKS_W];
    loop_unpack.trim_thr = words[TRIM_CFG_WORD][TRIM_THR_LSB+:TRIM_THR_W];
    loop_unpack.trim_count = words[TRIM_CFG_WORD][TRIM_COUNT_LSB+:BLOCKS_W];
    loop_unpack.trim_holdoff = words[TRIM_CFG_WORD][TRIM_HOFF_LSB+:BLOCKS_W];
    loop_unpack.run_lim = words[RUN_CFG_WORD][RUN_LIM_LSB+:RUN_LIM_W];
    loop_unpack.stop_hold = words[RUN_CFG_WORD][RUN_HOLD_LSB+:BLOCKS_W];
    loop_unpack.stop_cap = words[RUN_CFG_WORD][RUN_CAP_LSB+:STOP_CAP_W];
    loop_unpack.stop_sig = words[RUN_CFG_WORD][RUN_SIG_LSB+:STOP_SIG_W];
    loop_unpack.stop_clean = words[RUN_CFG_WORD][RUN_CLEAN_LSB+:BLOCKS_W];
    loop_unpack.qual_lim = words[QUAL_CFG_WORD][QUAL_LIM_LSB+:QUAL_LIM_W];
  endfunction

  // REQUESTS
  mth_mode_e mode_r;
  mth_mode_e mode_nxt;
  logic mode_pending_r;
  logic mode_pending_nxt;
  logic commit_pending_r;
  logic commit_pending_nxt;
  logic load_pending_r;
  logic load_pending_nxt;
  logic capture_pending_r;
  logic capture_pending_nxt;
  logic [BLOCK_COUNT_W-1:0] block_count_r;
  logic [BLOCK_COUNT_W-1:0] block_count_nxt;

  // SHADOW CONFIGURATION
  logic [LLOG_W-1:0] shadow_llog_r;
  logic [LLOG_W-1:0] shadow_llog_nxt;
  logic [MU_W-1:0] shadow_mu_k_r;
  logic [MU_W-1:0] shadow_mu_k_nxt;
  logic [TRIM_LAT_W-1:0] shadow_trim_lat_r;
  logic [TRIM_LAT_W-1:0] shadow_trim_lat_nxt;
  logic shadow_x2_en_r;
  logic shadow_x2_en_nxt;
  logic [ROT_W-1:0] shadow_rot_r;
  logic [ROT_W-1:0] shadow_rot_nxt;
  logic [MAX_LANES-1:0][DLY_W-1:0] shadow_dly_r;
  logic [MAX_LANES-1:0][DLY_W-1:0] shadow_dly_nxt;
  mth_loop_cfg_t shadow_loop_r;
  mth_loop_cfg_t shadow_loop_nxt;

  // ACTIVE CONFIGURATION
  logic [LLOG_W-1:0] active_llog_r;
  logic [MU_W-1:0] active_mu_k_r;
  logic [TRIM_LAT_W-1:0] active_block_lat_r;  // with the floor of the active delays
  logic active_x2_en_r;
  logic [ROT_W-1:0] active_rot_r;
  logic [MAX_LANES-1:0][DLY_W-1:0] active_dly_r;
  mth_loop_cfg_t active_loop_r;

  // The runaway limit at reset depends on the build's taps.
  mth_loop_cfg_t loop_reset;

  always_comb begin
    loop_reset = LOOP_CFG_RESET;
    loop_reset.run_lim = RUN_LIM_RESET;
  end

  // FACTORY AND CAPTURED SETS
  logic [M-1:0][OFS_W-1:0] fact_offset_r;
  logic [M-1:0][OFS_W-1:0] fact_offset_nxt;
  logic [M-1:0][GAIN_W-1:0] fact_gain_r;
  logic [M-1:0][GAIN_W-1:0] fact_gain_nxt;
  logic [M-1:0][DT_W-1:0] fact_dt_r;
  logic [M-1:0][DT_W-1:0] fact_dt_nxt;
  logic [M-1:0][TRIM_W-1:0] fact_code_r;
  logic [M-1:0][TRIM_W-1:0] fact_code_nxt;
  logic [M-1:0][OFS_W-1:0] rb_offset_r;
  logic [M-1:0][GAIN_W-1:0] rb_gain_r;
  logic [M-1:0][DT_STATE_W-1:0] rb_dt_state_r;
  logic [M-1:0][TRIM_W-1:0] rb_code_r;

  // SCALAR REGISTER WORDS
  always_comb begin
    o_ctrl_word = '0;
    o_ctrl_word[MODE_W-1:0] = mode_r;

    o_status_word = '0;
    o_status_word[STATUS_CFGP_BIT] = commit_pending_r;
    o_status_word[STATUS_LOADP_BIT] = load_pending_r;
    o_status_word[STATUS_CAPTP_BIT] = capture_pending_r;
    o_status_word[STATUS_MODEP_BIT] = mode_pending_r;
    o_status_word[STATUS_BMODE_LSB+:MODE_W] = i_blk_mode;

    o_config_word = '0;
    o_config_word[CONFIG_LLOG_LSB+:LLOG_W] = shadow_llog_r;
    o_config_word[CONFIG_MUK_LSB+:MU_W] = shadow_mu_k_r;
    o_config_word[CONFIG_X2EN_BIT] = shadow_x2_en_r;
    o_config_word[CONFIG_TLAT_LSB+:TRIM_LAT_W] = shadow_trim_lat_r;

    o_align_word = '0;
    o_align_word[ALIGN_ROT_LSB+:ROT_W] = shadow_rot_r;

    o_dly0_word = shadow_dly_r[DLY_PER_WORD-1:0];
    o_dly1_word = shadow_dly_r[MAX_LANES-1:DLY_PER_WORD];
  end

  assign o_block_count_word = block_count_r;
  // RUN_CFG and QUAL_CFG follow TRIM_CFG in the packed form only.
  loop_words_t shadow_loop_words;

  assign shadow_loop_words = loop_pack(shadow_loop_r);
  assign o_loop_word = shadow_loop_words[LOOP_WORDS-1:0];
  assign o_run_word = shadow_loop_words[RUN_CFG_WORD];
  assign o_qual_word = shadow_loop_words[QUAL_CFG_WORD];

  // CHANNEL REGISTER WORDS
  for (genvar c = 0; c < M; c++) begin : g_channel_word
    assign o_fact_word[c][FIELD_OFFSET] = DATA_W'($signed(fact_offset_r[c]));
    assign o_fact_word[c][FIELD_GAIN] = DATA_W'(fact_gain_r[c]);
    assign o_fact_word[c][FIELD_DT] = DATA_W'($signed(fact_dt_r[c]));
    assign o_fact_word[c][FIELD_CODE] = DATA_W'($signed(fact_code_r[c]));
    assign o_rb_word[c][FIELD_OFFSET] = DATA_W'($signed(rb_offset_r[c]));
    assign o_rb_word[c][FIELD_GAIN] = DATA_W'(rb_gain_r[c]);
    assign o_rb_word[c][FIELD_DT] = DATA_W'($signed(rb_dt_state_r[c]));
    assign o_rb_word[c][FIELD_CODE] = DATA_W'($signed(rb_code_r[c]));
  end

  // MODE REQUEST
  // Like the commands, a request written in the boundary cycle waits for the
  // following boundary.
  always_comb begin
    mode_nxt = mode_r;
    mode_pending_nxt = mode_pending_r && !i_blk_wrap;
    if (i_mode_write) begin
      mode_nxt = i_mode;
      mode_pending_nxt = 1'b1;
    end
  end

  // SHADOW WRITES
  always_comb begin
    shadow_llog_nxt = shadow_llog_r;
    shadow_mu_k_nxt = shadow_mu_k_r;
    shadow_x2_en_nxt = shadow_x2_en_r;
    shadow_trim_lat_nxt = shadow_trim_lat_r;
    shadow_rot_nxt = shadow_rot_r;
    shadow_dly_nxt = shadow_dly_r;
    if (i_config_write) begin
      shadow_llog_nxt = clamp_llog(i_write_word[CONFIG_LLOG_LSB+:LLOG_W]);
      shadow_mu_k_nxt = i_write_word[CONFIG_MUK_LSB+:MU_W];
      shadow_x2_en_nxt = i_write_word[CONFIG_X2EN_BIT] && DERIV2;
      shadow_trim_lat_nxt = i_write_word[CONFIG_TLAT_LSB+:TRIM_LAT_W];
    end
    if (i_align_write) begin
      shadow_rot_nxt = i_write_word[ALIGN_ROT_LSB+:ROT_W] & ROT_MASK;
    end
    for (int lane = 0; lane < MAX_LANES; lane++) begin
      if ((lane < DLY_PER_WORD) ? i_dly0_write : i_dly1_write) begin
        shadow_dly_nxt[lane] = clamp_dly(i_write_word[DLY_W*(lane%DLY_PER_WORD)+:DLY_W]) &
            DLY_MASK[lane];
      end
    end
  end

  // LOOP SHADOW WRITES
  loop_words_t loop_write_word;

  always_comb begin
    loop_write_word = shadow_loop_words;
    if (i_loop_write) begin
      loop_write_word[i_loop_index] = i_write_word;
    end
    if (i_run_write) begin
      loop_write_word[RUN_CFG_WORD] = i_write_word;
    end
    if (i_qual_write) begin
      loop_write_word[QUAL_CFG_WORD] = i_write_word;
    end
    shadow_loop_nxt = loop_unpack(loop_write_word);
    if (shadow_loop_nxt.k_off > KOFF_MAX) begin
      shadow_loop_nxt.k_off = KOFF_MAX;
    end
    if (shadow_loop_nxt.k_gain < KGAIN_MIN) begin
      shadow_loop_nxt.k_gain = KGAIN_MIN;
    end
  end

  // NEXT BLOCK CONFIGURATION
  // The sequencer fills in the block mode, phase and attributes. The floor of
  // the shadow latency is formed from the shadow registers, not from their
  // next state, to keep it off the APB write path.
  logic [TRIM_LAT_W-1:0] shadow_block_lat;

  assign shadow_block_lat = block_lat(shadow_trim_lat_r, shadow_dly_r);

  always_comb begin
    o_cfg_sw.mode = mode_r;
    o_cfg_sw.phase = PHASE_NONE;
    o_cfg_sw.est = 1'b0;
    o_cfg_sw.track_entry = 1'b0;
    o_cfg_sw.acq_entry = 1'b0;
    o_cfg_sw.loop = commit_pending_r ? shadow_loop_r : active_loop_r;
    o_cfg_sw.l_log2 = commit_pending_r ? shadow_llog_r : active_llog_r;
    o_cfg_sw.mu_k = commit_pending_r ? shadow_mu_k_r : active_mu_k_r;
    o_cfg_sw.trim_lat = commit_pending_r ? shadow_block_lat : active_block_lat_r;
    o_cfg_sw.x2_en = commit_pending_r ? shadow_x2_en_r : active_x2_en_r;
    o_cfg_sw.rot = commit_pending_r ? shadow_rot_r : active_rot_r;
    o_cfg_sw.lane_dly = commit_pending_r ? shadow_dly_r : active_dly_r;
    o_cfg_sw.load = load_pending_r && (mode_r != MODE_OFF);
    o_cfg_sw.capture = capture_pending_r && (mode_r != MODE_OFF);
  end

  // REQUESTS
  // A request written in the boundary cycle is set after the boundary has
  // cleared the one it served, so it waits for the following boundary.
  always_comb begin
    commit_pending_nxt = commit_pending_r;
    load_pending_nxt = load_pending_r;
    capture_pending_nxt = capture_pending_r;
    block_count_nxt = block_count_r;
    if (i_blk_wrap) begin
      commit_pending_nxt = 1'b0;
      if (o_cfg_sw.load) begin
        load_pending_nxt = 1'b0;
      end
      if (o_cfg_sw.capture) begin
        capture_pending_nxt = 1'b0;
      end
      if (mode_r != MODE_OFF) begin
        block_count_nxt = block_count_r + 1'b1;
      end
    end
    if (i_commit_req) begin
      commit_pending_nxt = 1'b1;
    end
    if (i_load_req) begin
      load_pending_nxt = 1'b1;
    end
    if (i_capture_req) begin
      capture_pending_nxt = 1'b1;
    end
  end

  // FACTORY WRITES
  always_comb begin
    fact_offset_nxt = fact_offset_r;
    fact_gain_nxt = fact_gain_r;
    fact_dt_nxt = fact_dt_r;
    fact_code_nxt = fact_code_r;
    for (int c = 0; c < M; c++) begin
      if (i_fact_write && (i_channel[CHANNEL_W-1:0] == CHANNEL_W'(c))) begin
        unique case (i_field)
          FIELD_OFFSET: fact_offset_nxt[c] = OFS_W'(i_write_word);
          FIELD_GAIN: fact_gain_nxt[c] = GAIN_W'(i_write_word);
          FIELD_DT: fact_dt_nxt[c] = DT_W'(i_write_word);
          FIELD_CODE: fact_code_nxt[c] = TRIM_W'(i_write_word);
        endcase
      end
    end
  end

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= CFG_RESET.mode;
      mode_pending_r <= 1'b0;
      commit_pending_r <= 1'b0;
      load_pending_r <= 1'b0;
      capture_pending_r <= 1'b0;
      block_count_r <= '0;
    end else begin
      mode_r <= mode_nxt;
      mode_pending_r <= mode_pending_nxt;
      commit_pending_r <= commit_pending_nxt;
      load_pending_r <= load_pending_nxt;
      capture_pending_r <= capture_pending_nxt;
      block_count_r <= block_count_nxt;
    end
  end

  // CONFIGURATION REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_llog_r <= CFG_RESET.l_log2;
      shadow_mu_k_r <= CFG_RESET.mu_k;
      shadow_trim_lat_r <= TLAT_RESET;
      shadow_x2_en_r <= X2EN_RESET;
      shadow_rot_r <= CFG_RESET.rot;
      shadow_dly_r <= CFG_RESET.lane_dly;
      shadow_loop_r <= loop_reset;
      active_llog_r <= CFG_RESET.l_log2;
      active_mu_k_r <= CFG_RESET.mu_k;
      active_block_lat_r <= BLOCK_LAT_RESET;
      active_x2_en_r <= X2EN_RESET;
      active_rot_r <= CFG_RESET.rot;
      active_dly_r <= CFG_RESET.lane_dly;
      active_loop_r <= loop_reset;
    end else begin
      shadow_llog_r <= shadow_llog_nxt;
      shadow_mu_k_r <= shadow_mu_k_nxt;
      shadow_trim_lat_r <= shadow_trim_lat_nxt;
      shadow_x2_en_r <= shadow_x2_en_nxt;
      shadow_rot_r <= shadow_rot_nxt;
      shadow_dly_r <= shadow_dly_nxt;
      shadow_loop_r <= shadow_loop_nxt;
      if (i_blk_wrap) begin
        active_llog_r <= o_cfg_sw.l_log2;
        active_mu_k_r <= o_cfg_sw.mu_k;
        active_block_lat_r <= o_cfg_sw.trim_lat;
        active_x2_en_r <= o_cfg_sw.x2_en;
        active_rot_r <= o_cfg_sw.rot;
        active_dly_r <= o_cfg_sw.lane_dly;
        active_loop_r <= o_cfg_sw.loop;
      end
    end
  end

  // COEFFICIENT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fact_offset_r <= '0;
      fact_gain_r <= {M{GAIN_ONE}};
      fact_dt_r <= '0;
      fact_code_r <= '0;
      rb_offset_r <= '0;
      rb_gain_r <= {M{GAIN_ONE}};
      rb_dt_state_r <= '0;
      rb_code_r <= '0;
    end else begin
      fact_offset_r <= fact_offset_nxt;
      fact_gain_r <= fact_gain_nxt;
      fact_dt_r <= fact_dt_nxt;
      fact_code_r <= fact_code_nxt;
      if (i_capture) begin
        rb_offset_r <= i_set_offset;
        rb_gain_r <= i_set_gain;
        rb_dt_state_r <= i_set_dt_state;
        rb_code_r <= i_set_code;
      end
    end
  end

  // OUTPUTS
  assign o_fact_offset = fact_offset_r;
  assign o_fact_gain = fact_gain_r;
  assign o_fact_dt = fact_dt_r;
  assign o_fact_code = fact_code_r;
  assign o_mode_req = mode_pending_r;

  // UNUSED INPUTS
  // The factory write decode already limits the channel to the build.
  logic unused;
  assign unused = ^{i_channel};

  // ASSERTIONS
`ifndef SYNTHESIS
  if ((M & (M - 1)) != 0 || M < 2 || M > MAX_M) begin : g_m_check
    $error("mth_regs_config: M must be a power of two from 2 to MAX_M");
  end

  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_r <= MODE_HOLD);

  a_commit_clears_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_pending_r && !i_blk_wrap |=> commit_pending_r);

  a_load_clears_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_pending_r && !i_blk_wrap |=> load_pending_r);

  a_capture_clears_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture_pending_r && !i_blk_wrap |=> capture_pending_r);

  a_mode_request_clears_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_pending_r && !i_blk_wrap |=> mode_pending_r);

  a_off_keeps_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_r == MODE_OFF |-> !o_cfg_sw.load && !o_cfg_sw.capture);

  a_rot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(shadow_rot_r) < LANES && 32'(active_rot_r) < LANES);

  a_run_write_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run_write |=> $stable(o_run_word));

  a_active_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_blk_wrap |=> $stable(active_loop_r));

  a_run_loop_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_run_write && i_loop_write));

  a_qual_write_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_qual_write |=> $stable(o_qual_word));

  a_qual_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_qual_write && (i_run_write || i_loop_write)));

  a_qual_upper_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_qual_word[DATA_W-1:QUAL_LIM_LSB+QUAL_LIM_W] == '0);

  a_koff_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_loop_r.k_off <= KOFF_MAX);

  a_llog_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(shadow_llog_r) >= LLOG_MIN && 32'(shadow_llog_r) <= LLOG_MAX);

  a_unbuilt_lanes_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (shadow_dly_r & ~DLY_MASK) == '0 && (active_dly_r & ~DLY_MASK) == '0);

  // Trim latency
  // The reference maximum is a plain running compare, apart from the OR trees
  // of the design.
  function automatic int unsigned lat_floor_ref(input logic [MAX_LANES-1:0][DLY_W-1:0] dly);
    int unsigned largest;
    largest = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (int'(dly[lane]) > largest) begin
        largest = int'(dly[lane]);
      end
    end
    return 2 * (INGRESS_CYCLES + largest);
  endfunction

  int unsigned block_floor_ref;
  int unsigned shadow_floor_ref;
  int unsigned shadow_lat_ref;

  assign block_floor_ref = lat_floor_ref(o_cfg_sw.lane_dly);
  assign shadow_floor_ref = lat_floor_ref(shadow_dly_r);
  assign shadow_lat_ref = (int'(shadow_trim_lat_r) > shadow_floor_ref) ? int'(shadow_trim_lat_r)
      : shadow_floor_ref;

  a_block_lat_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(o_cfg_sw.trim_lat) >= block_floor_ref);

  a_shadow_block_lat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_pending_r |-> int'(o_cfg_sw.trim_lat) == shadow_lat_ref);

  a_tlat_as_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_config_write |=> o_config_word[CONFIG_TLAT_LSB+:TRIM_LAT_W] == $past(
      i_write_word[CONFIG_TLAT_LSB+:TRIM_LAT_W]
  ));

  a_block_lat_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_blk_wrap |=> $stable(
      active_block_lat_r
  ));

  if (!DERIV2) begin : g_x2_check
    a_x2_not_built :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_cfg_sw.x2_en);
  end
`endif

endmodule
