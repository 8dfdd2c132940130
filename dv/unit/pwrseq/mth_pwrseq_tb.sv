// Test wrapper of mth_pwrseq with a stand-in block timer and the status registers.
module mth_pwrseq_tb
  import mth_pkg::*;
#(
    parameter int unsigned M = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // BLOCK EVENTS
    input logic i_blk_wrap,
    input logic i_decide,
    input logic i_commit,

    // SOFTWARE CONFIGURATION
    input logic [2:0] i_mode,
    input logic i_mode_req,
    input logic [TIMEOUT_W-1:0] i_timeout,
    input logic [BLOCKS_W-1:0] i_settle_k,
    input logic i_irq_raw_write,
    input logic [APB_DATA_W-1:0] i_irq_clear,

    // COMMIT OUTCOME
    input logic i_est,
    input logic [2:0] i_adapted,  // offset, gain, skew
    input logic i_frozen,
    input logic i_load,
    input logic i_rollback,
    input logic i_stopped,
    input logic i_stop,

    // SEQUENCER
    output logic [2:0] o_mode,
    output logic [1:0] o_phase,
    output logic o_est,
    output logic o_acq_entry,
    output logic o_timeout_set,
    output logic [TIMEOUT_W-1:0] o_phase_count,

    // READ WORDS
    output logic [APB_DATA_W-1:0] o_seq_status_word,
    output logic [APB_DATA_W-1:0] o_irq_raw_word
);

  mth_cfg_t cfg_sw;
  mth_cfg_t cfg_next;
  mth_cfg_t blk_cfg_r;
  mth_cfg_t prev_cfg_r;
  mth_report_t report;
  mth_seq_status_t seq_status;
  logic track_set;
  logic est_en;
  logic ctl_en;

  logic [APB_DATA_W-1:0] irq_enable_word;
  logic [APB_DATA_W-1:0] freeze_stat_word;
  logic [APB_DATA_W-1:0] clamp_stat_word;
  logic [APB_DATA_W-1:0] trim_stat_word;
  logic [APB_DATA_W-1:0] count0_word;
  logic [APB_DATA_W-1:0] count1_word;
  logic [APB_DATA_W-1:0] stop_stat_word;
  logic irq;

  // SOFTWARE CONFIGURATION
  always_comb begin
    cfg_sw = CFG_RESET;
    cfg_sw.mode = mth_mode_e'(i_mode);
    cfg_sw.loop.timeout = i_timeout;
    cfg_sw.loop.settle_k = i_settle_k;
  end

  // BLOCK TIMER
  // Stands in for the ingress timer, which takes the next block's
  // configuration in the boundary cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_cfg_r  <= CFG_RESET;
      prev_cfg_r <= CFG_RESET;
    end else if (i_blk_wrap) begin
      blk_cfg_r  <= cfg_next;
      prev_cfg_r <= blk_cfg_r;
    end
  end

  // COMMIT OUTCOME
  always_comb begin
    report = '0;
    report.valid = i_commit;
    report.est = i_est;
    report.mode = prev_cfg_r.mode;
    report.phase = prev_cfg_r.phase;
    report.adapted = '{offset: i_adapted[0], gain: i_adapted[1], skew: i_adapted[2]};
    report.frozen = i_frozen;
    report.load = i_load;
    report.rollback = i_rollback;
    report.stopped = i_stopped;
  end

  mth_pwrseq #(
      .M(M)
  ) u_pwrseq (
      .i_clk(i_clk),
      .i_ctl_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_blk_wrap(i_blk_wrap),
      .i_decide(i_decide),
      .i_commit(i_commit),
      .i_blk_cfg(blk_cfg_r),
      .i_prev_cfg(prev_cfg_r),
      .i_cfg_sw(cfg_sw),
      .i_mode_req(i_mode_req),
      .i_report(report),
      .i_ofs_step('0),
      .i_gain_step('0),
      .i_skew_step('0),
      .i_stop(i_stop),
      .o_cfg_next(cfg_next),
      .o_seq_status(seq_status),
      .o_timeout_set(o_timeout_set),
      .o_track_set(track_set),
      .o_est_en(est_en),
      .o_ctl_en(ctl_en)
  );

  mth_regs_status #(
      .M(M)
  ) u_status (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear_counts(1'b0),
      .i_irq_raw_write(i_irq_raw_write),
      .i_irq_enable_write(1'b0),
      .i_write_word(i_irq_clear),
      .i_strobed_data(i_irq_clear),
      .i_result_store(1'b0),
      .i_capture(1'b0),
      .i_report(report),
      .i_status('0),
      .i_seq_status(seq_status),
      .i_timeout_set(o_timeout_set),
      .i_track_set(track_set),
      .o_irq_raw_word(o_irq_raw_word),
      .o_irq_enable_word(irq_enable_word),
      .o_seq_status_word(o_seq_status_word),
      .o_freeze_stat_word(freeze_stat_word),
      .o_clamp_stat_word(clamp_stat_word),
      .o_trim_stat_word(trim_stat_word),
      .o_count0_word(count0_word),
      .o_count1_word(count1_word),
      .o_stop_stat_word(stop_stat_word),
      .o_irq(irq)
  );

  assign o_mode = blk_cfg_r.mode;
  assign o_phase = blk_cfg_r.phase;
  assign o_est = blk_cfg_r.est;
  assign o_acq_entry = blk_cfg_r.acq_entry;

  // The phase counter has no port of its own
  assign o_phase_count = u_pwrseq.phase_count_r;

endmodule
