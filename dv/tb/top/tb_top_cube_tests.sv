// Top-level tests of the three-dimensional product code

`include "ekt_cube_grid.svh"

// Pass results of the model's last frame, beyond those in ekt_dpi.svh
import "DPI-C" function int ekt_dpi_frame_pass_codeword(input int h);
import "DPI-C" function int ekt_dpi_frame_pass_changed(input int h);
import "DPI-C" function int ekt_dpi_frame_word_codeword(input int h, input int index);
import "DPI-C" function int ekt_dpi_frame_word_changed(input int h, input int index);

class tb_top_cube_test extends tb_top_test;
  longint band_cycles;
  longint iteration_cycles;

  function new(tb_top_env env, string name);
    super.new(env, name);

    // X and Y passes have 512/m bands and a Z pass 1,024/m, each of the
    // square code's band period
    band_cycles = (128 / mpar > 16) ? 128 / mpar : 16;
    iteration_cycles = longint'(2 * (512 / mpar) + 1024 / mpar) * band_cycles;
    budget(frames + 4, 2);
  endfunction

  // Watchdog and drain limits for a run of `count` cube frames of up to `limit` iterations
  function void budget(int count, int limit);
    longint frame = longint'(limit) * iteration_cycles + 4 * half_cycles + 2000;
    env.max_cycles = longint'(count) * frame + 200000;
    drain_cycles = longint'(3 * neng + 2) * frame + 50000;
  endfunction

  // Pass h of a cube frame that no engine has yet started, as cycles from
  // the frame's last input beat with one context active
  function longint pass_start(int h);
    longint start = 0;
    for (int pass = 1; pass < h; pass++)
      start += longint'((pass % 3 == 0) ? 1024 / mpar : 512 / mpar) * band_cycles;
    return start;
  endfunction

  function longint pass_length(int h);
    return longint'((h % 3 == 0) ? 1024 / mpar : 512 / mpar) * band_cycles;
  endfunction

  function tb_top_profile cube_profile(int s_y, int s_x, int limit, int early_term);
    tb_top_profile prof = new(q);
    prof.code = 3;
    prof.s_rows = s_y;
    prof.s_cols = s_x;
    prof.limit = limit;
    prof.early_term = early_term;
    return prof;
  endfunction

  function tb_top_profile square_profile(int code, int s_rows, int s_cols, int limit,
                                         int early_term);
    tb_top_profile prof = new(q);
    prof.code = code;
    prof.s_rows = s_rows;
    prof.s_cols = s_cols;
    prof.limit = limit;
    prof.early_term = early_term;
    return prof;
  endfunction

  task random_traffic();
    set_traffic($urandom_range(30, 0), $urandom_range(20, 1), $urandom_range(100, 20),
                $urandom_range(6, 0), $urandom_range(3000, 1));
    random_soft_traffic();
  endtask

  // Waits until `count` frames have left, within the time of `limit`
  // iterations for each frame still in flight
  task wait_delivered_cube(int count, int limit);
    wait_until_delivered(count, longint'(3 * neng + 2) * (longint'(limit) * iteration_cycles +
                                                          4 * half_cycles + 2000));
  endtask
endclass

// Cube frames alone: clean codewords and noisy frames, with and without
// shortening, early termination on and off, and the skip rule in every pass
class tb_top_test_cube_frames extends tb_top_cube_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"code_3", "cube_frame_converged", "cube_stop_early", "cube_stop_limit",
                 "cube_skip_x", "cube_skip_y", "cube_skip_z"};
  endfunction

  virtual function int default_frames();
    return 5;
  endfunction

  virtual task body();
    tb_top_profile skipping = cube_profile(0, 0, 2, 1);
    tb_top_noise_e noise[5] = '{NOISE_CLEAN, NOISE_LIGHT, NOISE_MEDIUM, NOISE_HEAVY, NOISE_RANDOM};
    skipping.threshold = 2;
    program_profile(1, skipping);
    program_profile(2, cube_profile(5, 9, 1, 0));
    program_profile(3, cube_profile($urandom_range(12, 0), $urandom_range(12, 0), 2, 1));
    commit(8'h0E);
    random_traffic();
    for (int i = 0; i < frames; i++) begin
      int p = (i == 0) ? 1 : 1 + i % 3;
      send_next(make_frame(p, noise[i%5], $urandom_range(3, 0)));
      if ($urandom_range(1, 0)) random_traffic();
    end
  endtask
endclass

// Square frames of every code and cube frames in one stream, under random
// backpressure on both outputs, profiles drawn at random (about half of
// them exported)
class tb_top_test_cube_mixed extends tb_top_cube_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"code_0", "code_1", "code_2", "code_3", "profile_switch"};
  endfunction

  virtual function int default_frames();
    return 8;
  endfunction

  virtual task body();
    int cap = (mpar == 2) ? 1 : 2;
    for (int p = 0; p < 8; p++) begin
      tb_top_profile prof = random_profile(2);
      if (p < 3) begin
        if (prof.cube()) prof = square_profile(p, 0, 0, 2, 1);
        prof.code = p;
      end else begin
        prof.make_cube(cap);
      end
      program_profile(p, prof);
    end
    commit(8'hFF);
    random_traffic();
    for (int i = 0; i < frames; i++) begin
      int p = (i % 2 == 0) ? 3 + $urandom_range(4, 0) : (i / 2) % 3;
      send_next(make_frame(p, random_noise(), $urandom_range(3, 0)));
      if ($urandom_range(2, 0) == 0) random_traffic();
    end
  endtask
endclass

// Cube frames at the largest shortening (12 and 12) alternating with square
// frames at 48 and 48
class tb_top_test_cube_max_shorten extends tb_top_cube_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"cube_max_shortening", "max_shortening", "profile_switch"};
  endfunction

  virtual function int default_frames();
    return 6;
  endfunction

  virtual task body();
    program_profile(1, cube_profile(12, 12, 1, 0));
    program_profile(2, cube_profile(12, 12, 2, 1));
    for (int code = 0; code < 3; code++) begin
      tb_top_profile prof = random_profile(2);
      if (prof.cube()) prof = square_profile(code, 48, 48, 2, 1);
      prof.code = code;
      prof.s_rows = 48;
      prof.s_cols = 48;
      program_profile(3 + code, prof);
    end
    commit(8'h3E);
    set_traffic(10, 4, 70, 2, 2000);
    random_soft_traffic();
    for (int i = 0; i < frames; i++) begin
      int p = (i % 2 == 0) ? 1 + (i / 2) % 2 : 3 + (i / 2) % 3;
      send_next(make_frame(p, random_noise(), $urandom_range(4, 0)));
    end
  endtask
endclass

// Limits of one and five iterations, early termination on and off. A frame
// run to L = 5 uses alpha[16] in its last pass, so that case runs only where
// passes are short (MPAR 8 and 16).
class tb_top_test_cube_limits extends tb_top_cube_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"cube_half_3", "cube_stop_limit", "cube_stop_early"};
    if (mpar >= 8) required.push_back("cube_half_15");
    budget(frames + 4, (mpar >= 8) ? 5 : 2);
  endfunction

  virtual function int default_frames();
    return 4;
  endfunction

  virtual task body();
    program_profile(1, cube_profile(0, 0, 1, 0));
    program_profile(2, cube_profile(3, 0, 1, 1));
    program_profile(3, cube_profile(0, 6, 5, 1));
    program_profile(4, cube_profile(2, 2, 5, 0));
    commit(8'h1E);
    set_traffic(10, 3, 80, 1, 500);
    send_next(make_frame(1, NOISE_MEDIUM, 2));
    send_next(make_frame(2, NOISE_LIGHT));
    send_next(make_frame(3, NOISE_CLEAN, 1));
    if (mpar >= 8) begin
      send_next(make_frame(4, NOISE_HEAVY, 3));
      send_next(make_frame(4, NOISE_MEDIUM));
    end else begin
      send_next(make_frame(1, NOISE_CLEAN));
    end
  endtask
endclass

// EXPORT and ADAPT on cube frames, beside exported square frames, with
// independent backpressure on the two outputs
class tb_top_test_cube_soft_adapt extends tb_top_cube_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"cube_soft_frame", "cube_adapt_frame", "adapt_frame", "soft_frame",
                 "adapt_soft_frame", "hard_then_soft", "soft_then_hard"};
  endfunction

  virtual function int default_frames();
    return 6;
  endfunction

  virtual task body();
    tb_top_profile exported = cube_profile(4, 1, 1, 0);
    tb_top_profile adaptive = cube_profile(0, 0, 2, 1);
    tb_top_profile both = cube_profile(7, 11, 1, 1);
    tb_top_profile square = square_profile(1, 20, 10, 2, 1);
    exported.soft_export = 1;
    adaptive.adapt = 1;
    adaptive.set_published_alpha();
    both.soft_export = 1;
    both.adapt = 1;
    square.soft_export = 1;
    program_profile(1, exported);
    program_profile(2, adaptive);
    program_profile(3, both);
    program_profile(4, square);
    program_profile(5, cube_profile(0, 0, 1, 1));
    commit(8'h3E);
    random_traffic();
    send_next(make_frame(1, NOISE_MEDIUM, 2));
    send_next(make_frame(2, NOISE_MEDIUM));
    send_next(make_frame(5, NOISE_LIGHT));
    send_next(make_frame(3, NOISE_HEAVY, 1));
    send_next(make_frame(4, NOISE_LIGHT));
    for (int i = 5; i < frames; i++) begin
      random_traffic();
      send_next(make_frame(1 + $urandom_range(4, 0), random_noise(), $urandom_range(3, 0)));
    end
  endtask
endclass

// Early, late and single-beat TLAST on cube frames. With s_x = 2 a row is
// 30 samples, so beats carry parts of up to three rows.
class tb_top_test_cube_length extends tb_top_cube_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"length_exact", "length_early", "length_late", "length_single", "cube_lenerr"};
  endfunction

  virtual task body();
    tb_top_frame frame;
    program_profile(1, cube_profile(7, 2, 1, 1));
    program_profile(2, cube_profile(0, 0, 1, 0));
    commit(8'h06);
    write(`EKT_REG_IRQ_ENABLE, 32'h4);
    set_traffic(10, 3, 70, 0, 1);
    send_next(make_frame(1, NOISE_LIGHT, 0, LEN_EARLY));
    send_next(make_frame(2, NOISE_LIGHT, 0, LEN_LATE));
    send_next(make_frame(1, NOISE_LIGHT, 0, LEN_SINGLE));
    frame = make_frame(2, NOISE_CLEAN);
    void'(frame.data.pop_back());
    void'(frame.user.pop_back());
    frame.length_kind = LEN_EARLY;
    send_next(frame);
    send_next(make_frame(1, NOISE_LIGHT, 0, LEN_LATE, 1));
    send_next(make_frame(1, NOISE_LIGHT));
  endtask
