// Encoder tests of the top-level testbench

class tb_top_enc_test extends tb_top_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
  endfunction

  function tb_top_enc_frame make_enc_frame(int p, tb_top_length_e length = LEN_EXACT,
                                           int extra = 0);
    tb_top_enc_frame frame = new(p);
    frame.build(env.sb.regs.active[p], length, extra);
    return frame;
  endfunction

  task enc_send(tb_top_enc_frame frame);
    env.enc.source.queue.push_back(frame);
  endtask

  task enc_send_next(tb_top_enc_frame frame);
    while (env.enc.source.queue.size() != 0) @(posedge env.vif.clk);
    enc_send(frame);
  endtask

  task set_enc_traffic(int gap_pct, int max_gap, int ready_pct, int stall_per_10k, int max_stall);
    env.enc.source.gap_pct = gap_pct;
    env.enc.source.max_gap = max_gap;
    env.enc.sink.ready_pct = ready_pct;
    env.enc.sink.stall_per_10k = stall_per_10k;
    env.enc.sink.max_stall = max_stall;
  endtask

  task wait_enc_delivered(int count, longint timeout);
    longint start = env.cycle;
    while (env.enc.sb.delivered < count) begin
      @(posedge env.vif.clk);
      if (env.cycle - start > timeout)
        fail_case($sformatf("encoder frame %0d not delivered within %0d cycles", count - 1, timeout
                  ));
    end
  endtask

  task enc_report();
    $display("encoder frames accepted %0d, delivered %0d", env.enc.sb.accepted,
             env.enc.sb.delivered);
  endtask
endclass

