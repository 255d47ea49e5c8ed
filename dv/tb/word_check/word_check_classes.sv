// Words, stimulus and the checking agent of the word check testbench
package word_check_tb_pkg;
  import bch_reference_pkg::*;
  `include "ekt_dpi.svh"

  // Word results of the model beyond those in ekt_dpi.svh
  import "DPI-C" function void ekt_dpi_word_decode_len(input int q, input int code, input int length, input int shortening,
                                                       input int beta, input int coef);
  import "DPI-C" function int ekt_dpi_word_syndrome(input int power);
  import "DPI-C" function int ekt_dpi_word_parity();
  import "DPI-C" function int ekt_dpi_word_minmag();

  localparam int NPOS = 128;
  localparam int COMP_X = 3;
  localparam int COMP_Z = 4;

  // Lines of the square codes by t, and of the cube by direction. X and Y
  // lines share the component, each with its own shortening.
  typedef enum int {
    LINE_T3,
    LINE_T2,
    LINE_T1,
    LINE_X,
    LINE_Y,
    LINE_Z
  } line_e;
  localparam int NLINES = 6;
  localparam string LINE_NAMES[NLINES] = '{"t3", "t2", "t1", "X", "Y", "Z"};

  typedef enum int {
    KIND_CODEWORD,
    KIND_ONE_ERROR,
    KIND_TWO_ERRORS,
    KIND_THREE_ERRORS,
    KIND_ALL_ZERO,
    KIND_ALL_ONE,
    KIND_RANDOM,
    KIND_RMAX,
    KIND_SWEEP
  } word_kind_e;
  localparam int NKINDS = 9;
  localparam string KIND_NAMES[NKINDS] = '{
      "codeword",
      "one error",
      "two errors",
      "three errors",
      "all zero",
      "all one",
      "random",
      "zeros at RMAX",
      "error sweep"
  };

  int test_seed = 1;

  function automatic void fail(string message);
    $display("FAIL seed %0d: %s", test_seed, message);
    $fatal(1, "word check mismatch");
  endfunction

  function automatic int magnitude(int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int line_length(line_e line);
    return line <= LINE_T1 ? NPOS : line == LINE_Z ? 16 : 32;
  endfunction

  // Codeword verdict of the skip rule, as the model's frame decode forms it
  function automatic bit is_codeword(line_e line, int s1, int s3, int s5, bit parity);
    if (parity || s1 != 0) return 0;
    if (line == LINE_T3) return s3 == 0 && s5 == 0;
    if (line == LINE_T2) return s3 == 0;
    return 1;
  endfunction

  class check_word;
    int index;
    word_kind_e kind;
    line_e line;
    int q;
    int shortening;
    int rp[NPOS];
    int flips[$];

    // Idle cycles before the band, a reset before it or one that cuts it
    // after abort_at words, and idle cycles between its words
    int gap = 0;
    int reset_cycles = 0;
    int abort_at = -1;
    bit pauses = 0;
    longint due_cycle;

    // Expected results, from the model
    int syn1;
    int syn3;
    int syn5;
    bit parity;
    int minmag;
    bit codeword;

    function new(int index, word_kind_e kind, line_e line, int q, int shortening);
      this.index = index;
      this.kind = kind;
      this.line = line;
      this.q = q;
      this.shortening = shortening;
    endfunction

    function int code();
      return line <= LINE_T1 ? int'(line) : 3;
    endfunction

    function int length();
      return line_length(line);
    endfunction

    function int comp();
      return line <= LINE_T1 ? int'(line) : line == LINE_Z ? COMP_Z : COMP_X;
    endfunction

    // Input words of the band: m samples each, or one sample a cycle for a Z line
    function int words(int mpar);
      return line == LINE_Z ? length() : length() / mpar;
    endfunction

    // Hard decisions, position 0 first
    function string hard_bits();
      string text = "";
      for (int j = 0; j < length(); j++) text = {text, rp[j] < 0 ? "1" : "0"};
      return text;
    endfunction

    function string describe();
      string text = $sformatf("word %0d (%s, %s line, s %0d, flips {", index, KIND_NAMES[kind], LINE_NAMES[line], shortening);
      foreach (flips[i]) text = {text, $sformatf(" %0d", flips[i])};
      return {text, " })"};
    endfunction

    // Our own syndromes, parity and smallest |R'| first, then the model's, which must agree
    function void finish();
      int vmax = (1 << q) - 1;
      int n = length();
      int own_s1 = 0;
      int own_s3 = 0;
      int own_s5 = 0;
      bit own_parity = 0;
      int own_min = vmax;

      for (int j = 0; j < NPOS; j++) begin
        bit one;
        if (j >= n) begin
          rp[j] = 0;
          continue;
        end
        if (rp[j] < -vmax || rp[j] > vmax) fail($sformatf("%s: stimulus R' %0d out of range at %0d", describe(), rp[j], j));
        if (j < shortening && rp[j] != vmax) fail($sformatf("%s: shortened position %0d not +VMAX", describe(), j));
        one = rp[j] < 0;
        if (magnitude(rp[j]) < own_min) own_min = magnitude(rp[j]);
        if (!one) continue;
        own_parity ^= 1'b1;
        if (n < NPOS) begin
          own_s1 ^= line_math::syndrome(n, j);
        end else if (j < 127) begin
          own_s1 ^= gf_math::syndrome(j, 1);
          own_s3 ^= gf_math::syndrome(j, 3);
          own_s5 ^= gf_math::syndrome(j, 5);
        end
      end

      for (int j = 0; j < NPOS; j++) begin
        ekt_dpi_word_rprime(j, rp[j]);
        ekt_dpi_word_dold(j, 0);
      end
      ekt_dpi_word_decode_len(q, code(), n, shortening, 0, 0);
      syn1 = ekt_dpi_word_syndrome(1);
      syn3 = ekt_dpi_word_syndrome(3);
      syn5 = ekt_dpi_word_syndrome(5);
      parity = ekt_dpi_word_parity() != 0;
      minmag = ekt_dpi_word_minmag();
      if (syn1 != own_s1 || syn3 != own_s3 || syn5 != own_s5 || parity != own_parity || minmag != own_min)
        fail($sformatf("%s: model gives S1 %0d S3 %0d S5 %0d parity %0d minmag %0d, testbench reference %0d %0d %0d %0d %0d",
                       describe(), syn1, syn3, syn5, parity, minmag, own_s1, own_s3, own_s5, own_parity, own_min));
      codeword = is_codeword(line, syn1, syn3, syn5, parity);

      // Codewords stay codewords, and one to three errors never make one at distance 4 or more
      if (kind inside {KIND_CODEWORD, KIND_ALL_ZERO, KIND_RMAX} && !codeword)
        fail($sformatf("%s: built as a codeword, but the model's syndromes say it is not", describe()));
      if (kind inside {KIND_ONE_ERROR, KIND_TWO_ERRORS, KIND_THREE_ERRORS, KIND_SWEEP} && codeword)
        fail($sformatf("%s: built with errors, but the model's syndromes say it is a codeword", describe()));
    endfunction
  endclass

  class check_generator;
    int q;
    int vmax;
    int rmax;
    int count = 0;

    function new(int q);
      this.q = q;
      vmax = (1 << q) - 1;
      rmax = (1 << (q - 1)) - 1;
    endfunction

    function int max_shortening(line_e line);
      return line <= LINE_T1 ? 48 : line == LINE_Z ? 0 : 12;
    endfunction

    function int random_shortening(line_e line);
      case ($urandom_range(7, 0))
        0, 1: return 0;
        2: return max_shortening(line);
        default: return $urandom_range(max_shortening(line), 0);
      endcase
    endfunction

    // Random information, zero below the shortening, and its parity
    function void codeword_bits(line_e line, int shortening, ref bit y[NPOS]);
      if (line <= LINE_T1) bch_encoder::random_codeword(int'(line), shortening, y);
      else line_math::random_codeword(line_length(line), shortening, y);
    endfunction

    // R' with sign y. R' = 0 counts as a zero, so a one never gets magnitude 0.
    function int sample(bit value, int low, int high);
      int size = $urandom_range(high, low);
      if (value && size == 0) size = 1;
      return value ? -size : size;
    endfunction

    // Error positions, a quarter of them at the first unshortened, the last
    // information or the parity position
    function void pick_flips(check_word word, int count);
      int n = word.length();
      while (word.flips.size() < count) begin
        int position;
        case ($urandom_range(11, 0))
          0: position = word.shortening;
          1: position = n - 2;
          2: position = n - 1;
          default: position = $urandom_range(n - 1, word.shortening);
        endcase
        if (!(position inside {word.flips})) word.flips.push_back(position);
      end
    endfunction

    function check_word make(word_kind_e kind, line_e line, int shortening);
      check_word word = new(count++, kind, line, q, shortening);
      int n = word.length();
      int low = 0;
      int high = vmax;
      bit y[NPOS];

      // Magnitudes: uniform, all near VMAX, or all at VMAX
      case ($urandom_range(3, 0))
        0: low = vmax - 3;
        1: low = vmax;
        default: low = 0;
      endcase

      y = '{default: 0};
      case (kind)
        KIND_ALL_ZERO, KIND_RMAX: ;
        KIND_ALL_ONE: for (int j = shortening; j < n; j++) y[j] = 1'b1;
        KIND_RANDOM: for (int j = shortening; j < n; j++) y[j] = 1'($urandom_range(1, 0));
        default: codeword_bits(line, shortening, y);
      endcase
      case (kind)
        KIND_ONE_ERROR: pick_flips(word, 1);
        KIND_TWO_ERRORS: pick_flips(word, 2);
        KIND_THREE_ERRORS: pick_flips(word, 3);
        default: ;
      endcase
      foreach (word.flips[i]) y[word.flips[i]] ^= 1'b1;

      for (int j = 0; j < n; j++) begin
        if (j < shortening) word.rp[j] = vmax;
        else if (kind == KIND_RMAX) word.rp[j] = rmax;
        else word.rp[j] = sample(y[j], low, high);
      end
      word.finish();
      return word;
    endfunction

    // One error at the position, which alone has a small magnitude, in a codeword at VMAX
    function check_word sweep(line_e line, int position);
      check_word word = new(count++, KIND_SWEEP, line, q, 0);
      bit y[NPOS];
      y = '{default: 0};
      codeword_bits(line, 0, y);
      y[position] ^= 1'b1;
      word.flips.push_back(position);
      for (int j = 0; j < word.length(); j++) word.rp[j] = (j == position) ? sample(y[j], 0, vmax - 1) : sample(y[j], vmax, vmax);
      word.finish();
      return word;
    endfunction

    // Half square words, the rest X, Y and Z lines, codewords and errors most often
    function check_word random_word();
      line_e line;
      word_kind_e kind;
      case ($urandom_range(11, 0))
        0, 1: line = LINE_T3;
        2, 3: line = LINE_T2;
        4, 5: line = LINE_T1;
        6, 7: line = LINE_X;
        8, 9: line = LINE_Y;
        default: line = LINE_Z;
      endcase
      case ($urandom_range(15, 0))
        0, 1, 2: kind = KIND_CODEWORD;
        3, 4: kind = KIND_ONE_ERROR;
        5, 6: kind = KIND_TWO_ERRORS;
        7, 8: kind = KIND_THREE_ERRORS;
        9: kind = KIND_ALL_ZERO;
        10: kind = KIND_ALL_ONE;
        11: kind = KIND_RMAX;
        default: kind = KIND_RANDOM;
      endcase
      return make(kind, line, random_shortening(line));
    endfunction
  endclass

  class check_agent #(
      int MPAR = 8,
      int LLR_WIDTH = 5
  );
    `include "ekt_params.vh"

    virtual word_check_if #(.MPAR(MPAR), .LLR_WIDTH(LLR_WIDTH)) vif;
    check_word words[$];
    check_word pending[$];
    longint last_word_cycle = -8;

    // Coverage of the stimulus and the results
    int checked = 0;
    int line_count[NLINES];
    int codeword_count[NLINES];
    int kind_count[NLINES][NKINDS];
    bit shortening_seen[NLINES][49];
    int back_to_back = 0;
    int pause_cycles = 0;
    int resets = 0;
    int aborted = 0;
    int dropped = 0;

    function new(virtual word_check_if #(.MPAR(MPAR), .LLR_WIDTH(LLR_WIDTH)) vif);
      this.vif = vif;
      line_count = '{default: 0};
      codeword_count = '{default: 0};
      kind_count = '{default: 0};
      shortening_seen = '{default: 0};
    endfunction

    // Everything but in_valid carries noise between words
    function void idle();
      vif.in_valid = 1'b0;
      vif.in_first = 1'($urandom);
      vif.in_last = 1'($urandom);
      vif.in_comp = `EKT_COMP_W'($urandom);
      vif.in_mask = MPAR'($urandom);
      for (int k = 0; k < MPAR; k++) vif.in_rp[k*RP_W+:RP_W] = RP_W'($urandom);
    endfunction

    // Position of sample k of input word n, and whether the sample is valid
    function int sample_position(check_word word, int index, int k);
      return word.line == LINE_Z ? index : index * MPAR + k;
    endfunction

    function bit sample_valid(check_word word, int index, int k);
      return word.line != LINE_Z || (index % MPAR) == k;
    endfunction

    function void drive(check_word word, int index);
      vif.in_valid = 1'b1;
      vif.in_first = index == 0;
      vif.in_last = index == word.words(MPAR) - 1;
      vif.in_comp = `EKT_COMP_W'(word.comp());
      for (int k = 0; k < MPAR; k++) begin
        vif.in_mask[k] = sample_valid(word, index, k);
        if (sample_valid(word, index, k)) vif.in_rp[k*RP_W+:RP_W] = RP_W'(word.rp[sample_position(word, index, k)]);
        else vif.in_rp[k*RP_W+:RP_W] = RP_W'($urandom);
      end
    endfunction

    function void check_result(check_word word, longint cycle);
      int got_s1 = int'(vif.out_s1);
      int got_s3 = int'(vif.out_s3);
      int got_s5 = int'(vif.out_s5);
      bit got_parity = vif.out_parity;
      int got_min = int'(vif.out_minmag);
      bit got_codeword = is_codeword(word.line, got_s1, got_s3, got_s5, got_parity);
      if (vif.out_valid !== 1'b1) fail($sformatf("%s: out_valid is %b in cycle %0d", word.describe(), vif.out_valid, cycle));
      if (got_s1 != word.syn1 || got_s3 != word.syn3 || got_s5 != word.syn5 || got_parity != word.parity ||
          got_min != word.minmag || got_codeword != word.codeword)
        fail($sformatf({"%s, y %s: expected S1 %0d S3 %0d S5 %0d parity %0d minmag %0d codeword %0d, ",
                        "got %0d %0d %0d %0d %0d codeword %0d"}, word.describe(), word.hard_bits(), word.syn1, word.syn3,
                       word.syn5, word.parity, word.minmag, word.codeword, got_s1, got_s3, got_s5, got_parity, got_min,
                       got_codeword));
      checked++;
      line_count[word.line]++;
      if (word.codeword) codeword_count[word.line]++;
      kind_count[word.line][word.kind]++;
      shortening_seen[word.line][word.shortening] = 1'b1;
    endfunction

    // Outputs of this cycle, before this cycle's inputs are applied
    function void check_cycle(longint cycle);
      if (pending.size() > 0 && pending[0].due_cycle == cycle) check_result(pending.pop_front(), cycle);
      else if (vif.out_valid !== 1'b0) fail($sformatf("cycle %0d: out_valid is %b with no result due", cycle, vif.out_valid));
    endfunction

    // Results still in the pipeline are lost, and the next band may start in
    // the first cycle after the reset
    task hold_reset(int cycles);
      dropped += pending.size();
      pending.delete();
      vif.rst_n = 1'b0;
      idle();
      repeat (cycles) begin
        @(negedge vif.clk);
        check_cycle(vif.cycle);
        idle();
      end
      vif.rst_n = 1'b1;
      resets++;
    endtask

    task start_next(ref check_word word);
      word = words.pop_front();
      if (word.reset_cycles > 0 && word.abort_at < 0) hold_reset(word.reset_cycles);
      if (vif.cycle == last_word_cycle + 1) back_to_back++;
    endtask

    // Starts on the falling edge of the first cycle after reset
    task run();
      check_word word = null;
      int index = 0;
      int wait_cycles = words.size() > 0 ? words[0].gap : 0;

      while (words.size() > 0 || word != null || pending.size() > 0) begin
        check_cycle(vif.cycle);

        if (word == null && wait_cycles > 0) begin
          wait_cycles--;
        end else if (word == null && words.size() > 0) begin
          start_next(word);
          index = 0;
        end

        if (word != null && index == word.abort_at) begin
          hold_reset(word.reset_cycles);
          aborted++;
          word = null;
          if (words.size() > 0) begin
            start_next(word);
            index = 0;
          end
        end

        if (word != null && word.pauses && index > 0 && $urandom_range(3, 0) == 0) begin
          idle();
          pause_cycles++;
        end else if (word != null) begin
          drive(word, index);
          index++;
          if (index == word.words(MPAR)) begin
            word.due_cycle = vif.cycle + WCHK_LAT;
            pending.push_back(word);
            last_word_cycle = vif.cycle;
            word = null;
            wait_cycles = words.size() > 0 ? words[0].gap : 0;
          end
        end else begin
          idle();
        end

        @(negedge vif.clk);
      end

      // Idle tail
      repeat (16) begin
        check_cycle(vif.cycle);
        idle();
        @(negedge vif.clk);
      end
    endtask

    function bit every_shortening(line_e line, int limit);
      for (int s = 0; s <= limit; s++) if (!shortening_seen[line][s]) return 0;
      return 1;
    endfunction

    function string summary();
      string text = $sformatf("%0d words checked:", checked);
      for (int line = 0; line < NLINES; line++)
        text = {text, $sformatf(" %s %0d (%0d codewords)", LINE_NAMES[line], line_count[line], codeword_count[line])};
      return {text, $sformatf("; %0d back to back, %0d idle cycles inside a band, %0d resets, %0d bands cut by a reset, ",
                              back_to_back, pause_cycles, resets, aborted), $sformatf(
                  "%0d results lost to a reset", dropped)};
    endfunction
  endclass

endpackage
