// GF(2^7) arithmetic, Peterson decoding and BCH encoding for the testbenches
package bch_reference_pkg;

  localparam int FIELD_ORDER = 127;
  localparam int NPATTERNS = 16;

  // Positions flipped by each test pattern, as indices into p0..p4
  localparam int PATTERN_FIRST[NPATTERNS] = '{-1, 0, 1, 2, 3, 4, 0, 0, 0, 0, 1, 1, 1, 2, 2, 3};
  localparam int PATTERN_SECOND[NPATTERNS] = '{-1, -1, -1, -1, -1, -1, 1, 2, 3, 4, 2, 3, 4, 3, 4, 4};

  class gf_math;
    static int exp_table[FIELD_ORDER];
    static int log_table[128];
    static bit tables_built = 0;

    static function void build_tables();
      int element = 1;
      if (tables_built) return;
      for (int e = 0; e < FIELD_ORDER; e++) begin
        exp_table[e] = element;
        log_table[element] = e;
        element = element << 1;
        if ((element & 'h80) != 0) element = element ^ 'h83;
      end
      tables_built = 1;
    endfunction

    // Shift-and-add product, independent of the tables
    static function int mul(int a, int b);
      int product = 0;
      for (int i = 0; i < 7; i++) begin
        if (((b >> i) & 1) != 0) product = product ^ a;
        a = a << 1;
        if ((a & 'h80) != 0) a = a ^ 'h83;
      end
      return product;
    endfunction

    static function int alpha_power(int e);
      build_tables();
      e = e % FIELD_ORDER;
      if (e < 0) e = e + FIELD_ORDER;
      return exp_table[e];
    endfunction

    static function int log(int x);
      build_tables();
      return log_table[x];
    endfunction

    static function int inv(int x);
      return alpha_power(FIELD_ORDER - log(x));
    endfunction

    static function int cube(int x);
      return mul(mul(x, x), x);
    endfunction

    static function int syndrome(int position, int power);
      return alpha_power(power * (126 - position));
    endfunction

    static function int position_of(int locator);
      return 126 - log(locator);
    endfunction
  endclass

  class bch_peterson;

    // Exhaustive root search, independent of the table method in the RTL
    static function int find_roots(int degree, int c1, int c2, int c3, ref int roots[3]);
      int count = 0;
      for (int x = 1; x < 128; x++) begin
        int value;
        int x2 = gf_math::mul(x, x);
        if (degree == 3) value = gf_math::mul(x2, x) ^ gf_math::mul(c1, x2) ^ gf_math::mul(c2, x) ^ c3;
        else value = x2 ^ gf_math::mul(c1, x) ^ c2;
        if (value == 0 && count < 3) begin
          roots[count] = x;
          count++;
        end
      end
      return count;
    endfunction

    // Peterson decoding of one syndrome set
    static function bit decode(int t, int shortening, int s1, int s3, int s5, ref int nerr, ref int errors[3]);
      int roots[3];
      int locators[3];
      int count = 0;
      int delta;
      int sigma2;
      int sigma3;

      nerr = 0;
      errors = '{-1, -1, -1};
      if (t == 1) begin
        if (s1 != 0) begin
          locators[0] = s1;
          count = 1;
        end
      end else if (t == 2) begin
        delta = gf_math::cube(s1) ^ s3;
        if (s1 == 0) begin
          if (s3 != 0) return 0;
        end else if (delta == 0) begin
          locators[0] = s1;
          count = 1;
        end else begin
          sigma2 = gf_math::mul(delta, gf_math::inv(s1));
          if (find_roots(2, s1, sigma2, 0, roots) != 2) return 0;
          locators = roots;
          count = 2;
        end
      end else begin
        delta = gf_math::cube(s1) ^ s3;
        if (delta == 0) begin
          if (s1 == 0 && s3 == 0 && s5 == 0) count = 0;
          else if (s1 != 0 && s5 == gf_math::mul(gf_math::mul(gf_math::cube(s1), s1), s1)) begin
            locators[0] = s1;
            count = 1;
          end else return 0;
        end else begin
          sigma2 = gf_math::mul(gf_math::mul(gf_math::mul(s1, s1), s3) ^ s5, gf_math::inv(delta));
          sigma3 = delta ^ gf_math::mul(s1, sigma2);
          if (sigma3 != 0) begin
            if (find_roots(3, s1, sigma2, sigma3, roots) != 3) return 0;
            count = 3;
          end else if (sigma2 != 0) begin
            if (find_roots(2, s1, sigma2, 0, roots) != 2) return 0;
            count = 2;
          end else return 0;
          locators = roots;
        end
      end

      for (int i = 0; i < count; i++) begin
        errors[i] = gf_math::position_of(locators[i]);
        if (errors[i] < shortening) return 0;
      end
      nerr = count;
      return 1;
    endfunction

    // All 16 test patterns
    static function void decode_patterns(int code, int shortening, int s1, int s3, int s5, int least[5], ref bit ok[NPATTERNS],
                                         ref int nerr[NPATTERNS], ref int errors[NPATTERNS][3]);
      int t = 3 - code;
      for (int n = 0; n < NPATTERNS; n++) begin
        int z1 = s1;
        int z3 = s3;
        int z5 = s5;
        int located[3];
        int count;
        int flips[2] = '{PATTERN_FIRST[n], PATTERN_SECOND[n]};
        foreach (flips[f]) begin
          if (flips[f] >= 0 && least[flips[f]] < 127) begin
            z1 = z1 ^ gf_math::syndrome(least[flips[f]], 1);
            z3 = z3 ^ gf_math::syndrome(least[flips[f]], 3);
            z5 = z5 ^ gf_math::syndrome(least[flips[f]], 5);
          end
        end
        ok[n] = decode(t, shortening, z1, z3, z5, count, located);
        nerr[n] = ok[n] ? count : 0;
        errors[n] = located;
      end
    endfunction
  endclass

  class bch_encoder;

    // Product of (x + alpha^e) over the cyclotomic cosets of 1, 3 and 5, first t of them
    static function void generator(int t, ref bit poly[22]);
      int coefficient[22];
      int bases[3] = '{1, 3, 5};
      int degree = 0;
      coefficient = '{default: 0};
      coefficient[0] = 1;
      for (int b = 0; b < t; b++) begin
        int e = bases[b];
        for (int c = 0; c < 7; c++) begin
          int root = gf_math::alpha_power(e);
          for (int i = degree + 1; i > 0; i--) coefficient[i] = coefficient[i-1] ^ gf_math::mul(coefficient[i], root);
          coefficient[0] = gf_math::mul(coefficient[0], root);
          degree++;
          e = (2 * e) % FIELD_ORDER;
        end
      end
      foreach (poly[i]) begin
        if (coefficient[i] > 1) $fatal(1, "generator coefficient %0d is %0d, not binary", i, coefficient[i]);
        poly[i] = coefficient[i][0];
      end
    endfunction

    // Fills positions k to 127 of a word whose information positions 0 to k-1 are set
    static function void encode(int code, ref bit word[128]);
      int t = 3 - code;
      int nparity = 7 * t;
      int k = FIELD_ORDER - nparity;
      bit poly[22];
      bit dividend[FIELD_ORDER];
      bit parity = 0;

      generator(t, poly);
      dividend = '{default: 0};
      for (int j = 0; j < k; j++) dividend[126-j] = word[j];
      for (int degree = 126; degree >= nparity; degree--) begin
        if (dividend[degree]) begin
          for (int i = 0; i <= nparity; i++) dividend[degree-nparity+i] ^= poly[i];
        end
      end
      for (int j = k; j < FIELD_ORDER; j++) word[j] = dividend[126-j];
      for (int j = 0; j < FIELD_ORDER; j++) parity ^= word[j];
      word[127] = parity;
    endfunction

    // Random information, zero below the shortening
    static function void random_codeword(int code, int shortening, ref bit word[128]);
      for (int j = 0; j < 128; j++) word[j] = (j >= shortening) ? 1'($urandom_range(1, 0)) : 1'b0;
      encode(code, word);
    endfunction

    static function bit is_codeword(int code, const ref bit word[128]);
      int syndromes[3] = '{0, 0, 0};
      int powers[3] = '{1, 3, 5};
      bit parity = 0;
      for (int j = 0; j < 128; j++) begin
        parity ^= word[j];
        if (word[j] && j < FIELD_ORDER) foreach (powers[i]) syndromes[i] ^= gf_math::syndrome(j, powers[i]);
      end
      for (int i = 0; i < 3 - code; i++) if (syndromes[i] != 0) return 0;
      return !parity;
    endfunction
  endclass

  // GF(2^5) on x^5 + x^2 + 1 and GF(2^4) on x^4 + x + 1 for the lines of the
  // three-dimensional code, chosen by the line length 32 or 16
  class line_math;
    static int exp_table[2][31];
    static int log_table[2][32];
    static bit tables_built = 0;

    static function int field(int length);
      return length == 32 ? 0 : 1;
    endfunction

    static function void build_tables();
      int widths[2] = '{5, 4};
      int polys[2] = '{'h25, 'h13};
      if (tables_built) return;
      for (int f = 0; f < 2; f++) begin
        int element = 1;
        int order = (1 << widths[f]) - 1;
        for (int e = 0; e < order; e++) begin
          exp_table[f][e] = element;
          log_table[f][element] = e;
          element = element << 1;
          if ((element >> widths[f]) != 0) element = element ^ polys[f];
        end
      end
      tables_built = 1;
    endfunction

    // S1 term of position pos, which holds x^(n-2-pos); nothing for the parity bit
    static function int syndrome(int length, int pos);
      build_tables();
      if (pos >= length - 1) return 0;
      return exp_table[field(length)][length - 2 - pos];
    endfunction

    static function int position_of(int length, int s1);
      build_tables();
      return length - 2 - log_table[field(length)][s1];
    endfunction

    // t = 1 decoding of every test pattern
    static function void decode_patterns(int length, int shortening, int s1, int least[5], ref bit ok[NPATTERNS],
                                         ref int nerr[NPATTERNS], ref int errors[NPATTERNS][3]);
      for (int n = 0; n < NPATTERNS; n++) begin
        int z1 = s1;
        int flips[2] = '{PATTERN_FIRST[n], PATTERN_SECOND[n]};
        foreach (flips[f]) if (flips[f] >= 0) z1 = z1 ^ syndrome(length, least[flips[f]]);
        errors[n] = '{-1, -1, -1};
        ok[n] = 1;
        nerr[n] = 0;
        if (z1 != 0) begin
          errors[n][0] = position_of(length, z1);
          ok[n] = errors[n][0] >= shortening;
          nerr[n] = ok[n] ? 1 : 0;
        end
      end
    endfunction

    // Random information at positions shortening to k-1, then the parity
    // positions from the generator x^m + ..., which is alpha's minimal polynomial
    static function void random_codeword(int length, int shortening, ref bit word[128]);
      int m = length == 32 ? 5 : 4;
      int poly = length == 32 ? 'h25 : 'h13;
      int k = length - 1 - m;
      bit dividend[31];
      bit parity = 0;
      dividend = '{default: 0};
      for (int j = 0; j < 128; j++) word[j] = 1'b0;
      for (int j = shortening; j < k; j++) word[j] = 1'($urandom_range(1, 0));
      for (int j = 0; j < k; j++) dividend[length-2-j] = word[j];
      for (int degree = length - 2; degree >= m; degree--) begin
        if (dividend[degree]) begin
          for (int i = 0; i <= m; i++) dividend[degree-m+i] ^= 1'((poly >> i) & 1);
        end
      end
      for (int j = k; j < length - 1; j++) word[j] = dividend[length-2-j];
      for (int j = 0; j < length - 1; j++) parity ^= word[j];
      word[length-1] = parity;
    endfunction
  endclass

endpackage
