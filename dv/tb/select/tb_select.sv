// Select unit testbench
`include "ekt_defs.vh"

module tb_select #(
    parameter integer MPAR = 16,
    parameter integer LLR_WIDTH = 5
);
  `include "ekt_params.vh"
  import select_tb_pkg::*;

  localparam integer POS_W = `EKT_POS_W;
  localparam integer BANK_W = 2;
  localparam integer NBANK = 1 << BANK_W;
  localparam integer PAIR_CYCLES = `EKT_NPAT / PPC;
  // Result in place from the cycle after the handoff
  localparam integer CHECK_OFS = ALG_LAT + PAIR_CYCLES - 1 + SEL_LAT + 1;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic band_start;
  logic [BANK_W-1:0] band_bank;
  logic gate_en;
  logic clk_gated;
  logic cand_valid;
  logic [`EKT_PAT_W-1:0] cand_pattern;
  logic [PPC-1:0] cand_ok;
  logic [PPC*2-1:0] cand_nerr;
  logic [PPC*NCOMP*POS_W-1:0] cand_err;
  logic [BANK_W-1:0] ctx_rd_bank;
  logic [NLEAST*POS_W-1:0] ctx_least_pos;
  logic [NLEAST*MAG_W-1:0] ctx_least_mag;
  logic ctx_parity;
  logic [`EKT_COMP_W-1:0] ctx_comp;
  logic [`EKT_SHORT_W-1:0] ctx_shortening;
  logic [`EKT_COEF_W-1:0] ctx_coef;
  logic ctx_adapt;
  logic [BETA_W-1:0] ctx_beta;
  logic [BANK_W-1:0] mag_rd_bank;
  logic [PPC*NCOMP*POS_W-1:0] mag_rd_pos;
  logic [PPC*NCOMP*MAG_W-1:0] mag_rd_data;
  logic [POS_W-1:0] mag_rd_last_pos;
  logic [MAG_W-1:0] mag_rd_last;
  logic [1:0] result_has;
  logic [2*N-1:0] result_mask;
  logic [2*2*N-1:0] result_pick;
  logic [2*NCOMP*MET_W-1:0] result_delta;
  logic [2*`EKT_COMP_W-1:0] result_comp;
  logic [2*`EKT_SHORT_W-1:0] result_shortening;
  logic [2*`EKT_COEF_W-1:0] result_coef;
  logic [1:0] result_adapt;
  logic [2*BETA_W-1:0] result_beta;

  // The process gate as the lane builds it, open during reset
  ekt_clock_gate u_gate (
      .clk      (clk),
      .enable   (gate_en | ~rst_n),
      .test_en  (1'b0),
      .clk_gated(clk_gated)
  );

  ekt_select #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH),
      .BANK_W   (BANK_W)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .clk_gated        (clk_gated),
      .band_start       (band_start),
      .band_bank        (band_bank),
      .gate_en          (gate_en),
      .cand_valid       (cand_valid),
      .cand_pattern     (cand_pattern),
      .cand_ok          (cand_ok),
      .cand_nerr        (cand_nerr),
      .cand_err         (cand_err),
      .ctx_rd_bank      (ctx_rd_bank),
      .ctx_least_pos    (ctx_least_pos),
      .ctx_least_mag    (ctx_least_mag),
      .ctx_parity       (ctx_parity),
      .ctx_comp         (ctx_comp),
      .ctx_shortening   (ctx_shortening),
      .ctx_coef         (ctx_coef),
      .ctx_adapt        (ctx_adapt),
      .ctx_beta         (ctx_beta),
      .mag_rd_bank      (mag_rd_bank),
      .mag_rd_pos       (mag_rd_pos),
      .mag_rd_data      (mag_rd_data),
      .mag_rd_last_pos  (mag_rd_last_pos),
      .mag_rd_last      (mag_rd_last),
      .result_has       (result_has),
      .result_mask      (result_mask),
      .result_pick      (result_pick),
      .result_delta     (result_delta),
      .result_comp      (result_comp),
      .result_shortening(result_shortening),
      .result_coef      (result_coef),
      .result_adapt     (result_adapt),
      .result_beta      (result_beta)
  );

  // Receive's side: a context and a magnitude bank for each band in flight
  select_band bank_band[NBANK];
  logic [MAG_W-1:0] bank_mag[NBANK][N];

  always_comb begin
    select_band band;
    band = bank_band[ctx_rd_bank];
    ctx_least_pos = '0;
    ctx_least_mag = '0;
    ctx_parity = 1'b0;
    ctx_comp = '0;
    ctx_shortening = '0;
    ctx_coef = '0;
    ctx_adapt = 1'b0;
    ctx_beta = '0;
    if (band != null) begin
      for (int i = 0; i < NLEAST; i++) begin
        ctx_least_pos[i*POS_W+:POS_W] = POS_W'(band.least_pos[i]);
        ctx_least_mag[i*MAG_W+:MAG_W] = MAG_W'(band.mag[band.least_pos[i]]);
      end
      ctx_parity = band.parity[0];
      ctx_comp = `EKT_COMP_W'(band.comp);
      ctx_shortening = `EKT_SHORT_W'(band.shortening);
      ctx_coef = `EKT_COEF_W'(band.coef);
      ctx_adapt = band.adapt[0];
      ctx_beta = BETA_W'(band.beta);
    end
  end

  always_comb begin
    for (int i = 0; i < PPC * NCOMP; i++) begin
      mag_rd_data[i*MAG_W+:MAG_W] = bank_mag[mag_rd_bank][mag_rd_pos[i*POS_W+:POS_W]];
    end
    mag_rd_last = bank_mag[mag_rd_bank][mag_rd_last_pos];
  end

  // Bands in flight, from their start to their check
  typedef struct {
    select_band band;
    select_expect wanted;
    longint start;
    int half;
  } flight_t;

  flight_t flight[$];
  select_generator generator;
  longint cycle = 0;
  int seed = 1;
  int nbands = 2000;
  int max_gap = 12;
  string comp_arg = "";
  int errors = 0;
  int checked = 0;
  int with_result = 0;
  int beta_bands = 0;
  int empty_bands = 0;
  int pair_same = 0;
  int pair_tie = 0;
  int kept_tie = 0;
  int invalid = 0;
  int full_lists = 0;
  int parity_flips = 0;
  int comp_seen[5] = '{default: 0};

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // Every field of the result half against the reference
  task automatic check(flight_t item);
    int h = item.half;
    select_expect wanted = item.wanted;
    select_band band = item.band;
    string where = $sformatf("band kind %s comp %0d", band.kind, band.comp);
    if (result_has[h] !== wanted.has[0]) fail($sformatf("%s: has %b, expected %0d", where, result_has[h], wanted.has));
    if (wanted.has && result_mask[h*N+:N] !== wanted.mask)
      fail($sformatf("%s: decision mask %h, expected %h", where, result_mask[h*N+:N], wanted.mask));
    for (int j = 0; j < N; j++) begin
      if (result_pick[h*2*N+2*j+:2] !== 2'(wanted.pick[j])) begin
        fail($sformatf("%s: pick at %0d is %0d, expected %0d", where, j, result_pick[h*2*N+2*j+:2], wanted.pick[j]));
        break;
      end
    end
    for (int k = 0; k < wanted.competitors; k++) begin
      if (result_delta[(h*NCOMP+k)*MET_W+:MET_W] !== MET_W'(wanted.delta[k]))
        fail($sformatf("%s: difference %0d is %0d, expected %0d", where, k, result_delta[(h*NCOMP+k)*MET_W+:MET_W],
                       wanted.delta[k]));
    end
    if (result_comp[h*`EKT_COMP_W+:`EKT_COMP_W] !== `EKT_COMP_W'(band.comp)) fail($sformatf("%s: component", where));
    if (result_shortening[h*`EKT_SHORT_W+:`EKT_SHORT_W] !== `EKT_SHORT_W'(band.shortening))
      fail($sformatf("%s: shortening", where));
    if (result_coef[h*`EKT_COEF_W+:`EKT_COEF_W] !== `EKT_COEF_W'(band.coef)) fail($sformatf("%s: coefficient", where));
    if (result_adapt[h] !== band.adapt[0]) fail($sformatf("%s: adapt", where));
    if (result_beta[h*BETA_W+:BETA_W] !== BETA_W'(band.beta)) fail($sformatf("%s: beta", where));
    checked++;
  endtask

  task automatic drive_idle();
    band_start <= 1'b0;
    band_bank <= '0;
    cand_valid <= 1'b0;
    cand_pattern <= '0;
    cand_ok <= '0;
    cand_nerr <= '0;
    cand_err <= '0;
  endtask

  // Pair k of a band, or pattern k when one pattern is taken a cycle
  task automatic drive_candidates(select_band band, int step);
    logic [PPC-1:0] ok;
    logic [PPC*2-1:0] nerr;
    logic [PPC*NCOMP*POS_W-1:0] err;
    for (int e = 0; e < PPC; e++) begin
      int pattern = step * PPC + e;
      ok[e] = band.ok[pattern][0];
      nerr[e*2+:2] = 2'(band.nerr[pattern]);
      for (int i = 0; i < NCOMP; i++) err[(e*NCOMP+i)*POS_W+:POS_W] = POS_W'(band.err[pattern][i]);
    end
    cand_valid <= 1'b1;
    cand_pattern <= `EKT_PAT_W'(step * PPC);
    cand_ok <= ok;
    cand_nerr <= nerr;
    cand_err <= err;
  endtask

  function automatic void count(select_band band, select_expect wanted);
    with_result += wanted.has;
    if (wanted.has && wanted.competitors == 0 && band.kind == "beta") beta_bands++;
    if (!wanted.has) empty_bands++;
    pair_same += wanted.pair_same;
    pair_tie += wanted.pair_tie;
    kept_tie += wanted.kept_tie;
    invalid += wanted.invalid;
    if (wanted.distinct > NCOMP + 1) full_lists++;
    if (band.least_pos[4] == band.n - 1) parity_flips++;
    comp_seen[band.comp]++;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    longint next_start;
    int started = 0;
    int bank = 0;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("bands=%d", nbands));
    void'($value$plusargs("gap=%d", max_gap));
    void'($urandom(seed));
    generator = new(VMAX);

    rst_n = 1'b0;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    next_start = cycle + 1;

    while (started < nbands || flight.size() != 0) begin
      @(negedge clk);
      drive_idle();
      if (started < nbands && cycle >= next_start) begin
        flight_t item;
        item.band = generator.next();
        item.wanted = select_reference::result(item.band);
        item.start = cycle;
        item.half = started % 2;
        bank_band[bank] = item.band;
        for (int j = 0; j < N; j++) bank_mag[bank][j] = MAG_W'(item.band.mag[j]);
        band_start <= 1'b1;
        band_bank <= BANK_W'(bank);
        count(item.band, item.wanted);
        flight.push_back(item);
        bank = (bank + 1) % NBANK;
        started++;
        // Back to back now and then, else a short random gap
        next_start = cycle + BAND_CYCLES + (($urandom_range(2) == 0) ? 0 : $urandom_range(max_gap));
      end
      foreach (flight[i]) begin
        longint offset;
        offset = cycle - flight[i].start;
        if (offset >= ALG_LAT && offset < ALG_LAT + PAIR_CYCLES) drive_candidates(flight[i].band, int'(offset - ALG_LAT));
      end
      if (flight.size() != 0 && cycle - flight[0].start == CHECK_OFS) check(flight.pop_front());
    end

    $display("bands %0d (MPAR %0d, %0d patterns a cycle, SEL_LAT %0d): %0d with a decision, %0d beta, %0d empty",
             checked, MPAR, PPC, SEL_LAT, with_result, beta_bands, empty_bands);
    $display("pairs of one codeword %0d, ties inside a pair %0d, ties with an earlier codeword %0d, invalid %0d",
             pair_same, pair_tie, kept_tie, invalid);
    $display("bands with more than four distinct codewords %0d", full_lists);
    $display("components %0d %0d %0d %0d %0d, parity position among the least %0d", comp_seen[0],
             comp_seen[1], comp_seen[2], comp_seen[3], comp_seen[4], parity_flips);

    // Every case must have been met, or the run proves nothing about it
    if (checked != nbands) fail($sformatf("%0d of %0d bands checked", checked, nbands));
    if (nbands >= 200) begin
      if (beta_bands == 0 || empty_bands == 0 || pair_same == 0 || pair_tie == 0 || kept_tie == 0 || invalid == 0
          || parity_flips == 0 || full_lists == 0)
        fail("a required case was never generated");
      foreach (comp_seen[c]) if (comp_seen[c] == 0) fail($sformatf("component %0d never generated", c));
    end
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > 1000 + 64 * longint'(nbands)) $fatal(1, "watchdog: %0d cycles, seed %0d", cycle, seed);
  end

endmodule
