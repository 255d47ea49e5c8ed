// Encoder output rate with square and cube frames mixed

// Back-to-back frames of every code with the input always offered and the
// output always ready, then a stalled output to see how many frames the
// encoder takes in
class tb_top_test_enc_mixed_rate extends tb_top_enc_test;
  localparam integer BUBBLE_LIMIT = 4;
  localparam integer ROUND_FRAMES = 24;
  localparam integer STALL_FRAMES = 12;
  localparam integer INPUT_QUIET = 3000;

  // Port view of the encoder
  longint first_beat_cycle[$];
  longint last_input_cycle;
  bit in_frame;
  int in_flight;
  int max_in_flight;
  longint throttled;

  // Figures by pair kind, the older frame's kind first
  string pair_name[4] = '{
      "square_after_square",
      "cube_after_square",
      "square_after_cube",
      "cube_after_cube"
  };
  int pair_count[4];
  longint pair_gap_worst[4];
  longint pair_gap_sum[4];
  longint latency_min[2];
  longint latency_max[2];
  int frames_checked;

  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "enc_code_0",
        "enc_code_1",
        "enc_code_2",
        "enc_code_3",
        "enc_no_shortening",
        "enc_max_shortening",
        "enc_cube_max_shortening",
        "enc_profile_switch",
        "enc_input_throttled",
        "enc_frame_lenerr",
        "enc_rate_square_after_square",
        "enc_rate_cube_after_square",
        "enc_rate_square_after_cube",
        "enc_rate_cube_after_cube"
    };
    for (int kind = 0; kind < 2; kind++) begin
      latency_min[kind] = -1;
      latency_max[kind] = -1;
    end
  endfunction

  // Frames of the random rounds
  virtual function int default_frames();
    return 3 * ROUND_FRAMES;
  endfunction

  function tb_top_profile square_profile(int code, int s_rows, int s_cols);
    tb_top_profile prof = new(q);
    prof.code   = code;
    prof.s_rows = s_rows;
    prof.s_cols = s_cols;
    return prof;
  endfunction

  function tb_top_profile cube_profile(int s_y, int s_x);
    tb_top_profile prof = new(q);
    prof.code   = 3;
    prof.s_rows = s_y;
    prof.s_cols = s_x;
    return prof;
  endfunction

  function int random_shortening(int largest);
    case ($urandom_range(
        2, 0
    ))
      0: return 0;
      1: return largest;
      default: return $urandom_range(largest, 0);
    endcase
  endfunction

  // Sampled at the falling edge with the scoreboards, so cycle numbers match
  // the scoreboard's records
  task watch();
    forever begin
      @(negedge env.vif.clk);
      if (!env.vif.rst_n) continue;

      if (env.vif.s_enc_axis_tvalid && !env.vif.s_enc_axis_tready) throttled++;
      if (env.vif.s_enc_axis_tvalid && env.vif.s_enc_axis_tready) begin
        if (!in_frame) begin
          first_beat_cycle.push_back(env.cycle);
          in_flight++;
        end
        in_frame = !env.vif.s_enc_axis_tlast;
        last_input_cycle = env.cycle;
      end
      if (env.vif.m_enc_axis_tvalid && env.vif.m_enc_axis_tready && env.vif.m_enc_axis_tlast)
        in_flight--;
      if (in_flight > max_in_flight) max_in_flight = in_flight;
    end
  endtask

  // The rate rules of the interface chapter for the frames of history[first]
  // onwards, which were sent back to back
  function void check_run(int first, string what);
    for (int i = first; i < env.enc.sb.history.size(); i++) begin
      tb_top_enc_record rec = env.enc.sb.history[i];
      longint beats = rec.got_data.size();
      int kind = (rec.code == 3) ? 1 : 0;

      if (rec.last_cycle - rec.first_cycle + 1 != beats)
        fail_case($sformatf(
                  "%s: %0d idle output cycles inside %s",
                  what,
                  rec.last_cycle - rec.first_cycle + 1 - beats,
                  rec.image()
                  ));
      frames_checked++;

      if (i > first) begin
        tb_top_enc_record prev = env.enc.sb.history[i-1];
        longint gap = rec.first_cycle - prev.last_cycle - 1;
        int pair = 2 * ((prev.code == 3) ? 1 : 0) + kind;
        if (gap > BUBBLE_LIMIT)
          fail_case(
              $sformatf(
              "%s: %0d idle output cycles between %s and %s", what, gap, prev.image(), rec.image()
              ));
        pair_count[pair]++;
        pair_gap_sum[pair] += gap;
        if (gap > pair_gap_worst[pair]) pair_gap_worst[pair] = gap;
        env.sb.hit({"enc_rate_", pair_name[pair]});
      end
    end
  endfunction

  task send_run(int order[$], string what, int short_pct = 0);
    int first = env.enc.sb.history.size();
    longint throttled_before = throttled;
    longint start = env.cycle;
    foreach (order[i]) begin
      tb_top_length_e length = LEN_EXACT;
      if ($urandom_range(99, 0) < short_pct) length = $urandom_range(1, 0) ? LEN_SINGLE : LEN_EARLY;
      enc_send(make_enc_frame(order[i], length));
    end
    wait_enc_delivered(first + order.size(), longint'(order.size()) * 1000 + 5000);
    check_run(first, what);
    $display("%s: %0d frames in %0d cycles, %0d cycles with an input beat not taken", what,
             order.size(), env.cycle - start, throttled - throttled_before);
  endtask

  // One frame into an idle encoder
  task lone_frame(int p);
    int first = env.enc.sb.history.size();
    tb_top_enc_record rec;
    longint latency;
    int kind;
    enc_send(make_enc_frame(p));
    wait_enc_delivered(first + 1, 5000);
    check_run(first, "lone frame");
    rec = env.enc.sb.history[first];
    latency = rec.first_cycle - first_beat_cycle[rec.number];
    kind = (rec.code == 3) ? 1 : 0;
    if (latency_min[kind] < 0 || latency < latency_min[kind]) latency_min[kind] = latency;
    if (latency > latency_max[kind]) latency_max[kind] = latency;
    $display("lone frame, %s: first output beat %0d cycles after the first input beat",
             rec.image(), latency);
  endtask

  // Extremes of both codes, every ordered pair of the eight profiles once:
  // the Lyndon words of length 1 and 2 in order give a de Bruijn sequence
  task extremes_round();
    int order[$];
    bit seen [8] [8];
    program_profile(0, square_profile(0, 0, 0));
    program_profile(1, square_profile(1, 48, 48));
    program_profile(2, square_profile(2, 0, 0));
    program_profile(3, square_profile(2, 48, 0));
    program_profile(4, cube_profile(0, 0));
    program_profile(5, cube_profile(12, 12));
    program_profile(6, cube_profile(0, 1));
    program_profile(7, cube_profile(12, 0));
    commit(8'hFF);
    for (int p = 0; p < 8; p++) lone_frame(p);

    for (int a = 0; a < 8; a++) begin
      order.push_back(a);
      for (int b = a + 1; b < 8; b++) begin
        order.push_back(a);
        order.push_back(b);
      end
    end
    order.push_back(0);
    for (int i = 1; i < order.size(); i++) seen[order[i-1]][order[i]] = 1;
    foreach (seen[a, b])
      if (!seen[a][b]) fail_case($sformatf("profile pair %0d, %0d not sent", a, b));
    send_run(order, "extremes, every profile pair");

    // Early TLASTs shorten the input only, so the same rules hold
    order.delete();
    for (int i = 0; i < ROUND_FRAMES; i++) order.push_back($urandom_range(7, 0));
    send_run(order, "extremes, half of them cut short", 50);
  endtask

  // Four square and four cube profiles of random code and shortening
  task random_round(int round, int count);
    int order[$];
    for (int p = 0; p < 8; p++) begin
      if (p < 4)
        program_profile(p, square_profile(
                        $urandom_range(2, 0), random_shortening(48), random_shortening(48)));
      else program_profile(p, cube_profile(random_shortening(12), random_shortening(12)));
    end
    commit(8'hFF);
    for (int i = 0; i < count; i++) order.push_back($urandom_range(7, 0));
    send_run(order, $sformatf("random round %0d", round));
  endtask

  // The output is held low until the input has taken nothing for a while,
  // and the frames taken by then are reported
  task stalled_output(tb_top_length_e length, string what);
    int first = env.enc.sb.history.size();
    int taken_before = first_beat_cycle.size();
    int taken;
    longint start = env.cycle;
    env.enc.sink.ready_pct = 0;
    last_input_cycle = env.cycle;
    for (int i = 0; i < STALL_FRAMES; i++) enc_send(make_enc_frame(1 + i % 2, length));
    do begin
      @(posedge env.vif.clk);
    end while (env.cycle - last_input_cycle < INPUT_QUIET);
    taken = first_beat_cycle.size() - taken_before;
    $display("stalled output, %s: %0d of %0d frames taken, the last input beat %0d cycles in",
             what, taken, STALL_FRAMES, last_input_cycle - start);
    if (taken == 0) fail_case($sformatf("stalled output, %s: no frame taken", what));
    env.enc.sink.ready_pct = 100;
    wait_enc_delivered(first + STALL_FRAMES, longint'(STALL_FRAMES) * 1000 + 5000);
  endtask

  virtual task body();
    fork
      watch();
    join_none
    set_enc_traffic(0, 1, 100, 0, 1);

    extremes_round();
    for (int round = 0; round * ROUND_FRAMES < frames; round++) begin
      int count = frames - round * ROUND_FRAMES;
      random_round(round, (count < ROUND_FRAMES) ? count : ROUND_FRAMES);
    end

    $display("encoder output at full rate, %0d frames (limit %0d idle cycles between frames):",
             frames_checked, BUBBLE_LIMIT);
    for (int pair = 0; pair < 4; pair++)
      $display(
          "  %-20s %4d pairs, idle cycles between them mean %0.2f, worst %0d",
          pair_name[pair],
          pair_count[pair],
          (pair_count[pair] != 0) ? real'(pair_gap_sum[pair]) / real'(pair_count[pair]) : 0.0,
          pair_gap_worst[pair]
      );
    $display(
        "  lone frames, first input beat to first output beat: square %0d to %0d, cube %0d to %0d cycles",
        latency_min[0], latency_max[0], latency_min[1], latency_max[1]);
    $display("  most frames in flight at full rate: %0d", max_in_flight);

    program_profile(1, square_profile(0, 48, 48));
    program_profile(2, cube_profile(12, 12));
    commit(8'h06);
    stalled_output(LEN_EXACT, "smallest frames");
    stalled_output(LEN_SINGLE, "single-beat frames");
    $display("most frames in flight: %0d", max_in_flight);
    drain();
    enc_report();
  endtask
endclass

function automatic tb_top_test tb_top_select_enc_rate_test(tb_top_env env, string name);
  tb_top_test_enc_mixed_rate mixed_rate;

  case (name)
    "top_enc_mixed_rate": begin
      mixed_rate = new(env, name);
      return mixed_rate;
    end
    default: return null;
  endcase
endfunction
