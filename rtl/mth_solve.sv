// Skew solver, one time-shared datapath that forms the step of channels 2 to M.
module mth_solve
  import mth_pkg::*;
  import mth_solve_tab_pkg::*;
#(
    parameter int unsigned M = 8
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_start,
    input  logic [    M-2:0][     ACC_W-1:0] i_d,
    input  logic [ACC_W-1:0]                 i_r,
    input  logic [    M-1:0][     CNT_W-1:0] i_cnt,
    input  logic [ MU_W-1:0]                 i_mu_k,
    output logic                             o_done,
    output logic [    M-1:0][DT_STATE_W-1:0] o_step
);

  // MATRIX ENTRIES
  localparam int unsigned ROWS = M - 1;
  localparam int unsigned LOG2_M = $clog2(M);

  function automatic int n_entry(int row, int col);
    if (row < 0 || row >= ROWS || col < 0 || col >= ROWS) return 0;
    if (M == 4) return N_4[row][col];
    if (M == 8) return N_8[row][col];
    return N_16[row][col];
  endfunction

  // Nonzero canonical signed digit number term of value, counted from the
  // lowest, coded as +/-(position + 1), or zero when there is no such digit.
  function automatic int csd_term(int value, int term);
    int rest = value;
    int position = 0;
    int found = 0;
    while (rest != 0) begin
      if (rest[0]) begin
        if (found == term) return rest[1] ? -(position + 1) : position + 1;
        found++;
        rest = rest[1] ? rest + 1 : rest - 1;
      end
      rest = rest >>> 1;
      position++;
    end
    return 0;
  endfunction

  function automatic int unsigned term_count(int value);
    int unsigned count = 0;
    while (csd_term(value, count) != 0) count++;
    return count;
  endfunction

  function automatic int unsigned most_terms();
    int unsigned most = 1;
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < ROWS; col++) begin
        if (term_count(n_entry(row, col)) > most) most = term_count(n_entry(row, col));
      end
    end
    return most;
  endfunction

  function automatic int unsigned top_position();
    int unsigned top = 1;
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < ROWS; col++) begin
        int value = n_entry(row, col);
        for (int term = 0; term < term_count(value); term++) begin
          int code = csd_term(value, term);
          if (code < 0) code = -code;
          if (code - 1 > top) top = code - 1;
        end
      end
    end
    return top;
  endfunction

  function automatic int unsigned row_weight_max();
    int unsigned most = 0;
    for (int row = 0; row < ROWS; row++) begin
      int unsigned weight = 0;
      for (int col = 0; col < ROWS; col++) begin
        int value = n_entry(row, col);
        weight += (value < 0) ? -value : value;
      end
      if (weight > most) most = weight;
    end
    return most;
  endfunction

  localparam int unsigned TERMS = most_terms();  // nonzero digits per entry
  localparam int unsigned SHIFT_W = $clog2(top_position() + 1);
  localparam int unsigned NUM_W = ACC_W + $clog2(row_weight_max() + 1);  // holds num_c

  // PRODUCT CHUNKS
  // The low chunks are unsigned, so one 18 x 14 signed multiplier serves all.
  localparam int unsigned CHUNK_W = 17;
  localparam int unsigned CHUNKS = (NUM_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned TOP_W = NUM_W - CHUNK_W * (CHUNKS - 1);
  localparam int unsigned MUL_A_W = CHUNK_W + 1;
  localparam int unsigned MUL_W = MUL_A_W + RECIP_W;
  localparam int unsigned LOW_W = CHUNK_W * (CHUNKS - 1);
  localparam int unsigned P_W = MUL_W + LOW_W;

  // SCHEDULE
  localparam int unsigned ROW_CYCLES = (ROWS > CHUNKS) ? ROWS : CHUNKS;
  localparam int unsigned ROW_IDX_W = $clog2(ROWS);
  localparam int unsigned COL_IDX_W = $clog2(ROW_CYCLES);
  localparam int unsigned CHUNK_IDX_W = $clog2(CHUNKS);
  localparam int unsigned BIAS_W = $clog2(TERMS * ROWS + 1);
  localparam int unsigned LO_W = NUM_W / 2;
  localparam int unsigned HI_W = NUM_W - LO_W;
  localparam int unsigned DRAIN_STAGES = 8;  // term select, resolve, multiply, scale, round
  localparam int unsigned DONE_LATENCY = ROWS * ROW_CYCLES + CHUNKS + DRAIN_STAGES;

  // SCALING
  // step = p * 2^sh with sh = STEP_EXP - k - log2(M) - RECIP_FRAC - e. The
  // datapath forms floor(p * 2^(sh + 1)) as a left shift by PRE_SHIFT and a
  // right shift by k + e, then rounds away the last bit.
  localparam int unsigned STEP_EXP = DT_FRAC + DT_STATE_FRAC + 1;
  localparam int unsigned RECIP_FRAC = RECIP_W - 1;
  localparam int unsigned PRE_SHIFT = STEP_EXP - RECIP_FRAC - LOG2_M + 1;
  localparam int unsigned X_W = P_W + PRE_SHIFT;
  localparam int unsigned Q_W = DT_STATE_W + 2;
  localparam int unsigned HALF_W = ACC_W / 2;
  localparam int unsigned E_W = $clog2(ACC_W);
  localparam int unsigned F_W = $clog2(RECIP_ENTRIES);
  localparam int unsigned AMT_W = E_W + 1;
  localparam int unsigned AMT_MAX = (1 << MU_W) - 1 + ACC_W - 1;
  localparam int unsigned R_STAGES = 4;

  // TERM TABLES
  function automatic logic [ROWS-1:0][ROW_CYCLES-1:0][TERMS-1:0] term_nz_table();
    logic [ROWS-1:0][ROW_CYCLES-1:0][TERMS-1:0] table_bits = '0;
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < ROWS; col++) begin
        for (int term = 0; term < TERMS; term++) begin
          table_bits[row][col][term] = csd_term(n_entry(row, col), term) != 0;
        end
      end
    end
    return table_bits;
  endfunction

  function automatic logic [ROWS-1:0][ROW_CYCLES-1:0][TERMS-1:0] term_neg_table();
    logic [ROWS-1:0][ROW_CYCLES-1:0][TERMS-1:0] table_bits = '0;
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < ROWS; col++) begin
        for (int term = 0; term < TERMS; term++) begin
          table_bits[row][col][term] = csd_term(n_entry(row, col), term) < 0;
        end
      end
    end
    return table_bits;
  endfunction

  function automatic logic [ROWS-1:0][ROW_CYCLES-1:0][TERMS-1:0][SHIFT_W-1:0] term_shift_table();
    logic [ROWS-1:0][ROW_CYCLES-1:0][TERMS-1:0][SHIFT_W-1:0] table_bits = '0;
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < ROWS; col++) begin
        for (int term = 0; term < TERMS; term++) begin
          int code = csd_term(n_entry(row, col), term);
          if (code < 0) code = -code;
          for (int position = 0; position < SHIFT_W; position++) begin
            table_bits[row][col][term][position] = (code != 0) && ((((code - 1) >> position) % 2) != 0);
          end
        end
      end
    end
    return table_bits;
  endfunction

  // Every negative digit enters the carry-save sum inverted, so each row
  // starts from its count of negative digits to supply the missing ones.
  function automatic logic [ROWS-1:0][BIAS_W-1:0] row_bias_table();
    logic [ROWS-1:0][BIAS_W-1:0] table_bits = '0;
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < ROWS; col++) begin
        for (int term = 0; term < TERMS; term++) begin
          if (csd_term(n_entry(row, col), term) < 0) table_bits[row] += BIAS_W'(1);
        end
      end
    end
    return table_bits;
  endfunction

  localparam logic [ROWS-1:0][ROW_CYCLES-1:0][TERMS-1:0] TERM_NZ = term_nz_table();
  localparam logic [ROWS-1:0][ROW_CYCLES-1:0][TERMS-1:0] TERM_NEG = term_neg_table();
  localparam logic [ROWS-1:0][ROW_CYCLES-1:0][TERMS-1:0][SHIFT_W-1:0] TERM_SHIFT =
      term_shift_table();
  localparam logic [ROWS-1:0][BIAS_W-1:0] ROW_BIAS = row_bias_table();

  // Largest of the M counts as a balanced tree of compares.
  function automatic logic [CNT_W-1:0] largest_count(logic [M-1:0][CNT_W-1:0] counts);
    logic [M-1:0][CNT_W-1:0] level;
    level = counts;
    for (int width = M / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        level[index] = (level[2*index] > level[2*index+1]) ? level[2*index] : level[2*index+1];
      end
    end
    return level[0];
  endfunction

  // CONTROL
  mth_solve_state_e                                   state_r;
  mth_solve_state_e                                   state_nxt;
  logic             [  ROW_IDX_W-1:0]                 row_r;
  logic             [  COL_IDX_W-1:0]                 col_r;
  logic                                               issue;
  logic                                               row_end;
  logic                                               last_issue;
  logic                                               start;

  // R'ss NORMALIZATION
  logic             [   R_STAGES-1:0]                 r_stage_r;
  logic                                               r_neg_r;
  logic                                               r_carry_r;
  logic             [     HALF_W-1:0]                 r_lo_r;
  logic             [     HALF_W-1:0]                 r_hi_r;
  logic             [      ACC_W-1:0]                 mag_r;
  logic                                               r_zero_r;
  logic             [        E_W-1:0]                 lead;
  logic             [        E_W-1:0]                 e_r;
  logic             [        F_W-1:0]                 f_sel;
  logic             [        F_W-1:0]                 f_r;
  logic             [       MU_W-1:0]                 k_r;
  logic             [      AMT_W-1:0]                 amt_r;
  logic             [    RECIP_W-1:0]                 recip;

  // COUNT BALANCE
  logic             [      CNT_W-1:0]                 cnt_max_r;
  logic             [      CNT_W-1:0]                 cnt_floor;
  logic             [          M-1:0]                 cnt_short;
  logic                                               unbalanced_r;

  // ROW ACCUMULATION
  logic                                               a_valid_r;
  logic                                               a_first_r;
  logic                                               a_last_r;
  logic             [      ACC_W-1:0]                 a_d_r;
  logic             [      TERMS-1:0]                 a_nz_r;
  logic             [      TERMS-1:0]                 a_neg_r;
  logic             [      TERMS-1:0][   SHIFT_W-1:0] a_shift_r;
  logic             [     BIAS_W-1:0]                 a_bias_r;
  logic             [      NUM_W-1:0]                 d_wide;
  logic             [      NUM_W-1:0]                 addend;
  logic             [      NUM_W-1:0]                 csa_sum;
  logic             [      NUM_W-1:0]                 csa_carry;
  logic             [      NUM_W-1:0]                 csa_next;
  logic             [      NUM_W-1:0]                 sum_r;
  logic             [      NUM_W-1:0]                 carry_r;
  logic                                               b_last_r;

  // RESOLVE
  logic                                               v1_valid_r;
  logic             [       LO_W-1:0]                 v1_lo_r;
  logic                                               v1_carry_r;
  logic             [       HI_W-1:0]                 v1_sum_hi_r;
  logic             [       HI_W-1:0]                 v1_carry_hi_r;
  logic                                               num_valid_r;
  logic             [      NUM_W-1:0]                 num_r;

  // CHUNKED MULTIPLY
  logic             [     CHUNKS-1:0][   MUL_A_W-1:0] num_chunk;
  logic                                               mul_busy_r;
  logic             [CHUNK_IDX_W-1:0]                 chunk_r;
  logic             [CHUNK_IDX_W-1:0]                 chunk_sel;
  logic                                               mul_issue;
  logic                                               m_valid_r;
  logic                                               m_first_r;
  logic                                               m_last_r;
  logic signed      [    MUL_A_W-1:0]                 mul_a_r;
  logic signed      [    RECIP_W-1:0]                 mul_b_r;
  logic                                               p_valid_r;
  logic                                               p_first_r;
  logic                                               p_last_r;
  logic signed      [      MUL_W-1:0]                 prod_r;
  logic signed      [      MUL_W-1:0]                 acc_r;
  logic             [      LOW_W-1:0]                 low_r;
  logic                                               acc_done_r;

  // SCALE AND ROUND
  logic signed      [        X_W-1:0]                 p_scaled;
  logic signed      [        X_W-1:0]                 q_wide;
  logic                                               q_over;
  logic                                               q_under;
  logic                                               s1_valid_r;
  logic             [        Q_W-1:0]                 s1_q_r;
  logic                                               s1_over_r;
  logic                                               s1_under_r;
  logic signed      [          Q_W:0]                 rounded;
  logic             [ DT_STATE_W-1:0]                 step;
  logic             [  ROW_IDX_W-1:0]                 out_r;
  logic                                               done_nxt;
  logic                                               done_r;
  logic             [       ROWS-1:0][DT_STATE_W-1:0] step_r;

  // SEQUENCER
  assign start = i_start && (state_r == SOLVE_IDLE);
  assign issue = (state_r == SOLVE_ROWS);
  assign row_end = (col_r == COL_IDX_W'(ROW_CYCLES - 1));
  assign last_issue = issue && row_end && (row_r == ROW_IDX_W'(ROWS - 1));

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      SOLVE_IDLE:  if (start) state_nxt = SOLVE_ROWS;
      SOLVE_ROWS:  if (last_issue) state_nxt = SOLVE_DRAIN;
      SOLVE_DRAIN: if (done_nxt) state_nxt = SOLVE_IDLE;
      default:     state_nxt = SOLVE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SOLVE_IDLE;
      row_r   <= '0;
      col_r   <= '0;
    end else begin
      state_r <= state_nxt;
      if (start) begin
        row_r <= '0;
        col_r <= '0;
      end else if (issue) begin
        col_r <= row_end ? '0 : col_r + COL_IDX_W'(1);
        if (row_end) begin
          row_r <= row_r + ROW_IDX_W'(1);
        end
      end
    end
  end

  // R'ss MAGNITUDE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_stage_r <= '0;
    end else begin
      r_stage_r <= {r_stage_r[R_STAGES-2:0], start};
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      r_neg_r <= i_r[ACC_W-1];
      {r_carry_r, r_lo_r} <= (HALF_W + 1)'(i_r[HALF_W-1:0] ^ {HALF_W{i_r[ACC_W-1]}})
          + (HALF_W + 1)'(i_r[ACC_W-1]);
      r_hi_r <= i_r[ACC_W-1:HALF_W];
      k_r <= i_mu_k;
    end
    if (r_stage_r[0]) begin
      mag_r <= {(r_hi_r ^ {HALF_W{r_neg_r}}) + HALF_W'(r_carry_r), r_lo_r};
    end
  end

  // COUNT BALANCE
  // Unequal counts scale each correlator's loop gain, so the block is skipped
  // when the smallest count is below seven eighths of the largest. The counts
  // hold still from the start until the next block, so the largest count and
  // the flag are registered every cycle and are final two cycles after start,
  // well before the first product.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_max_r <= '0;
    end else begin
      cnt_max_r <= largest_count(i_cnt);
    end
  end

  assign cnt_floor = cnt_max_r - (cnt_max_r >> 3);

  always_comb begin
    for (int index = 0; index < M; index++) begin
      cnt_short[index] = i_cnt[index] < cnt_floor;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unbalanced_r <= 1'b0;
    end else begin
      unbalanced_r <= |cnt_short;
    end
  end

  // LEADING ONE AND RECIPROCAL
  always_comb begin
    lead = '0;
    for (int position = 0; position < ACC_W; position++) begin
      if (mag_r[position]) lead = E_W'(position);
    end
  end

  assign f_sel = F_W'((mag_r << (E_W'(ACC_W - 1) - e_r)) >> (ACC_W - 1 - F_W));
  assign recip = RECIP[f_r];

  always_ff @(posedge i_clk) begin
    if (r_stage_r[1]) begin
      e_r      <= lead;
      r_zero_r <= (mag_r == '0);
    end
    if (r_stage_r[2]) begin
      f_r   <= f_sel;
      amt_r <= AMT_W'(k_r) + AMT_W'(e_r);
    end
    // p = -sign(R'ss) * num * RECIP, and zero when R'ss is zero or the
    // counts are unbalanced
    if (r_stage_r[R_STAGES-1]) begin
      if (r_zero_r || unbalanced_r) begin
        mul_b_r <= '0;
      end else if (r_neg_r) begin
        mul_b_r <= $signed(recip);
      end else begin
        mul_b_r <= -$signed(recip);
      end
    end
  end

  // TERM SELECT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      a_first_r <= 1'b0;
      a_last_r  <= 1'b0;
    end else begin
      a_valid_r <= issue;
      a_first_r <= issue && (col_r == '0);
      a_last_r  <= issue && row_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      a_d_r     <= (32'(col_r) < ROWS) ? i_d[col_r] : '0;
      a_nz_r    <= TERM_NZ[row_r][col_r];
      a_neg_r   <= TERM_NEG[row_r][col_r];
      a_shift_r <= TERM_SHIFT[row_r][col_r];
      a_bias_r  <= ROW_BIAS[row_r];
    end
  end

  // CARRY-SAVE ROW SUM
  assign d_wide = {{(NUM_W - ACC_W) {a_d_r[ACC_W-1]}}, a_d_r};

  always_comb begin
    csa_sum   = a_first_r ? NUM_W'(a_bias_r) : sum_r;
    csa_carry = a_first_r ? '0 : carry_r;
    for (int term = 0; term < TERMS; term++) begin
      addend = a_nz_r[term] ? ((d_wide << a_shift_r[term]) ^ {NUM_W{a_neg_r[term]}}) : '0;
      csa_next = csa_sum ^ csa_carry ^ addend;
      csa_carry = ((csa_sum & csa_carry) | (csa_sum & addend) | (csa_carry & addend)) << 1;
      csa_sum = csa_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      sum_r   <= csa_sum;
      carry_r <= csa_carry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_last_r    <= 1'b0;
      v1_valid_r  <= 1'b0;
      num_valid_r <= 1'b0;
    end else begin
      b_last_r    <= a_last_r;
      v1_valid_r  <= b_last_r;
      num_valid_r <= v1_valid_r;
    end
  end

  // RESOLVE IN TWO HALVES
  always_ff @(posedge i_clk) begin
    if (b_last_r) begin
      {v1_carry_r, v1_lo_r} <= (LO_W + 1)'(sum_r[LO_W-1:0]) + (LO_W + 1)'(carry_r[LO_W-1:0]);
      v1_sum_hi_r <= sum_r[NUM_W-1:LO_W];
      v1_carry_hi_r <= carry_r[NUM_W-1:LO_W];
    end
    if (v1_valid_r) begin
      num_r <= {v1_sum_hi_r + v1_carry_hi_r + HI_W'(v1_carry_r), v1_lo_r};
    end
  end

  // MULTIPLY BY THE RECIPROCAL
  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    if (chunk < CHUNKS - 1) begin : g_low
      assign num_chunk[chunk] = {1'b0, num_r[chunk*CHUNK_W+:CHUNK_W]};
    end else begin : g_top
      assign num_chunk[chunk] = {{(MUL_A_W - TOP_W) {num_r[NUM_W-1]}}, num_r[NUM_W-1-:TOP_W]};
    end
  end

  assign mul_issue = num_valid_r || mul_busy_r;
  assign chunk_sel = num_valid_r ? '0 : chunk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_busy_r <= 1'b0;
      chunk_r    <= '0;
      m_valid_r  <= 1'b0;
      m_first_r  <= 1'b0;
      m_last_r   <= 1'b0;
      p_valid_r  <= 1'b0;
      p_first_r  <= 1'b0;
      p_last_r   <= 1'b0;
      acc_done_r <= 1'b0;
    end else begin
      if (mul_issue) begin
        chunk_r    <= chunk_sel + CHUNK_IDX_W'(1);
        mul_busy_r <= (chunk_sel != CHUNK_IDX_W'(CHUNKS - 1));
      end
      m_valid_r  <= mul_issue;
      m_first_r  <= mul_issue && (chunk_sel == '0);
      m_last_r   <= mul_issue && (chunk_sel == CHUNK_IDX_W'(CHUNKS - 1));
      p_valid_r  <= m_valid_r;
      p_first_r  <= m_first_r;
      p_last_r   <= m_last_r;
      acc_done_r <= p_valid_r && p_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mul_issue) begin
      mul_a_r <= $signed(num_chunk[chunk_sel]);
    end
    if (m_valid_r) begin
      prod_r <= mul_a_r * mul_b_r;
    end
    // Least significant chunk first, retiring CHUNK_W exact bits per step
    if (p_valid_r) begin
      if (p_first_r) begin
        acc_r <= prod_r;
      end else begin
        acc_r <= (acc_r >>> CHUNK_W) + prod_r;
        low_r <= (low_r >> CHUNK_W) | (LOW_W'(acc_r[CHUNK_W-1:0]) << (LOW_W - CHUNK_W));
      end
    end
  end

  // SHIFT BY k + e
  assign p_scaled = {acc_r, low_r, PRE_SHIFT'(0)};
  assign q_wide   = p_scaled >>> amt_r;
  assign q_over   = !q_wide[X_W-1] && (|q_wide[X_W-1:Q_W-1]);
  assign q_under  = q_wide[X_W-1] && !(&q_wide[X_W-1:Q_W-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= acc_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_done_r) begin
      s1_q_r     <= q_wide[Q_W-1:0];
      s1_over_r  <= q_over;
      s1_under_r <= q_under;
    end
  end

  // ROUND AND SATURATE
  assign rounded = ($signed({s1_q_r[Q_W-1], s1_q_r}) + $signed((Q_W + 1)'(1))) >>> 1;

  always_comb begin
    if (s1_over_r) begin
      step = {1'b0, {(DT_STATE_W - 1) {1'b1}}};
    end else if (s1_under_r) begin
      step = {1'b1, {(DT_STATE_W - 1) {1'b0}}};
    end else if (!rounded[Q_W] && (|rounded[Q_W-1:DT_STATE_W-1])) begin
      step = {1'b0, {(DT_STATE_W - 1) {1'b1}}};
    end else if (rounded[Q_W] && !(&rounded[Q_W-1:DT_STATE_W-1])) begin
      step = {1'b1, {(DT_STATE_W - 1) {1'b0}}};
    end else begin
      step = rounded[DT_STATE_W-1:0];
    end
  end

  assign done_nxt = s1_valid_r && (out_r == ROW_IDX_W'(ROWS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r  <= '0;
      done_r <= 1'b0;
      step_r <= '0;
    end else begin
      done_r <= done_nxt;
      if (start) begin
        out_r <= '0;
      end else if (s1_valid_r) begin
        step_r[out_r] <= step;
        out_r <= out_r + ROW_IDX_W'(1);
      end
    end
  end

  assign o_done = done_r;
  assign o_step = {step_r, DT_STATE_W'(0)};

  // ASSERTIONS
`ifndef SYNTHESIS
  if (M != 4 && M != 8 && M != 16) begin : g_bad_m
    $error("mth_solve supports M = 4, 8 and 16");
  end

  int unsigned busy_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_cycles_r <= 0;
    end else if (start) begin
      busy_cycles_r <= 1;
    end else if (state_r != SOLVE_IDLE) begin
      busy_cycles_r <= busy_cycles_r + 1;
    end
  end

  a_no_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SOLVE_IDLE);
  a_done_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> busy_cycles_r == DONE_LATENCY);
  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> $past(
      state_r
  ) == SOLVE_DRAIN);
  a_inputs_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != SOLVE_IDLE) |-> $stable(
      i_d
  ) && $stable(
      i_r
  ) && $stable(
      i_cnt
  ));
  a_step0_zero :
  assert property (@(posedge i_clk) o_step[0] == '0);
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> 32'(amt_r) <= AMT_MAX);
  a_sat_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s1_valid_r && s1_over_r && s1_under_r));
  a_mul_operand_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_valid_r |-> r_stage_r == '0);
`endif

endmodule
