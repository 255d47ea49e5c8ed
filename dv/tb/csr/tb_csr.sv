// Register block testbench: counter and histogram saturation
`include "ekt_defs.vh"

module tb_csr #(
    parameter integer NENG = 4,
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
);
  `include "ekt_params.vh"

  localparam integer NHIST = `EKT_NHALF;
  localparam integer NCOUNT = 5 + NHIST;
  localparam integer SKIP_MAX = 15;
  localparam longint unsigned FULL = 64'hFFFF_FFFF;

  // Counter numbering of this testbench
  localparam integer C_FRAMES = 0;
  localparam integer C_FAILURES = 1;
  localparam integer C_LENERRS = 2;
  localparam integer C_SKIP_ROWS = 3;
  localparam integer C_SKIP_COLS = 4;
  localparam integer C_HIST = 5;

  logic clk;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [`EKT_APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic frame_event;
  logic [`EKT_HALF_W-1:0] frame_half;
  logic frame_fail;
  logic frame_lenerr;
  logic [4*NENG-1:0] skip_row_inc;
  logic [4*NENG-1:0] skip_col_inc;

  ekt_csr #(
      .NENG(NENG),
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pready(pready),
      .s_apb_prdata(prdata),
      .s_apb_pslverr(pslverr),
      .profiles(),
      .engine_en(),
      .frame_event(frame_event),
      .frame_half(frame_half),
      .frame_fail(frame_fail),
      .frame_lenerr(frame_lenerr),
      .skip_row_inc(skip_row_inc),
      .skip_col_inc(skip_col_inc),
      .engine_busy({NENG{1'b0}}),
      .ingress_busy(1'b0),
      .egress_busy(1'b0),
      .irq()
  );

  int seed = 1;
  string test_name = "csr_saturation";
  int rounds = 6;
  longint cycle = 0;
  longint watchdog_cycles = 200_000;

  // Reference counts and what the test has reached
  longint unsigned expected[NCOUNT];
  int at_full_attempts[NCOUNT];
  int reached_full[NCOUNT];
  int jumps_over[NCOUNT];
  int full_reads[NCOUNT];
  int reads = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) $fatal(1, "watchdog: %0d cycles without finishing, seed %0d", cycle, seed);
  end

  function automatic string counter_name(int index);
    case (index)
      C_FRAMES: return "FRAMES";
      C_FAILURES: return "FAILURES";
      C_LENERRS: return "LENERRS";
      C_SKIP_ROWS: return "SKIP_ROWS";
      C_SKIP_COLS: return "SKIP_COLS";
      default: return $sformatf("HIST[%0d]", index - C_HIST);
    endcase
  endfunction

  function automatic logic [11:0] counter_address(int index);
    case (index)
      C_FRAMES: return `EKT_REG_FRAMES;
      C_FAILURES: return `EKT_REG_FAILURES;
      C_LENERRS: return `EKT_REG_LENERRS;
      C_SKIP_ROWS: return `EKT_REG_SKIP_ROWS;
      C_SKIP_COLS: return `EKT_REG_SKIP_COLS;
      default: return `EKT_REG_HIST_BASE + 12'(4 * (index - C_HIST));
    endcase
  endfunction

  function automatic void count(int index, int increment);
    if (increment == 0) return;
    if (expected[index] == FULL) at_full_attempts[index]++;
    else if (expected[index] + increment >= FULL) reached_full[index]++;
    if (expected[index] != FULL && expected[index] + increment > FULL) jumps_over[index]++;
    expected[index] = (expected[index] + increment > FULL) ? FULL : expected[index] + increment;
  endfunction

  // Counting to 2^32 - 1 through the ports would take 2^32 frames, so we load
  // each counter register by hierarchical reference instead. It is done at
  // the falling edge after two cycles without events, when no skip count is
  // in flight, and the next rising edge counts from the loaded value.
  task automatic deposit(int index, logic [31:0] value);
    case (index)
      C_FRAMES: dut.frames_reg = value;
      C_FAILURES: dut.failures_reg = value;
      C_LENERRS: dut.lenerrs_reg = value;
      C_SKIP_ROWS: dut.skip_rows_reg = value;
      C_SKIP_COLS: dut.skip_cols_reg = value;
      default: dut.hist_reg[index-C_HIST] = value;
    endcase
    expected[index] = value;
  endtask

  // One cycle of inputs, driven after the rising edge. Idle cycles carry
  // random status fields, which must not count.
  task automatic drive(bit event_valid, int half, bit skips);
    int rows;
    int cols;
    logic [4*NENG-1:0] row_inc;
    logic [4*NENG-1:0] col_inc;
    bit fail;
    bit lenerr;

    @(posedge clk);
    fail   = 1'($urandom_range(1, 0));
    lenerr = 1'($urandom_range(1, 0));
    rows   = 0;
    cols   = 0;
    for (int engine = 0; engine < NENG; engine++) begin
      row_inc[engine*4+:4] = (skips && $urandom_range(99, 0) < 70) ? 4'($urandom_range(SKIP_MAX, 1)) : 4'd0;
      col_inc[engine*4+:4] = (skips && $urandom_range(99, 0) < 70) ? 4'($urandom_range(SKIP_MAX, 1)) : 4'd0;
      rows += row_inc[engine*4+:4];
      cols += col_inc[engine*4+:4];
    end
    frame_event  <= event_valid;
    frame_half   <= event_valid ? `EKT_HALF_W'(half) : `EKT_HALF_W'($urandom);
    frame_fail   <= fail;
    frame_lenerr <= lenerr;
    skip_row_inc <= row_inc;
    skip_col_inc <= col_inc;

    if (event_valid) begin
      count(C_FRAMES, 1);
      count(C_FAILURES, fail);
      count(C_LENERRS, lenerr);
      count(C_HIST + half - 1, 1);
    end
    count(C_SKIP_ROWS, rows);
    count(C_SKIP_COLS, cols);
  endtask

  task automatic quiet(int cycles);
    repeat (cycles) drive(0, 0, 0);
  endtask

  task automatic apb(bit write, logic [11:0] address, logic [31:0] data, output logic [31:0] read_data,
                     output logic error);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= write ? 4'hF : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    if (!pready) $fatal(1, "seed %0d: PREADY low in an access phase", seed);
    read_data = prdata;
    error = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'($urandom);
    paddr   <= 12'($urandom);
    pwdata  <= $urandom;
  endtask

  task automatic check_counter(int index);
    logic [31:0] value;
    logic error;
    apb(0, counter_address(index), $urandom, value, error);
    reads++;
    if (error) $fatal(1, "seed %0d: read of %s ended with PSLVERR", seed, counter_name(index));
    if (64'(value) !== expected[index]) begin
      $display("%s read 0x%08x, expected 0x%08x", counter_name(index), value, expected[index]);
      $fatal(1, "seed %0d, cycle %0d: counter mismatch", seed, cycle);
    end
    if (value == 32'hFFFF_FFFF && (at_full_attempts[index] != 0 || reached_full[index] != 0)) full_reads[index]++;
  endtask

  // Skip counts take two cycles to reach their counters
  task automatic check_all();
    quiet(3);
    for (int index = 0; index < NCOUNT; index++) check_counter(index);
  endtask

  task automatic write(logic [11:0] address, logic [31:0] data, bit error_expected, string what);
    logic [31:0] unused;
    logic error;
    apb(1, address, data, unused, error);
    if (error != error_expected)
      $fatal(1, "seed %0d: %s ended with PSLVERR %0d, expected %0d", seed, what, error, error_expected);
  endtask

  // Every histogram bin once in random order, with idle cycles between
  task automatic frame_pass();
    int order[NHIST];
    for (int bin = 0; bin < NHIST; bin++) order[bin] = bin;
    order.shuffle();
    foreach (order[n]) begin
      drive(1, order[n] + 1, 1);
      repeat ($urandom_range(2, 0)) drive(0, 0, 1);
    end
  endtask

  // Offsets below 2^32 - 1 that each pass can cross: a few frames for the
  // histogram bins, more for the frame counters, and a few passes of skips
  function automatic longint unsigned start_offset(int index, bit full);
    if (full) return 0;
    case (index)
      C_FRAMES, C_FAILURES, C_LENERRS: return $urandom_range(40, 0);
      C_SKIP_ROWS, C_SKIP_COLS: return $urandom_range(60 * NENG * 8, 0);
      default: return $urandom_range(3, 0);
    endcase
  endfunction

  function automatic int missed_covers();
    int missed = 0;
    for (int index = 0; index < NCOUNT; index++) begin
      if (at_full_attempts[index] == 0 || reached_full[index] == 0 || full_reads[index] == 0) begin
        $display("%s: %0d increments at 2^32 - 1, %0d that reached it, %0d reads of it", counter_name(index),
                 at_full_attempts[index], reached_full[index], full_reads[index]);
        missed++;
      end
    end
    if (jumps_over[C_SKIP_ROWS] == 0 || jumps_over[C_SKIP_COLS] == 0) begin
      $display("no skip increment went past 2^32 - 1 from below (rows %0d, columns %0d)", jumps_over[C_SKIP_ROWS],
               jumps_over[C_SKIP_COLS]);
      missed++;
    end
    return missed;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("rounds=%d", rounds));
    void'($urandom(seed));
    if (test_name != "csr_saturation") $fatal(1, "unknown test %s", test_name);

    rst_n        = 1'b0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    frame_event  = 1'b0;
    frame_half   = '0;
    frame_fail   = 1'b0;
    frame_lenerr = 1'b0;
    skip_row_inc = '0;
    skip_col_inc = '0;
    for (int index = 0; index < NCOUNT; index++) expected[index] = 0;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    check_all();

    for (int round = 0; round < rounds; round++) begin
      // Start near the top, every counter already full in the first round
      quiet(2);
      @(negedge clk);
      for (int index = 0; index < NCOUNT; index++) deposit(index, 32'(FULL - start_offset(index, round == 0)));
      check_all();

      for (int pass = 0; pass < 6; pass++) begin
        frame_pass();
        check_all();
      end

      // A refused write and a COUNT_CLEAR with bit 0 low change nothing
      write(counter_address($urandom_range(NCOUNT - 1, 0)), 0, 1, "write to a counter");
      write(`EKT_REG_COUNT_CLEAR, 32'hFFFF_FFFE, 0, "COUNT_CLEAR write of 0xFFFFFFFE");
      check_all();

      write(`EKT_REG_COUNT_CLEAR, 32'h0000_0001, 0, "COUNT_CLEAR write of 1");
      for (int index = 0; index < NCOUNT; index++) expected[index] = 0;
      check_all();

      // Counting resumes from zero
      frame_pass();
      check_all();
    end

    for (int index = 0; index < NCOUNT; index++) begin
      $display("%s: %0d increments at 2^32 - 1, %0d reads of it", counter_name(index), at_full_attempts[index],
               full_reads[index]);
    end
    if (missed_covers() != 0) $fatal(1, "seed %0d: saturation not reached on every counter", seed);
    $display("seed %0d, %s at NENG=%0d: %0d rounds, %0d reads, every counter and bin held at 2^32 - 1", seed,
             test_name, NENG, rounds, reads);
    $display("TEST PASSED");
    $finish;
  end

endmodule
