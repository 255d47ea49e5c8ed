// Top-level tests of the adaptive coefficient

class tb_top_adapt_test extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
  endfunction

  // An adaptive profile with the published alpha schedule and the reset betas
  function tb_top_profile adapt_profile(int code, int s_rows, int s_cols, int limit,
                                        int early_term);
    tb_top_profile prof = new(q);
    prof.adapt = 1;
    prof.code = code;
    prof.s_rows = s_rows;
    prof.s_cols = s_cols;
    prof.limit = limit;
    prof.early_term = early_term;
    prof.set_published_alpha();
    return prof;
  endfunction

  task random_traffic();
    set_traffic($urandom_range(30, 0), $urandom_range(20, 1), $urandom_range(100, 20),
                $urandom_range(6, 0), $urandom_range(3000, 1));
    random_soft_traffic();
  endtask

  // Both outputs always ready
  task open_outputs();
    env.sink.script.delete();
    env.soft_sink.script.delete();
    set_sink_modes(SINK_RANDOM);
    env.sink.ready_pct = 100;
    env.sink.stall_per_10k = 0;
    set_soft_traffic(100, 0, 1);
  endtask

  task send_and_wait(tb_top_frame frame);
    int target = env.sb.delivered + 1;
    send(frame);
    wait_until_delivered(target, 40 * half_cycles);
  endtask
endclass

