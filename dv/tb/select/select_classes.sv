// Bands of candidates for select and the reference result of each
package select_tb_pkg;

  localparam int N = 128;
  localparam int NPAT = 16;
  localparam int NLEAST = 5;
  localparam int NCOMP = 3;
  localparam int COMP_T3 = 0;
  localparam int COMP_T2 = 1;
  localparam int COMP_T1 = 2;
  localparam int COMP_X = 3;
  localparam int COMP_Z = 4;

  // Flipped least-reliable indices of each pattern, as the algorithm chapter
  // lists them (-1 for none)
  function automatic void pattern_flips(input int pattern, output int first, output int second);
    int table_first[NPAT] = '{-1, 0, 1, 2, 3, 4, 0, 0, 0, 0, 1, 1, 1, 2, 2, 3};
    int table_second[NPAT] = '{-1, -1, -1, -1, -1, -1, 1, 2, 3, 4, 2, 3, 4, 3, 4, 4};
    first  = table_first[pattern];
    second = table_second[pattern];
  endfunction

  function automatic int word_length(int comp);
    if (comp == COMP_X) return 32;
    if (comp == COMP_Z) return 16;
    return N;
  endfunction

  function automatic int correctable(int comp);
    if (comp == COMP_T3) return 3;
    if (comp == COMP_T2) return 2;
    return 1;
  endfunction

  // One band as select sees it: the context that receive holds for it, the
  // magnitude bank, and the 16 candidates of algebraic in pattern order
  class select_band;
    string kind;
    int comp;
    int n;
    int shortening;
    int parity;
    int coef;
    int adapt;
    int beta;
    int mag[N];
    int least_pos[NLEAST];
    int ok[NPAT];
    int nerr[NPAT];
    int err[NPAT][NCOMP];
  endclass

  // The result emit reads, filled by the reference
  class select_expect;
    int has;
    bit [N-1:0] mask;
    int pick[N];
    int competitors;
    int delta[NCOMP];
    // Cases met while the candidates were taken in pattern order
    int pair_same;
    int pair_tie;
    int kept_tie;
    int invalid;
    int duplicates;
    int distinct;
  endclass

  // The select rules of the algorithm chapter, one candidate at a time in
  // pattern order. Every distinct codeword is listed with its lowest pattern,
  // and the list is sorted by metric with ties in pattern order at the end.
  class select_reference;

    static function bit [N-1:0] change_mask(select_band band, int pattern);
      bit [N-1:0] change;
      int first;
      int second;
      int flip[2];
      change = '0;
      pattern_flips(pattern, first, second);
      flip[0] = first;
      flip[1] = second;
      // A flip of position n-1 changes the parity only, which is recomputed
      foreach (flip[i]) begin
        if (flip[i] >= 0 && band.least_pos[flip[i]] != band.n - 1) change[band.least_pos[flip[i]]] ^= 1'b1;
      end
      for (int i = 0; i < band.nerr[pattern]; i++) change[band.err[pattern][i]] ^= 1'b1;
      change[band.n-1] = 1'b0;
      change[band.n-1] = band.parity ^ (^change);
      return change;
    endfunction

    static function int metric(select_band band, bit [N-1:0] change);
      int sum = 0;
      for (int j = 0; j < N; j++) if (change[j]) sum += band.mag[j];
      return sum;
    endfunction

    static function select_expect result(select_band band);
      select_expect wanted = new();
      bit [N-1:0] masks[$];
      int metrics[$];
      int order[$];
      int patterns[$];
      bit [N-1:0] pattern_mask[NPAT];
      int pattern_metric[NPAT];

      for (int p = 0; p < NPAT; p++) begin
        bit seen = 1'b0;
        if (!band.ok[p]) begin
          wanted.invalid++;
          continue;
        end
        pattern_mask[p] = change_mask(band, p);
        pattern_metric[p] = metric(band, pattern_mask[p]);
        if (p % 2 == 1 && band.ok[p-1]) begin
          if (pattern_mask[p] == pattern_mask[p-1]) wanted.pair_same++;
          else if (pattern_metric[p] == pattern_metric[p-1]) wanted.pair_tie++;
        end
        foreach (masks[i]) begin
          if (masks[i] == pattern_mask[p]) seen = 1'b1;
        end
        if (seen) begin
          wanted.duplicates++;
          continue;
        end
        foreach (metrics[i]) begin
          if (metrics[i] == pattern_metric[p] && patterns[i] < p - p % 2) begin
            wanted.kept_tie++;
            break;
          end
        end
        masks.push_back(pattern_mask[p]);
        metrics.push_back(pattern_metric[p]);
        patterns.push_back(p);
      end

      // Stable order by metric: on equal metrics the earlier pattern first
      for (int i = 0; i < masks.size(); i++) order.push_back(i);
      for (int i = 1; i < order.size(); i++) begin
        for (int j = i; j > 0 && metrics[order[j]] < metrics[order[j-1]]; j--) begin
          int swap = order[j];
          order[j] = order[j-1];
          order[j-1] = swap;
        end
      end

      wanted.distinct = masks.size();
      wanted.has = masks.size() != 0;
      wanted.competitors = (masks.size() > NCOMP + 1) ? NCOMP : ((masks.size() > 0) ? masks.size() - 1 : 0);
      wanted.mask = wanted.has ? masks[order[0]] : '0;
      for (int k = 0; k < wanted.competitors; k++) begin
        wanted.delta[k] = metrics[order[k+1]] - metrics[order[0]];
      end
      for (int j = 0; j < N; j++) begin
        wanted.pick[j] = 0;
        for (int k = wanted.competitors - 1; k >= 0; k--) begin
          if (masks[order[k+1]][j] != wanted.mask[j]) wanted.pick[j] = k + 1;
        end
      end
      return wanted;
    endfunction
  endclass

  // Random bands. Each band draws a few target codewords, and a pattern
  // gives a target when the located errors that reach it from its flips are
  // few enough for the component, so pairs often share one codeword.
  class select_generator;
    int vmax;
    int force_comp;

    function new(int vmax);
      this.vmax = vmax;
      force_comp = -1;
    endfunction

    function int pick_unique(ref int used[$], input int low, input int high);
      int value;
      do value = low + int'($urandom_range(high - low)); while (value inside {used});
      used.push_back(value);
      return value;
    endfunction

    // Located errors that turn the pattern's flips into the target change
    function bit reach(select_band band, int pattern, bit [N-1:0] target, output int errors[$]);
      bit [N-1:0] change = target;
      int first;
      int second;
      pattern_flips(pattern, first, second);
      if (first >= 0 && band.least_pos[first] != band.n - 1) change[band.least_pos[first]] ^= 1'b1;
      if (second >= 0 && band.least_pos[second] != band.n - 1) change[band.least_pos[second]] ^= 1'b1;
      errors.delete();
      for (int j = 0; j < band.n - 1; j++) if (change[j]) errors.push_back(j);
      errors.shuffle();
      return errors.size() <= correctable(band.comp);
    endfunction

    function void set_candidate(select_band band, int pattern, int errors[$]);
      band.ok[pattern] = 1;
      band.nerr[pattern] = errors.size();
      for (int i = 0; i < NCOMP; i++) begin
        band.err[pattern][i] = (i < errors.size()) ? errors[i] : int'($urandom_range(N - 1));
      end
    endfunction

    function void set_failed(select_band band, int pattern);
      band.ok[pattern] = 0;
      band.nerr[pattern] = int'($urandom_range(3));
      for (int i = 0; i < NCOMP; i++) band.err[pattern][i] = int'($urandom_range(N - 1));
    endfunction

    function select_band next();
      select_band band = new();
      int used[$];
      bit [N-1:0] targets[$];
      int roll = int'($urandom_range(99));
      int ntargets;
      int top;
      int fail_percent;
      int same_percent;

      band.kind = (roll < 40) ? "mixed" : (roll < 60) ? "ties" : (roll < 72) ? "beta" :
          (roll < 80) ? "failed" : (roll < 90) ? "pairs" : "fresh";
      band.comp = (force_comp >= 0) ? force_comp : int'($urandom_range(COMP_Z));
      band.n = word_length(band.comp);
      if (band.comp == COMP_Z) band.shortening = 0;
      else if (band.comp == COMP_X) band.shortening = ($urandom_range(3) == 0) ? 0 : int'($urandom_range(12));
      else band.shortening = ($urandom_range(3) == 0) ? 0 : int'($urandom_range(48));
      band.parity = int'($urandom_range(1));
      band.coef = int'($urandom_range(255));
      band.adapt = int'($urandom_range(1));
      band.beta = int'($urandom_range(vmax));

      // Small magnitudes make metric ties common
      top = (band.kind == "ties" || $urandom_range(3) == 0) ? 2 : vmax;
      for (int j = 0; j < N; j++) begin
        if (j >= band.n) band.mag[j] = 0;
        else if (j < band.shortening) band.mag[j] = vmax;
        else band.mag[j] = int'($urandom_range(top));
      end

      // Least reliable positions, the parity position among them now and then
      used.delete();
      for (int i = 0; i < NLEAST; i++) begin
        band.least_pos[i] = (i == 4 && $urandom_range(3) == 0 && !((band.n - 1) inside {used})) ?
            band.n - 1 : pick_unique(used, band.shortening, band.n - 1);
        if (!(band.least_pos[i] inside {used})) used.push_back(band.least_pos[i]);
      end
      band.least_pos.shuffle();

      // Target codewords as changes inside 0 to n-2
      ntargets = (band.kind == "beta") ? 1 : 1 + int'($urandom_range(5));
      for (int t = 0; t < ntargets; t++) begin
        int size = int'($urandom_range((band.kind == "beta") ? 1 : 3));
        bit [N-1:0] change = '0;
        used.delete();
        for (int i = 0; i < size; i++) begin
          change[(i < 2 && $urandom_range(1)) ? band.least_pos[$urandom_range(NLEAST - 1)] :
                 pick_unique(used, band.shortening, band.n - 2)] = 1'b1;
        end
        change[band.n-1] = 1'b0;
        targets.push_back(change);
      end

      fail_percent = (band.kind == "failed") ? 100 : (band.kind == "beta") ? 0 : 15;
      same_percent = (band.kind == "pairs") ? 90 : 40;
      for (int p = 0; p < NPAT; p++) begin
        int errors[$];
        bit placed = 1'b0;
        if ($urandom_range(99) < fail_percent) begin
          set_failed(band, p);
          continue;
        end
        if (band.kind == "fresh") begin
          int count = int'($urandom_range(correctable(band.comp)));
          used.delete();
          for (int i = 0; i < count; i++) errors.push_back(pick_unique(used, band.shortening, band.n - 2));
          set_candidate(band, p, errors);
          continue;
        end
        // The odd pattern of a pair tries the even one's codeword first
        if (p % 2 == 1 && band.ok[p-1] && $urandom_range(99) < same_percent) begin
          bit [N-1:0] target = select_reference::change_mask(band, p - 1);
          target[band.n-1] = 1'b0;
          if (reach(band, p, target, errors)) begin
            set_candidate(band, p, errors);
            placed = 1'b1;
          end
        end
        for (int attempt = 0; attempt < 4 && !placed; attempt++) begin
          if (reach(band, p, targets[$urandom_range(targets.size() - 1)], errors)) begin
            set_candidate(band, p, errors);
            placed = 1'b1;
          end
        end
        if (!placed) set_failed(band, p);
      end
      return band;
    endfunction
  endclass

endpackage
