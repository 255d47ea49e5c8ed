// Top-level tests of requests that meet frames in flight and of the first cycle after reset

class tb_top_flight_test extends tb_top_enc_test;
  std::semaphore apb_lock;

  function new(tb_top_env env, string name);
    super.new(env, name);
    apb_lock = new(1);
  endfunction

  // Staging values that differ from the active copy in code and both shortenings
  task stage_other(int p, int limit_cap);
    tb_top_profile active = env.sb.regs.active[p];
    tb_top_profile prof = random_profile(limit_cap);
    prof.code   = (active.code + $urandom_range(2, 1)) % 3;
    prof.s_rows = (active.s_rows + $urandom_range(48, 1)) % 49;
    prof.s_cols = (active.s_cols + $urandom_range(48, 1)) % 49;
    program_profile(p, prof);
  endtask

  // One cycle of a wait that started at cycle `start`
  task wait_for(longint start, longint timeout, string what);
    @(posedge env.vif.clk);
    if (env.cycle - start > timeout)
      fail_case($sformatf("%s: time-out after %0d cycles", what, timeout));
  endtask

  // An APB access whose completion meets the acceptance of a held TLAST beat
  task meet_tlast(bit write, bit [11:0] addr, bit [31:0] data);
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

  // Engine bits of STATUS, read until some bit is set
  task wait_engine_busy(longint timeout, output int engines);
    bit [31:0] value;
    longint start = env.cycle;
    do begin
      read_raw(`EKT_REG_STATUS, value);
      engines = engine_bits(value);
      if (env.cycle - start > timeout) fail_case("no engine ever showed a frame in STATUS");
      if (engines == 0) env.wait_cycles(8);
    end while (engines == 0);
  endtask
endclass

// Resets with an APB access to one register in their first cycle, a decoder
// and an encoder first beat beside it, and registers dirtied before each reset
class tb_top_test_first_cycle extends tb_top_flight_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "apb_first_cycle",
        "apb_first_cycle_write",
        "first_cycle_beat",
        "enc_first_cycle_beat",
        "first_cycle_both_beats",
        "apb_write_error",
        "apb_read_error",
        "reset_both_inputs_busy",
        "reset_during_fill"
    };
  endfunction

  // The number of first-cycle deliveries that are waited for
  virtual function int default_frames();
    return 6;
  endfunction

  function void address_list(ref bit [11:0] addrs[$]);
    bit [11:0] unmapped[] = '{
        12'h038,
        12'h03C,
        12'h080,
        12'h0FC,
        12'h128,
        12'h2FC,
        12'h300,
        12'hFFC
    };
    for (int addr = 0; addr <= `EKT_REG_SKIP_Z; addr += 4) addrs.push_back(12'(addr));
    for (int n = 0; n < 16; n++) addrs.push_back(`EKT_REG_HIST_BASE + 12'(4 * n));
    for (int p = 0; p < 8; p++)
    for (int offset = 0; offset < 10; offset++) addrs.push_back(prof_addr(p, 4 * offset));
    foreach (unmapped[i]) addrs.push_back(unmapped[i]);
  endfunction

  // Mostly valid values for writable registers, now and then an out-of-range
  // field or a partial strobe. Reserved bits of valid profile words are
  // random, because they must be ignored.
  function bit [31:0] write_value(bit [11:0] addr, output bit [3:0] strb);
    tb_top_profile prof = random_profile(3);
    int p;
    int offset;
    bit bad = ($urandom_range(4, 0) == 0);
    bit [31:0] noise = $urandom_range(1, 0) ? $urandom : 32'h0;
    strb = 4'hf;
    if ($urandom_range(7, 0) == 0) strb = 4'($urandom_range(14, 0));
    if (env.sb.regs.is_profile(addr, p, offset)) begin
      int table_word = (offset - `EKT_PROF_ALPHA0) / 4;
      if (offset == `EKT_PROF_CTRL)
        return bad ? (prof.ctrl_word() | 32'h703) : (prof.ctrl_word() | (noise & ~32'h3F03_0703));
      if (offset == `EKT_PROF_SHORTEN)
        return bad ? (prof.short_word() | 32'h0031_0000) :
            (prof.short_word() | (noise & ~32'h003F_003F));
      if (offset < `EKT_PROF_BETA0)
        return bad ? 32'h0000_1100 : (prof.alpha_word(table_word) | (noise & 32'hE0E0_E0E0));
      return prof.beta_word(table_word - 4) | (noise & 32'h8080_8080);
    end
    if (addr == `EKT_REG_ENGINE_EN) return $urandom_range(all_engines(), bad ? 0 : 1);
    return $urandom;
  endfunction

  // Registers away from their reset values, so that a first-cycle read that
  // misses the reset shows
  task dirty_registers();
    int p = $urandom_range(7, 0);
    program_profile(p, random_profile(3));
    if ($urandom_range(1, 0)) commit(8'(1 << p));
    write(`EKT_REG_IRQ_ENABLE, $urandom_range(7, 1));
    if (neng > 1) write(`EKT_REG_ENGINE_EN, $urandom_range(all_engines() - 1, 1));
    else write(`EKT_REG_ENGINE_EN, 32'hFFFF_FFFE);
  endtask

  // Both inputs inside frames, and the decoder holding a frame besides
  task busy_inputs();
    tb_top_profile prof = new(q);
    longint start = env.cycle;
    prof.code   = $urandom_range(2, 0);
    prof.s_rows = 40;
    prof.s_cols = $urandom_range(48, 30);
    prof.limit  = 1;
    program_profile(6, prof);
    commit(8'h40);
    write(`EKT_REG_ENGINE_EN, all_engines());
    set_traffic(10, 3, 50, 0, 1);
    set_enc_traffic(10, 3, 50, 0, 1);
    while (!(env.sb.in_frame && env.sb.expected.size() != 0 && env.enc.sb.in_record != null)) begin
      if (env.source.queue.size() == 0) send(make_frame(6, NOISE_LIGHT));
      if (env.enc.source.queue.size() == 0) enc_send(make_enc_frame(6));
      wait_for(start, 40 * half_cycles, "both inputs inside frames");
    end
    env.sb.hit("reset_both_inputs_busy");
  endtask

  // The access, a decoder frame and an encoder frame all start in the first
  // cycle. The frames use the reset profile, and no gap is drawn before them.
  task first_cycle_access(bit [11:0] addr, bit is_write, bit deliver);
    tb_top_profile reset_profile = new(q);
    tb_top_frame frame = new(q, $urandom_range(7, 0));
    tb_top_enc_frame enc_frame = new($urandom_range(7, 0));
    tb_top_apb_req req;
    bit [3:0] strb = 0;
    bit [31:0] wdata = 0;
    bit [31:0] value;
    int p;
    int offset;

    env.reset_start($urandom_range(8, 4));
    set_traffic(0, 1, 100, 0, 1);
    set_enc_traffic(0, 1, 100, 0, 1);
    frame.build(reset_profile, NOISE_LIGHT, $urandom_range(2, 0), LEN_EXACT);
    enc_frame.build(reset_profile, LEN_EXACT);
    if (is_write) wdata = write_value(addr, strb);
    req = new(is_write, addr | 12'($urandom_range(3, 0)), wdata, strb, 1);
    env.apb.queue.push_back(req);
    send(frame);
    enc_send(enc_frame);
    env.wait_reset_done();
    while (!req.done) @(posedge env.vif.clk);
    if (req.aborted) fail_case($sformatf("first-cycle APB %s aborted", req.image()));

    // The register holds what the first-cycle access left
    read(addr | 12'($urandom_range(3, 0)), value);
    if (is_write && env.sb.regs.engine_en == 0) write(`EKT_REG_ENGINE_EN, all_engines());
    if (!deliver) return;

    // A profile written in the first cycle reaches a frame through a commit
    if (is_write && !req.slverr && env.sb.regs.is_profile(addr, p, offset)) begin
      env.wait_source_idle();
      commit(8'(1 << p));
      send(make_frame(p, NOISE_LIGHT));
    end
    env.wait_drained(40 * half_cycles, "frames of the first cycle");
  endtask

  // An early TLAST leaves ingress filling the rest of the frame with
  // erasures, and the reset lands during that fill. The frame started in the
  // first cycle afterwards must come out whole.
  task reset_during_fill();
    tb_top_profile reset_profile = new(q);
    tb_top_frame frame = new(q, 0);
    int base = env.sb.accepted;
    longint start = env.cycle;
    set_traffic(0, 1, 100, 0, 1);
    frame.build(reset_profile, NOISE_LIGHT, 0, $urandom_range(1, 0) ? LEN_SINGLE : LEN_EARLY);
    send(frame);
    while (env.sb.accepted == base) wait_for(start, 20 * half_cycles, "early frame in");
    env.wait_cycles($urandom_range(40, 0));
    env.sb.hit("reset_during_fill");
    first_cycle_access(`EKT_REG_FRAMES, 0, 1);
  endtask

  virtual task body();
    bit [11:0] addrs[$];
    int deliver_every;
    for (int i = 0; i < 3; i++) reset_during_fill();
    address_list(addrs);
    addrs.shuffle();
    deliver_every = (addrs.size() + frames - 1) / frames;
    foreach (addrs[i]) begin
      bit is_write = ($urandom_range(2, 0) != 0);
      if (i % 9 == 4) busy_inputs();
      else dirty_registers();
      first_cycle_access(addrs[i], is_write, (i % deliver_every) == deliver_every - 1);
    end
  endtask
endclass

// ENGINE_EN changed while frames are loading, waiting or decoding, and in the
// cycles around a first beat
class tb_top_test_mask_in_flight extends tb_top_flight_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "first_beat_held_by_mask",
        "mask_zero_mid_frame",
        "mask_zero_frames_held",
        "mask_zero_holds_waiting_beat"
    };
    if (neng > 1) begin
      required.push_back("mask_write_before_first_beat");
      required.push_back("mask_write_meets_first_beat");
      required.push_back("mask_write_after_first_beat");
      required.push_back("mask_opens_waiting_beat");
    end
  endfunction

  // Rounds of the five first-beat offsets
  virtual function int default_frames();
    return 2;
  endfunction

  // Frame A is held by engine E. Frame B's first beat is accepted d cycles
  // after the ENGINE_EN write completes. The engine choice (fewest frames
  // held) puts B on an engine other than E when every engine is enabled, and
  // on E when only E is. B may use either mask for d = 0 or 1, and must use
  // the old one before and the new one after.
  task mask_meets_first_beat(bit narrow, int lead);
    tb_top_frame frame_b;
    tb_top_apb_req req;
    bit [31:0] value;
    bit [31:0] old_mask;
    bit [31:0] new_mask;
    bit others_busy = 0;
    int engines;
    int engine_a;
    int base;
    longint start;
    longint distance;

    env.wait_drained(40 * half_cycles, "mask round");
    engine_a = $urandom_range(neng - 1, 0);
    write(`EKT_REG_ENGINE_EN, narrow ? all_engines() : (1 << engine_a));
    base = env.sb.accepted;
    send(make_frame(1, NOISE_LIGHT));
    wait_engine_busy(40 * half_cycles, engines);
    if (narrow) begin
      engine_a = 0;
      while (!engines[engine_a]) engine_a++;
    end
    if (engines != (1 << engine_a))
      fail_case($sformatf("frame A on engines 0x%0h, not engine %0d", engines, engine_a));
    while (!env.source.idle() || env.sb.in_frame) @(posedge env.vif.clk);
    env.wait_cycles(24);

    old_mask = narrow ? all_engines() : (1 << engine_a);
    new_mask = narrow ? (1 << engine_a) : all_engines();
    frame_b = make_frame(2, NOISE_LIGHT);
    frame_b.lead_gap = lead;
    @(negedge env.vif.clk);
    req = new(1, `EKT_REG_ENGINE_EN, new_mask, 4'hf, 1);
    env.apb.queue.push_back(req);
    send(frame_b);
    while (!req.done) @(posedge env.vif.clk);
    start = env.cycle;
    while (!(env.sb.in_frame || env.sb.accepted > base + 1))
      wait_for(start, 20 * half_cycles, "first beat of frame B");
    distance = env.sb.last_first_beat[2] - env.sb.last_mask_write;

    // Frame B's engine, from STATUS until it has left
    while (env.sb.delivered < base + 2) begin
      read_raw(`EKT_REG_STATUS, value);
      if ((engine_bits(value) & ~(1 << engine_a)) != 0) others_busy = 1;
      env.wait_cycles(8);
      if (env.cycle - start > 60 * half_cycles) fail_case("frame B not delivered");
    end
    $display("ENGINE_EN 0x%0h -> 0x%0h, first beat %0d cycles after the write: other engines %s",
             old_mask, new_mask, distance, others_busy ? "busy" : "idle");

    if (distance <= -1) begin
      env.sb.hit("mask_write_after_first_beat");
      if (others_busy != narrow)
        fail_case($sformatf(
                  {
                    "first beat %0d cycles before ENGINE_EN 0x%0h -> 0x%0h must use the",
                    " old mask (engine %0d holds frame A): other engines %s"
                  },
                  -distance,
                  old_mask,
                  new_mask,
                  engine_a,
                  others_busy ? "busy" : "idle"
                  ));
    end else if (distance >= 2) begin
      env.sb.hit("mask_write_before_first_beat");
      if (others_busy == narrow)
        fail_case($sformatf(
                  {
                    "first beat %0d cycles after ENGINE_EN 0x%0h -> 0x%0h must use the",
                    " new mask (engine %0d holds frame A): other engines %s"
                  },
                  distance,
                  old_mask,
                  new_mask,
                  engine_a,
                  others_busy ? "busy" : "idle"
                  ));
    end else begin
      env.sb.hit("mask_write_meets_first_beat");
    end
    write(`EKT_REG_ENGINE_EN, all_engines());
  endtask

  // Every engine is disabled while frame C is part way in. Its remaining
  // beats are taken and it leaves with the mask still zero, while the next
  // first beat waits.
  task mask_zero_mid_frame();
    tb_top_frame frame_c = make_frame(3, NOISE_LIGHT);
    int cut = $urandom_range(frame_c.beats() - 2, 1);
    int base;
    longint start;

    env.wait_drained(40 * half_cycles, "before the mid-frame mask");
    write(`EKT_REG_ENGINE_EN, 1 << $urandom_range(neng - 1, 0));
    base = env.sb.accepted;
    send(frame_c);
    start = env.cycle;
    while (!(env.sb.in_frame && env.sb.in_beats >= cut))
      wait_for(start, 20 * half_cycles, "frame C part way in");
    write(`EKT_REG_ENGINE_EN, 0);
    if (env.sb.in_frame) env.sb.hit("mask_zero_mid_frame");
    send(make_frame(2, NOISE_LIGHT));
    start = env.cycle;
    while (env.sb.delivered < base + 1) begin
      @(posedge env.vif.clk);
      if (env.cycle - start > 30 * half_cycles)
        fail_case($sformatf(
                  {
                    "frame C (%0d of %0d beats in when ENGINE_EN went to 0) not",
                    " delivered within %0d cycles of a zero mask (%0d beats in)"
                  },
                  cut,
                  frame_c.beats(),
                  30 * half_cycles,
                  env.sb.in_beats
                  ));
    end
    env.wait_cycles(120);
    if (env.sb.accepted != base + 1) fail_case("a first beat was taken with ENGINE_EN zero");
    write(`EKT_REG_ENGINE_EN, all_engines());
  endtask

  // Every slot holds a frame (loading, waiting for a context or decoding)
  // when the mask goes to zero, and every frame must still leave
  task mask_zero_frames_held();
    int base;
    longint start;

    env.wait_drained(40 * half_cycles, "before the held frames");
    base = env.sb.accepted;
    hold_outputs();
    for (int i = 0; i < 3 * neng; i++) send(make_frame(2, NOISE_LIGHT));
    start = env.cycle;
    while (env.sb.accepted < base + 3 * neng - 1 || !env.sb.in_frame)
      wait_for(start, 60 * half_cycles, "held frames in");
    write(`EKT_REG_ENGINE_EN, 0);
    if (env.sb.outstanding() == 3 * neng) env.sb.hit("mask_zero_frames_held");
    release_outputs();
    start = env.cycle;
    while (env.sb.delivered < base + 3 * neng) begin
      @(posedge env.vif.clk);
      if (env.cycle - start > 40 * half_cycles)
        fail_case($sformatf(
                  "%0d of %0d held frames delivered with ENGINE_EN zero",
                  env.sb.delivered - base,
                  3 * neng
                  ));
    end
    write(`EKT_REG_ENGINE_EN, all_engines());
  endtask

  // Engine A holds three frames whose output is stalled, so the next first
  // beat waits for a slot. Moving the mask to another engine must let it in
  // at once, and a zero mask must keep it out after A's slots free.
  task mask_meets_waiting_beat(bit to_zero);
    int engine_a = $urandom_range(neng - 1, 0);
    int other = (engine_a + 1) % neng;
    int base;
    longint start;

    env.wait_drained(40 * half_cycles, "before the waiting first beat");
    write(`EKT_REG_ENGINE_EN, 1 << engine_a);
    hold_outputs();
    base = env.sb.accepted;
    for (int i = 0; i < 4; i++) send(make_frame(2, NOISE_LIGHT));
    start = env.cycle;
    while (!(env.sb.accepted == base + 3 && !env.sb.in_frame && env.vif.s_axis_tvalid))
      wait_for(start, 20 * half_cycles, "three frames in");
    env.wait_cycles(200);
    if (env.sb.accepted != base + 3 || env.sb.in_frame)
      fail_case("a fourth first beat was taken while engine A's three slots were held");

    if (!to_zero) begin
      write(`EKT_REG_ENGINE_EN, 1 << other);
      start = env.cycle;
      while (!env.sb.in_frame && env.sb.accepted == base + 3) begin
        @(posedge env.vif.clk);
        if (env.cycle - start > 64)
          fail_case($sformatf(
                    {
                      "first beat still waiting 64 cycles after ENGINE_EN moved from",
                      " full engine %0d to idle engine %0d"
                    },
                    engine_a,
                    other
                    ));
      end
      env.sb.hit("mask_opens_waiting_beat");
      release_outputs();
    end else begin
      write(`EKT_REG_ENGINE_EN, 0);
      release_outputs();
      wait_until_delivered(base + 3, 30 * half_cycles);
      env.wait_cycles(200);
      if (env.sb.accepted != base + 3 || env.sb.in_frame)
        fail_case("a first beat was taken after slots freed with ENGINE_EN zero");
      env.sb.hit("mask_zero_holds_waiting_beat");
    end
    write(`EKT_REG_ENGINE_EN, all_engines());
  endtask

  virtual task body();
    tb_top_profile prof = new(q);
    prof.limit = 1;
    prof.early_term = 0;
    prof.s_rows = 48;
    prof.s_cols = 48;
    program_profile(1, prof);
    prof.early_term = 1;
    prof.code = 2;
    prof.s_rows = 40;
    prof.s_cols = 44;
    program_profile(2, prof);
    prof.code   = 0;
    prof.s_rows = 0;
    prof.s_cols = 0;
    program_profile(3, prof);
    commit(8'h0E);
    set_traffic(0, 1, 100, 0, 1);

    if (neng > 1) begin
      for (int round = 0; round < frames; round++)
      for (int lead = 0; lead <= 4; lead++) mask_meets_first_beat((round + lead) % 2 == 0, lead);
    end
    mask_zero_mid_frame();
    mask_zero_frames_held();
    mask_zero_mid_frame();
    if (neng > 1) mask_meets_waiting_beat(0);
    mask_meets_waiting_beat(1);
  endtask
endclass

// Profiles of frames in flight are committed again and again: in the cycle of
// a chosen input beat (TLAST, beat E of a late frame, the first dropped beat),
// while frames wait or decode, and while they leave
class tb_top_test_commit_in_flight extends tb_top_flight_test;
  localparam integer PAUSE = 40;
  bit traffic_done;

  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "commit_mid_input",
        "commit_meets_input_last",
        "commit_frame_held",
        "commit_mid_output",
        "length_early",
        "length_late",
        "profile_switch",
        "commit_meets_first_beat",
        "commit_one_before_first_beat",
        "commit_one_after_first_beat",
        "enc_commit_meets_first_beat",
        "enc_commit_before_first_beat",
        "enc_commit_after_first_beat",
        "both_first_beats_meet_commit",
        "commit_while_beat_waits"
    };
  endfunction

  virtual function int default_frames();
    return 12;
  endfunction

  // Frame beat `beat` is presented PAUSE cycles after beat - 1 is accepted;
  // the commit lands `offset` cycles from that beat's acceptance
  task aligned_commit(tb_top_frame frame, int p, int beat, int offset, int base);
    tb_top_apb_req req;
    longint start = env.cycle;
    while (!(env.sb.in_frame && env.sb.accepted == base && env.sb.in_beats == beat))
      wait_for(start, 20 * half_cycles, "beat before the aligned commit");
    env.wait_cycles(PAUSE - 2 + offset);
    @(negedge env.vif.clk);
    req = new(1, `EKT_REG_COMMIT, 32'(1 << p), 4'hf, 1);
    env.apb.queue.push_back(req);
    while (!req.done) @(posedge env.vif.clk);
    while (env.sb.accepted == base && env.sb.in_beats <= beat)
      wait_for(start, 20 * half_cycles, "beat after the aligned commit");
    $display("commit of profile %0d %0d cycles after beat %0d of %0d (E = %0d), aimed at %0d", p,
             env.sb.last_commit[p] - env.sb.in_beat_cycles[beat], beat + 1, frame.beats(),
             frame.expected_beats, offset);
  endtask

  task frames_thread();
    int offsets[4] = '{0, -1, 0, 1};
    for (int i = 0; i < frames; i++) begin
      int p = ($urandom_range(3, 0) == 0) ? $urandom_range(3, 1) : 1 + i % 3;
      tb_top_length_e kind = (i % 4 == 0) ? LEN_EXACT : (i % 4 == 1) ? LEN_EARLY : LEN_LATE;
      tb_top_frame frame;
      int expected_beats;
      int beat;
      int base;

      apb_lock.get(1);
      stage_other(p, max_limit);
      env.wait_source_idle();
      frame = make_frame(p, random_noise(), $urandom_range(3, 0), kind);
      if (i % 4 == 3 && i % 8 == 7) begin
        frame = make_frame(p, NOISE_LIGHT, 0, LEN_LATE, 300);
      end
      expected_beats = frame.expected_beats;
      case (i % 3)
        0: beat = frame.beats() - 1;
        1: beat = (kind == LEN_LATE) ? expected_beats - 1 : $urandom_range(frame.beats() - 1, 1);
        default: beat = (kind == LEN_LATE) ? expected_beats : frame.beats() - 1;
      endcase
      if (beat < 1) beat = frame.beats() - 1;
      base = env.sb.accepted;
      if (beat >= 1) begin
        frame.pause_beat   = beat - 1;
        frame.pause_cycles = PAUSE;
      end
      send(frame);
      if (beat >= 1) aligned_commit(frame, p, beat, offsets[(i/3)%4], base);
      else commit(8'(1 << p));
      apb_lock.put(1);
    end
    traffic_done = 1;
  endtask

  // Profiles of frames that wait or decode, and of the frame that is leaving
  task held_thread();
    bit leaving = 0;
    while (!traffic_done) begin
      env.wait_cycles($urandom_range(half_cycles, 100));
      leaving = !leaving;
      if (leaving) begin
        longint start = env.cycle;
        while (env.sb.out_beat == 0 && env.cycle - start < 4 * half_cycles && !traffic_done)
        @(posedge env.vif.clk);
      end
      if (env.sb.expected.size() == 0) continue;
      apb_lock.get(1);
      if (env.sb.expected.size() != 0) begin
        int pick = leaving ? 0 : $urandom_range(env.sb.expected.size() - 1, 0);
        int p = env.sb.expected[pick].profile_idx;
        stage_other(p, max_limit);
        commit(8'(1 << p));
      end
      apb_lock.put(1);
    end
  endtask

  // A decoder and an encoder first beat naming profile p share an edge with
  // each other, and land one cycle before, with or one cycle after a commit
  // of p. Both must get the old copy up to the commit's own edge.
  task both_first_beats(int p, int offset);
    tb_top_profile old_copy = env.sb.regs.active[p].clone();
    tb_top_profile new_copy;
    tb_top_frame frame = new(q, p);
    tb_top_enc_frame enc_frame = new(p);
    tb_top_apb_req req;
    stage_other(p, 1);
    new_copy = env.sb.regs.staging[p].clone();
    env.wait_drained(20 * half_cycles, "before the shared commit");
    frame.build((offset == 2) ? new_copy : old_copy, NOISE_LIGHT, 1, LEN_EXACT);
    enc_frame.build((offset == 2) ? new_copy : old_copy, LEN_EXACT);
    frame.lead_gap = offset;
    enc_frame.lead_gap = offset;
    @(negedge env.vif.clk);
    req = new(1, `EKT_REG_COMMIT, 32'(1 << p), 4'hf, 1);
    env.apb.queue.push_back(req);
    send(frame);
    enc_send(enc_frame);
    while (!req.done) @(posedge env.vif.clk);
    env.wait_cycles(4);
    if (env.sb.last_first_beat[p] == env.enc.sb.last_first_beat[p] &&
        env.sb.last_first_beat[p] - env.sb.last_commit[p] == offset - 1)
      env.sb.hit("both_first_beats_meet_commit");
  endtask

  // Every slot holds a frame and the output is stalled, so frame F's first
  // beat waits. Its profile is committed during the wait, so F must take the
  // new copy, for which it was built.
  task commit_while_waiting(int p);
    tb_top_frame frame_f = new(q, p);
    int base;
    longint start;

    env.wait_drained(40 * half_cycles, "before the waiting first beat");
    hold_outputs();
    base = env.sb.accepted;
    for (int i = 0; i < 3 * neng; i++) send(make_frame(1, NOISE_LIGHT));
    stage_other(p, 1);
    frame_f.build(env.sb.regs.staging[p], NOISE_LIGHT, 1, LEN_EXACT);
    send(frame_f);
    start = env.cycle;
    while (!(env.sb.accepted == base + 3 * neng && !env.sb.in_frame && env.vif.s_axis_tvalid))
      wait_for(start, 40 * half_cycles, "every slot held");
    env.wait_cycles(100);
    if (env.sb.accepted == base + 3 * neng && !env.sb.in_frame)
      env.sb.hit("commit_while_beat_waits");
    commit(8'(1 << p));
    env.wait_cycles(50);
    release_outputs();
  endtask

  // Frame F's first beat waits on a zero mask. The mask write that lets it in
  // is followed by a commit of its profile 0 to 2 cycles later, so the beat
  // is accepted just before, with or after the commit.
  task commit_as_waiting_beat_enters(int p, int delay);
    tb_top_apb_req enable;
    tb_top_apb_req req;

    env.wait_drained(40 * half_cycles, "before the mask and commit");
    write(`EKT_REG_ENGINE_EN, 0);
    stage_other(p, 1);
    send(make_frame(p, NOISE_LIGHT, 1));
    env.wait_cycles(60);
    @(negedge env.vif.clk);
    enable = new(1, `EKT_REG_ENGINE_EN, all_engines(), 4'hf, 1);
    env.apb.queue.push_back(enable);
    repeat (delay) @(negedge env.vif.clk);
    req = new(1, `EKT_REG_COMMIT, 32'(1 << p), 4'hf, 1);
    env.apb.queue.push_back(req);
    while (!req.done) @(posedge env.vif.clk);
    env.wait_cycles(8);
    $display(
        "waiting first beat of profile %0d accepted %0d cycles after the mask write, %0d after the commit",
        p, env.sb.last_first_beat[p] - env.sb.last_mask_write,
        env.sb.last_first_beat[p] - env.sb.last_commit[p]);
  endtask

  virtual task body();
    for (int p = 1; p <= 3; p++) begin
      tb_top_profile prof = random_profile(max_limit);
      prof.code = p - 1;
      program_profile(p, prof);
    end
    commit(8'h0E);
    set_traffic(0, 1, 100, 0, 1);
    set_enc_traffic(0, 1, 100, 0, 1);
    for (int offset = 0; offset < 3; offset++) both_first_beats($urandom_range(7, 4), offset);
    commit_while_waiting($urandom_range(7, 4));
    commit_as_waiting_beat_enters($urandom_range(7, 4), 0);
    commit_as_waiting_beat_enters($urandom_range(7, 4), 3);
    set_traffic(0, 1, 60, 4, 1500);
    traffic_done = 0;
    fork
      frames_thread();
      held_thread();
    join
  endtask
endclass

// Decoder and encoder traffic under random gaps and backpressure on all four
// streams, reset now and then while both are inside frames, with both first
// beats and an APB access in the first cycle after each reset
class tb_top_test_dual_resets extends tb_top_flight_test;
  bit stop;

  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "reset_both_streams",
        "reset_both_outputs_busy",
        "first_cycle_both_beats",
        "first_cycle_beat",
        "enc_first_cycle_beat",
        "apb_first_cycle"
    };
  endfunction

  // Resets
  virtual function int default_frames();
    return 6;
  endfunction

  task decoder_thread();
    tb_top_frame frame;
    while (!stop) begin
      while (!stop && !env.source.idle()) @(posedge env.vif.clk);
      if (stop) break;
      frame =
          make_frame($urandom_range(7, 0), random_noise(), $urandom_range(2, 0), random_length(15));
      send(frame);
    end
  endtask

  task encoder_thread();
    while (!stop) begin
      while (!stop && !env.enc.source.idle()) @(posedge env.vif.clk);
      if (stop) break;
      enc_send(make_enc_frame($urandom_range(7, 0), random_length(15)));
    end
  endtask

  task apb_thread();
    bit [31:0] value;
    while (!stop) begin
      int pick = $urandom_range(5, 0);
      env.wait_cycles($urandom_range(400, 20));
      if (stop) break;
      if (pick == 0) begin
        int p = $urandom_range(7, 0);
        program_profile(p, random_profile(max_limit));
        write(`EKT_REG_COMMIT | 12'($urandom_range(3, 0)), 32'(1 << p));
      end else if (pick == 1) begin
        write(`EKT_REG_IRQ_STATUS | 12'($urandom_range(3, 0)), $urandom_range(7, 0));
      end else begin
        read(12'($urandom_range(`EKT_REG_SKIP_COLS / 4, 0) * 4 + $urandom_range(3, 0)), value);
      end
    end
  endtask

  // Random traffic on all four streams until the reset point, where both
  // directions hold frames and, if asked, the decoder output is inside one
  task controller(longint run_cycles, bit output_busy);
    longint start;
    env.wait_cycles(int'(run_cycles));
    start = env.cycle;
    while (!(env.sb.outstanding() != 0 && !env.enc.sb.quiet() &&
             (!output_busy || env.sb.out_beat != 0)))
      wait_for(start, 40 * half_cycles, "both directions busy");
    stop = 1;
  endtask

  function bit enc_output_busy();
    foreach (env.enc.sb.records[i])
    if (env.enc.sb.records[i].got_data.size() != 0 && !env.enc.sb.records[i].complete) return 1;
    return 0;
  endfunction

  task random_traffic();
    set_traffic($urandom_range(40, 0), $urandom_range(20, 1), $urandom_range(100, 20), 5, 1500);
    set_enc_traffic($urandom_range(40, 0), $urandom_range(20, 1), $urandom_range(100, 20), 5, 1500);
  endtask

  task reset_with_first_cycle_traffic();
    tb_top_profile reset_profile = new(q);
    tb_top_frame frame = new(q, $urandom_range(7, 0));
    tb_top_enc_frame enc_frame = new($urandom_range(7, 0));
    tb_top_apb_req req;
    bit is_write = $urandom_range(1, 0);
    bit [11:0] addr = is_write ? `EKT_REG_IRQ_ENABLE : 12'($urandom_range(
        `EKT_REG_SKIP_COLS / 4, 0
    ) * 4);

    if (env.sb.outstanding() != 0 && !env.enc.sb.quiet()) env.sb.hit("reset_both_streams");
    if (env.sb.out_beat != 0 && enc_output_busy()) env.sb.hit("reset_both_outputs_busy");
    if (env.sb.in_frame && env.sb.out_beat != 0 && env.sb.expected.size() >= 2)
      env.sb.hit("reset_in_traffic");
    env.reset_start($urandom_range(12, 4));
    env.source.gap_pct = 0;
    env.enc.source.gap_pct = 0;
    frame.build(reset_profile, random_noise(), $urandom_range(2, 0), LEN_EXACT);
    enc_frame.build(reset_profile, LEN_EXACT);
    req = new(is_write, addr | 12'($urandom_range(3, 0)), 32'($urandom_range(7, 0)), 4'hf, 1);
    env.apb.queue.push_back(req);
    send(frame);
    enc_send(enc_frame);
    env.wait_reset_done();
    while (!req.done) @(posedge env.vif.clk);
  endtask

  virtual task body();
    write(`EKT_REG_IRQ_ENABLE, 32'h7);
    for (int round = 0; round <= frames; round++) begin
      for (int p = 0; p < 8; p++)
      if ($urandom_range(1, 0)) program_profile(p, random_profile(max_limit));
      commit(8'hFF);
      random_traffic();
      if (round == frames) break;
      stop = 0;
      fork
        decoder_thread();
        encoder_thread();
        apb_thread();
        controller($urandom_range(8 * half_cycles, 500), round % 2 == 0);
      join
      reset_with_first_cycle_traffic();
    end
    for (int i = 0; i < 3; i++) begin
      send_next(make_frame(
                $urandom_range(7, 0), random_noise(), $urandom_range(2, 0), random_length(15)));
      enc_send_next(make_enc_frame($urandom_range(7, 0), random_length(15)));
    end
  endtask
endclass

// Saturated input of good and bad-length frames under long output stalls,
// with register accesses that meet TLAST beats and a clear in mid-traffic
class tb_top_test_lenerr_stall extends tb_top_flight_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "all_slots_held",
        "refill_during_drain",
        "length_early",
        "length_late",
        "length_single",
        "frame_lenerr",
        "frame_failed",
        "read_meets_frame",
        "read_meets_hist",
        "clear_meets_frame",
        "clear_meets_failed_lenerr",
        "w1c_meets_cause",
        "skip_decoded_word",
        "status_in_and_out_frames"
    };
  endfunction

  virtual function int default_frames();
    return 16;
  endfunction

  // A STATUS read inside an input frame while a TLAST beat is held. Up to
  // 2,500 cycles are given for an input frame with at least 32 beats left, so
  // the read completes before it ends.
  task status_in_input_frame();
    bit [31:0] value;
    for (int wait_count = 0; wait_count < 2500; wait_count++) begin
      if (env.sb.in_frame && env.source.current != null &&
          env.source.current.beats() - env.source.beat >= 32) begin
        read_raw(`EKT_REG_STATUS, value);
        return;
      end
      @(posedge env.vif.clk);
    end
  endtask

  // Each TLAST beat is held for a while and then meets a read, a W1C or a
  // clear, in turn. Until a STATUS read has landed inside an input frame, one
  // is aimed there first, because the random wait alone can miss every input
  // frame at some seeds.
  task held_access(int count, bit clear_allowed);
    tb_top_expect head;
    bit [31:0] value;
    wait_last_pending(40 * half_cycles);
    hold_outputs();
    if (env.sb.hits("status_in_and_out_frames") == 0) status_in_input_frame();
    env.wait_cycles($urandom_range(2500, 0));
    read_raw(`EKT_REG_STATUS, value);
    head = env.sb.expected[0];
    if (clear_allowed && head.fail() && head.lenerr()) begin
      meet_tlast(1, `EKT_REG_COUNT_CLEAR, 32'h1);
    end else begin
      case (count % 5)
        0: meet_tlast(0, `EKT_REG_HIST_BASE + 12'(4 * (head.half() - 1)), 0);
        1: meet_tlast(0, $urandom_range(1, 0) ? `EKT_REG_FAILURES : `EKT_REG_LENERRS, 0);
        2: meet_tlast(0, $urandom_range(1, 0) ? `EKT_REG_FRAMES : `EKT_REG_IRQ_STATUS, 0);
        3: meet_tlast(1, `EKT_REG_IRQ_STATUS, {29'b0, head.lenerr(), head.fail(), 1'b1});
        default: if (clear_allowed) meet_tlast(1, `EKT_REG_COUNT_CLEAR, 32'h1);
      endcase
    end
    release_outputs();
  endtask

  virtual task body();
    tb_top_profile prof[4];
    tb_top_length_e kinds[8] = '{
        LEN_EXACT,
        LEN_EARLY,
        LEN_LATE,
        LEN_SINGLE,
        LEN_EXACT,
        LEN_LATE,
        LEN_EXACT,
        LEN_EARLY
    };
    int clear_at = frames * 2 / 3;
    int after_clear = -1;
    int old_at_clear = -1;
    longint lower[2];
    longint upper[2];
    bit [31:0] value;

    for (int p = 0; p < 4; p++) begin
      prof[p] = new(q);
      prof[p].limit = 1;
    end
    prof[0].limit = 2;
    prof[1].code = 2;
    prof[1].s_rows = 30;
    prof[1].s_cols = 17;
    prof[1].threshold = 2;
    prof[2].code = 1;
    prof[2].s_rows = 48;
    prof[2].s_cols = 5;
    prof[2].threshold = 1;
    prof[3].s_rows = 36;
    prof[3].s_cols = 36;
    for (int p = 0; p < 4; p++) program_profile(p + 1, prof[p]);
    commit(8'h1E);
    write(`EKT_REG_IRQ_ENABLE, 32'h7);
    set_traffic(0, 1, 40, 10, 3000);

    // Profile 4 takes random data at one iteration, so it fails
    for (int i = 0; i < frames; i++) begin
      int p = 1 + i % 4;
      tb_top_length_e kind = kinds[i%8];
      int extra = (i == 5) ? 700 : 0;
      send(make_frame(p, (p == 4) ? NOISE_RANDOM : NOISE_LIGHT, $urandom_range(3, 0), kind, extra));
    end

    while (env.sb.delivered < frames) begin
      int count = env.sb.delivered;
      if (count == clear_at && after_clear < 0) begin
        // A clear with frames in flight: SKIP_ROWS and SKIP_COLS then hold
        // at least the skips of the frames accepted after it and at most
        // those plus the skips of the frames outstanding at the clear
        write(`EKT_REG_COUNT_CLEAR, 32'h1);
        after_clear  = env.sb.clear_first_after;
        old_at_clear = env.sb.clear_oldest;
        $display("clear with frames %0d to %0d outstanding", old_at_clear, after_clear - 1);
      end
      held_access(count, after_clear < 0);
      wait_until_delivered(count + 1, 40 * half_cycles);
    end

    env.wait_drained(40 * half_cycles, "length-error frames");
    lower = '{0, 0};
    upper = '{0, 0};
    foreach (env.sb.history[i]) begin
      tb_top_expect exp = env.sb.history[i];
      if (exp.number >= after_clear) begin
        lower[0] += exp.skip_rows;
        lower[1] += exp.skip_cols;
      end
      if (exp.number >= old_at_clear) begin
        upper[0] += exp.skip_rows;
        upper[1] += exp.skip_cols;
      end
    end
    for (int n = 0; n < 2; n++) begin
      read_raw(n ? `EKT_REG_SKIP_COLS : `EKT_REG_SKIP_ROWS, value);
      $display("%s after the clear: %0d, bounds %0d to %0d", n ? "SKIP_COLS" : "SKIP_ROWS", value,
               lower[n], upper[n]);
      if (value < lower[n] || value > upper[n])
        fail_case($sformatf(
                  "%s is %0d after a clear in traffic, outside %0d to %0d",
                  n ? "SKIP_COLS" : "SKIP_ROWS",
                  value,
                  lower[n],
                  upper[n]
                  ));
    end
  endtask
endclass

function automatic tb_top_test tb_top_select_flight_test(tb_top_env env, string name);
  tb_top_test_first_cycle first_cycle;
  tb_top_test_mask_in_flight mask_in_flight;
  tb_top_test_commit_in_flight commit_in_flight;
  tb_top_test_dual_resets dual_resets;
  tb_top_test_lenerr_stall lenerr_stall;
  string base = name;

  // Variants such as top_first_cycle_m8 share their base test
  if (base.len() > 3 && base[base.len()-3] == "_" && (base[base.len()-2] == "m" ||
                                                      base[base.len()-2] == "e") &&
      base[base.len()-1] >= "0" && base[base.len()-1] <= "9")
    base = base.substr(0, base.len() - 4);

  case (base)
    "top_first_cycle": begin
      first_cycle = new(env, name);
      return first_cycle;
    end
    "top_mask_in_flight": begin
      mask_in_flight = new(env, name);
      return mask_in_flight;
    end
    "top_commit_in_flight": begin
      commit_in_flight = new(env, name);
      return commit_in_flight;
    end
    "top_dual_resets": begin
      dual_resets = new(env, name);
      return dual_resets;
    end
    "top_lenerr_stall": begin
      lenerr_stall = new(env, name);
      return lenerr_stall;
    end
    default: return null;
  endcase
endfunction
