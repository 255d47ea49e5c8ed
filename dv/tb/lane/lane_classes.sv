// Bands, stimulus and the checking agent of the lane unit testbench
package lane_tb_pkg;
  import bch_reference_pkg::*;
  `include "ekt_dpi.svh"
  import lane_cube_dpi_pkg::*;

  localparam int NPOS = 128;

  int test_seed = 1;

  function automatic void fail(string message);
    $display("FAIL seed %0d: %s", test_seed, message);
    $fatal(1, "lane mismatch");
  endfunction

  function automatic int pm(bit value);
    return value ? -1 : 1;
  endfunction

  function automatic int magnitude(int value);
    return value < 0 ? -value : value;
  endfunction

  class lane_band;
    int index;
    string kind;
    int q;
    int code;
    int shortening;

    // Word length 128, or 32 (X and Y) and 16 (Z) with code 3. A Z line
    // comes as one valid sample a cycle.
    int length = NPOS;
    bit zband = 0;
    int alpha;
    int coef;
    bit adapt;
    int beta;
    int rp[NPOS];
    bit dold[NPOS];

    // Idle cycles beyond BAND_CYCLES, reset held before the band, and test_en
    int gap = 0;
    int reset_cycles = 0;
    bit test_mode = 0;

    // Syndromes that the code does not use are sent as noise
    bit unused_noise = 0;
    longint start_cycle;

    bit y[NPOS];
    int syn1;
    int syn3;
    int syn5;
    bit parity;
    int least[5];

    // Expected results from the model
    int w[NPOS];
    int v[NPOS];
    bit d[NPOS];
    bit codeword;
    bit changed;
    int ncomp;
    int decision;

    // Where W comes from a competitor and where from beta
    bit from_competitor[NPOS];
    bit from_beta[NPOS];

    // Codeword sent, where the stimulus has one
    bit has_sent = 0;
    bit sent[NPOS];

    // Corners of the model's Chase search in this band
    bit pair_same;
    bit pair_tie;
    bit kept_tie;
    bit all_one;
    bit sent_decided;
    bit least_tie;

    function new(int index, string kind, int q, int code, int shortening);
      this.index = index;
      this.kind = kind;
      this.q = q;
      this.code = code;
      this.shortening = shortening;
    endfunction

    function string describe();
      return $sformatf("band %0d (%s) code %0d n %0d s %0d alpha %0d A %0d adapt %0d beta %0d least {%0d %0d %0d %0d %0d}", index, kind,
                       code, length, shortening, alpha, coef, adapt, beta, least[0], least[1], least[2], least[3], least[4]);
    endfunction

    // Words of the band: m positions a cycle, or one for a Z line
    function int words(int mpar);
      return zband ? length : length / mpar;
    endfunction

    // Component in the band information
    function int comp();
      return length == 32 ? 3 : length == 16 ? 4 : code;
    endfunction

    // Five least reliable, lower position first on ties
    static function void least_positions(const ref int rp[NPOS], int shortening, ref int least[5], input int length = NPOS);
      int chosen[NPOS];
      chosen = '{default: 0};
      for (int i = 0; i < 5; i++) begin
        int best = -1;
        for (int j = shortening; j < length; j++) begin
          if (!chosen[j] && (best < 0 || magnitude(rp[j]) < magnitude(rp[best]))) best = j;
        end
        least[i] = best;
        chosen[best] = 1;
      end
    endfunction

    // Hard decision, syndromes and parity for rcv_info, then the model's results
    function void finish();
      int vmax = (1 << q) - 1;
      bit ref_ok[NPATTERNS];
      int ref_nerr[NPATTERNS];
      int ref_errors[NPATTERNS][3];

      syn1 = 0;
      syn3 = 0;
      syn5 = 0;
      parity = 0;
      for (int j = 0; j < NPOS; j++) begin
        if (j >= length) begin
          rp[j] = 0;
          dold[j] = 0;
          y[j] = 0;
          continue;
        end
        if (rp[j] < -vmax || rp[j] > vmax) fail($sformatf("%s: stimulus R' %0d out of range at %0d", describe(), rp[j], j));
        if (j < shortening && (rp[j] != vmax || dold[j])) fail($sformatf("%s: shortened position %0d not +VMAX", describe(), j));
        y[j] = rp[j] < 0;
        parity ^= y[j];
        if (y[j] && length < NPOS) begin
          syn1 ^= line_math::syndrome(length, j);
        end else if (y[j] && j < 127) begin
          syn1 ^= ekt_dpi_pos_syndrome(j, 1);
          syn3 ^= ekt_dpi_pos_syndrome(j, 3);
          syn5 ^= ekt_dpi_pos_syndrome(j, 5);
        end
      end
      least_positions(rp, shortening, least, length);

      for (int j = 0; j < length; j++) begin
        ekt_dpi_word_rprime(j, rp[j]);
        ekt_dpi_word_dold(j, int'(dold[j]));
      end
      if (length == NPOS) begin
        ekt_dpi_word_decode_coef(q, code, shortening, beta, coef);
      end else begin
        ekt_dpi_word_decode_len(q, code, length, shortening, beta, coef);
      end
      for (int j = 0; j < length; j++) begin
        w[j] = ekt_dpi_word_w(j);
        v[j] = ekt_dpi_word_v(j);
        d[j] = ekt_dpi_word_d(j) != 0;
      end
      codeword = ekt_dpi_word_codeword() != 0;
      changed = ekt_dpi_word_changed() != 0;
      ncomp = ekt_dpi_word_ncomp();
      decision = ekt_dpi_word_decision();

      // Model internals against our reference
      for (int i = 0; i < 5; i++) begin
        if (ekt_dpi_word_least(i) != least[i])
          fail($sformatf("%s: model p%0d is %0d, testbench reference %0d", describe(), i, ekt_dpi_word_least(i), least[i]));
      end
      if (length == NPOS) bch_peterson::decode_patterns(code, shortening, syn1, syn3, syn5, least, ref_ok, ref_nerr, ref_errors);
      else line_math::decode_patterns(length, shortening, syn1, least, ref_ok, ref_nerr, ref_errors);
      for (int n = 0; n < NPATTERNS; n++) begin
        int model_errors[3] = '{-1, -1, -1};
        bit model_ok = ekt_dpi_word_cand_ok(n) != 0;
        int model_nerr = model_ok ? ekt_dpi_word_cand_nerr(n) : 0;
        for (int i = 0; i < model_nerr && i < 3; i++) model_errors[i] = ekt_dpi_word_cand_err(n, i);
        if (set_text(model_ok, model_nerr, model_errors) != set_text(ref_ok[n], ref_nerr[n], ref_errors[n]))
          fail($sformatf("%s pattern %0d: model candidate %s, testbench reference %s", describe(), n,
                         set_text(model_ok, model_nerr, model_errors), set_text(ref_ok[n], ref_nerr[n], ref_errors[n])));
      end
      check_soft_output(ref_ok, ref_nerr, ref_errors);
      check_statistics();
      find_corners();
    endfunction

    // Candidate word of pattern n: y with the pattern's flips and the located errors, parity made even
    function void candidate_word(int n, int nerr, int errors[3], ref bit word[NPOS]);
      bit word_parity = 0;
      int flips[2] = '{PATTERN_FIRST[n], PATTERN_SECOND[n]};
      word = y;
      foreach (flips[f]) if (flips[f] >= 0) word[least[flips[f]]] ^= 1'b1;
      for (int i = 0; i < nerr; i++) word[errors[i]] ^= 1'b1;
      for (int j = 0; j < length - 1; j++) word_parity ^= word[j];
      word[length-1] = word_parity;
    endfunction

    // Corners that the model's candidates and metrics reach, taken pair by
    // pair as a lane with two patterns a cycle sees them. Kept candidates are
    // the best four distinct codewords of the patterns before the pair.
    function void find_corners();
      bit ok[NPATTERNS];
      int metric[NPATTERNS];
      bit words[NPATTERNS][NPOS];
      int kept[$];

      all_one = 1;
      for (int n = 0; n < NPATTERNS; n++) begin
        int errors[3] = '{-1, -1, -1};
        int nerr = 0;
        ok[n] = ekt_dpi_word_cand_ok(n) != 0;
        if (!ok[n]) begin
          all_one = 0;
          continue;
        end
        nerr = ekt_dpi_word_cand_nerr(n);
        for (int i = 0; i < nerr && i < 3; i++) errors[i] = ekt_dpi_word_cand_err(n, i);
        candidate_word(n, nerr, errors, words[n]);
        metric[n] = ekt_dpi_word_cand_metric(n);
        if (n > 0 && words[n] != words[0]) all_one = 0;
      end

      pair_same = 0;
      pair_tie = 0;
      kept_tie = 0;
      for (int pair = 0; pair < NPATTERNS / 2; pair++) begin
        int a = 2 * pair;
        int b = 2 * pair + 1;
        if (ok[a] && ok[b] && words[a] == words[b]) pair_same = 1;
        if (ok[a] && ok[b] && words[a] != words[b] && metric[a] == metric[b]) pair_tie = 1;
        for (int n = a; n <= b; n++)
          if (ok[n]) foreach (kept[i]) if (metric[kept[i]] == metric[n] && words[kept[i]] != words[n]) kept_tie = 1;
        for (int n = a; n <= b; n++) begin
          bit seen = 0;
          if (!ok[n]) continue;
          foreach (kept[i]) if (words[kept[i]] == words[n]) seen = 1;
          if (!seen) kept.push_back(n);
        end
        kept.sort() with (metric[item] * NPATTERNS + item);
        while (kept.size() > 4) void'(kept.pop_back());
      end

      // A position outside the five least with the magnitude of p4 loses on position alone
      least_tie = 0;
      for (int j = shortening; j < length; j++)
        if (!(j inside {least}) && magnitude(rp[j]) == magnitude(rp[least[4]])) least_tie = 1;

      sent_decided = has_sent && codeword;
      if (has_sent) for (int j = 0; j < length; j++) if (d[j] != sent[j]) sent_decided = 0;
    endfunction

    // Band totals of the word statistics against the model's S_C and N_B contributions
    function void check_statistics();
      int wsum = 0;
      int bcount = 0;
      for (int word = 0; word < length; word++) begin
        int word_wsum;
        int word_bcount;
        word_statistics(word, 1, word_wsum, word_bcount);
        wsum += word_wsum;
        bcount += word_bcount;
      end
      if (ekt_dpi_word_wsum() != wsum || ekt_dpi_word_bcount() != bcount)
        fail($sformatf("%s: model |W| sum %0d beta count %0d, testbench reference %0d %0d", describe(), ekt_dpi_word_wsum(),
                       ekt_dpi_word_bcount(), wsum, bcount));
    endfunction

    static function string set_text(bit ok, int nerr, int errors[3]);
      int sorted[$];
      string text = "{";
      if (!ok) return "fail";
      for (int i = 0; i < nerr && i < 3; i++) sorted.push_back(errors[i]);
      sorted.sort();
      foreach (sorted[i]) text = {text, $sformatf(" %0d", sorted[i])};
      return {text, " }"};
    endfunction

    // A x W / 128 rounded half up, saturated, with the sign of W
    function int scale(int extrinsic, int vmax);
      int size = (coef * magnitude(extrinsic) + 64) >> 7;
      if (size > vmax) size = vmax;
      return extrinsic < 0 ? -size : size;
    endfunction

    static function int min_vmax(int size, int vmax);
      return size > vmax ? vmax : size;
    endfunction

    // The word's |W| sum and beta count over its unshortened positions
    function void word_statistics(int word, int mpar, output int wsum, output int bcount);
      wsum   = 0;
      bcount = 0;
      for (int k = 0; k < mpar; k++) begin
        int position = word * mpar + k;
        if (position >= shortening && from_competitor[position]) wsum += magnitude(w[position]);
        if (position >= shortening && from_beta[position]) bcount++;
      end
    endfunction

    // Candidates, decision, soft output and write-back, against the model
    function void check_soft_output(bit ok[NPATTERNS], int nerr[NPATTERNS], int errors[NPATTERNS][3]);
      int vmax = (1 << q) - 1;
      bit words[NPATTERNS][NPOS];
      int metric[NPATTERNS];
      int order[$];
      int distinct[$];
      int ref_w[NPOS];
      int ref_v[NPOS];
      bit ref_d[NPOS];
      bit ref_changed = 0;

      for (int n = 0; n < NPATTERNS; n++) begin
        bit word[NPOS];
        bit word_parity = 0;
        int flips[2] = '{PATTERN_FIRST[n], PATTERN_SECOND[n]};
        if (!ok[n]) continue;
        word = y;
        foreach (flips[f]) if (flips[f] >= 0) word[least[flips[f]]] ^= 1'b1;
        for (int i = 0; i < nerr[n]; i++) word[errors[n][i]] ^= 1'b1;
        for (int j = 0; j < length - 1; j++) word_parity ^= word[j];
        word[length-1] = word_parity;
        metric[n] = 0;
        for (int j = 0; j < NPOS; j++) if (word[j] != y[j]) metric[n] += magnitude(rp[j]);
        words[n] = word;
        order.push_back(n);
      end

      // Sort by metric, then pattern index, keeping the first of each codeword
      order.sort() with (metric[item] * NPATTERNS + item);
      foreach (order[i]) begin
        bit seen = 0;
        foreach (distinct[k]) if (words[distinct[k]] == words[order[i]]) seen = 1;
        if (!seen && distinct.size() < 4) distinct.push_back(order[i]);
      end

      for (int j = 0; j < NPOS; j++) begin
        int wj;
        if (distinct.size() == 0) begin
          ref_d[j] = y[j];
          wj = 0;
        end else begin
          int decided = distinct[0];
          int competitor = -1;
          ref_d[j] = words[decided][j];
          for (int k = 1; k < distinct.size(); k++) begin
            if (competitor < 0 && words[distinct[k]][j] != ref_d[j]) competitor = distinct[k];
          end
          if (competitor >= 0) wj = (metric[competitor] - metric[decided]) * pm(ref_d[j]) - rp[j];
          else wj = beta * pm(ref_d[j]);
          from_competitor[j] = competitor >= 0;
          from_beta[j] = competitor < 0;
        end
        ref_w[j] = wj;
        ref_v[j] = scale(wj, vmax);
        if (coef == 8 * alpha && magnitude(ref_v[j]) != min_vmax((alpha * magnitude(wj) + 8) >> 4, vmax))
          fail($sformatf("%s position %0d: A = 8 alpha gives V %0d, the alpha rule does not", describe(), j, ref_v[j]));
        if (j < shortening) begin
          ref_v[j] = 0;
          ref_d[j] = 0;
        end
        if (ref_d[j] != dold[j]) ref_changed = 1;
      end

      for (int j = 0; j < length; j++) begin
        if (ref_w[j] != w[j] || ref_v[j] != v[j] || ref_d[j] != d[j])
          fail($sformatf("%s position %0d: model W %0d V %0d D %0d, testbench reference W %0d V %0d D %0d", describe(), j, w[j], v[j],
                         d[j], ref_w[j], ref_v[j], ref_d[j]));
      end
      if (codeword != (distinct.size() > 0) || changed != ref_changed)
        fail($sformatf("%s: model codeword %0d changed %0d, testbench reference %0d %0d", describe(), codeword, changed,
                       distinct.size() > 0, ref_changed));
    endfunction
  endclass

  class lane_generator;
    int q;
    int vmax;
    int count = 0;

    // A drawn from 0 to 255 for half the bands, otherwise 8 x alpha
    bit random_coef = 0;

    // Error probabilities in 1/1024
    int noise_levels[6] = '{0, 8, 24, 48, 96, 192};

    function new(int q);
      this.q = q;
      vmax = (1 << q) - 1;
    endfunction

    function int random_shortening();
      case ($urandom_range(7, 0))
        0, 1: return 0;
        2: return 48;
        default: return $urandom_range(48, 0);
      endcase
    endfunction

    function lane_band new_band(string kind, int code, int shortening);
      lane_band band = new(count++, kind, q, code, shortening);
      case ($urandom_range(9, 0))
        0: band.alpha = 0;
        1: band.alpha = 16;
        default: band.alpha = $urandom_range(16, 0);
      endcase
      band.coef = 8 * band.alpha;
      if (random_coef && $urandom_range(1, 0) == 1) begin
        case ($urandom_range(9, 0))
          0: band.coef = 0;
          1: band.coef = 255;
          default: band.coef = $urandom_range(255, 0);
        endcase
      end
      band.adapt = $urandom_range(1, 0);
      case ($urandom_range(9, 0))
        0: band.beta = 0;
        1: band.beta = (1 << (q + 1)) - 1;
        default: band.beta = $urandom_range((1 << (q + 1)) - 1, 0);
      endcase
      for (int j = 0; j < shortening; j++) band.rp[j] = vmax;
      band.unused_noise = $urandom_range(1, 0);
      return band;
    endfunction

    // Old D is y with a few flips, zero where shortened
    function void fill_dold(lane_band band);
      int flip_rate;
      case ($urandom_range(2, 0))
        0: flip_rate = 0;
        1: flip_rate = 16;
        default: flip_rate = 128;
      endcase
      for (int j = 0; j < NPOS; j++) begin
        if (j < band.shortening) band.dold[j] = 0;
        else band.dold[j] = (band.rp[j] < 0) ^ ($urandom_range(1023, 0) < flip_rate);
      end
    endfunction

    function int signed_value(bit value, int size);
      return value ? -size : size;
    endfunction

    function lane_band noisy(int code, int noise);
      int shortening = random_shortening();
      bit word[NPOS];
      lane_band band = new_band($sformatf("noise %0d/1024", noise), code, shortening);
      bch_encoder::random_codeword(code, shortening, word);
      for (int j = shortening; j < NPOS; j++) begin
        if ($urandom_range(1023, 0) < noise) band.rp[j] = signed_value(!word[j], $urandom_range(vmax / 2, 0));
        else band.rp[j] = signed_value(word[j], $urandom_range(vmax, 0));
      end
      fill_dold(band);
      band.finish();
      return band;
    endfunction

    // Every magnitude near VMAX, errors included, for large metrics and W
    function lane_band saturating(int code);
      int shortening = random_shortening();
      bit word[NPOS];
      lane_band band = new_band("near VMAX", code, shortening);
      bch_encoder::random_codeword(code, shortening, word);
      for (int j = shortening; j < NPOS; j++) begin
        bit flip = $urandom_range(1023, 0) < 64;
        band.rp[j] = signed_value(word[j] ^ flip, $urandom_range(vmax, vmax - 3));
      end
      fill_dold(band);
      band.finish();
      return band;
    endfunction

    // Magnitudes from one or two values, so p0..p4 are decided by position
    function lane_band ties(int code);
      int shortening = random_shortening();
      int base = $urandom_range(vmax / 2, 0);
      int spread = $urandom_range(1, 0);
      bit word[NPOS];
      lane_band band = new_band("ties", code, shortening);
      bch_encoder::random_codeword(code, shortening, word);
      for (int j = shortening; j < NPOS; j++) begin
        if ($urandom_range(1023, 0) < 24) band.rp[j] = signed_value(!word[j], base);
        else band.rp[j] = signed_value(word[j], base + spread * $urandom_range(1, 0));
      end
      fill_dold(band);
      band.finish();
      return band;
    endfunction

    // y is a codeword or one flip from it, so every pattern gives the same word and beta is used
    function lane_band clean(int code);
      int shortening = random_shortening();
      bit word[NPOS];
      lane_band band = new_band("one codeword", code, shortening);
      bch_encoder::random_codeword(code, shortening, word);
      for (int j = shortening; j < NPOS; j++) band.rp[j] = signed_value(word[j], $urandom_range(vmax, 1));
      if (code == 0 && $urandom_range(1, 0) == 1) begin
        int position = $urandom_range(NPOS - 1, shortening);
        band.rp[position] = signed_value(!word[position], $urandom_range(1, 0));
      end
      fill_dold(band);
      band.finish();
      return band;
    endfunction

    // Three errors among positions 0 to 126 and one on the parity bit
    function lane_band parity_errors();
      int shortening = random_shortening();
      int positions[$];
      bit word[NPOS];
      lane_band band = new_band("four errors with parity", 0, shortening);
      bch_encoder::random_codeword(0, shortening, word);
      positions.push_back(127);
      while (positions.size() < 4) begin
        int position = $urandom_range(126, shortening);
        if (!(position inside {positions})) positions.push_back(position);
      end
      for (int j = shortening; j < NPOS; j++) begin
        if (j inside {positions}) band.rp[j] = signed_value(!word[j], $urandom_range(vmax / 4, 0));
        else band.rp[j] = signed_value(word[j], $urandom_range(vmax, vmax / 4 + 1));
      end
      band.has_sent = 1;
      band.sent = word;
      fill_dold(band);
      band.finish();
      return band;
    endfunction

    // Codewords c and c + {s0, s1, s2, s3} of the (128,120) code, with y two
    // flips from each. The four positions and one below them are the five
    // least, all at one magnitude, so both codewords have the same metric.
    // Which two of the four y takes from c decides whether the two meet
    // inside one pair of patterns, in successive pairs, or as a repeat of
    // one codeword within a pair.
    function lane_band pair_tie();
      lane_band band;
      for (int attempt = 0; attempt < 50; attempt++) begin
        bit word[NPOS];
        int support[$];
        int taken[$];
        int lowest;
        int faint = $urandom_range(vmax / 4 + 1, 1);
        band = new_band("two codewords at one metric", 2, 0);
        do begin
          int sum = 0;
          support.delete();
          while (support.size() < 3) begin
            int position = $urandom_range(126, 1);
            if (!(position inside {support})) support.push_back(position);
          end
          foreach (support[i]) sum ^= gf_math::syndrome(support[i], 1);
          support.push_back((sum == 0) ? 127 : gf_math::position_of(sum));
          support.sort();
        end while (support[0] == 0);
        case ($urandom_range(2, 0))
          0: taken = '{support[0], support[2]};
          1: taken = '{support[0], support[1]};
          default: taken = '{support[0], support[3]};
        endcase
        lowest = $urandom_range(support[0] - 1, 0);

        bch_encoder::random_codeword(2, 0, word);
        foreach (taken[i]) word[taken[i]] ^= 1'b1;
        for (int j = 0; j < NPOS; j++) begin
          if (j == lowest || j inside {support}) band.rp[j] = signed_value(word[j], faint);
          else band.rp[j] = signed_value(word[j], $urandom_range(vmax, faint + 1));
        end
        fill_dold(band);
        band.finish();
        if (band.pair_tie || band.kept_tie) break;
      end
      return band;
    endfunction

    // We add a full-length codeword whose only one below position 48 is at the hidden position, then flip
    // the hidden position back and one or two positions above 48. The syndromes locate an error at the
    // hidden position while y stays zero where shortened.
    function lane_band shortened_root(int code);
      bit word[NPOS];
      bit offset_word[NPOS];
      int hidden = $urandom_range(47, 0);
      int first = $urandom_range(126, 48);
      int second;
      bit ok_full[NPATTERNS];
      bit ok_short[NPATTERNS];
      int nerr[NPATTERNS];
      int errors[NPATTERNS][3];
      lane_band band = new_band("root in shortened position", code, 48);

      do second = $urandom_range(126, 48); while (second == first);
      bch_encoder::random_codeword(code, 48, word);
      for (int j = 0; j < NPOS; j++) offset_word[j] = (j < 48) ? (j == hidden) : 1'($urandom_range(1, 0));
      bch_encoder::encode(code, offset_word);
      for (int j = 0; j < NPOS; j++) word[j] ^= offset_word[j];
      word[hidden] ^= 1'b1;
      word[first] ^= 1'b1;
      if (code == 0) word[second] ^= 1'b1;

      for (int j = 48; j < NPOS; j++) begin
        if (j == first || (code == 0 && j == second)) band.rp[j] = signed_value(word[j], $urandom_range(2, 0));
        else band.rp[j] = signed_value(word[j], $urandom_range(vmax, 3));
      end
      fill_dold(band);
      band.finish();

      bch_peterson::decode_patterns(code, 0, band.syn1, band.syn3, band.syn5, band.least, ok_full, nerr, errors);
      bch_peterson::decode_patterns(code, 48, band.syn1, band.syn3, band.syn5, band.least, ok_short, nerr, errors);
      if (!ok_full[0] || ok_short[0]) fail($sformatf("%s: stimulus does not place a root at %0d", band.describe(), hidden));
      return band;
    endfunction

    // Errors at low positions that only pattern n (12 to 15) locates, after flipping its two positions
    function lane_band late_low(int code, int pattern);
      bit word[NPOS];
      int least[$];
      int low[$];
      int nlow = 3 - code;
      lane_band band = new_band($sformatf("low errors for pattern %0d", pattern), code, 0);

      bch_encoder::random_codeword(code, 0, word);
      while (least.size() < 5) begin
        int position = $urandom_range(127, 16);
        if (!(position inside {least})) least.push_back(position);
      end
      while (low.size() < nlow) begin
        int position = $urandom_range(15, 0);
        if (!(position inside {low})) low.push_back(position);
      end
      for (int j = 0; j < NPOS; j++) band.rp[j] = signed_value(word[j], $urandom_range(vmax, 6));
      foreach (least[i]) band.rp[least[i]] = signed_value(word[least[i]], i + 1);
      band.rp[least[PATTERN_FIRST[pattern]]] = signed_value(!word[least[PATTERN_FIRST[pattern]]], PATTERN_FIRST[pattern] + 1);
      band.rp[least[PATTERN_SECOND[pattern]]] = signed_value(!word[least[PATTERN_SECOND[pattern]]], PATTERN_SECOND[pattern] + 1);
      foreach (low[i]) band.rp[low[i]] = signed_value(!word[low[i]], $urandom_range(vmax, 6));
      fill_dold(band);
      band.finish();
      return band;
    endfunction

    // Heavy noise, kept only when all 16 patterns fail
    function lane_band no_candidate();
      bit ok[NPATTERNS];
      int nerr[NPATTERNS];
      int errors[NPATTERNS][3];
      for (int attempt = 0; attempt < 1000; attempt++) begin
        int shortening = $urandom_range(48, 0);
        bit word[NPOS];
        int rp[NPOS];
        int least[5];
        int syndromes[3] = '{0, 0, 0};
        bit any = 0;
        bch_encoder::random_codeword(0, shortening, word);
        for (int j = 0; j < NPOS; j++) begin
          if (j < shortening) rp[j] = vmax;
          else if ($urandom_range(1023, 0) < 256) rp[j] = signed_value(!word[j], $urandom_range(vmax, 0));
          else rp[j] = signed_value(word[j], $urandom_range(vmax, 0));
          if (rp[j] < 0 && j < 127) begin
            syndromes[0] ^= gf_math::syndrome(j, 1);
            syndromes[1] ^= gf_math::syndrome(j, 3);
            syndromes[2] ^= gf_math::syndrome(j, 5);
          end
        end
        lane_band::least_positions(rp, shortening, least);
        bch_peterson::decode_patterns(0, shortening, syndromes[0], syndromes[1], syndromes[2], least, ok, nerr, errors);
        foreach (ok[n]) any |= ok[n];
        if (!any) begin
          lane_band band = new_band("no candidate", 0, shortening);
          band.rp = rp;
          fill_dold(band);
          band.finish();
          return band;
        end
      end
      fail("no word without candidates found in 1000 attempts");
      return null;
    endfunction

    // A line of the three-dimensional code: X or Y (length 32, shortened up
    // to 12) or Z (length 16, one sample a cycle)
    function lane_band line(int length, string kind);
      int shortening = 0;
      int noise = noise_levels[$urandom_range(5, 0)];
      int base = $urandom_range(vmax / 2, 0);
      bit word[NPOS];
      lane_band band;
      if (length == 32) begin
        case ($urandom_range(3, 0))
          0: shortening = 0;
          1: shortening = 12;
          default: shortening = $urandom_range(12, 0);
        endcase
      end
      band = new_band($sformatf("%s line, %s", length == 32 ? "X" : "Z", kind), 3, shortening);
      band.length = length;
      band.zband = length == 16;
      line_math::random_codeword(length, shortening, word);
      for (int j = shortening; j < length; j++) begin
        case (kind)
          "one codeword": band.rp[j] = signed_value(word[j], $urandom_range(vmax, 1));
          "near VMAX": band.rp[j] = signed_value(word[j] ^ ($urandom_range(1023, 0) < 64), $urandom_range(vmax, vmax - 3));
          "ties": begin
            if ($urandom_range(1023, 0) < 48) band.rp[j] = signed_value(!word[j], base);
            else band.rp[j] = signed_value(word[j], base + $urandom_range(1, 0));
          end
          default: begin
            if ($urandom_range(1023, 0) < noise) band.rp[j] = signed_value(!word[j], $urandom_range(vmax / 2, 0));
            else band.rp[j] = signed_value(word[j], $urandom_range(vmax, 0));
          end
        endcase
      end
      fill_dold(band);
      for (int j = length; j < NPOS; j++) band.dold[j] = 0;
      band.finish();
      return band;
    endfunction

    function lane_band random_line();
      int length = $urandom_range(1, 0) ? 32 : 16;
      case ($urandom_range(9, 0))
        0: return line(length, "one codeword");
        1: return line(length, "near VMAX");
        2, 3: return line(length, "ties");
        default: return line(length, "noise");
      endcase
    endfunction

    function lane_band random_noisy();
      return noisy($urandom_range(2, 0), noise_levels[$urandom_range(5, 0)]);
    endfunction

    // One band of a kind picked at random
    function lane_band mixed();
      case ($urandom_range(19, 0))
        0: return ties($urandom_range(2, 0));
        1: return clean($urandom_range(2, 0));
        2: return parity_errors();
        3: return shortened_root($urandom_range(1, 0));
        4: return late_low($urandom_range(1, 0), $urandom_range(15, 12));
        5: return no_candidate();
        6: return saturating($urandom_range(2, 0));
        default: return random_noisy();
      endcase
    endfunction
  endclass

  class lane_agent #(
      int MPAR = 8,
      int LLR_WIDTH = 5
  );
    `include "ekt_params.vh"

    virtual lane_if #(.MPAR(MPAR), .LLR_WIDTH(LLR_WIDTH)) vif;
    lane_band bands[$];
    lane_band active[$];
    // Started bands whose receive words are still to come, with the cycle of each one's first word
    lane_band feeding[$];
    longint feed_first[$];
    int gate_slack = 16;
    longint busy_until = -1;
    longint quiet_until = -1;

    // Coverage of the expected results
    int decoded = 0;
    int no_candidate = 0;
    int beta_only = 0;
    int three_competitors = 0;
    int late_decision = 0;
    int changed_words = 0;
    int largest_w = 0;
    int gate_open_cycles = 0;
    int resets = 0;
    int adaptive = 0;
    int stat_words = 0;
    int fine_coef = 0;
    int x_lines = 0;
    int z_lines = 0;
    int pair_same = 0;
    int pair_tie = 0;
    int kept_tie = 0;
    int all_one = 0;
    int sent_decided = 0;
    int least_tie = 0;

    function new(virtual lane_if #(.MPAR(MPAR), .LLR_WIDTH(LLR_WIDTH)) vif);
      this.vif = vif;
    endfunction

    function void idle_receive();
      vif.rcv_valid = 1'b0;
      vif.rcv_first = 1'b0;
      vif.rcv_last = 1'b0;
      vif.rcv_mask = MPAR'($urandom);
      for (int k = 0; k < MPAR; k++) vif.rcv_rp[k*RP_W+:RP_W] = RP_W'($urandom);
      for (int i = 0; i < BAND_INFO_W; i++) vif.rcv_info[i] = 1'($urandom);
    endfunction

    function void idle_emit();
      vif.emit_valid = 1'b0;
      vif.emit_mask = MPAR'($urandom);
      for (int k = 0; k < MPAR; k++) vif.emit_rp[k*RP_W+:RP_W] = RP_W'($urandom);
      vif.emit_dold = MPAR'($urandom);
    endfunction

    // Position of sample k of word n, and whether the sample is valid
    function int sample_position(lane_band band, int word, int k);
      return band.zband ? word : word * MPAR + k;
    endfunction

    function bit sample_valid(lane_band band, int word, int k);
      return !band.zband || (word % MPAR) == k;
    endfunction

    function logic [MPAR-1:0] sample_mask(lane_band band, int word);
      logic [MPAR-1:0] mask;
      for (int k = 0; k < MPAR; k++) mask[k] = sample_valid(band, word, k);
      return mask;
    endfunction

    function void drive_receive(lane_band band, int word);
      vif.rcv_valid = 1'b1;
      vif.rcv_first = word == 0;
      vif.rcv_last = word == band.words(MPAR) - 1;
      vif.rcv_mask = sample_mask(band, word);
      for (int k = 0; k < MPAR; k++) begin
        if (sample_valid(band, word, k)) vif.rcv_rp[k*RP_W+:RP_W] = RP_W'(band.rp[sample_position(band, word, k)]);
        else vif.rcv_rp[k*RP_W+:RP_W] = RP_W'($urandom);
      end
      if (word == 0) begin
        vif.rcv_info = '0;
        vif.rcv_info[BI_S1_LSB+:7] = 7'(band.syn1);
        vif.rcv_info[BI_S3_LSB+:7] = 7'(band.syn3);
        vif.rcv_info[BI_S5_LSB+:7] = 7'(band.syn5);
        if (band.unused_noise && band.code >= 1 && band.code <= 2) vif.rcv_info[BI_S5_LSB+:7] = 7'($urandom);
        if (band.unused_noise && band.code == 2) vif.rcv_info[BI_S3_LSB+:7] = 7'($urandom);
        vif.rcv_info[BI_PAR_BIT] = band.parity;
        vif.rcv_info[BI_COMP_LSB+:`EKT_COMP_W] = `EKT_COMP_W'(band.comp());
        vif.rcv_info[BI_SHORT_LSB+:6] = 6'(band.shortening);
        vif.rcv_info[BI_COEF_LSB+:`EKT_COEF_W] = `EKT_COEF_W'(band.coef);
        vif.rcv_info[BI_ADAPT_BIT] = band.adapt;
        vif.rcv_info[BI_BETA_LSB+:BETA_W] = BETA_W'(band.beta);
      end else begin
        for (int i = 0; i < BAND_INFO_W; i++) vif.rcv_info[i] = 1'($urandom);
      end
    endfunction

    function void drive_emit(lane_band band, int word);
      vif.emit_valid = 1'b1;
      vif.emit_mask = sample_mask(band, word);
      for (int k = 0; k < MPAR; k++) begin
        if (sample_valid(band, word, k)) begin
          vif.emit_rp[k*RP_W+:RP_W] = RP_W'(band.rp[sample_position(band, word, k)]);
          vif.emit_dold[k] = band.dold[sample_position(band, word, k)];
        end else begin
          vif.emit_rp[k*RP_W+:RP_W] = RP_W'($urandom);
          vif.emit_dold[k] = 1'($urandom);
        end
      end
    endfunction

    function void note_coverage(lane_band band);
      decoded++;
      if (!band.codeword) no_candidate++;
      else if (band.ncomp == 0) beta_only++;
      if (band.ncomp == 3) three_competitors++;
      if (band.codeword && band.decision >= 12) late_decision++;
      if (band.changed) changed_words++;
      if (band.adapt) adaptive++;
      if (band.coef % 8 != 0) fine_coef++;
      if (band.length == 32) x_lines++;
      if (band.length == 16) z_lines++;
      if (band.pair_same) pair_same++;
      if (band.pair_tie) pair_tie++;
      if (band.kept_tie) kept_tie++;
      if (band.all_one) all_one++;
      if (band.sent_decided) sent_decided++;
      if (band.least_tie) least_tie++;
      foreach (band.w[j]) if (magnitude(band.w[j]) > largest_w) largest_w = magnitude(band.w[j]);
    endfunction

    function void check_word(lane_band band, int word, longint cycle);
      string where = $sformatf("%s word %0d cycle %0d", band.describe(), word, cycle);
      if (vif.out_valid !== 1'b1) fail($sformatf("%s: out_valid is %b", where, vif.out_valid));
      if (vif.out_first !== (word == 0)) fail($sformatf("%s: out_first is %b", where, vif.out_first));
      if (vif.out_last !== (word == band.words(MPAR) - 1)) fail($sformatf("%s: out_last is %b", where, vif.out_last));
      for (int k = 0; k < MPAR; k++) begin
        int position = sample_position(band, word, k);
        int got_w = int'($signed(vif.out_w[k*W_W+:W_W]));
        int got_v = int'($signed(vif.out_v[k*V_W+:V_W]));
        int got_d = int'(vif.out_d[k]);
        if (!sample_valid(band, word, k)) continue;
        if (got_w != band.w[position] || got_v != band.v[position] || got_d != int'(band.d[position]))
          fail($sformatf("%s position %0d: expected W %0d V %0d D %0d, got W %0d V %0d D %0d", where, position, band.w[position],
                         band.v[position], band.d[position], got_w, got_v, got_d));
      end
      begin
        int wsum = 0;
        int bcount = 0;
        if (band.adapt) begin
          for (int k = 0; k < MPAR; k++) begin
            int position = sample_position(band, word, k);
            if (!sample_valid(band, word, k) || position < band.shortening) continue;
            if (band.from_competitor[position]) wsum += magnitude(band.w[position]);
            if (band.from_beta[position]) bcount++;
          end
        end
        if (int'(vif.out_wsum) != wsum || int'(vif.out_bcount) != bcount)
          fail($sformatf("%s: expected |W| sum %0d beta count %0d, got %0d %0d", where, wsum, bcount, vif.out_wsum,
                         vif.out_bcount));
        if (band.adapt && wsum > 0) stat_words++;
      end
      if (word == band.words(MPAR) - 1 && (vif.out_codeword !== band.codeword || vif.out_changed !== band.changed))
        fail($sformatf("%s: expected codeword %0d changed %0d, got %b %b", where, band.codeword, band.changed, vif.out_codeword,
                       vif.out_changed));
    endfunction

    // Outputs of this cycle, before this cycle's inputs are applied
    function void check_cycle(longint cycle);
      bit expected = 0;
      while (active.size() > 0 && cycle > active[0].start_cycle + LANE_EMIT_OFS + LANE_EMIT_LAT + active[0].words(MPAR) - 1)
        void'(active.pop_front());
      foreach (active[i]) begin
        longint word = cycle - (active[i].start_cycle + LANE_EMIT_OFS + LANE_EMIT_LAT);
        if (word >= 0 && word < active[i].words(MPAR)) begin
          check_word(active[i], int'(word), cycle);
          expected = 1;
        end
      end
      if (!expected && vif.out_valid !== 1'b0) fail($sformatf("cycle %0d: out_valid is %b with no word due", cycle, vif.out_valid));
      if (!expected && (vif.out_wsum !== '0 || vif.out_bcount !== '0))
        fail($sformatf("cycle %0d: word statistics %0d %0d with no word due", cycle, vif.out_wsum, vif.out_bcount));

      if (vif.gate_rcv_en || vif.gate_proc_en || vif.gate_emit_en) gate_open_cycles++;
      if (cycle > busy_until && cycle > quiet_until && !vif.test_en &&
          (vif.gate_rcv_en !== 1'b0 || vif.gate_proc_en !== 1'b0 || vif.gate_emit_en !== 1'b0))
        fail($sformatf("cycle %0d: no band in the lane since cycle %0d, gate enables rcv %b proc %b emit %b", cycle,
                       busy_until - gate_slack, vif.gate_rcv_en, vif.gate_proc_en, vif.gate_emit_en));
    endfunction

    // Every band in flight is lost. The gate enables must be forced on from the second reset cycle, so that
    // gated flops see their synchronous reset.
    task hold_reset(int cycles);
      vif.rst_n = 1'b0;
      idle_receive();
      idle_emit();
      active.delete();
      feeding.delete();
      feed_first.delete();
      for (int i = 0; i < cycles; i++) begin
        @(negedge vif.clk);
        if (i > 0 && (vif.gate_rcv_en !== 1'b1 || vif.gate_proc_en !== 1'b1 || vif.gate_emit_en !== 1'b1))
          fail($sformatf("cycle %0d: gate enables rcv %b proc %b emit %b in reset", vif.cycle, vif.gate_rcv_en,
                         vif.gate_proc_en, vif.gate_emit_en));
        idle_receive();
        idle_emit();
      end
      vif.rst_n = 1'b1;
      quiet_until = vif.cycle + gate_slack;
    endtask

    // Cycles from a band's start to its first receive word: a band of whole words comes RCV_LATE late
    function int lead_of(lane_band band);
      return band.zband ? 0 : RCV_LATE;
    endfunction

    // Starts on the falling edge of the first cycle after reset
    task run();
      longint next_start = vif.cycle + (bands.size() > 0 ? bands[0].gap : 0);
      feeding.delete();
      feed_first.delete();
      while (bands.size() > 0 || feeding.size() > 0 || active.size() > 0) begin
        check_cycle(vif.cycle);

        if (bands.size() > 0 && vif.cycle >= next_start) begin
          lane_band band = bands.pop_front();
          longint first;
          int span;
          if (band.reset_cycles > 0) begin
            hold_reset(band.reset_cycles);
            check_cycle(vif.cycle);
            resets++;
          end
          if (vif.test_en && !band.test_mode) quiet_until = vif.cycle + LANE_EMIT_OFS + LANE_EMIT_LAT + BAND_READS + gate_slack;
          vif.test_en = band.test_mode;
          band.start_cycle = vif.cycle;
          first = vif.cycle + lead_of(band);
          feeding.push_back(band);
          feed_first.push_back(first);
          busy_until = band.start_cycle + LANE_EMIT_OFS + LANE_EMIT_LAT + BAND_READS - 1 + gate_slack;
          active.push_back(band);
          note_coverage(band);

          // A Z band at m = 16 reads for longer than the band period, and first words keep the same
          // spacing as band starts, as the sequencer keeps them
          span = (BAND_CYCLES > band.words(MPAR)) ? BAND_CYCLES : band.words(MPAR);
          next_start = vif.cycle + span;
          if (bands.size() > 0) begin
            next_start += bands[0].gap;
            if (next_start + lead_of(bands[0]) < first + span) next_start = first + span - lead_of(bands[0]);
          end
        end

        if (feeding.size() > 0 && vif.cycle >= feed_first[0]) begin
          int word = int'(vif.cycle - feed_first[0]);
          drive_receive(feeding[0], word);
          if (word == feeding[0].words(MPAR) - 1) begin
            void'(feeding.pop_front());
            void'(feed_first.pop_front());
          end
        end else idle_receive();

        idle_emit();
        foreach (active[i]) begin
          longint word = vif.cycle - (active[i].start_cycle + LANE_EMIT_OFS);
          if (word >= 0 && word < active[i].words(MPAR)) drive_emit(active[i], int'(word));
        end

        @(negedge vif.clk);
      end
      if (vif.test_en) quiet_until = vif.cycle + gate_slack;
      vif.test_en = 1'b0;

      // Idle tail, where every gate must close
      repeat (gate_slack + 48) begin
        check_cycle(vif.cycle);
        idle_receive();
        idle_emit();
        @(negedge vif.clk);
      end
    endtask

    function string summary();
      return $sformatf({"%0d bands: %0d without candidate, %0d with beta only, %0d with three competitors, ",
                        "%0d decided by pattern 12 to 15, %0d changed, largest |W| %0d; %0d resets, ",
                        "%0d cycles with a gate open; %0d adaptive, %0d words with a |W| sum, %0d with A not a ",
                        "multiple of 8; %0d X and %0d Z lines"}, decoded, no_candidate, beta_only, three_competitors, late_decision, changed_words,
                       largest_w, resets, gate_open_cycles, adaptive, stat_words, fine_coef, x_lines, z_lines);
    endfunction

    function string corner_summary();
      return $sformatf({"corners: %0d with a pair of one codeword, %0d with a tie inside a pair, %0d with a tie against a ",
                        "kept candidate, %0d with all 16 patterns one codeword, %0d with four errors and parity corrected, ",
                        "%0d with a tie at the fifth least"}, pair_same, pair_tie, kept_tie, all_one, sent_decided, least_tie);
    endfunction
  endclass

endpackage