// Single adaptive frames with gaps, so that one context of the engine
// decodes alone and the first band of every half-iteration follows its
// decision closely
class tb_top_test_adapt_alone extends tb_top_adapt_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"adapt_frame", "adapt_update_context_alone", "adapt_stop_early",
                 "adapt_stop_limit"};
  endfunction

  virtual function int default_frames();
    return 6;
  endfunction

  virtual task body();
    program_profile(1, adapt_profile(0, 0, 0, max_limit, 1));
    program_profile(2, adapt_profile(1, $urandom_range(20, 0), $urandom_range(20, 0), 2, 0));
    begin
      tb_top_profile drawn = random_profile(max_limit);
      drawn.adapt = 1;
      program_profile(3, drawn);
    end
    commit(8'h0E);
    set_traffic(0, 1, 100, 0, 1);
    set_soft_traffic(100, 0, 1);
    for (int i = 0; i < frames; i++) begin
      int p = 1 + i % 3;
      send_and_wait(make_frame(p, (i % 2 == 0) ? NOISE_LIGHT : NOISE_MEDIUM,
                               $urandom_range(4, 0)));
      env.wait_cycles($urandom_range(int'(half_cycles), 20));
    end
  endtask
endclass

// Adaptive frames that stop after two or three half-iterations, each
// followed at once by a frame with ADAPT clear. The input is saturated, so
// the context that stops takes the waiting frame in the next cycles.
class tb_top_test_adapt_stop_table extends tb_top_adapt_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"adapt_stop_early", "adapt_stop_then_table_take"};
  endfunction

  virtual function int default_frames();
    return 12;
  endfunction

  virtual task body();
    tb_top_profile table_copy = random_profile(max_limit);
    tb_top_profile long_copy = new(q);
    table_copy.adapt = 0;
    table_copy.early_term = 1;
    table_copy.soft_export = 0;
    long_copy.limit = 3;
    long_copy.early_term = 0;
    program_profile(1, adapt_profile(0, 0, 0, 4, 1));
    program_profile(2, table_copy);
    program_profile(3, long_copy);
    program_profile(4, adapt_profile(2, 10, 30, 3, 1));
    commit(8'h1E);
    open_outputs();
    set_traffic(0, 1, 100, 0, 1);

    // One long frame holds the other context while the pairs go through
    for (int i = 0; i < frames; i++) begin
      if (i % 4 == 0) send(make_frame(3, NOISE_LIGHT));
      send(make_frame((i % 3 == 2) ? 4 : 1, (i % 2 == 0) ? NOISE_CLEAN : NOISE_LIGHT,
                      $urandom_range(2, 0)));
      send(make_frame(2, NOISE_LIGHT, $urandom_range(2, 0)));
    end
  endtask
endclass

// ADAPT of profile 3 flipped by commits while frames naming it are in flight
class tb_top_test_adapt_commit extends tb_top_adapt_test;
  localparam integer P = 3;
  bit traffic_done;

  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"adapt_flip_meets_first_beat", "adapt_flip_mid_input", "adapt_flip_frame_held",
                 "adapt_flip_mid_output", "adapt_frame", "commit_one_before_first_beat",
                 "commit_one_after_first_beat"};
  endfunction

  virtual function int default_frames();
    return 10;
  endfunction

  // Stages profile P with ADAPT flipped and nothing else changed
  task stage_flip();
    tb_top_profile prof = env.sb.regs.staging[P].clone();
    prof.adapt = !env.sb.regs.active[P].adapt;
    write(prof_addr(P, `EKT_PROF_CTRL), prof.ctrl_word());
  endtask

  // As in top_commit_first_beat: offset 0 puts the first beat one cycle
  // before the commit, 1 on its edge and 2 one cycle after it
  task aligned(int offset);
    tb_top_frame frame = new(q, P);
    tb_top_apb_req req;
    stage_flip();
    env.wait_drained(40 * half_cycles, "before an aligned commit");
    frame.build(env.sb.regs.active[P], NOISE_LIGHT, 1, LEN_EXACT);
    frame.lead_gap = offset;
    @(negedge env.vif.clk);
    req = new(1, `EKT_REG_COMMIT, 32'(1 << P), 4'hf, 1);
    env.apb.queue.push_back(req);
    send(frame);
    while (!req.done) @(posedge env.vif.clk);
  endtask

  task flip();
    stage_flip();
    commit(8'(1 << P));
  endtask

  task flip_mid_input();
    tb_top_frame frame = make_frame(P, NOISE_LIGHT, 1);
    frame.pause_beat = 3;
    frame.pause_cycles = 400;
    env.wait_drained(40 * half_cycles, "before a flip mid input");
    send(frame);
    while (!(env.sb.in_frame && env.sb.in_beats >= 3)) @(posedge env.vif.clk);
    flip();
  endtask

  task flip_held();
    env.wait_drained(40 * half_cycles, "before a flip while held");
    hold_outputs();
    send(make_frame(1, NOISE_LIGHT));
    send(make_frame(P, NOISE_LIGHT, 1));
    env.wait_source_idle();
    while (env.sb.in_frame) @(posedge env.vif.clk);
    flip();
    release_outputs();
  endtask

  task flip_mid_output();
    env.wait_drained(40 * half_cycles, "before a flip mid output");
    send(make_frame(P, NOISE_LIGHT, 1));
    send(make_frame(P, NOISE_LIGHT, 1));
    wait_last_pending(40 * half_cycles);
    hold_outputs();
    flip();
    release_outputs();
  endtask

  task frames_thread();
    for (int i = 0; i < frames; i++) begin
      int p = (i % 2 == 0) ? P : $urandom_range(2, 1);
      env.wait_source_idle();
      send(make_frame(p, random_noise(), $urandom_range(3, 0), random_length(10)));
    end
    traffic_done = 1;
  endtask

  task flip_thread();
    while (!traffic_done) begin
      env.wait_cycles($urandom_range(4000, 500));
      flip();
    end
  endtask

  virtual task body();
    tb_top_profile prof = random_profile(max_limit);
    prof.adapt = 1;
    prof.limit = (max_limit > 2) ? max_limit : 2;
    program_profile(P, prof);
    program_profile(1, adapt_profile(1, 20, 20, 2, 1));
    program_profile(2, random_profile(max_limit));
    commit(8'h0E);
    set_traffic(0, 1, 100, 0, 1);
    set_soft_traffic(100, 0, 1);

    for (int offset = 0; offset < 3; offset++) aligned(offset);
    flip_mid_input();
    flip_held();
    flip_mid_output();

    random_traffic();
    traffic_done = 0;
    fork
      frames_thread();
      flip_thread();
    join
  endtask
endclass

// Every code, with the profiles alternating between frames, most of them
// at s_r = s_c = 48
class tb_top_test_adapt_codes extends tb_top_adapt_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"adapt_code_0", "adapt_code_1", "adapt_code_2", "adapt_max_shortening",
                 "profile_switch", "adapt_stop_early", "adapt_stop_limit"};
  endfunction

  virtual function int default_frames();
    return 12;
  endfunction

  virtual task body();
    program_profile(1, adapt_profile(0, 48, 48, max_limit, 1));
    program_profile(2, adapt_profile(1, 48, 48, 2, 0));
    program_profile(3, adapt_profile(2, 48, 48, max_limit, 1));
    begin
      tb_top_profile table_copy = random_profile(max_limit);
      tb_top_profile drawn = random_profile(max_limit);
      table_copy.adapt = 0;
      table_copy.s_rows = 48;
      table_copy.s_cols = 48;
      drawn.adapt = 1;
      program_profile(4, table_copy);
      program_profile(5, drawn);
    end
    commit(8'h3E);
    random_traffic();
    for (int i = 0; i < frames; i++) begin
      int order[5] = '{1, 4, 2, 5, 3};
      env.wait_source_idle();
      send(make_frame(order[i%5], random_noise(), $urandom_range(4, 0)));
      if ($urandom_range(3, 0) == 0) random_traffic();
    end
  endtask
endclass

// Early, late and single-beat TLAST on adaptive frames. An early frame's S_R
// counts only the samples that arrived, so its A is small.
class tb_top_test_adapt_length extends tb_top_adapt_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"adapt_length_early", "adapt_length_late", "adapt_length_single"};
  endfunction

  virtual task body();
    program_profile(1, adapt_profile(0, 0, 0, 2, 1));
    program_profile(2, adapt_profile(1, 20, 33, 2, 0));
    commit(8'h06);
    set_traffic(10, 3, 70, 0, 1);
    set_soft_traffic(100, 0, 1);
    send_next(make_frame(1, NOISE_LIGHT, 0, LEN_EARLY));
    send_next(make_frame(2, NOISE_LIGHT, 0, LEN_LATE));
    send_next(make_frame(1, NOISE_LIGHT, 0, LEN_SINGLE));
    send_next(make_frame(2, NOISE_LIGHT, 0, LEN_EARLY));
    send_next(make_frame(1, NOISE_LIGHT, 0, LEN_LATE, 1));
    send_next(make_frame(2, NOISE_LIGHT, 0, LEN_SINGLE));

    // Back to back
    set_traffic(0, 1, 70, 0, 1);
    for (int i = 0; i < frames; i++)
      send(make_frame(1 + i % 2, NOISE_LIGHT, 0, random_length(60)));
  endtask
endclass

// The clamp at 255 (alpha 16 against small betas, so the estimate is weak
// beside S_R) and a zero alpha, which gives A = 0
class tb_top_test_adapt_clamp extends tb_top_adapt_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"adapt_coef_clamp", "adapt_alpha_zero"};
  endfunction

  virtual function int default_frames();
    return 4;
  endfunction

  virtual task body();
    tb_top_profile clamped = adapt_profile(0, 0, 0, 2, 0);
    tb_top_profile silent = adapt_profile(1, 0, 0, 2, 0);
    for (int h = 1; h <= 16; h++) begin
      clamped.alpha[h] = 16;
      clamped.beta[h] = $urandom_range(2, 1);
      silent.alpha[h] = 0;
    end
    program_profile(1, clamped);
    program_profile(2, silent);
    commit(8'h06);
    set_traffic(10, 3, 80, 0, 1);
    set_soft_traffic(100, 0, 1);
    for (int i = 0; i < frames; i++)
      send_next(make_frame(1 + i % 2, (i < 2) ? NOISE_CLEAN : NOISE_LIGHT, $urandom_range(3, 0)));
  endtask
endclass

// E(h) = 0. Clean frames of codes 0 and 1 decode every word to one codeword
// with no competitor (or skip it at threshold 0), so with every beta zero
// both S_C and N_B x beta vanish. Random data then makes most words fail.
class tb_top_test_adapt_estimate_zero extends tb_top_adapt_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"adapt_estimate_zero", "frame_failed"};
  endfunction

  virtual function int default_frames();
    return 4;
  endfunction

  virtual task body();
    for (int p = 1; p <= 3; p++) begin
      tb_top_profile prof = adapt_profile((p == 2) ? 1 : 0, 0, 0, 2, 0);
      for (int h = 1; h <= 16; h++) prof.beta[h] = (p == 3) ? $urandom_range(3, 0) : 0;
      prof.threshold = (p == 1) ? 0 : prof.vmax();
      program_profile(p, prof);
    end
    commit(8'h0E);
    set_traffic(10, 3, 80, 0, 1);
    set_soft_traffic(100, 0, 1);
    for (int i = 0; i < frames; i++) send_next(make_frame(1 + i % 2, NOISE_CLEAN));
    send_next(make_frame(3, NOISE_RANDOM));
    send_next(make_frame(2, NOISE_RANDOM));
  endtask
endclass

// Sixteen half-iterations (L = 8, ET off), and the same frames with ET on
class tb_top_test_adapt_half_16 extends tb_top_adapt_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"adapt_half_16", "adapt_stop_early"};
  endfunction

  virtual function int default_frames();
    return 2;
  endfunction

  virtual task body();
    program_profile(1, adapt_profile(0, 0, 0, 8, 0));
    program_profile(2, adapt_profile(0, 0, 0, 8, 1));
    commit(8'h06);
    set_traffic(10, 3, 80, 0, 1);
    set_soft_traffic(100, 0, 1);
    for (int i = 0; i < frames; i++) begin
      send_next(make_frame(1, NOISE_MEDIUM, $urandom_range(8, 0)));
      send_next(make_frame(2, NOISE_MEDIUM, $urandom_range(8, 0)));
    end
  endtask
endclass

// Resets a few cycles into the division that follows a continue decision
// of an adaptive frame, with a frame and an APB access in the first cycle
// after each. The sequence numbers restart, and adaptive frames sent after
// the reset must get their own A.
class tb_top_test_adapt_reset extends tb_top_adapt_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"reset_mid_division", "first_cycle_beat", "apb_first_cycle", "adapt_frame"};
  endfunction

  virtual function int default_frames();
    return 4;
  endfunction

  task setup_profiles();
    program_profile(1, adapt_profile(0, 0, 0, 3, 0));
    program_profile(2, adapt_profile(2, 30, 12, 2, 1));
    commit(8'h06);
  endtask

  task reset_round();
    longint start;
    env.wait_drained(40 * half_cycles, "before a reset round");
    setup_profiles();
    send(make_frame(1, NOISE_LIGHT));
    send(make_frame(2, NOISE_LIGHT));
    send(make_frame(1, NOISE_MEDIUM));
    start = env.cycle;
    while (!ekt_coef_pkg::division_pending()) begin
      @(posedge env.vif.clk);
      if (env.cycle - start > 40 * half_cycles) fail_case("no division seen in flight");
    end
    env.wait_cycles($urandom_range(4, 0));
    $display("reset at cycle %0d, %0d frames in flight, division %0s", env.cycle,
             env.sb.outstanding(), ekt_coef_pkg::division_pending() ? "pending" : "done");
    reset_with_frame_and_read($urandom_range(8, 4), $urandom_range(7, 0), NOISE_LIGHT, 1,
                              LEN_EXACT, `EKT_REG_ID);

    // The profiles are back to their reset values
    setup_profiles();
    send(make_frame(1, NOISE_LIGHT, 1));
    send(make_frame(2, NOISE_LIGHT, 1));
  endtask

  virtual task body();
    open_outputs();
    set_traffic(0, 1, 100, 0, 1);
    for (int round = 0; round < frames; round++) reset_round();
  endtask
endclass

function automatic tb_top_test tb_top_select_adapt_test(tb_top_env env, string name);
  tb_top_test_adapt_alone alone;
  tb_top_test_adapt_stop_table stop_table;
  tb_top_test_adapt_commit adapt_commit;
  tb_top_test_adapt_codes codes;
  tb_top_test_adapt_length length;
  tb_top_test_adapt_clamp clamp;
  tb_top_test_adapt_estimate_zero estimate_zero;
  tb_top_test_adapt_half_16 half_16;
  tb_top_test_adapt_reset adapt_reset;
  string base = tb_top_variant_base(name);

  case (base)
    "top_adapt_alone": begin
      alone = new(env, name);
      return alone;
    end
    "top_adapt_stop_table": begin
      stop_table = new(env, name);
      return stop_table;
    end
    "top_adapt_commit": begin
      adapt_commit = new(env, name);
      return adapt_commit;
    end
    "top_adapt_codes": begin
      codes = new(env, name);
      return codes;
    end
    "top_adapt_length": begin
      length = new(env, name);
      return length;
    end
    "top_adapt_clamp": begin
      clamp = new(env, name);
      return clamp;
    end
    "top_adapt_estimate_zero": begin
      estimate_zero = new(env, name);
      return estimate_zero;
    end
    "top_adapt_half_16": begin
      half_16 = new(env, name);
      return half_16;
    end
    "top_adapt_reset": begin
      adapt_reset = new(env, name);
      return adapt_reset;
    end
    default: return null;
  endcase
endfunction
