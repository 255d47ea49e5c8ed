// Profile settings and input frames for the top-level testbench

`include "ekt_defs.vh"
`include "ekt_dpi.svh"

// Once a randomize() call has been read, Verilator 5.052 no longer finds
// semaphore, mailbox or process on their own, so later files write std:: before them

typedef enum int {
  SHORTEN_NONE,
  SHORTEN_MAX,
  SHORTEN_ANY
} tb_top_shorten_e;

typedef enum int {
  THRESHOLD_NO_SKIP,
  THRESHOLD_SMALL,
  THRESHOLD_ANY
} tb_top_threshold_e;

class tb_top_profile;
  int q;
  int max_limit;
  rand int code;
  rand int s_rows;
  rand int s_cols;
  rand int limit;
  rand int early_term;
  rand int threshold;
  rand bit soft_export;
  bit adapt;
  rand int alpha[17];
  rand int beta[17];

  // Shapes of the mixed distributions
  rand tb_top_shorten_e row_shape;
  rand tb_top_shorten_e col_shape;
  rand tb_top_threshold_e threshold_shape;
  rand bit ramp_tables;

  // Tables that a quarter of the draws take whole
  int ramp_alpha[17];
  int ramp_beta[17];

  // Percentage of draws with EXPORT set
  int export_pct;

  // Percentage of draws with ADAPT set. It is drawn after randomize() and
  // only when above zero, so that tests which leave it at zero keep their
  // random sequence.
  int adapt_pct;

  // Percentage of draws turned into three-dimensional profiles, drawn the
  // same way after ADAPT
  int cube_pct;

  // Every range is a dist of equal weights, because Verilator's solver
  // favours the top of a plain inside range
  constraint code_dist {
    code dist {
      [0 : 2] := 1
    };
  }

  constraint shortening_dist {
    row_shape dist {
      SHORTEN_NONE := 2,
      SHORTEN_MAX  := 1,
      SHORTEN_ANY  := 5
    };
    col_shape dist {
      SHORTEN_NONE := 2,
      SHORTEN_MAX  := 1,
      SHORTEN_ANY  := 5
    };
    row_shape == SHORTEN_NONE -> s_rows == 0;
    row_shape == SHORTEN_MAX -> s_rows == 48;
    row_shape == SHORTEN_ANY -> s_rows dist {[0 : 48] := 1};
    col_shape == SHORTEN_NONE -> s_cols == 0;
    col_shape == SHORTEN_MAX -> s_cols == 48;
    col_shape == SHORTEN_ANY -> s_cols dist {[0 : 48] := 1};
  }

  constraint limit_dist {
    limit dist {
      [1 : max_limit] := 1
    };
  }

  constraint early_term_dist {
    early_term dist {
      0 := 1,
      1 := 3
    };
  }

  constraint threshold_dist {
    threshold_shape dist {
      THRESHOLD_NO_SKIP := 3,
      THRESHOLD_SMALL := 3,
      THRESHOLD_ANY := 4
    };
    threshold_shape == THRESHOLD_NO_SKIP -> threshold == (1 << q) - 1;
    threshold_shape == THRESHOLD_SMALL -> threshold dist {[0 : 4] := 1};
    threshold_shape == THRESHOLD_ANY -> threshold dist {[0 : (1 << q) - 1] := 1};
  }

  constraint export_dist {
    soft_export dist {
      1 := export_pct,
      0 := 100 - export_pct
    };
  }

  constraint table_dist {
    ramp_tables dist {
      1 := 1,
      0 := 3
    };
    alpha[0] == 0;
    beta[0] == 0;
    foreach (alpha[h]) {
      h > 0 && ramp_tables -> alpha[h] == ramp_alpha[h];
      h > 0 && ramp_tables -> beta[h] == ramp_beta[h];
      h > 0 && !ramp_tables -> alpha[h] dist {[0 : 16] := 1};
      h > 0 && !ramp_tables -> beta[h] dist {[0 : (1 << (q + 1)) - 1] := 1};
    }
  }

  function new(int q);
    this.q = q;
    max_limit = 8;
    export_pct = 50;
    adapt_pct = 0;
    cube_pct = 0;
    for (int h = 1; h <= 16; h++) begin
      ramp_alpha[h] = (h < 9) ? 2 * (h - 1) : 16;
      ramp_beta[h]  = (h < 9) ? 4 * h : 32;
      if (ramp_beta[h] > beta_max()) ramp_beta[h] = beta_max();
    end
    set_reset();
  endfunction

  function int vmax();
    return (1 << q) - 1;
  endfunction

  function int beta_max();
    return (1 << (q + 1)) - 1;
  endfunction

  // X and Y information length for the cube
  function int k();
    return (code == 0) ? 106 : (code == 1) ? 113 : (code == 2) ? 120 : 26;
  endfunction

  function bit cube();
    return code == 3;
  endfunction

  // Line length of the rows and columns (X and Y lines in the cube)
  function int line_length();
    return cube() ? 32 : 128;
  endfunction

  function int planes();
    return cube() ? 16 : 1;
  endfunction

  function int info_planes();
    return cube() ? 11 : 1;
  endfunction

  function int samples();
    return (line_length() - s_rows) * (line_length() - s_cols) * planes();
  endfunction

  function int info_bits();
    return (k() - s_rows) * (k() - s_cols) * info_planes();
  endfunction

  // Passes a frame runs at its limit: two a square iteration, three a cube one
  function int passes();
    return (cube() ? 3 : 2) * limit;
  endfunction

  function int max_shortening();
    return cube() ? 12 : 48;
  endfunction

  // Same fields as a cube: shortening 0 to 12 and L 1 to 5, the shapes of
  // the square draw kept
  function void make_cube(int limit_cap);
    int cap = (limit_cap < 5) ? limit_cap : 5;
    code = 3;
    s_rows = (row_shape == SHORTEN_NONE) ? 0 : (row_shape == SHORTEN_MAX) ? 12 :
        $urandom_range(12, 0);
    s_cols = (col_shape == SHORTEN_NONE) ? 0 : (col_shape == SHORTEN_MAX) ? 12 :
        $urandom_range(12, 0);
    if (limit > cap) limit = $urandom_range(cap, 1);
  endfunction

  function void set_reset();
    int reset_alpha[8] = '{0, 4, 6, 8, 10, 12, 13, 14};
    int reset_beta[8] = '{3, 5, 7, 9, 11, 13, 14, 15};
    code = 0;
    s_rows = 0;
    s_cols = 0;
    limit = 4;
    early_term = 1;
    threshold = vmax();
    soft_export = 0;
    adapt = 0;
    for (int h = 1; h <= 16; h++) begin
      alpha[h] = (h <= 8) ? reset_alpha[h-1] : 15;
      beta[h]  = ((h <= 8) ? reset_beta[h-1] : reset_beta[7]) << (q - 4);
    end
  endfunction

  function void copy_from(tb_top_profile other);
    code = other.code;
    s_rows = other.s_rows;
    s_cols = other.s_cols;
    limit = other.limit;
    early_term = other.early_term;
    threshold = other.threshold;
    soft_export = other.soft_export;
    adapt = other.adapt;
    for (int h = 1; h <= 16; h++) begin
      alpha[h] = other.alpha[h];
      beta[h]  = other.beta[h];
    end
  endfunction

  function tb_top_profile clone();
    tb_top_profile copy = new(q);
    copy.copy_from(this);
    return copy;
  endfunction

  // Random valid settings; max_limit keeps MPAR=2 runs short
  function void randomize_fields(int max_limit, int export_pct = 50, int adapt_pct = 0,
                                int cube_pct = 0);
    this.max_limit = max_limit;
    this.export_pct = export_pct;
    this.adapt_pct = adapt_pct;
    this.cube_pct = cube_pct;
    if (randomize() != 1) $fatal(1, "profile randomize() failed, max_limit %0d", max_limit);
    if (adapt_pct > 0) begin
      adapt = ($urandom_range(99, 0) < adapt_pct);
      if ($urandom_range(1, 0) == 1) set_published_alpha();
    end
    if (cube_pct > 0 && $urandom_range(99, 0) < cube_pct) make_cube(max_limit);
  endfunction

  // Pyndiah's schedule 0, 0.2, 0.3, 0.5, 0.7, 0.9, 1, 1 in sixteenths, then 1
  function void set_published_alpha();
    int schedule[8] = '{0, 3, 5, 8, 11, 14, 16, 16};
    for (int h = 1; h <= 16; h++) alpha[h] = (h <= 8) ? schedule[h-1] : 16;
  endfunction

  function bit published_alpha();
    tb_top_profile copy = new(q);
    copy.set_published_alpha();
    for (int h = 1; h <= 16; h++) if (alpha[h] != copy.alpha[h]) return 0;
    return 1;
  endfunction

  // Register images, reserved bits zero
  function bit [31:0] ctrl_word();
    return {
      2'b0,
      6'(threshold),
      5'b0,
      1'(adapt),
      1'(soft_export),
      1'(early_term),
      5'b0,
      3'(limit - 1),
      6'b0,
      2'(code)
    };
  endfunction

  function bit [31:0] short_word();
    return {10'b0, 6'(s_cols), 10'b0, 6'(s_rows)};
  endfunction

  function bit [31:0] alpha_word(int i);
    bit [31:0] word = 0;
    for (int n = 0; n < 4; n++) word[8*n+:8] = 8'(alpha[4*i+n+1]);
    return word;
  endfunction

  function bit [31:0] beta_word(int i);
    bit [31:0] word = 0;
    for (int n = 0; n < 4; n++) word[8*n+:8] = 8'(beta[4*i+n+1]);
    return word;
  endfunction

  function void to_model(int idx);
    ekt_dpi_profile(idx, code, s_rows, s_cols, limit, early_term, threshold);
    ekt_dpi_profile_export(idx, soft_export);
    ekt_dpi_profile_adapt(idx, adapt);
    for (int h = 1; h <= 16; h++) ekt_dpi_profile_table(idx, h, alpha[h], beta[h]);
  endfunction

  function string image();
    return $sformatf("code %0d s_r %0d s_c %0d L %0d ET %0d thr %0d EXPORT %0d ADAPT %0d", code,
                     s_rows, s_cols, limit, early_term, threshold, soft_export, adapt);
  endfunction
