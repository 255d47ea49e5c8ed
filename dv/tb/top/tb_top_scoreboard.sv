// Scoreboard of the top-level testbench

class tb_top_scoreboard;
  virtual tb_top_if vif;
  int q;
  int neng;
  int mpar;
  int seed;
  tb_top_regs regs;
  tb_top_expect expected[$];
  tb_top_expect history[$];
  longint cycle;
  int since_reset;
  bit prev_irq;

  // Input side
  bit in_frame;
  int in_profile;
  int in_beats;
  longint in_beat_cycles[$];
  int in_expected_beats;
  int in_s_rows;
  int in_s_cols;
  string in_image;
  int accepted;
  longint last_first_beat[8];
  longint last_commit[8];

  // Output side
  int out_beat;
  int delivered;
  int out_stall;
  int last_delivered_profile;

  int mask_zero_cycles;
  int mask_block_cycles;
  longint last_mask_write;

  // Frames outstanding at the last COUNT_CLEAR: numbers clear_oldest to
  // clear_first_after - 1, the later ones started after it
  int clear_oldest;
  int clear_first_after;

  // Cycles an input frame has been open and an output beat offered, for STATUS
  int in_frame_cycles;
  int out_valid_cycles;
  int errors;
  int max_errors;
  int cover_hits[string];

  function new(virtual tb_top_if vif, int q, int neng, int mpar, int seed);
    this.vif = vif;
    this.q = q;
    this.neng = neng;
    this.mpar = mpar;
    this.seed = seed;
    regs = new(q, neng, mpar);
    since_reset = -1;
    last_delivered_profile = -1;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 1;
    for (int p = 0; p < 8; p++) begin
      last_first_beat[p] = -10;
      last_commit[p] = -10;
    end
  endfunction

  // +max_errors=N lets a debug run print N mismatches before it stops
  function void fail(string what);
    $display("FAILED seed %0d cycle %0d: %s", seed, cycle, what);
    errors++;
    if (errors >= max_errors) $fatal(1, "top-level scoreboard mismatch");
  endfunction

  function void hit(string name);
    if (cover_hits.exists(name)) cover_hits[name]++;
    else cover_hits[name] = 1;
  endfunction

  function int hits(string name);
    return cover_hits.exists(name) ? cover_hits[name] : 0;
  endfunction

  function int outstanding();
    return expected.size() + (in_frame ? 1 : 0);
  endfunction

  // Nothing accepted that is not delivered
  function bit quiet();
    return !in_frame && expected.size() == 0 && out_beat == 0;
  endfunction

  function void handle_reset();
    expected.delete();
    in_frame = 0;
    out_beat = 0;
    out_stall = 0;
    in_frame_cycles = 0;
    out_valid_cycles = 0;
    regs.reset();
    ekt_dpi_profile_reset(q);
    since_reset = -1;
    prev_irq = 0;
    mask_zero_cycles = 0;
    mask_block_cycles = 0;
    last_delivered_profile = -1;
  endfunction

  // The events of the coming edge are taken in a fixed order, which gives the
  // outcomes of requests that meet: the APB access sees the registers of this
  // cycle, a first beat snapshots the profile before a commit of the same edge
  // lands, and writes, commits, clears and interrupt causes apply last.
  function void check_cycle(tb_top_apb_req apb_done, tb_top_frame source_frame);
    bit in_fire;
    bit out_fire;
    int frames_done = 0;
    int fails_done = 0;
    int lenerrs_done = 0;
    int half_counts[16];
    bit [2:0] causes = 0;
    bit irq_now;

    if (!vif.rst_n) begin
      handle_reset();
      return;
    end
    since_reset++;
    for (int n = 0; n < 16; n++) half_counts[n] = 0;

    // Interrupt line
    irq_now = regs.irq_expected();
    if (vif.irq !== irq_now && vif.irq !== prev_irq)
      fail($sformatf("irq: expected %0d, got %0d (IRQ_STATUS %b, IRQ_ENABLE %b)", irq_now, vif.irq,
                     regs.irq_status, regs.irq_enable));
    prev_irq = irq_now;

    in_frame_cycles = in_frame ? in_frame_cycles + 1 : 0;
    out_valid_cycles = vif.m_axis_tvalid ? out_valid_cycles + 1 : 0;

    // APB
    if (vif.s_apb_psel && !vif.s_apb_penable && since_reset == 0) begin
      hit("apb_first_cycle");
      if (vif.s_apb_pwrite) hit("apb_first_cycle_write");
    end
    if (apb_done != null) check_apb(apb_done);

    // Input
    if ((regs.engine_en & ((1 << neng) - 1)) == 0) mask_zero_cycles++;
    else mask_zero_cycles = 0;
    in_fire = vif.s_axis_tvalid && vif.s_axis_tready;

    // First beat in the first cycle after reset
    if (since_reset == 0 && vif.s_axis_tvalid) begin
      if (!in_fire) fail("s_axis_tready low for a first beat in the first cycle after reset");
      if (in_fire && vif.s_enc_axis_tvalid && vif.s_enc_axis_tready) hit("first_cycle_both_beats");
    end
    if (vif.s_axis_tvalid && !in_frame && !in_fire) begin
      if (mask_zero_cycles > 0) begin
        mask_block_cycles++;
        if (mask_block_cycles == 100) hit("first_beat_held_by_mask");
      end
      if (expected.size() >= 3 * neng) hit("all_slots_held");
    end
    if (in_fire) input_beat(source_frame, apb_done);

    // Output
    if (vif.m_axis_tvalid && !vif.m_axis_tready) begin
      out_stall++;
      if (out_stall == 2000) hit("output_stall_2000");
    end else begin
      out_stall = 0;
    end
    out_fire = vif.m_axis_tvalid && vif.m_axis_tready;
    if (out_fire) output_beat(frames_done, fails_done, lenerrs_done, half_counts, causes);

    // Events of this edge
    if (apb_done != null && apb_done.write && !apb_done.slverr) begin
      if (regs.count_clear && frames_done != 0) hit("clear_meets_frame");
      if (regs.count_clear && fails_done != 0 && lenerrs_done != 0) hit("clear_meets_failed_lenerr");
      if ((regs.w1c_mask & causes) != 0) hit("w1c_meets_cause");
      if (regs.count_clear) regs.skip_known = (outstanding() == 0);
    end
    regs.end_cycle(frames_done, fails_done, lenerrs_done, half_counts, causes);
  endfunction

  function void check_apb(tb_top_apb_req req);
    bit expect_err = regs.expect_error(req);
    bit known;
    bit [31:0] value;

    if (req.slverr !== expect_err)
      fail($sformatf("APB %s: PSLVERR expected %0d, got %0d", req.image(), expect_err, req.slverr));
    if (!req.write) begin
      value = regs.read_value(req.addr, quiet(), known);
      if (expect_err) begin
        value = 0;
        known = 1;
      end
      if (known && req.check_data && req.rdata !== value)
        fail($sformatf("APB %s: expected 0x%08h, got 0x%08h", req.image(), value, req.rdata));
      if (vif.m_axis_tvalid && vif.m_axis_tready && vif.m_axis_tlast &&
          (req.addr[11:2] == `EKT_REG_FRAMES >> 2 || req.addr[11:2] == `EKT_REG_IRQ_STATUS >> 2))
        hit("read_meets_frame");
      if (vif.m_axis_tvalid && vif.m_axis_tready && vif.m_axis_tlast && expected.size() != 0 &&
          {req.addr[11:2], 2'b00} == `EKT_REG_HIST_BASE + 12'(4 * (expected[0].half() - 1)))
        hit("read_meets_hist");
    end
    if (!req.write && req.addr[11:2] == `EKT_REG_STATUS >> 2) begin
      if (in_frame_cycles >= 2 && !req.rdata[8])
        fail($sformatf("STATUS 0x%08h: bit 8 clear %0d cycles into an input frame", req.rdata,
                       in_frame_cycles));
      if (out_valid_cycles >= 2 && !req.rdata[9])
        fail($sformatf("STATUS 0x%08h: bit 9 clear with an output beat offered for %0d cycles",
                       req.rdata, out_valid_cycles));
      if (in_frame_cycles >= 2 && out_valid_cycles >= 2) hit("status_in_and_out_frames");
    end
    if (expect_err) hit(req.write ? "apb_write_error" : "apb_read_error");
    if (req.write && !expect_err) begin
      regs.write(req);
      if (req.addr[11:2] == `EKT_REG_ENGINE_EN >> 2) last_mask_write = cycle;
      if (regs.count_clear) begin
        clear_oldest = (expected.size() != 0) ? expected[0].number : accepted;
        clear_first_after = accepted + (in_frame ? 1 : 0);
      end
      for (int p = 0; p < 8; p++) begin
        if (regs.commit_mask[p]) begin
          last_commit[p] = cycle;
          if (last_first_beat[p] == cycle - 1) hit("commit_one_after_first_beat");
          commit_in_flight(p);
        end
      end
    end
  endfunction

  // A commit of profile p that lands while a frame naming p is in flight
  function void commit_in_flight(int p);
    if (in_frame && in_profile == p) begin
      hit("commit_mid_input");
      if (vif.s_axis_tvalid && vif.s_axis_tready && vif.s_axis_tlast) hit("commit_meets_input_last");
    end
    foreach (expected[i]) begin
      if (expected[i].profile_idx == p) hit((i == 0 && out_beat != 0) ? "commit_mid_output" :
                                            "commit_frame_held");
    end
  endfunction

  function void input_beat(tb_top_frame source_frame, tb_top_apb_req apb_done);
    logic [191:0] data = vif.s_axis_tdata;

    if (!in_frame) begin
      tb_top_profile prof;
      int samples;
      in_frame = 1;
      in_profile = vif.s_axis_tuser;
      in_beats = 0;
      in_beat_cycles.delete();
      prof = regs.active[in_profile];
      samples = (128 - prof.s_rows) * (128 - prof.s_cols);
      in_expected_beats = (samples + 31) / 32;
      in_s_rows = prof.s_rows;
      in_s_cols = prof.s_cols;
      in_image = (source_frame != null) ? source_frame.image() : "unknown source frame";
      if (mask_zero_cycles >= 2)
        fail($sformatf("first beat accepted while ENGINE_EN has been 0 for %0d cycles",
                       mask_zero_cycles));
      mask_block_cycles = 0;
      ekt_dpi_frame_begin(q, in_profile);
      last_first_beat[in_profile] = cycle;
      if (since_reset == 0) hit("first_cycle_beat");
      if (regs.commit_mask[in_profile]) hit("commit_meets_first_beat");
      if (last_commit[in_profile] == cycle - 1) hit("commit_one_before_first_beat");
      if (out_beat != 0 && expected.size() >= 3 * neng) hit("refill_during_drain");
      if (prof.s_rows == 48 && prof.s_cols == 48) hit("max_shortening");
      hit($sformatf("code_%0d", prof.code));
    end

    for (int n = 0; n < 32; n++) ekt_dpi_frame_sample(int'(data[n*q+:6]) & ((1 << q) - 1));
    in_beats++;
    in_beat_cycles.push_back(cycle);

    if (vif.s_axis_tlast) begin
      tb_top_expect exp = new();
      int beats;
      ekt_dpi_frame_end();
      exp.number = accepted++;
      exp.profile_idx = in_profile;
      exp.user = ekt_dpi_out_user();
      beats = ekt_dpi_out_beats();
      for (int b = 0; b < beats; b++) exp.data.push_back(ekt_dpi_out_data(b));
      for (int h = 1; h <= 16; h++) begin
        if (h % 2 == 1) exp.skip_rows += ekt_dpi_frame_skipped(h);
        else exp.skip_cols += ekt_dpi_frame_skipped(h);
      end
      exp.source_image = in_image;

      // Skips beyond the wholly shortened words come from the skip rule itself
      if (exp.skip_rows > in_s_rows * ((exp.half() + 1) / 2) ||
          exp.skip_cols > in_s_cols * (exp.half() / 2))
        hit("skip_decoded_word");
      regs.skip_rows += exp.skip_rows;
      regs.skip_cols += exp.skip_cols;
      expected.push_back(exp);
      in_frame = 0;

      if (in_beats == in_expected_beats) hit("length_exact");
      else if (in_beats == 1) hit("length_single");
      else if (in_beats < in_expected_beats) hit("length_early");
      else hit("length_late");
    end
  endfunction

  function void output_beat(ref int frames_done, ref int fails_done, ref int lenerrs_done,
                            ref int half_counts[16], ref bit [2:0] causes);
    tb_top_expect exp;
    bit last_expected;
    int user_expected;

    if (expected.size() == 0)
      fail($sformatf("output beat 0x%08h with no frame outstanding (%0d delivered)",
                     vif.m_axis_tdata, delivered));
    exp = expected[0];
    last_expected = (out_beat == exp.data.size() - 1);
    user_expected = last_expected ? exp.user : 0;

    if (vif.m_axis_tdata !== exp.data[out_beat] || vif.m_axis_tlast !== last_expected ||
        vif.m_axis_tuser !== user_expected)
      fail($sformatf({"frame %0d beat %0d of %0d (%s): expected data 0x%08h last %0d user 0x%08h,",
                      " got data 0x%08h last %0d user 0x%08h"}, exp.number, out_beat,
                     exp.data.size(), exp.source_image, exp.data[out_beat], last_expected,
                     user_expected, vif.m_axis_tdata, vif.m_axis_tlast, vif.m_axis_tuser));
    out_beat++;
    if (!last_expected) return;

    void'(expected.pop_front());
    exp.data.delete();
    history.push_back(exp);
    out_beat = 0;
    delivered++;
    frames_done = 1;
    fails_done = exp.fail();
    lenerrs_done = exp.lenerr();
    if (exp.half() >= 1 && exp.half() <= 16) half_counts[exp.half()-1] = 1;
    causes = {exp.lenerr(), exp.fail(), 1'b1};

    hit(exp.fail() ? "frame_failed" : "frame_converged");
    if (exp.lenerr()) hit("frame_lenerr");
    hit($sformatf("half_%0d", exp.half()));
    if (last_delivered_profile >= 0 && last_delivered_profile != exp.profile_idx)
      hit("profile_switch");
    last_delivered_profile = exp.profile_idx;
  endfunction

  function void report();
    string names[$];
    foreach (cover_hits[name]) names.push_back(name);
    $display("cover points (hits):");
    foreach (names[i]) $display("  %-30s %0d", names[i], cover_hits[names[i]]);
    $display("frames accepted %0d, delivered %0d", accepted, delivered);
  endfunction
endclass
