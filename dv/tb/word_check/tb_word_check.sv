// Word check unit testbench
`include "ekt_defs.vh"

module tb_word_check #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
);
  `include "ekt_params.vh"
  import word_check_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  word_check_if #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) bus (
      .clk(clk)
  );

  ekt_word_check #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .in_valid(bus.in_valid),
      .in_first(bus.in_first),
      .in_last(bus.in_last),
      .in_comp(bus.in_comp),
      .in_mask(bus.in_mask),
      .in_rp(bus.in_rp),
      .out_valid(bus.out_valid),
      .out_s1(bus.out_s1),
      .out_s3(bus.out_s3),
      .out_s5(bus.out_s5),
      .out_parity(bus.out_parity),
      .out_minmag(bus.out_minmag)
  );

  check_generator generator;
  check_agent #(.MPAR(MPAR), .LLR_WIDTH(LLR_WIDTH)) agent;

  int seed = 1;
  string mode = "random";
  int nwords = 2000;
  longint watchdog_cycles = 100_000;

  // Watchdog
  always @(posedge clk) begin
    if (bus.cycle > watchdog_cycles) $fatal(1, "watchdog: %0d cycles without finishing, seed %0d", bus.cycle, seed);
  end

  function automatic int random_gap();
    case ($urandom_range(19, 0))
      0: return $urandom_range(100, 20);
      1, 2, 3: return $urandom_range(19, 4);
      4, 5, 6, 7, 8, 9: return $urandom_range(3, 1);
      default: return 0;
    endcase
  endfunction

  // Every kind of word at every shortening of every line, and one error at
  // every position, in random order and back to back. Two resets at the end:
  // one right after a band, which loses its result, and one that cuts a band.
  task automatic directed_words();
    check_word word;
    for (int line = 0; line < NLINES; line++) begin
      int repeats = (line == LINE_Z) ? 8 : 1;
      for (int s = 0; s <= generator.max_shortening(line_e'(line)); s++) begin
        for (int kind = 0; kind < KIND_SWEEP; kind++) begin
          repeat (repeats) agent.words.push_back(generator.make(word_kind_e'(kind), line_e'(line), s));
        end
      end
      for (int position = 0; position < line_length(line_e'(line)); position++) begin
        agent.words.push_back(generator.sweep(line_e'(line), position));
      end
    end
    agent.words.shuffle();

    word = generator.random_word();
    word.reset_cycles = 3;
    agent.words.push_back(word);
    word = generator.make(KIND_ONE_ERROR, LINE_T3, 0);
    word.reset_cycles = 1;
    word.abort_at = word.words(MPAR) / 2;
    agent.words.push_back(word);
    repeat (4) agent.words.push_back(generator.random_word());
  endtask

  // Random words with random gaps, idle cycles inside some bands, and the odd
  // reset before a band or in the middle of one
  task automatic random_words();
    for (int i = 0; i < nwords; i++) begin
      check_word word = generator.random_word();
      word.gap = random_gap();
      if ($urandom_range(19, 0) == 0) word.pauses = 1;
      if (i > 0 && $urandom_range(99, 0) == 0) word.reset_cycles = $urandom_range(8, 1);
      if (i > 0 && $urandom_range(99, 0) == 0) begin
        word.reset_cycles = $urandom_range(8, 1);
        word.abort_at = $urandom_range(word.words(MPAR) - 1, 1);
      end
      agent.words.push_back(word);
    end
  endtask

  initial begin
    bit missed;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("words=%d", nwords));
    void'($urandom(seed));
    test_seed = seed;

    generator = new(LLR_WIDTH);
    agent = new(bus);

    if (mode == "directed") directed_words();
    else random_words();
    watchdog_cycles = 100_000 + longint'(agent.words.size()) * (2 * TILES + 120);

    // Reset with noise on the inputs, then the first word in the first cycle after it
    bus.rst_n = 1'b0;
    agent.idle();
    repeat (8) begin
      @(negedge clk);
      agent.idle();
    end
    bus.rst_n = 1'b1;
    agent.run();

    $display("seed %0d, MPAR %0d, Q %0d, %s", seed, MPAR, LLR_WIDTH, agent.summary());

    // Every line must have given both verdicts, and each test its own cases
    for (int line = 0; line < NLINES; line++) begin
      if (agent.codeword_count[line] == 0 || agent.codeword_count[line] == agent.line_count[line])
        $fatal(1, "%s lines gave one verdict only: %s", LINE_NAMES[line], agent.summary());
    end
    missed = 0;
    if (mode == "directed") begin
      for (int line = 0; line < NLINES; line++) begin
        if (!agent.every_shortening(line_e'(line), generator.max_shortening(line_e'(line)))) missed = 1;
        for (int kind = 0; kind < NKINDS; kind++) if (agent.kind_count[line][kind] == 0) missed = 1;
      end
      if (agent.resets < 2 || agent.aborted < 1 || agent.dropped < 1) missed = 1;
    end else if (nwords >= 1000) begin
      if (agent.resets == 0 || agent.aborted == 0 || agent.dropped == 0 || agent.pause_cycles == 0 || agent.back_to_back == 0)
        missed = 1;
    end
    if (missed) $fatal(1, "%s test missed a case: %s", mode, agent.summary());
    $display("TEST PASSED");
    $finish;
  end

endmodule
