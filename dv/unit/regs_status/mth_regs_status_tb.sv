// Test wrapper of mth_regs_status with the commit report and guard status on plain ports.
module mth_regs_status_tb
  import mth_pkg::*;
#(
    parameter int unsigned M = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // REGISTER WRITES
    input logic i_clear_counts,

    // COMMIT OUTCOME
    input logic i_commit,
    input logic i_est,
    input logic i_frozen,
    input logic i_load,
    input logic i_rollback,
    input logic i_runaway,
    input logic i_clamp,
    input logic [M-1:0] i_moved,

    // STOP STATE
    input logic i_stop_wait,
    input logic i_stop_qual,
    input logic [STOP_CNT_W-1:0] i_stop_count,
    input logic [STOP_CAP_W-1:0] i_stop_exp,

    // READ WORDS
    output logic [APB_DATA_W-1:0] o_count0_word,
    output logic [APB_DATA_W-1:0] o_count1_word,
    output logic [APB_DATA_W-1:0] o_stop_stat_word
);

  mth_report_t report;
  mth_guard_status_t status;
  mth_seq_status_t seq_status;

  logic [APB_DATA_W-1:0] irq_raw_word;
  logic [APB_DATA_W-1:0] irq_enable_word;
  logic [APB_DATA_W-1:0] seq_status_word;
  logic [APB_DATA_W-1:0] freeze_stat_word;
  logic [APB_DATA_W-1:0] clamp_stat_word;
  logic [APB_DATA_W-1:0] trim_stat_word;
  logic irq;

  // COMMIT OUTCOME
  always_comb begin
    report = '0;
    report.valid = i_commit;
    report.est = i_est;
    report.frozen = i_frozen;
    report.load = i_load;
    report.rollback = i_rollback;
    report.runaway = i_runaway;
    report.clamp = i_clamp;
    status = '0;
    status.moved = MAX_M'(i_moved);
    status.stop = i_stop_wait || (i_stop_count != '0);
    status.stop_wait = i_stop_wait;
    status.stop_count = i_stop_count;
    status.stop_exp = i_stop_exp;
    status.stop_qual = i_stop_qual;
    seq_status = '0;
    seq_status.phase = PHASE_NONE;
  end

  mth_regs_status #(
      .M(M)
  ) u_status (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear_counts(i_clear_counts),
      .i_irq_raw_write(1'b0),
      .i_irq_enable_write(1'b0),
      .i_write_word('0),
      .i_strobed_data('0),
      .i_result_store(1'b0),
      .i_capture(1'b0),
      .i_report(report),
      .i_status(status),
      .i_seq_status(seq_status),
      .i_timeout_set(1'b0),
      .i_track_set(1'b0),
      .o_irq_raw_word(irq_raw_word),
      .o_irq_enable_word(irq_enable_word),
      .o_seq_status_word(seq_status_word),
      .o_freeze_stat_word(freeze_stat_word),
      .o_clamp_stat_word(clamp_stat_word),
      .o_trim_stat_word(trim_stat_word),
      .o_count0_word(o_count0_word),
      .o_count1_word(o_count1_word),
      .o_stop_stat_word(o_stop_stat_word),
      .o_irq(irq)
  );

endmodule
