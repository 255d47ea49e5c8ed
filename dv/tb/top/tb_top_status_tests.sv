// Top-level test of the STATUS register and the engine choice

// Each round sends frames one at a time to idle engines under random masks and
// reads STATUS until the scoreboard has placed each frame on its engine, so
// that the scoreboard can check the engine choice, the engine bits and the
// fall of bits 8 and 9 while frames decode. Random traffic with STATUS read
// all the time follows.
class tb_top_test_status extends tb_top_test;
  int long_limit;

  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "status_ports_idle_decoding",
        "status_input_frame_only",
        "status_output_frame_only",
        "engine_status_matched"
    };
    if (neng > 1) begin
      required.push_back("engine_choice_checked");
      required.push_back("engine_choice_round_robin");
    end
  endfunction

  // Rounds of placed frames
  virtual function int default_frames();
    return 6;
  endfunction

  task status_reads(int count, int spacing);
    bit [31:0] value;
    repeat (count) begin
      read_raw(`EKT_REG_STATUS, value);
      env.wait_cycles($urandom_range(spacing, 1));
    end
  endtask

  // Reads STATUS until the scoreboard knows the engine of frame `number`
  task wait_placed(int number, output int engine);
    bit [31:0] value;
    longint start = env.cycle;
    engine = env.sb.engine_of(number);
    while (engine < 0) begin
      read_raw(`EKT_REG_STATUS, value);
      engine = env.sb.engine_of(number);
      if (env.cycle - start > 20 * half_cycles)
        fail_case($sformatf("frame %0d never placed on an idle engine, STATUS 0x%08h (%s)", number,
                            value, env.sb.flight_image()));
      if (engine < 0) env.wait_cycles($urandom_range(6, 1));
    end
  endtask

  // A random mask with at least one engine that holds no frame of the round
  task random_mask(int busy);
    int idle = all_engines() & ~busy;
    int mask = $urandom_range(all_engines(), 1);
    int pick;
    if ((mask & idle) == 0) begin
      do pick = $urandom_range(neng - 1, 0); while (!idle[pick]);
      mask |= 1 << pick;
    end
    write(`EKT_REG_ENGINE_EN, mask);
    env.wait_cycles(4);
  endtask

  task placed_round();
    int busy = 0;
    int count = $urandom_range(neng, 1);
    int engine;

    env.wait_drained(60 * half_cycles, "status round");
    env.wait_cycles($urandom_range(20, 4));
    set_traffic(0, 1, 100, 0, 1);
    for (int k = 0; k < count; k++) begin
      int number = env.sb.accepted;
      longint start = env.cycle;
      if (neng > 1 && ($urandom_range(1, 0) || (env.sb.regs.engine_en & ~busy) == 0))
        random_mask(busy);
      send(make_frame(1, NOISE_LIGHT, 0, ($urandom_range(4, 0) == 0) ? LEN_EARLY : LEN_EXACT));
      while (env.sb.accepted <= number) begin
        status_reads(1, 8);
        if (env.cycle - start > 20 * half_cycles) fail_case("frame not taken in");
      end
      wait_placed(number, engine);
      $display("frame %0d placed on engine %0d at cycle %0d, ENGINE_EN 0x%0h", number, engine,
               env.cycle, env.sb.regs.engine_en);
      busy |= 1 << engine;
      status_reads(3, 4);
    end
    write(`EKT_REG_ENGINE_EN, all_engines());

    // Frames leave under backpressure while STATUS is read
    set_traffic(0, 1, 50, 20, 300);
    while (!env.sb.quiet()) status_reads(1, 30);
  endtask

  // Frames one at a time to an idle block with every engine enabled, until a
  // choice among tied engines falls above the lowest. The random rounds reach
  // that case only by chance, and at most NENG + 1 frames reach it here.
  task round_robin_round();
    int engine;
    write(`EKT_REG_ENGINE_EN, all_engines());
    for (int k = 0; k <= neng && env.sb.hits("engine_choice_round_robin") == 0; k++) begin
      int number;
      env.wait_drained(60 * half_cycles, "round robin round");
      set_traffic(0, 1, 100, 0, 1);
      number = env.sb.accepted;
      send(make_frame(1, NOISE_LIGHT, 0, LEN_EXACT));
      wait_placed(number, engine);
    end
  endtask

  // Random frames, gaps, pauses, masks and stalls, with STATUS read all the time
  task traffic(int count);
    bit sent = 0;
    set_traffic(30, 40, 60, 10, 800);
    fork
      begin
        for (int i = 0; i < count; i++) begin
          int p = $urandom_range(3, 1);
          tb_top_frame frame;
          frame = make_frame(p, random_noise(), $urandom_range(3, 0), random_length(15));
          if ($urandom_range(3, 0) == 0) begin
            frame.pause_beat = $urandom_range(frame.beats() - 1, 0);
            frame.pause_cycles = $urandom_range(300, 20);
          end
          send_next(frame);
          if (neng > 1 && $urandom_range(4, 0) == 0) begin
            env.wait_source_idle();
            write(`EKT_REG_ENGINE_EN, $urandom_range(all_engines(), 1));
          end
        end
        env.wait_source_idle();
        sent = 1;
      end
      while (!sent || !env.sb.quiet()) status_reads(1, 40);
    join
    write(`EKT_REG_ENGINE_EN, all_engines());
  endtask

  virtual task body();
    tb_top_profile prof = new(q);

    // Small frames that decode for a long time, so that engines stay busy
    long_limit = (half_cycles > 2000) ? 2 : 4;
    prof.limit = long_limit;
    prof.early_term = 0;
    prof.s_rows = 48;
    prof.s_cols = 48;
    program_profile(1, prof);
    prof.limit = 1;
    prof.early_term = 1;
    prof.code = 2;
    program_profile(2, prof);
    program_profile(3, random_profile(max_limit));
    commit(8'h0E);

    for (int round = 0; round < frames; round++) placed_round();
    if (neng > 1) round_robin_round();
    traffic(3 * neng + 3);
    for (int round = 0; round < 2; round++) placed_round();
  endtask
endclass

function automatic tb_top_test tb_top_select_status_test(tb_top_env env, string name);
  tb_top_test_status status;
  if (name == "top_status" || name.substr(0, 10) == "top_status_") begin
    status = new(env, name);
    return status;
  end
  return null;
endfunction
