// Random-stimulus testbench that runs every formal wrapper with its assertions on.
module mth_formal_tb
  import mth_pkg::*;
#(
    parameter int unsigned M = 4,
    parameter int unsigned CYCLES = 2_000_000,
    parameter int unsigned SEED = 1
);

  localparam int unsigned GAP_MAX = SETTLE_CYCLES + (1 << LLOG_MAX);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bank_rst_n = 1'b0;
  logic valid;
  mth_cfg_t cfg_next;

  logic [M-1:0][OFS_W-1:0] set_offset;
  logic [M-1:0][GAIN_W-1:0] set_gain;
  logic [M-1:0][DT_W-1:0] set_dt;

  logic commit;
  logic load;
  logic adapt;
  logic step_valid;
  logic handoff_step_valid;
  logic [M-1:0][DT_STATE_W-1:0] step;
  logic [M-1:0][OFS_W-1:0] fact_offset;
  logic [M-1:0][GAIN_W-1:0] fact_gain;
  logic [M-1:0][DT_W-1:0] fact_dt;
  logic [M-1:0][TRIM_W-1:0] fact_code;

  always #5 clk = ~clk;

  // WRAPPERS
  mth_formal_timer #(
      .M(M)
  ) u_timer (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_cfg_next(cfg_next)
  );

  mth_formal_handoff #(
      .M(M)
  ) u_handoff (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_cfg_next(cfg_next),
      .i_step_valid(handoff_step_valid),
      .i_step(step),
      .i_fact_offset(fact_offset),
      .i_fact_gain(fact_gain),
      .i_fact_dt(fact_dt),
      .i_fact_code(fact_code)
  );

  mth_formal_commit #(
      .M(M)
  ) u_commit (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_cfg_next(cfg_next),
      .i_set_offset(set_offset),
      .i_set_gain(set_gain),
      .i_set_dt(set_dt)
  );

  mth_formal_bank #(
      .M(M)
  ) u_bank (
      .i_clk(clk),
      .i_rst_n(bank_rst_n),
      .i_commit(commit),
      .i_load(load),
      .i_adapt(adapt),
      .i_step_valid(step_valid),
      .i_step(step),
      .i_fact_offset(fact_offset),
      .i_fact_gain(fact_gain),
      .i_fact_dt(fact_dt),
      .i_fact_code(fact_code)
  );

  // RANDOM CONFIGURATION
  function automatic mth_cfg_t random_cfg();
    mth_cfg_t cfg;
    int unsigned pick;
    cfg  = mth_cfg_t'({$urandom, $urandom, $urandom, $urandom});
    pick = $urandom_range(99);
    if (pick < 10) cfg.mode = MODE_OFF;
    else if (pick < 25) cfg.mode = MODE_BYPASS;
    else if (pick < 55) cfg.mode = MODE_ACQUIRE;
    else if (pick < 75) cfg.mode = MODE_TRACK;
    else cfg.mode = MODE_HOLD;
    pick = $urandom_range(99);
    if (pick < 70) cfg.l_log2 = LLOG_W'(LLOG_MIN);
    else if (pick < 95) cfg.l_log2 = LLOG_W'($urandom_range(LLOG_MAX - 1, LLOG_MIN + 1));
    else cfg.l_log2 = LLOG_W'(LLOG_MAX);
    return cfg;
  endfunction

  // COVERAGE
  int unsigned level_markers = 0;
  int unsigned skew_g1_markers = 0;
  int unsigned trim_moves = 0;
  int unsigned longest_gaps = 0;
  int unsigned off_cycles = 0;
  int unsigned bank_loads = 0;
  int unsigned bank_frozen = 0;
  int unsigned bank_adapts = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      level_markers <= level_markers + 32'(u_commit.level_marker);
      skew_g1_markers <= skew_g1_markers + 32'(u_commit.skew_side.commit_g1);
      trim_moves <= trim_moves + 32'(u_handoff.trim_moved);
      longest_gaps <= longest_gaps + 32'(u_timer.gap_r == 18'(GAP_MAX));
      off_cycles <= off_cycles + 32'(u_timer.blk_cfg.mode == MODE_OFF);
    end
    if (bank_rst_n && commit) begin
      bank_loads  <= bank_loads + 32'(load);
      bank_frozen <= bank_frozen + 32'(!load && !adapt);
      bank_adapts <= bank_adapts + 32'(!load && adapt && u_bank.u_bank.adapt_ready_r);
    end
  end

  // STIMULUS
  // Inputs change on the falling edge. The solver steps never arrive with a
  // commit and the reference channel step is zero, as the bank expects.
  initial begin
    void'($urandom(SEED));
    valid = 1'b0;
    cfg_next = CFG_RESET;
    {set_offset, set_gain, set_dt} = '0;
    {fact_offset, fact_gain, fact_dt, fact_code, step} = '0;
    {commit, load, adapt, step_valid, handoff_step_valid} = '0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = (cycle >= 2) && ($urandom_range(199_999) != 0);
      bank_rst_n = (cycle >= 2) && ($urandom_range(999) != 0);
      valid = $urandom_range(15) != 0;
      cfg_next = random_cfg();
      set_offset = {$urandom, $urandom};
      set_gain = {$urandom, $urandom, $urandom};
      set_dt = (M * DT_W)'({$urandom, $urandom, $urandom});
      fact_offset = {$urandom, $urandom};
      fact_gain = {$urandom, $urandom, $urandom};
      fact_dt = (M * DT_W)'({$urandom, $urandom, $urandom});
      fact_code = (M * TRIM_W)'($urandom);
      step = {$urandom, $urandom, $urandom};
      step[0] = '0;
      commit = $urandom_range(7) == 0;
      load = $urandom_range(3) == 0;
      adapt = $urandom_range(1) == 0;
      step_valid = !commit && ($urandom_range(7) == 0);
      handoff_step_valid = !u_handoff.commit_req && ($urandom_range(1023) == 0);
    end

    $display("level markers %0d, skew group 1 markers %0d, trim moves %0d", level_markers,
             skew_g1_markers, trim_moves);
    $display("longest gaps %0d, off cycles %0d", longest_gaps, off_cycles);
    $display("bank loads %0d, frozen commits %0d, adapting commits %0d", bank_loads, bank_frozen,
             bank_adapts);
    if (level_markers == 0 || skew_g1_markers == 0 || trim_moves == 0 || longest_gaps == 0 ||
        off_cycles == 0 || bank_loads == 0 || bank_frozen == 0 || bank_adapts == 0) begin
      $fatal(1, "mth_formal_tb: a property was never exercised");
    end
    $display("mth_formal_tb: %0d cycles, no assertion failed", CYCLES);
    $finish;
  end

endmodule
