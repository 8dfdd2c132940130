// APB4 slave of the register file, with its decode, read mux and block results.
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

  localparam int unsigned ADDR_W = APB_ADDR_W;
  localparam int unsigned DATA_W = APB_DATA_W;
  localparam int unsigned STRB_W = APB_STRB_W;
  localparam int unsigned WORD_W = ADDR_W - 2;
  localparam int unsigned INDEX_W = $clog2(MAX_M);
  localparam int unsigned CHANNEL_W = (M > 1) ? $clog2(M) : 1;
  localparam int unsigned MODE_W = $bits(mth_mode_e);
  localparam int unsigned LOOP_INDEX_W = $clog2(LOOP_WORDS);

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
  localparam logic [ADDR_W-1:0] ADDR_RUN_CFG = 12'h074;
  localparam logic [ADDR_W-1:0] ADDR_STOP_STAT = 12'h078;
  localparam logic [ADDR_W-1:0] ADDR_QUAL_CFG = 12'h07C;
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
  localparam int unsigned FIELD_W = $clog2(COEF_FIELDS);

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

  // HELPERS
  function automatic logic [DATA_W-1:0] merge_bytes(input logic [DATA_W-1:0] old_value,
                                                    input logic [DATA_W-1:0] data,
                                                    input logic [STRB_W-1:0] strobe);
    for (int b = 0; b < STRB_W; b++) begin
      merge_bytes[8*b+:8] = strobe[b] ? data[8*b+:8] : old_value[8*b+:8];
    end
  endfunction

  // BLOCK RESULTS
  logic [M-1:0][ACC_W-1:0] result_r;
  logic [M-1:0][CNT_W-1:0] result_cnt_r;
  logic result_store;
  logic capture;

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
  logic [DATA_W-1:0] write_word;

  assign access = i_psel && i_penable;
  assign read_access = access && !i_pwrite;
  assign word = i_paddr[ADDR_W-1:2];
  assign result_index = i_paddr[RESULT_SPAN-1-:INDEX_W];
  assign result_cnt_index = i_paddr[RESULT_CNT_SPAN-1-:INDEX_W];
  assign channel = i_paddr[CHANNEL_SPAN-1-:INDEX_W];
  assign field = i_paddr[FIELD_LSB+:FIELD_W];

  // Every word of the scalar group is a register.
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
  logic [DATA_W-1:0] block_count_word;
  logic [DATA_W-1:0] config_word;
  logic [DATA_W-1:0] align_word;
  logic [DATA_W-1:0] dly0_word;
  logic [DATA_W-1:0] dly1_word;
  logic [LOOP_WORDS-1:0][DATA_W-1:0] loop_word;
  logic [DATA_W-1:0] run_word;
  logic [DATA_W-1:0] qual_word;

  // STATUS BLOCK WORDS
  logic [DATA_W-1:0] irq_raw_word;
  logic [DATA_W-1:0] irq_enable_word;
  logic [DATA_W-1:0] seq_status_word;
  logic [DATA_W-1:0] freeze_stat_word;
  logic [DATA_W-1:0] clamp_stat_word;
  logic [DATA_W-1:0] trim_stat_word;
  logic [DATA_W-1:0] count0_word;
  logic [DATA_W-1:0] count1_word;
  logic [DATA_W-1:0] stop_stat_word;

  always_comb begin
    build_word = '0;
    build_word[BUILD_M_LSB+:BUILD_FIELD_W] = BUILD_FIELD_W'(M);
    build_word[BUILD_IN_W_LSB+:BUILD_FIELD_W] = BUILD_FIELD_W'(IN_W);
    build_word[BUILD_TAPS_LSB+:BUILD_FIELD_W] = BUILD_FIELD_W'(TAPS);
    build_word[BUILD_D2_BIT] = DERIV2;
    build_word[BUILD_DMAX_LSB+:DLY_W] = DLY_LIMIT;
  end

  // ARRAY REGISTER WORDS
  logic [M-1:0][DATA_W-1:0] result_lo_word;
  logic [M-1:0][DATA_W-1:0] result_hi_word;
  logic [M-1:0][DATA_W-1:0] result_cnt_word;
  logic [M-1:0][COEF_FIELDS-1:0][DATA_W-1:0] fact_word;
  logic [M-1:0][COEF_FIELDS-1:0][DATA_W-1:0] rb_word;

  for (genvar i = 0; i < M; i++) begin : g_result_word
    assign result_lo_word[i]  = result_r[i][DATA_W-1:0];
    assign result_hi_word[i]  = DATA_W'($signed(result_r[i][ACC_W-1:DATA_W]));
    assign result_cnt_word[i] = DATA_W'(result_cnt_r[i]);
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
        ADDR_BLOCK_COUNT[ADDR_W-1:2]: read_data = block_count_word;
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
        ADDR_RUN_CFG[ADDR_W-1:2]: read_data = run_word;
        ADDR_STOP_STAT[ADDR_W-1:2]: read_data = stop_stat_word;
        ADDR_QUAL_CFG[ADDR_W-1:2]: read_data = qual_word;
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
  logic write_run;
  logic write_qual;
  logic write_fact;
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
  assign write_run = write && (word == ADDR_RUN_CFG[ADDR_W-1:2]);
  assign write_qual = write && (word == ADDR_QUAL_CFG[ADDR_W-1:2]);
  assign write_fact = write && in_fact;

  // Read-write registers merge the strobed bytes into their read value.
  // Command and clear bits are masked by the same strobes.
  assign write_word = merge_bytes(read_data, i_pwdata, i_pstrb);
  assign strobed_data = merge_bytes('0, i_pwdata, i_pstrb);
  assign cmd_bits = write_cmd ? CMD_W'(strobed_data) : '0;

  // CONFIGURATION
  // Only a write that strobes byte 0 requests a mode.
  mth_regs_config #(
      .M(M),
      .TAPS(TAPS),
      .DERIV2(DERIV2)
  ) u_config (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_mode_write(write_ctrl && i_pstrb[0]),
      .i_mode(mth_mode_e'(mode_write)),
      .i_commit_req(cmd_bits[CMD_COMMIT_BIT]),
      .i_load_req(cmd_bits[CMD_LOAD_BIT]),
      .i_capture_req(cmd_bits[CMD_CAPT_BIT]),
      .i_config_write(write_config),
      .i_align_write(write_align),
      .i_dly0_write(write_dly0),
      .i_dly1_write(write_dly1),
      .i_loop_write(write_loop),
      .i_loop_index(loop_index),
      .i_run_write(write_run),
      .i_qual_write(write_qual),
      .i_fact_write(write_fact),
      .i_channel(channel),
      .i_field(field),
      .i_write_word(write_word),
      .i_blk_wrap(i_blk_wrap),
      .i_blk_mode(i_blk_cfg.mode),
      .o_cfg_sw(o_cfg_sw),
      .o_mode_req(o_mode_req),
      .o_fact_offset(o_fact_offset),
      .o_fact_gain(o_fact_gain),
      .o_fact_dt(o_fact_dt),
      .o_fact_code(o_fact_code),
      .i_capture(capture),
      .i_set_offset(i_set_offset),
      .i_set_gain(i_set_gain),
      .i_set_dt_state(i_set_dt_state),
      .i_set_code(i_set_code),
      .o_ctrl_word(ctrl_word),
      .o_status_word(status_word),
      .o_block_count_word(block_count_word),
      .o_config_word(config_word),
      .o_align_word(align_word),
      .o_dly0_word(dly0_word),
      .o_dly1_word(dly1_word),
      .o_loop_word(loop_word),
      .o_run_word(run_word),
      .o_qual_word(qual_word),
      .o_fact_word(fact_word),
      .o_rb_word(rb_word)
  );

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
      .o_stop_stat_word(stop_stat_word),
      .o_irq(o_irq)
  );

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
  assign o_pready  = i_rst_n;
  assign o_pslverr = slave_error && i_rst_n;
  assign o_prdata  = read_access ? read_data : '0;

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

  a_qual_cfg_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access && (word == ADDR_QUAL_CFG[ADDR_W-1:2]) |-> !o_pslverr);

  a_track_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_track_set |-> i_blk_wrap);
`endif

endmodule
