// Profiles, frames and their stimulus for the engine testbench

class engine_profile;
  int idx;
  int q;
  int code;
  int s_rows;
  int s_cols;
  int limit;
  int early_term;
  int threshold;
  int adapt;
  int alpha[17];
  int beta[17];

  // Reset values of the interface chapter
  function new(int idx, int q);
    int alpha_reset[8] = '{0, 4, 6, 8, 10, 12, 13, 14};
    int beta_reset[8] = '{3, 5, 7, 9, 11, 13, 14, 15};
    this.idx = idx;
    this.q = q;
    code = 0;
    s_rows = 0;
    s_cols = 0;
    limit = 4;
    early_term = 1;
    threshold = vmax();
    adapt = 0;
    alpha[0] = 0;
    beta[0] = 0;
    for (int h = 1; h <= 16; h++) begin
      alpha[h] = (h <= 8) ? alpha_reset[h-1] : 15;
      beta[h]  = ((h <= 8) ? beta_reset[h-1] : 15) << (q - 4);
    end
  endfunction

  function int vmax();
    return (1 << q) - 1;
  endfunction

  function int rmax();
    return (1 << (q - 1)) - 1;
  endfunction

  // The 3D code, whose passes run X, Y, Z in turn
  function bit cube();
    return code == `EKT_CODE_3D;
  endfunction

  function int passes();
    return (cube() ? 3 : 2) * limit;
  endfunction

  function int info_size();
    case (code)
      0: return 106;
      1: return 113;
      default: return 120;
    endcase
  endfunction

  function engine_profile copy();
    engine_profile other = new(idx, q);
    other.code = code;
    other.s_rows = s_rows;
    other.s_cols = s_cols;
    other.limit = limit;
    other.early_term = early_term;
    other.threshold = threshold;
    other.adapt = adapt;
    other.alpha = alpha;
    other.beta = beta;
    return other;
  endfunction

  function void to_model();
    ekt_dpi_profile(idx, code, s_rows, s_cols, limit, early_term, threshold);
    ekt_dpi_profile_adapt(idx, adapt);
    for (int h = 1; h <= 16; h++) ekt_dpi_profile_table(idx, h, alpha[h], beta[h]);
  endfunction

  function string describe();
    return $sformatf("profile %0d (code %0d, s_r/s_y %0d, s_c/s_x %0d, L %0d, ET %0d, thr %0d, ADAPT %0d)", idx,
                     code, s_rows, s_cols, limit, early_term, threshold, adapt);
  endfunction
endclass

class engine_frame;
  engine_profile prof;
  int q;
  int seq;
  int slot;
  int lenerr;
  string kind;
  bit bits[128][128];
  int r[128][128];
  bit exp_d[128][128];
  int exp_v[128][128];
  int exp_half;
  int exp_fail;
  int exp_skip_rows;
  int exp_skip_cols;
  int exp_skip_z;
  // S_R in the descriptor (the model's sum unless sr_override is set) and A
  // of every half-iteration
  int sr;
  int sr_override;
  int exp_coef[17];
  int coef_seen;
  // Model skip decision of every word and W of every decoded word, per pass.
  // A cube frame keeps sample (x, y, z) at row 8z + y / 4, column 32 (y % 4) + x
  // of the arrays, the model's flat index 1024 z + 32 y + x.
  bit word_skipped[17][1024];
  shortint word_w[int][];

  function new(engine_profile prof, string kind);
    this.prof = prof.copy();
    this.kind = kind;
    q = prof.q;
    lenerr = 0;
    sr_override = -1;
    coef_seen = 0;
    for (int row = 0; row < 128; row++)
      for (int col = 0; col < 128; col++) begin
        bits[row][col] = 0;
        r[row][col] = shortened(row, col) ? prof.rmax() : 0;
      end
  endfunction

  function bit shortened(int row, int col);
    if (prof.cube()) return cube_x(row, col) < prof.s_cols || cube_y(row, col) < prof.s_rows;
    return row < prof.s_rows || col < prof.s_cols;
  endfunction

  // Cube coordinates of an array position and back
  function int cube_x(int row, int col);
    return (row * 128 + col) % 32;
  endfunction

  function int cube_y(int row, int col);
    return ((row * 128 + col) / 32) % 32;
  endfunction

  function int cube_z(int row, int col);
    return (row * 128 + col) / 1024;
  endfunction

  function int flat_row(int x, int y, int z);
    return (1024 * z + 32 * y + x) / 128;
  endfunction

  function int flat_col(int x, int y, int z);
    return (1024 * z + 32 * y + x) % 128;
  endfunction

  function string describe();
    return $sformatf("frame seq %0d (%s, %s)", seq, kind, prof.describe());
  endfunction

  // A random product codeword from the C encoder
  function void encode();
    int k = prof.info_size();
    int width = 128 - prof.s_cols;
    int total = (128 - prof.s_rows) * width;
    int beats;
    int data;
    if (prof.cube()) begin
      encode_cube();
      return;
    end
    ekt_dpi_enc_begin(prof.code, prof.s_rows, prof.s_cols);
    for (int n = 0; n < (k - prof.s_rows) * (k - prof.s_cols); n++) ekt_dpi_enc_bit($urandom & 1);
    ekt_dpi_enc_end();
    beats = ekt_dpi_enc_beats();
    if (beats != (total + 31) / 32)
      $fatal(1, "encoder gave %0d beats for %0d samples (%s)", beats, total, prof.describe());
    for (int n = 0; n < total; n++) begin
      if (n % 32 == 0) data = ekt_dpi_enc_data(n / 32);
      bits[prof.s_rows+n/width][prof.s_cols+n%width] = data[n%32];
    end
  endfunction

  // Cube codeword, coded bits plane by plane, row by row, x fastest
  function void encode_cube();
    int width = 32 - prof.s_cols;
    int plane = (32 - prof.s_rows) * width;
    int total = 16 * plane;
    int data;
    ekt_dpi_enc_begin(prof.code, prof.s_rows, prof.s_cols);
    for (int n = 0; n < (26 - prof.s_rows) * (26 - prof.s_cols) * 11; n++) ekt_dpi_enc_bit($urandom & 1);
    ekt_dpi_enc_end();
    if (ekt_dpi_enc_beats() != (total + 31) / 32)
      $fatal(1, "encoder gave %0d beats for %0d cube samples (%s)", ekt_dpi_enc_beats(), total, prof.describe());
    for (int n = 0; n < total; n++) begin
      int x = prof.s_cols + (n % plane) % width;
      int y = prof.s_rows + (n % plane) / width;
      int z = n / plane;
      if (n % 32 == 0) data = ekt_dpi_enc_data(n / 32);
      bits[flat_row(x, y, z)][flat_col(x, y, z)] = data[n%32];
    end
  endfunction

  function int clip(int value);
    if (value > prof.rmax()) return prof.rmax();
    if (value < -prof.rmax()) return -prof.rmax();
    return value;
  endfunction

  // Codeword plus Gaussian noise, amplitude and sigma in R units
  function void fill_noisy(real amplitude, real sigma);
    encode();
    for (int row = 0; row < 128; row++)
      for (int col = 0; col < 128; col++)
        if (!shortened(row, col))
          r[row][col] = clip(int'((bits[row][col] ? -amplitude : amplitude) + sigma * gauss()));
  endfunction

  function void fill_random();
    for (int row = 0; row < 128; row++)
      for (int col = 0; col < 128; col++)
        if (!shortened(row, col)) r[row][col] = $urandom_range(2 * prof.rmax()) - prof.rmax();
  endfunction

  // Strong codeword with wrong bits at random unshortened positions
  function void fill_flips(int count);
    encode();
    for (int row = 0; row < 128; row++)
      for (int col = 0; col < 128; col++)
        if (!shortened(row, col)) r[row][col] = bits[row][col] ? -prof.rmax() : prof.rmax();
    for (int n = 0; n < count; n++) begin
      int row;
      int col;
      int magnitude;
      do begin
        row = $urandom_range(127, prof.cube() ? 0 : prof.s_rows);
        col = $urandom_range(127, prof.cube() ? 0 : prof.s_cols);
      end while (shortened(row, col));
      magnitude = $urandom_range(prof.rmax(), 1);
      r[row][col] = bits[row][col] ? magnitude : -magnitude;
    end
  endfunction

  // A strong codeword with one row received three bits away from another row
  // codeword. The row pass then decodes that row to the wrong codeword, and
  // with a small alpha[2] the column pass sees the wrongly set bits back at
  // their channel value in columns that are codewords, so those columns are
  // skipped and their D bits change back. The profile must have no shortening.
  function void fill_skip_sign();
    engine_frame other = new(prof, "helper");
    int row;
    int donor;
    int weight;
    bit error[128];
    int ones[$];
    int witness = 0;
    encode();
    other.encode();

    // Donor row codeword of weight 8 or more
    do begin
      donor = $urandom_range(prof.info_size() - 1);
      weight = 0;
      for (int col = 0; col < 128; col++) weight += other.bits[donor][col];
    end while (weight < 8);
    ones.delete();
    for (int col = 0; col < 127; col++) begin
      error[col] = other.bits[donor][col];
      if (error[col]) ones.push_back(col);
    end
    error[127] = other.bits[donor][127];
    ones.shuffle();
    for (int n = 0; n < 3; n++) error[ones[n]] = 0;

    // Every sample at full reliability
    row = $urandom_range(127);
    for (int i = 0; i < 128; i++)
      for (int col = 0; col < 128; col++)
        r[i][col] = (bits[i][col] ^ (i == row && error[col])) ? -prof.rmax() : prof.rmax();

    // Check the row pass with the word model
    for (int col = 0; col < 128; col++) begin
      ekt_dpi_word_rprime(col, r[row][col]);
      ekt_dpi_word_dold(col, r[row][col] < 0);
    end
    ekt_dpi_word_decode(q, prof.code, 0, prof.beta[1], prof.alpha[2]);
    for (int col = 0; col < 127; col++) begin
      int rprime;
      bit decided;
      rprime = r[row][col] + ekt_dpi_word_v(col);
      decided = ekt_dpi_word_d(col) != 0;
      if (decided != (r[row][col] < 0) && (rprime < 0) == (r[row][col] < 0) &&
          (rprime < 0 ? -rprime : rprime) > prof.threshold)
        witness++;
    end
    if (witness == 0)
      $fatal(1, "seed %0d: skip-sign frame did not give a wrong row decision (row %0d)", seed, row);
  endfunction

  // Expected result from the reference model
  function void predict();
    prof.to_model();
    ekt_dpi_matrix_begin(q, prof.idx);
    for (int row = 0; row < 128; row++)
      for (int col = 0; col < 128; col++)
        if (!shortened(row, col)) begin
          if (prof.cube()) ekt_dpi_cube_r(cube_x(row, col), cube_y(row, col), cube_z(row, col), r[row][col]);
          else ekt_dpi_matrix_r(row, col, r[row][col]);
        end
    if (sr_override >= 0) ekt_dpi_matrix_sr(sr_override);
    ekt_dpi_matrix_decode();
    sr = ekt_dpi_frame_sr();
    for (int row = 0; row < 128; row++)
      for (int col = 0; col < 128; col++) begin
        if (prof.cube()) begin
          exp_d[row][col] = ekt_dpi_cube_d(cube_x(row, col), cube_y(row, col), cube_z(row, col)) != 0;
          exp_v[row][col] = ekt_dpi_cube_v(cube_x(row, col), cube_y(row, col), cube_z(row, col));
        end else begin
          exp_d[row][col] = ekt_dpi_matrix_d(row, col) != 0;
          exp_v[row][col] = ekt_dpi_matrix_v(row, col);
        end
      end
    exp_half = ekt_dpi_frame_half();
    exp_fail = ekt_dpi_frame_failure();
    for (int h = 1; h <= exp_half; h++) exp_coef[h] = ekt_dpi_frame_coef(h);
    exp_skip_rows = 0;
    exp_skip_cols = 0;
    exp_skip_z = 0;
    for (int h = 1; h <= exp_half; h++)
      if (prof.cube() && h % 3 == 0) exp_skip_z += ekt_dpi_frame_skipped(h);
      else if (h % (prof.cube() ? 3 : 2) == 1) exp_skip_rows += ekt_dpi_frame_skipped(h);
      else exp_skip_cols += ekt_dpi_frame_skipped(h);
    for (int h = 1; h <= exp_half; h++)
      for (int index = 0; index < words(h); index++) begin
        int skipped = ekt_dpi_frame_word_skipped(h, index);
        if (skipped < 0) $fatal(1, "model has no word %0d in pass %0d", index, h);
        word_skipped[h][index] = skipped != 0;
        if (!word_skipped[h][index]) begin
          word_w[h*1024+index] = new[length(h)];
          for (int pos = 0; pos < length(h); pos++)
            word_w[h*1024+index][pos] = shortint'(ekt_dpi_frame_word_w(h, index, pos));
        end
      end
  endfunction

  // Words of pass h and their length
  function int words(int h);
    return !prof.cube() ? 128 : (h % 3 == 0) ? 1024 : 512;
  endfunction

  function int length(int h);
    return !prof.cube() ? 128 : (h % 3 == 0) ? 16 : 32;
  endfunction

  // Weak samples put chosen rows and columns below the skip threshold. Each
  // band of either pass gets no decoded word, one, some or all of its words,
  // next to each other, and a weak sample is wrong in sign now and then.
  function void fill_steer(int mpar, int weak_limit);
    int rows[$];
    int cols[$];
    encode();
    for (int row = prof.s_rows; row < 128; row++)
      for (int col = prof.s_cols; col < 128; col++)
        r[row][col] = bits[row][col] ? -prof.rmax() : prof.rmax();
    pick_lines(mpar, prof.s_rows, rows);
    pick_lines(mpar, prof.s_cols, cols);
    if (rows.size() == 0 || cols.size() == 0) begin
      rows.push_back(127);
      cols.push_back(127);
    end
    foreach (rows[i]) weaken(rows[i], cols[i%cols.size()], weak_limit);
    foreach (cols[i]) weaken(rows[i%rows.size()], cols[i], weak_limit);
  endfunction

  // The same for a cube frame, plane by plane: X-lines are picked per X
  // band (rows y of a plane) and Y-lines per Y band (columns x), and each
  // picked line gets a weak sample on a picked line of the other direction
  function void fill_steer_cube(int mpar, int weak_limit);
    encode();
    for (int row = 0; row < 128; row++)
      for (int col = 0; col < 128; col++)
        if (!shortened(row, col)) r[row][col] = bits[row][col] ? -prof.rmax() : prof.rmax();
    for (int z = 0; z < 16; z++) begin
      int ys[$];
      int xs[$];
      pick_lines(mpar, prof.s_rows, ys, 32);
      pick_lines(mpar, prof.s_cols, xs, 32);
      if (ys.size() == 0 || xs.size() == 0) continue;
      foreach (ys[i]) weaken(flat_row(xs[i%xs.size()], ys[i], z), flat_col(xs[i%xs.size()], ys[i], z), weak_limit);
      foreach (xs[i]) weaken(flat_row(xs[i], ys[i%ys.size()], z), flat_col(xs[i], ys[i%ys.size()], z), weak_limit);
    end
  endfunction

  function void weaken(int row, int col, int weak_limit);
    int magnitude = $urandom_range(weak_limit, 1);
    bit wrong = $urandom_range(3) == 0;
    r[row][col] = (bits[row][col] ^ wrong) ? -magnitude : magnitude;
  endfunction

  // Lines of one pass to decode: band patterns none, all, one and some in turn
  function void pick_lines(int mpar, int shortened, ref int lines[$], input int count = 128);
    int kind = $urandom_range(3);
    for (int band = 0; band < count / mpar; band++) begin
      int open[$];
      for (int line = band * mpar; line < band * mpar + mpar; line++)
        if (line >= shortened) open.push_back(line);
      if (open.size() == 0) continue;
      open.shuffle();
      case (kind)
        1: foreach (open[i]) lines.push_back(open[i]);
        2: lines.push_back(open[0]);
        3: for (int i = 0; i < ((open.size() > 2) ? $urandom_range(open.size() - 1, 2) : 1); i++) lines.push_back(open[i]);
        default: ;
      endcase
      kind = (kind + 1) % 4;
    end
  endfunction
endclass
