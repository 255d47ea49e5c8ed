// Top-level test of each frame's exit time against the design chapter's exit bound

// One frame as the ports see it pass, from its TLAST beat in to its TLAST beat out
class tb_top_exit_record;
  int number;
  string phase;
  int profile_idx;
  tb_top_profile prof;
  int beats_out;
  longint in_last = -1;
  longint out_first = -1;
  longint out_last = -1;
  int ahead;
  int limit_ahead;
  int half;
  longint bound;

  function longint exit_cycles();
    return out_last - in_last;
  endfunction

  function longint margin();
    return bound - exit_cycles();
  endfunction

  function string image();
    return $sformatf("frame %0d (%s, profile %0d: %s, %0d beats out, HALF %0d, %0d older, L' %0d)",
                     number, phase, profile_idx, prof.image(), beats_out, half, ahead, limit_ahead);
  endfunction
endclass

class tb_top_test_exit_bound extends tb_top_test;
  tb_top_exit_record records[$];
  int in_count;
  int out_count;
  int out_beat;
  int over;
  longint held_cycles;
  int deck[$];

  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{"max_shortening", "profile_switch", "half_2", "half_16", "frame_converged"};
    env.max_cycles = longint'(frames + 8) * 32 * half_cycles + 200000;
    void'($value$plusargs("max_cycles=%d", env.max_cycles));
  endfunction

  // Long enough for every slot to hold a frame at eight iterations
  task wait_empty(string what);
    env.wait_drained(longint'(3 * neng + 5) * 32 * half_cycles, what);
  endtask

  virtual function int default_frames();
    return 36;
  endfunction

  function longint tiles();
    return 128 / mpar;
  endfunction

  // Ingress part I, from the TLAST beat in to the slot READY
  function longint ingress_part();
    return (mpar == 8) ? tiles() + 12 : 2 * tiles() + 7;
  endfunction

  // Half-iteration period P = W + (T - 1) B + D + 3, with D from the design
  // chapter's table
  function longint period();
    longint band = (tiles() > 16) ? tiles() : 16;
    longint write_back = (mpar == 2) ? 235 : (mpar == 4) ? 139 : 91;
    return (tiles() + 1) * band - 1 + (tiles() - 1) * band + write_back + 3;
  endfunction

  // Drain part G = max(T^2 + 10, T + 489), from the take by egress to the TLAST beat out
  function longint drain_part();
    longint reads = tiles() * tiles() + 10;
    longint extraction = tiles() + 489;
    return (reads > extraction) ? reads : extraction;
  endfunction

  // I + 2LP + 3 + G for a frame that finds a context free and no older frame
  // in flight. With N older frames not yet sent at its TLAST beat, L is the
  // largest limit among them and the frame, and N (G + 1) is added. The ports
  // do not show whether both contexts of its engine were busy, so the context
  // wait 2L'P + 2 is added whenever two or more older frames are in flight,
  // with L' the largest of their limits.
  function longint stated_bound(tb_top_exit_record rec);
    longint limit = (rec.limit_ahead > rec.prof.limit) ? rec.limit_ahead : rec.prof.limit;
    longint bound = ingress_part() + 2 * limit * period() + 3 + drain_part();
    bound += rec.ahead * (drain_part() + 1);
    if (rec.ahead >= 2) bound += 2 * rec.limit_ahead * period() + 2;
    return bound;
  endfunction

  // Port monitor, on the scoreboard's cycle scheme. An older frame whose
  // TLAST beat leaves in the cycle that a TLAST beat comes in counts as sent,
  // which gives the smaller bound.
  task watch();
    forever begin
      @(negedge env.vif.clk);
      if (env.vif.rst_n !== 1'b1) continue;
      if (env.vif.m_axis_tvalid && !env.vif.m_axis_tready) held_cycles++;
      if (env.vif.m_axis_tvalid && env.vif.m_axis_tready) output_beat();
      if (env.vif.s_axis_tvalid && env.vif.s_axis_tready && env.vif.s_axis_tlast) input_last();
    end
  endtask

  function void input_last();
    tb_top_exit_record rec;
    if (in_count >= records.size()) fail_case("TLAST beat of a frame this test did not send");
    rec = records[in_count];
    rec.in_last = env.cycle;
    rec.ahead = in_count - out_count;
    for (int n = out_count; n < in_count; n++)
      if (records[n].prof.limit > rec.limit_ahead) rec.limit_ahead = records[n].prof.limit;
    in_count++;
  endfunction

  function void output_beat();
    tb_top_exit_record rec;
    if (out_count >= in_count) return;
    rec = records[out_count];
    if (out_beat == 0) rec.out_first = env.cycle;
    out_beat++;
    if (!env.vif.m_axis_tlast) return;
    rec.out_last = env.cycle;
    rec.half = env.vif.m_axis_tuser[`EKT_ST_HALF_LSB+:`EKT_HALF_W];
    rec.bound = stated_bound(rec);
    out_beat = 0;
    out_count++;
    $display("exit %0d cycles (first beat at %0d), bound %0d, margin %0d: %s", rec.exit_cycles(),
             rec.out_first - rec.in_last, rec.bound, rec.margin(), rec.image());
    if (rec.exit_cycles() > rec.bound) begin
      over++;
      $display("EXIT BOUND EXCEEDED seed %0d: %s left %0d cycles after its TLAST beat, bound %0d",
               env.seed, rec.image(), rec.exit_cycles(), rec.bound);
    end
  endfunction

  // A frame of the active copy of profile p, queued with its record
  task send_measured(int p, tb_top_noise_e noise, string phase, int lead_gap);
    tb_top_exit_record rec = new();
    tb_top_frame frame = make_frame(p, noise, (noise == NOISE_CLEAN) ? $urandom_range(3, 0) : 0);
    tb_top_profile prof = env.sb.regs.active[p];
    frame.lead_gap = lead_gap;
    rec.number = records.size();
    rec.phase = phase;
    rec.profile_idx = p;
    rec.prof = prof.clone();
    rec.beats_out = ekt_stream_widths::out_beats((prof.k() - prof.s_rows) * (prof.k() - prof.s_cols));
    records.push_back(rec);
    send(frame);
  endtask

  // Profiles are drawn from a shuffled deck of all eight, so every limit is sent
  function int draw_profile();
    if (deck.size() == 0) begin
      deck = '{0, 1, 2, 3, 4, 5, 6, 7};
      deck.shuffle();
    end
    return deck.pop_front();
  endfunction

  // Light noise lets early termination stop a frame, random data runs it to its limit
  function tb_top_noise_e exit_noise();
    int pick = $urandom_range(3, 0);
    return (pick == 0) ? NOISE_CLEAN : (pick == 1) ? NOISE_LIGHT : (pick == 2) ? NOISE_HEAVY :
        NOISE_RANDOM;
  endfunction

  // Profile 0 holds the largest frame at eight iterations with ET off,
  // profile 1 the smallest, profile 2 the (128,120) frame that is longest to
  // extract and profile 3 the unshortened (128,113) frame. Every limit from 1
  // to 8 is in each set, and the other profiles draw their codes and
  // shortenings at random.
  task program_round(int round);
    int limits[$] = '{1, 2, 3, 4, 5, 6, 7};
    limits.shuffle();
    // The bound is stated for m_axis, so no profile here exports
    for (int p = 0; p < 8; p++) begin
      tb_top_profile prof = random_profile(8, 0);
      if (p == 0) begin
        prof.code = 0;
        prof.s_rows = 0;
        prof.s_cols = 0;
        prof.limit = 8;
        prof.early_term = 0;
      end else begin
        prof.limit = limits[p-1];
        prof.early_term = (p + round) % 2;
        if (p == 1) begin
          prof.code = round % 3;
          prof.s_rows = 48;
          prof.s_cols = 48;
        end else if (p == 2) begin
          prof.code = 2;
          prof.s_rows = 0;
          prof.s_cols = (round % 2 == 0) ? 0 : $urandom_range(23, 1);
        end else if (p == 3) begin
          prof.code = 1;
          prof.s_rows = 0;
          prof.s_cols = 0;
        end
      end
      program_profile(p, prof);
    end
    commit(8'hFF);
  endtask

  // Each round sends two frames into an empty block, then frames with gaps of
  // up to two half-iterations, then frames queued back to back
  virtual task body();
    int round = 0;
    int sent = 0;
    $display("exit bound parts at MPAR %0d: I %0d, P %0d, G %0d", mpar, ingress_part(), period(),
             drain_part());
    set_traffic(0, 1, 100, 0, 1);
    fork
      watch();
    join_none

    while (sent < frames) begin
      wait_empty("exit round");
      program_round(round);
      deck.delete();

      for (int i = 0; i < 2 && sent < frames; i++) begin
        wait_empty("exit alone");
        send_measured(i, exit_noise(), "alone", 0);
        sent++;
      end

      wait_empty("exit gaps");
      set_traffic(10, 3, 100, 0, 1);
      for (int i = 0; i < 4 && sent < frames; i++) begin
        env.wait_source_idle();
        send_measured(draw_profile(), exit_noise(), "gaps",
                      $urandom_range(2 * int'(half_cycles), 0));
        sent++;
      end

      env.wait_source_idle();
      set_traffic(0, 1, 100, 0, 1);
      for (int i = 0; i < 3 * neng + 3 && sent < frames; i++) begin
        send_measured((i == 0) ? 0 : draw_profile(), exit_noise(), "back to back", 0);
        sent++;
      end
      round++;
    end
    wait_empty("exit end");
    summary();
  endtask

  // Worst exit and smallest margin, over all frames and by phase
  function void worst_of(string phase);
    tb_top_exit_record worst;
    tb_top_exit_record tightest;
    int count = 0;
    foreach (records[i]) begin
      tb_top_exit_record rec = records[i];
      if (phase != "" && rec.phase != phase) continue;
      count++;
      if (worst == null || rec.exit_cycles() > worst.exit_cycles()) worst = rec;
      if (tightest == null || rec.margin() < tightest.margin()) tightest = rec;
    end
    if (count == 0) return;
    $display("exit bound, %s: %0d frames, worst exit %0d cycles, bound %0d (margin %0d), %s",
             (phase == "") ? "all" : phase, count, worst.exit_cycles(), worst.bound, worst.margin(),
             worst.image());
    $display("exit bound, %s: smallest margin %0d cycles, exit %0d against %0d, %s",
             (phase == "") ? "all" : phase, tightest.margin(), tightest.exit_cycles(),
             tightest.bound, tightest.image());
  endfunction

  task summary();
    if (records.size() == 0) fail_case("no frame measured");
    foreach (records[i])
      if (records[i].out_last < 0) fail_case($sformatf("%s never left", records[i].image()));
    worst_of("alone");
    worst_of("gaps");
    worst_of("back to back");
    worst_of("");
    if (held_cycles != 0) fail_case($sformatf("output held for %0d cycles", held_cycles));
    if (over != 0) fail_case($sformatf("%0d frames over their exit bound", over));
  endtask
endclass

function automatic tb_top_test tb_top_select_exit_test(tb_top_env env, string name);
  tb_top_test_exit_bound exit_bound;
  if (name == "top_exit_bound" || name.substr(0, 14) == "top_exit_bound_") begin
    exit_bound = new(env, name);
    return exit_bound;
  end
  return null;
endfunction
