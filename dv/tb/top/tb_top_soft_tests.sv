// Top-level tests of the soft output stream

// A frame as it left the block, on either output stream
class tb_top_soft_record;
  bit exported;
  int user;
  int beats;
  logic [`EKT_TB_SOFT_W-1:0] soft_beats[$];

  function int half();
    return user[4:0];
  endfunction

  function int profile_idx();
    return (user >> `EKT_ST_PROF_LSB) & 7;
  endfunction

  function string stream();
    return exported ? "m_soft_axis" : "m_axis";
  endfunction
endclass

// Watches both output streams at the ports, apart from the scoreboard, and
// keeps every delivered frame in order
class tb_top_soft_watch;
  virtual tb_top_if vif;
  tb_top_env env;
  tb_top_soft_record frames[$];
  tb_top_soft_record open_frame;
  bit in_reset;
  int resets;

  // TLAST beats accepted while both TREADYs were high, and the APB access
  // phase of the last such cycle
  int meet_soft_last;
  int meet_hard_last;
  bit meet_access;
  bit [11:0] meet_addr;

  function new(tb_top_env env);
    this.env = env;
    vif = env.vif;
  endfunction

  function void fail(string what);
    $display("FAILED seed %0d cycle %0d: %s", env.seed, env.cycle, what);
    $fatal(1, "soft stream check failed");
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      sample();
    end
  endtask

  function void sample();
    if (!vif.rst_n) begin
      if (vif.m_soft_axis_tvalid !== 1'b0) fail("m_soft_axis_tvalid high while rst_n is low");
      if (!in_reset) resets++;
      in_reset = 1;
      open_frame = null;
      return;
    end
    in_reset = 0;

    if (vif.m_axis_tvalid && vif.m_soft_axis_tvalid)
      fail("m_axis_tvalid and m_soft_axis_tvalid both high");
    if (open_frame != null && (open_frame.exported ? vif.m_axis_tvalid : vif.m_soft_axis_tvalid))
      fail($sformatf("%s offers a beat while a frame is part way out on %s (%0d beats taken)",
                     open_frame.exported ? "m_axis" : "m_soft_axis", open_frame.stream(),
                     open_frame.beats));

    if (vif.m_soft_axis_tvalid && vif.m_soft_axis_tready)
      take(1, vif.m_soft_axis_tlast, vif.m_soft_axis_tuser);
    if (vif.m_axis_tvalid && vif.m_axis_tready) take(0, vif.m_axis_tlast, vif.m_axis_tuser);
  endfunction

  function void take(bit exported, bit last, int user);
    if (open_frame == null) begin
      open_frame = new();
      open_frame.exported = exported;
    end
    if (exported) open_frame.soft_beats.push_back(vif.m_soft_axis_tdata);
    open_frame.beats++;
    if (!last) return;

    if (vif.m_axis_tready && vif.m_soft_axis_tready) begin
      meet_access = vif.s_apb_psel && vif.s_apb_penable && vif.s_apb_pready;
      meet_addr = vif.s_apb_paddr;
      if (exported) meet_soft_last++;
      else meet_hard_last++;
    end
    open_frame.user = user;
    frames.push_back(open_frame);
    open_frame = null;
  endfunction
endclass

class tb_top_soft_test extends tb_top_test;
  tb_top_soft_watch watch;

  function new(tb_top_env env, string name);
    super.new(env, name);
    watch = new(env);
  endfunction

  task start_watch();
    fork
      watch.run();
    join_none
  endtask

  // Both outputs always ready
  task open_outputs();
    env.sink.script.delete();
    env.soft_sink.script.delete();
    env.sink.mode = SINK_RANDOM;
    env.sink.ready_pct = 100;
    env.sink.stall_per_10k = 0;
    set_soft_traffic(100, 0, 1);
  endtask

  function tb_top_profile shaped_profile(bit soft_export, int code, int s_rows, int s_cols,
                                         int limit, int early_term);
    tb_top_profile prof = new(q);
    prof.soft_export = soft_export;
    prof.code = code;
    prof.s_rows = s_rows;
    prof.s_cols = s_cols;
    prof.limit = limit;
    prof.early_term = early_term;
    return prof;
  endfunction

  // Steps one stream to its TLAST beat and holds it there
  task hold_at_last(tb_top_sink sink, longint timeout);
    longint start = env.cycle;
    sink.script.delete();
    sink.mode = SINK_STEP_TO_LAST;
    while (!sink.last_pending) begin
      @(posedge env.vif.clk);
      if (env.cycle - start > timeout)
        fail_case($sformatf("no TLAST beat presented on %s",
                            (sink == env.soft_sink) ? "m_soft_axis" : "m_axis"));
    end
    sink.mode = SINK_HOLD;
  endtask

  task wait_frames_out(int count, longint timeout);
    longint start = env.cycle;
    while (watch.frames.size() < count) begin
      @(posedge env.vif.clk);
      if (env.cycle - start > timeout)
        fail_case($sformatf("%0d of %0d frames out after %0d cycles", watch.frames.size(), count,
                            timeout));
    end
  endtask

  task wait_accepted(int count, longint timeout);
    longint start = env.cycle;
    while (env.sb.accepted < count) begin
      @(posedge env.vif.clk);
      if (env.cycle - start > timeout)
        fail_case($sformatf("%0d of %0d frames accepted after %0d cycles", env.sb.accepted, count,
                            timeout));
    end
  endtask

  // After frame `number` is in, STATUS is read until no engine decodes. A
  // short decode can fall between two reads, so four half-iterations of
  // idle engines also count.
  task wait_decoded(int number);
    bit [31:0] value;
    bit seen_busy = 0;
    longint start;
    wait_accepted(number + 1, 20 * half_cycles);
    start = env.cycle;
    forever begin
      read_raw(`EKT_REG_STATUS, value);
      if (engine_bits(value) != 0) seen_busy = 1;
      else if (seen_busy || env.cycle - start > 4 * half_cycles) break;
      if (env.cycle - start > 40 * half_cycles)
        fail_case($sformatf("frame %0d still decoding, STATUS 0x%08h", number, value));
      env.wait_cycles(4);
    end
  endtask
endclass

// An exported frame holds its TLAST beat on a stalled m_soft_axis while a
// decoded hard frame waits behind it, and both TREADYs rise together with a
// TLAST beat at the head of either stream
class tb_top_test_soft_stall_last extends tb_top_soft_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "soft_last_held_hard_ready",
        "both_ready_soft_last",
        "both_ready_hard_last",
        "soft_last_waits_hard_ready",
        "both_ready_rise_at_last",
        "soft_then_hard",
        "hard_then_soft"
    };
  endfunction

  // Rounds of the three cases
  virtual function int default_frames();
    return 2;
  endfunction

  // Counters, causes and the histogram start from zero, and only the FRAME
  // cause is enabled
  task clear_counts(output int base);
    env.wait_drained(40 * half_cycles, "before the counts are cleared");
    write(`EKT_REG_COUNT_CLEAR, 32'h1);
    write(`EKT_REG_IRQ_STATUS, 32'h7);
    write(`EKT_REG_IRQ_ENABLE, 32'h1);
    base = watch.frames.size();
  endtask

  // FRAMES, the histogram, the FRAME cause and irq against the frames seen
  // at the ports since the clear
  task check_counts(int base, string when);
    bit [31:0] value;
    int hist[16];
    int count = watch.frames.size() - base;

    read(`EKT_REG_FRAMES, value);
    if (value != count)
      fail_case($sformatf("%s: FRAMES %0d, but %0d TLAST beats left", when, value, count));
    for (int n = 0; n < 16; n++) hist[n] = 0;
    for (int i = base; i < watch.frames.size(); i++) begin
      int half = watch.frames[i].half();
      if (half < 1 || half > 16) fail_case($sformatf("%s: frame left with HALF = %0d", when, half));
      hist[half-1]++;
    end
    for (int n = 0; n < 16; n++) begin
      read(`EKT_REG_HIST_BASE + 12'(4 * n), value);
      if (value != hist[n])
        fail_case($sformatf("%s: HIST[%0d] %0d, but %0d frames left with HALF = %0d", when, n,
                            value, hist[n], n + 1));
    end
    read(`EKT_REG_IRQ_STATUS, value);
    @(negedge env.vif.clk);
    if (count != 0 && (!value[`EKT_IRQ_FRAME] || env.vif.irq !== 1'b1))
      fail_case($sformatf("%s: IRQ_STATUS 0x%0h and irq %0d after %0d frames, FRAME enabled", when,
                          value, env.vif.irq, count));
  endtask

  function void check_order(int base, bit first_soft, string when);
    for (int i = 0; i < 2; i++) begin
      bit exported = (i == 0) ? first_soft : !first_soft;
      if (watch.frames[base+i].exported != exported)
        fail_case($sformatf("%s: frame %0d of the pair left on %s", when, i,
                            watch.frames[base+i].stream()));
    end
  endfunction

  // The hard frame behind a held exported TLAST beat must not show a beat,
  // while m_axis_tready stays high
  task soft_last_held();
    int base;
    int number;
    bit ready_high = 1;

    clear_counts(base);
    open_outputs();
    number = env.sb.accepted;
    send(make_frame(1, NOISE_LIGHT, $urandom_range(2, 0)));
    send(make_frame(2, NOISE_LIGHT, $urandom_range(2, 0)));
    hold_at_last(env.soft_sink, 40 * half_cycles);
    wait_decoded(number + 1);

    repeat ($urandom_range(400, 100)) begin
      @(negedge env.vif.clk);
      if (!env.vif.m_axis_tready) ready_high = 0;
      if (env.vif.m_axis_tvalid)
        fail_case("hard frame offered while the exported frame's TLAST beat waits");
    end
    if (ready_high && env.vif.m_soft_axis_tvalid && env.vif.m_soft_axis_tlast)
      env.sb.hit("soft_last_held_hard_ready");

    set_soft_traffic(100, 0, 1);
    wait_frames_out(base + 2, 20 * half_cycles);
    check_order(base, 1, "soft TLAST held");
    check_counts(base, "soft TLAST held");
  endtask

  // Both TREADYs rise in one cycle with the head TLAST beat waiting on one
  // stream and the next frame decoded for the other. A read of FRAMES,
  // IRQ_STATUS or the head frame's HIST bin meets that cycle and must see
  // the count before the frame. The next frame is then held at its own TLAST
  // beat, so the counts show the first frame alone.
  task both_ready(bit soft_head, int pick);
    tb_top_sink head_sink = soft_head ? env.soft_sink : env.sink;
    tb_top_sink next_sink = soft_head ? env.sink : env.soft_sink;
    tb_top_apb_req req;
    bit [11:0] addr;
    bit [31:0] value;
    int base;
    int number;
    int meets;
    int half;
    string when = soft_head ? "both TREADYs, soft head" : "both TREADYs, hard head";

    clear_counts(base);
    open_outputs();
    next_sink.mode = SINK_HOLD;
    number = env.sb.accepted;
    send(make_frame(soft_head ? 1 : 2, NOISE_LIGHT, $urandom_range(2, 0)));
    send(make_frame(soft_head ? 2 : 1, NOISE_LIGHT, $urandom_range(2, 0)));
    hold_at_last(head_sink, 40 * half_cycles);
    wait_decoded(number + 1);
    env.wait_cycles($urandom_range(200, 20));

    half = soft_head ? env.vif.m_soft_axis_tuser[4:0] : env.vif.m_axis_tuser[4:0];
    case (pick % 3)
      0: addr = `EKT_REG_FRAMES;
      1: addr = `EKT_REG_IRQ_STATUS;
      default: addr = `EKT_REG_HIST_BASE + 12'(4 * (half - 1));
    endcase
    meets = soft_head ? watch.meet_soft_last : watch.meet_hard_last;
    @(negedge env.vif.clk);
    req = new(0, addr, 0, 4'h0, 1);
    env.apb.queue.push_back(req);
    head_sink.script = '{1'b0, 1'b1};
    next_sink.script = '{1'b0, 1'b1};
    next_sink.mode = SINK_STEP_TO_LAST;
    while (!req.done) @(posedge env.vif.clk);

    if ((soft_head ? watch.meet_soft_last : watch.meet_hard_last) != meets + 1 ||
        !watch.meet_access || watch.meet_addr != addr)
      fail_case($sformatf("%s: the TLAST beat was not taken in the cycle both TREADYs rose", when));
    if (req.rdata != 0)
      fail_case($sformatf("%s: read of 0x%03h in the TLAST cycle returned 0x%08h, expected 0", when,
                          addr, req.rdata));
    env.sb.hit(soft_head ? "both_ready_soft_last" : "both_ready_hard_last");

    hold_at_last(next_sink, 20 * half_cycles);
    if (watch.frames.size() != base + 1)
      fail_case($sformatf("%s: %0d frames out with the second held at TLAST", when,
                          watch.frames.size() - base));
    check_counts(base, {when, ", first frame"});
    write(`EKT_REG_IRQ_STATUS, 32'h1);

    open_outputs();
    wait_frames_out(base + 2, 20 * half_cycles);
    check_order(base, soft_head, when);
    check_counts(base, {when, ", both frames"});
  endtask

  virtual task body();
    start_watch();
    program_profile(1, shaped_profile(1, 2, 48, 48, 1, 1));
    program_profile(2, shaped_profile(0, 0, 48, 48, 1, 1));
    commit(8'h06);
    set_traffic(0, 1, 100, 0, 1);

    for (int round = 0; round < frames; round++) begin
      soft_last_held();
      both_ready(1, round);
      both_ready(0, round + 1);
    end
    open_outputs();
  endtask
endclass

// Commits that flip EXPORT of profile 3 while frames naming it are in flight:
// in the cycles around a first beat, part way into an input frame, with
// frames held behind a stalled output, part way out, and at random under
// random backpressure. Each frame must leave on the stream of the copy it
// took at its first beat.
class tb_top_test_soft_export_commit extends tb_top_soft_test;
  localparam integer P = 3;
  bit traffic_done;

  // Delivery order of frames whose copy is known, and the stream it selects
  bit expected_soft[int];

  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "export_commit_meets_first_beat",
        "export_commit_before_first_beat",
        "export_commit_after_first_beat",
        "export_flip_mid_input",
        "export_flip_frame_held",
        "export_flip_mid_output",
        "export_flip_between_frames"
    };
  endfunction

  // Frames of the random part
  virtual function int default_frames();
    return 12;
  endfunction

  // Staging copy of P: EXPORT flipped, and on request another code and shortening
  function tb_top_profile flipped(bit other_shape);
    tb_top_profile prof = env.sb.regs.active[P].clone();
    prof.soft_export = !prof.soft_export;
    if (other_shape) begin
      prof.code   = (prof.code + $urandom_range(2, 1)) % 3;
      prof.s_rows = (prof.s_rows == 48) ? 40 : 48;
      prof.s_cols = $urandom_range(48, 36);
    end
    return prof;
  endfunction

  // Frame `number` names P and is built for the active copy, which it must
  // take, so its stream is noted
  task send_known(int number, tb_top_noise_e noise);
    expected_soft[number] = env.sb.regs.active[P].soft_export;
    send(make_frame(P, noise, $urandom_range(2, 0)));
  endtask

  // Offset 0 puts the first beat one cycle before the commit's edge, 1 on it
  // and 2 one cycle after it. Only offset 2 gets the new copy.
  task aligned(int offset);
    tb_top_profile old_copy;
    tb_top_profile new_copy;
    tb_top_frame frame = new(q, P);
    tb_top_apb_req req;
    int number;
    longint distance;

    env.wait_drained(40 * half_cycles, "before the aligned commit");
    old_copy = env.sb.regs.active[P].clone();
    program_profile(P, flipped(1));
    new_copy = env.sb.regs.staging[P].clone();
    number = env.sb.accepted;
    frame.build((offset == 2) ? new_copy : old_copy, NOISE_LIGHT, 1, LEN_EXACT);
    frame.lead_gap = offset;
    @(negedge env.vif.clk);
    req = new(1, `EKT_REG_COMMIT, 32'(1 << P), 4'hf, 1);
    env.apb.queue.push_back(req);
    send(frame);
    while (!req.done) @(posedge env.vif.clk);
    wait_accepted(number + 1, 20 * half_cycles);

    distance = env.sb.last_first_beat[P] - env.sb.last_commit[P];
    case (distance)
      -1: env.sb.hit("export_commit_after_first_beat");
      0: env.sb.hit("export_commit_meets_first_beat");
      1: env.sb.hit("export_commit_before_first_beat");
      default: fail_case($sformatf("first beat %0d cycles from the commit, aimed at %0d", distance,
                                   offset - 1));
    endcase
    expected_soft[number] = (distance >= 1) ? new_copy.soft_export : old_copy.soft_export;
    send_known(number + 1, NOISE_LIGHT);
  endtask

  task flip_mid_input();
    tb_top_frame frame;
    int number;
    longint start;

    program_profile(P, flipped(0));
    env.wait_source_idle();
    number = env.sb.accepted;
    expected_soft[number] = env.sb.regs.active[P].soft_export;
    frame = make_frame(P, random_noise(), $urandom_range(2, 0));
    frame.pause_beat = $urandom_range(frame.beats() - 2, 0);
    frame.pause_cycles = 60;
    send(frame);
    start = env.cycle;
    while (!(env.sb.in_frame && env.sb.accepted == number &&
             env.sb.in_beats == frame.pause_beat + 1)) begin
      @(posedge env.vif.clk);
      if (env.cycle - start > 20 * half_cycles) fail_case("frame never paused part way in");
    end
    commit(8'(1 << P));
    if (env.sb.in_frame && env.sb.accepted == number) env.sb.hit("export_flip_mid_input");
    send_known(number + 1, random_noise());
  endtask

  // A frame of another profile leads with both outputs stalled, and a frame
  // of P waits behind it
  task flip_held();
    int number;
    int other = $urandom_range(2, 1);

    env.wait_drained(40 * half_cycles, "before the held frames");
    env.sink.mode = SINK_HOLD;
    env.soft_sink.mode = SINK_HOLD;
    program_profile(P, flipped(0));
    number = env.sb.accepted;
    send(make_frame(other, NOISE_LIGHT));
    send_known(number + 1, NOISE_LIGHT);
    wait_accepted(number + 2, 20 * half_cycles);
    commit(8'(1 << P));
    if (env.sb.expected.size() >= 2 && env.sb.expected[1].profile_idx == P)
      env.sb.hit("export_flip_frame_held");
    send_known(number + 2, NOISE_LIGHT);
    open_outputs();
  endtask

  // A frame of P is part way out, on whichever stream its copy selects, when
  // the commit lands
  task flip_mid_output();
    int number;
    longint start;

    env.wait_drained(40 * half_cycles, "before the frame that leaves");
    program_profile(P, flipped(0));
    number = env.sb.accepted;
    set_traffic(0, 1, 30, 0, 1);
    set_soft_traffic(30, 0, 1);
    send_known(number, NOISE_LIGHT);
    send_known(number + 1, NOISE_LIGHT);
    start = env.cycle;
    while (!(watch.open_frame != null && watch.frames.size() == number &&
             watch.open_frame.beats >= 2 && env.sb.accepted >= number + 2)) begin
      @(posedge env.vif.clk);
      if (env.cycle - start > 30 * half_cycles) fail_case("frame never part way out");
    end
    env.sink.mode = SINK_HOLD;
    env.soft_sink.mode = SINK_HOLD;
    commit(8'(1 << P));
    if (watch.open_frame != null && watch.frames.size() == number &&
        env.sb.expected.size() != 0 && env.sb.expected[0].profile_idx == P)
      env.sb.hit("export_flip_mid_output");
    send_known(number + 2, NOISE_LIGHT);
    open_outputs();
  endtask

  task frames_thread();
    for (int i = 0; i < frames; i++) begin
      int p = ($urandom_range(2, 0) != 0) ? P : $urandom_range(2, 1);
      env.wait_source_idle();
      send(make_frame(p, random_noise(), $urandom_range(2, 0), random_length(10)));
    end
    env.wait_source_idle();
    traffic_done = 1;
  endtask

  task flip_thread();
    while (!traffic_done) begin
      env.wait_cycles($urandom_range(int'(2 * half_cycles), 50));
      if (traffic_done) break;
      program_profile(P, flipped($urandom_range(3, 0) == 0));
      commit(8'(1 << P));
    end
  endtask

  virtual task body();
    int changes = 0;
    start_watch();
    program_profile(1, shaped_profile(0, 1, 44, 40, 1, 1));
    program_profile(2, shaped_profile(1, 0, 40, 44, 1, 1));
    program_profile(P, shaped_profile($urandom_range(1, 0), 2, 40, 40, 2, 1));
    commit(8'h0E);
    set_traffic(0, 1, 100, 0, 1);
    open_outputs();

    for (int offset = 0; offset < 3; offset++) aligned(offset);
    for (int offset = 2; offset >= 0; offset--) aligned(offset);
    flip_mid_input();
    flip_held();
    flip_mid_output();
    flip_mid_input();
    flip_held();
    flip_mid_output();

    // Random part
    set_traffic(20, 8, 70, 4, 1500);
    set_soft_traffic(70, 4, 1500);
    traffic_done = 0;
    fork
      frames_thread();
      flip_thread();
    join
    open_outputs();
    env.wait_drained(60 * half_cycles, "frames of the random part");

    foreach (expected_soft[number]) begin
      if (number >= watch.frames.size())
        fail_case($sformatf("frame %0d never left (%0d out)", number, watch.frames.size()));
      if (watch.frames[number].exported != expected_soft[number])
        fail_case($sformatf("frame %0d of profile %0d left on %s, but the copy it took selects %s",
                            number, P, watch.frames[number].stream(),
                            expected_soft[number] ? "m_soft_axis" : "m_axis"));
    end
    for (int i = 1; i < watch.frames.size(); i++) begin
      if (watch.frames[i].profile_idx() == P && watch.frames[i-1].profile_idx() == P &&
          watch.frames[i].exported != watch.frames[i-1].exported)
        changes++;
    end
    if (changes != 0) env.sb.hit("export_flip_between_frames");
    $display("%0d frames out, %0d with a known copy, %0d stream changes within profile %0d",
             watch.frames.size(), expected_soft.num(), changes, P);
  endtask
endclass

// Resets while an exported frame is part way out or holds its TLAST beat,
// with an APB access and a first beat in the first cycle after each reset
class tb_top_test_soft_reset extends tb_top_soft_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "reset_mid_soft_frame",
        "reset_soft_last_waiting",
        "first_cycle_beat",
        "apb_first_cycle",
        "apb_first_cycle_write",
        "soft_after_reset"
    };
  endfunction

  // Resets
  virtual function int default_frames();
    return 4;
  endfunction

  function tb_top_profile soft_profile();
    return shaped_profile(1, 2, $urandom_range(30, 0), $urandom_range(30, 0), 1, 1);
  endfunction

  task setup_profiles();
    program_profile(1, soft_profile());
    program_profile(2, shaped_profile(0, 1, 40, 40, 1, 1));
    commit(8'h06);
    write(`EKT_REG_IRQ_ENABLE, 32'h7);
  endtask

  // The first cycle after the reset carries a frame of the reset profile and
  // either a read or a write of PROF[1].CTRL with EXPORT set
  task reset_with_first_cycle(bit is_write);
    tb_top_profile reset_profile = new(q);
    tb_top_frame frame = new(q, $urandom_range(7, 0));
    tb_top_profile staged = soft_profile();
    tb_top_apb_req req;
    bit [11:0] addr = is_write ? prof_addr(1, `EKT_PROF_CTRL) :
        12'($urandom_range(`EKT_REG_SKIP_COLS / 4, 0) * 4);

    env.reset_start($urandom_range(10, 4));
    frame.build(reset_profile, NOISE_LIGHT, $urandom_range(2, 0), LEN_EXACT);
    frame.start_at_once = 1;
    send(frame);
    req = new(is_write, addr, staged.ctrl_word(), 4'hf, 1);
    env.apb.queue.push_back(req);
    env.wait_reset_done();
    while (!req.done) @(posedge env.vif.clk);
    if (req.aborted) fail_case($sformatf("first-cycle APB %s aborted", req.image()));

    // A write in the first cycle is committed and used by the next frame
    if (is_write) begin
      write(prof_addr(1, `EKT_PROF_SHORTEN), staged.short_word());
      env.wait_source_idle();
      commit(8'h02);
      send(make_frame(1, NOISE_LIGHT, 1));
    end
  endtask

  task reset_round(int round);
    bit at_last = (round % 2 == 1);
    int number;
    int first_after;
    longint start;

    env.wait_drained(40 * half_cycles, "before the reset round");
    setup_profiles();
    open_outputs();
    set_soft_traffic(40, 0, 1);
    number = env.sb.accepted;
    send(make_frame(1, NOISE_LIGHT, $urandom_range(3, 0)));
    send(make_frame(2, NOISE_LIGHT, $urandom_range(3, 0)));
    send(make_frame(1, NOISE_LIGHT, $urandom_range(3, 0)));

    if (at_last) begin
      // The hard frame behind is decoded while the soft TLAST beat waits
      hold_at_last(env.soft_sink, 40 * half_cycles);
      env.wait_cycles($urandom_range(int'(2 * half_cycles), 10));
      if (env.vif.m_soft_axis_tvalid && env.vif.m_soft_axis_tlast)
        env.sb.hit("reset_soft_last_waiting");
    end else begin
      tb_top_profile prof = env.sb.regs.active[1];
      int positions = (prof.k() - prof.s_rows) * (prof.k() - prof.s_cols);
      int target = $urandom_range(ekt_stream_widths::soft_beats(positions) - 2, 1);
      start = env.cycle;
      while (!(watch.open_frame != null && watch.open_frame.exported &&
               watch.open_frame.beats >= target)) begin
        @(posedge env.vif.clk);
        if (env.cycle - start > 40 * half_cycles)
          fail_case($sformatf("exported frame never %0d beats out", target));
      end
      env.soft_sink.mode = SINK_HOLD;
      env.wait_cycles($urandom_range(20, 0));
      while (!env.vif.m_soft_axis_tvalid) begin
        @(posedge env.vif.clk);
        if (env.cycle - start > 40 * half_cycles) fail_case("next soft beat never offered");
      end
      if (watch.open_frame != null && watch.open_frame.exported) env.sb.hit("reset_mid_soft_frame");
    end

    $display("reset %0d at cycle %0d with %0d soft beats of frame %0d out, %0d frames in flight",
             round, env.cycle, (watch.open_frame != null) ? watch.open_frame.beats : -1, number,
             env.sb.outstanding());
    reset_with_first_cycle(round % 2 == 0);
    first_after = watch.frames.size();
    open_outputs();

    // The profiles are back to their reset values, with EXPORT off
    setup_profiles();
    send(make_frame(2, NOISE_LIGHT, 1));
    send(make_frame(1, NOISE_LIGHT, 1));
    env.wait_drained(40 * half_cycles, "frames after the reset");
    for (int i = first_after; i < watch.frames.size(); i++)
      if (watch.frames[i].exported) env.sb.hit("soft_after_reset");
  endtask

  virtual task body();
    start_watch();
    set_traffic(0, 1, 100, 0, 1);
    for (int round = 0; round < frames; round++) reset_round(round);
    open_outputs();
    if (watch.resets < frames)
      fail_case($sformatf("the watch saw %0d of %0d resets", watch.resets, frames));
  endtask
endclass

// Hard and exported frames of all three codes. Profiles alternate between
// frames, most with s_r = s_c = 48, and the exported ones stop early, at
// the limit and at h = 16, skip words, fail and have length errors.
class tb_top_test_soft_codes extends tb_top_soft_test;
  tb_top_profile prof[8];
  tb_top_frame sent[$];

  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "soft_code_0",
        "soft_code_1",
        "soft_code_2",
        "soft_max_shortening",
        "profile_switch",
        "soft_stop_early",
        "soft_limit_et_off",
        "soft_half_16",
        "soft_skipped_words",
        "soft_frame_failed",
        "soft_length_early",
        "soft_length_late",
        "soft_length_single",
        "soft_then_hard",
        "hard_then_soft"
    };
  endfunction

  virtual function int default_frames();
    return 18;
  endfunction

  task setup_profiles();
    prof[1] = shaped_profile(1, 0, 48, 48, max_limit, 1);
    prof[2] = shaped_profile(1, 1, 48, 48, 2, 0);
    prof[3] = shaped_profile(1, 2, 48, 48, max_limit, 1);
    prof[3].threshold = $urandom_range(4, 0);
    prof[4] = random_profile(max_limit);
    prof[4].soft_export = 0;
    prof[4].s_rows = 48;
    prof[4].s_cols = 48;
    prof[5] = shaped_profile(1, 2, 48, 48, 8, 0);
    prof[6] = random_profile(2);
    prof[6].soft_export = 1;
    prof[7] = shaped_profile(1, $urandom_range(2, 0), 48, $urandom_range(48, 40), 1, 1);
    for (int p = 1; p < 8; p++) program_profile(p, prof[p]);
    commit(8'hFE);
  endtask

  // Frame i of the run. The first ten place one of each case, the rest are random.
  task send_frame(int i, ref int last_p);
    int order[10] = '{1, 4, 2, 3, 5, 7, 6, 1, 2, 3};
    tb_top_length_e kinds[10] = '{
        LEN_EXACT,
        LEN_EXACT,
        LEN_EXACT,
        LEN_EXACT,
        LEN_EXACT,
        LEN_EXACT,
        LEN_EXACT,
        LEN_EARLY,
        LEN_LATE,
        LEN_SINGLE
    };
    tb_top_noise_e noise;
    tb_top_length_e kind;
    int p;
    tb_top_frame frame;

    if (i < 10) begin
      p = order[i];
      kind = kinds[i];
      noise = (p == 7) ? NOISE_RANDOM : (p == 3 || p == 1) ? NOISE_LIGHT : random_noise();
    end else begin
      do p = $urandom_range(7, 1); while (p == last_p);
      kind = random_length(25);
      noise = (p == 7) ? NOISE_HEAVY : random_noise();
    end
    frame = make_frame(p, noise, $urandom_range(3, 0), kind);
    send_next(frame);
    sent.push_back(frame);
    last_p = p;
  endtask

  // Each frame at the ports against what was sent: its stream and its
  // profile, and the cases that the scoreboard's own covers leave out
  function void judge(int number);
    tb_top_soft_record out = watch.frames[number];
    tb_top_frame frame = sent[number];
    tb_top_profile settings = prof[frame.profile_idx];
    tb_top_expect exp;

    if (out.profile_idx() != frame.profile_idx || out.exported != settings.soft_export)
      fail_case($sformatf("frame %0d of profile %0d (EXPORT %0d) left on %s with PROF %0d", number,
                          frame.profile_idx, settings.soft_export, out.stream(),
                          out.profile_idx()));
    if (!out.exported) return;

    if (!settings.early_term && out.half() == 2 * settings.limit) env.sb.hit("soft_limit_et_off");
    case (frame.length_kind)
      LEN_EARLY:  env.sb.hit("soft_length_early");
      LEN_LATE:   env.sb.hit("soft_length_late");
      LEN_SINGLE: env.sb.hit("soft_length_single");
      default:    ;
    endcase

    // Skips beyond the wholly shortened words, from the model's counts
    foreach (env.sb.history[i]) begin
      exp = env.sb.history[i];
      if (exp.number == number &&
          (exp.skip_rows > settings.s_rows * ((out.half() + 1) / 2) ||
           exp.skip_cols > settings.s_cols * (out.half() / 2)))
        env.sb.hit("soft_skipped_words");
    end
  endfunction

  virtual task body();
    int last_p = 0;
    start_watch();
    setup_profiles();
    set_traffic(10, 4, 80, 2, 800);
    set_soft_traffic(80, 2, 800);
    for (int i = 0; i < frames; i++) send_frame(i, last_p);
    open_outputs();
    env.wait_drained(60 * half_cycles, "exported frames");
    if (watch.frames.size() != sent.size())
      fail_case($sformatf("%0d frames sent, %0d out", sent.size(), watch.frames.size()));
    foreach (sent[i]) judge(i);
  endtask
endclass

// Exported frames of profiles whose alphas are zero at every point where
// they can stop. Each exported byte must then carry the channel value R of
// its position, which is checked here from the input samples, apart from
// the model.
class tb_top_test_soft_zero_tail extends tb_top_soft_test;
  tb_top_profile prof[4];
  tb_top_frame sent[$];

  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"zero_tail_frame", "zero_tail_early_stop", "zero_tail_half_16",
                 "zero_tail_sign_opposes_d"};
  endfunction

  virtual function int default_frames();
    return 7;
  endfunction

  // Profile 1 is the interface chapter's case (L = 4, ET off, alpha[9] = 0).
  // Profile 2 has ET on at L = 3, so alpha[3] to alpha[7] are zero, and
  // profile 3 runs to h = 16 with alpha[16] = 0.
  task setup_profiles();
    prof[1] = shaped_profile(1, $urandom_range(2, 0), $urandom_range(48, 0),
                             $urandom_range(48, 0), 4, 0);
    prof[1].alpha[9] = 0;
    prof[2] = shaped_profile(1, $urandom_range(2, 0), 48, 48, 3, 1);
    for (int h = 3; h <= 7; h++) prof[2].alpha[h] = 0;
    prof[3] = shaped_profile(1, 2, 48, 48, 8, 0);
    prof[3].alpha[16] = 0;
    for (int p = 1; p <= 3; p++) program_profile(p, prof[p]);
    commit(8'h0E);
  endtask

  function int sample_r(tb_top_frame frame, int index);
    int code = frame.sample_at(index);
    int magnitude = code & ((1 << (q - 1)) - 1);
    return ((code >> (q - 1)) & 1) ? -magnitude : magnitude;
  endfunction

  function void check_frame(int number);
    tb_top_soft_record out = watch.frames[number];
    tb_top_frame frame = sent[number];
    tb_top_profile settings = prof[frame.profile_idx];
    int width = settings.k() - settings.s_cols;
    int positions = (settings.k() - settings.s_rows) * width;
    int beat_bytes = ekt_stream_widths::soft_pos;
    int opposed = 0;

    if (!out.exported || out.soft_beats.size() != ekt_stream_widths::soft_beats(positions))
      fail_case($sformatf("frame %0d: %0d beats on %s, expected %0d on m_soft_axis", number,
                          out.beats, out.stream(), ekt_stream_widths::soft_beats(positions)));
    if (settings.early_term ? (out.half() < 2 || out.half() > 2 * settings.limit) :
        out.half() != 2 * settings.limit)
      fail_case($sformatf("frame %0d of profile %0d stopped after half-iteration %0d", number,
                          frame.profile_idx, out.half()));

    for (int n = 0; n < positions; n++) begin
      int row = n / width;
      int r = sample_r(frame, row * (128 - settings.s_cols) + n % width);
      bit [7:0] byte_value = out.soft_beats[n/beat_bytes][8*(n%beat_bytes)+:8];
      int magnitude = byte_value[`EKT_SB_MAG_LSB+:`EKT_SB_MAG_W];
      bit sign = byte_value[`EKT_SB_SIGN_BIT];
      if (sign != (r < 0) || magnitude != ((r < 0) ? -r : r))
        fail_case($sformatf({"frame %0d (%s, HALF %0d) position %0d (row %0d, column %0d):",
                             " byte 0x%02h, but R = %0d"}, number, settings.image(), out.half(), n,
                            settings.s_rows + row, settings.s_cols + n % width, byte_value, r));
      if (byte_value[`EKT_SB_D_BIT] != sign) opposed++;
    end
    for (int n = positions; n < beat_bytes * out.soft_beats.size(); n++)
      if (out.soft_beats[n/beat_bytes][8*(n%beat_bytes)+:8] != 0)
        fail_case($sformatf("frame %0d: byte %0d past the end is 0x%02h", number, n,
                            out.soft_beats[n/beat_bytes][8*(n%beat_bytes)+:8]));

    env.sb.hit("zero_tail_frame");
    if (settings.early_term && out.half() < 2 * settings.limit) env.sb.hit("zero_tail_early_stop");
    if (out.half() == 16) env.sb.hit("zero_tail_half_16");
    if (opposed != 0) env.sb.hit("zero_tail_sign_opposes_d");
    $display("frame %0d, profile %0d, HALF %0d: %0d positions equal R, D opposes the sign at %0d",
             number, frame.profile_idx, out.half(), positions, opposed);
  endfunction

  virtual task body();
    int order[7] = '{1, 2, 1, 2, 3, 1, 2};
    start_watch();
    setup_profiles();
    set_traffic(10, 4, 80, 2, 500);
    set_soft_traffic(70, 2, 500);
    // With V zero from h = 2 on, only clean frames stop early under profile 2
    for (int i = 0; i < frames; i++) begin
      int p = order[i%7];
      tb_top_noise_e noise = (p == 2) ? NOISE_CLEAN : (i % 2 == 0) ? NOISE_LIGHT : NOISE_MEDIUM;
      tb_top_frame frame = make_frame(p, noise, $urandom_range(8, 2));
      send_next(frame);
      sent.push_back(frame);
    end
    open_outputs();
    env.wait_drained(60 * half_cycles, "zero tail frames");
    foreach (sent[i]) check_frame(i);
  endtask
endclass

function automatic tb_top_test tb_top_select_soft_test(tb_top_env env, string name);
  tb_top_test_soft_stall_last stall_last;
  tb_top_test_soft_export_commit export_commit;
  tb_top_test_soft_reset soft_reset;
  tb_top_test_soft_codes codes;
  tb_top_test_soft_zero_tail zero_tail;
  string base = tb_top_variant_base(name);

  case (base)
    "top_soft_stall_last": begin
      stall_last = new(env, name);
      return stall_last;
    end
    "top_soft_export_commit": begin
      export_commit = new(env, name);
      return export_commit;
    end
    "top_soft_reset": begin
      soft_reset = new(env, name);
      return soft_reset;
    end
    "top_soft_codes": begin
      codes = new(env, name);
      return codes;
    end
    "top_soft_zero_tail": begin
      zero_tail = new(env, name);
      return zero_tail;
    end
    default: return null;
  endcase
endfunction