endclass

// A commit that switches a profile from square to cube and back while
// frames naming it are in the input and held in the block
class tb_top_test_cube_commit_switch extends tb_top_cube_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"commit_mid_input", "commit_frame_held", "code_3", "code_0", "code_1", "code_2"};
  endfunction

  virtual function int default_frames();
    return 3;
  endfunction

  // Commits profile 1 while a frame naming it is being accepted
  task commit_mid_frame();
    longint start = env.cycle;
    while (!(env.sb.in_frame && env.sb.in_profile == 1 && env.sb.in_beats >= 4)) begin
      @(posedge env.vif.clk);
      if (env.cycle - start > 40 * half_cycles) fail_case("no frame of profile 1 in the input");
    end
    commit(8'h02);
  endtask

  virtual task body();
    tb_top_profile square = square_profile(0, 40, 40, 1, 1);
    tb_top_profile cube = cube_profile(12, 3, 1, $urandom_range(1, 0));
    cube.soft_export = $urandom_range(1, 0);
    program_profile(1, square);
    commit(8'h02);
    set_traffic(5, 3, 60, 2, 1500);
    for (int round = 0; round < frames; round++) begin
      // Square to cube: the older square frames are still held when the commit lands
      send_next(make_frame(1, NOISE_LIGHT));
      send_next(make_frame(1, NOISE_LIGHT, 1));
      program_profile(1, cube);
      commit_mid_frame();
      env.wait_source_idle();
      send_next(make_frame(1, NOISE_MEDIUM, 1));

      // Cube to square, with SHORTEN written after CTRL
      program_profile(1, square);
      commit_mid_frame();
      env.wait_source_idle();
      send_next(make_frame(1, NOISE_LIGHT));
      square.code = (square.code + 1) % 3;
      square.s_rows = $urandom_range(48, 13);
      cube.s_cols = $urandom_range(12, 0);
    end
  endtask
endclass

// A reset in the middle of the Z pass of a cube frame, followed by a frame
// and a read of SKIP_Z in the first cycle after it. With one context active
// the frame's first Z pass starts two passes of 512/m bands after its last
// input beat, and the reset falls halfway through that Z pass.
class tb_top_test_cube_reset_z extends tb_top_cube_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"reset_in_traffic", "first_cycle_beat", "apb_first_cycle", "code_3"};
  endfunction

  virtual function int default_frames();
    return 2;
  endfunction

  virtual task body();
    bit [31:0] value;
    longint accepted_at;
    for (int round = 0; round < frames; round++) begin
      int accepted_before = env.sb.accepted;
      program_profile(1, cube_profile(round % 2 == 0 ? 0 : 9, 5 * round % 13, 1, 0));
      commit(8'h02);
      set_traffic(0, 1, 100, 0, 1);
      send(make_frame(1, NOISE_MEDIUM, 2));
      while (env.sb.accepted == accepted_before) @(posedge env.vif.clk);
      accepted_at = env.cycle;
      env.wait_cycles(int'(pass_start(3) + pass_length(3) / 2));
      if (env.sb.outstanding() == 0) fail_case("cube frame left before its Z pass");
      $display("reset %0d cycles after the cube frame's last input beat (Z pass %0d to %0d)",
               env.cycle - accepted_at, pass_start(3), pass_start(3) + pass_length(3));
      env.sb.hit("reset_in_traffic");
      reset_with_frame_and_read($urandom_range(8, 2), $urandom_range(7, 0), NOISE_LIGHT, 1,
                                LEN_EXACT, `EKT_REG_SKIP_Z);
      env.wait_drained(20 * half_cycles, "frame after the reset");
    end

    // A cube frame decodes to the end after the resets
    program_profile(2, cube_profile(1, 1, 1, 1));
    commit(8'h04);
    send_next(make_frame(2, NOISE_LIGHT));
    env.wait_drained(drain_cycles, "cube frame after the resets");
    read(`EKT_REG_SKIP_Z, value);
  endtask
endclass

// PSLVERR of the cross-checks between CTRL and SHORTEN, in both write
// orders. Each write's outcome is stated here as well as predicted by the
// register model.
class tb_top_test_cube_pslverr extends tb_top_cube_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"apb_write_error", "code_3"};
  endfunction

  task write_expect(bit [11:0] addr, bit [31:0] data, bit error, string what);
    tb_top_apb_req req;
    access(1, addr, data, 4'hf, 1, req);
    if (req.slverr !== error)
      fail_case($sformatf("%s: PSLVERR %0d, expected %0d", what, req.slverr, error));
  endtask

  task read_expect(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    read(addr, value);
    if (value !== expected)
      fail_case($sformatf("%s: read 0x%08h, expected 0x%08h", what, value, expected));
  endtask

  virtual task body();
    int p = 3;
    bit [11:0] ctrl = prof_addr(p, `EKT_PROF_CTRL);
    bit [11:0] shorten = prof_addr(p, `EKT_PROF_SHORTEN);
    tb_top_profile square = square_profile(1, 40, 40, 4, 1);
    tb_top_profile cube = cube_profile(12, 12, 5, 1);
    tb_top_profile wide = cube_profile(0, 0, 4, 1);
    bit [31:0] cube_l6 = cube.ctrl_word() | 32'h0000_0500;
    bit [31:0] cube_l8 = cube.ctrl_word() | 32'h0000_0700;

    // Square profile with s = 40 staged
    program_profile(p, square);
    read_expect(shorten, square.short_word(), "square SHORTEN");

    // CTRL first: code 3 against the staged 40 and 40 is refused
    write_expect(ctrl, cube.ctrl_word(), 1, "CTRL code 3 with 40/40 staged");
    read_expect(ctrl, square.ctrl_word(), "CTRL after the refused write");
    write_expect(shorten, 32'h000C_000D, 0, "SHORTEN 12/13 with a square code staged");
    write_expect(ctrl, wide.ctrl_word(), 1, "CTRL code 3 with s_y = 13 staged");
    write_expect(shorten, 32'h000D_000C, 0, "SHORTEN 13/12 with a square code staged");
    write_expect(ctrl, wide.ctrl_word(), 1, "CTRL code 3 with s_x = 13 staged");

    // SHORTEN first, then CTRL
    write_expect(shorten, cube.short_word(), 0, "SHORTEN 12/12");
    write_expect(ctrl, cube_l6, 1, "CTRL code 3 with L = 6");
    write_expect(ctrl, cube_l8, 1, "CTRL code 3 with L = 8");
    write_expect(ctrl, cube.ctrl_word(), 0, "CTRL code 3 with L = 5 and 12/12 staged");
    read_expect(ctrl, cube.ctrl_word(), "CTRL of the cube profile");

    // SHORTEN against the staged code 3
    write_expect(shorten, 32'h000D_000C, 1, "SHORTEN s_x = 13 with code 3 staged");
    write_expect(shorten, 32'h000C_000D, 1, "SHORTEN s_y = 13 with code 3 staged");
    write_expect(shorten, square.short_word(), 1, "SHORTEN 40/40 with code 3 staged");
    write_expect(shorten, 32'h0031_0000, 1, "SHORTEN 49 with code 3 staged");
    read_expect(shorten, cube.short_word(), "SHORTEN after the refused writes");
    write_expect(shorten, 32'h0000_0000, 0, "SHORTEN 0/0 with code 3 staged");
    write_expect(shorten, cube.short_word(), 0, "SHORTEN 12/12 with code 3 staged");

    // Commit and decode one frame of the cube profile
    commit(8'(1 << p));
    set_traffic(0, 1, 100, 0, 1);
    send_next(make_frame(p, NOISE_LIGHT));

    // Back to square: CTRL first, then the large shortening
    write_expect(shorten, square.short_word(), 1, "SHORTEN 40/40 before CTRL");
    write_expect(ctrl, square.ctrl_word(), 0, "CTRL back to a square code");
    write_expect(shorten, square.short_word(), 0, "SHORTEN 40/40 with a square code staged");
    write_expect(shorten, 32'h0031_0000, 1, "SHORTEN 49 with a square code staged");
    write_expect(ctrl, cube.ctrl_word(), 1, "CTRL code 3 again with 40/40 staged");
    commit(8'(1 << p));
    send_next(make_frame(p, NOISE_LIGHT));
  endtask
endclass

// A younger square frame that finishes early waits behind an older cube
// frame while the output is stalled. A leading frame is held on its TLAST
// beat so that the output stays stalled while the younger frames finish.
class tb_top_test_cube_held_younger extends tb_top_cube_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"cube_younger_held", "code_3"};
  endfunction

  virtual function int default_frames();
    return 2;
  endfunction

  virtual task body();
    bit [31:0] value;
    program_profile(1, square_profile(2, 10, 30, 2, 1));
    program_profile(2, cube_profile(4, 0, 1, 0));
    commit(8'h06);
    set_traffic(0, 1, 100, 0, 1);
    for (int round = 0; round < frames; round++) begin
      int base = env.sb.delivered;
      send(make_frame(1, NOISE_CLEAN));
      wait_last_pending(40 * half_cycles);
      hold_outputs();
      send(make_frame(2, NOISE_LIGHT, round));
      send(make_frame(1, NOISE_CLEAN));
      send(make_frame(1, NOISE_CLEAN, 1));
      env.wait_source_idle();

      // The square frames stop after two half-iterations each, well inside
      // the first half of the cube frame's three passes
      env.wait_cycles(int'(iteration_cycles / 2));
      read_raw(`EKT_REG_STATUS, value);
      if (env.sb.outstanding() == 4 && engine_bits(value) != 0) env.sb.hit("cube_younger_held");
      release_outputs();
      env.sink.ready_pct = 30;
      env.soft_sink.ready_pct = 30;
      wait_delivered_cube(base + 4, 1);
    end
  endtask
endclass

// Case of the three-pass failure rule, built by hand on an all-zero cube.
// The 16 samples of a grid at column x0, rows y1 to y4 (the support of a
// weight-4 Y codeword) and planes z1 to z4 (that of a weight-4 Z codeword)
// are received as a weak 1, everything else as a strong 0. With L = 1, early
// termination off and alpha[2] = 0, the X pass clears the grid and leaves
// V = 0, the Y pass reads the channel again and sets the grid, and the Z pass
// changes nothing. The 16 X-lines through the grid are left with odd parity,
// although the last two passes decoded to codewords and the last changed no
// bit. With alpha[2] = 16 the X pass's correction carries into the Y pass and
// the frame converges with 16 corrected bits.
//
// We check the model pass by pass before any frame goes in, because the
// scoreboard streams every accepted beat into the same model frame. The
// ports show no single pass, so the RTL is held to the final D, the status,
// the soft bytes of an exported frame and the skip counters.
class tb_top_test_cube_grid extends tb_top_cube_test;
  ekt_cube_grid grid;
  int power_xy[31];
  int power_z[15];
  int skips[4][4];

  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"cube_frame_failed", "cube_frame_converged", "cube_grid_checked",
                 "cube_soft_frame"};
  endfunction

  virtual function int default_frames();
    return 3;
  endfunction

  function tb_top_frame grid_frame(int p, tb_top_profile prof);
    tb_top_frame frame = new(q, p);
    int width = 32 - prof.s_cols;
    int plane = (32 - prof.s_rows) * width;
    int zero = (1 << (q - 1)) - 1;
    int weak_one = (1 << (q - 1)) | 1;
    int beat_samples = ekt_stream_widths::in_samples;
    logic [`EKT_TB_IN_DATA_W-1:0] word;
    frame.build(prof, NOISE_CLEAN, 0, LEN_EXACT);
    foreach (frame.data[b]) begin
      word = frame.data[b];
      for (int n = 0; n < beat_samples; n++) begin
        if (beat_samples * b + n < frame.samples) frame.put_sample(word, n, zero);
      end
      frame.data[b] = word;
    end
    foreach (grid.ys[i]) begin
      foreach (grid.zs[j]) begin
        int index = grid.zs[j] * plane + (grid.ys[i] - prof.s_rows) * width + (grid.x0 - prof.s_cols);
        int beat = index / beat_samples;
        int lane = index % beat_samples;
        word = frame.data[beat];
        frame.put_sample(word, lane, weak_one);
        frame.data[beat] = word;
      end
    end
    frame.hard_errors = 16;
    return frame;
  endfunction

  // Sample (x, y, z) of the model's cube
  function int flat(int x, int y, int z);
    return (32 * z + y) * 32 + x;
  endfunction

  // Word `index` of pass h runs through the grid. X-lines are numbered
  // 32z + y, Y-lines 32z + x and Z-lines 32y + x.
  function bit word_on_grid(int h, int index);
    case (h % 3)
      1: return grid.on_grid(grid.x0, index % 32, index / 32);
      2: return grid.on_grid(index % 32, grid.ys[0], index / 32);
      default: return grid.on_grid(index % 32, index / 32, grid.zs[0]);
    endcase
  endfunction

  // Status word of the model for a frame of the active profile
  function int model_status(tb_top_frame frame);
    ekt_dpi_frame_begin(q, frame.profile_idx);
    for (int index = 0; index < frame.samples; index++)
      ekt_dpi_frame_sample(frame.sample_at(index));
    ekt_dpi_frame_end();
    return ekt_dpi_out_user();
  endfunction

  // D after pass h holds the grid where grid_set[h] says and zeros
  // elsewhere. A word changes when its pass moved the grid and the word runs
  // through it, and every word of every pass decodes to a codeword.
  function void check_passes(string what, bit grid_set[4]);
    for (int h = 0; h <= 3; h++) begin
      int wrong = 0;
      for (int z = 0; z < 16; z++)
        for (int y = 0; y < 32; y++)
          for (int x = 0; x < 32; x++)
            if (ekt_dpi_frame_pass_d(h, flat(x, y, z)) != int'(grid.on_grid(x, y, z) && grid_set[h]))
              wrong++;
      if (wrong != 0)
        fail_case($sformatf("%s: the model's D after pass %0d is wrong at %0d samples", what, h,
                            wrong));
    end

    for (int h = 1; h <= 3; h++) begin
      int words = (h % 3 == 0) ? 1024 : 512;
      int changed = 0;
      bit moved = grid_set[h] != grid_set[h-1];
      for (int index = 0; index < words; index++) begin
        bit expected = moved && word_on_grid(h, index);
        if (ekt_dpi_frame_word_changed(h, index) != int'(expected))
          fail_case($sformatf("%s: the model has word %0d of pass %0d changed %0d, expected %0d",
                              what, index, h, ekt_dpi_frame_word_changed(h, index), expected));
        if (ekt_dpi_frame_word_codeword(h, index) != 1)
          fail_case($sformatf("%s: word %0d of pass %0d is not a codeword in the model", what,
                              index, h));
        changed += int'(expected);
      end
      if (ekt_dpi_frame_pass_changed(h) != int'(changed != 0) ||
          ekt_dpi_frame_pass_codeword(h) != 1)
        fail_case($sformatf("%s: the model's flags of pass %0d are changed %0d codeword %0d",
                            what, h, ekt_dpi_frame_pass_changed(h),
                            ekt_dpi_frame_pass_codeword(h)));
      $display("%s: pass %0d changed %0d of %0d words, every word a codeword", what, h, changed,
               words);
    end
  endfunction

  // S1 and parity of the final D along one line, the X-line at (y, z) = (a, b),
  // the Y-line at (x, z) = (a, b) or the Z-line at (x, y) = (a, b)
  function void line_sums(int direction, int a, int b, output int s1, output int parity);
    int length = (direction == 2) ? 16 : 32;
    s1 = 0;
    parity = 0;
    for (int n = 0; n < length; n++) begin
      int sample = (direction == 0) ? flat(n, a, b) : (direction == 1) ? flat(a, n, b) : flat(a, b, n);
      if (ekt_cube_grid::model_d(3, sample)) begin
        parity ^= 1;
        if (n < length - 1) s1 ^= (direction == 2) ? power_z[14-n] : power_xy[30-n];
      end
    end
  endfunction

  // The final D line by line with our own S1 and parity. Every Y- and
  // Z-line is a codeword, and an X-line has odd parity exactly when it runs
  // through a grid that is set.
  function void check_lines(string what, bit grid_final);
    int odd_lines = 0;
    int s1;
    int parity;
    for (int z = 0; z < 16; z++)
      for (int y = 0; y < 32; y++) begin
        bit through = grid_final && grid.on_grid(grid.x0, y, z);
        line_sums(0, y, z, s1, parity);
        if (through && parity == 1) odd_lines++;
        else if (through || s1 != 0 || parity != 0)
          fail_case($sformatf("%s: X-line y %0d z %0d has S1 %0d parity %0d", what, y, z, s1,
                              parity));
      end

    for (int z = 0; z < 16; z++)
      for (int x = 0; x < 32; x++) begin
        line_sums(1, x, z, s1, parity);
        if (s1 != 0 || parity != 0)
          fail_case($sformatf("%s: Y-line x %0d z %0d has S1 %0d parity %0d", what, x, z, s1,
                              parity));
      end

    for (int y = 0; y < 32; y++)
      for (int x = 0; x < 32; x++) begin
        line_sums(2, x, y, s1, parity);
        if (s1 != 0 || parity != 0)
          fail_case($sformatf("%s: Z-line x %0d y %0d has S1 %0d parity %0d", what, x, y, s1,
                              parity));
      end
    $display("%s: %0d X-lines with odd parity, every Y- and Z-line a codeword", what, odd_lines);
  endfunction

  // Decodes the grid on profile p with the model and checks it pass by pass
  function void check_model(int p, bit grid_set[4], int failed, int corrected);
    tb_top_profile prof = env.sb.regs.active[p];
    string what = $sformatf("grid frame of profile %0d", p);
    int status = model_status(grid_frame(p, prof));
    int half = status[`EKT_ST_HALF_LSB+:`EKT_HALF_W];
    int failure = status[`EKT_ST_FAIL_BIT];
    int corr = status[`EKT_ST_CORR_LSB+:`EKT_ST_CORR_W];
    bit two_pass_clear;
    bit three_pass_clear;

    // Status
    if (half != 3 || failure != failed || corr != corrected)
      fail_case($sformatf("%s: the model gives HALF %0d FAIL %0d CORR %0d, expected 3, %0d, %0d",
                          what, half, failure, corr, failed, corrected));

    // Passes and lines
    check_passes(what, grid_set);
    check_lines(what, grid_set[3]);

    // Only the three-pass rule sees the Y pass's change
    two_pass_clear = ekt_dpi_frame_pass_codeword(2) == 1 && ekt_dpi_frame_pass_codeword(3) == 1 &&
        ekt_dpi_frame_pass_changed(3) == 0;
    three_pass_clear = two_pass_clear && ekt_dpi_frame_pass_codeword(1) == 1 &&
        ekt_dpi_frame_pass_changed(2) == 0;
    if (!two_pass_clear || int'(!three_pass_clear) != failure)
      fail_case($sformatf("%s: two-pass rule clear %0d, three-pass rule clear %0d, FAIL %0d",
                          what, two_pass_clear, three_pass_clear, failure));

    // Only the wholly shortened words are skipped
    skips[p][1] = 16 * prof.s_rows;
    skips[p][2] = 16 * prof.s_cols;
    skips[p][3] = 1024 - (32 - prof.s_cols) * (32 - prof.s_rows);
    for (int h = 1; h <= 3; h++)
      if (ekt_dpi_frame_skipped(h) != skips[p][h])
        fail_case($sformatf("%s: the model skipped %0d words in pass %0d, expected %0d", what,
                            ekt_dpi_frame_skipped(h), h, skips[p][h]));
  endfunction

  task read_counters(output bit [31:0] counts[4]);
    read(`EKT_REG_FAILURES, counts[0]);
    read(`EKT_REG_SKIP_ROWS, counts[1]);
    read(`EKT_REG_SKIP_COLS, counts[2]);
    read(`EKT_REG_SKIP_Z, counts[3]);
  endtask

  virtual task body();
    tb_top_profile steered = cube_profile(3, 2, 1, 0);
    tb_top_profile carried;
    tb_top_profile exported;
    bit [31:0] start_counts[4];
    bit [31:0] end_counts[4];
    int expected[4] = '{0, 0, 0, 0};
    string names[4] = '{"FAILURES", "SKIP_ROWS", "SKIP_COLS", "SKIP_Z"};

    grid = new(steered.s_rows, steered.s_cols);
    for (int e = 0; e < 31; e++) power_xy[e] = ekt_cube_grid::small_power(32, e);
    for (int e = 0; e < 15; e++) power_z[e] = ekt_cube_grid::small_power(16, e);
    $display("grid at x0 %0d, y %p, z %p", grid.x0, grid.ys, grid.zs);

    // Profiles
    steered.alpha[2] = 0;
    steered.threshold = (1 << q) - 1;
    carried = steered.clone();
    carried.alpha[2] = 16;
    exported = steered.clone();
    exported.soft_export = 1;
    program_profile(1, steered);
    program_profile(2, carried);
    program_profile(3, exported);
    commit(8'h0E);
    set_traffic(0, 1, 100, 0, 1);

    // Model, pass by pass
    check_model(1, '{1, 0, 1, 1}, 1, 0);
    check_model(2, '{1, 0, 0, 0}, 0, 16);
    check_model(3, '{1, 0, 1, 1}, 1, 0);
    env.sb.hit("cube_grid_checked");

    // RTL
    read_counters(start_counts);
    for (int i = 0; i < frames; i++) begin
      int p = 1 + i % 3;
      send_next(grid_frame(p, env.sb.regs.active[p]));
      expected[0] += (p == 2) ? 0 : 1;
      for (int h = 1; h <= 3; h++) expected[h] += skips[p][h];
    end

    // With L = 1 each skip counter takes one pass of every frame
    wait_delivered_cube(frames, 1);
    read_counters(end_counts);
    for (int n = 0; n < 4; n++)
      if (end_counts[n] - start_counts[n] != expected[n])
        fail_case($sformatf("%s rose by %0d, expected %0d", names[n],
                            end_counts[n] - start_counts[n], expected[n]));
  endtask
endclass

// Cube frames whose V values reach saturation: alpha 16 throughout, the
// largest beta and noisy input, half of them exported so that R'_out at VMAX
// shows on the soft output, and one adaptive profile whose A reaches the clamp
class tb_top_test_cube_vsat extends tb_top_cube_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"cube_soft_vmax", "cube_soft_frame", "cube_stop_limit"};
  endfunction

  virtual function int default_frames();
    return 4;
  endfunction

  virtual task body();
    tb_top_profile saturating = cube_profile(0, 0, 1, 0);
    tb_top_profile adaptive;
    for (int h = 1; h <= 16; h++) begin
      saturating.alpha[h] = 16;
      saturating.beta[h] = (1 << (q + 1)) - 1;
    end
    saturating.soft_export = 1;
    adaptive = saturating.clone();
    adaptive.adapt = 1;
    adaptive.s_rows = 6;
    program_profile(1, saturating);
    saturating.soft_export = 0;
    saturating.s_cols = 12;
    program_profile(2, saturating);
    program_profile(3, adaptive);
    commit(8'h0E);
    set_traffic(5, 3, 80, 1, 800);
    random_soft_traffic();
    send_next(make_frame(1, NOISE_HEAVY, 3));
    send_next(make_frame(2, NOISE_MEDIUM, 2));
    send_next(make_frame(3, NOISE_HEAVY));
    for (int i = 3; i < frames; i++) send_next(make_frame(1 + i % 3, NOISE_RANDOM));
  endtask
endclass

// Square and cube frames in the two contexts of one engine (NENG = 1), with
// the input saturated so that all three slots stay held, and long stalls on
// the output
class tb_top_test_cube_engine_mix extends tb_top_cube_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"all_slots_held", "profile_switch", "code_3", "output_stall_2000"};
    budget(frames + 4, (mpar >= 8) ? 4 : 1);
  endfunction

  virtual function int default_frames();
    return 6;
  endfunction

  virtual task body();
    int limit = (mpar >= 8) ? 4 : 1;
    program_profile(1, square_profile(0, 0, 0, 4, 0));
    program_profile(2, cube_profile(0, 0, limit, 0));
    program_profile(3, square_profile(2, 12, 7, 4, 1));
    commit(8'h0E);
    set_traffic(0, 1, 40, 10, 3000);
    random_soft_traffic();
    for (int i = 0; i < frames; i++)
      send(make_frame((i % 2 == 1) ? 2 : 1 + 2 * ((i / 2) % 2), NOISE_LIGHT, $urandom_range(2, 0)));

    // One long stall at the first output beat, which the random stalls
    // reach only at some seeds when MPAR = 8
    @(posedge env.vif.clk iff env.vif.m_axis_tvalid);
    env.sink.stall_left = 2500;
  endtask
endclass

// Every 3D shortening at full input rate with both outputs always ready, one
// frame each, so that a_ingress_time sees each plane size reach its TLAST
// beat with the tile writer behind the input. A 3D frame holds the engine for
// 16,384 cycles at m = 4 and 65,536 at m = 2, so there we send only the
// shortenings that make_pairs picks. At m = 8 paused frames must bring the
// worst 3D ingress time up to the checker's limit.
class tb_top_test_cube_ingress_bound extends tb_top_cube_test;
  int s_y_list[$];
  int s_x_list[$];
  int pause_frames;

  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"code_3", "cube_max_shortening"};
    make_pairs();
    pause_frames = (mpar == 8) ? 21 : 0;
    frames = s_y_list.size() + pause_frames;
    budget(frames + 4, 1);
  endfunction

  function void make_pairs();
    int rows[$];
    int cols[$];
    if (mpar == 8) begin
      for (int s = 0; s <= 12; s++) begin
        rows.push_back(s);
        cols.push_back(s);
      end
    end else if (mpar == 4) begin
      rows = '{0, 1, 6, 11, 12};
      for (int s = 0; s <= 12; s++) cols.push_back(s);
    end else begin
      rows = '{0, 7, 8, 11, 12};
      cols = '{0, 1, 6, 11, 12};
    end
    foreach (rows[i]) begin
      foreach (cols[j]) begin
        s_y_list.push_back(rows[i]);
        s_x_list.push_back(cols[j]);
      end
    end
  endfunction

  // Eight shortenings a round, one per profile. A round is programmed only
  // once the source has sent the last one, so every frame has taken its
  // snapshot by then.
  virtual task body();
    set_traffic(0, 1, 100, 0, 1);
    for (int first = 0; first < s_y_list.size(); first += 8) begin
      int count = (s_y_list.size() - first < 8) ? s_y_list.size() - first : 8;
      env.wait_source_idle();
      for (int p = 0; p < count; p++)
        program_profile(p, cube_profile(s_y_list[first+p], s_x_list[first+p], 1, 1));
      commit(8'hFF);
      for (int p = 0; p < count; p++) send(make_frame(p, NOISE_CLEAN));
    end

    // Full rate gives one phase per shortening, 28 cycles at most. A pause of
    // 16 cycles after one of beats 170 to 190 lets the writer catch up, and
    // planes 14 and 15 then come in at full rate with the writer waiting for
    // plane 14, which after some of those beats reaches the 3D limit.
    env.wait_source_idle();
    if (pause_frames == 0) begin
      check_worst_ingress();
      return;
    end
    program_profile(0, cube_profile(12, 12, 1, 1));
    commit(8'h01);
    for (int i = 0; i < pause_frames; i++) begin
      tb_top_frame frame = make_frame(0, NOISE_CLEAN);
      frame.pause_beat = 170 + i;
      frame.pause_cycles = 16;
      send(frame);
    end

    // The drain at the end allows for a few frames in flight only
    env.wait_source_idle();
    check_worst_ingress();
  endtask

  // Once every frame has left, the checker has seen each one READY. We read
  // its worst 3D time and limit by hierarchical name, because no port shows
  // the READY event. A netlist build has no checker, so the test fails there.
  task check_worst_ingress();
    int worst;
    int limit;
    wait_delivered_cube(frames, 1);
`ifdef EKT_NETLIST_NENG
    fail_case("the 3D ingress time needs the top checker, which a netlist build does not bind");
    return;
`else
    worst = tb_top.dut.u_top_checker.worst_cube;
    limit = tb_top.dut.u_top_checker.INGRESS_LIMIT_CUBE;
`endif
    $display("worst 3D ingress time %0d cycles, limit %0d", worst, limit);
    if (worst == 0) fail_case("the top checker timed no 3D frame");
    if (worst > limit)
      fail_case($sformatf("worst 3D ingress time %0d cycles is above the limit of %0d", worst,
                          limit));
    if (mpar == 8 && worst != limit)
      fail_case($sformatf("no 3D frame reached the ingress limit of %0d cycles (worst %0d)",
                          limit, worst));
  endtask
endclass

function automatic tb_top_test tb_top_select_cube_test(tb_top_env env, string name);
  tb_top_test_cube_frames frames;
  tb_top_test_cube_mixed mixed;
  tb_top_test_cube_max_shorten max_shorten;
  tb_top_test_cube_limits limits;
  tb_top_test_cube_soft_adapt soft_adapt;
  tb_top_test_cube_length length;
  tb_top_test_cube_commit_switch commit_switch;
  tb_top_test_cube_reset_z reset_z;
  tb_top_test_cube_pslverr pslverr;
  tb_top_test_cube_held_younger held_younger;
  tb_top_test_cube_grid grid;
  tb_top_test_cube_vsat vsat;
  tb_top_test_cube_engine_mix engine_mix;
  tb_top_test_cube_ingress_bound ingress_bound;
  string base = tb_top_variant_base(name);

  case (base)
    "top_3d_frames": begin
      frames = new(env, name);
      return frames;
    end
    "top_3d_mixed": begin
      mixed = new(env, name);
      return mixed;
    end
    "top_3d_max_shorten": begin
      max_shorten = new(env, name);
      return max_shorten;
    end
    "top_3d_limits": begin
      limits = new(env, name);
      return limits;
    end
    "top_3d_soft_adapt": begin
      soft_adapt = new(env, name);
      return soft_adapt;
    end
    "top_3d_length": begin
      length = new(env, name);
      return length;
    end
    "top_3d_commit_switch": begin
      commit_switch = new(env, name);
      return commit_switch;
    end
    "top_3d_reset_z": begin
      reset_z = new(env, name);
      return reset_z;
    end
    "top_3d_pslverr": begin
      pslverr = new(env, name);
      return pslverr;
    end
    "top_3d_held_younger": begin
      held_younger = new(env, name);
      return held_younger;
    end
    "top_3d_grid": begin
      grid = new(env, name);
      return grid;
    end
    "top_3d_vsat": begin
      vsat = new(env, name);
      return vsat;
    end
    "top_3d_engine_mix": begin
      engine_mix = new(env, name);
      return engine_mix;
    end
    "top_3d_ingress_bound": begin
      ingress_bound = new(env, name);
      return ingress_bound;
    end
    default: return null;
  endcase
endfunction
