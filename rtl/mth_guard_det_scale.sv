// Serial product of a short unsigned factor and a wide unsigned value, one chunk per cycle.
module mth_guard_det_scale #(
    parameter int unsigned SHORT_W = 10,
    parameter int unsigned WIDE_W  = 48,
    parameter int unsigned CHUNK_W = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic [       SHORT_W-1:0] i_short,
    input  logic [        WIDE_W-1:0] i_wide,
    output logic                      o_done,
    output logic [SHORT_W+WIDE_W-1:0] o_product
);

  localparam int unsigned CHUNKS = WIDE_W / CHUNK_W;
  localparam int unsigned CHUNK_IDX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int unsigned PART_W = SHORT_W + CHUNK_W;
  localparam int unsigned PROD_W = SHORT_W + WIDE_W;
  localparam int unsigned LATENCY = CHUNKS + 3;

  // ISSUE
  logic                   issue_r;
  logic [CHUNK_IDX_W-1:0] chunk_r;
  logic [    SHORT_W-1:0] short_r;

  // OPERAND AND PRODUCT
  logic                   op_valid_r;
  logic                   op_last_r;
  logic [    CHUNK_W-1:0] op_chunk_r;
  logic                   part_valid_r;
  logic                   part_last_r;
  logic [     PART_W-1:0] part_r;

  // RESULT
  logic [     PROD_W-1:0] product_r;
  logic                   done_r;

  // ISSUE, LOWEST CHUNK FIRST
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
      chunk_r <= '0;
    end else if (i_start) begin
      issue_r <= 1'b1;
      chunk_r <= '0;
    end else if (issue_r) begin
      issue_r <= chunk_r != CHUNK_IDX_W'(CHUNKS - 1);
      chunk_r <= chunk_r + CHUNK_IDX_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) short_r <= i_short;
  end

  // OPERAND STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
      op_last_r  <= 1'b0;
    end else begin
      op_valid_r <= issue_r;
      op_last_r  <= issue_r && (chunk_r == CHUNK_IDX_W'(CHUNKS - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_r) op_chunk_r <= i_wide[chunk_r*CHUNK_W+:CHUNK_W];
  end

  // PRODUCT STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r <= 1'b0;
      part_last_r  <= 1'b0;
    end else begin
      part_valid_r <= op_valid_r;
      part_last_r  <= op_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_valid_r) part_r <= short_r * op_chunk_r;
  end

  // CARRY AND SHIFT
  // The top SHORT_W bits hold the carry into the next chunk. Each step puts
  // the new chunk sum on top and moves the finished chunks down.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_r <= '0;
      done_r    <= 1'b0;
    end else begin
      done_r <= part_valid_r && part_last_r;
      if (i_start) begin
        product_r <= '0;
      end else if (part_valid_r) begin
        product_r <= {
          part_r + PART_W'(product_r[PROD_W-1-:SHORT_W]), product_r[PROD_W-SHORT_W-1:CHUNK_W]
        };
      end
    end
  end

  assign o_done = done_r;
  assign o_product = product_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (WIDE_W % CHUNK_W != 0 || CHUNKS < 2) begin : g_bad_chunks
    $error("mth_guard_det_scale: WIDE_W must be two or more whole chunks");
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !issue_r && !op_valid_r && !part_valid_r);
  a_done_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##LATENCY o_done);
  a_inputs_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_r |-> $stable(i_wide));
`endif

endmodule
