// Stimulus, driver and scoreboard of the algebraic unit testbench
package alg_tb_pkg;
  import bch_reference_pkg::*;
  import alg_line_cases_pkg::*;
  `include "ekt_dpi.svh"

  typedef struct {
    int pattern;
    bit ok;
    int nerr;
    int errors[3];
  } pattern_result_t;

  class alg_case;
    int index;
    string label;
    int gap;
    int code;
    int shortening;
    int syn1;
    int syn3;
    int syn5;
    int least[5];
    int error_positions[$];
    longint start_cycle;

    // Expected results of the model, or of galois for a line of the
    // three-dimensional code, and any derived by hand
    bit from_galois;
    bit ok[NPATTERNS];
    int nerr[NPATTERNS];
    int errors[NPATTERNS][3];
    pattern_result_t hand_checks[$];

    function new(int index, string label, int code, int shortening, int error_positions[$], int least[5]);
      this.index = index;
      this.label = label;
      this.code = code;
      this.shortening = shortening;
      this.error_positions = error_positions;
      this.least = least;
      this.gap = 16;
      from_galois = 0;
      syn1 = 0;
      syn3 = 0;
      syn5 = 0;
      foreach (error_positions[i]) begin
        if (error_positions[i] < 127) begin
          syn1 ^= ekt_dpi_pos_syndrome(error_positions[i], 1);
          syn3 ^= ekt_dpi_pos_syndrome(error_positions[i], 3);
          syn5 ^= ekt_dpi_pos_syndrome(error_positions[i], 5);
        end
      end
    endfunction

    function void expect_pattern(int pattern, bit ok, int errors[$]);
      pattern_result_t result;
      result.pattern = pattern;
      result.ok = ok;
      result.nerr = errors.size();
      result.errors = '{-1, -1, -1};
      foreach (errors[i]) result.errors[i] = errors[i];
      hand_checks.push_back(result);
    endfunction

    function string describe();
      string text;
      text = $sformatf("case %0d (%s) code %0d s %0d S1 %0d S3 %0d S5 %0d least {%0d %0d %0d %0d %0d} errors {", index, label, code,
                       shortening, syn1, syn3, syn5, least[0], least[1], least[2], least[3], least[4]);
      foreach (error_positions[i]) text = {text, $sformatf(" %0d", error_positions[i])};
      return {text, " }"};
    endfunction
  endclass

  // Sorted list of the first nerr positions, as text, for comparing sets
  function automatic string error_set(int nerr, int errors[3]);
    int sorted[$];
    string text = "{";
    for (int i = 0; i < nerr && i < 3; i++) sorted.push_back(errors[i]);
    sorted.sort();
    foreach (sorted[i]) text = {text, $sformatf(" %0d", sorted[i])};
    return {text, " }"};
  endfunction

  function automatic string result_text(bit ok, int nerr, int errors[3]);
    if (!ok) return "fail";
    return $sformatf("ok nerr %0d %s", nerr, error_set(nerr, errors));
  endfunction

  class alg_generator;
    int count = 0;
    // Cycles between back-to-back starts, 16 / patterns a cycle
    int steps = NPATTERNS;

    function int random_position(int low, int high);
      return $urandom_range(high, low);
    endfunction

    function int random_shortening();
      case ($urandom_range(7, 0))
        0: return 0;
        1: return 48;
        default: return $urandom_range(48, 0);
      endcase
    endfunction

    // Random syndromes from 0 to 6 error positions, with p0..p4 biased towards the errors
    function alg_case random_case();
      int code = $urandom_range(2, 0);
      int shortening = random_shortening();
      int nerrors = $urandom_range(6, 0);
      int positions[$];
      int least[5];
      int chosen[$];
      alg_case item;

      while (positions.size() < nerrors) begin
        int candidate;
        if (shortening > 0 && $urandom_range(7, 0) == 0) candidate = random_position(0, shortening - 1);
        else candidate = random_position(shortening, 127);
        if (!(candidate inside {positions})) positions.push_back(candidate);
      end

      foreach (positions[i]) begin
        if (positions[i] >= shortening && chosen.size() < 5 && $urandom_range(9, 0) < 6) chosen.push_back(positions[i]);
      end
      if (chosen.size() < 5 && !(127 inside {chosen}) && $urandom_range(3, 0) == 0) chosen.push_back(127);
      while (chosen.size() < 5) begin
        int candidate = random_position(shortening, 127);
        if (!(candidate inside {chosen})) chosen.push_back(candidate);
      end
      chosen.shuffle();
      foreach (least[i]) least[i] = chosen[i];

      item = new(count++, "random", code, shortening, positions, least);

      // The unused syndromes carry noise, which the unit must ignore
      if (code >= 1 && $urandom_range(1, 0) == 1) item.syn5 = $urandom_range(127, 0);
      if (code == 2 && $urandom_range(1, 0) == 1) item.syn3 = $urandom_range(127, 0);

      case ($urandom_range(3, 0))
        0, 1: item.gap = steps;
        2: item.gap = $urandom_range(steps + 8, steps + 1);
        default: item.gap = $urandom_range(steps + 44, steps);
      endcase
      return item;
    endfunction

    // Row n of the galois cases: component 3 (X and Y) or 4 (Z)
    function alg_case line_case(int n);
      int least[5];
      alg_case item;
      for (int i = 0; i < 5; i++) least[i] = CASES[n][3+i];
      item = new(count++, $sformatf("galois line %0d", n), CASES[n][0], CASES[n][1], '{}, least);
      item.syn1 = CASES[n][2];
      item.from_galois = 1;
      for (int p = 0; p < NPATTERNS; p++) begin
        item.ok[p] = CASES[n][8+3*p] != 0;
        item.nerr[p] = CASES[n][9+3*p];
        item.errors[p] = '{-1, -1, -1};
        if (item.nerr[p] > 0) item.errors[p][0] = CASES[n][10+3*p];
      end
      case ($urandom_range(3, 0))
        0, 1: item.gap = steps;
        default: item.gap = $urandom_range(steps + 24, steps);
      endcase
      return item;
    endfunction

    function alg_case directed(string label, int code, int shortening, int positions[$], int least[5]);
      alg_case item = new(count++, label, code, shortening, positions, least);
      return item;
    endfunction

    // Singular syndromes, shortened roots and boundaries, with results worked out from the algorithm
    function void singular_cases(ref alg_case cases[$]);
      alg_case item;

      // S1 = 0 and S3 != 0 from errors at 126, 125, 119
      item = directed("t2 S1=0 S3!=0", 1, 0, '{126, 125, 119}, '{126, 30, 50, 70, 90});
      item.expect_pattern(0, 0, '{});
      item.expect_pattern(1, 1, '{125, 119});
      cases.push_back(item);
      item = directed("t2 S1=0 S3!=0 with parity flip", 1, 0, '{126, 125, 119}, '{125, 119, 40, 41, 127});
      item.expect_pattern(0, 0, '{});
      item.expect_pattern(5, 0, '{});
      item.expect_pattern(6, 1, '{126});
      cases.push_back(item);
      item = directed("t3 three errors S1=0", 0, 0, '{126, 125, 119}, '{10, 20, 30, 40, 50});
      item.expect_pattern(0, 1, '{126, 125, 119});
      cases.push_back(item);
      item = directed("t1 S1=0", 2, 0, '{126, 125, 119}, '{10, 20, 30, 40, 50});
      item.expect_pattern(0, 1, '{});
      cases.push_back(item);

      // S1 = S3 = 0 and S5 != 0 from five errors, a codeword of the t = 2 code
      item = directed("t3 S1=S3=0 S5!=0", 0, 0, '{60, 61, 68, 77, 117}, '{60, 61, 10, 20, 127});
      item.expect_pattern(0, 0, '{});
      item.expect_pattern(1, 0, '{});
      item.expect_pattern(5, 0, '{});
      item.expect_pattern(6, 1, '{68, 77, 117});
      cases.push_back(item);
      item = directed("t2 weight-5 codeword", 1, 0, '{60, 61, 68, 77, 117}, '{60, 61, 10, 20, 127});
      item.expect_pattern(0, 1, '{});
      item.expect_pattern(1, 1, '{60});
      cases.push_back(item);
      item = directed("t3 S1=S3=0 S5!=0 low", 0, 0, '{0, 1, 6, 82, 117}, '{0, 1, 6, 50, 51});
      item.expect_pattern(0, 0, '{});
      item.expect_pattern(1, 0, '{});
      item.expect_pattern(6, 1, '{6, 82, 117});
      cases.push_back(item);

      // S1^3 = S3 and S5 != S1^5: four errors that look like one at position 60
      item = directed("t3 S1^3=S3 S5!=S1^5", 0, 0, '{61, 68, 77, 117}, '{61, 68, 30, 31, 32});
      item.expect_pattern(0, 0, '{});
      item.expect_pattern(6, 1, '{77, 117});
      cases.push_back(item);
      item = directed("t2 S1^3=S3", 1, 0, '{61, 68, 77, 117}, '{61, 68, 30, 31, 32});
      item.expect_pattern(0, 1, '{60});
      cases.push_back(item);
      item = directed("t2 S1^3=S3 root shortened", 1, 61, '{61, 68, 77, 117}, '{61, 68, 100, 101, 127});
      item.expect_pattern(0, 0, '{});
      item.expect_pattern(6, 1, '{77, 117});
      cases.push_back(item);

      // Roots in shortened positions and the boundary j = s
      item = directed("t3 root shortened s48", 0, 48, '{20, 60, 100}, '{60, 100, 49, 50, 127});
      item.expect_pattern(0, 0, '{});
      item.expect_pattern(1, 0, '{});
      item.expect_pattern(6, 0, '{});
      cases.push_back(item);
      item = directed("t3 root at s", 0, 20, '{20, 60, 100}, '{60, 100, 21, 22, 127});
      item.expect_pattern(0, 1, '{20, 60, 100});
      item.expect_pattern(6, 1, '{20});
      cases.push_back(item);
      item = directed("t3 root at s-1", 0, 21, '{20, 60, 100}, '{60, 100, 21, 22, 127});
      item.expect_pattern(0, 0, '{});
      item.expect_pattern(6, 0, '{});
      cases.push_back(item);
      item = directed("t1 root shortened", 2, 48, '{47}, '{48, 49, 50, 51, 127});
      item.expect_pattern(0, 0, '{});
      cases.push_back(item);
      item = directed("t1 root at s", 2, 47, '{47}, '{48, 49, 50, 51, 127});
      item.expect_pattern(0, 1, '{47});
      cases.push_back(item);
      item = directed("t2 root at 0 s1", 1, 1, '{0, 127}, '{1, 2, 3, 4, 127});
      item.expect_pattern(0, 0, '{});
      cases.push_back(item);
      item = directed("t2 root at 0 s0", 1, 0, '{0, 127}, '{1, 2, 3, 4, 127});
      item.expect_pattern(0, 1, '{0});
      item.expect_pattern(5, 1, '{0});
      cases.push_back(item);
      item = directed("t2 s48 error at 48", 1, 48, '{48, 127}, '{127, 48, 90, 91, 92});
      item.expect_pattern(0, 1, '{48});
      item.expect_pattern(1, 1, '{48});
      item.expect_pattern(2, 1, '{});
      cases.push_back(item);

      // No error, flips only
      item = directed("t3 clean word", 0, 0, '{}, '{3, 64, 126, 5, 127});
      item.expect_pattern(0, 1, '{});
      item.expect_pattern(1, 1, '{3});
      item.expect_pattern(5, 1, '{});
      item.expect_pattern(7, 1, '{3, 126});
      item.expect_pattern(9, 1, '{3});
      cases.push_back(item);
      item = directed("t3 two errors", 0, 0, '{10, 50}, '{11, 12, 13, 14, 15});
      item.expect_pattern(0, 1, '{10, 50});
      cases.push_back(item);
    endfunction
  endclass

  class alg_scoreboard;
    virtual alg_if vif;
    int seed;
    int latency;
    int pairs;
    alg_case pending[$];
    longint checked_patterns = 0;
    longint checked_cases = 0;
    longint checked_pairs = 0;
    longint outcome_count[5];

    // pairs: patterns a cycle, 2k and 2k+1 together in cycle k when 2
    function new(virtual alg_if vif, int seed, int latency, int pairs = 1);
      this.vif = vif;
      this.seed = seed;
      this.latency = latency;
      this.pairs = pairs;
    endfunction

    function void fail(string message);
      $display("FAIL seed %0d: %s", seed, message);
      $fatal(1, "algebraic mismatch");
    endfunction

    // Expected results from the model, checked against the testbench reference first
    function void add(alg_case item);
      bit ok[NPATTERNS];
      int nerr[NPATTERNS];
      int errors[NPATTERNS][3];

      if (item.from_galois) begin
        pending.push_back(item);
        return;
      end
      ekt_dpi_alg(item.code, item.shortening, item.syn1, item.syn3, item.syn5, item.least[0], item.least[1], item.least[2],
                  item.least[3], item.least[4]);
      for (int n = 0; n < NPATTERNS; n++) begin
        item.ok[n] = ekt_dpi_alg_ok(n) != 0;
        item.nerr[n] = item.ok[n] ? ekt_dpi_alg_nerr(n) : 0;
        for (int i = 0; i < 3; i++) item.errors[n][i] = (i < item.nerr[n]) ? ekt_dpi_alg_err(n, i) : -1;
      end

      bch_peterson::decode_patterns(item.code, item.shortening, item.syn1, item.syn3, item.syn5, item.least, ok, nerr, errors);
      for (int n = 0; n < NPATTERNS; n++) begin
        string model = result_text(item.ok[n], item.nerr[n], item.errors[n]);
        string reference = result_text(ok[n], nerr[n], errors[n]);
        if (model != reference)
          fail($sformatf("%s pattern %0d: model gives %s, the testbench reference of the algorithm gives %s",
                         item.describe(), n, model, reference));
      end

      foreach (item.hand_checks[i]) begin
        pattern_result_t check = item.hand_checks[i];
        string model = result_text(item.ok[check.pattern], item.nerr[check.pattern], item.errors[check.pattern]);
        string expected = result_text(check.ok, check.nerr, check.errors);
        if (model != expected)
          fail($sformatf("%s pattern %0d: model gives %s, worked out by hand %s", item.describe(), check.pattern, model,
                         expected));
      end

      pending.push_back(item);
    endfunction

    function string summary();
      return $sformatf({"%0d cases, %0d patterns: %0d with no error, %0d with one, %0d with two, %0d with three, ",
                        "%0d failed; %0d pairs"}, checked_cases, checked_patterns, outcome_count[0], outcome_count[1],
                       outcome_count[2], outcome_count[3], outcome_count[4], checked_pairs);
    endfunction

    function bit idle();
      return pending.size() == 0;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n) check_cycle(vif.cycle);
      end
    endtask

    function void check_cycle(longint cycle);
      alg_case item;
      int step;
      int pattern;
      int got_errors[3];
      string expected;
      string got;

      while (pending.size() > 0 && cycle > pending[0].start_cycle + latency + NPATTERNS / pairs - 1) begin
        void'(pending.pop_front());
        checked_cases++;
      end

      if (pending.size() == 0 || cycle < pending[0].start_cycle + latency) begin
        if (vif.cand_valid !== 1'b0) fail($sformatf("cycle %0d: cand_valid is %b with no result due", cycle, vif.cand_valid));
        return;
      end

      item = pending[0];
      step = int'(cycle - item.start_cycle - latency);
      if (vif.cand_valid !== 1'b1)
        fail($sformatf("%s pattern %0d: cand_valid is %b in cycle %0d", item.describe(), step * pairs, vif.cand_valid, cycle));
      if (vif.cand_pattern !== 4'(step * pairs))
        fail($sformatf("%s: cand_pattern expected %0d, got %0d", item.describe(), step * pairs, vif.cand_pattern));

      // Entry e of the outputs holds pattern cand_pattern + e
      for (int entry = 0; entry < pairs; entry++) begin
        pattern = step * pairs + entry;
        for (int i = 0; i < 3; i++) got_errors[i] = int'(vif.cand_err[21*entry+7*i+:7]);
        expected = result_text(item.ok[pattern], item.nerr[pattern], item.errors[pattern]);
        got = result_text(vif.cand_ok[entry], int'(vif.cand_nerr[2*entry+:2]), got_errors);
        if (got != expected)
          fail($sformatf("%s pattern %0d: expected %s, got %s", item.describe(), pattern, expected, got));
        checked_patterns++;
        outcome_count[item.ok[pattern] ? item.nerr[pattern] : 4]++;
      end
      if (pairs > 1) checked_pairs++;
    endfunction
  endclass

  class alg_driver;
    virtual alg_if vif;
    alg_scoreboard scoreboard;
    alg_case cases[$];

    function new(virtual alg_if vif, alg_scoreboard scoreboard);
      this.vif = vif;
      this.scoreboard = scoreboard;
    endfunction

    // Inputs other than start carry noise outside the start cycle
    function void drive_idle();
      vif.start = 1'b0;
      vif.comp = 3'($urandom);
      vif.shortening = 6'($urandom);
      vif.syn_s1 = 7'($urandom);
      vif.syn_s3 = 7'($urandom);
      vif.syn_s5 = 7'($urandom);
      vif.least_pos = {3'($urandom), $urandom};
    endfunction

    function void drive_start(alg_case item);
      vif.start = 1'b1;
      vif.comp = 3'(item.code);
      vif.shortening = 6'(item.shortening);
      vif.syn_s1 = 7'(item.syn1);
      vif.syn_s3 = 7'(item.syn3);
      vif.syn_s5 = 7'(item.syn5);
      for (int i = 0; i < 5; i++) vif.least_pos[7*i+:7] = 7'(item.least[i]);
    endfunction

    // Called on a falling edge, with the first start in that same cycle
    task run();
      int wait_cycles = 0;
      while (cases.size() > 0) begin
        if (wait_cycles > 0) begin
          drive_idle();
          wait_cycles--;
        end else begin
          alg_case item = cases.pop_front();
          drive_start(item);
          item.start_cycle = vif.cycle;
          scoreboard.add(item);
          if (cases.size() > 0) wait_cycles = cases[0].gap - 1;
        end
        @(negedge vif.clk);
      end
      drive_idle();
    endtask
  endclass

endpackage
