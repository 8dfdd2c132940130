// Gate-level reset and bypass testbench for the synthesized M = 4 build.
`timescale 1ns / 10ps

module mth_gls_tb;

  // BUILD
  localparam int M = 4;
  localparam int IN_W = 12;
  localparam int TAPS = 31;
  localparam int DERIV2 = 1;
  localparam int LANES = 2 * M;
  localparam int OUT_W = 16;
  localparam int TRIM_W = 7;

  // Latency and largest lane delay from the specification's formulas.
  localparam int HALF = (TAPS - 1) / 2;
  localparam int NB = (HALF + LANES - 1) / LANES;
  localparam int LAT = 2 + 3 + (NB + 4) * (1 + DERIV2) + 4 + 1;
  localparam int DMAX = (24 - LAT < 3) ? 24 - LAT : 3;

  // Register values from the interface specification.
  localparam logic [31:0] ID_VALUE = 32'h4D54_4810;
  localparam logic [31:0] BUILD_VALUE = (DMAX << 26) | (DERIV2 << 24) | (TAPS << 16) | (IN_W << 8) | M;
  localparam logic [31:0] CTRL_BYPASS = 32'd1;

  // RUN
  localparam int PERIOD = 10;
  localparam int RESET_CYCLES = 6;
  localparam int STREAM_CYCLES = 48;
  localparam int GAP_CYCLE = 20;  // one input cycle with i_valid low
  localparam int RUN_CYCLES = STREAM_CYCLES + LAT + 4;
  localparam int READS = 3;
  localparam int READ_START = 2;
  localparam int ERROR_PRINTS = 20;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_test_mode = 1'b0;

  logic i_valid = 1'b0;
  logic [LANES-1:0][IN_W-1:0] i_data = '0;
  logic [LANES-1:0] i_ovr = '0;
  logic o_valid;
  logic [LANES-1:0][OUT_W-1:0] o_data;
  logic [LANES-1:0] o_ovr;
  logic [M-1:0][TRIM_W-1:0] o_trim_code;

  logic i_psel = 1'b0;
  logic i_penable = 1'b0;
  logic i_pwrite = 1'b0;
  logic [11:0] i_paddr = '0;
  logic [31:0] i_pwdata = '0;
  logic [3:0] i_pstrb = '0;
  logic [2:0] i_pprot = '0;
  logic [31:0] o_prdata;
  logic o_pready;
  logic o_pslverr;
  logic o_irq;

  logic [11:0] read_addr[READS];
  logic [31:0] read_value[READS];
  string read_name[READS];

  int cycle;
  int errors = 0;
  int samples_checked = 0;
  int valid_cycles = 0;
  int reads_checked = 0;

  mth_top dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_test_mode(i_test_mode),
      .i_valid(i_valid),
      .i_data(i_data),
      .i_ovr(i_ovr),
      .o_valid(o_valid),
      .o_data(o_data),
      .o_ovr(o_ovr),
      .o_trim_code(o_trim_code),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .i_pstrb(i_pstrb),
      .i_pprot(i_pprot),
      .o_prdata(o_prdata),
      .o_pready(o_pready),
      .o_pslverr(o_pslverr),
      .o_irq(o_irq)
  );

  always #(PERIOD / 2) i_clk = ~i_clk;

  // STIMULUS
  function automatic logic [IN_W-1:0] sample(int c, int lane);
    int n;
    n = LANES * c + lane;
    // The first cycle carries the extreme codes, the rest an odd-stride ramp
    // that toggles every input bit.
    if (c == 0) begin
      case (lane)
        0: return 12'h7FF;
        1: return 12'h800;
        2: return 12'hFFF;
        3: return 12'h000;
        4: return 12'h001;
        5: return 12'h555;
        6: return 12'hAAA;
        default: return 12'h801;
      endcase
    end
    return IN_W'((n * 1237 + 311) % (1 << IN_W));
  endfunction

  function automatic logic overrange(int c, int lane);
    return ((c * 5 + lane * 3) % 7) == 0;
  endfunction

  function automatic logic input_valid(int c);
    return c >= 0 && c < STREAM_CYCLES && c != GAP_CYCLE;
  endfunction

  function automatic logic [OUT_W-1:0] bypass_out(logic [IN_W-1:0] x);
    return {x, (OUT_W - IN_W)'(0)};
  endfunction

  task automatic drive(int c);
    int read;
    i_rst_n = c >= 0;
    i_valid = input_valid(c);
    for (int lane = 0; lane < LANES; lane++) begin
      i_data[lane] = input_valid(c) ? sample(c, lane) : '0;
      i_ovr[lane]  = input_valid(c) ? overrange(c, lane) : 1'b0;
    end

    // Each read takes a setup and an access cycle.
    read = (c - READ_START) / 2;
    if (c >= READ_START && read < READS) begin
      i_psel = 1'b1;
      i_penable = ((c - READ_START) % 2) == 1;
      i_paddr = read_addr[read];
    end else begin
      i_psel = 1'b0;
      i_penable = 1'b0;
      i_paddr = '0;
    end
  endtask

  // CHECKS
  task automatic fail(string message);
    if (errors < ERROR_PRINTS) $display("gls: cycle %0d %s", cycle, message);
    errors++;
  endtask

  task automatic check_known(string port, logic [31:0] value, int width);
    logic [31:0] mask;
    mask = (width == 32) ? '1 : (32'd1 << width) - 1;
    if ((^(value & mask)) === 1'bx) fail($sformatf("%s is X or Z, seen %b", port, value & mask));
  endtask

  // A lane of -1 marks a scalar port.
  task automatic check_equal(string port, int lane, logic [31:0] expected, logic [31:0] seen);
    if (seen !== expected) begin
      if (lane < 0) fail($sformatf("%s expected %h seen %h", port, expected, seen));
      else fail($sformatf("%s lane %0d expected %h seen %h", port, lane, expected, seen));
    end
  endtask

  task automatic check_reset();
    check_equal("o_pready", -1, 0, o_pready);

    // Registered outputs are cleared at the first edge of reset.
    if (cycle > -RESET_CYCLES) begin
      check_equal("o_valid", -1, 0, o_valid);
      check_equal("o_irq", -1, 0, o_irq);
      for (int lane = 0; lane < LANES; lane++) begin
        check_equal("o_data", lane, 0, o_data[lane]);
        check_equal("o_ovr", lane, 0, o_ovr[lane]);
      end
      for (int channel = 0; channel < M; channel++) begin
        check_equal("o_trim_code", channel, 0, o_trim_code[channel]);
      end
    end
  endtask

  task automatic check_run();
    int c;
    int read;
    logic access;

    check_known("o_valid", o_valid, 1);
    check_known("o_pready", o_pready, 1);
    check_known("o_pslverr", o_pslverr, 1);
    check_known("o_irq", o_irq, 1);
    check_known("o_trim_code", o_trim_code, M * TRIM_W);

    check_equal("o_pready", -1, 1, o_pready);
    check_equal("o_pslverr", -1, 0, o_pslverr);
    check_equal("o_irq", -1, 0, o_irq);
    for (int channel = 0; channel < M; channel++) begin
      check_equal("o_trim_code", channel, 0, o_trim_code[channel]);
    end

    // Bypass output is the input sample in output scale.
    c = cycle - LAT;
    check_equal("o_valid", -1, input_valid(c), o_valid);
    if (input_valid(c)) valid_cycles++;
    for (int lane = 0; lane < LANES; lane++) begin
      if (input_valid(c)) begin
        check_equal("o_data", lane, bypass_out(sample(c, lane)), o_data[lane]);
        check_equal("o_ovr", lane, overrange(c, lane), o_ovr[lane]);
        samples_checked++;
      end else begin
        check_equal("o_data", lane, 0, o_data[lane]);
        check_equal("o_ovr", lane, 0, o_ovr[lane]);
      end
    end

    // APB read data
    read = (cycle - READ_START) / 2;
    access = cycle >= READ_START && read < READS && ((cycle - READ_START) % 2) == 1;
    if (access) begin
      check_known({"o_prdata ", read_name[read]}, o_prdata, 32);
      check_equal({"o_prdata ", read_name[read]}, -1, read_value[read], o_prdata);
      reads_checked++;
    end else begin
      check_equal("o_prdata outside a read", -1, 0, o_prdata);
    end
  endtask

  // SEQUENCE
  initial begin
    read_addr[0] = 12'h000;
    read_value[0] = ID_VALUE;
    read_name[0] = "ID";
    read_addr[1] = 12'h004;
    read_value[1] = BUILD_VALUE;
    read_name[1] = "BUILD";
    read_addr[2] = 12'h008;
    read_value[2] = CTRL_BYPASS;
    read_name[2] = "CTRL";

    // Inputs change mid-cycle and outputs are sampled just before the edge
    // that ends the cycle, so cycle numbers follow the specification.
    for (cycle = -RESET_CYCLES; cycle < RUN_CYCLES; cycle++) begin
      @(negedge i_clk);
      drive(cycle);
      #(PERIOD / 2 - 1);
      if (cycle < 0) check_reset();
      else check_run();
    end

    $display("gls: LAT %0d, %0d reset cycles, %0d run cycles, %0d valid output cycles, %0d samples, %0d reads",
             LAT, RESET_CYCLES, RUN_CYCLES, valid_cycles, samples_checked, reads_checked);

    // A run that compared fewer samples than it drove is a failure too.
    if (valid_cycles != STREAM_CYCLES - 1 || reads_checked != READS) begin
      $display("gls: expected %0d valid output cycles and %0d reads", STREAM_CYCLES - 1, READS);
      errors++;
    end
    if (errors == 0) begin
      $display("gls: PASS");
      $finish;
    end else begin
      $fatal(1, "gls: FAIL with %0d errors", errors);
    end
  end

endmodule
