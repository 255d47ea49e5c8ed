// Algebraic unit testbench
`include "ekt_defs.vh"

module tb_algebraic #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
);
  `include "ekt_params.vh"
  import bch_reference_pkg::*;
  import alg_tb_pkg::*;
  import alg_line_cases_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  alg_if bus (.clk(clk));

  wire [PPC-1:0] cand_ok;
  wire [PPC*2-1:0] cand_nerr;
  wire [PPC*21-1:0] cand_err;

  assign bus.cand_ok   = 2'(cand_ok);
  assign bus.cand_nerr = 4'(cand_nerr);
  assign bus.cand_err  = 42'(cand_err);

  ekt_algebraic #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .start(bus.start),
      .comp(bus.comp),
      .shortening(bus.shortening),
      .syn_s1(bus.syn_s1),
      .syn_s3(bus.syn_s3),
      .syn_s5(bus.syn_s5),
      .least_pos(bus.least_pos),
      .cand_valid(bus.cand_valid),
      .cand_pattern(bus.cand_pattern),
      .cand_ok(cand_ok),
      .cand_nerr(cand_nerr),
      .cand_err(cand_err)
  );

  alg_generator generator;
  alg_scoreboard scoreboard;
  alg_driver driver;

  int seed = 1;
  string mode = "random";
  int ncases = 20000;
  longint watchdog_cycles = 100_000;

  // Watchdog
  always @(posedge clk) begin
    if (bus.cycle > watchdog_cycles) $fatal(1, "watchdog: %0d cycles without finishing, seed %0d", bus.cycle, seed);
  end

  initial begin
    alg_case directed[$];

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("cases=%d", ncases));
    void'($urandom(seed));
    watchdog_cycles = 100_000 + 64 * longint'(ncases);

    // Model syndromes against our own field arithmetic
    for (int position = 0; position < 127; position++) begin
      for (int power = 1; power <= 5; power += 2) begin
        int model;
        model = ekt_dpi_pos_syndrome(position, power);
        if (model != gf_math::syndrome(position, power))
          $fatal(1, "ekt_dpi_pos_syndrome(%0d, %0d) is %0d, expected %0d", position, power, model, gf_math::syndrome(position, power));
      end
    end

    generator = new();
    generator.steps = `EKT_NPAT / PPC;
    scoreboard = new(bus, seed, ALG_LAT, PPC);
    driver = new(bus, scoreboard);

    if (mode == "singular") begin
      // Twice, back to back, then the same cases among random ones
      generator.singular_cases(directed);
      foreach (directed[i]) driver.cases.push_back(directed[i]);
      directed.delete();
      generator.singular_cases(directed);
      foreach (directed[i]) begin
        driver.cases.push_back(generator.random_case());
        driver.cases.push_back(directed[i]);
      end
      for (int i = 0; i < 2000; i++) driver.cases.push_back(generator.random_case());
    end else if (mode == "lines") begin
      // Every galois case of the X, Y and Z lines, among square cases
      for (int n = 0; n < CASE_COUNT; n++) begin
        driver.cases.push_back(generator.line_case(n));
        if ($urandom_range(3, 0) == 0) driver.cases.push_back(generator.random_case());
      end
    end else begin
      for (int i = 0; i < ncases; i++) driver.cases.push_back(generator.random_case());
    end
    driver.cases[0].gap = 0;

    bus.rst_n = 1'b0;
    driver.drive_idle();
    repeat (8) @(negedge clk);
    bus.rst_n = 1'b1;

    fork
      scoreboard.run();
    join_none
    driver.run();
    while (!scoreboard.idle()) @(negedge clk);
    repeat (32) @(negedge clk);

    $display("seed %0d, MPAR %0d, checked %s", seed, MPAR, scoreboard.summary());
    if (PPC > 1 && scoreboard.checked_pairs == 0) $fatal(1, "no pair of patterns checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