endclass

typedef enum int {
  NOISE_CLEAN,
  NOISE_LIGHT,
  NOISE_MEDIUM,
  NOISE_HEAVY,
  NOISE_RANDOM
} tb_top_noise_e;

typedef enum int {
  LEN_EXACT,
  LEN_EARLY,
  LEN_LATE,
  LEN_SINGLE
} tb_top_length_e;

class tb_top_frame;
  localparam integer MAX_DATA_W = `EKT_TB_IN_DATA_W;

  int q;
  rand int profile_idx;
  int code;
  int s_rows;
  int s_cols;
  int samples;
  int expected_beats;
  rand tb_top_length_e length_kind;
  rand tb_top_noise_e noise;
  int error_pct;
  int hard_errors;
  int lead_gap;
  bit start_at_once;
  int pause_beat;
  int pause_cycles;
  logic [MAX_DATA_W-1:0] data[$];
  bit [2:0] user[$];

  constraint profile_dist {
    profile_idx dist {
      [0 : 7] := 1
    };
  }

  constraint noise_dist {
    noise dist {
      NOISE_CLEAN  := 2,
      NOISE_LIGHT  := 3,
      NOISE_MEDIUM := 3,
      NOISE_HEAVY  := 1,
      NOISE_RANDOM := 1
    };
  }

  // error_pct percent of the frames get a length error, each kind as often
  constraint length_dist {
    length_kind dist {
      LEN_EXACT  := 3 * (100 - error_pct),
      LEN_EARLY  := error_pct,
      LEN_LATE   := error_pct,
      LEN_SINGLE := error_pct
    };
  }

  function new(int q, int profile_idx);
    this.q = q;
    this.profile_idx = profile_idx;
    lead_gap = 0;
    pause_beat = -1;
  endfunction

  // Each choice is drawn alone on a scratch frame, so that a test can pass
  // it to build() as before
  static function int random_profile_idx();
    tb_top_frame choice = new(0, 0);
    if (choice.randomize(profile_idx) != 1) $fatal(1, "frame randomize(profile_idx) failed");
    return choice.profile_idx;
  endfunction

  static function tb_top_noise_e random_noise();
    tb_top_frame choice = new(0, 0);
    if (choice.randomize(noise) != 1) $fatal(1, "frame randomize(noise) failed");
    return choice.noise;
  endfunction

  static function tb_top_length_e random_length(int error_pct);
    tb_top_frame choice = new(0, 0);
    choice.error_pct = error_pct;
    if (choice.randomize(length_kind) != 1)
      $fatal(1, "frame randomize(length_kind) failed, error_pct %0d", error_pct);
    return choice.length_kind;
  endfunction

  function int beats();
    return data.size();
  endfunction

  function string image();
    return $sformatf("profile %0d (code %0d s_r %0d s_c %0d), %0d of %0d beats, %s, %s, %0d flips",
                     profile_idx, code, s_rows, s_cols, beats(), expected_beats, length_kind.name(),
                     noise.name(), hard_errors);
  endfunction

  function real gauss();
    real u1 = (real'($urandom_range(999999, 0)) + 1.0) / 1000001.0;
    real u2 = real'($urandom_range(999999, 0)) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function int sample_code(bit value);
    int rmax = (1 << (q - 1)) - 1;
    real amplitude = 0.5 * real'(rmax + 1);
    real sigma;
    real x;
    int magnitude;
    bit negative;

    if (noise == NOISE_RANDOM) return $urandom_range((1 << q) - 1, 0);
    if (noise == NOISE_CLEAN) return (int'(value) << (q - 1)) | rmax;
    case (noise)
      NOISE_LIGHT:  sigma = 0.30 * amplitude;
      NOISE_MEDIUM: sigma = 0.45 * amplitude;
      default:      sigma = 0.65 * amplitude;
    endcase

    x = (value ? -amplitude : amplitude) + sigma * gauss();
    negative = (x < 0.0);
    magnitude = int'(negative ? -x : x);
    if (magnitude > rmax) magnitude = rmax;
    return (int'(negative) << (q - 1)) | magnitude;
  endfunction

  // Sample code at stream position index
  function int sample_at(int index);
    int width = ekt_stream_widths::in_samples;
    return int'(data[index/width][(index%width)*q+:6]) & ((1 << q) - 1);
  endfunction

  function void put_sample(ref logic [MAX_DATA_W-1:0] word, int lane, int value);
    for (int b = 0; b < q; b++) word[lane*q+b] = value[b];
  endfunction

  // Encodes random information with the model, then adds noise, flips and a length error
  function void build(tb_top_profile prof, tb_top_noise_e noise, int hard_errors,
                      tb_top_length_e length_kind, int extra_beats = 0);
    int info_bits;
    int total;
    int coded[$];
    int flip_at[int];
    logic [MAX_DATA_W-1:0] word;
    int rmax = (1 << (q - 1)) - 1;

    this.code = prof.code;
    this.s_rows = prof.s_rows;
    this.s_cols = prof.s_cols;
    this.noise = noise;
    this.hard_errors = hard_errors;
    this.length_kind = length_kind;
    samples = prof.samples();
    expected_beats = ekt_stream_widths::in_beats(samples);
    info_bits = prof.info_bits();

    // Codeword, from the model's 32-bit words
    ekt_dpi_enc_begin(code, s_rows, s_cols);
    for (int n = 0; n < info_bits; n++) ekt_dpi_enc_bit($urandom_range(1, 0));
    ekt_dpi_enc_end();
    for (int b = 0; b < (samples + 31) / 32; b++) begin
      int bits = ekt_dpi_enc_data(b);
      for (int n = 0; n < 32; n++) coded.push_back(bits[n]);
    end

    for (int e = 0; e < hard_errors; e++) flip_at[$urandom_range(samples - 1, 0)] = 1;

    // Beat count
    case (length_kind)
      LEN_EXACT:  total = expected_beats;
      LEN_EARLY:  total = (expected_beats > 2) ? $urandom_range(expected_beats - 1, 2) : 1;
      LEN_SINGLE: total = 1;
      default:    total = expected_beats + ((extra_beats > 0) ? extra_beats : $urandom_range(40, 1));
    endcase

    data.delete();
    user.delete();
    for (int b = 0; b < total; b++) begin
      word = '0;
      for (int n = 0; n < ekt_stream_widths::in_samples; n++) begin
        int index = b * ekt_stream_widths::in_samples + n;
        int value;
        if (index < samples) begin
          value = sample_code(coded[index][0]);
          if (flip_at.exists(index))
            value = (int'(!coded[index][0]) << (q - 1)) | $urandom_range(rmax, 1);
        end else begin
          value = $urandom_range((1 << q) - 1, 0);
        end
        put_sample(word, n, value);
      end
      for (int n = ekt_stream_widths::in_samples * q; n < MAX_DATA_W; n++) word[n] = 1'b0;
      data.push_back(word);
      user.push_back((b == 0) ? 3'(profile_idx) : 3'($urandom_range(7, 0)));
    end
  endfunction
endclass

// One frame as the model expects it on the output
class tb_top_expect;
  int number;
  int profile_idx;
  int user;
  bit [`EKT_TB_OUT_W-1:0] data[$];

  // Exported frames leave on m_soft_axis with these beats instead of data
  bit exported;
  logic [`EKT_TB_SOFT_W-1:0] soft_data[$];
  int code;
  int s_rows;
  int s_cols;
  int limit;
  int skip_rows;
  int skip_cols;
  int skip_z;
  string source_image;

  // Engine holding the frame, -1 until the mask or STATUS shows it
  int engine = -1;

  // Effective coefficient A(h) of the model for h = 1 to HALF, and the
  // updates of ekt_alpha_adapt seen so far for the frame's sequence number
  int seq;
  bit adapt;
  int coef[$];
  int coef_updates;
  string coef_unit;
  int coef_ctx;

  // Cover points that the frame hits when it is delivered
  string covers[$];

  // Engine choice at the first beat, checked once every frame it depends on is placed
  bit choice_open;
  tb_top_expect choice_held[$];
  tb_top_expect choice_previous;
  int choice_masks[$];
  int choice_delivered;

  // Engines the frame may go to: both masks at the edge of an ENGINE_EN
  // write, the new one from the next cycle on
  int allowed_engines;

  function int half();
    return user[4:0];
  endfunction

  function bit cube();
    return code == 3;
  endfunction

  // Passes at the frame's limit
  function int passes();
    return (cube() ? 3 : 2) * limit;
  endfunction

  function int beats();
    return exported ? soft_data.size() : data.size();
  endfunction

  function string stream();
    return exported ? "m_soft_axis" : "m_axis";
  endfunction

  function bit fail();
    return user[`EKT_ST_FAIL_BIT];
  endfunction

  function bit lenerr();
    return user[`EKT_ST_LENERR_BIT];
  endfunction

  function int corrected();
    return (user >> `EKT_ST_CORR_LSB) & ((1 << `EKT_ST_CORR_W) - 1);
  endfunction
endclass
