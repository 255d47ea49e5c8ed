// Lane unit testbench
`include "ekt_defs.vh"

module tb_lane #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
);
  `include "ekt_params.vh"
  import bch_reference_pkg::*;
  import lane_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  lane_if #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) bus (
      .clk(clk)
  );

  ekt_lane #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .test_en(bus.test_en),
      .rcv_valid(bus.rcv_valid),
      .rcv_first(bus.rcv_first),
      .rcv_last(bus.rcv_last),
      .rcv_mask(bus.rcv_mask),
      .rcv_rp(bus.rcv_rp),
      .rcv_info(bus.rcv_info),
      .emit_valid(bus.emit_valid),
      .emit_mask(bus.emit_mask),
      .emit_rp(bus.emit_rp),
      .emit_dold(bus.emit_dold),
      .out_valid(bus.out_valid),
      .out_first(bus.out_first),
      .out_last(bus.out_last),
      .out_v(bus.out_v),
      .out_d(bus.out_d),
      .out_w(bus.out_w),
      .out_wsum(bus.out_wsum),
      .out_bcount(bus.out_bcount),
      .out_codeword(bus.out_codeword),
      .out_changed(bus.out_changed),
      .gate_rcv_en(bus.gate_rcv_en),
      .gate_proc_en(bus.gate_proc_en),
      .gate_emit_en(bus.gate_emit_en)
  );

  lane_generator generator;
  lane_agent #(.MPAR(MPAR), .LLR_WIDTH(LLR_WIDTH)) agent;

  int seed = 1;
  string mode = "random";
  int nbands = 400;
  longint watchdog_cycles = 100_000;

  // Watchdog
  always @(posedge clk) begin
    if (bus.cycle > watchdog_cycles) $fatal(1, "watchdog: %0d cycles without finishing, seed %0d", bus.cycle, seed);
  end

  function automatic lane_band with_gap(lane_band band, int gap);
    band.gap = gap;
    return band;
  endfunction

  function automatic int random_gap();
    case ($urandom_range(19, 0))
      0: return $urandom_range(120, 40);
      1, 2, 3, 4, 5, 6: return $urandom_range(20, 1);
      default: return 0;
    endcase
  endfunction

  // Every kind of band for every code, with idle gaps, test_en and a reset in mid-traffic
  task automatic directed_bands();
    lane_band band;
    for (int code = 0; code < 3; code++) begin
      foreach (generator.noise_levels[i]) agent.bands.push_back(with_gap(generator.noisy(code, generator.noise_levels[i]), 0));
      repeat (4) agent.bands.push_back(with_gap(generator.ties(code), 0));
      repeat (4) agent.bands.push_back(with_gap(generator.clean(code), random_gap()));
      repeat (4) agent.bands.push_back(with_gap(generator.saturating(code), 0));
    end
    repeat (6) agent.bands.push_back(with_gap(generator.parity_errors(), 0));
    repeat (6) agent.bands.push_back(with_gap(generator.shortened_root($urandom_range(1, 0)), 0));
    for (int pattern = 12; pattern < 16; pattern++) begin
      agent.bands.push_back(with_gap(generator.late_low(0, pattern), 0));
      agent.bands.push_back(with_gap(generator.late_low(1, pattern), 0));
    end
    repeat (6) agent.bands.push_back(with_gap(generator.no_candidate(), 0));

    band = with_gap(generator.random_noisy(), 50);
    band.test_mode = 1;
    agent.bands.push_back(band);
    band = with_gap(generator.random_noisy(), 0);
    band.test_mode = 1;
    agent.bands.push_back(band);
    repeat (4) agent.bands.push_back(with_gap(generator.random_noisy(), 0));

    // The reset lands while earlier bands are still in the lane
    band = with_gap(generator.random_noisy(), 3);
    band.reset_cycles = 5;
    agent.bands.push_back(band);
    repeat (40) agent.bands.push_back(with_gap(generator.mixed(), random_gap()));
  endtask

  // Mixed kinds with random gaps, the odd reset and test_en
  task automatic random_bands();
    for (int i = 0; i < nbands; i++) begin
      lane_band band = with_gap(generator.mixed(), random_gap());
      if (i > 0 && $urandom_range(99, 0) == 0) band.reset_cycles = $urandom_range(8, 4);
      if ($urandom_range(49, 0) == 0) band.test_mode = 1;
      agent.bands.push_back(band);
    end
  endtask

  // Square bands among X and Z lines of the three-dimensional code
  task automatic cube_bands();
    for (int i = 0; i < nbands; i++) begin
      lane_band band = with_gap(($urandom_range(2, 0) == 0) ? generator.mixed() : generator.random_line(), random_gap());
      if (i > 0 && $urandom_range(199, 0) == 0) band.reset_cycles = $urandom_range(8, 4);
      if ($urandom_range(49, 0) == 0) band.test_mode = 1;
      agent.bands.push_back(band);
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("bands=%d", nbands));
    void'($urandom(seed));
    watchdog_cycles = 100_000 + longint'(nbands) * (BAND_CYCLES + 200);
    test_seed = seed;

    generator = new(LLR_WIDTH);
    agent = new(bus);

    if (mode == "directed") begin
      directed_bands();
      agent.bands[0].gap = 40;
    end else if (mode == "backtoback") begin
      // Low located errors in the late patterns, one band every BAND_CYCLES
      for (int i = 0; i < nbands; i++) begin
        case (i % 4)
          0, 2: agent.bands.push_back(generator.late_low($urandom_range(1, 0), $urandom_range(15, 12)));
          1: agent.bands.push_back(generator.random_noisy());
          default: agent.bands.push_back(generator.mixed());
        endcase
      end
    end else if (mode == "corners") begin
      // Constructed corners of the Chase search among random bands, mostly back to back
      for (int i = 0; i < nbands; i++) begin
        lane_band band;
        case (i % 6)
          0, 4: band = generator.pair_tie();
          1: band = generator.clean(0);
          2: band = generator.parity_errors();
          3: band = generator.ties($urandom_range(2, 0));
          default: band = generator.mixed();
        endcase
        agent.bands.push_back(with_gap(band, ($urandom_range(3, 0) == 0) ? random_gap() : 0));
      end
      agent.bands[0].gap = 0;
    end else if (mode == "cube") begin
      generator.random_coef = 1;
      cube_bands();
      agent.bands[0].gap = 0;
    end else begin
      generator.random_coef = 1;
      random_bands();
      agent.bands[0].gap = 0;
    end

    bus.test_en = 1'b0;
    agent.hold_reset(8);
    agent.run();

    $display("seed %0d, MPAR %0d, Q %0d, %s", seed, MPAR, LLR_WIDTH, agent.summary());
    $display("%s", agent.corner_summary());
    if (mode == "corners" && (agent.pair_same == 0 || agent.pair_tie == 0 || agent.kept_tie == 0 || agent.all_one == 0 ||
                              agent.beta_only == 0 || agent.sent_decided == 0 || agent.least_tie == 0))
      $fatal(1, "corner test missed a case: %s", agent.corner_summary());
    if (mode == "directed" && (agent.no_candidate == 0 || agent.beta_only == 0 || agent.late_decision == 0 || agent.resets == 0))
      $fatal(1, "directed test missed a case: %s", agent.summary());
    if (mode == "random" && nbands >= 100 && (agent.fine_coef == 0 || agent.adaptive == 0 || agent.stat_words == 0))
      $fatal(1, "random test missed a case: %s", agent.summary());
    if (mode == "cube" && nbands >= 100 && (agent.x_lines == 0 || agent.z_lines == 0 || agent.adaptive == 0 || agent.stat_words == 0))
      $fatal(1, "cube test missed a case: %s", agent.summary());
    $display("TEST PASSED");
    $finish;
  end

endmodule
