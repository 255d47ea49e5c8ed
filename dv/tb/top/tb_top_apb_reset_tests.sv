// Top-level test of APB transfers held through a reset

typedef enum int {
  HELD_IRQ_ENABLE,
  HELD_ENGINE_EN,
  HELD_STAGING_WRITE,
  HELD_COMMIT,
  HELD_BAD_WRITE,
  HELD_ID,
  HELD_CONFIG,
  HELD_STAGING_READ
} tb_top_held_e;

// Every round ends in a reset with one APB transfer held through it. Its
// setup phase is in the cycle before the reset, in a reset cycle or in the
// last one, and it must complete in the first cycle after the reset as it
// would outside reset. The scoreboard checks PSLVERR and read data, and a
// read-back, the next frame's engine or the next frame's decoding shows that
// a write took effect.
class tb_top_test_apb_reset_hold extends tb_top_test;
  int kind_start;
  int held_before;
  int held_last;
  int held_inside;
  int resets_in_flight;

  function new(tb_top_env env, string name);
    super.new(env, name);
    required = '{
        "apb_setup_in_last_reset_cycle",
        "apb_access_held_whole_reset",
        "apb_write_error",
        "first_cycle_beat"
    };
  endfunction

  // Resets, one held transfer each
  virtual function int default_frames();
    return 16;
  endfunction

  function string setup_image(int setup, int length);
    if (setup < 0) return "before the reset";
    if (setup == length - 1) return "in the last reset cycle";
    return $sformatf("in reset cycle %0d", setup + 1);
  endfunction

  // Registers away from their reset values, so that a held read that sees
  // the state from before the reset shows
  task dirty_registers();
    int p = $urandom_range(7, 0);
    write(`EKT_REG_IRQ_ENABLE, $urandom_range(7, 1));
    write(`EKT_REG_ENGINE_EN, (neng > 1) ? $urandom_range(all_engines(), 1) : 32'hFFFF_FFFF);
    program_profile(p, random_profile(max_limit));
    if ($urandom_range(1, 0)) commit(8'(1 << p));
  endtask

  // Frames of a random profile, with the reset landing somewhere in their flight
  task frames_in_flight();
    int p = $urandom_range(7, 1);
    longint start = env.cycle;
    program_profile(p, random_profile(max_limit));
    commit(8'(1 << p));
    set_traffic(20, 4, 60, 0, 1);
    repeat ($urandom_range(3, 1))
      send(make_frame(p, random_noise(), $urandom_range(3, 0), random_length(15)));
    while (env.sb.outstanding() == 0) begin
      @(posedge env.vif.clk);
      if (env.cycle - start > 20 * half_cycles) fail_case("no frame in flight before the reset");
    end
    env.wait_cycles($urandom_range(int'(half_cycles), 0));
  endtask

  // Writes that differ from the reset values, now and then with reserved
  // bits set, and a few that the register map rejects
  function tb_top_apb_req held_request(tb_top_held_e kind, int p);
    tb_top_profile prof = random_profile(max_limit);
    tb_top_apb_req req;
    bit [11:0] low = 12'($urandom_range(3, 0));
    bit [31:0] data;
    bit [3:0] strb = 4'hf;

    case (kind)
      HELD_IRQ_ENABLE: begin
        data = $urandom_range(7, 1) | ($urandom_range(1, 0) ? ($urandom & 32'hFFFF_FFF8) : 0);
        if ($urandom_range(5, 0) == 0) strb = 4'($urandom_range(14, 0));
        req = new(1, `EKT_REG_IRQ_ENABLE | low, data, strb, 1);
      end
      HELD_ENGINE_EN: begin
        if (neng == 1) data = ($urandom_range(1, 0) == 0) ? 32'h0 : 32'hFFFF_FFFE;
        else data = $urandom_range(all_engines() - 1, 0);
        req = new(1, `EKT_REG_ENGINE_EN | low, data, strb, 1);
      end
      HELD_STAGING_WRITE: begin
        prof.code = $urandom_range(2, 1);
        if (prof.s_rows == 0 && prof.s_cols == 0) prof.s_rows = $urandom_range(48, 1);
        case ($urandom_range(4, 0))
          0, 1: req = new(1, prof_addr(p, `EKT_PROF_CTRL) | low, prof.ctrl_word(), strb, 1);
          2, 3: req = new(1, prof_addr(p, `EKT_PROF_SHORTEN) | low, prof.short_word(), strb, 1);
          default: req = new(1, prof_addr(p, `EKT_PROF_ALPHA0) | low, prof.alpha_word(0), strb, 1);
        endcase
      end
      HELD_COMMIT: req = new(1, `EKT_REG_COMMIT | low, 32'(1 << p), strb, 1);
      HELD_BAD_WRITE: begin
        case ($urandom_range(4, 0))
          0: req = new(1, prof_addr(p, `EKT_PROF_CTRL), prof.ctrl_word() | 32'h703, strb, 1);
          1: req = new(1, prof_addr(p, `EKT_PROF_SHORTEN), 32'h0031_0000, strb, 1);
          2: req = new(1, `EKT_REG_ID, $urandom, strb, 1);
          3: req = new(1, 12'h038, $urandom, strb, 1);
          default: req = new(1, `EKT_REG_ENGINE_EN, 32'h0, 4'b1110, 1);
        endcase
      end
      HELD_ID: req = new(0, `EKT_REG_ID | low, 0, 0, 1);
      HELD_CONFIG: req = new(0, `EKT_REG_CONFIG | low, 0, 0, 1);
      default: req = new(0, prof_addr(p, 4 * $urandom_range(9, 0)) | low, 0, 0, 1);
    endcase
    return req;
  endfunction

  // The request's setup phase is driven in cycle `setup` of a reset of
  // `length` cycles, counted from 0, or in the cycle before it for -1. The
  // reset and the request are both placed at falling edges, so that the
  // agents see them at the next rising edge. A decoder frame can be queued
  // to start in the first cycle as well.
  task reset_with_held(tb_top_apb_req req, int length, int setup, bit first_beat);
    tb_top_profile reset_profile = new(q);
    tb_top_frame frame;
    int in_flight = 0;

    while (!env.apb.idle()) @(posedge env.vif.clk);
    for (int k = (setup < 0) ? setup : 0; k <= ((setup > 0) ? setup : 0); k++) begin
      @(negedge env.vif.clk);
      if (k == 0) begin
        in_flight = env.sb.outstanding();
        env.reset_start(length);
        if (first_beat) begin
          frame = new(q, $urandom_range(7, 0));
          frame.build(reset_profile, NOISE_LIGHT, $urandom_range(2, 0), LEN_EXACT);
          frame.start_at_once = 1;
          env.source.queue.push_back(frame);
        end
      end
      if (k == setup) env.apb.queue.push_back(req);
    end

    // First cycle after the reset
    do begin
      @(negedge env.vif.clk);
    end while (env.vif.rst_n !== 1'b1);
    if (env.vif.s_apb_psel !== 1'b1 || env.vif.s_apb_penable !== 1'b1 ||
        env.vif.s_apb_pready !== 1'b1 || env.vif.s_apb_paddr !== req.addr ||
        env.vif.s_apb_pwrite !== req.write)
      fail_case($sformatf({"APB %s, setup %s of %0d: not completing in the first cycle after",
                           " the reset (PSEL %b PENABLE %b PREADY %b PADDR 0x%03h)"}, req.image(),
                          setup_image(setup, length), length, env.vif.s_apb_psel,
                          env.vif.s_apb_penable, env.vif.s_apb_pready, env.vif.s_apb_paddr));
    while (!req.done) @(posedge env.vif.clk);
    if (req.aborted) fail_case($sformatf("APB %s held through the reset was dropped", req.image()));

    if (setup < 0) begin
      held_before++;
      env.sb.hit("apb_access_held_whole_reset");
    end else if (setup == length - 1) begin
      held_last++;
      env.sb.hit("apb_setup_in_last_reset_cycle");
    end else begin
      held_inside++;
    end
    if (in_flight != 0) resets_in_flight++;
    $display("cycle %0d: %s held through a %0d-cycle reset, setup %s, PSLVERR %0d, %0d frames lost",
             env.cycle, req.image(), length, setup_image(setup, length), req.slverr, in_flight);
  endtask

  // A held ENGINE_EN write must steer the next frame: a zero mask keeps its
  // first beat out, and a single engine must be the one that decodes it
  task steer_check();
    int mask = env.sb.regs.engine_en & all_engines();
    int accepted = env.sb.accepted;
    longint start = env.cycle;
    bit [31:0] value;
    int engines = 0;

    if (mask == 0) begin
      send(make_frame($urandom_range(7, 0), NOISE_LIGHT));
      env.wait_cycles($urandom_range(400, 120));
      if (env.sb.accepted != accepted || env.sb.in_frame)
        fail_case("first beat accepted after ENGINE_EN = 0 was written through the reset");
      write(`EKT_REG_ENGINE_EN, all_engines());
      return;
    end
    if (mask == all_engines()) return;

    send(make_frame($urandom_range(7, 0), NOISE_LIGHT));
    while (engines == 0) begin
      read_raw(`EKT_REG_STATUS, value);
      engines = engine_bits(value);
      if (env.cycle - start > 20 * half_cycles)
        fail_case($sformatf("no engine decoding with ENGINE_EN 0x%0h", mask));
      if (engines == 0) env.wait_cycles(8);
    end
    if (engines != mask)
      fail_case($sformatf("STATUS 0x%08h: frame decoding outside ENGINE_EN 0x%0h", value, mask));
    env.wait_drained(20 * half_cycles, "steered frame");
    write(`EKT_REG_ENGINE_EN, all_engines());
  endtask

  // The held write is read back, then frames of the profile it changed, or
  // of a random profile at its reset values, must decode as the model says
  task after_reset(tb_top_held_e kind, tb_top_apb_req req, int p);
    bit [31:0] value;
    int frame_profile = $urandom_range(7, 0);

    set_traffic(10, 3, 80, 0, 1);
    if (req.write) read(req.addr, value);
    if (req.write && !env.sb.regs.expect_error(req)) begin
      if (kind == HELD_ENGINE_EN) steer_check();
      if (kind == HELD_STAGING_WRITE) begin
        env.wait_source_idle();
        commit(8'(1 << p));
        frame_profile = p;
      end
    end

    repeat ($urandom_range(2, 1)) send_next(make_frame(frame_profile, random_noise(), 0));
    env.wait_drained(40 * half_cycles, "frames after the reset");
    env.wait_cycles(2);
    if (env.vif.irq !== env.sb.regs.irq_expected())
      fail_case($sformatf("irq %b with IRQ_STATUS %b and IRQ_ENABLE %b", env.vif.irq,
                          env.sb.regs.irq_status, env.sb.regs.irq_enable));
  endtask

  task reset_round(int round);
    tb_top_held_e kind = tb_top_held_e'((round + kind_start) % 8);
    int length = ($urandom_range(5, 0) == 0) ? $urandom_range(40, 17) : $urandom_range(16, 4);
    int p = $urandom_range(7, 0);
    int setup;
    tb_top_apb_req req;

    case (round % 3)
      0: setup = length - 1;
      1: setup = -1;
      default: setup = $urandom_range(length - 2, 0);
    endcase
    if ($urandom_range(1, 0)) dirty_registers();
    if (round % 2 == 1 || $urandom_range(3, 0) == 0) frames_in_flight();
    req = held_request(kind, p);
    reset_with_held(req, length, setup, kind != HELD_ENGINE_EN && round % 4 < 2);
    after_reset(kind, req, p);
  endtask

  virtual task body();
    env.apb.hold_in_reset = 1;
    kind_start = $urandom_range(7, 0);
    for (int round = 0; round < frames; round++) reset_round(round);
    $display("%0d resets: setup before %0d, in the last cycle %0d, inside %0d, %0d in flight",
             frames, held_before, held_last, held_inside, resets_in_flight);
    if (resets_in_flight < frames / 4)
      fail_case($sformatf("only %0d of %0d resets had frames in flight", resets_in_flight, frames));
  endtask
endclass

function automatic tb_top_test tb_top_select_apb_reset_test(tb_top_env env, string name);
  tb_top_test_apb_reset_hold hold;
  if (name == "top_apb_reset_hold" || name.substr(0, 18) == "top_apb_reset_hold_") begin
    hold = new(env, name);
    return hold;
  end
  return null;
endfunction
