// Register block testbench: counter saturation, the profile registers, the 3D profile rules and CONFIG
`include "ekt_defs.vh"

module tb_csr #(
    parameter integer NENG = 4,
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
);
  `include "ekt_params.vh"

  localparam integer NHIST = `EKT_NHALF;
  localparam integer NCOUNT = 6 + NHIST;
  localparam integer SKIP_MAX = (1 << SKIP_INC_W) - 1;
  localparam longint unsigned FULL = 64'hFFFF_FFFF;

  // Counter numbering of this testbench
  localparam integer C_FRAMES = 0;
  localparam integer C_FAILURES = 1;
  localparam integer C_LENERRS = 2;
  localparam integer C_SKIP_ROWS = 3;
  localparam integer C_SKIP_COLS = 4;
  localparam integer C_SKIP_Z = 5;
  localparam integer C_HIST = 6;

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
  logic [SKIP_INC_W*NENG-1:0] skip_row_inc;
  logic [SKIP_INC_W*NENG-1:0] skip_col_inc;
  logic [SKIP_INC_W*NENG-1:0] skip_z_inc;
  logic [`EKT_NPROF*PROFILE_W-1:0] profiles;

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
      .profiles(profiles),
      .engine_en(),
      .frame_event(frame_event),
      .frame_half(frame_half),
      .frame_fail(frame_fail),
      .frame_lenerr(frame_lenerr),
      .skip_row_inc(skip_row_inc),
      .skip_col_inc(skip_col_inc),
      .skip_z_inc(skip_z_inc),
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
      C_SKIP_Z: return "SKIP_Z";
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
      C_SKIP_Z: return `EKT_REG_SKIP_Z;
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
      C_SKIP_Z: dut.skip_z_reg = value;
      default: dut.hist_reg[index-C_HIST] = value;
    endcase
    expected[index] = value;
  endtask

  // Skipped words of one engine in a cycle, nonzero in 70% of the cycles
  function automatic logic [SKIP_INC_W-1:0] skip_draw(bit skips);
    if (!skips || $urandom_range(99, 0) >= 70) return '0;
    return SKIP_INC_W'($urandom_range(SKIP_MAX, 1));
  endfunction

  // One cycle of inputs, driven after the rising edge. Idle cycles carry
  // random status fields, which must not count.
  task automatic drive(bit event_valid, int half, bit skips);
    int rows;
    int cols;
    int lines;
    logic [SKIP_INC_W*NENG-1:0] row_inc;
    logic [SKIP_INC_W*NENG-1:0] col_inc;
    logic [SKIP_INC_W*NENG-1:0] z_inc;
    bit fail;
    bit lenerr;

    @(posedge clk);
    fail   = 1'($urandom_range(1, 0));
    lenerr = 1'($urandom_range(1, 0));
    rows   = 0;
    cols   = 0;
    lines  = 0;
    for (int engine = 0; engine < NENG; engine++) begin
      row_inc[engine*SKIP_INC_W+:SKIP_INC_W] = skip_draw(skips);
      col_inc[engine*SKIP_INC_W+:SKIP_INC_W] = skip_draw(skips);
      z_inc[engine*SKIP_INC_W+:SKIP_INC_W]   = skip_draw(skips);
      rows += row_inc[engine*SKIP_INC_W+:SKIP_INC_W];
      cols += col_inc[engine*SKIP_INC_W+:SKIP_INC_W];
      lines += z_inc[engine*SKIP_INC_W+:SKIP_INC_W];
    end
    frame_event  <= event_valid;
    frame_half   <= event_valid ? `EKT_HALF_W'(half) : `EKT_HALF_W'($urandom);
    frame_fail   <= fail;
    frame_lenerr <= lenerr;
    skip_row_inc <= row_inc;
    skip_col_inc <= col_inc;
    skip_z_inc   <= z_inc;

    if (event_valid) begin
      count(C_FRAMES, 1);
      count(C_FAILURES, fail);
      count(C_LENERRS, lenerr);
      count(C_HIST + half - 1, 1);
    end
    count(C_SKIP_ROWS, rows);
    count(C_SKIP_COLS, cols);
    count(C_SKIP_Z, lines);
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
      C_SKIP_ROWS, C_SKIP_COLS, C_SKIP_Z: return $urandom_range(60 * NENG * 8, 0);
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
    if (jumps_over[C_SKIP_ROWS] == 0 || jumps_over[C_SKIP_COLS] == 0 || jumps_over[C_SKIP_Z] == 0) begin
      $display("no skip increment went past 2^32 - 1 from below (rows %0d, columns %0d, Z-lines %0d)",
               jumps_over[C_SKIP_ROWS], jumps_over[C_SKIP_COLS], jumps_over[C_SKIP_Z]);
      missed++;
    end
    return missed;
  endfunction

  task automatic saturation_test();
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
  endtask

  // Profile registers: the test keeps each profile's staging and active words
  // and rebuilds the profile vector from the active words, so a field that
  // lands on a neighbour's bits in the vector shows up too.
  localparam integer NPROF = `EKT_NPROF;
  localparam integer PROF_REGS = 10;
  localparam integer REG_CTRL = 0;
  localparam integer REG_SHORT = 1;
  localparam integer REG_ALPHA = 2;
  localparam integer REG_BETA = 6;
  localparam integer EXPORT_BIT = 17;
  localparam integer ADAPT_BIT = 18;
  localparam logic [31:0] CTRL_MASK = 32'h3F07_0703;
  localparam logic [31:0] SHORT_MASK = 32'h003F_003F;
  localparam logic [31:0] ALPHA_MASK = 32'h1F1F_1F1F;
  localparam logic [31:0] BETA_MASK = 32'h7F7F_7F7F;

  logic [31:0] staged[NPROF][PROF_REGS];
  logic [31:0] active[NPROF][PROF_REGS];
  bit vector_check = 0;
  int vector_checks = 0;

  // One-bit CTRL field under test and what the test reached with it
  string flag_name = "EXPORT";
  int flag_bit = EXPORT_BIT;
  int flag_rises = 0;
  int flag_falls = 0;
  int flag_staged_only = 0;
  int flag_rejected = 0;

  function automatic logic [11:0] profile_address(int p, int index);
    return 12'(`EKT_REG_PROF_BASE + p * `EKT_REG_PROF_STRIDE + 4 * index);
  endfunction

  function automatic logic [31:0] register_mask(int index);
    if (index == REG_CTRL) return CTRL_MASK;
    if (index == REG_SHORT) return SHORT_MASK;
    if (index < REG_BETA) return ALPHA_MASK;
    return BETA_MASK;
  endfunction

  // A staging copy with the 3D code must keep L at 1 to 5 and both
  // shortenings at 12 or less
  localparam int CUBE_CODE = 3;
  localparam int CUBE_LIMIT_MAX = 5;
  localparam int CUBE_SHORT_MAX = 12;

  function automatic bit cube_fits(logic [31:0] ctrl, logic [31:0] short_word);
    if (ctrl[1:0] != CUBE_CODE) return 1;
    return ctrl[10:8] + 1 <= CUBE_LIMIT_MAX && short_word[5:0] <= CUBE_SHORT_MAX && short_word[21:16] <= CUBE_SHORT_MAX;
  endfunction

  function automatic bit value_allowed(int p, int index, logic [31:0] value);
    case (index)
      REG_CTRL:  return value[29:24] <= VMAX && cube_fits(value, staged[p][REG_SHORT]);
      REG_SHORT: return value[5:0] <= `EKT_SMAX && value[21:16] <= `EKT_SMAX && cube_fits(staged[p][REG_CTRL], value);
      default: begin
        for (int field = 0; field < 4; field++) begin
          if (index < REG_BETA && value[field*8+:5] > `EKT_ALPHA_MAX) return 0;
          if (index >= REG_BETA && value[field*8+:7] > (1 << BETA_W) - 1) return 0;
        end
        return 1;
      end
    endcase
  endfunction

  // Reset words as the interface chapter gives them
  task automatic reset_words();
    int alpha_table[8] = '{0, 4, 6, 8, 10, 12, 13, 14};
    int beta_table [8] = '{3, 5, 7, 9, 11, 13, 14, 15};
    for (int p = 0; p < NPROF; p++) begin
      staged[p][REG_CTRL]  = (3 << 8) | (1 << 16) | (VMAX << 24);
      staged[p][REG_SHORT] = 0;
      for (int i = 0; i < 4; i++) begin
        staged[p][REG_ALPHA+i] = 0;
        staged[p][REG_BETA+i]  = 0;
        for (int field = 0; field < 4; field++) begin
          int h = 4 * i + field;
          staged[p][REG_ALPHA+i] |= ((h < 8) ? alpha_table[h] : 15) << (8 * field);
          staged[p][REG_BETA+i] |= (beta_table[(h<8)?h : 7] << (Q - 4)) << (8 * field);
        end
      end
      active[p] = staged[p];
    end
  endtask

  function automatic logic [PROFILE_W-1:0] expected_vector(int p);
    logic [PROFILE_W-1:0] vector = '0;
    logic [31:0] ctrl = active[p][REG_CTRL];
    logic [31:0] short_word = active[p][REG_SHORT];
    vector[PF_CODE_LSB+:`EKT_CODE_W] = ctrl[1:0];
    vector[PF_LIMIT_LSB+:`EKT_LIMIT_W] = ctrl[10:8];
    vector[PF_ET_BIT] = ctrl[16];
    vector[PF_EXPORT_BIT] = ctrl[EXPORT_BIT];
    vector[PF_ADAPT_BIT] = ctrl[ADAPT_BIT];
    vector[PF_THR_LSB+:THR_W] = ctrl[24+:THR_W];
    vector[PF_SROW_LSB+:`EKT_SHORT_W] = short_word[5:0];
    vector[PF_SCOL_LSB+:`EKT_SHORT_W] = short_word[21:16];
    for (int h = 0; h < `EKT_NHALF; h++) begin
      logic [31:0] alpha_word = active[p][REG_ALPHA+h/4];
      logic [31:0] beta_word = active[p][REG_BETA+h/4];
      vector[PF_ALPHA_LSB+h*`EKT_ALPHA_W+:`EKT_ALPHA_W] = alpha_word[(h%4)*8+:`EKT_ALPHA_W];
      vector[PF_BETA_LSB+h*BETA_W+:BETA_W] = beta_word[(h%4)*8+:BETA_W];
    end
    return vector;
  endfunction

  // Active vectors in every cycle
  always @(negedge clk) begin
    if (vector_check) begin
      for (int p = 0; p < NPROF; p++) begin
        logic [PROFILE_W-1:0] expected_profile;
        logic [PROFILE_W-1:0] got_profile;
        expected_profile = expected_vector(p);
        got_profile = profiles[p*PROFILE_W+:PROFILE_W];
        if (got_profile !== expected_profile) begin
          $display("profile %0d vector: got %h", p, got_profile);
          $display("profile %0d vector: expected %h", p, expected_profile);
          $display("profile %0d: EXPORT at bit %0d got %b, expected %b", p, PF_EXPORT_BIT, got_profile[PF_EXPORT_BIT],
                   expected_profile[PF_EXPORT_BIT]);
          $display("profile %0d: ADAPT at bit %0d got %b, expected %b", p, PF_ADAPT_BIT, got_profile[PF_ADAPT_BIT],
                   expected_profile[PF_ADAPT_BIT]);
          $fatal(1, "seed %0d, cycle %0d: active profile %0d differs", seed, cycle, p);
        end
      end
      vector_checks++;
    end
  end

  task automatic read_profile(int p, int index);
    logic [31:0] value;
    logic error;
    apb(0, profile_address(p, index), $urandom, value, error);
    reads++;
    if (error) $fatal(1, "seed %0d: read of profile %0d register %0d ended with PSLVERR", seed, p, index);
    if (value !== staged[p][index]) begin
      $display("profile %0d register %0d read 0x%08x, expected 0x%08x", p, index, value, staged[p][index]);
      if (index == REG_CTRL)
        $display("%s read %b, expected %b", flag_name, value[flag_bit], staged[p][index][flag_bit]);
      $fatal(1, "seed %0d, cycle %0d: profile register mismatch", seed, cycle);
    end
  endtask

  // The reference is updated in the cycle after the access phase, the first
  // cycle in which the write is seen.
  task automatic write_profile(int p, int index, logic [31:0] value);
    bit allowed = value_allowed(p, index, value);
    cube_case(p, index, value, allowed);
    write(profile_address(p, index), value, !allowed, $sformatf("write of profile %0d register %0d", p, index));
    if (index == REG_CTRL && value[flag_bit] != staged[p][index][flag_bit] && !allowed) flag_rejected++;
    if (allowed) staged[p][index] = value & register_mask(index);
    if (index == REG_CTRL && staged[p][index][flag_bit] != active[p][index][flag_bit]) flag_staged_only++;
  endtask

  task automatic commit(logic [7:0] selected);
    write(`EKT_REG_COMMIT, {24'($urandom), selected}, 0, "COMMIT");
    for (int p = 0; p < NPROF; p++) begin
      if (!selected[p]) continue;
      if (!active[p][REG_CTRL][flag_bit] && staged[p][REG_CTRL][flag_bit]) flag_rises++;
      if (active[p][REG_CTRL][flag_bit] && !staged[p][REG_CTRL][flag_bit]) flag_falls++;
      active[p] = staged[p];
    end
  endtask

  task automatic read_all_profiles();
    for (int p = 0; p < NPROF; p++) for (int index = 0; index < PROF_REGS; index++) read_profile(p, index);
  endtask

  // A legal word with random bits outside the fields, or now and then one
  // field out of range
  function automatic logic [31:0] random_word(int index);
    logic [31:0] value = $urandom;
    case (index)
      REG_CTRL: begin
        value[1:0]   = 2'($urandom_range(3, 0));
        value[29:24] = 6'($urandom_range(VMAX, 0));
      end
      REG_SHORT: begin
        int largest = $urandom_range(1, 0) ? CUBE_SHORT_MAX + 1 : `EKT_SMAX;
        value[5:0]   = 6'($urandom_range(largest, 0));
        value[21:16] = 6'($urandom_range(largest, 0));
      end
      default: begin
        for (int field = 0; field < 4; field++) begin
          if (index < REG_BETA) value[field*8+:5] = 5'($urandom_range(`EKT_ALPHA_MAX, 0));
          else value[field*8+:7] = 7'($urandom_range((1 << BETA_W) - 1, 0));
        end
      end
    endcase
    // At Q = 6 every THR and beta value is legal
    if ($urandom_range(9, 0) == 0) begin
      if (index == REG_CTRL && VMAX < 63 && $urandom_range(1, 0)) value[29:24] = 6'($urandom_range(63, VMAX + 1));
      else if (index == REG_CTRL) begin
        value[1:0]  = 2'(CUBE_CODE);
        value[10:8] = 3'($urandom_range(7, CUBE_LIMIT_MAX));
      end
      else if (index == REG_SHORT) value[5:0] = 6'($urandom_range(63, `EKT_SMAX + 1));
      else if (index < REG_BETA) value[8+:5] = 5'($urandom_range(31, `EKT_ALPHA_MAX + 1));
      else if (BETA_W < 7) value[16+:7] = 7'($urandom_range(127, 1 << BETA_W));
    end
    return value;
  endfunction

  task automatic reset_pulse();
    vector_check = 0;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    reset_words();
    @(negedge clk);
    vector_check = 1;
  endtask

  // EXPORT and ADAPT go through the same steps, each with the other left
  // to the random writes
  task automatic flag_test(string name, int bit_index);
    logic [31:0] ctrl;
    logic [31:0] flag = 32'(1) << bit_index;
    flag_name = name;
    flag_bit  = bit_index;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    reset_words();
    @(negedge clk);
    vector_check = 1;

    // Reset value, the flag clear everywhere
    read_all_profiles();

    // The flag alone, then beside each neighbour, staged but not active
    for (int p = 0; p < NPROF; p++) begin
      write_profile(p, REG_CTRL, flag);
      read_profile(p, REG_CTRL);
      write_profile(p, REG_CTRL, (flag << 1) | (flag >> 1));
      read_profile(p, REG_CTRL);
      write_profile(p, REG_CTRL, 32'(2) | (32'(7) << 8) | (32'(3) << 16) | (32'(VMAX) << 24));
      read_profile(p, REG_CTRL);
      write_profile(p, REG_CTRL, 32'hFFFF_FFFF & ~(32'h3F << 24) & ~32'h3);
      read_profile(p, REG_CTRL);
      quiet(2);
    end

    // Commit half of them, then the rest
    commit(8'h55);
    read_all_profiles();
    commit(8'hAA);
    quiet(2);

    // The flag cleared with every other field kept
    for (int p = 0; p < NPROF; p++) begin
      ctrl = staged[p][REG_CTRL] & ~flag;
      write_profile(p, REG_CTRL, ctrl);
      read_profile(p, REG_CTRL);
    end
    commit(8'hFF);
    quiet(2);

    // A rejected write must not set the flag
    for (int p = 0; p < NPROF; p++) begin
      write_profile(p, REG_CTRL, staged[p][REG_CTRL] | flag | 32'h3 | (32'h7 << 8));
      read_profile(p, REG_CTRL);
    end
    commit(8'hFF);

    // Random staging writes, reads and commits
    for (int round = 0; round < rounds * 60; round++) begin
      int p = $urandom_range(NPROF - 1, 0);
      int index = ($urandom_range(1, 0) == 0) ? REG_CTRL : $urandom_range(PROF_REGS - 1, 0);
      int choice = $urandom_range(9, 0);
      if (choice < 2) commit(8'($urandom));
      else if (choice < 4) read_profile(p, index);
      else write_profile(p, index, random_word(index));
      if ($urandom_range(3, 0) == 0) quiet($urandom_range(3, 1));
    end
    read_all_profiles();

    // Reset with the flag set in staging and active copies
    for (int p = 0; p < NPROF; p++) write_profile(p, REG_CTRL, staged[p][REG_CTRL] | flag);
    commit(8'hFF);
    for (int p = 0; p < NPROF; p += 2) write_profile(p, REG_CTRL, staged[p][REG_CTRL] & ~flag);
    quiet(2);
    reset_pulse();
    read_all_profiles();

    $display("%s: %0d commits that set it, %0d that cleared it, %0d writes staged without commit, %0d rejected",
             flag_name, flag_rises, flag_falls, flag_staged_only, flag_rejected);
    if (flag_rises == 0 || flag_falls == 0 || flag_staged_only == 0 || flag_rejected == 0)
      $fatal(1, "seed %0d: a %s case was not reached", seed, flag_name);
    $display("seed %0d, %s at NENG=%0d LLR_WIDTH=%0d: %0d reads, profile vectors checked in %0d cycles", seed,
             test_name, NENG, LLR_WIDTH, reads, vector_checks);
  endtask

  // 3D rule cases that a write reached, counted only where THR is legal so
  // that a rejection has one cause
  int cube_cases[string];

  function automatic void cube_case(int p, int index, logic [31:0] value, bit allowed);
    logic [31:0] ctrl = staged[p][REG_CTRL];
    logic [31:0] short_word = staged[p][REG_SHORT];
    if (index == REG_CTRL && value[1:0] == CUBE_CODE && value[29:24] <= VMAX) begin
      if (allowed) cube_cases["CTRL with code 3 accepted"]++;
      if (value[10:8] + 1 > CUBE_LIMIT_MAX) cube_cases["CTRL with code 3 and L over 5 rejected"]++;
      else if (short_word[21:16] > CUBE_SHORT_MAX) cube_cases["CTRL with code 3 over a staged s_x over 12 rejected"]++;
      else if (short_word[5:0] > CUBE_SHORT_MAX) cube_cases["CTRL with code 3 over a staged s_y over 12 rejected"]++;
    end
    if (index == REG_SHORT && value[5:0] <= `EKT_SMAX && value[21:16] <= `EKT_SMAX) begin
      if (ctrl[1:0] == CUBE_CODE) begin
        if (allowed) cube_cases["SHORT over a staged code 3 accepted"]++;
        else if (value[21:16] > CUBE_SHORT_MAX) cube_cases["SHORT with s_x over 12 over a staged code 3 rejected"]++;
        else cube_cases["SHORT with s_y over 12 over a staged code 3 rejected"]++;
      end else if (value[5:0] > CUBE_SHORT_MAX || value[21:16] > CUBE_SHORT_MAX) begin
        cube_cases["SHORT over 12 over a staged square code accepted"]++;
      end
    end
  endfunction

  // A write whose outcome the test states, checked against the rule as well
  task automatic expect_write(int p, int index, logic [31:0] value, bit accepted, string what);
    if (value_allowed(p, index, value) != accepted)
      $fatal(1, "seed %0d: %s: the rule gives %0d, the case expects %0d", seed, what, !accepted, accepted);
    write_profile(p, index, value);
    read_profile(p, REG_CTRL);
    read_profile(p, REG_SHORT);
  endtask

  function automatic logic [31:0] ctrl_word(int code, int limit, bit early_term = 1);
    return 32'(code) | (32'(limit - 1) << 8) | (32'(early_term) << 16) | (32'(VMAX) << 24);
  endfunction

  function automatic logic [31:0] short_word(int s_y, int s_x);
    return 32'(s_y) | (32'(s_x) << 16);
  endfunction

  // A profile write at a reset. Mode 0 has its setup phase in the last reset
  // cycle, mode 1 in the first cycle after the reset, and in mode 2 the
  // master holds the access phase through the reset. Either way the access
  // phase completes in the first cycle in which PREADY is high.
  task automatic reset_write(int mode, int p, int index, logic [31:0] value, bit accepted, string what);
    logic [11:0] address = profile_address(p, index);
    bit allowed;
    vector_check = 0;
    @(posedge clk);
    if (mode == 2) begin
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= 1'b1;
      paddr   <= address;
      pwdata  <= value;
      pstrb   <= 4'hF;
      @(posedge clk);
      penable <= 1'b1;
    end
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (mode == 0) begin
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= 1'b1;
      paddr   <= address;
      pwdata  <= value;
      pstrb   <= 4'hF;
    end
    @(negedge clk);
    if (pready) $fatal(1, "seed %0d: PREADY high in reset", seed);
    @(posedge clk);
    rst_n <= 1'b1;
    reset_words();
    allowed = value_allowed(p, index, value);
    if (allowed != accepted)
      $fatal(1, "seed %0d: %s: the rule gives %0d, the case expects %0d", seed, what, !allowed, accepted);
    cube_case(p, index, value, allowed);
    if (mode == 0 || mode == 2) begin
      penable <= 1'b1;
    end else begin
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= 1'b1;
      paddr   <= address;
      pwdata  <= value;
      pstrb   <= 4'hF;
      @(negedge clk);
      vector_check = 1;
      @(posedge clk);
      penable <= 1'b1;
    end
    @(negedge clk);
    vector_check = 1;
    if (!pready) $fatal(1, "seed %0d: PREADY low in an access phase", seed);
    if (pslverr != !accepted)
      $fatal(1, "seed %0d: %s ended with PSLVERR %0d, expected %0d", seed, what, pslverr, !accepted);
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    if (allowed) staged[p][index] = value & register_mask(index);
    read_profile(p, REG_CTRL);
    read_profile(p, REG_SHORT);
  endtask

  task automatic cube_test();
    int p;
    int z_total = 0;
    logic [31:0] value;
    logic error;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    reset_words();
    @(negedge clk);
    vector_check = 1;
    read_all_profiles();

    // Code 3 over the reset shortening, at the ends of its limit range
    expect_write(0, REG_CTRL, ctrl_word(CUBE_CODE, CUBE_LIMIT_MAX), 1, "code 3 at L = 5");
    expect_write(1, REG_CTRL, ctrl_word(CUBE_CODE, 1, 0), 1, "code 3 at L = 1");
    for (int limit = CUBE_LIMIT_MAX + 1; limit <= 8; limit++)
      expect_write(2, REG_CTRL, ctrl_word(CUBE_CODE, limit), 0, $sformatf("code 3 at L = %0d", limit));
    expect_write(2, REG_CTRL, ctrl_word(2, 8), 1, "square code at L = 8");
    commit(8'h07);

    // Square to 3D from s = 40: CTRL first is refused, SHORT first works
    p = 3;
    expect_write(p, REG_SHORT, short_word(40, 40), 1, "s = 40 under a square code");
    expect_write(p, REG_CTRL, ctrl_word(CUBE_CODE, 4), 0, "code 3 over a staged s = 40");
    expect_write(p, REG_SHORT, short_word(12, 12), 1, "s = 12 under a square code");
    expect_write(p, REG_CTRL, ctrl_word(CUBE_CODE, 4), 1, "code 3 over a staged s = 12");
    commit(8'h08);

    // Each field alone one above 12, either order
    p = 4;
    expect_write(p, REG_SHORT, short_word(0, 13), 1, "s_x = 13 under a square code");
    expect_write(p, REG_CTRL, ctrl_word(CUBE_CODE, 2), 0, "code 3 over a staged s_x = 13");
    expect_write(p, REG_SHORT, short_word(13, 0), 1, "s_y = 13 under a square code");
    expect_write(p, REG_CTRL, ctrl_word(CUBE_CODE, 2), 0, "code 3 over a staged s_y = 13");
    expect_write(p, REG_SHORT, short_word(12, 0), 1, "s_y = 12 under a square code");
    expect_write(p, REG_CTRL, ctrl_word(CUBE_CODE, 2), 1, "code 3 over a staged s_y = 12");
    expect_write(p, REG_SHORT, short_word(0, 13), 0, "s_x = 13 under a staged code 3");
    expect_write(p, REG_SHORT, short_word(13, 0), 0, "s_y = 13 under a staged code 3");
    expect_write(p, REG_SHORT, short_word(40, 40), 0, "s = 40 under a staged code 3");
    expect_write(p, REG_SHORT, short_word(49, 0), 0, "s_y = 49 under a staged code 3");
    expect_write(p, REG_SHORT, short_word(0, 49), 0, "s_x = 49 under a staged code 3");
    expect_write(p, REG_SHORT, short_word(5, 12), 1, "s_y = 5 and s_x = 12 under a staged code 3");
    expect_write(p, REG_SHORT, short_word(0, 0), 1, "s = 0 under a staged code 3");
    commit(8'h10);

    // 3D back to square: CTRL first, then the long shortening
    expect_write(p, REG_CTRL, ctrl_word(1, 8), 1, "square code over a staged s = 0");
    expect_write(p, REG_SHORT, short_word(48, 48), 1, "s = 48 under a staged square code");
    expect_write(p, REG_SHORT, short_word(49, 48), 0, "s_y = 49 under a staged square code");

    // The checks read the staging copy, never the active one
    p = 5;
    expect_write(p, REG_CTRL, ctrl_word(CUBE_CODE, 3), 1, "code 3 to commit");
    commit(8'h20);
    expect_write(p, REG_CTRL, ctrl_word(0, 3), 1, "square code staged over an active code 3");
    expect_write(p, REG_SHORT, short_word(30, 20), 1, "s = 30 and 20 under a staged square code, active 3D");
    expect_write(p, REG_CTRL, ctrl_word(CUBE_CODE, 3), 0, "code 3 over a staged s = 30, active 3D");
    commit(8'h20);
    expect_write(p, REG_SHORT, short_word(2, 3), 1, "s = 2 and 3 under a staged square code");
    expect_write(p, REG_CTRL, ctrl_word(CUBE_CODE, 5), 1, "code 3 staged over an active square code");
    expect_write(p, REG_SHORT, short_word(30, 20), 0, "s = 30 and 20 under a staged code 3, active square");

    // Another profile's code does not matter
    expect_write(6, REG_SHORT, short_word(40, 40), 1, "s = 40 beside a profile with code 3");
    commit(8'hFF);
    quiet(2);

    // Writes at a reset, with a pre-reset staging value that the reset
    // replaces before the check reads it
    for (int mode = 0; mode < 3; mode++) begin
      p = 7 - mode;
      expect_write(p, REG_CTRL, ctrl_word(0, 4), 1, "square code before a reset");
      expect_write(p, REG_SHORT, short_word(40, 40), 1, "s = 40 before a reset");
      commit(8'(1 << p));
      reset_write(mode, p, REG_CTRL, ctrl_word(CUBE_CODE, CUBE_LIMIT_MAX), 1,
                  $sformatf("code 3 at L = 5 at a reset in mode %0d", mode));
      expect_write(p, REG_SHORT, short_word(40, 0), 0, "s_y = 40 under a code 3 written at the reset");
      expect_write(p, REG_SHORT, short_word(12, 11), 1, "s = 12 and 11 under a code 3 written at the reset");
      commit(8'(1 << p));
      reset_write(mode, p, REG_CTRL, ctrl_word(CUBE_CODE, CUBE_LIMIT_MAX + 1), 0,
                  $sformatf("code 3 at L = 6 at a reset in mode %0d", mode));
      expect_write(p, REG_CTRL, ctrl_word(CUBE_CODE, 1), 1, "code 3 before a reset");
      reset_write(mode, p, REG_SHORT, short_word(40, 40), 1, $sformatf("s = 40 at a reset in mode %0d", mode));
      reset_write(mode, p, REG_SHORT, short_word(0, 49), 0, $sformatf("s_x = 49 at a reset in mode %0d", mode));
    end

    // Random staging writes, reads and commits
    for (int round = 0; round < rounds * 80; round++) begin
      int index = ($urandom_range(1, 0) == 0) ? $urandom_range(REG_SHORT, REG_CTRL) : $urandom_range(PROF_REGS - 1, 0);
      int choice = $urandom_range(9, 0);
      p = $urandom_range(NPROF - 1, 0);
      if (choice < 2) commit(8'($urandom));
      else if (choice < 4) read_profile(p, index);
      else write_profile(p, index, random_word(index));
      if ($urandom_range(3, 0) == 0) quiet($urandom_range(3, 1));
    end
    read_all_profiles();

    // Z-line skips alone, every engine at once, and a clear
    for (int index = 0; index < NCOUNT; index++) expected[index] = 0;
    write(`EKT_REG_COUNT_CLEAR, 32'h1, 0, "COUNT_CLEAR write of 1");
    for (int n = 0; n < 40; n++) begin
      logic [4*NENG-1:0] z_inc;
      int lines = 0;
      for (int engine = 0; engine < NENG; engine++) begin
        z_inc[engine*4+:4] = (n < 8) ? 4'd15 : 4'($urandom_range(SKIP_MAX, 0));
        lines += z_inc[engine*4+:4];
      end
      @(posedge clk);
      skip_z_inc   <= z_inc;
      skip_row_inc <= '0;
      skip_col_inc <= '0;
      frame_event  <= 1'b0;
      count(C_SKIP_Z, lines);
      z_total += lines;
    end
    check_all();
    write(`EKT_REG_SKIP_Z, 32'hFFFF_FFFF, 1, "write to SKIP_Z");
    check_counter(C_SKIP_Z);
    write(`EKT_REG_COUNT_CLEAR, 32'h1, 0, "COUNT_CLEAR write of 1");
    expected[C_SKIP_Z] = 0;
    check_counter(C_SKIP_Z);
    apb(0, `EKT_REG_SKIP_Z + 12'h004, $urandom, value, error);
    if (!error) $fatal(1, "seed %0d: read of 0x038 ended without PSLVERR", seed);

    foreach (cube_cases[name]) $display("%s: %0d", name, cube_cases[name]);
    if (cube_cases.num() != 8) $fatal(1, "seed %0d: %0d of the 8 cases of the 3D rules reached", seed, cube_cases.num());
    $display("seed %0d, %s at NENG=%0d LLR_WIDTH=%0d: %0d reads, %0d Z-line skips, profile vectors checked in %0d cycles",
             seed, test_name, NENG, LLR_WIDTH, reads, z_total, vector_checks);
  endtask

  // CONFIG as the interface chapter lays it out: NENG in bits 3:0, LLR_WIDTH
  // in bits 11:8, and MPAR as {CONFIG[12], CONFIG[7:4]}. It reads the same
  // after a refused write, after a reset and in the first cycle after one.
  task automatic check_config(string when);
    logic [31:0] value;
    logic error;
    int mpar_read;
    apb(0, `EKT_REG_CONFIG, $urandom, value, error);
    mpar_read = (int'(value[12]) << 4) | int'(value[7:4]);
    if (error) $fatal(1, "seed %0d: CONFIG read %s ended with PSLVERR", seed, when);
    if (int'(value[3:0]) != NENG || mpar_read != MPAR || int'(value[11:8]) != LLR_WIDTH
        || value[31:13] != '0) begin
      $display("CONFIG %s read 0x%08x: NENG %0d, MPAR %0d, LLR_WIDTH %0d, expected %0d, %0d, %0d", when, value,
               value[3:0], mpar_read, value[11:8], NENG, MPAR, LLR_WIDTH);
      $fatal(1, "seed %0d: CONFIG mismatch", seed);
    end
  endtask

  task automatic config_test();
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    check_config("after reset");
    write(`EKT_REG_CONFIG, $urandom, 1, "CONFIG write");
    check_config("after a refused write");
    write(`EKT_REG_CONFIG, 32'h0000_1000, 1, "CONFIG write of bit 12");
    check_config("after a refused write of bit 12");

    // A reset that ends between the read's setup and access phases
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    fork
      begin
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
      end
      check_config("across the end of a reset");
    join
    check_config("after a second reset");
    $display("seed %0d, csr_config at NENG=%0d MPAR=%0d LLR_WIDTH=%0d: five reads of CONFIG", seed, NENG, MPAR,
             LLR_WIDTH);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("rounds=%d", rounds));
    void'($urandom(seed));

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
    skip_z_inc   = '0;

    case (test_name)
      "csr_saturation": saturation_test();
      "csr_export": flag_test("EXPORT", EXPORT_BIT);
      "csr_adapt": flag_test("ADAPT", ADAPT_BIT);
      "csr_cube": cube_test();
      "csr_config": config_test();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
