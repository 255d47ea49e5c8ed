// Source, sink and scoreboard of the encoder testbench
//
// Agents drive with nonblocking assignments just after the rising edge and
// learn at the falling edge whether a transfer will happen at the next one.
`include "ekt_defs.vh"

package enc_tb_pkg;
  `include "ekt_dpi.svh"

  // The model packs both streams in 32-bit words, and a beat of the build
  // under test carries in_w / 32 or out_w / 32 of them
  localparam int MODEL_WORD_W = 32;

  int in_w = 32;
  int out_w = 32;

  function automatic void set_widths(int in_bits, int out_bits);
    in_w  = in_bits;
    out_w = out_bits;
  endfunction

  function automatic int in_words();
    return in_w / MODEL_WORD_W;
  endfunction

  function automatic int out_words();
    return out_w / MODEL_WORD_W;
  endfunction

  function automatic int code_k(int code);
    return (code == 0) ? 106 : (code == 1) ? 113 : 120;
  endfunction

  // Code 3 is the cube: 26 x 26 x 11 information bits, 32 x 32 x 16 coded
  function automatic int info_bits(int code, int srow, int scol);
    if (code == 3) return (26 - srow) * (26 - scol) * 11;
    return (code_k(code) - srow) * (code_k(code) - scol);
  endfunction

  function automatic int coded_bits(int code, int srow, int scol);
    if (code == 3) return (32 - srow) * (32 - scol) * 16;
    return (128 - srow) * (128 - scol);
  endfunction

  function automatic int info_beats(int code, int srow, int scol);
    return (info_bits(code, srow, scol) + in_w - 1) / in_w;
  endfunction

  function automatic int coded_beats(int code, int srow, int scol);
    return (coded_bits(code, srow, scol) + out_w - 1) / out_w;
  endfunction

  // Random data for every bit of the widest input bus
  function automatic logic [`EKT_ENC_IN_W_M(16)-1:0] random_beat();
    logic [`EKT_ENC_IN_W_M(16)-1:0] data;
    for (int w = 0; w < $bits(data); w += MODEL_WORD_W) data[w+:MODEL_WORD_W] = $urandom;
    return data;
  endfunction

  // Row ends among the information bits of input beat b of a square frame,
  // where two mean that the beat ends two rows
  function automatic int row_ends(int code, int srow, int scol, int beat);
    int row_bits = code_k(code) - scol;
    int first = beat * in_w;
    int next = first + in_w;
    if (code == 3) return 0;
    if (next > info_bits(code, srow, scol)) next = info_bits(code, srow, scol);
    if (next <= first) return 0;
    return next / row_bits - first / row_bits;
  endfunction

  function automatic int max_shortening(int code);
    return (code == 3) ? 12 : 48;
  endfunction

  // Shortening with the ends of the range drawn often
  function automatic int random_shortening(int code = 0);
    int pick = $urandom_range(99, 0);
    if (pick < 30) return 0;
    if (pick < 60) return max_shortening(code);
    return $urandom_range(max_shortening(code), 0);
  endfunction

  // Every X-, Y- and Z-line of a coded cube is a codeword: remainder zero
  // over the first n - 1 positions and even parity over all n
  function automatic bit line_ok(bit line[32], int length);
    int degree = (length == 32) ? 5 : 4;
    int generator = (length == 32) ? 'b100101 : 'b10011;
    int remainder = 0;
    bit parity = 0;
    for (int j = 0; j < length; j++) begin
      parity ^= line[j];
      if (j < length - 1) begin
        remainder = (remainder << 1) | line[j];
        if (remainder[degree]) remainder ^= generator;
      end
    end
    return remainder == 0 && parity == 0;
  endfunction

  // Generators of BCH(127,k) for codes 0 to 2 over GF(2^7) on x^7 + x + 1,
  // as galois gives them for that field, with their degrees
  function automatic longint square_generator(int code);
    return (code == 0) ? 64'h29301b : (code == 1) ? 64'h547d : 64'h83;
  endfunction

  function automatic int square_degree(int code);
    return (code == 0) ? 21 : (code == 1) ? 14 : 7;
  endfunction

  // Every row and column of a coded square frame is a codeword of the
  // extended code, with shortened positions as zeros
  function automatic int square_lines_bad(int data[$], int code, int srow, int scol);
    bit matrix[128][128];
    longint generator = square_generator(code);
    int degree = square_degree(code);
    int n = 0;
    int bad = 0;
    for (int r = 0; r < 128; r++) begin
      for (int c = 0; c < 128; c++) begin
        matrix[r][c] = 0;
        if (r >= srow && c >= scol) begin
          matrix[r][c] = (data[n/32] >> (n % 32)) & 1;
          n++;
        end
      end
    end
    for (int a = 0; a < 128; a++) begin
      for (int direction = 0; direction < 2; direction++) begin
        longint remainder = 0;
        bit parity = 0;
        for (int j = 0; j < 128; j++) begin
          bit value = direction ? matrix[j][a] : matrix[a][j];
          parity ^= value;
          if (j < 127) begin
            remainder = (remainder << 1) | longint'(value);
            if (remainder[degree]) remainder ^= generator;
          end
        end
        if (remainder != 0 || parity) bad++;
      end
    end
    return bad;
  endfunction

  function automatic int cube_lines_bad(int data[$], int srow, int scol);
    bit cube[16][32][32];
    bit line[32];
    int n = 0;
    int bad = 0;
    for (int z = 0; z < 16; z++) begin
      for (int y = 0; y < 32; y++) begin
        for (int x = 0; x < 32; x++) begin
          cube[z][y][x] = 0;
          if (y >= srow && x >= scol) begin
            cube[z][y][x] = (data[n/32] >> (n % 32)) & 1;
            n++;
          end
        end
      end
    end
    for (int z = 0; z < 16; z++) begin
      for (int a = 0; a < 32; a++) begin
        for (int j = 0; j < 32; j++) line[j] = cube[z][a][j];
        if (!line_ok(line, 32)) bad++;
        for (int j = 0; j < 32; j++) line[j] = cube[z][j][a];
        if (!line_ok(line, 32)) bad++;
      end
    end
    for (int y = 0; y < 32; y++) begin
      for (int x = 0; x < 32; x++) begin
        for (int j = 0; j < 16; j++) line[j] = cube[j][y][x];
        if (!line_ok(line, 16)) bad++;
      end
    end
    return bad;
  endfunction

  class enc_settings;
    int frames = 200;
    int gap_pct = 0;
    int max_gap = 1;
    int ready_pct = 100;
    int stall_pct = 0;
    int max_stall = 1;
    int early_pct = 0;
    int late_pct = 0;
    int lead_gap_pct = 0;
    int max_lead_gap = 1;
    int change_pct = 0;
    int first_change_pct = 0;
    int reset_interval = 0;
    bit rate = 0;
    // Share of profile draws that give the cube code, and the codes each test must send
    int cube_pct = 0;
    bit need_square = 1;
    bit need_cube = 0;
    // Output held only at the sink's chosen beats
    bit scripted_sink = 0;
    // Cube profiles drawn from the wide rate test's six shortenings
    bit cube_shapes = 0;
    // (128,106) profiles with rows under 64 bits, and the share of beats
    // that end two rows followed at once by a reset
    bit split_shapes = 0;
    int split_reset_pct = 0;
  endclass

  class enc_source;
    virtual enc_if vif;
    enc_settings cfg;
    int frames_left;
    bit active;
    int profile;
    int beat;
    int nbeats;
    int gap;
    bit fired;
    bit fired_first;
    bit presented;
    bit in_reset;
    bit lead_delayed;
    int early_frames;

    function new(virtual enc_if vif, enc_settings cfg);
      this.vif = vif;
      this.cfg = cfg;
      frames_left = cfg.frames;
    endfunction

    function bit idle();
      return !active && (frames_left == 0);
    endfunction

    function void sample();
      fired = vif.rst_n && vif.s_tvalid && vif.s_tready;
      fired_first = fired && (beat == 0);
    endfunction

    function void drive_idle();
      vif.s_tvalid <= 1'b0;
      vif.s_tdata  <= random_beat();
      vif.s_tlast  <= 1'($urandom_range(1, 0));
      vif.s_tuser  <= 3'($urandom_range(7, 0));
    endfunction

    // The length is chosen from the profile as it is now; a change before the
    // first beat is accepted only turns the frame into a length error, which
    // the scoreboard judges from the profile it sees at acceptance.
    // Frames given in order, each with its profile and the idle cycles before
    // its first beat
    int plan_slot[$];
    int plan_code[$];
    int plan_srow[$];
    int plan_scol[$];
    int plan_gap[$];

    function void add_plan(int slot, int code, int srow, int scol, int lead_gap);
      plan_slot.push_back(slot);
      plan_code.push_back(code);
      plan_srow.push_back(srow);
      plan_scol.push_back(scol);
      plan_gap.push_back(lead_gap);
    endfunction

    function void start_planned();
      profile = plan_slot.pop_front();
      vif.code[profile] <= 2'(plan_code[0]);
      vif.srow[profile] <= 6'(plan_srow[0]);
      vif.scol[profile] <= 6'(plan_scol[0]);
      nbeats = info_beats(plan_code.pop_front(), plan_srow.pop_front(), plan_scol.pop_front());
      gap = plan_gap.pop_front();
      lead_delayed = (gap != 0);
      beat = 0;
      active = 1;
      frames_left--;
    endfunction

    function void start_frame();
      int expected;
      int pick;
      if (plan_slot.size() != 0) begin
        start_planned();
        return;
      end
      profile = $urandom_range(7, 0);
      expected = info_beats(vif.code[profile], vif.srow[profile], vif.scol[profile]);
      pick = $urandom_range(99, 0);
      // Every fourth early frame stops on its first beat, so that a run of a
      // few early frames still holds one
      if (pick < cfg.early_pct) begin
        nbeats = (early_frames % 4 == 0) ? 1 : $urandom_range(expected - 1, 1);
        // Half the early TLASTs of a split test come on a beat that ends two rows
        if (cfg.split_shapes && early_frames % 2 == 1) begin
          int splits[$];
          for (int b = 0; b < expected - 1; b++)
            if (row_ends(vif.code[profile], vif.srow[profile], vif.scol[profile], b) >= 2) splits.push_back(b + 1);
          if (splits.size() != 0) nbeats = splits[$urandom_range(splits.size() - 1, 0)];
        end
        early_frames++;
      end else if (pick < cfg.early_pct + cfg.late_pct) begin
        nbeats = expected + $urandom_range(4, 1);
      end else begin
        nbeats = expected;
      end
      beat = 0;
      active = 1;
      frames_left--;
      lead_delayed = !in_reset && ($urandom_range(99, 0) < cfg.lead_gap_pct);
      if (lead_delayed) gap = $urandom_range(cfg.max_lead_gap, 1);
    endfunction

    function void drive(bit rst_next);
      if (fired) begin
        presented = 0;
        beat++;
        if (beat == nbeats) active = 0;
        else if ($urandom_range(99, 0) < cfg.gap_pct) gap = $urandom_range(cfg.max_gap, 1);
      end
      fired = 0;

      if (!rst_next) begin
        active = 0;
        presented = 0;
        gap = 0;
        in_reset = 1;
        drive_idle();
        return;
      end

      // A beat on the bus stays until it is taken
      if (presented) return;

      if (!active && frames_left > 0) begin
        start_frame();
        if (!in_reset && gap == 0 && $urandom_range(99, 0) < cfg.gap_pct) gap = $urandom_range(cfg.max_gap, 1);
      end
      in_reset = 0;

      if (!active || gap > 0) begin
        if (gap > 0) gap--;
        drive_idle();
        return;
      end

      vif.s_tvalid <= 1'b1;
      vif.s_tdata  <= random_beat();
      vif.s_tlast  <= (beat == nbeats - 1);
      vif.s_tuser  <= (beat == 0) ? 3'(profile) : 3'($urandom_range(7, 0));
      presented = 1;
    endfunction
  endclass

  class enc_sink;
    virtual enc_if vif;
    enc_settings cfg;
    int stall_left;

    // Cycles the output is held before output frame n's first and last beats
    int first_hold[$];
    int last_hold[$];
    int first_done = -1;
    int last_done = -1;

    function new(virtual enc_if vif, enc_settings cfg);
      this.vif = vif;
      this.cfg = cfg;
    endfunction

    function void drive();
      if (stall_left > 0) begin
        stall_left--;
        vif.m_tready <= 1'b0;
      end else if ($urandom_range(99, 0) < cfg.stall_pct) begin
        stall_left = $urandom_range(cfg.max_stall, 1);
        vif.m_tready <= 1'b0;
      end else begin
        vif.m_tready <= ($urandom_range(99, 0) < cfg.ready_pct);
      end
    endfunction

    // Frame and beats sent count the transfer at this edge, so a hold
    // starts with the next beat
    function void drive_scripted(int frame, int sent, int frame_beats);
      if (stall_left == 0 && frame < first_hold.size()) begin
        if (sent == 0 && first_done < frame) begin
          first_done = frame;
          stall_left = first_hold[frame];
        end else if (sent == frame_beats - 1 && last_done < frame) begin
          last_done  = frame;
          stall_left = last_hold[frame];
        end
      end

      if (stall_left > 0) begin
        stall_left--;
        vif.m_tready <= 1'b0;
      end else begin
        vif.m_tready <= 1'b1;
      end
    endfunction
  endclass

  // Frame data in the model's 32-bit words, out_words() to a beat
  class enc_expected;
    int code;
    int srow;
    int scol;
    int beats_in;
    bit lenerr;
    int data[$];
  endclass

  // Last beat of a frame on a wide build, for the interval figures
  class enc_exit;
    int code;
    int srow;
    int scol;
    int beats_in;
    longint cycle;
    bit exempt;
  endclass

  class enc_observed;
    int data[$];
    bit lenerr;
  endclass

  class enc_scoreboard;
    virtual enc_if vif;
    enc_settings cfg;

    // Input side
    bit in_frame;
    int in_code;
    int in_srow;
    int in_scol;
    int in_beats;
    int in_data[$];
    enc_expected expected[$];

    // Output side
    int out_data[$];
    enc_observed observed[$];
    bit out_in_frame;
    bit held_valid;
    logic [`EKT_ENC_OUT_W_M(16)-1:0] held_data;
    logic held_last;
    logic held_user;

    // Throughput rule, checked when the input is never held back. A frame
    // whose first beat the source held back is exempt from the idle limit.
    bit rate_armed;
    bit lead_flags[$];
    bit out_exempt;
    longint first_in_cycles[$];
    longint least_latency = -1;
    int idle_cycles;
    longint last_tlast_cycle;
    bit last_was_max;
    int worst_idle;
    longint worst_max_interval;
    longint interval_by[string];
    int idle_by[string];
    int frames_by[string];
    enc_exit exits[$];

    // Counts and cover points
    int errors;
    int frames_checked;
    int beats_checked;
    int resets;
    int per_code[4];
    int cube_lines_checked;
    int square_lines_checked;
    bit cube_shapes[string];
    int max_row_short;
    int max_col_short;
    int no_short;
    int early;
    int early_single;
    int late;
    int first_beat_changes;
    int first_after_reset;
    int mid_frame_resets;
    int split_beats;
    int split_last_beats;
    int split_resets;
    bit split_fired;
    int delayed_starts;

    function new(virtual enc_if vif, enc_settings cfg);
      this.vif = vif;
      this.cfg = cfg;
    endfunction

    function void fail(string text);
      errors++;
      $error("cycle %0d: %s", vif.cycle, text);
      if (errors >= 10) $fatal(1, "too many errors");
    endfunction

    function bit idle();
      return !in_frame && expected.size() == 0 && observed.size() == 0 && out_data.size() == 0;
    endfunction

    // Frame data in or out, as at a reset that lands now
    function bit busy();
      return in_frame || expected.size() != 0 || out_data.size() != 0;
    endfunction

    // Beats sent of the frame now leaving
    function int out_beats();
      return out_data.size() / out_words();
    endfunction

    // Beats of the frame now leaving, or 0 while its input is still open
    function int head_beats();
      return (expected.size() != 0) ? expected[0].data.size() / out_words() : 0;
    endfunction

    function void flush();
      in_frame = 0;
      in_beats = 0;
      in_data.delete();
      expected.delete();
      out_data.delete();
      observed.delete();
      out_in_frame = 0;
      held_valid = 0;
      rate_armed = 0;
      lead_flags.delete();
      first_in_cycles.delete();
    endfunction

    function void finish_input();
      enc_expected frame = new();
      int used;
      int beats;
      frame.code = in_code;
      frame.srow = in_srow;
      frame.scol = in_scol;
      frame.beats_in = in_beats;
      beats = info_beats(in_code, in_srow, in_scol);
      frame.lenerr = (in_beats != beats);
      used = ((in_beats < beats) ? in_beats : beats) * in_words();

      ekt_dpi_enc_begin(in_code, in_srow, in_scol);
      for (int w = 0; w < used; w++) begin
        for (int b = 0; b < MODEL_WORD_W; b++) ekt_dpi_enc_bit((in_data[w] >> b) & 1);
      end
      ekt_dpi_enc_end();
      if (ekt_dpi_enc_beats() != (coded_bits(in_code, in_srow, in_scol) + MODEL_WORD_W - 1) / MODEL_WORD_W)
        fail($sformatf("model gives %0d words for %0d coded bits", ekt_dpi_enc_beats(),
                       coded_bits(in_code, in_srow, in_scol)));
      // Words past the model's last one are the zero padding of the last beat
      for (int n = 0; n < coded_beats(in_code, in_srow, in_scol) * out_words(); n++)
        frame.data.push_back((n < ekt_dpi_enc_beats()) ? ekt_dpi_enc_data(n) : 0);

      per_code[in_code]++;
      if (in_srow == max_shortening(in_code)) max_row_short++;
      if (in_scol == max_shortening(in_code)) max_col_short++;
      if (in_srow == 0 && in_scol == 0) no_short++;
      if (in_beats < beats) early++;
      if (in_beats == 1) early_single++;
      if (in_beats > beats) late++;
      expected.push_back(frame);
      in_data.delete();
      in_beats = 0;
    endfunction

    function void compare();
      while (expected.size() != 0 && observed.size() != 0) begin
        enc_expected want = expected.pop_front();
        enc_observed got = observed.pop_front();
        string label = $sformatf("frame %0d (code %0d, s_r %0d, s_c %0d, %0d input beats)", frames_checked,
                                 want.code, want.srow, want.scol, want.beats_in);
        if (got.data.size() != want.data.size()) begin
          fail($sformatf("%s: %0d output beats, expected %0d", label, got.data.size() / out_words(),
                         want.data.size() / out_words()));
        end else begin
          for (int n = 0; n < want.data.size(); n++) begin
            if (got.data[n] != want.data[n]) begin
              fail($sformatf("%s: beat %0d word %0d is %08x, expected %08x", label, n / out_words(),
                             n % out_words(), got.data[n], want.data[n]));
              break;
            end
          end
        end
        if (want.code == 3 && got.data.size() == want.data.size()) begin
          int bad = cube_lines_bad(got.data, want.srow, want.scol);
          if (bad != 0) fail($sformatf("%s: %0d lines of the cube are not codewords", label, bad));
          cube_lines_checked++;
          cube_shapes[$sformatf("s_y %0d, s_x %0d", want.srow, want.scol)] = 1;
        end
        if (want.code != 3 && got.data.size() == want.data.size()) begin
          int bad = square_lines_bad(got.data, want.code, want.srow, want.scol);
          if (bad != 0) fail($sformatf("%s: %0d rows and columns are not codewords", label, bad));
          square_lines_checked++;
        end
        if (got.lenerr != want.lenerr) fail($sformatf("%s: length error %0d, expected %0d", label, got.lenerr, want.lenerr));
        frames_checked++;
        beats_checked += got.data.size() / out_words();
      end
    endfunction

    // Falling edge: what the next rising edge will transfer
    function void sample(bit after_reset, bit change_named, bit lead_delayed);
      bit in_fire = vif.s_tvalid && vif.s_tready;
      bit out_fire = vif.m_tvalid && vif.m_tready;
      split_fired = 0;

      if (!vif.rst_n) begin
        if (vif.s_tready !== 1'b0) fail("s_enc_axis_tready high in reset");
        if (vif.m_tvalid !== 1'b0) fail("m_enc_axis_tvalid high in reset");
        flush();
        return;
      end

      if (after_reset && vif.s_tvalid) begin
        if (!vif.s_tready) fail("first beat after reset not accepted");
        else first_after_reset++;
      end

      // Output held under backpressure
      if (held_valid) begin
        if (!vif.m_tvalid || vif.m_tdata !== held_data || vif.m_tlast !== held_last || vif.m_tuser !== held_user)
          fail("output beat changed before it was taken");
      end
      held_valid = vif.m_tvalid && !vif.m_tready;
      held_data = vif.m_tdata;
      held_last = vif.m_tlast;
      held_user = vif.m_tuser;

      if (in_fire) begin
        if (!in_frame) begin
          in_frame = 1;
          in_code = vif.code[vif.s_tuser];
          in_srow = vif.srow[vif.s_tuser];
          in_scol = vif.scol[vif.s_tuser];
          if (change_named) first_beat_changes++;
          if (cfg.rate) begin
            lead_flags.push_back(lead_delayed);
            first_in_cycles.push_back(vif.cycle);
          end
        end
        split_fired = (row_ends(in_code, in_srow, in_scol, in_beats) >= 2);
        if (split_fired) split_beats++;
        if (split_fired && vif.s_tlast) split_last_beats++;
        for (int w = 0; w < in_words(); w++) in_data.push_back(vif.s_tdata[MODEL_WORD_W*w+:MODEL_WORD_W]);
        in_beats++;
        if (vif.s_tlast) begin
          finish_input();
          in_frame = 0;
        end
      end

      if (cfg.rate && out_w == MODEL_WORD_W) check_rate(out_fire);
      else if (cfg.rate) check_wide_rate(out_fire);

      if (out_fire) begin
        if (!vif.m_tlast && vif.m_tuser) fail("TUSER set on a beat that is not the last");
        for (int w = 0; w < out_words(); w++) out_data.push_back(vif.m_tdata[MODEL_WORD_W*w+:MODEL_WORD_W]);
        out_in_frame = !vif.m_tlast;
        if (vif.m_tlast) begin
          enc_observed frame = new();
          frame.data = out_data;
          frame.lenerr = vif.m_tuser;
          observed.push_back(frame);
          out_data.delete();
        end
      end

      compare();
    endfunction

    // A beat every cycle inside a frame, at most 4 idle cycles between frames
    function void check_rate(bit out_fire);
      if (out_in_frame && !out_fire) fail("output bubble inside a frame");
      if (!out_in_frame && !out_fire) idle_cycles++;
      if (out_fire && !out_in_frame && out_data.size() == 0) begin
        bit exempt = (lead_flags.size() != 0) && lead_flags.pop_front();
        if (rate_armed && !exempt && idle_cycles > 4) fail($sformatf("%0d idle cycles between frames", idle_cycles));
        if (rate_armed && !exempt && idle_cycles > worst_idle) worst_idle = idle_cycles;
        if (exempt) delayed_starts++;
        out_exempt = exempt;
        if (first_in_cycles.size() != 0) begin
          longint latency = vif.cycle - first_in_cycles.pop_front();
          if (least_latency < 0 || latency < least_latency) least_latency = latency;
        end
      end
      if (out_fire && vif.m_tlast) begin
        bit is_max = (out_data.size() + 1 == 512);
        longint interval = vif.cycle - last_tlast_cycle;
        if (rate_armed && !out_exempt && expected.size() != 0) begin
          string key = $sformatf("code %0d, s_r %2d, s_c %2d, %3d beats", expected[0].code, expected[0].srow,
                                 expected[0].scol, out_data.size() + 1);
          if (interval > 516) fail($sformatf("%s: %0d cycles since the previous frame", key, interval));
          if (!interval_by.exists(key) || interval > interval_by[key]) interval_by[key] = interval;
          if (!idle_by.exists(key) || idle_cycles > idle_by[key]) idle_by[key] = idle_cycles;
          frames_by[key] = frames_by.exists(key) ? frames_by[key] + 1 : 1;
        end
        if (rate_armed && !out_exempt && is_max && last_was_max && vif.cycle - last_tlast_cycle > worst_max_interval)
          worst_max_interval = vif.cycle - last_tlast_cycle;
        last_was_max = is_max;
        last_tlast_cycle = vif.cycle;
        rate_armed = 1;
        idle_cycles = 0;
      end
    endfunction

    // A wide build's output is paced by its input and has idle cycles inside
    // a frame. Every frame's exit is kept and judged by the test per run.
    function void check_wide_rate(bit out_fire);
      if (out_fire && !out_in_frame && out_data.size() == 0) begin
        bit exempt = (lead_flags.size() != 0) && lead_flags.pop_front();
        if (exempt) delayed_starts++;
        out_exempt = exempt;
        if (first_in_cycles.size() != 0) begin
          longint latency = vif.cycle - first_in_cycles.pop_front();
          if (least_latency < 0 || latency < least_latency) least_latency = latency;
        end
      end
      if (out_fire && vif.m_tlast && expected.size() != 0) begin
        enc_expected head = expected[0];
        bit is_max = (head.code != 3 && head.srow == 0 && head.scol == 0);
        longint interval = vif.cycle - last_tlast_cycle;
        enc_exit leaving = new();
        leaving.code = head.code;
        leaving.srow = head.srow;
        leaving.scol = head.scol;
        leaving.beats_in = head.beats_in;
        leaving.cycle = vif.cycle;
        leaving.exempt = out_exempt || !rate_armed;
        exits.push_back(leaving);
        if (rate_armed && !out_exempt && is_max && last_was_max && interval > worst_max_interval)
          worst_max_interval = interval;
        last_was_max = is_max;
        last_tlast_cycle = vif.cycle;
        rate_armed = 1;
      end
    endfunction

    function string summary();
      return $sformatf({"%0d frames, %0d beats checked; codes %0d/%0d/%0d/%0d, cubes with every line a codeword %0d, ",
                        "square frames with every row and column a codeword %0d, ",
                        "largest s_r %0d, largest s_c %0d, ",
                        "unshortened %0d, early %0d (single beat %0d), late %0d, commits at a first beat %0d, ",
                        "resets %0d, first beats after reset %0d"}, frames_checked, beats_checked, per_code[0],
                       per_code[1], per_code[2], per_code[3], cube_lines_checked, square_lines_checked, max_row_short, max_col_short, no_short, early, early_single, late,
                       first_beat_changes, resets, first_after_reset);
    endfunction
  endclass
endpackage
