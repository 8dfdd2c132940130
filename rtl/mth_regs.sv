// APB4 register file with the shadow configuration and block requests.
module mth_regs
  import mth_pkg::*;
#(
    parameter int unsigned M = 8,
    parameter int unsigned IN_W = 12,
    parameter int unsigned TAPS = 23,
    parameter bit DERIV2 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_STRB_W-1:0] i_pstrb,
    input  logic [APB_PROT_W-1:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // BLOCK CONFIGURATION
    input  logic     i_blk_wrap,
    input  mth_cfg_t i_blk_cfg,
    output mth_cfg_t o_cfg_sw,
    output logic     o_mode_req,

    // FACTORY SET
    output logic [M-1:0][ OFS_W-1:0] o_fact_offset,
    output logic [M-1:0][GAIN_W-1:0] o_fact_gain,
    output logic [M-1:0][  DT_W-1:0] o_fact_dt,
    output logic [M-1:0][TRIM_W-1:0] o_fact_code,

    // CAPTURE
    input logic                         i_set_valid,
    input logic [M-1:0][     OFS_W-1:0] i_set_offset,
    input logic [M-1:0][    GAIN_W-1:0] i_set_gain,
    input logic [M-1:0][DT_STATE_W-1:0] i_set_dt_state,
    input logic [M-1:0][    TRIM_W-1:0] i_set_code,

    // BLOCK RESULTS
    input logic                        i_result_req,
    input logic                        i_prev_est,
    input logic [    M-2:0][ACC_W-1:0] i_blk_d,
    input logic [ACC_W-1:0]            i_blk_r,
    input logic [    M-1:0][CNT_W-1:0] i_blk_cnt,

    // COMMIT OUTCOME
    input mth_report_t       i_report,
    input mth_guard_status_t i_status,
    input mth_seq_status_t   i_seq_status,
    input logic              i_timeout_set,
    input logic              i_track_set,

    output logic o_irq
);

  localparam int unsigned LANES = 2 * M;
  localparam int unsigned ADDR_W = APB_ADDR_W;
  localparam int unsigned DATA_W = APB_DATA_W;
  localparam int unsigned STRB_W = APB_STRB_W;
  localparam int unsigned WORD_W = ADDR_W - 2;
  localparam int unsigned INDEX_W = $clog2(MAX_M);
  localparam int unsigned CHANNEL_W = (M > 1) ? $clog2(M) : 1;
  localparam int unsigned MODE_W = $bits(mth_mode_e);
  localparam int unsigned BLOCK_COUNT_W = 32;

  // ADDRESS MAP
  localparam logic [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [ADDR_W-1:0] ADDR_CMD = 12'h00C;
  localparam logic [ADDR_W-1:0] ADDR_STATUS = 12'h010;
  localparam logic [ADDR_W-1:0] ADDR_BLOCK_COUNT = 12'h014;
  localparam logic [ADDR_W-1:0] ADDR_CONFIG = 12'h018;
  localparam logic [ADDR_W-1:0] ADDR_ALIGN = 12'h01C;
  localparam logic [ADDR_W-1:0] ADDR_LANE_DLY0 = 12'h020;
  localparam logic [ADDR_W-1:0] ADDR_LANE_DLY1 = 12'h024;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_RAW = 12'h028;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_EN = 12'h02C;
  localparam logic [ADDR_W-1:0] ADDR_LOOP_CFG = 12'h030;  // first loop register
  localparam logic [ADDR_W-1:0] ADDR_TRIM_CFG = 12'h058;  // last loop register
  localparam logic [ADDR_W-1:0] ADDR_SEQ_STATUS = 12'h05C;
  localparam logic [ADDR_W-1:0] ADDR_FREEZE_STAT = 12'h060;
  localparam logic [ADDR_W-1:0] ADDR_CLAMP_STAT = 12'h064;
  localparam logic [ADDR_W-1:0] ADDR_TRIM_STAT = 12'h068;
  localparam logic [ADDR_W-1:0] ADDR_COUNT0 = 12'h06C;
  localparam logic [ADDR_W-1:0] ADDR_COUNT1 = 12'h070;
  localparam logic [ADDR_W-1:0] ADDR_RESULT = 12'h080;
  localparam logic [ADDR_W-1:0] ADDR_RESULT_CNT = 12'h100;
  localparam logic [ADDR_W-1:0] ADDR_FACT = 12'h200;
  localparam logic [ADDR_W-1:0] ADDR_RB = 12'h300;

  // Each group spans MAX_M entries, whatever the build has.
  localparam int unsigned SCALAR_SPAN = $clog2(ADDR_RESULT);
  localparam int unsigned RESULT_SPAN = $clog2(MAX_M * 8);
  localparam int unsigned RESULT_CNT_SPAN = $clog2(MAX_M * 4);
  localparam int unsigned CHANNEL_SPAN = $clog2(MAX_M * 16);
  localparam int unsigned RESULT_HIGH_BIT = 2;
  localparam int unsigned FIELD_LSB = 2;
  localparam int unsigned FIELD_W = 2;

  localparam logic [FIELD_W-1:0] FIELD_OFFSET = 2'd0;
  localparam logic [FIELD_W-1:0] FIELD_GAIN = 2'd1;
  localparam logic [FIELD_W-1:0] FIELD_DT = 2'd2;
  localparam logic [FIELD_W-1:0] FIELD_CODE = 2'd3;

  // FIELDS
  localparam int unsigned ID_NAME_W = 24;
  localparam int unsigned ID_RELEASE_W = 4;
  localparam logic [ID_NAME_W-1:0] ID_NAME = 24'h4D_5448;  // ASCII MTH
  localparam logic [DATA_W-1:0] ID_VALUE = {
    ID_NAME, ID_RELEASE_W'(RELEASE_MAJOR), ID_RELEASE_W'(RELEASE_MINOR)
  };
  localparam int unsigned BUILD_FIELD_W = 5;
  localparam int unsigned BUILD_M_LSB = 0;
  localparam int unsigned BUILD_IN_W_LSB = 8;
  localparam int unsigned BUILD_TAPS_LSB = 16;
  localparam int unsigned BUILD_D2_BIT = 24;
  localparam int unsigned BUILD_DMAX_LSB = 26;
  localparam logic [DLY_W-1:0] DLY_LIMIT = DLY_W'(lane_delay_max(M, TAPS, DERIV2));
  localparam int unsigned CMD_W = 4;
  localparam int unsigned CMD_COMMIT_BIT = 0;
  localparam int unsigned CMD_LOAD_BIT = 1;
  localparam int unsigned CMD_CAPT_BIT = 2;
  localparam int unsigned CMD_CLR_BIT = 3;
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
  localparam int unsigned LOOP_WORDS = 11;
  localparam int unsigned LOOP_INDEX_W = $clog2(LOOP_WORDS);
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

  // RESET VALUES
  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1) << GAIN_FRAC;
  localparam logic X2EN_RESET = CFG_RESET.x2_en && DERIV2;
  localparam logic [ROT_W-1:0] ROT_MASK = ROT_W'(LANES - 1);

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

  // HELPERS
  function automatic logic [DATA_W-1:0] merge_bytes(input logic [DATA_W-1:0] old_value,
                                                    input logic [DATA_W-1:0] data,
                                                    input logic [STRB_W-1:0] strobe);
    for (int b = 0; b < STRB_W; b++) begin
      merge_bytes[8*b+:8] = strobe[b] ? data[8*b+:8] : old_value[8*b+:8];
    end
  endfunction

  function automatic logic [LLOG_W-1:0] clamp_llog(input logic [LLOG_W-1:0] value);
    if (value < LLOG_W'(LLOG_MIN)) begin
      clamp_llog = LLOG_W'(LLOG_MIN);
    end else if (value > LLOG_W'(LLOG_MAX)) begin
      clamp_llog = LLOG_W'(LLOG_MAX);
    end else begin
      clamp_llog = value;
    end
  endfunction

  typedef logic [LOOP_WORDS-1:0][DATA_W-1:0] loop_words_t;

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
  logic [TRIM_LAT_W-1:0] active_trim_lat_r;
  logic active_x2_en_r;
  logic [ROT_W-1:0] active_rot_r;
  logic [MAX_LANES-1:0][DLY_W-1:0] active_dly_r;
  mth_loop_cfg_t active_loop_r;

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
  logic capture;

  // BLOCK RESULTS
  logic [M-1:0][ACC_W-1:0] result_r;
  logic [M-1:0][CNT_W-1:0] result_cnt_r;
  logic result_store;

  // DECODE
  logic access;
  logic read_access;
  logic [WORD_W-1:0] word;
  logic [INDEX_W-1:0] result_index;
  logic [INDEX_W-1:0] result_cnt_index;
  logic [INDEX_W-1:0] channel;
  logic [FIELD_W-1:0] field;
  logic in_scalar;
  logic in_result;
  logic in_result_cnt;
  logic in_fact;
  logic in_rb;
  logic in_loop;
  logic [LOOP_INDEX_W-1:0] loop_index;
  logic mode_reserved;
  logic slave_error;
  logic write;
  logic [DATA_W-1:0] read_data;

  assign access = i_psel && i_penable;
  assign read_access = access && !i_pwrite;
  assign word = i_paddr[ADDR_W-1:2];
  assign result_index = i_paddr[RESULT_SPAN-1-:INDEX_W];
  assign result_cnt_index = i_paddr[RESULT_CNT_SPAN-1-:INDEX_W];
  assign channel = i_paddr[CHANNEL_SPAN-1-:INDEX_W];
  assign field = i_paddr[FIELD_LSB+:FIELD_W];

  // The reserved range belongs to the scalar group, so it reads zero and
  // ignores writes without an error.
  assign in_scalar = i_paddr[ADDR_W-1:SCALAR_SPAN] == ADDR_ID[ADDR_W-1:SCALAR_SPAN];
  assign in_result = (i_paddr[ADDR_W-1:RESULT_SPAN] == ADDR_RESULT[ADDR_W-1:RESULT_SPAN])
      && (32'(result_index) < M);
  assign in_result_cnt = (i_paddr[ADDR_W-1:RESULT_CNT_SPAN]
      == ADDR_RESULT_CNT[ADDR_W-1:RESULT_CNT_SPAN]) && (32'(result_cnt_index) < M);
  assign in_fact = (i_paddr[ADDR_W-1:CHANNEL_SPAN] == ADDR_FACT[ADDR_W-1:CHANNEL_SPAN])
      && (32'(channel) < M);
  assign in_rb = (i_paddr[ADDR_W-1:CHANNEL_SPAN] == ADDR_RB[ADDR_W-1:CHANNEL_SPAN])
      && (32'(channel) < M);
  assign in_loop = (word >= ADDR_LOOP_CFG[ADDR_W-1:2]) && (word <= ADDR_TRIM_CFG[ADDR_W-1:2]);
  assign loop_index = LOOP_INDEX_W'(word - ADDR_LOOP_CFG[ADDR_W-1:2]);

  // SCALAR REGISTER WORDS
  logic [DATA_W-1:0] build_word;
  logic [DATA_W-1:0] ctrl_word;
  logic [DATA_W-1:0] status_word;
  logic [DATA_W-1:0] config_word;
  logic [DATA_W-1:0] align_word;
  logic [DATA_W-1:0] dly0_word;
  logic [DATA_W-1:0] dly1_word;
  loop_words_t loop_word;

  // STATUS BLOCK WORDS
  logic [DATA_W-1:0] irq_raw_word;
  logic [DATA_W-1:0] irq_enable_word;
  logic [DATA_W-1:0] seq_status_word;
  logic [DATA_W-1:0] freeze_stat_word;
  logic [DATA_W-1:0] clamp_stat_word;
  logic [DATA_W-1:0] trim_stat_word;
  logic [DATA_W-1:0] count0_word;
  logic [DATA_W-1:0] count1_word;

  always_comb begin
    build_word = '0;
    build_word[BUILD_M_LSB+:BUILD_FIELD_W] = BUILD_FIELD_W'(M);
    build_word[BUILD_IN_W_LSB+:BUILD_FIELD_W] = BUILD_FIELD_W'(IN_W);
    build_word[BUILD_TAPS_LSB+:BUILD_FIELD_W] = BUILD_FIELD_W'(TAPS);
    build_word[BUILD_D2_BIT] = DERIV2;
    build_word[BUILD_DMAX_LSB+:DLY_W] = DLY_LIMIT;

    ctrl_word = '0;
    ctrl_word[MODE_W-1:0] = mode_r;

    status_word = '0;
    status_word[STATUS_CFGP_BIT] = commit_pending_r;
    status_word[STATUS_LOADP_BIT] = load_pending_r;
    status_word[STATUS_CAPTP_BIT] = capture_pending_r;
    status_word[STATUS_MODEP_BIT] = mode_pending_r;
    status_word[STATUS_BMODE_LSB+:MODE_W] = i_blk_cfg.mode;

    config_word = '0;
    config_word[CONFIG_LLOG_LSB+:LLOG_W] = shadow_llog_r;
    config_word[CONFIG_MUK_LSB+:MU_W] = shadow_mu_k_r;
    config_word[CONFIG_X2EN_BIT] = shadow_x2_en_r;
    config_word[CONFIG_TLAT_LSB+:TRIM_LAT_W] = shadow_trim_lat_r;

    align_word = '0;
    align_word[ALIGN_ROT_LSB+:ROT_W] = shadow_rot_r;

    dly0_word = shadow_dly_r[DLY_PER_WORD-1:0];
    dly1_word = shadow_dly_r[MAX_LANES-1:DLY_PER_WORD];
  end

  assign loop_word = loop_pack(shadow_loop_r);

  // ARRAY REGISTER WORDS
  logic [M-1:0][DATA_W-1:0] result_lo_word;
  logic [M-1:0][DATA_W-1:0] result_hi_word;
  logic [M-1:0][DATA_W-1:0] result_cnt_word;
  logic [M-1:0][FIELD_W**2-1:0][DATA_W-1:0] fact_word;
  logic [M-1:0][FIELD_W**2-1:0][DATA_W-1:0] rb_word;

  for (genvar i = 0; i < M; i++) begin : g_result_word
    assign result_lo_word[i]  = result_r[i][DATA_W-1:0];
    assign result_hi_word[i]  = DATA_W'($signed(result_r[i][ACC_W-1:DATA_W]));
    assign result_cnt_word[i] = DATA_W'(result_cnt_r[i]);
  end

  for (genvar c = 0; c < M; c++) begin : g_channel_word
    assign fact_word[c][FIELD_OFFSET] = DATA_W'($signed(fact_offset_r[c]));
    assign fact_word[c][FIELD_GAIN] = DATA_W'(fact_gain_r[c]);
    assign fact_word[c][FIELD_DT] = DATA_W'($signed(fact_dt_r[c]));
    assign fact_word[c][FIELD_CODE] = DATA_W'($signed(fact_code_r[c]));
    assign rb_word[c][FIELD_OFFSET] = DATA_W'($signed(rb_offset_r[c]));
    assign rb_word[c][FIELD_GAIN] = DATA_W'(rb_gain_r[c]);
    assign rb_word[c][FIELD_DT] = DATA_W'($signed(rb_dt_state_r[c]));
    assign rb_word[c][FIELD_CODE] = DATA_W'($signed(rb_code_r[c]));
  end

  // READ MUX
  always_comb begin
    read_data = '0;
    if (in_result) begin
      read_data = i_paddr[RESULT_HIGH_BIT] ? result_hi_word[result_index[CHANNEL_W-1:0]]
          : result_lo_word[result_index[CHANNEL_W-1:0]];
    end else if (in_result_cnt) begin
      read_data = result_cnt_word[result_cnt_index[CHANNEL_W-1:0]];
    end else if (in_fact) begin
      read_data = fact_word[channel[CHANNEL_W-1:0]][field];
    end else if (in_rb) begin
      read_data = rb_word[channel[CHANNEL_W-1:0]][field];
    end else if (in_loop) begin
      read_data = loop_word[loop_index];
    end else begin
      unique case (word)
        ADDR_ID[ADDR_W-1:2]: read_data = ID_VALUE;
        ADDR_BUILD[ADDR_W-1:2]: read_data = build_word;
        ADDR_CTRL[ADDR_W-1:2]: read_data = ctrl_word;
        ADDR_STATUS[ADDR_W-1:2]: read_data = status_word;
        ADDR_BLOCK_COUNT[ADDR_W-1:2]: read_data = block_count_r;
        ADDR_CONFIG[ADDR_W-1:2]: read_data = config_word;
        ADDR_ALIGN[ADDR_W-1:2]: read_data = align_word;
        ADDR_LANE_DLY0[ADDR_W-1:2]: read_data = dly0_word;
        ADDR_LANE_DLY1[ADDR_W-1:2]: read_data = dly1_word;
        ADDR_IRQ_RAW[ADDR_W-1:2]: read_data = irq_raw_word;
        ADDR_IRQ_EN[ADDR_W-1:2]: read_data = irq_enable_word;
        ADDR_SEQ_STATUS[ADDR_W-1:2]: read_data = seq_status_word;
        ADDR_FREEZE_STAT[ADDR_W-1:2]: read_data = freeze_stat_word;
        ADDR_CLAMP_STAT[ADDR_W-1:2]: read_data = clamp_stat_word;
        ADDR_TRIM_STAT[ADDR_W-1:2]: read_data = trim_stat_word;
        ADDR_COUNT0[ADDR_W-1:2]: read_data = count0_word;
        ADDR_COUNT1[ADDR_W-1:2]: read_data = count1_word;
        default: read_data = '0;
      endcase
    end
  end

  // ERRORS
  // A CTRL write that leaves the mode byte unstrobed keeps the stored mode,
  // so it can never carry a reserved mode.
  logic [MODE_W-1:0] mode_write;

  assign mode_write = MODE_W'(merge_bytes(ctrl_word, i_pwdata, i_pstrb));
  assign mode_reserved = i_pwrite && (word == ADDR_CTRL[ADDR_W-1:2]) && (mode_write > MODE_HOLD);
  assign slave_error = access && (!(in_scalar || in_result || in_result_cnt || in_fact || in_rb)
      || mode_reserved);
  assign write = access && i_pwrite && !slave_error;

  // SCALAR WRITES
  logic write_ctrl;
  logic write_cmd;
  logic write_config;
  logic write_align;
  logic write_dly0;
  logic write_dly1;
  logic write_irq_raw;
  logic write_irq_enable;
  logic write_loop;
  logic [DATA_W-1:0] write_word;
  logic [CMD_W-1:0] cmd_bits;
  logic [DATA_W-1:0] strobed_data;

  assign write_ctrl = write && (word == ADDR_CTRL[ADDR_W-1:2]);
  assign write_cmd = write && (word == ADDR_CMD[ADDR_W-1:2]);
  assign write_config = write && (word == ADDR_CONFIG[ADDR_W-1:2]);
  assign write_align = write && (word == ADDR_ALIGN[ADDR_W-1:2]);
  assign write_dly0 = write && (word == ADDR_LANE_DLY0[ADDR_W-1:2]);
  assign write_dly1 = write && (word == ADDR_LANE_DLY1[ADDR_W-1:2]);
  assign write_irq_raw = write && (word == ADDR_IRQ_RAW[ADDR_W-1:2]);
  assign write_irq_enable = write && (word == ADDR_IRQ_EN[ADDR_W-1:2]);
  assign write_loop = write && in_loop;

  // Read-write registers merge the strobed bytes into their read value.
  // Command and clear bits are masked by the same strobes.
  assign write_word = merge_bytes(read_data, i_pwdata, i_pstrb);
  assign strobed_data = merge_bytes('0, i_pwdata, i_pstrb);
  assign cmd_bits = write_cmd ? CMD_W'(strobed_data) : '0;

  // MODE REQUEST
  // Only a write that strobes byte 0 requests a mode. Like the commands, a
  // request written in the boundary cycle waits for the following boundary.
  always_comb begin
    mode_nxt = mode_r;
    mode_pending_nxt = mode_pending_r && !i_blk_wrap;
    if (write_ctrl && i_pstrb[0]) begin
      mode_nxt = mth_mode_e'(mode_write);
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
    if (write_config) begin
      shadow_llog_nxt = clamp_llog(write_word[CONFIG_LLOG_LSB+:LLOG_W]);
      shadow_mu_k_nxt = write_word[CONFIG_MUK_LSB+:MU_W];
      shadow_x2_en_nxt = write_word[CONFIG_X2EN_BIT] && DERIV2;
      shadow_trim_lat_nxt = write_word[CONFIG_TLAT_LSB+:TRIM_LAT_W];
    end
    if (write_align) begin
      shadow_rot_nxt = write_word[ALIGN_ROT_LSB+:ROT_W] & ROT_MASK;
    end
    for (int lane = 0; lane < MAX_LANES; lane++) begin
      if ((lane < DLY_PER_WORD) ? write_dly0 : write_dly1) begin
        shadow_dly_nxt[lane] = clamp_dly(write_word[DLY_W*(lane%DLY_PER_WORD)+:DLY_W]) &
            DLY_MASK[lane];
      end
    end
  end

  // LOOP SHADOW WRITES
  loop_words_t loop_write_word;

  always_comb begin
    loop_write_word = loop_word;
    if (write_loop) begin
      loop_write_word[loop_index] = write_word;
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
  // The sequencer fills in the block mode, phase and attributes.
  always_comb begin
    o_cfg_sw.mode = mode_r;
    o_cfg_sw.phase = PHASE_NONE;
    o_cfg_sw.est = 1'b0;
    o_cfg_sw.track_entry = 1'b0;
    o_cfg_sw.acq_entry = 1'b0;
    o_cfg_sw.loop = commit_pending_r ? shadow_loop_r : active_loop_r;
    o_cfg_sw.l_log2 = commit_pending_r ? shadow_llog_r : active_llog_r;
    o_cfg_sw.mu_k = commit_pending_r ? shadow_mu_k_r : active_mu_k_r;
    o_cfg_sw.trim_lat = commit_pending_r ? shadow_trim_lat_r : active_trim_lat_r;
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
    if (cmd_bits[CMD_COMMIT_BIT]) begin
      commit_pending_nxt = 1'b1;
    end
    if (cmd_bits[CMD_LOAD_BIT]) begin
      load_pending_nxt = 1'b1;
    end
    if (cmd_bits[CMD_CAPT_BIT]) begin
      capture_pending_nxt = 1'b1;
    end
  end

  // STATUS AND INTERRUPTS
  assign result_store = i_result_req && i_prev_est;
  assign capture = i_set_valid && i_blk_cfg.capture;

  mth_regs_status #(
      .M(M)
  ) u_status (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear_counts(cmd_bits[CMD_CLR_BIT]),
      .i_irq_raw_write(write_irq_raw),
      .i_irq_enable_write(write_irq_enable),
      .i_write_word(write_word),
      .i_strobed_data(strobed_data),
      .i_result_store(result_store),
      .i_capture(capture),
      .i_report(i_report),
      .i_status(i_status),
      .i_seq_status(i_seq_status),
      .i_timeout_set(i_timeout_set),
      .i_track_set(i_track_set),
      .o_irq_raw_word(irq_raw_word),
      .o_irq_enable_word(irq_enable_word),
      .o_seq_status_word(seq_status_word),
      .o_freeze_stat_word(freeze_stat_word),
      .o_clamp_stat_word(clamp_stat_word),
      .o_trim_stat_word(trim_stat_word),
      .o_count0_word(count0_word),
      .o_count1_word(count1_word),
      .o_irq(o_irq)
  );

  // FACTORY WRITES
  always_comb begin
    fact_offset_nxt = fact_offset_r;
    fact_gain_nxt = fact_gain_r;
    fact_dt_nxt = fact_dt_r;
    fact_code_nxt = fact_code_r;
    for (int c = 0; c < M; c++) begin
      if (write && in_fact && (channel[CHANNEL_W-1:0] == CHANNEL_W'(c))) begin
        unique case (field)
          FIELD_OFFSET: fact_offset_nxt[c] = OFS_W'(write_word);
          FIELD_GAIN: fact_gain_nxt[c] = GAIN_W'(write_word);
          FIELD_DT: fact_dt_nxt[c] = DT_W'(write_word);
          FIELD_CODE: fact_code_nxt[c] = TRIM_W'(write_word);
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
      shadow_trim_lat_r <= CFG_RESET.trim_lat;
      shadow_x2_en_r <= X2EN_RESET;
      shadow_rot_r <= CFG_RESET.rot;
      shadow_dly_r <= CFG_RESET.lane_dly;
      shadow_loop_r <= LOOP_CFG_RESET;
      active_llog_r <= CFG_RESET.l_log2;
      active_mu_k_r <= CFG_RESET.mu_k;
      active_trim_lat_r <= CFG_RESET.trim_lat;
      active_x2_en_r <= X2EN_RESET;
      active_rot_r <= CFG_RESET.rot;
      active_dly_r <= CFG_RESET.lane_dly;
      active_loop_r <= LOOP_CFG_RESET;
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
        active_trim_lat_r <= o_cfg_sw.trim_lat;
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
      if (capture) begin
        rb_offset_r <= i_set_offset;
        rb_gain_r <= i_set_gain;
        rb_dt_state_r <= i_set_dt_state;
        rb_code_r <= i_set_code;
      end
    end
  end

  // RESULT REGISTERS
  // Result 0 is R'ss, whose count is the last entry of the block counts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r <= '0;
      result_cnt_r <= '0;
    end else if (result_store) begin
      result_r[0] <= i_blk_r;
      result_cnt_r[0] <= i_blk_cnt[M-1];
      for (int i = 1; i < M; i++) begin
        result_r[i] <= i_blk_d[i-1];
        result_cnt_r[i] <= i_blk_cnt[i-1];
      end
    end
  end

  // OUTPUTS
  assign o_fact_offset = fact_offset_r;
  assign o_fact_gain = fact_gain_r;
  assign o_fact_dt = fact_dt_r;
  assign o_fact_code = fact_code_r;

  assign o_pready = i_rst_n;
  assign o_pslverr = slave_error && i_rst_n;
  assign o_prdata = read_access ? read_data : '0;
  assign o_mode_req = mode_pending_r;

  // UNUSED INPUTS
  // PPROT is ignored and the address is word aligned. Of the block
  // configuration only the mode and the capture flag are read here.
  logic unused;
  assign unused = ^{i_pprot, i_paddr[1:0], i_blk_cfg};

  // ASSERTIONS
`ifndef SYNTHESIS
  if ((M & (M - 1)) != 0 || M < 2 || M > MAX_M) begin : g_m_check
    $error("mth_regs: M must be a power of two from 2 to MAX_M");
  end

  if (RELEASE_MAJOR >= 2 ** ID_RELEASE_W || RELEASE_MINOR >= 2 ** ID_RELEASE_W) begin : g_id_check
    $error("mth_regs: a release number does not fit its ID field");
  end

  a_pready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  a_pslverr_access :
  assert property (@(posedge i_clk) o_pslverr |-> access && o_pready);

  a_prdata_read :
  assert property (@(posedge i_clk) !read_access |-> o_prdata == '0);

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

  a_track_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_track_set |-> i_blk_wrap);

  a_off_keeps_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_r == MODE_OFF |-> !o_cfg_sw.load && !o_cfg_sw.capture);

  a_rot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(shadow_rot_r) < LANES && 32'(active_rot_r) < LANES);

  a_koff_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_loop_r.k_off <= KOFF_MAX);

  a_llog_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(shadow_llog_r) >= LLOG_MIN && 32'(shadow_llog_r) <= LLOG_MAX);

  a_unbuilt_lanes_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (shadow_dly_r & ~DLY_MASK) == '0 && (active_dly_r & ~DLY_MASK) == '0);

  if (!DERIV2) begin : g_x2_check
    a_x2_not_built :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_cfg_sw.x2_en);
  end
`endif

endmodule