class tb_top_test_enc_random extends tb_top_enc_test;
  bit enc_done;
  bit enc_sent_all;

  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "enc_code_0",
        "enc_code_1",
        "enc_code_2",
        "enc_max_shortening",
        "enc_no_shortening",
        "enc_profile_switch",
        "enc_input_gap",
        "enc_input_throttled",
        "enc_output_stall_100",
        "enc_frame_lenerr",
        "enc_beside_decoder",
        "enc_input_pause_100",
        "enc_beat_engines_off"
    };
  endfunction

  virtual function int default_frames();
    return 40;
  endfunction

  virtual task body();
    for (int p = 0; p < 8; p++) begin
      tb_top_profile prof = random_profile(max_limit);
      if (p >= 1 && p <= 3) prof.code = p - 1;
      if (p == 1) begin
        prof.s_rows = 48;
        prof.s_cols = 48;
      end
      if (p == 2) begin
        prof.s_rows = 0;
        prof.s_cols = 0;
      end
      program_profile(p, prof);
    end
    commit(8'hFF);
    set_traffic(20, 5, 70, 2, 1000);
    random_enc_traffic(1);

    enc_done = 0;
    enc_sent_all = 0;
    fork
      enc_thread();
      decoder_thread();
      apb_thread();
    join
    set_enc_traffic(0, 1, 100, 0, 1);
    drain();
    enc_report();
  endtask

  // Now and then long pauses inside input frames
  function void random_enc_traffic(bit pauses);
    if (pauses) begin
      env.enc.source.gap_pct = $urandom_range(3, 1);
      env.enc.source.max_gap = 800;
    end else begin
      env.enc.source.gap_pct = $urandom_range(40, 0);
      env.enc.source.max_gap = $urandom_range(20, 1);
    end
    env.enc.sink.ready_pct = $urandom_range(100, 20);
    env.enc.sink.stall_per_10k = 5;
    env.enc.sink.max_stall = 3000;
  endfunction

  task enc_thread();
    for (int i = 0; i < frames; i++) begin
      tb_top_enc_frame frame = make_enc_frame($urandom_range(7, 0), random_length(15));
      if (i == 1) begin
        frame.pause_beat   = 1;
        frame.pause_cycles = 400;
      end
      while (!env.enc.source.idle()) @(posedge env.vif.clk);
      enc_send(frame);
      if ($urandom_range(3, 0) == 0) random_enc_traffic($urandom_range(4, 0) == 0);
    end
    enc_sent_all = 1;
    wait_enc_delivered(frames, longint'(frames) * 20000);
    enc_done = 1;
  endtask

  task decoder_thread();
    while (!enc_done) begin
      env.wait_source_idle();
      if (enc_done) break;
      send(make_frame($urandom_range(7, 0), random_noise(), $urandom_range(2, 0), random_length(10)
           ));
      env.wait_cycles(100);
    end
  endtask

  // Profiles 4 to 7 are rewritten and committed beside the frames, and the
  // engines are disabled for a while, which must not hold up the encoder
  task apb_thread();
    bit [31:0] value;
    int round = 0;
    while (!enc_done) begin
      int pick = (round == 0) ? 1 : $urandom_range(5, 0);
      round++;
      env.wait_cycles($urandom_range(3000, 200));
      if (pick == 0) begin
        read(`EKT_REG_FRAMES, value);
      end else if (pick == 1) begin
        write(`EKT_REG_ENGINE_EN, 0);
        if (round == 1) beat_with_engines_off();
        env.wait_cycles($urandom_range(1500, 300));
        write(`EKT_REG_ENGINE_EN, all_engines());
      end else begin
        int p = $urandom_range(7, 4);
        program_profile(p, random_profile(max_limit));
        commit(8'(1 << p));
      end
    end
  endtask

  // Output stalls can cover every window with the engines off, so in the
  // first one we hold the encoder output ready until an input beat is taken.
  // A short run that has already sent all its frames sends one more.
  task beat_with_engines_off();
    int count = env.sb.hits("enc_beat_engines_off");
    longint start = env.cycle;
    bit taken = 0;
    env.enc.sink.hold_ready = 1;
    while (!taken) begin
      if (enc_sent_all && env.enc.source.idle()) enc_send(make_enc_frame($urandom_range(7, 0)));
      @(posedge env.vif.clk);
      taken = (env.sb.hits("enc_beat_engines_off") != count);
      if (!taken && env.cycle - start > 20000)
        fail_case("no encoder beat taken with the engines off");
    end
    env.enc.sink.hold_ready = 0;
    $display("encoder beat taken with the engines off at cycle %0d, %0d cycles after the write",
             env.cycle, env.cycle - start);
  endtask
endclass

class tb_top_test_enc_length_errors extends tb_top_enc_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "enc_length_exact",
        "enc_length_early",
        "enc_length_late",
        "enc_length_single",
        "enc_frame_lenerr"
    };
  endfunction

  virtual task body();
    tb_top_profile   prof = new(q);
    tb_top_enc_frame frame;
    prof.code   = 1;
    prof.s_rows = 20;
    prof.s_cols = 33;
    program_profile(2, prof);
    prof.code   = 2;
    prof.s_rows = 48;
    prof.s_cols = 48;
    program_profile(3, prof);
    commit(8'h0C);
    set_enc_traffic(10, 3, 70, 0, 1);

    enc_send_next(make_enc_frame(1));
    enc_send_next(make_enc_frame(1, LEN_EARLY));
    enc_send_next(make_enc_frame(2, LEN_LATE));
    enc_send_next(make_enc_frame(3, LEN_SINGLE));
    enc_send_next(make_enc_frame(2, LEN_LATE, 1));
    frame = make_enc_frame(3);
    void'(frame.data.pop_back());
    void'(frame.user.pop_back());
    frame.length_kind = LEN_EARLY;
    enc_send_next(frame);

    // A tail longer than the coded frame
    enc_send_next(make_enc_frame(3, LEN_LATE, 700));
    while (!env.enc.idle()) @(posedge env.vif.clk);

    // Back to back, no gaps
    set_enc_traffic(0, 1, 80, 0, 1);
    enc_send(make_enc_frame(1, LEN_SINGLE));
    enc_send(make_enc_frame(2, LEN_SINGLE));
    enc_send(make_enc_frame(3, LEN_EARLY));
    enc_send(make_enc_frame(2, LEN_LATE));
    enc_send(make_enc_frame(1, LEN_LATE));
    enc_send(make_enc_frame(3, LEN_EARLY));
    enc_send(make_enc_frame(1));
    enc_send(make_enc_frame(3));
    drain();
    enc_report();
  endtask
endclass

class tb_top_test_enc_reset extends tb_top_enc_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"enc_reset_mid_frame", "enc_first_cycle_beat", "apb_first_cycle"};
  endfunction

  // An encoder frame and a register read queued during reset start in its first cycle
  task reset_with_first_cycle_traffic(int cycles, int p);
    tb_top_profile   reset_profile = new(q);
    tb_top_enc_frame frame = new(p);
    tb_top_apb_req   req;
    env.reset_start(cycles);
    frame.build(reset_profile, LEN_EXACT);
    enc_send(frame);
    req = new(0, `EKT_REG_ID, 0, 0, 1);
    env.apb.queue.push_back(req);
    env.wait_reset_done();
    while (!req.done) @(posedge env.vif.clk);
  endtask

  function bit mid_frame();
    bit output_busy = 0;
    foreach (env.enc.sb.records[i])
    if (env.enc.sb.records[i].got_data.size() != 0 && !env.enc.sb.records[i].complete)
      output_busy = 1;
    return env.enc.sb.in_record != null && output_busy;
  endfunction

  virtual task body();
    tb_top_profile prof = new(q);
    longint start;

    // Reset alone
    env.reset_start($urandom_range(10, 4));
    env.wait_reset_done();
    reset_with_first_cycle_traffic($urandom_range(8, 4), $urandom_range(7, 0));
    env.wait_drained(20000, "encoder frame after reset");

    // Reset with encoder input and output inside frames, decoder busy too
    prof.code   = 2;
    prof.s_rows = 11;
    prof.s_cols = 3;
    program_profile(5, prof);
    commit(8'h20);
    set_traffic(20, 3, 50, 0, 1);
    set_enc_traffic(5, 3, 40, 0, 1);
    send(make_frame(5, NOISE_LIGHT));
    start = env.cycle;
    while (!mid_frame() || env.cycle - start < 200) begin
      if (env.enc.source.queue.size() == 0) enc_send(make_enc_frame(5));
      @(posedge env.vif.clk);
      if (env.cycle - start > 40000)
        fail_case("encoder input and output never inside frames at once");
    end
    env.sb.hit("enc_reset_mid_frame");
    reset_with_first_cycle_traffic($urandom_range(8, 4), 5);

    // No register write since the reset: profile 5 is back to its reset values
    set_enc_traffic(10, 3, 80, 0, 1);
    for (int i = 0; i < 2; i++) enc_send_next(make_enc_frame(5));
    env.wait_drained(30 * half_cycles, "frames after reset in traffic");
    drain();
    enc_report();
  endtask
endclass

class tb_top_test_enc_commit_first_beat extends tb_top_enc_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "enc_commit_meets_first_beat",
        "enc_commit_before_first_beat",
        "enc_commit_after_first_beat",
        "enc_commit_mid_frame"
    };
  endfunction

  virtual function int default_frames();
    return 3;
  endfunction

  // As in top_commit_first_beat: with offset 0 the first beat is accepted one
  // cycle before the commit lands, with offset 1 on the same edge and with
  // offset 2 one cycle after it
  task aligned(int p, int offset);
    tb_top_profile   old_copy = env.sb.regs.active[p].clone();
    tb_top_profile   new_copy = env.sb.regs.staging[p].clone();
    tb_top_enc_frame frame = new(p);
    tb_top_apb_req   req;

    frame.build((offset == 2) ? new_copy : old_copy, LEN_EXACT);
    frame.lead_gap = offset;
    @(negedge env.vif.clk);
    req = new(1, `EKT_REG_COMMIT, 32'(1 << p), 4'hf, 1);
    env.apb.queue.push_back(req);
    enc_send(frame);
    while (!req.done) @(posedge env.vif.clk);
  endtask

  // Staging values that differ from the active copy in code and both shortenings
  task stage_other(int p);
    tb_top_profile active = env.sb.regs.active[p];
    tb_top_profile prof = random_profile(1);
    prof.code   = (active.code + $urandom_range(2, 1)) % 3;
    prof.s_rows = (active.s_rows + $urandom_range(48, 1)) % 49;
    prof.s_cols = (active.s_cols + $urandom_range(48, 1)) % 49;
    program_profile(p, prof);
  endtask

  virtual task body();
    set_enc_traffic(0, 1, 100, 0, 1);
    for (int round = 0; round < frames; round++) begin
      for (int offset = 0; offset < 3; offset++) begin
        int p = $urandom_range(7, 0);
        stage_other(p);
        env.wait_drained(20000, "before commit");
        aligned(p, offset);
        enc_send_next(make_enc_frame(p));
      end
    end

    // A commit while a frame naming the profile is still coming in
    set_enc_traffic(0, 1, 60, 0, 1);
    for (int round = 0; round < frames; round++) begin
      int p = $urandom_range(7, 0);
      longint start = env.cycle;
      stage_other(p);
      env.wait_drained(20000, "before commit");
      enc_send(make_enc_frame(p));
      while (env.enc.sb.in_record == null || env.enc.sb.in_record.in_beats < 20 + 30 * round) begin
        @(posedge env.vif.clk);
        if (env.cycle - start > 20000)
          fail_case("encoder frame for the mid-frame commit not taken");
      end
      commit(8'(1 << p));
      enc_send_next(make_enc_frame(p));
    end
    drain();
    enc_report();
  endtask
endclass

// Encoder output, mapped to full-reliability samples with a few flipped bits,
// goes through the decoder and must come back equal to the encoder input
class tb_top_test_enc_loopback extends tb_top_enc_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "loopback_code_0",
        "loopback_code_1",
        "loopback_code_2",
        "loopback_flipped",
        "enc_max_shortening",
        "enc_profile_switch"
    };
  endfunction

  virtual function int default_frames();
    return 6;
  endfunction

  // Flipped positions are in distinct rows and columns, so every row pass corrects them
  function tb_top_frame decoder_frame(tb_top_enc_record rec, int flips);
    tb_top_frame frame = new(q, rec.profile_idx);
    int rmax = (1 << (q - 1)) - 1;
    int width = 128 - rec.s_cols;
    int flip_at[int];
    int used_rows[int];
    int used_cols[int];

    frame.code = rec.code;
    frame.s_rows = rec.s_rows;
    frame.s_cols = rec.s_cols;
    frame.noise = NOISE_CLEAN;
    frame.hard_errors = flips;
    frame.length_kind = LEN_EXACT;
    frame.samples = (128 - rec.s_rows) * width;
    frame.expected_beats = ekt_stream_widths::in_beats(frame.samples);

    while (flip_at.size() < flips) begin
      int row = $urandom_range(127 - rec.s_rows, 0);
      int col = $urandom_range(width - 1, 0);
      if (!used_rows.exists(row) && !used_cols.exists(col)) begin
        used_rows[row] = 1;
        used_cols[col] = 1;
        flip_at[row*width+col] = 1;
      end
    end

    // A coded beat is as wide as a decoder input beat, so coded bit n of
    // beat b is sample n of decoder beat b
    for (int b = 0; b < frame.expected_beats; b++) begin
      logic [tb_top_frame::MAX_DATA_W-1:0] word = '0;
      for (int n = 0; n < ekt_stream_widths::in_samples; n++) begin
        int index = b * ekt_stream_widths::in_samples + n;
        int value = $urandom_range((1 << q) - 1, 0);
        if (index < frame.samples) begin
          bit coded = rec.got_data[b][n];
          if (flip_at.exists(index)) coded = !coded;
          value = (int'(coded) << (q - 1)) | rmax;
        end
        frame.put_sample(word, n, value);
      end
      frame.data.push_back(word);
      frame.user.push_back((b == 0) ? 3'(rec.profile_idx) : 3'($urandom_range(7, 0)));
    end
    return frame;
  endfunction

  virtual task body();
    tb_top_enc_frame sent[$];
    int flips[$];
    int first = env.enc.sb.history.size();

    // +enc_unshortened adds profiles 4 to 6, one unshortened profile of each
    // code, and frames take the six profiles in turn
    int profiles = $test$plusargs("enc_unshortened") ? 6 : 3;

    for (int p = 1; p <= profiles; p++) begin
      tb_top_profile prof = new(q);
      prof.code   = (p - 1) % 3;
      prof.s_rows = (p <= 3) ? 48 : 0;
      prof.s_cols = (p <= 3) ? 48 : 0;
      program_profile(p, prof);
    end
    commit(8'((1 << (profiles + 1)) - 2));
    set_traffic(10, 3, 80, 0, 1);
    set_enc_traffic(10, 3, 80, 0, 1);
    env.enc.sb.capture_decoder = 1;

    for (int i = 0; i < frames; i++) begin
      tb_top_enc_frame frame = make_enc_frame(1 + i % profiles);
      sent.push_back(frame);
      enc_send(frame);
    end

    for (int i = 0; i < frames; i++) begin
      int count = (i % 4 == 0) ? 0 : 1 + i % 3;
      wait_enc_delivered(i + 1, 20000);
      flips.push_back(count);
      send(decoder_frame(env.enc.sb.history[first+i], count));
    end
    env.wait_drained(longint'(frames + 2) * 16 * half_cycles, "loopback frames");

    if (env.enc.sb.dec_frames.size() != frames)
      fail_case($sformatf(
                "%0d decoded frames captured for %0d sent", env.enc.sb.dec_frames.size(), frames));
    foreach (sent[i]) begin
      tb_top_dec_capture got = env.enc.sb.dec_frames[i];
      int bits = sent[i].info_bits;
      if (got.user[`EKT_ST_FAIL_BIT] || got.user[`EKT_ST_LENERR_BIT])
        fail_case($sformatf(
                  "loopback frame %0d (%s, %0d flips): status 0x%08h",
                  i,
                  sent[i].image(),
                  flips[i],
                  got.user
                  ));
      if (got.data.size() != ekt_stream_widths::out_beats(bits)) begin
        fail_case($sformatf(
                  "loopback frame %0d: %0d beats decoded for %0d information bits",
                  i,
                  got.data.size(),
                  bits
                  ));
        continue;
      end
      for (int n = 0; n < bits; n++) begin
        bit decoded = got.data[n/ekt_stream_widths::out_w][n%ekt_stream_widths::out_w];
        if (decoded !== sent[i].info_bit(n)) begin
          fail_case($sformatf(
                    "loopback frame %0d (%s, %0d flips): information bit %0d is %0d, sent %0d",
                    i,
                    sent[i].image(),
                    flips[i],
                    n,
                    decoded,
                    sent[i].info_bit(
                        n
                    )
                    ));
          break;
        end
      end
      env.sb.hit($sformatf("loopback_code_%0d", sent[i].code));
      if (flips[i] != 0) env.sb.hit("loopback_flipped");
    end
    drain();
    enc_report();
  endtask
endclass

// Back-to-back frames with the input always offered and the output always ready
class tb_top_test_enc_throughput extends tb_top_enc_test;
  localparam integer INTERVAL_LIMIT = 516;
  localparam integer BUBBLE_LIMIT = 4;

  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "enc_no_shortening",
        "enc_max_shortening",
        "enc_code_0",
        "enc_code_1",
        "enc_code_2"
    };
  endfunction

  virtual function int default_frames();
    return 24;
  endfunction

  // Checks the frames of history[first] onwards; returns the worst interval
  function longint check_run(int first, string what, output real mean);
    longint worst = 0;
    longint sum = 0;
    int count = 0;
    for (int i = first; i < env.enc.sb.history.size(); i++) begin
      tb_top_enc_record rec = env.enc.sb.history[i];
      if (rec.last_cycle - rec.first_cycle + 1 != rec.got_data.size())
        fail_case($sformatf(
                  "%s: %0d idle output cycles inside %s",
                  what,
                  rec.last_cycle - rec.first_cycle + 1 - rec.got_data.size(),
                  rec.image()
                  ));
      if (i > first) begin
        tb_top_enc_record prev = env.enc.sb.history[i-1];
        longint interval = rec.last_cycle - prev.last_cycle;
        if (rec.first_cycle - prev.last_cycle - 1 > BUBBLE_LIMIT)
          fail_case($sformatf(
                    "%s: %0d idle cycles before %s",
                    what,
                    rec.first_cycle - prev.last_cycle - 1,
                    rec.image()
                    ));
        sum += interval;
        count++;
        if (interval > worst) worst = interval;
      end
    end
    mean = (count != 0) ? real'(sum) / real'(count) : 0.0;
    return worst;
  endfunction

  virtual task body();
    int first;
    longint worst;
    real mean;

    for (int p = 1; p <= 3; p++) begin
      tb_top_profile prof = new(q);
      prof.code = p - 1;
      program_profile(p, prof);
    end
    for (int p = 4; p <= 7; p++) begin
      tb_top_profile prof = random_profile(1);
      if (p == 4) begin
        prof.s_rows = 48;
        prof.s_cols = 48;
      end
      program_profile(p, prof);
    end
    commit(8'hFE);
    set_enc_traffic(0, 1, 100, 0, 1);

    // Largest frames
    first = env.enc.sb.history.size();
    for (int i = 0; i < frames; i++) enc_send(make_enc_frame(1 + i % 3));
    wait_enc_delivered(first + frames, longint'(frames) * 1000 + 5000);
    worst = check_run(first, "largest frames", mean);
    $display(
        "encoder frame interval, %0d largest frames: mean %0.1f cycles, worst %0d cycles (limit %0d)",
        frames, mean, worst, INTERVAL_LIMIT);
    if (worst > INTERVAL_LIMIT)
      fail_case($sformatf("encoder frame interval %0d cycles, above %0d", worst, INTERVAL_LIMIT));

    // Shortened frames of every size keep the same bubble rule
    first = env.enc.sb.history.size();
    for (int i = 0; i < frames; i++) enc_send(make_enc_frame($urandom_range(7, 4)));
    wait_enc_delivered(first + frames, longint'(frames) * 1000 + 5000);
    worst = check_run(first, "shortened frames", mean);
    $display("encoder frame interval, %0d shortened frames: mean %0.1f cycles, worst %0d cycles",
             frames, mean, worst);
    drain();
    enc_report();
  endtask
endclass

// Cube frames beside square ones through the encoder, with gaps, output
// stalls and length errors, every beat against the model
class tb_top_test_enc_cube extends tb_top_enc_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "enc_code_3",
        "enc_code_0",
        "enc_cube_max_shortening",
        "enc_no_shortening",
        "enc_profile_switch",
        "enc_length_early",
        "enc_length_late",
        "enc_frame_lenerr",
        "enc_output_stall_100"
    };
  endfunction

  virtual function int default_frames();
    return 24;
  endfunction

  virtual task body();
    // Profiles 1 to 4 are cubes (s_y and s_x 0/0, 12/12, 0/1 and 12/1),
    // 5 to 7 square
    int cube_srow[4] = '{0, 12, 0, 12};
    int cube_scol[4] = '{0, 12, 1, 1};
    for (int p = 1; p <= 7; p++) begin
      tb_top_profile prof = random_profile(1);
      if (p <= 4) begin
        prof.make_cube(2);
        prof.s_rows = cube_srow[p-1];
        prof.s_cols = cube_scol[p-1];
      end else begin
        prof.code = p - 5;
      end
      program_profile(p, prof);
    end
    commit(8'hFE);

    for (int i = 0; i < frames; i++) begin
      int p = (i % 3 == 2) ? $urandom_range(7, 5) : 1 + i % 4;
      tb_top_length_e length = (i % 8 == 3) ? LEN_EARLY : (i % 8 == 6) ? LEN_LATE : LEN_EXACT;
      if (i % 6 == 0) set_enc_traffic($urandom_range(30, 0), $urandom_range(8, 1), $urandom_range(100, 30), 5, 400);
      while (!env.enc.source.idle()) @(posedge env.vif.clk);
      enc_send(make_enc_frame(p, length));
    end
    while (!env.enc.source.idle()) @(posedge env.vif.clk);
    set_enc_traffic(0, 1, 100, 0, 1);
    wait_enc_delivered(frames, longint'(frames) * 5000 + 20000);
    drain();
    enc_report();
  endtask
endclass

// Cube frames from the encoder, mapped to full-reliability samples with a
// few flipped bits at distinct x, y and z, go through the decoder and must
// come back equal to the encoder input
class tb_top_test_enc_cube_loopback extends tb_top_enc_test;
  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"loopback_code_3", "loopback_flipped", "enc_cube_max_shortening", "enc_no_shortening"};
  endfunction

  virtual function int default_frames();
    return 6;
  endfunction

  function tb_top_frame decoder_frame(tb_top_enc_record rec, int flips);
    tb_top_frame frame = new(q, rec.profile_idx);
    int rmax = (1 << (q - 1)) - 1;
    int width = 32 - rec.s_cols;
    int rows = 32 - rec.s_rows;
    int flip_at[int];
    int used_x[int];
    int used_y[int];
    int used_z[int];

    frame.code = rec.code;
    frame.s_rows = rec.s_rows;
    frame.s_cols = rec.s_cols;
    frame.noise = NOISE_CLEAN;
    frame.hard_errors = flips;
    frame.length_kind = LEN_EXACT;
    frame.samples = rows * width * 16;
    frame.expected_beats = ekt_stream_widths::in_beats(frame.samples);

    while (flip_at.size() < flips) begin
      int x = $urandom_range(width - 1, 0);
      int y = $urandom_range(rows - 1, 0);
      int z = $urandom_range(15, 0);
      if (!used_x.exists(x) && !used_y.exists(y) && !used_z.exists(z)) begin
        used_x[x] = 1;
        used_y[y] = 1;
        used_z[z] = 1;
        flip_at[(z*rows+y)*width+x] = 1;
      end
    end

    // A coded beat is as wide as a decoder input beat, so coded bit n of
    // beat b is sample n of decoder beat b
    for (int b = 0; b < frame.expected_beats; b++) begin
      logic [tb_top_frame::MAX_DATA_W-1:0] word = '0;
      for (int n = 0; n < ekt_stream_widths::in_samples; n++) begin
        int index = b * ekt_stream_widths::in_samples + n;
        int value = $urandom_range((1 << q) - 1, 0);
        if (index < frame.samples) begin
          bit coded = rec.got_data[b][n];
          if (flip_at.exists(index)) coded = !coded;
          value = (int'(coded) << (q - 1)) | rmax;
        end
        frame.put_sample(word, n, value);
      end
      frame.data.push_back(word);
      frame.user.push_back((b == 0) ? 3'(rec.profile_idx) : 3'($urandom_range(7, 0)));
    end
    return frame;
  endfunction

  virtual task body();
    tb_top_enc_frame sent[$];
    int flips[$];
    int first = env.enc.sb.history.size();
    int cube_srow[3] = '{0, 12, 5};
    int cube_scol[3] = '{0, 12, 1};

    for (int p = 1; p <= 3; p++) begin
      tb_top_profile prof = new(q);
      prof.make_cube(2);
      prof.limit  = 2;
      prof.s_rows = cube_srow[p-1];
      prof.s_cols = cube_scol[p-1];
      program_profile(p, prof);
    end
    commit(8'h0E);
    set_traffic(10, 3, 80, 0, 1);
    set_enc_traffic(10, 3, 80, 0, 1);
    env.enc.sb.capture_decoder = 1;

    for (int i = 0; i < frames; i++) begin
      tb_top_enc_frame frame = make_enc_frame(1 + i % 3);
      sent.push_back(frame);
      enc_send(frame);
    end

    for (int i = 0; i < frames; i++) begin
      int count = (i % 3 == 0) ? 0 : 1 + i % 3;
      wait_enc_delivered(i + 1, 20000);
      flips.push_back(count);
      send(decoder_frame(env.enc.sb.history[first+i], count));
    end
    env.wait_drained(longint'(frames + 2) * 6 * 4096 * 64 / (mpar * mpar) + 50000, "cube loopback frames");

    if (env.enc.sb.dec_frames.size() != frames)
      fail_case($sformatf(
                "%0d decoded frames captured for %0d sent", env.enc.sb.dec_frames.size(), frames));
    foreach (sent[i]) begin
      tb_top_dec_capture got;
      int bits = sent[i].info_bits;
      if (i >= env.enc.sb.dec_frames.size()) break;
      got = env.enc.sb.dec_frames[i];
      if (got.user[`EKT_ST_FAIL_BIT] || got.user[`EKT_ST_LENERR_BIT])
        fail_case($sformatf(
                  "cube loopback frame %0d (%s, %0d flips): status 0x%08h", i, sent[i].image(), flips[i], got.user));
      if (got.data.size() != ekt_stream_widths::out_beats(bits)) begin
        fail_case($sformatf(
                  "cube loopback frame %0d: %0d beats decoded for %0d information bits", i, got.data.size(), bits));
        continue;
      end
      for (int n = 0; n < bits; n++) begin
        bit decoded = got.data[n/ekt_stream_widths::out_w][n%ekt_stream_widths::out_w];
        if (decoded !== sent[i].info_bit(n)) begin
          fail_case($sformatf(
                    "cube loopback frame %0d (%s, %0d flips): information bit %0d is %0d, sent %0d",
                    i, sent[i].image(), flips[i], n, decoded, sent[i].info_bit(n)));
          break;
        end
      end
      env.sb.hit($sformatf("loopback_code_%0d", sent[i].code));
      if (flips[i] != 0) env.sb.hit("loopback_flipped");
    end
    drain();
    enc_report();
  endtask
endclass

function automatic tb_top_test tb_top_select_enc_test(tb_top_env env, string name);
  tb_top_test_enc_random enc_random;
  tb_top_test_enc_length_errors enc_length_errors;
  tb_top_test_enc_reset enc_reset;
  tb_top_test_enc_commit_first_beat enc_commit_first_beat;
  tb_top_test_enc_loopback enc_loopback;
  tb_top_test_enc_throughput enc_throughput;
  tb_top_test_enc_cube enc_cube;
  tb_top_test_enc_cube_loopback enc_cube_loopback;
  string base = name;

  // Variants such as top_enc_loopback_m8 share their base test
  if (base.len() > 3 && base[base.len()-3] == "_" && base[base.len()-2] == "m" &&
      base[base.len()-1] >= "0" && base[base.len()-1] <= "9")
    base = base.substr(0, base.len() - 4);

  case (base)
    "top_enc_random": begin
      enc_random = new(env, name);
      return enc_random;
    end
    "top_enc_length_errors": begin
      enc_length_errors = new(env, name);
      return enc_length_errors;
    end
    "top_enc_reset": begin
      enc_reset = new(env, name);
      return enc_reset;
    end
    "top_enc_commit_first_beat": begin
      enc_commit_first_beat = new(env, name);
      return enc_commit_first_beat;
    end
    "top_enc_loopback": begin
      enc_loopback = new(env, name);
      return enc_loopback;
    end
    "top_enc_throughput": begin
      enc_throughput = new(env, name);
      return enc_throughput;
    end
    "top_enc_cube": begin
      enc_cube = new(env, name);
      return enc_cube;
    end
    "top_enc_cube_loopback": begin
      enc_cube_loopback = new(env, name);
      return enc_cube_loopback;
    end
    default: return null;
  endcase
endfunction
