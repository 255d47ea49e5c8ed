// Tests of the top-level testbench, one class each, chosen by +test=NAME

class tb_top_test;
  tb_top_env env;
  string name;
  int q;
  int neng;
  int mpar;
  int frames;
  int max_limit;
  int adapt_pct;
  int cube_pct;
  longint half_cycles;
  longint drain_cycles;
  string required[$];

  function new(tb_top_env env, string name);
    this.env = env;
    this.name = name;
    q = env.q;
    neng = env.neng;
    mpar = env.mpar;
    half_cycles = (128 / mpar) * (128 / mpar) + 300;
    if (!$value$plusargs("frames=%d", frames)) frames = default_frames();
    if (!$value$plusargs("max_limit=%d", max_limit)) max_limit = 3;
    if (!$value$plusargs("adapt_pct=%d", adapt_pct)) adapt_pct = 0;
    if (!$value$plusargs("cube_pct=%d", cube_pct)) cube_pct = 0;
    drain_cycles = longint'(3 * neng + 2) * 16 * half_cycles + 50000;
    env.max_cycles = longint'((frames > 12) ? frames + 8 : 20) * 16 * half_cycles + 200000;
    void'($value$plusargs("max_cycles=%d", env.max_cycles));
  endfunction

  virtual function int default_frames();
    return 6;
  endfunction

  virtual task body();
  endtask

  task run_test();
    $display("test %s: seed %0d NENG %0d MPAR %0d LLR_WIDTH %0d, %0d frames", name, env.seed, neng,
             mpar, q, frames);
    env.reset_start(8);
    env.wait_reset_done();
    body();
    drain();
    final_checks();
    env.sb.report();
    foreach (required[i]) begin
      if (env.sb.hits(required[i]) == 0) begin
        $display("FAILED seed %0d: cover point %s was never hit", env.seed, required[i]);
        $fatal(1, "cover point missed");
      end
    end
    if (env.sb.errors != 0) $fatal(1, "%0d mismatches", env.sb.errors);
    $display("TEST PASSED");
  endtask

  task drain();
    release_outputs();
    env.sink.script.delete();
    env.soft_sink.script.delete();
    env.wait_drained(drain_cycles, "test end");
  endtask

  // Every counter, histogram bin and status register once the block is quiet
  task final_checks();
    bit [31:0] value;
    read(`EKT_REG_FRAMES, value);
    read(`EKT_REG_FAILURES, value);
    read(`EKT_REG_LENERRS, value);
    read(`EKT_REG_SKIP_ROWS, value);
    read(`EKT_REG_SKIP_COLS, value);
    read(`EKT_REG_SKIP_Z, value);
    for (int n = 0; n < 16; n++) read(`EKT_REG_HIST_BASE + 12'(4 * n), value);
    read(`EKT_REG_IRQ_STATUS, value);
    read(`EKT_REG_STATUS, value);
  endtask

  function void fail_case(string what);
    $display("FAILED seed %0d cycle %0d: %s", env.seed, env.cycle, what);
    $fatal(1, "test check failed");
  endfunction

  // APB access; data and PSLVERR are checked against the register model
  task access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, bit check,
              output tb_top_apb_req req);
    req = new(write, addr, wdata, strb, check);
    env.apb.queue.push_back(req);
    while (!req.done) @(posedge env.vif.clk);
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
    tb_top_apb_req req;
    access(1, addr, data, strb, 1, req);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    tb_top_apb_req req;
    access(0, addr, 0, 0, 1, req);
    data = req.rdata;
  endtask

  // ENGINE_EN with every engine enabled
  function int all_engines();
    return (1 << neng) - 1;
  endfunction

  // A read whose data the register model cannot predict at this time
  task read_raw(bit [11:0] addr, output bit [31:0] data);
    tb_top_apb_req req;
    access(0, addr, 0, 0, 0, req);
    data = req.rdata;
  endtask

  function bit [11:0] prof_addr(int p, int offset);
    return `EKT_REG_PROF_BASE + 12'(p) * `EKT_REG_PROF_STRIDE + 12'(offset);
  endfunction

  // A cube profile writes SHORTEN first, because CTRL with code 3 is checked
  // against the staged shortening
  task program_profile(int p, tb_top_profile prof);
    if (prof.cube()) write(prof_addr(p, `EKT_PROF_SHORTEN), prof.short_word());
    write(prof_addr(p, `EKT_PROF_CTRL), prof.ctrl_word());
    if (!prof.cube()) write(prof_addr(p, `EKT_PROF_SHORTEN), prof.short_word());
    for (int i = 0; i < 4; i++) write(prof_addr(p, `EKT_PROF_ALPHA0 + 4 * i), prof.alpha_word(i));
    for (int i = 0; i < 4; i++) write(prof_addr(p, `EKT_PROF_BETA0 + 4 * i), prof.beta_word(i));
  endtask

  task commit(bit [7:0] mask);
    write(`EKT_REG_COMMIT, {24'b0, mask});
  endtask

  // About half the profiles drawn here export their frames, and +adapt_pct
  // of them set ADAPT
  function tb_top_profile random_profile(int limit_cap, int export_pct = 50);
    tb_top_profile prof = new(q);
    prof.randomize_fields(limit_cap, export_pct, adapt_pct, cube_pct);
    return prof;
  endfunction

  // Square profile of a random code with the fields of a cube draw
  function tb_top_profile square_copy(tb_top_profile prof);
    tb_top_profile copy = prof.clone();
    copy.code = $urandom_range(2, 0);
    return copy;
  endfunction

  // A frame for the active copy that the testbench knows now
  function tb_top_frame make_frame(int p, tb_top_noise_e noise, int flips = 0,
                                   tb_top_length_e length = LEN_EXACT, int extra = 0);
    tb_top_frame frame = new(q, p);
    frame.build(env.sb.regs.active[p], noise, flips, length, extra);
    return frame;
  endfunction

  function tb_top_noise_e random_noise();
    return tb_top_frame::random_noise();
  endfunction

  function tb_top_length_e random_length(int error_pct);
    return tb_top_frame::random_length(error_pct);
  endfunction

  task send(tb_top_frame frame);
    env.source.queue.push_back(frame);
  endtask

  // Queues a frame once the source has taken the previous one
  task send_next(tb_top_frame frame);
    while (env.source.queue.size() != 0) @(posedge env.vif.clk);
    send(frame);
  endtask

  // A frame of the reset profile and a register read are queued behind the
  // reset, so both start in its first cycle. The frame skips the source's
  // random lead gap, and other threads see a busy source and queue behind it.
  task reset_with_frame_and_read(int cycles, int p, tb_top_noise_e noise, int flips,
                                 tb_top_length_e length, bit [11:0] addr);
    tb_top_profile reset_profile = new(q);
    tb_top_frame   frame = new(q, p);
    tb_top_apb_req req;
    env.reset_start(cycles);
    frame.build(reset_profile, noise, flips, length);
    frame.start_at_once = 1;
    send(frame);
    req = new(0, addr, 0, 0, 1);
    env.apb.queue.push_back(req);
    env.wait_reset_done();
    while (!req.done) @(posedge env.vif.clk);
  endtask

  // The soft sink takes the same knobs here, and draws its own stalls from them
  task set_traffic(int gap_pct, int max_gap, int ready_pct, int stall_per_10k, int max_stall);
    env.source.gap_pct = gap_pct;
    env.source.max_gap = max_gap;
    env.sink.mode = SINK_RANDOM;
    env.sink.ready_pct = ready_pct;
    env.sink.stall_per_10k = stall_per_10k;
    env.sink.max_stall = max_stall;
    set_soft_traffic(ready_pct, stall_per_10k, max_stall);
  endtask

  task set_soft_traffic(int ready_pct, int stall_per_10k, int max_stall);
    env.soft_sink.mode = SINK_RANDOM;
    env.soft_sink.ready_pct = ready_pct;
    env.soft_sink.stall_per_10k = stall_per_10k;
    env.soft_sink.max_stall = max_stall;
  endtask

  // Backpressure on m_soft_axis drawn apart from that of m_axis
  task random_soft_traffic();
    set_soft_traffic($urandom_range(100, 20), $urandom_range(6, 0), $urandom_range(3000, 1));
  endtask

  function void set_sink_modes(tb_top_sink_mode_e mode);
    env.sink.mode = mode;
    env.soft_sink.mode = mode;
  endfunction

  function void hold_outputs();
    set_sink_modes(SINK_HOLD);
  endfunction

  function void release_outputs();
    set_sink_modes(SINK_RANDOM);
  endfunction

  // The sink of the stream whose TLAST beat waits, after wait_last_pending
  function tb_top_sink pending_sink();
    return env.soft_sink.last_pending ? env.soft_sink : env.sink;
  endfunction

  task wait_until_delivered(int count, longint timeout);
    longint start = env.cycle;
    while (env.sb.delivered < count) begin
      @(posedge env.vif.clk);
      if (env.cycle - start > timeout)
        fail_case($sformatf("frame %0d not delivered within %0d cycles", count - 1, timeout));
    end
  endtask

  function int engine_bits(bit [31:0] value);
    return value & ((1 << neng) - 1);
  endfunction

  // Steps both streams up to a TLAST beat, which is then held
  task wait_last_pending(longint timeout);
    longint start = env.cycle;
    set_sink_modes(SINK_STEP_TO_LAST);
    while (!env.sink.last_pending && !env.soft_sink.last_pending) begin
      @(posedge env.vif.clk);
      if (env.cycle - start > timeout) fail_case("no TLAST beat presented");
    end
  endtask
endclass

class tb_top_test_smoke extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"frame_converged"};
  endfunction

  virtual function int default_frames();
    return 4;
  endfunction

  virtual task body();
    set_traffic(20, 3, 80, 0, 1);
    for (int i = 0; i < frames; i++)
      send_next(make_frame($urandom_range(7, 0), (i == 0) ? NOISE_CLEAN : NOISE_LIGHT));
  endtask
endclass

class tb_top_test_rand_profiles extends tb_top_test;
  bit traffic_done;
  int random_resets;
  int sent;
  int lost;

  function new(tb_top_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("random_resets=%d", random_resets)) random_resets = 0;
    if (random_resets == 0)
      required = '{"profile_switch", "frame_lenerr", "apb_write_error", "half_16"};
    else required = '{"apb_write_error", "reset_in_traffic", "first_cycle_beat", "apb_first_cycle"};
    if (adapt_pct > 0 && random_resets == 0) begin
      required.push_back("adapt_frame");
      required.push_back("adapt_soft_frame");
      required.push_back("adapt_half_16");
    end
  endfunction

  virtual function int default_frames();
    return 30;
  endfunction

  virtual task body();
    env.test_en = ($urandom_range(3, 0) == 0);
    if ($test$plusargs("test_en")) env.test_en = 1;
    if (env.test_en) $display("test_en held high");
    // Profile 7 runs to the limit of eight iterations, where alpha[16] is used
    for (int p = 0; p < 7; p++) program_profile(p, random_profile(max_limit));
    begin
      tb_top_profile longest = random_profile(8);
      if (longest.cube()) longest = square_copy(longest);
      longest.limit = 8;
      longest.early_term = 0;
      if (adapt_pct > 0) longest.adapt = 1;
      program_profile(7, longest);
    end
    commit(8'hFF);
    if (random_resets == 0) send(make_frame(7, NOISE_MEDIUM));
    write(`EKT_REG_IRQ_ENABLE, $urandom_range(7, 0));
    set_traffic($urandom_range(40, 0), $urandom_range(20, 1), $urandom_range(100, 20), 3, 3000);
    random_soft_traffic();

    traffic_done = 0;
    fork
      frames_thread();
      apb_thread();
    join

    drain();
    // Frames that a reset took out of flight do not count
    if (env.sb.delivered < (sent - lost) / 4)
      fail_case($sformatf("only %0d of %0d frames delivered (%0d lost to resets)",
                          env.sb.delivered, sent, lost));
  endtask

  task frames_thread();
    // Each frame is built when the source is free, so that a commit rarely
    // lands between building and sending it
    for (int i = 0; i < frames; i++) begin
      int p = tb_top_frame::random_profile_idx();
      env.wait_source_idle();
      send(make_frame(p, random_noise(), $urandom_range(3, 0), random_length(20)));
      sent++;
      if ($urandom_range(4, 0) == 0) begin
        set_traffic($urandom_range(40, 0), $urandom_range(20, 1), $urandom_range(100, 20), 3, 3000);
        random_soft_traffic();
      end
      if (random_resets != 0 && i == frames / 2 && env.sb.hits("reset_in_traffic") == 0)
        forced_reset();
    end
    traffic_done = 1;
  endtask

  // Short runs can miss every random reset while frames are in flight, so
  // halfway through we reset after a random number of cycles in flight. A
  // frame that leaves before then is followed by another.
  task forced_reset();
    longint start = env.cycle;
    int delay = $urandom_range(int'(half_cycles), 0);
    while (env.sb.outstanding() == 0 || delay > 0) begin
      if (env.sb.outstanding() != 0) delay--;
      else if (env.source.idle()) begin
        send(make_frame(tb_top_frame::random_profile_idx(), random_noise()));
        sent++;
      end
      @(posedge env.vif.clk);
      if (env.cycle - start > 40 * half_cycles)
        fail_case("no frame in flight for the forced reset");
    end
    $display("forced reset at cycle %0d with %0d frames in flight", env.cycle,
             env.sb.outstanding());
    env.sb.hit("reset_in_traffic");
    reset_now();
  endtask

  // Frames in flight or still queued count as lost
  task reset_now();
    lost += env.sb.outstanding() + env.source.queue.size() +
        ((env.source.current != null && env.source.beat == 0) ? 1 : 0);
    sent++;
    reset_with_frame_and_read($urandom_range(12, 4), tb_top_frame::random_profile_idx(),
                              random_noise(), $urandom_range(3, 0), random_length(20),
                              12'($urandom_range(12'h3FF, 0)) & 12'hFFC);
  endtask

  // Staging writes, commits, reads and errors beside the frames
  task apb_thread();
    bit [31:0] value;
    while (!traffic_done) begin
      int pick = $urandom_range(9, 0);
      env.wait_cycles($urandom_range(3000, 50));
      if (pick < 2) begin
        int p = $urandom_range(7, 0);
        program_profile(p, random_profile(max_limit));
        if ($urandom_range(1, 0)) commit(8'(1 << p));
      end else if (pick < 4) begin
        bad_write();
      end else if (pick < 6) begin
        read(12'($urandom_range(12'h3FF, 0)) & 12'hFFC, value);
      end else if (pick < 7) begin
        write(`EKT_REG_IRQ_STATUS, $urandom_range(7, 0));
      end else if (pick < 8) begin
        write(`EKT_REG_IRQ_ENABLE, $urandom_range(7, 0));
        if (neng > 1 && $urandom_range(1, 0)) change_engine_mask();
      end else if (random_resets != 0 && $urandom_range(7, 0) == 0) begin
        if (env.sb.outstanding() != 0) env.sb.hit("reset_in_traffic");
        reset_now();
      end else begin
        read(`EKT_REG_FRAMES, value);
        read(`EKT_REG_IRQ_STATUS, value);
      end
    end

    // A short run at a large build can send its last frame before the
    // random picks made any bad write, so one is made then
    if (env.sb.hits("apb_write_error") == 0) bad_write();
  endtask

  // Any mask, and now and then zero for a while
  task change_engine_mask();
    if ($urandom_range(4, 0) == 0) begin
      write(`EKT_REG_ENGINE_EN, 0);
      env.wait_cycles($urandom_range(500, 50));
    end
    write(`EKT_REG_ENGINE_EN, $urandom_range((1 << neng) - 1, 1));
  endtask

  task bad_write();
    int p = $urandom_range(7, 0);
    case ($urandom_range(4, 0))
      0: write(prof_addr(p, `EKT_PROF_CTRL), 32'h0000_0703);
      1: write(prof_addr(p, `EKT_PROF_SHORTEN), 32'h0031_0000);
      2: write(prof_addr(p, `EKT_PROF_ALPHA0), 32'h0000_1100);
      3: write(`EKT_REG_FRAMES, $urandom);
      default: write(`EKT_REG_IRQ_ENABLE, 32'h7, 4'b0111);
    endcase
  endtask
endclass

class tb_top_test_reorder extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    if (neng > 1) required = '{"younger_done_early"};
  endfunction

  virtual function int default_frames();
    return 3;
  endfunction

  virtual task body();
    tb_top_profile slow = new(q);
    tb_top_profile fast = new(q);
    bit [31:0] value;

    slow.early_term = 0;
    slow.limit = 4;
    fast.limit = 8;
    fast.code = $urandom_range(2, 0);
    fast.s_cols = $urandom_range(20, 0);
    program_profile(1, slow);
    program_profile(2, fast);
    commit(8'h06);
    set_traffic(0, 1, 100, 0, 1);

    // Older frame runs all eight half-iterations, the younger ones stop after
    // two. A leading frame is held on its TLAST beat meanwhile, so that the
    // output is stalled while the younger frames finish.
    for (int round = 0; round < frames; round++) begin
      int base = env.sb.delivered;
      send(make_frame(2, NOISE_CLEAN));
      wait_last_pending(40 * half_cycles);
      hold_outputs();
      send(make_frame(1, NOISE_MEDIUM));
      send(make_frame(2, NOISE_CLEAN));
      send(make_frame(2, NOISE_CLEAN, 1));
      env.wait_source_idle();

      for (int poll = 0; poll < 40; poll++) begin
        env.wait_cycles(int'(half_cycles / 4));
        read_raw(`EKT_REG_STATUS, value);
        if (env.sb.outstanding() >= 2 && neng > 1 && engine_bits(value) != 0 &&
            engine_bits(value) != (1 << neng) - 1)
          env.sb.hit("younger_done_early");
      end
      release_outputs();
      env.sink.ready_pct = 30;
      env.soft_sink.ready_pct = 30;
      wait_until_delivered(base + 4, 40 * half_cycles);
    end
  endtask
endclass

class tb_top_test_max_shorten extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"max_shortening", "profile_switch"};
  endfunction

  virtual function int default_frames();
    return 12;
  endfunction

  virtual task body();
    int order[3] = '{1, 2, 3};
    for (int p = 1; p <= 3; p++) begin
      tb_top_profile prof = random_profile(max_limit);
      prof.code = p - 1;
      prof.s_rows = 48;
      prof.s_cols = 48;
      program_profile(p, prof);
    end
    commit(8'h0E);
    set_traffic(10, 4, 70, 2, 2000);
    for (int i = 0; i < frames; i++) begin
      int p = (i % 2 == 0) ? 1 : order[1 + (i / 2) % 2];
      send_next(make_frame(p, random_noise(), $urandom_range(4, 0)));
    end
  endtask
endclass

class tb_top_test_backpressure extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"all_slots_held", "refill_during_drain", "output_stall_2000", "profile_switch"};
  endfunction

  virtual function int default_frames();
    return 12;
  endfunction

  virtual task body();
    tb_top_profile prof[3];
    for (int p = 0; p < 3; p++) begin
      prof[p] = new(q);
      prof[p].limit = 2;
    end
    prof[1].code = 2;
    prof[1].s_rows = 30;
    prof[1].s_cols = 17;
    prof[2].code = 1;
    prof[2].s_rows = 48;
    prof[2].s_cols = 5;
    for (int p = 0; p < 3; p++) program_profile(p + 1, prof[p]);
    commit(8'h0E);
    set_traffic(0, 1, 40, 10, 6000);

    // The frame queue is filled ahead so that the input stays saturated
    for (int i = 0; i < frames; i++) send(make_frame(1 + i % 3, NOISE_LIGHT));

    // Each frame is stepped to its TLAST beat and held there, so its slot is
    // freed and refilled while the frame has not left
    while (env.sb.delivered < frames) begin
      int count = env.sb.delivered;
      wait_last_pending(40 * half_cycles);
      hold_outputs();
      env.wait_cycles(2500);
      release_outputs();
      wait_until_delivered(count + 1, 40 * half_cycles);
    end
  endtask
endclass

class tb_top_test_length_errors extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"length_exact", "length_early", "length_late", "length_single"};
  endfunction

  virtual task body();
    tb_top_profile prof = new(q);
    tb_top_frame frame;
    prof.limit = 2;
    program_profile(1, prof);
    prof.code = 1;
    prof.s_rows = 20;
    prof.s_cols = 33;
    program_profile(2, prof);
    commit(8'h06);
    write(`EKT_REG_IRQ_ENABLE, 32'h4);
    set_traffic(10, 3, 70, 0, 1);

    send_next(make_frame(1, NOISE_LIGHT));
    send_next(make_frame(1, NOISE_LIGHT, 0, LEN_EARLY));
    send_next(make_frame(2, NOISE_LIGHT, 0, LEN_LATE));
    send_next(make_frame(0, NOISE_LIGHT, 0, LEN_SINGLE));
    frame = make_frame(2, NOISE_LIGHT, 0, LEN_LATE, 1);
    send_next(frame);
    frame = make_frame(1, NOISE_CLEAN);
    void'(frame.data.pop_back());
    frame.length_kind = LEN_EARLY;
    void'(frame.user.pop_back());
    send_next(frame);
    env.wait_source_idle();

    // Back to back, no gaps
    set_traffic(0, 1, 70, 0, 1);
    send(make_frame(1, NOISE_LIGHT, 0, LEN_SINGLE));
    send(make_frame(2, NOISE_LIGHT, 0, LEN_SINGLE));
    send(make_frame(1, NOISE_LIGHT, 0, LEN_EARLY));
    send(make_frame(2, NOISE_LIGHT, 0, LEN_LATE));
    send(make_frame(1, NOISE_LIGHT, 0, LEN_LATE));
    send(make_frame(2, NOISE_LIGHT, 0, LEN_EARLY));
    send(make_frame(1, NOISE_LIGHT));
  endtask
endclass

class tb_top_test_reset extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"reset_in_traffic", "first_cycle_beat", "apb_first_cycle"};
  endfunction

  virtual task body();
    tb_top_profile prof = new(q);
    bit [31:0] value;
    longint start;

    // Reset alone
    read(`EKT_REG_ENGINE_EN, value);
    env.reset_start($urandom_range(10, 4));
    env.wait_reset_done();
    for (int p = 0; p < 2; p++)
      for (int offset = 0; offset < 10; offset++) read(prof_addr(p, 4 * offset), value);
    reset_with_frame_and_read($urandom_range(8, 4), $urandom_range(7, 0), NOISE_LIGHT, 1, LEN_EXACT,
                              `EKT_REG_ID);
    env.wait_drained(20 * half_cycles, "frame after reset");

    // Reset with input, decode and output all busy
    prof.code = 2;
    prof.s_rows = 11;
    prof.limit = 2;
    program_profile(5, prof);
    commit(8'h20);
    set_traffic(20, 3, 15, 0, 1);
    start = env.cycle;
    while (!(env.sb.in_frame && env.sb.out_beat > 0 && env.sb.expected.size() >= 2)) begin
      if (env.source.queue.size() == 0) send(make_frame(5, NOISE_LIGHT));
      @(posedge env.vif.clk);
      if (env.cycle - start > 60 * half_cycles)
        fail_case("input, decode and output never busy at once");
    end
    env.sb.hit("reset_in_traffic");
    reset_with_frame_and_read($urandom_range(8, 4), 5, NOISE_LIGHT, 1, LEN_EXACT, `EKT_REG_ID);

    // No register write since the reset: profile 5 is back to its reset values
    set_traffic(10, 3, 80, 0, 1);
    for (int i = 0; i < 2; i++) send_next(make_frame(5, NOISE_LIGHT));
    env.wait_drained(30 * half_cycles, "frames after reset in traffic");
    read(prof_addr(5, `EKT_PROF_CTRL), value);
  endtask
endclass

class tb_top_test_commit_first_beat extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"commit_meets_first_beat", "commit_one_before_first_beat",
                 "commit_one_after_first_beat"};
  endfunction

  virtual function int default_frames();
    return 3;
  endfunction

  // The commit and the frame are queued for the same edge. With offset 0 the
  // first beat is accepted one cycle before the commit lands, with offset 1 on
  // the same edge and with offset 2 one cycle after it.
  task aligned(int p, int offset);
    tb_top_profile old_copy = env.sb.regs.active[p].clone();
    tb_top_profile new_copy = env.sb.regs.staging[p].clone();
    tb_top_frame frame = new(q, p);
    tb_top_apb_req req;

    frame.build((offset == 2) ? new_copy : old_copy, NOISE_LIGHT, 1, LEN_EXACT);
    frame.lead_gap = offset;
    @(negedge env.vif.clk);
    req = new(1, `EKT_REG_COMMIT, 32'(1 << p), 4'hf, 1);
    env.apb.queue.push_back(req);
    send(frame);
    while (!req.done) @(posedge env.vif.clk);
  endtask

  virtual task body();
    tb_top_profile prof;
    set_traffic(0, 1, 100, 0, 1);
    for (int round = 0; round < frames; round++) begin
      for (int offset = 0; offset < 3; offset++) begin
        int p = $urandom_range(7, 0);
        prof = random_profile(1);
        prof.s_rows = $urandom_range(48, 0);
        program_profile(p, prof);
        env.wait_drained(20 * half_cycles, "before commit");
        aligned(p, offset);
        send_next(make_frame(p, NOISE_LIGHT));
      end
    end
  endtask
endclass

class tb_top_test_engine_mask extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"first_beat_held_by_mask"};
    if (neng > 1) required.push_back("engine_drained_while_disabled");
  endfunction

  virtual function int default_frames();
    return 4;
  endfunction

  // Frames keep flowing while an engine is disabled, and once its last frame
  // has left it must stay idle
  task run_with_mask(bit [31:0] mask);
    bit [31:0] value;
    bit drained = 0;
    env.wait_source_idle();
    while (env.sb.in_frame) @(posedge env.vif.clk);
    write(`EKT_REG_ENGINE_EN, mask);
    env.wait_cycles(int'(2 * half_cycles));
    fork
      for (int i = 0; i < frames; i++) send_next(make_frame(1, NOISE_LIGHT));
      begin
        while (!env.source.idle() || env.sb.in_frame) begin
          env.wait_cycles(int'(half_cycles / 2));
          read_raw(`EKT_REG_STATUS, value);
          if ((engine_bits(value) & ~mask) == 0) begin
            drained = 1;
          end else if (drained) begin
            fail_case($sformatf("disabled engine busy again, STATUS 0x%08h, ENGINE_EN 0x%0h", value,
                                mask));
          end
        end
        if (drained && neng > 1) env.sb.hit("engine_drained_while_disabled");
      end
    join
  endtask

  virtual task body();
    tb_top_profile prof = new(q);
    tb_top_frame frame;
    prof.limit = 2;
    program_profile(1, prof);
    commit(8'h02);
    set_traffic(10, 3, 80, 0, 1);

    for (int i = 0; i < frames; i++) send_next(make_frame(1, NOISE_LIGHT));
    if (neng > 1) begin
      run_with_mask(32'h1);
      run_with_mask(32'h2);
      run_with_mask(32'hFFFF_FFFE);
    end

    // Mask zero between frames: the first beat waits until an engine is enabled
    env.wait_source_idle();
    while (env.sb.in_frame) @(posedge env.vif.clk);
    write(`EKT_REG_ENGINE_EN, 32'h0);
    send(make_frame(1, NOISE_LIGHT));
    env.wait_cycles(400);
    write(`EKT_REG_ENGINE_EN, 32'(1 << $urandom_range(neng - 1, 0)));
    for (int i = 0; i < 2; i++) send_next(make_frame(1, NOISE_LIGHT));
    write(`EKT_REG_ENGINE_EN, 32'hF);
  endtask
endclass

class tb_top_test_limit_one extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"frame_converged", "half_2"};
  endfunction

  virtual function int default_frames();
    return 10;
  endfunction

  virtual task body();
    set_traffic(10, 3, 80, 0, 1);
    for (int i = 0; i < frames; i++) begin
      tb_top_profile prof = random_profile(1);
      prof.limit = 1;
      prof.threshold = prof.vmax();
      program_profile(1, prof);
      env.wait_source_idle();
      commit(8'h02);
      send_next(make_frame(1, NOISE_CLEAN, 1));
    end
    env.wait_drained(20 * half_cycles, "limit one frames");

    // One wrong bit is corrected by the row pass and confirmed by the column pass
    foreach (env.sb.history[i]) begin
      tb_top_expect exp = env.sb.history[i];
      if (exp.fail() || exp.half() != 2 || exp.corrected() != 1)
        fail_case($sformatf("frame %0d with one wrong bit at L = 1: status 0x%08h", exp.number,
                            exp.user));
    end
  endtask
endclass

class tb_top_test_skip_small_alpha extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"skip_decoded_word"};
  endfunction

  virtual function int default_frames();
    return 8;
  endfunction

  // Any codeword with no zero R' is skipped, and V stays small, so skipped
  // words are often written with D = y against an old D that differs
  virtual task body();
    for (int p = 1; p <= 2; p++) begin
      tb_top_profile prof = new(q);
      prof.code = p - 1;
      prof.limit = max_limit;
      prof.threshold = p - 1;
      for (int h = 1; h <= 16; h++) begin
        prof.alpha[h] = $urandom_range(3, 1);
        prof.beta[h]  = $urandom_range(prof.beta_max(), 0);
      end
      program_profile(p, prof);
    end
    commit(8'h06);
    set_traffic(10, 3, 80, 0, 1);
    for (int i = 0; i < frames; i++)
      send_next(make_frame(1 + i % 2, (i % 3 == 0) ? NOISE_LIGHT : NOISE_MEDIUM, $urandom_range(6, 0)));
  endtask
endclass

class tb_top_test_regs extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"apb_write_error", "apb_read_error", "read_meets_frame", "clear_meets_frame",
                 "w1c_meets_cause", "frame_failed", "frame_lenerr"};
    foreach (status_edges[i]) required.push_back(status_edges[i]);
  endfunction

  string status_edges[] = '{"status_meets_first_beat", "status_after_first_beat",
                            "status_meets_input_last", "status_after_input_last",
                            "status_meets_output_first", "status_after_output_last"};
  bit status_stream;

  function bit status_edges_hit();
    foreach (status_edges[i]) if (env.sb.hits(status_edges[i]) == 0) return 0;
    return 1;
  endfunction

  // STATUS reads back to back, with now and then an idle cycle between two
  // of them so that their phase against the frames drifts
  task stream_status_reads();
    tb_top_apb_req req;
    while (status_stream) begin
      @(negedge env.vif.clk);
      if (env.apb.queue.size() == 0 && $urandom_range(7, 0) != 0) begin
        req = new(0, `EKT_REG_STATUS, 0, 4'h0, 0);
        env.apb.queue.push_back(req);
      end
    end
    while (!env.apb.idle()) @(posedge env.vif.clk);
  endtask

  task read_all();
    bit [31:0] value;
    for (int addr = 0; addr <= `EKT_REG_SKIP_Z; addr += 4) read(12'(addr), value);
    for (int n = 0; n < 16; n++) read(`EKT_REG_HIST_BASE + 12'(4 * n), value);
    for (int p = 0; p < 8; p++)
      for (int offset = 0; offset < 10; offset++) read(prof_addr(p, 4 * offset), value);
  endtask

  task expect_value(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] value;
    read_raw(addr, value);
    if ((value & mask) != (expected & mask))
      fail_case($sformatf("register 0x%03h: expected 0x%08h, got 0x%08h (mask 0x%08h)", addr,
                          expected, value, mask));
  endtask

  // An APB access whose access phase meets the accepted TLAST beat
  task meet_last_beat(bit write, bit [11:0] addr, bit [31:0] data);
    tb_top_apb_req req;
    tb_top_sink sink;
    wait_last_pending(40 * half_cycles);
    sink = pending_sink();
    hold_outputs();
    @(negedge env.vif.clk);
    req = new(write, addr, data, 4'hf, 1);
    env.apb.queue.push_back(req);
    sink.script = '{1'b0, 1'b1};
    while (!req.done) @(posedge env.vif.clk);
  endtask

  virtual task body();
    bit [31:0] value;
    tb_top_profile prof = new(q);
    tb_top_profile failing = new(q);
    int count;

    // Reset values, then nothing changes after errors
    read_all();
    expect_value(`EKT_REG_ID, `EKT_ID_VALUE);
    expect_value(`EKT_REG_CONFIG, ((mpar & 16) << 8) | (q << 8) | ((mpar & 15) << 4) | neng);
    for (int addr = 12'h038; addr < 12'h040; addr += 4) read(12'(addr), value);
    foreach (unmapped_list[i]) begin
      read(unmapped_list[i], value);
      write(unmapped_list[i], $urandom);
    end
    for (int i = 0; i < 20; i++) read(12'($urandom_range(12'hFFF, 12'h300)), value);
    for (int p = 0; p < 8; p++) read(prof_addr(p, 12'h028 + 4 * $urandom_range(5, 0)), value);
    read(12'h001, value);
    read(12'h002, value);
    read(12'h007, value);

    // Read-only registers and partial strobes
    foreach (read_only_list[i]) write(read_only_list[i], $urandom);
    for (int n = 0; n < 16; n++) write(`EKT_REG_HIST_BASE + 12'(4 * n), $urandom);
    write(`EKT_REG_ENGINE_EN, 32'h0, 4'b1110);
    write(`EKT_REG_IRQ_ENABLE, 32'h7, 4'b0001);
    write(prof_addr(3, `EKT_PROF_CTRL), 32'h0, 4'b0111);
    write(prof_addr(3, `EKT_PROF_BETA0), 32'h0, 4'b1000);

    // Out of range profile values
    write(prof_addr(2, `EKT_PROF_CTRL), 32'h0001_0703);
    if (q < 6) write(prof_addr(2, `EKT_PROF_CTRL), {2'b0, 6'((1 << q)), 24'h01_0300});
    write(prof_addr(2, `EKT_PROF_SHORTEN), 32'h0000_0031);
    write(prof_addr(2, `EKT_PROF_SHORTEN), 32'h003F_0000);
    write(prof_addr(2, `EKT_PROF_ALPHA0 + 4), 32'h1100_0000);
    write(prof_addr(2, `EKT_PROF_ALPHA0 + 12), 32'h0000_001F);
    if (q < 6) write(prof_addr(2, `EKT_PROF_BETA0 + 8), 32'(1 << (q + 1)) << 16);
    write(prof_addr(2, `EKT_PROF_SHORTEN), 32'h0030_0030);
    write(prof_addr(2, `EKT_PROF_ALPHA0), 32'h1010_1010);
    write(prof_addr(2, `EKT_PROF_CTRL), 32'hC0FE_F8FE & ~32'h0300_0001);
    read_all();

    // Reserved bits read zero
    write(`EKT_REG_ENGINE_EN, 32'hFFFF_FFF0 | ((1 << neng) - 1));
    write(`EKT_REG_IRQ_ENABLE, 32'hFFFF_FFF8);
    write(`EKT_REG_COUNT_CLEAR, 32'hFFFF_FFFE);
    read_all();

    // A commit with a partial strobe does nothing
    prof.code = 1;
    prof.s_cols = 40;
    prof.limit = 1;
    program_profile(4, prof);
    write(`EKT_REG_COMMIT, 32'h10, 4'b0111);
    set_traffic(0, 1, 100, 0, 1);
    send(make_frame(4, NOISE_LIGHT));
    env.wait_source_idle();
    commit(8'h10);
    send_next(make_frame(4, NOISE_LIGHT));
    env.wait_drained(20 * half_cycles, "commit frames");

    // Interrupts and counters over good, failing and short frames
    failing.limit = 1;
    failing.early_term = 1;
    program_profile(6, failing);
    commit(8'h40);
    write(`EKT_REG_IRQ_ENABLE, 32'h7);
    send(make_frame(0, NOISE_LIGHT));
    send(make_frame(6, NOISE_RANDOM));
    send(make_frame(4, NOISE_LIGHT, 0, LEN_EARLY));
    env.wait_drained(40 * half_cycles, "interrupt frames");
    read_all();
    expect_value(`EKT_REG_IRQ_STATUS, 32'h7);
    write(`EKT_REG_IRQ_STATUS, 32'h2);
    expect_value(`EKT_REG_IRQ_STATUS, 32'h5);
    write(`EKT_REG_IRQ_ENABLE, 32'h2);
    env.wait_cycles(3);
    if (env.vif.irq !== 1'b0) fail_case("irq high with only disabled causes set");
    write(`EKT_REG_IRQ_ENABLE, 32'h4);
    env.wait_cycles(3);
    if (env.vif.irq !== 1'b1) fail_case("irq low with LENERR set and enabled");
    write(`EKT_REG_IRQ_STATUS, 32'h7);
    env.wait_cycles(3);
    if (env.vif.irq !== 1'b0) fail_case("irq high after every cause was cleared");
    write(`EKT_REG_IRQ_ENABLE, 32'h7);

    // STATUS while ingress and egress are inside a frame
    begin
      tb_top_frame frame = make_frame(1, NOISE_LIGHT);
      frame.pause_beat = 3;
      frame.pause_cycles = 600;
      hold_outputs();
      send(frame);
      env.wait_cycles(300);
      read_raw(`EKT_REG_STATUS, value);
      if (!value[8]) fail_case($sformatf("STATUS 0x%08h inside an input frame", value));
      count = 0;
      do begin
        env.wait_cycles(20);
        read_raw(`EKT_REG_STATUS, value);
        count++;
      end while (engine_bits(value) == 0 && count < 1000);
      if (engine_bits(value) == 0) fail_case("STATUS never showed an engine holding the frame");
      wait_last_pending(40 * half_cycles);
      hold_outputs();
      read_raw(`EKT_REG_STATUS, value);
      if (!value[9]) fail_case($sformatf("STATUS 0x%08h inside an output frame", value));
      release_outputs();
      env.wait_drained(20 * half_cycles, "status frame");
      expect_value(`EKT_REG_STATUS, 32'h0);
    end

    // STATUS read every other cycle while short frames go in and out, until
    // reads have landed in and just after the cycles where bits 8 and 9 change
    begin
      tb_top_profile edges = new(q);
      edges.code = 2;
      edges.s_rows = 48;
      edges.s_cols = 48;
      edges.limit = 1;
      program_profile(5, edges);
      commit(8'h20);
      set_traffic(10, 2, 70, 0, 1);
      status_stream = 1;
      count = 0;
      fork
        stream_status_reads();
        begin
          while (!status_edges_hit() && count < 40) begin
            int target = env.sb.delivered + 1;
            send(make_frame(5, NOISE_LIGHT, 0, (count % 3 == 2) ? LEN_EARLY : LEN_EXACT));
            count++;
            wait_until_delivered(target, 20 * half_cycles);
            env.wait_cycles($urandom_range(4, 1));
          end
          status_stream = 0;
        end
      join
      $display("STATUS edges met after %0d frames", count);
    end

    // Requests that meet a delivered frame in one cycle
    send(make_frame(0, NOISE_LIGHT));
    meet_last_beat(0, `EKT_REG_FRAMES, 0);
    send(make_frame(6, NOISE_RANDOM));
    meet_last_beat(1, `EKT_REG_IRQ_STATUS, 32'h7);
    send(make_frame(0, NOISE_LIGHT));
    meet_last_beat(1, `EKT_REG_COUNT_CLEAR, 32'h1);
    release_outputs();
    env.wait_drained(20 * half_cycles, "meeting frames");
    read_all();

    // Clear at rest
    write(`EKT_REG_COUNT_CLEAR, 32'h1);
    read_all();
  endtask

  bit [11:0] unmapped_list[] = '{12'h038, 12'h03C, 12'h080, 12'h0FC, 12'h128, 12'h13C, 12'h1E8, 12'h2FC,
                                 12'h300, 12'h7F0, 12'hFFC};
  bit [11:0] read_only_list[] = '{`EKT_REG_ID, `EKT_REG_CONFIG, `EKT_REG_STATUS, `EKT_REG_FRAMES,
                                  `EKT_REG_FAILURES, `EKT_REG_LENERRS, `EKT_REG_SKIP_ROWS,
                                  `EKT_REG_SKIP_COLS, `EKT_REG_SKIP_Z};
endclass

class tb_top_test_engine_balance extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"all_engines_busy"};
  endfunction

  virtual function int default_frames();
    return 3;
  endfunction

  // Engine 0 is loaded with two long frames while it is the only one enabled.
  // With every engine enabled again, the next NENG-1 frames must go to the
  // engines that hold none, so that all of them decode at once.
  virtual task body();
    tb_top_profile prof = new(q);
    bit [31:0] value;
    bit all_busy;
    prof.limit = 8;
    prof.early_term = 0;
    program_profile(1, prof);
    commit(8'h02);
    set_traffic(0, 1, 100, 0, 1);
    for (int round = 0; round < frames; round++) begin
      env.wait_drained(60 * half_cycles, "balance round");
      write(`EKT_REG_ENGINE_EN, 32'h1);
      env.wait_cycles(4);
      for (int i = 0; i < 2; i++) send_next(make_frame(1, NOISE_LIGHT));
      env.wait_source_idle();
      write(`EKT_REG_ENGINE_EN, 32'hF);
      env.wait_cycles(4);
      for (int i = 1; i < neng; i++) send_next(make_frame(1, NOISE_LIGHT));
      env.wait_source_idle();
      all_busy = 0;
      for (int poll = 0; poll < 64 && !all_busy; poll++) begin
        read_raw(`EKT_REG_STATUS, value);
        all_busy = (engine_bits(value) == (1 << neng) - 1);
        env.wait_cycles(int'(half_cycles / 4));
      end
      if (!all_busy)
        fail_case($sformatf("round %0d: engines never all busy, STATUS 0x%08h", round, value));
      env.sb.hit("all_engines_busy");
    end
  endtask
endclass

class tb_top_test_late_halves extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"half_3", "half_4", "half_5", "half_6", "half_7", "half_8", "half_9", "half_10",
                 "half_11", "half_12", "half_13", "half_14", "half_15"};
  endfunction

  // Half-iterations that the model takes for a frame of the active profile
  function int model_half(tb_top_frame frame);
    int width = 128 - frame.s_cols;
    ekt_dpi_matrix_begin(q, frame.profile_idx);
    for (int index = 0; index < frame.samples; index++) begin
      int code = frame.sample_at(index);
      int magnitude = code & ((1 << (q - 1)) - 1);
      ekt_dpi_matrix_r(frame.s_rows + index / width, frame.s_cols + index % width,
                       ((code >> (q - 1)) & 1) ? -magnitude : magnitude);
    end
    ekt_dpi_matrix_decode();
    return ekt_dpi_frame_half();
  endfunction

  // Frames that stop at an odd or a late half-iteration before the limit are
  // rare, so the model picks one for each of 3 to 15 from many noisy
  // candidates. It must do so before any frame is sent, because the
  // prediction uses the model's frame that the scoreboard also fills from
  // the input.
  virtual task body();
    tb_top_profile prof = new(q);
    tb_top_frame chosen[$];
    bit wanted[int];
    int tries;
    prof.limit = 8;
    program_profile(1, prof);
    commit(8'h02);
    for (int half = 3; half <= 15; half++) wanted[half] = 1;
    for (tries = 0; tries < 8000 && wanted.num() != 0; tries++) begin
      tb_top_frame frame = make_frame(1, NOISE_MEDIUM, $urandom_range(700, 20));
      int half = model_half(frame);
      if (wanted.exists(half)) begin
        chosen.push_back(frame);
        wanted.delete(half);
      end
    end
    $display("%0d candidate frames for %0d stops", tries, chosen.size());
    foreach (wanted[half]) $display("no frame stops after half-iteration %0d", half);
    if (wanted.num() != 0) fail_case("the model found no frame for some half-iterations");
    set_traffic(10, 3, 80, 0, 1);
    foreach (chosen[i]) send_next(chosen[i]);
  endtask
endclass

class tb_top_test_soft_mixed extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"soft_frame", "hard_then_soft", "soft_then_hard", "soft_last_waits_hard_ready",
                 "hard_last_waits_soft_ready", "both_ready_rise_at_last", "soft_stop_early",
                 "soft_stop_limit", "soft_half_16", "soft_lenerr", "soft_max_shortening",
                 "soft_code_0", "soft_code_1", "soft_code_2"};
  endfunction

  virtual function int default_frames();
    return 24;
  endfunction

  // Profiles 1 and 3 are hard, profile 5 draws and the others export.
  // Profile 4 is the smallest frame, profile 6 stops early on clean frames
  // and profile 7 runs all sixteen half-iterations.
  task program_profiles();
    for (int p = 0; p < 8; p++) begin
      tb_top_profile prof = random_profile(max_limit);
      if (p != 5) prof.soft_export = (p != 1 && p != 3);
      case (p)
        0: prof.code = 0;
        2: prof.code = 1;
        4: begin
          prof.code = 2;
          prof.s_rows = 48;
          prof.s_cols = 48;
        end
        6: begin
          prof.limit = (max_limit > 2) ? max_limit : 2;
          prof.early_term = 1;
        end
        7: begin
          prof.limit = 8;
          prof.early_term = 0;
        end
        default: ;
      endcase
      program_profile(p, prof);
    end
    commit(8'hFF);
  endtask

  task random_traffic();
    set_traffic($urandom_range(30, 0), $urandom_range(20, 1), $urandom_range(100, 20),
                $urandom_range(6, 0), $urandom_range(3000, 1));
    random_soft_traffic();
  endtask

  // Frame A's TLAST beat is held on its own stream while the other stream is
  // ready and the younger frame B, which leaves there, has been accepted and
  // decoded. Then both TREADYs rise in the same cycle.
  task held_last(int profile_a, int profile_b);
    int base;
    longint start;
    tb_top_sink held;
    tb_top_sink other;

    env.wait_drained(40 * half_cycles, "before a held TLAST beat");
    base = env.sb.delivered;
    send(make_frame(profile_a, NOISE_LIGHT));
    send(make_frame(profile_b, NOISE_CLEAN));
    wait_last_pending(40 * half_cycles);
    held = pending_sink();
    other = (held == env.sink) ? env.soft_sink : env.sink;
    held.mode = SINK_HOLD;
    other.mode = SINK_RANDOM;
    other.ready_pct = 100;
    other.stall_per_10k = 0;
    start = env.cycle;
    while (env.sb.expected.size() < 2) begin
      @(posedge env.vif.clk);
      if (env.cycle - start > 40 * half_cycles) fail_case("frame B never accepted");
    end
    env.wait_cycles(int'(2 * env.sb.regs.active[profile_b].limit * half_cycles) + 2000);

    @(negedge env.vif.clk);
    held.script = '{1'b0, 1'b1};
    other.script = '{1'b0, 1'b1};
    held.mode = SINK_RANDOM;
    held.ready_pct = 100;
    held.stall_per_10k = 0;
    wait_until_delivered(base + 2, 40 * half_cycles);
  endtask

  virtual task body();
    program_profiles();
    random_traffic();

    // Frames that the covers need
    send(make_frame(7, NOISE_MEDIUM));
    send(make_frame(6, NOISE_CLEAN));
    send(make_frame(4, NOISE_LIGHT));
    send(make_frame(0, NOISE_LIGHT, 0, LEN_EARLY));
    held_last(0, 1);
    held_last(3, 2);
    random_traffic();

    for (int i = 0; i < frames; i++) begin
      env.wait_source_idle();
      send(make_frame(tb_top_frame::random_profile_idx(), random_noise(), $urandom_range(3, 0),
                      random_length(15)));
      if ($urandom_range(3, 0) == 0) random_traffic();
    end
  endtask
endclass

// A variant of a test at another size (a name ending in _mN, _eN or _qN, such
// as top_soft_codes_q4) runs its base test
function automatic string tb_top_variant_base(string name);
  if (name.len() > 3 && name[name.len()-3] == "_" && (name[name.len()-2] == "m" ||
                                                      name[name.len()-2] == "e" ||
                                                      name[name.len()-2] == "q") &&
      name[name.len()-1] >= "0" && name[name.len()-1] <= "9")
    return name.substr(0, name.len() - 4);
  return name;
endfunction

function automatic tb_top_test tb_top_select_test(tb_top_env env, string name);
  tb_top_test_smoke smoke;
  tb_top_test_rand_profiles rand_profiles;
  tb_top_test_reorder reorder;
  tb_top_test_max_shorten max_shorten;
  tb_top_test_backpressure backpressure;
  tb_top_test_length_errors length_errors;
  tb_top_test_reset reset;
  tb_top_test_commit_first_beat commit_first_beat;
  tb_top_test_engine_mask engine_mask;
  tb_top_test_engine_balance engine_balance;
  tb_top_test_limit_one limit_one;
  tb_top_test_regs regs;
  tb_top_test_skip_small_alpha skip_small_alpha;
  tb_top_test_late_halves late_halves;
  tb_top_test_soft_mixed soft_mixed;
  string base = name;

  // Variants such as top_reorder_e2 or top_smoke_m8 share their base test
  while (base.len() > 3 && base[base.len()-3] == "_" && base[base.len()-1] >= "0" &&
         base[base.len()-1] <= "9" && (base[base.len()-2] == "m" || base[base.len()-2] == "e" ||
                                       base[base.len()-2] == "q"))
    base = base.substr(0, base.len() - 4);

  case (base)
    "top_smoke": begin
      smoke = new(env, name);
      return smoke;
    end
    "top_rand_profiles", "top_rand_resets", "top_gates_open": begin
      rand_profiles = new(env, name);
      return rand_profiles;
    end
    "top_reorder": begin
      reorder = new(env, name);
      return reorder;
    end
    "top_max_shorten": begin
      max_shorten = new(env, name);
      return max_shorten;
    end
    "top_backpressure": begin
      backpressure = new(env, name);
      return backpressure;
    end
    "top_length_errors": begin
      length_errors = new(env, name);
      return length_errors;
    end
    "top_reset": begin
      reset = new(env, name);
      return reset;
    end
    "top_commit_first_beat": begin
      commit_first_beat = new(env, name);
      return commit_first_beat;
    end
    "top_engine_mask": begin
      engine_mask = new(env, name);
      return engine_mask;
    end
    "top_engine_balance": begin
      engine_balance = new(env, name);
      return engine_balance;
    end
    "top_limit_one": begin
      limit_one = new(env, name);
      return limit_one;
    end
    "top_skip_small_alpha": begin
      skip_small_alpha = new(env, name);
      return skip_small_alpha;
    end
    "top_regs": begin
      regs = new(env, name);
      return regs;
    end
    "top_late_halves": begin
      late_halves = new(env, name);
      return late_halves;
    end
    "top_soft_mixed": begin
      soft_mixed = new(env, name);
      return soft_mixed;
    end
    default: return null;
  endcase
endfunction
