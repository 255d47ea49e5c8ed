// Throughput and clock-enable measurements on ekt_top

class perf_env;
  virtual tb_top_if vif;
  virtual perf_probe_if probe;
  int q;
  int neng;
  int mpar;
  int seed;
  perf_source source;
  perf_sink sink;
  perf_apb apb;
  perf_scoreboard scoreboard;
  perf_counters counters;
  longint cycle;
  longint max_cycles;

  // Read activity between two delivered-frame counts
  int window_from;
  int window_to;
  longint window_rd_from[4];
  longint window_rd_to[4];

  function new(virtual tb_top_if vif, virtual perf_probe_if probe, int q, int neng, int mpar, int seed);
    this.vif = vif;
    this.probe = probe;
    this.q = q;
    this.neng = neng;
    this.mpar = mpar;
    this.seed = seed;
    source = new(vif);
    sink = new(vif);
    apb = new(vif);
    scoreboard = new(vif, q, seed, source);
    counters = new(vif, probe, neng, mpar, seed);
    window_from = -1;
    window_to = -1;
  endfunction

  task reset();
    vif.rst_n = 1'b0;
    vif.test_en = 1'b0;
    vif.s_axis_tvalid = 1'b0;
    vif.s_axis_tlast = 1'b0;
    vif.s_axis_tdata = '0;
    vif.s_axis_tuser = '0;
    vif.m_axis_tready = 1'b1;
    vif.m_soft_axis_tready = 1'b1;
    vif.s_enc_axis_tvalid = 1'b0;
    vif.s_enc_axis_tlast = 1'b0;
    vif.s_enc_axis_tdata = '0;
    vif.s_enc_axis_tuser = '0;
    vif.m_enc_axis_tready = 1'b1;
    apb.drive_idle();
    repeat (8) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
  endtask

  task run();
    forever begin
      @(posedge vif.clk);
      source.drive();
      sink.drive();

      @(negedge vif.clk);
      cycle++;
      if (cycle > max_cycles)
        $fatal(1, "seed %0d: watchdog after %0d cycles, %0d frames accepted, %0d delivered", seed,
               cycle, scoreboard.accepted, scoreboard.delivered);
      source.sample();
      scoreboard.check_cycle(cycle);
      counters.sample(cycle);
      if (scoreboard.delivered == window_from && window_rd_from[0] < 0)
        for (int e = 0; e < 4; e++) window_rd_from[e] = counters.rd_cycles[e];
      if (scoreboard.delivered == window_to && window_rd_to[0] < 0)
        for (int e = 0; e < 4; e++) window_rd_to[e] = counters.rd_cycles[e];
    end
  endtask

  function void watch_window(int from, int to);
    window_from = from;
    window_to = to;
    for (int e = 0; e < 4; e++) begin
      window_rd_from[e] = -1;
      window_rd_to[e] = -1;
    end
  endfunction

  // A profile with the reset tables and no shortening, mirrored in the model
  task program_profile(int idx, int limit, int early_term, int threshold, int code = 0,
                       bit export_soft = 0, bit adapt = 0);
    bit [31:0] ctrl = 0;
    ctrl[1:0] = 2'(code);
    ctrl[10:8] = 3'(limit - 1);
    ctrl[16] = early_term[0];
    ctrl[17] = export_soft;
    ctrl[18] = adapt;
    ctrl[29:24] = 6'(threshold);
    apb.write(`EKT_REG_PROF_BASE + idx * `EKT_REG_PROF_STRIDE + `EKT_PROF_CTRL, ctrl);
    apb.write(`EKT_REG_COMMIT, 32'(1 << idx));
    ekt_dpi_profile(idx, code, 0, 0, limit, early_term, threshold);
    ekt_dpi_profile_export(idx, export_soft);
    ekt_dpi_profile_adapt(idx, adapt);
    scoreboard.profile_code[idx] = code;
  endtask

  // Staged alpha and beta tables, committed by the next program_profile
  task stage_tables(int idx, int alpha[16], int beta[16]);
    bit [11:0] base = `EKT_REG_PROF_BASE + idx * `EKT_REG_PROF_STRIDE;
    for (int i = 0; i < 4; i++) begin
      bit [31:0] alpha_word = 0;
      bit [31:0] beta_word = 0;
      for (int n = 0; n < 4; n++) begin
        alpha_word[8*n+:8] = 8'(alpha[4*i+n]);
        beta_word[8*n+:8] = 8'(beta[4*i+n]);
      end
      apb.write(base + `EKT_PROF_ALPHA0 + 4 * i, alpha_word);
      apb.write(base + `EKT_PROF_BETA0 + 4 * i, beta_word);
    end
    for (int h = 1; h <= 16; h++) ekt_dpi_profile_table(idx, h, alpha[h-1], beta[h-1]);
  endtask

  task wait_delivered(int frames);
    while (scoreboard.delivered < frames) @(negedge vif.clk);
  endtask
endclass

module tb_perf #(
    parameter integer NENG = 4,
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
);
  localparam integer VMAX = (1 << LLR_WIDTH) - 1;
  localparam integer TARGET_INTERVAL = 560;
  localparam integer TARGET_INTERVAL_CUBE = 4300;
  // 25 Gb/s of information at m = 16, for the three square codes
  localparam integer TARGET_INTERVAL_M16[3] = '{202, 229, 259};
  localparam integer TARGET_DUTY_PCT = 40;
  localparam integer HALF_CYCLES = (128 / MPAR) * (128 / MPAR);
  localparam integer IN_DATA_W = `EKT_IN_SAMPLES_M(MPAR) * LLR_WIDTH;
  localparam integer OUT_W = `EKT_OUT_W_M(MPAR);
  localparam integer SOFT_W = `EKT_SOFT_POS_M(MPAR) * `EKT_SOFT_BYTE_W;

  // A half-iteration at m = 16 reads its 64 words in 64 cycles but takes at
  // least 128, so the watchdogs count no fewer than 256 cycles a half-iteration.
  localparam integer HALF_BUDGET = (HALF_CYCLES > 256) ? HALF_CYCLES : 256;

  logic clk;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  wire [OUT_W-1:0] m_axis_tdata;
  wire [SOFT_W-1:0] m_soft_axis_tdata;

  tb_top_if bus (.clk(clk));

  assign bus.m_axis_tdata = `EKT_TB_OUT_W'(m_axis_tdata);
  assign bus.m_soft_axis_tdata = `EKT_TB_SOFT_W'(m_soft_axis_tdata);

  ekt_top #(
      .NENG(NENG),
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .test_en(bus.test_en),
      .s_axis_tvalid(bus.s_axis_tvalid),
      .s_axis_tready(bus.s_axis_tready),
      .s_axis_tdata(bus.s_axis_tdata[IN_DATA_W-1:0]),
      .s_axis_tlast(bus.s_axis_tlast),
      .s_axis_tuser(bus.s_axis_tuser),
      .m_axis_tvalid(bus.m_axis_tvalid),
      .m_axis_tready(bus.m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(bus.m_axis_tlast),
      .m_axis_tuser(bus.m_axis_tuser),
      .m_soft_axis_tvalid(bus.m_soft_axis_tvalid),
      .m_soft_axis_tready(bus.m_soft_axis_tready),
      .m_soft_axis_tdata(m_soft_axis_tdata),
      .m_soft_axis_tlast(bus.m_soft_axis_tlast),
      .m_soft_axis_tuser(bus.m_soft_axis_tuser),
      .s_apb_psel(bus.s_apb_psel),
      .s_apb_penable(bus.s_apb_penable),
      .s_apb_pwrite(bus.s_apb_pwrite),
      .s_apb_paddr(bus.s_apb_paddr),
      .s_apb_pwdata(bus.s_apb_pwdata),
      .s_apb_pstrb(bus.s_apb_pstrb),
      .s_apb_pprot(bus.s_apb_pprot),
      .s_apb_pready(bus.s_apb_pready),
      .s_apb_prdata(bus.s_apb_prdata),
      .s_apb_pslverr(bus.s_apb_pslverr),
      .irq(bus.irq),
      .s_enc_axis_tvalid(bus.s_enc_axis_tvalid),
      .s_enc_axis_tready(bus.s_enc_axis_tready),
      .s_enc_axis_tdata(bus.s_enc_axis_tdata),
      .s_enc_axis_tlast(bus.s_enc_axis_tlast),
      .s_enc_axis_tuser(bus.s_enc_axis_tuser),
      .m_enc_axis_tvalid(bus.m_enc_axis_tvalid),
      .m_enc_axis_tready(bus.m_enc_axis_tready),
      .m_enc_axis_tdata(bus.m_enc_axis_tdata),
      .m_enc_axis_tlast(bus.m_enc_axis_tlast),
      .m_enc_axis_tuser(bus.m_enc_axis_tuser)
  );

  // Probes of each engine
  perf_probe_if probe ();
  logic [NENG*3*MPAR-1:0] gates;

  genvar ge;
  generate
    for (ge = 0; ge < 4; ge = ge + 1) begin : g_probe
      if (ge < NENG) begin : g_used
        assign gates[ge*3*MPAR+:3*MPAR] = dut.g_engine[ge].u_engine.u_perf_probe.lane_gate_en;
        assign probe.engine_busy[ge] = dut.g_engine[ge].u_engine.u_perf_probe.busy;
        assign probe.engine_rd_en[ge] = dut.g_engine[ge].u_engine.u_perf_probe.rd_en;
        assign probe.skip_row_inc[5*ge+:5] = dut.g_engine[ge].u_engine.u_perf_probe.skip_row_inc;
        assign probe.skip_col_inc[5*ge+:5] = dut.g_engine[ge].u_engine.u_perf_probe.skip_col_inc;
        assign probe.skip_z_inc[5*ge+:5] = dut.g_engine[ge].u_engine.u_perf_probe.skip_z_inc;
      end else begin : g_unused
        assign probe.engine_busy[ge] = 1'b0;
        assign probe.engine_rd_en[ge] = 1'b0;
        assign probe.skip_row_inc[5*ge+:5] = 5'd0;
        assign probe.skip_col_inc[5*ge+:5] = 5'd0;
        assign probe.skip_z_inc[5*ge+:5] = 5'd0;
      end
    end
  endgenerate
  assign probe.lane_gate_en = (4 * 3 * 16)'(gates);

  perf_env env;
  int seed;

  // Cycles of one engine for a frame at four iterations. A cube frame takes
  // 4 x 4,096 at m = 8, where the (32/m)^2 words of a square half-iteration
  // are 256.
  function automatic longint frame_cycles_of(bit cube);
    if (cube)
      return 64'(4) * (2 * (512 / MPAR) + 1024 / MPAR) * ((128 / MPAR > 16) ? 128 / MPAR : 16);
    return 64'(8) * HALF_BUDGET;
  endfunction

  // Back-to-back maximum-size frames at four iterations with early
  // termination off and both outputs never stalled. A cube frame (+code=3)
  // fills the same 16,384 samples and runs twelve passes.
  task automatic test_throughput();
    int code;
    int export_soft;
    int adapt;
    int warmup;
    int measure;
    int extra;
    int total;
    int target;
    longint frame_cycles;
    longint first;
    longint last;
    longint worst;
    real mean;

    if (!$value$plusargs("code=%d", code)) code = 0;
    if (!$value$plusargs("export=%d", export_soft)) export_soft = 0;
    if (!$value$plusargs("adapt=%d", adapt)) adapt = 0;
    if (code < 0 || code > 3 || export_soft < 0 || export_soft > 1 || adapt < 0 || adapt > 1)
      $fatal(1, "+code must be 0 to 3 and +export and +adapt 0 or 1, got %0d, %0d and %0d", code,
             export_soft, adapt);
    if (!$value$plusargs("warmup=%d", warmup)) warmup = (code == 3) ? 8 : 32;
    if (!$value$plusargs("measure=%d", measure)) measure = (code == 3) ? 16 : 64;
    if (!$value$plusargs("extra=%d", extra)) extra = 3 * NENG;
    total = warmup + measure + extra;

    // Cube frames at m = 16 have no target, so their interval is only printed
    if (MPAR == 16) target = (code == 3) ? 0 : TARGET_INTERVAL_M16[code];
    else target = (code == 3) ? TARGET_INTERVAL_CUBE : TARGET_INTERVAL;
    frame_cycles = frame_cycles_of(code == 3);
    if (code == 3) env.max_cycles = 64'(total + 3 * NENG) * 2 * frame_cycles / NENG + 20000;
    else env.max_cycles = 64'(total) * 16 * HALF_BUDGET + 20000;

    env.program_profile(0, 4, 0, VMAX, code, export_soft[0], adapt[0]);
    env.watch_window(warmup, warmup + measure);
    for (int n = 0; n < total; n++) begin
      perf_frame frame = new();
      frame.number = n;
      frame.profile_idx = 0;
      frame.fill_random(LLR_WIDTH);
      env.source.queue.push_back(frame);
    end
    env.wait_delivered(total);
    repeat (32) @(negedge clk);
    check_all_idle();

    first = env.scoreboard.tlast_cycle[warmup-1];
    last = env.scoreboard.tlast_cycle[warmup+measure-1];
    worst = 0;
    for (int n = warmup; n < warmup + measure; n++) begin
      longint gap = env.scoreboard.tlast_cycle[n] - env.scoreboard.tlast_cycle[n-1];
      if (gap > worst) worst = gap;
    end
    mean = real'(last - first) / measure;

    $display("frames %0d (%0d warm-up, %0d measured, %0d after), all %0d matched the C model",
             total, warmup, measure, extra, env.scoreboard.delivered);
    $display("code %0d, ADAPT %0d, %0d frames left on m_axis and %0d on m_soft_axis", code, adapt,
             env.scoreboard.delivered - env.scoreboard.delivered_soft,
             env.scoreboard.delivered_soft);
    for (int e = 0; e < NENG; e++) begin
      longint reads = env.window_rd_to[e] - env.window_rd_from[e];
      real halves = real'(reads) / ((128 / MPAR) * (128 / MPAR));
      // A cube Z band reads for all 16 cycles of its period, so idle read
      // cycles per pass say nothing there
      if (code == 3) begin
        $display("engine %0d: read %0d of %0d cycles (%.1f%%)", e, reads, last - first,
                 100.0 * reads / (last - first));
        continue;
      end
      $display("engine %0d: read %0d of %0d cycles (%.1f%%), %.1f idle read cycles per half-iteration",
               e, reads, last - first, 100.0 * reads / (last - first),
               (halves > 0) ? (real'(last - first) - reads) / halves : 0.0);
    end
    if (target == 0)
      $display("throughput: mean %.1f cycles/frame, worst %0d cycles, no target", mean, worst);
    else
      $display("throughput: mean %.1f cycles/frame, worst %0d cycles, target %0d", mean, worst,
               target);
    if (target != 0 && mean > target)
      $fatal(1, "seed %0d: mean frame interval %.1f cycles is above the target of %0d", seed, mean,
             target);
  endtask

  // One pass of the power frames on one profile, returning its length in
  // cycles from the first input beat to the last TLAST
  task automatic power_pass(perf_frame frames[$], int profile_idx, output longint length);
    env.scoreboard.clear_results();
    env.counters.clear();
    foreach (frames[n]) begin
      perf_frame copy = new();
      copy.number = n;
      copy.profile_idx = profile_idx;
      copy.beat_data = frames[n].beat_data;
      copy.samples = frames[n].samples;
      copy.info = frames[n].info;
      env.source.queue.push_back(copy);
    end
    env.wait_delivered(env.scoreboard.delivered + frames.size());
    length = env.scoreboard.tlast_cycle[$] - env.scoreboard.first_in_cycle + 1;

    // Tail long enough for the idle-gate check to see every engine idle
    repeat (64) @(negedge clk);
    check_all_idle();
  endtask

  // With every frame delivered no engine may hold a frame or an open gate
  task automatic check_all_idle();
    if (env.probe.engine_busy != 0 || env.probe.lane_gate_en != 0)
      $fatal(1, "seed %0d: all frames delivered but engine busy %b, gate enables %h", seed,
             env.probe.engine_busy, env.probe.lane_gate_en);
  endtask

  // Row or X, column or Y, and Z skips against the model
  function automatic void check_skips(string pass);
    longint rows = 0;
    longint cols = 0;
    longint lines = 0;
    for (int e = 0; e < NENG; e++) begin
      rows += env.counters.skip_rows[e];
      cols += env.counters.skip_cols[e];
      lines += env.counters.skip_z[e];
    end
    if (rows != env.scoreboard.model_skip_rows || cols != env.scoreboard.model_skip_cols ||
        lines != env.scoreboard.model_skip_z)
      $fatal(1, "seed %0d, %s: engines skipped %0d rows, %0d columns and %0d Z-lines, the model %0d, %0d and %0d",
             seed, pass, rows, cols, lines, env.scoreboard.model_skip_rows,
             env.scoreboard.model_skip_cols, env.scoreboard.model_skip_z);
  endfunction

  function automatic real pct(longint part, longint whole);
    return (whole > 0) ? 100.0 * part / whole : 0.0;
  endfunction

  // A table given as a comma list from h = 1, its last entry repeating to h = 16
  function automatic void parse_table(string name, string text, output int values[16]);
    int count = 0;
    int value = 0;
    bit digits = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i < text.len() && text[i] >= 8'h30 && text[i] <= 8'h39) begin
        value = 10 * value + int'(text[i] - 8'h30);
        digits = 1;
      end else if (i < text.len() && text[i] != 8'h2c) begin
        $fatal(1, "+%s=%s is not a comma list of numbers", name, text);
      end else begin
        if (!digits || count == 16 || value > 255)
          $fatal(1, "+%s=%s must hold 1 to 16 numbers of 0 to 255", name, text);
        values[count++] = value;
        value = 0;
        digits = 0;
      end
    end
    for (int h = count; h < 16; h++) values[h] = values[count-1];
  endfunction

  // The power profile (early termination on, skip threshold 0) against a
  // fixed four-iteration run of the same AWGN frames, then the power profile
  // with ADAPT set unless +adapt_pass=0
  task automatic test_power(string test_name);
    string path;
    string text;
    int count;
    int adapt_pass;
    int code;
    bit cube;
    string unit;
    int alpha[16];
    int beta[16];
    longint frame_cycles;
    perf_frame_file file;
    perf_frame frames[$];
    longint length_power;
    longint length_fixed;
    longint length_adapt;
    longint lane_on_adapt[4];
    int half_adapt;
    int fail_adapt;
    longint errors_adapt;
    longint lane_on[4];
    longint rcv_on[4];
    longint proc_on[4];
    longint emit_on[4];
    longint decoder_on[4];
    longint skip_rows[4];
    longint skip_cols[4];
    longint skip_z[4];
    longint runs[4];
    int shortest_run[4];
    int close_max[4];
    int half_power;
    longint words_power;
    longint skipped_power;
    longint decoded;
    int fail_power;
    longint errors_power;
    longint errors_fixed;
    bit missed;

    if (!$value$plusargs("frame_file=%s", path)) $fatal(1, "perf_power needs +frame_file=PATH");
    file = new(path);
    file.open();
    if (file.q != LLR_WIDTH || (file.code != 0 && file.code != `EKT_CODE_3D) || file.s_rows != 0 ||
        file.s_cols != 0)
      $fatal(1, "%s holds q %0d code %0d shortening %0d/%0d, expected q %0d code 0 or 3 unshortened",
             path, file.q, file.code, file.s_rows, file.s_cols, LLR_WIDTH);
    code = file.code;
    cube = (code == `EKT_CODE_3D);
    if (cube != (test_name == "perf_power_3d"))
      $fatal(1, "%s takes frames of code %0d, but %s holds code %0d", test_name, cube ? 0 : `EKT_CODE_3D,
             path, code);
    unit = cube ? "passes" : "half-iterations";
    if (!$value$plusargs("frames=%d", count)) count = 64;
    if (!$value$plusargs("adapt_pass=%d", adapt_pass)) adapt_pass = 1;
    if (file.frames < count)
      $fatal(1, "%s holds %0d frames, %0d needed", path, file.frames, count);
    for (int n = 0; n < count; n++) frames.push_back(file.read(n, 0));
    file.close();
    frame_cycles = frame_cycles_of(cube);
    env.max_cycles = 64'(count) * 3 * 2 * frame_cycles + 20000;

    // The reset tables ramp too fast for the cube, so its frames need their
    // own table, given as +alpha and +beta
    if ($value$plusargs("alpha=%s", text)) begin
      parse_table("alpha", text, alpha);
      if (!$value$plusargs("beta=%s", text)) $fatal(1, "+alpha given without +beta");
      parse_table("beta", text, beta);
      for (int p = 0; p < 3; p++) env.stage_tables(p, alpha, beta);
    end else if (cube) begin
      $fatal(1, "3D power frames need +alpha and +beta");
    end

    env.program_profile(0, 4, 1, 0, code);
    env.program_profile(1, 4, 0, VMAX, code);
    env.program_profile(2, 4, 1, 0, code, 0, 1);

    // Power profile
    power_pass(frames, 0, length_power);
    check_skips("power profile");
    for (int e = 0; e < NENG; e++) begin
      lane_on[e] = env.counters.lane_on[e];
      rcv_on[e] = env.counters.rcv_on[e];
      proc_on[e] = env.counters.proc_on[e];
      emit_on[e] = env.counters.emit_on[e];
      decoder_on[e] = env.counters.decoder_on[e];
      skip_rows[e] = env.counters.skip_rows[e];
      skip_cols[e] = env.counters.skip_cols[e];
      skip_z[e] = env.counters.skip_z[e];
      runs[e] = env.counters.runs[e];
      shortest_run[e] = env.counters.shortest_run[e];
      close_max[e] = env.counters.close_max[e];
    end
    half_power = env.scoreboard.half_total;
    words_power = env.scoreboard.model_words;
    skipped_power = env.scoreboard.model_skip_rows + env.scoreboard.model_skip_cols +
        env.scoreboard.model_skip_z;
    fail_power = env.scoreboard.failures;
    errors_power = env.scoreboard.info_errors;

    // Fixed four iterations
    power_pass(frames, 1, length_fixed);
    check_skips("fixed run");
    for (int e = 0; e < NENG; e++)
      if (env.counters.close_max[e] > close_max[e]) close_max[e] = env.counters.close_max[e];
    errors_fixed = env.scoreboard.info_errors;

    // Power profile with ADAPT set, reported beside it without a target
    if (adapt_pass != 0) begin
      power_pass(frames, 2, length_adapt);
      check_skips("adaptive power profile");
      for (int e = 0; e < NENG; e++) lane_on_adapt[e] = env.counters.lane_on[e];
      half_adapt = env.scoreboard.half_total;
      fail_adapt = env.scoreboard.failures;
      errors_adapt = env.scoreboard.info_errors;
    end

    $display("frames %0d of code %0d from %s, all %0d passes matched the C model bit for bit", count,
             code, path, (adapt_pass != 0) ? 3 : 2);
    $display("power profile: %0d cycles, %.2f %s a frame, %0d failed, %0d bit errors", length_power,
             real'(half_power) / count, unit, fail_power, errors_power);
    $display("fixed run:     %0d cycles, %0d bit errors, %0d idle-gate checks passed", length_fixed,
             errors_fixed, env.counters.idle_checked);
    if (adapt_pass != 0)
      $display("adaptive power profile: %0d cycles, %.2f %s a frame, %0d failed, %0d bit errors",
               length_adapt, real'(half_adapt) / count, unit, fail_adapt, errors_adapt);
    for (int e = 0; e < NENG; e++) begin
      longint whole = MPAR * length_fixed;
      // The duty target is stated for the square code only
      if (cube)
        $display("engine %0d: duty %.1f%% (%0d of %0d lane-cycles), no target", e,
                 pct(lane_on[e], whole), lane_on[e], whole);
      else
        $display("engine %0d: duty %.1f%% (%0d of %0d lane-cycles), target %0d%%", e,
                 pct(lane_on[e], whole), lane_on[e], whole, TARGET_DUTY_PCT);
      $display("engine %0d: receive %.1f%%, process %.1f%%, emit %.1f%%, process or emit %.1f%%", e,
               pct(rcv_on[e], whole), pct(proc_on[e], whole), pct(emit_on[e], whole),
               pct(decoder_on[e], whole));
      if (cube)
        $display("engine %0d: skipped X-line decodes %0d, Y-line decodes %0d, Z-line decodes %0d", e,
                 skip_rows[e], skip_cols[e], skip_z[e]);
      else
        $display("engine %0d: skipped row decodes %0d, column decodes %0d", e, skip_rows[e],
                 skip_cols[e]);
      if (adapt_pass != 0)
        $display("engine %0d: adaptive duty %.1f%% (%0d of %0d lane-cycles), no target", e,
                 pct(lane_on_adapt[e], whole), lane_on_adapt[e], whole);
      $display("engine %0d: %0d stretches of open lane gates, %.1f cycles on average, shortest %0d", e,
               runs[e], (runs[e] > 0) ? real'(lane_on[e]) / runs[e] : 0.0, shortest_run[e]);
      $display("engine %0d: a gate open at most %0d cycles after the engine went idle, limit 16", e,
               close_max[e]);
      if (!cube && pct(lane_on[e], whole) > TARGET_DUTY_PCT) missed = 1;
    end

    // Lane-cycles each gate kind costs a decoded word, over all engines
    decoded = words_power - skipped_power;
    begin
      longint rcv_sum = 0;
      longint proc_sum = 0;
      longint emit_sum = 0;
      longint any_sum = 0;
      for (int e = 0; e < NENG; e++) begin
        rcv_sum += rcv_on[e];
        proc_sum += proc_on[e];
        emit_sum += emit_on[e];
        any_sum += lane_on[e];
      end
      $display("decoded words %0d, skipped %0d, lane-cycles a decoded word: %.1f receive, %.1f process, %.1f emit, %.1f any",
               decoded, skipped_power, real'(rcv_sum) / decoded, real'(proc_sum) / decoded,
               real'(emit_sum) / decoded, real'(any_sum) / decoded);
    end
    $display("all checks passed: bit-exact output, skip counts and idle gates, in all %0d passes",
             (adapt_pass != 0) ? 3 : 2);
    if (missed) $fatal(1, "seed %0d: clock-enable duty above the target of %0d%%", seed, TARGET_DUTY_PCT);
  endtask

  initial begin
    string test_name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME given");

    ekt_stream_widths::set(MPAR);
    ekt_dpi_profile_reset(LLR_WIDTH);
    env = new(bus, probe, LLR_WIDTH, NENG, MPAR, seed);
    env.max_cycles = 100000;
    env.reset();
    fork
      env.run();
    join_none

    if (test_name.len() >= 15 && test_name.substr(0, 14) == "perf_throughput") test_throughput();
    else if (test_name == "perf_power" || test_name == "perf_power_3d") test_power(test_name);
    else $fatal(1, "unknown test %s", test_name);

    $display("TEST PASSED");
    $finish;
  end
endmodule
