// Scoreboard of the top-level testbench

// A STATUS read whose bit 9 is judged once a later read shows the next frame
// to leave still decoding
typedef struct {
  longint cycle;
  bit [31:0] value;
  int delivered;
  bit ports_idle;
} tb_top_status_read_t;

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
  int reset_cycles;

  // Input side
  bit in_frame;
  int in_profile;
  int in_beats;
  longint in_beat_cycles[$];
  int in_expected_beats;
  int in_s_rows;
  int in_s_cols;
  int in_code;
  int in_limit;
  bit in_soft;
  string in_image;
  tb_top_profile in_copy;
  int in_samples;
  int in_sample_count;
  longint in_sr;
  int accepted;
  longint last_first_beat[8];
  longint last_commit[8];

  // Output side
  int out_beat;
  int delivered;
  int out_stall;
  int last_delivered_profile;

  // Both output streams: which one the last delivered frame left on (-1
  // none since reset, 0 m_axis, 1 m_soft_axis) and last cycle's TREADYs
  int last_delivered_soft;
  bit hard_ready_before;
  bit soft_ready_before;
  int soft_delivered;

  int mask_zero_cycles;
  int mask_block_cycles;
  longint last_mask_write;

  // Frames outstanding at the last COUNT_CLEAR: numbers clear_oldest to
  // clear_first_after - 1, the later ones started after it
  int clear_oldest;
  int clear_first_after;

  // Cycles the output has been valid, and cycles the present output beat has
  // been offered, which bounds the engine bits' lag at a first beat
  int out_valid_cycles;
  int beat_wait_cycles;

  // Cycles of the last TLAST beat that closed an input frame of two beats or
  // more, and of the last output TLAST beat
  longint last_input_last;
  longint last_output_last;

  // STATUS reads with the output quiet, judged by later engine bits
  tb_top_status_read_t status_reads[$];
  int in_engine;
  bit in_choice_open;
  tb_top_expect in_choice_held[$];
  tb_top_expect in_choice_previous;
  int in_choice_masks[$];
  int in_choice_delivered;
  int in_allowed_engines;
  tb_top_expect last_accepted;
  longint last_first_beat_any;
  bit [31:0] mask_before_write;
  int errors;
  int max_errors;
  int cover_hits[string];

  // Sequence number of the next frame, as ingress counts them from reset,
  // and coefficient updates of a frame whose TLAST beat is still to come
  int seq_next;
  ekt_coef_pkg::ekt_coef_update_t early_updates[$];
  int coef_checked;

  function new(virtual tb_top_if vif, int q, int neng, int mpar, int seed);
    this.vif = vif;
    this.q = q;
    this.neng = neng;
    this.mpar = mpar;
    this.seed = seed;
    regs = new(q, neng, mpar);
    since_reset = -1;
    last_delivered_profile = -1;
    last_delivered_soft = -1;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 1;
    for (int p = 0; p < 8; p++) begin
      last_first_beat[p] = -10;
      last_commit[p] = -10;
    end
    last_mask_write = -10;
    last_first_beat_any = -10;
    mask_before_write = (1 << neng) - 1;
    last_input_last = -10;
    last_output_last = -10;
    ekt_coef_pkg::collect = 1;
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

  // Engine of frame `number` as far as it is known, -1 if not
  function int engine_of(int number);
    foreach (expected[i]) if (expected[i].number == number) return expected[i].engine;
    for (int i = history.size() - 1; i >= 0; i--)
      if (history[i].number == number) return history[i].engine;
    return -1;
  endfunction

  function string flight_image();
    string text = $sformatf("%0d accepted, %0d delivered, in flight:", accepted, delivered);
    foreach (expected[i])
      text = {text, $sformatf(" %0d@%0d", expected[i].number, expected[i].engine)};
    return text;
  endfunction

  // Output beats offered, on either stream
  function bit out_valid();
    return vif.m_axis_tvalid || vif.m_soft_axis_tvalid;
  endfunction

  function bit out_last_fire();
    return vif.m_axis_tvalid && vif.m_axis_tready && vif.m_axis_tlast ||
        vif.m_soft_axis_tvalid && vif.m_soft_axis_tready && vif.m_soft_axis_tlast;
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
    out_valid_cycles = 0;
    beat_wait_cycles = 0;
    last_input_last = -10;
    last_output_last = -10;
    regs.reset();
    ekt_dpi_profile_reset(q);
    since_reset = -1;
    mask_zero_cycles = 0;
    mask_block_cycles = 0;
    last_delivered_profile = -1;
    last_delivered_soft = -1;
    status_reads.delete();
    last_accepted = null;
    last_mask_write = -10;
    mask_before_write = (1 << neng) - 1;
    seq_next = 0;
    early_updates.delete();
    ekt_coef_pkg::clear();
  endfunction

  // The events of the coming edge are taken in a fixed order, which gives the
  // outcomes of requests that meet: the APB access sees the registers of this
  // cycle, a first beat snapshots the profile before a commit of the same edge
  // lands, and writes, commits, clears and interrupt causes apply last.
  function void check_cycle(tb_top_apb_req apb_done, tb_top_frame source_frame);
    bit in_fire;
    bit out_fire;
    bit soft_fire;
    int frames_done = 0;
    int fails_done = 0;
    int lenerrs_done = 0;
    int half_counts[16];
    bit [2:0] causes = 0;
    bit irq_now;

    // irq is low from the first edge of a reset
    if (!vif.rst_n) begin
      if (reset_cycles > 0 && vif.irq !== 1'b0)
        fail($sformatf("irq: expected 0 in cycle %0d of a reset, got %0d", reset_cycles + 1,
                       vif.irq));
      if (reset_cycles == 0 && ekt_coef_pkg::division_pending()) hit("reset_mid_division");
      reset_cycles++;
      handle_reset();
      hard_ready_before = vif.m_axis_tready;
      soft_ready_before = vif.m_soft_axis_tready;
      return;
    end
    reset_cycles = 0;
    since_reset++;
    for (int n = 0; n < 16; n++) half_counts[n] = 0;

    // Interrupt line, in the same cycle as the registers
    irq_now = regs.irq_expected();
    if (vif.irq !== irq_now)
      fail($sformatf("irq: expected %0d, got %0d (IRQ_STATUS %b, IRQ_ENABLE %b)", irq_now, vif.irq,
                     regs.irq_status, regs.irq_enable));

    out_valid_cycles = out_valid() ? out_valid_cycles + 1 : 0;
    beat_wait_cycles = out_valid() ? beat_wait_cycles + 1 : 0;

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
    coef_cycle();

    // Output
    if (vif.m_axis_tvalid && !vif.m_axis_tready || vif.m_soft_axis_tvalid && !vif.m_soft_axis_tready)
    begin
      out_stall++;
      if (out_stall == 2000) hit("output_stall_2000");
    end else begin
      out_stall = 0;
    end
    check_offer();
    out_fire = vif.m_axis_tvalid && vif.m_axis_tready;
    soft_fire = vif.m_soft_axis_tvalid && vif.m_soft_axis_tready;
    if (out_fire || soft_fire) begin
      output_beat(soft_fire, frames_done, fails_done, lenerrs_done, half_counts, causes);
      beat_wait_cycles = 0;
    end
    hard_ready_before = vif.m_axis_tready;
    soft_ready_before = vif.m_soft_axis_tready;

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
      if (out_last_fire() &&
          (req.addr[11:2] == `EKT_REG_FRAMES >> 2 || req.addr[11:2] == `EKT_REG_IRQ_STATUS >> 2))
        hit("read_meets_frame");
      if (out_last_fire() && expected.size() != 0 &&
          {req.addr[11:2], 2'b00} == `EKT_REG_HIST_BASE + 12'(4 * (expected[0].half() - 1)))
        hit("read_meets_hist");
    end
    if (!req.write && req.addr[11:2] == `EKT_REG_STATUS >> 2) check_status(req.rdata);
    if (expect_err) hit(req.write ? "apb_write_error" : "apb_read_error");
    if (req.write && !expect_err) begin
      if (req.addr[11:2] == `EKT_REG_ENGINE_EN >> 2) begin
        last_mask_write = cycle;
        mask_before_write = regs.engine_en;
      end
      regs.write(req);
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
    if (regs.staging[p].adapt != regs.active[p].adapt) adapt_flip_in_flight(p);
    if (in_frame && in_profile == p) begin
      hit("commit_mid_input");
      if (vif.s_axis_tvalid && vif.s_axis_tready && vif.s_axis_tlast) hit("commit_meets_input_last");
    end
    foreach (expected[i]) begin
      if (expected[i].profile_idx == p) hit((i == 0 && out_beat != 0) ? "commit_mid_output" :
                                            "commit_frame_held");
    end
  endfunction

  // A commit that changes ADAPT of profile p while a frame naming p is in flight
  function void adapt_flip_in_flight(int p);
    if (in_frame && in_profile == p) hit("adapt_flip_mid_input");
    foreach (expected[i]) begin
      if (expected[i].profile_idx == p)
        hit((i == 0 && out_beat != 0) ? "adapt_flip_mid_output" : "adapt_flip_frame_held");
    end
  endfunction

  function void input_beat(tb_top_frame source_frame, tb_top_apb_req apb_done);
    logic [`EKT_TB_IN_DATA_W-1:0] data = vif.s_axis_tdata;
    int beat_samples = ekt_stream_widths::in_samples;

    if (!in_frame) begin
      tb_top_profile prof;
      int samples;
      in_frame = 1;
      in_profile = vif.s_axis_tuser;
      in_beats = 0;
      in_beat_cycles.delete();
      prof = regs.active[in_profile];
      samples = prof.samples();
      in_expected_beats = ekt_stream_widths::in_beats(samples);
      in_s_rows = prof.s_rows;
      in_s_cols = prof.s_cols;
      in_code = prof.code;
      in_limit = prof.limit;
      in_soft = prof.soft_export;
      in_image = (source_frame != null) ? source_frame.image() : "unknown source frame";
      in_copy = prof.clone();
      in_samples = samples;
      in_sample_count = 0;
      in_sr = 0;
      if (regs.commit_mask[in_profile] && regs.staging[in_profile].adapt != prof.adapt)
        hit("adapt_flip_meets_first_beat");
      if (mask_zero_cycles >= 1)
        fail($sformatf("first beat accepted while ENGINE_EN has been 0 for %0d cycles",
                       mask_zero_cycles));
      mask_block_cycles = 0;
      engine_choice_begin();
      ekt_dpi_frame_begin(q, in_profile);
      last_first_beat[in_profile] = cycle;
      if (since_reset == 0) hit("first_cycle_beat");
      if (regs.commit_mask[in_profile]) hit("commit_meets_first_beat");
      if (last_commit[in_profile] == cycle - 1) hit("commit_one_before_first_beat");
      if (out_beat != 0 && expected.size() >= 3 * neng) hit("refill_during_drain");
      if (prof.s_rows == 48 && prof.s_cols == 48) hit("max_shortening");
      if (prof.cube() && prof.s_rows == 12 && prof.s_cols == 12) hit("cube_max_shortening");
      hit($sformatf("code_%0d", prof.code));
    end

    // The model counts beats of 32 samples, so the padding of an exact last
    // beat is left out. It could otherwise read a wide beat as a length error.
    if (vif.s_axis_tlast && in_beats + 1 == in_expected_beats)
      beat_samples = in_samples - in_beats * ekt_stream_widths::in_samples;
    for (int n = 0; n < ekt_stream_widths::in_samples; n++) begin
      int sample = int'(data[n*q+:6]) & ((1 << q) - 1);
      if (n < beat_samples) ekt_dpi_frame_sample(sample);
      if (in_sample_count < in_samples) begin
        in_sr += sample & ((1 << (q - 1)) - 1);
        in_sample_count++;
      end
    end
    in_beats++;
    in_beat_cycles.push_back(cycle);

    if (vif.s_axis_tlast) begin
      tb_top_expect exp = new();
      int beats;
      bit soft_vmax = 0;
      ekt_dpi_frame_end();
      exp.number = accepted++;
      exp.profile_idx = in_profile;
      exp.user = ekt_dpi_out_user();
      exp.exported = in_soft;
      exp.code = in_code;
      exp.s_rows = in_s_rows;
      exp.s_cols = in_s_cols;
      exp.limit = in_limit;
      if (ekt_dpi_frame_export() != int'(in_soft))
        fail($sformatf("testbench: model copy of profile %0d has EXPORT %0d, register model %0d",
                       in_profile, ekt_dpi_frame_export(), in_soft));
      if (in_soft) begin
        beats = ekt_stream_widths::model_soft_beats();
        for (int b = 0; b < beats; b++) begin
          logic [`EKT_TB_SOFT_W-1:0] beat_data = ekt_stream_widths::model_soft_beat(b);
          exp.soft_data.push_back(beat_data);
          if (in_code == `EKT_CODE_3D)
            for (int n = 0; n < ekt_stream_widths::soft_pos; n++)
              if (int'(beat_data[8*n+:`EKT_SB_MAG_W]) == (1 << q) - 1) soft_vmax = 1;
        end
        if (soft_vmax) exp.covers.push_back("cube_soft_vmax");
      end else begin
        beats = ekt_stream_widths::model_out_beats();
        for (int b = 0; b < beats; b++) exp.data.push_back(ekt_stream_widths::model_out_beat(b));
      end
      // Cube X skips count with the rows, Y with the columns and Z on their own
      for (int h = 1; h <= 16; h++) begin
        if (in_code == `EKT_CODE_3D) begin
          if (h % 3 == 1) exp.skip_rows += ekt_dpi_frame_skipped(h);
          else if (h % 3 == 2) exp.skip_cols += ekt_dpi_frame_skipped(h);
          else exp.skip_z += ekt_dpi_frame_skipped(h);
        end else if (h % 2 == 1) begin
          exp.skip_rows += ekt_dpi_frame_skipped(h);
        end else begin
          exp.skip_cols += ekt_dpi_frame_skipped(h);
        end
      end
      exp.source_image = in_image;
      coef_expect(exp);
      exp.engine = in_engine;
      exp.choice_open = in_choice_open;
      exp.choice_held = in_choice_held;
      exp.choice_previous = in_choice_previous;
      exp.choice_masks = in_choice_masks;
      exp.choice_delivered = in_choice_delivered;
      exp.allowed_engines = in_allowed_engines;
      check_allowed(exp);
      last_accepted = exp;

      // Skips beyond the wholly shortened words come from the skip rule itself
      if (in_code == `EKT_CODE_3D) cube_skip_covers(exp);
      else if (exp.skip_rows > in_s_rows * ((exp.half() + 1) / 2) ||
               exp.skip_cols > in_s_cols * (exp.half() / 2))
        hit("skip_decoded_word");
      regs.skip_rows += exp.skip_rows;
      regs.skip_cols += exp.skip_cols;
      regs.skip_z += exp.skip_z;
      expected.push_back(exp);
      in_frame = 0;
      if (in_beats > 1) last_input_last = cycle;

      if (in_beats == in_expected_beats) hit("length_exact");
      else if (in_beats == 1) hit("length_single");
      else if (in_beats < in_expected_beats) hit("length_early");
      else hit("length_late");
      if (exp.adapt && in_beats != in_expected_beats)
        exp.covers.push_back((in_beats == 1) ? "adapt_length_single" :
                             (in_beats < in_expected_beats) ? "adapt_length_early" :
                             "adapt_length_late");

      // Updates seen before a late TLAST beat
      while (early_updates.size() != 0) coef_match(exp, early_updates.pop_front());
    end
  endfunction

  // Wholly shortened cube lines of each pass: X-lines at y < s_y, Y-lines at
  // x < s_x and Z-lines at either, in every plane for X and Y
  function void cube_skip_covers(tb_top_expect exp);
    int x_passes = (exp.half() + 2) / 3;
    int y_passes = (exp.half() + 1) / 3;
    int z_passes = exp.half() / 3;
    int z_whole = 1024 - (32 - in_s_rows) * (32 - in_s_cols);
    if (exp.skip_rows > 16 * in_s_rows * x_passes) exp.covers.push_back("cube_skip_x");
    if (exp.skip_cols > 16 * in_s_cols * y_passes) exp.covers.push_back("cube_skip_y");
    if (exp.skip_z > z_whole * z_passes) exp.covers.push_back("cube_skip_z");
    exp.covers.push_back(exp.fail() ? "cube_frame_failed" : "cube_frame_converged");
    exp.covers.push_back((exp.half() < exp.passes()) ? "cube_stop_early" : "cube_stop_limit");
    exp.covers.push_back($sformatf("cube_half_%0d", exp.half()));
    if (in_soft) exp.covers.push_back("cube_soft_frame");
    if (in_copy.adapt) exp.covers.push_back("cube_adapt_frame");
    if (in_beats != in_expected_beats) exp.covers.push_back("cube_lenerr");
  endfunction

  // A(h) of the frame just decoded by the model, for h = 1 to HALF. The
  // model's S_R must be the sum of the magnitudes that we counted ourselves,
  // and each A(h) the rule of the algorithm chapter applied to the model's
  // own S_C and N_B, with the profile copy taken at the first beat.
  function void coef_expect(tb_top_expect exp);
    int sr = ekt_dpi_frame_sr();
    exp.seq = seq_next;
    exp.adapt = in_copy.adapt;
    seq_next = (seq_next + 1) % (1 << `EKT_SEQ_W);
    if (longint'(sr) != in_sr)
      fail($sformatf("testbench: frame %0d has S_R %0d in the model, %0d from its samples",
                     exp.number, sr, in_sr));
    for (int h = 1; h <= exp.half(); h++) begin
      int a = (h >= 16) ? 16 : h + 1;
      int table_coef = 8 * in_copy.alpha[a];
      int want = table_coef;
      int got = ekt_dpi_frame_coef(h);
      if (exp.adapt && h >= 2) begin
        longint estimate = longint'(ekt_dpi_frame_sc(h - 1)) +
            longint'(ekt_dpi_frame_nb(h - 1)) * in_copy.beta[h];
        if (estimate == 0) begin
          exp.covers.push_back("adapt_estimate_zero");
        end else begin
          longint quotient = longint'(table_coef) * sr / estimate;
          want = (quotient > `EKT_COEF_MAX) ? `EKT_COEF_MAX : int'(quotient);
          if (quotient > `EKT_COEF_MAX) exp.covers.push_back("adapt_coef_clamp");
        end
        if (table_coef == 0) exp.covers.push_back("adapt_alpha_zero");
      end
      if (got != want)
        fail($sformatf("testbench: frame %0d A(%0d) is %0d in the model, its sums give %0d",
                       exp.number, h, got, want));
      exp.coef.push_back(got);
    end
    if (!exp.adapt) return;
    exp.covers.push_back("adapt_frame");
    exp.covers.push_back($sformatf("adapt_code_%0d", in_code));
    if (in_s_rows == 48 && in_s_cols == 48) exp.covers.push_back("adapt_max_shortening");
    if (in_soft) exp.covers.push_back("adapt_soft_frame");
    if (exp.half() == 16) exp.covers.push_back("adapt_half_16");
    exp.covers.push_back((exp.half() < exp.passes()) ? "adapt_stop_early" : "adapt_stop_limit");
  endfunction

  // Updates of A handed over by the bound checkers since the last cycle
  function void coef_cycle();
    while (ekt_coef_pkg::covers.size() != 0) hit(ekt_coef_pkg::covers.pop_front());
    while (ekt_coef_pkg::updates.size() != 0) coef_update(ekt_coef_pkg::updates.pop_front());
  endfunction

  function void coef_update(ekt_coef_pkg::ekt_coef_update_t update);
    foreach (expected[i]) begin
      if (expected[i].seq == update.seq) begin
        coef_match(expected[i], update);
        return;
      end
    end
    if (in_frame && update.seq == seq_next) begin
      early_updates.push_back(update);
      return;
    end
    fail($sformatf({"A check: %s context %0d gives A = %0d for half-iteration %0d of sequence",
                    " number %0d, which no frame in flight has (%s)"}, update.unit, update.ctx,
                   update.value, update.half, update.seq, flight_image()));
  endfunction

  function void coef_match(tb_top_expect exp, ekt_coef_pkg::ekt_coef_update_t update);
    int half = exp.coef_updates + 1;
    string where = $sformatf("sequence number %0d, %s context %0d, ADAPT %0d, profile %0d",
                             exp.seq, update.unit, update.ctx, exp.adapt, exp.profile_idx);
    if (exp.coef_updates == 0) begin
      exp.coef_unit = update.unit;
      exp.coef_ctx  = update.ctx;
    end else if (update.unit != exp.coef_unit || update.ctx != exp.coef_ctx) begin
      fail($sformatf("A check, frame %0d: updates from %s context %0d and then %s", exp.number,
                     exp.coef_unit, exp.coef_ctx, where));
    end
    exp.coef_updates++;
    coef_checked++;
    if (update.half != half)
      fail($sformatf("A check, frame %0d half %0d: update %0d of the frame, expected half %0d (%s)",
                     exp.number, update.half, half, half, where));
    else if (half > exp.coef.size())
      fail($sformatf("A check, frame %0d half %0d: the model stops at HALF %0d, got A = %0d (%s)",
                     exp.number, half, exp.half(), update.value, where));
    else if (update.value != exp.coef[half-1])
      fail($sformatf("A check, frame %0d half %0d: expected %0d, got %0d (%s, %s)", exp.number,
                     half, exp.coef[half-1], update.value, where, exp.source_image));
  endfunction

  // Engine choice at a first beat. A single possible engine is known at once.
  // Otherwise the held frames, the last frame chosen and the mask are kept,
  // and the choice is checked once STATUS has placed every one of them.
  function void engine_choice_begin();
    int single;
    in_choice_masks.delete();
    if (cycle - last_mask_write <= 1) in_choice_masks.push_back(int'(mask_before_write));
    in_choice_masks.push_back(int'(regs.engine_en));
    in_allowed_engines = int'(regs.engine_en);
    if (cycle == last_mask_write) in_allowed_engines |= int'(mask_before_write);
    single = in_choice_masks[0];
    foreach (in_choice_masks[i]) if (in_choice_masks[i] != single) single = 0;
    in_engine = -1;
    if (neng == 1) in_engine = 0;
    else if ($countones(single) == 1) in_engine = $clog2(single);
    in_choice_held = expected;
    in_choice_previous = last_accepted;
    in_choice_delivered = delivered;
    in_choice_open = (neng > 1 && out_beat == 0 && cycle - last_first_beat_any >= 3);
    last_first_beat_any = cycle;
  endfunction

  // Enabled engine with a free slot holding the fewest frames, ties broken
  // round robin from the engine after the one that took the previous first
  // beat; -1 if none
  function int choose_engine(int mask, int held[], int previous);
    int best = -1;
    for (int step = 1; step <= neng; step++) begin
      int e = (previous + step) % neng;
      if (mask[e] && held[e] < 3 && (best < 0 || held[e] < held[best])) best = e;
    end
    return best;
  endfunction

  function bit holds(tb_top_expect frames[$], tb_top_expect frame);
    foreach (frames[i]) if (frames[i] == frame) return 1;
    return 0;
  endfunction

  // From the cycle after an ENGINE_EN write, no frame goes to an engine
  // that the new mask disables
  function void check_allowed(tb_top_expect frame);
    if (frame.engine >= 0 && !frame.allowed_engines[frame.engine])
      fail($sformatf("frame %0d went to engine %0d, which ENGINE_EN 0x%0h disables", frame.number,
                     frame.engine, frame.allowed_engines));
  endfunction

  // Called while every frame of `decoding` is known to be decoding, so every
  // frame held at the first beat that is still among them held its slot then
  function void check_choice(tb_top_expect frame, tb_top_expect decoding[$]);
    int held[] = new[neng];
    int previous = -1;
    bit fewest_ok = 0;
    bit matched = 0;
    bit tie_above_lowest = 0;
    string held_image = "";

    if (frame.engine < 0) return;
    if (delivered != frame.choice_delivered) begin
      frame.choice_open = 0;
      return;
    end
    foreach (frame.choice_held[i]) begin
      if (!holds(decoding, frame.choice_held[i])) begin
        frame.choice_open = 0;
        return;
      end
      if (frame.choice_held[i].engine < 0) return;
      held[frame.choice_held[i].engine]++;
    end
    if (frame.choice_previous != null) begin
      if (frame.choice_previous.engine < 0 && holds(expected, frame.choice_previous)) return;
      previous = frame.choice_previous.engine;
    end
    frame.choice_open = 0;
    foreach (held[e]) held_image = {held_image, $sformatf(" %0d", held[e])};

    foreach (frame.choice_masks[m]) begin
      int mask = frame.choice_masks[m];
      int fewest = 4;
      int lowest = -1;
      int tied = 0;
      for (int e = 0; e < neng; e++) if (mask[e] && held[e] < fewest) fewest = held[e];
      for (int e = 0; e < neng; e++) begin
        if (mask[e] && held[e] == fewest && fewest < 3) begin
          if (lowest < 0) lowest = e;
          tied++;
          if (e == frame.engine) fewest_ok = 1;
        end
      end
      if (previous >= 0 && choose_engine(mask, held, previous) == frame.engine) begin
        matched = 1;
        if (tied >= 2 && frame.engine != lowest) tie_above_lowest = 1;
      end
    end

    if (!fewest_ok)
      fail($sformatf({"frame %0d went to engine %0d, not an enabled engine holding the fewest",
                      " frames (held%s, ENGINE_EN 0x%0h)"}, frame.number, frame.engine,
                     held_image, frame.choice_masks[$]));
    else if (previous >= 0 && !matched)
      fail($sformatf({"frame %0d went to engine %0d, but the round robin from engine %0d gives",
                      " engine %0d (held%s, ENGINE_EN 0x%0h)"}, frame.number, frame.engine,
                     previous, choose_engine(frame.choice_masks[$], held, previous), held_image,
                     frame.choice_masks[$]));
    if (previous >= 0 && matched) hit("engine_choice_checked");
    if (tie_above_lowest) hit("engine_choice_round_robin");
  endfunction

  // A STATUS read. Bit 8 follows the input port in the same cycle, and bit 9
  // is set with every output beat offered and clear while no accepted frame
  // waits to leave. An engine bit can only come from a frame whose TLAST beat
  // was accepted and which has not started to leave (we allow the engine bits
  // a cycle of lag at the first output beat), and when there are as many
  // engine bits as such frames, each of them is decoding on an engine of its
  // own.
  function void check_status(bit [31:0] value);
    int engines = value & ((1 << neng) - 1);
    int known = 0;
    int unknown = 0;
    bit out_quiet = !out_valid() && out_beat == 0;
    bit egress_empty = out_quiet && expected.size() == 0;
    tb_top_expect decoding[$];
    tb_top_expect unplaced;
    tb_top_status_read_t read;

    if ((value & ~(32'h300 | ((1 << neng) - 1))) != 0)
      fail($sformatf("STATUS 0x%08h: reserved bits set", value));

    // Bit 8 from the cycle after a first beat up to the TLAST beat
    if (value[8] !== in_frame)
      fail($sformatf("STATUS 0x%08h: bit 8 %0d, expected %0d (%s)", value, value[8], in_frame,
                     in_frame ? $sformatf("input frame open, %0d beats accepted", in_beats) :
                     "no input frame open"));

    // Bit 9 with an output beat offered, clear with nothing to send
    if (out_valid() && !value[9])
      fail($sformatf("STATUS 0x%08h: bit 9 clear with an output beat offered for %0d cycles",
                     value, out_valid_cycles));
    if (egress_empty && value[9])
      fail($sformatf("STATUS 0x%08h: bit 9 set with no frame left to deliver (%0d delivered)",
                     value, delivered));

    if (in_frame && out_valid()) hit("status_in_and_out_frames");
    if (in_frame && egress_empty) hit("status_input_frame_only");
    if (!in_frame && out_valid()) hit("status_output_frame_only");

    // Reads in the cycles where the two bits change
    if (!in_frame && vif.s_axis_tvalid && vif.s_axis_tready && !vif.s_axis_tlast)
      hit("status_meets_first_beat");
    if (in_frame && in_beats == 1 && last_first_beat_any == cycle - 1)
      hit("status_after_first_beat");
    if (in_frame && vif.s_axis_tvalid && vif.s_axis_tready && vif.s_axis_tlast)
      hit("status_meets_input_last");
    if (!in_frame && last_input_last == cycle - 1) hit("status_after_input_last");
    if (out_valid() && out_beat == 0 && beat_wait_cycles == 1)
      hit("status_meets_output_first");
    if (egress_empty && last_output_last == cycle - 1) hit("status_after_output_last");

    // Frames that may be decoding
    foreach (expected[i]) begin
      if (i == 0 && (out_beat != 0 || beat_wait_cycles >= 2)) continue;
      decoding.push_back(expected[i]);
      if (expected[i].engine >= 0) known |= 1 << expected[i].engine;
      else begin
        unknown++;
        unplaced = expected[i];
      end
    end
    if ($countones(engines) > decoding.size())
      fail($sformatf("STATUS 0x%08h: %0d engines decoding with %0d frames that can be", value,
                     $countones(engines), decoding.size()));
    else if (unknown == 0 && (engines & ~known) != 0)
      fail($sformatf("STATUS 0x%08h: engines 0x%0h decoding, but the frames in flight are on 0x%0h",
                     value, engines, known));
    else if (decoding.size() != 0 && $countones(engines) == decoding.size())
      every_frame_decoding(value, engines, decoding, unknown, unplaced);

    if (out_quiet) begin
      read.cycle = cycle;
      read.value = value;
      read.delivered = delivered;
      read.ports_idle = !in_frame && decoding.size() != 0;
      status_reads.push_back(read);
      if (status_reads.size() > 256) void'(status_reads.pop_front());
    end
  endfunction

  function void every_frame_decoding(bit [31:0] value, int engines, tb_top_expect decoding[$],
                                     int unknown, tb_top_expect unplaced);
    int placed = 0;
    foreach (decoding[i]) begin
      int e = decoding[i].engine;
      if (e < 0) continue;
      if (!engines[e] || placed[e])
        fail($sformatf({"STATUS 0x%08h: frame %0d is on engine %0d, but %0d frames and %0d",
                        " engine bits"}, value, decoding[i].number, e, decoding.size(),
                       $countones(engines)));
      placed |= 1 << e;
    end
    if (unknown == 1) begin
      unplaced.engine = $clog2(engines & ~placed);
      check_allowed(unplaced);
    end
    if (unknown <= 1) hit("engine_status_matched");

    // Egress cannot have held the next frame while it was still decoding. The
    // read a cycle back is the latest one judged, because an engine bit may
    // lag by a cycle.
    if (decoding[0] == expected[0]) begin
      while (status_reads.size() != 0 && status_reads[0].cycle <= cycle - 1) begin
        tb_top_status_read_t read = status_reads.pop_front();
        if (read.delivered != delivered) continue;
        if (read.value[9])
          fail($sformatf({"STATUS 0x%08h at cycle %0d: bit 9 set while frame %0d, next to leave,",
                          " was still decoding"}, read.value, read.cycle, expected[0].number));
        else if (read.ports_idle) hit("status_ports_idle_decoding");
      end
    end

    foreach (decoding[i]) if (decoding[i].choice_open) check_choice(decoding[i], decoding);
  endfunction

  // A beat offered on a stream other than the one of the next frame to leave,
  // or with no frame to leave, breaks the order over both streams
  function void check_offer();
    bit hard_valid = vif.m_axis_tvalid;
    bit soft_valid = vif.m_soft_axis_tvalid;
    tb_top_expect head;

    if (hard_valid && soft_valid)
      fail($sformatf("m_axis and m_soft_axis TVALID both high (%s)", flight_image()));
    if (!hard_valid && !soft_valid) return;
    if (expected.size() == 0) begin
      fail($sformatf("%s beat offered with no frame outstanding (%0d delivered)",
                     soft_valid ? "m_soft_axis" : "m_axis", delivered));
      return;
    end
    head = expected[0];
    if (soft_valid != head.exported)
      fail($sformatf({"%s beat offered while frame %0d, next to leave on %s, has %0d of %0d",
                      " beats accepted (%s)"}, soft_valid ? "m_soft_axis" : "m_axis", head.number,
                     head.stream(), out_beat, head.beats(), head.source_image));

    // A TLAST beat waiting on one stream while the other is ready and the
    // next frame, already accepted, leaves there
    if (expected.size() >= 2 && expected[1].exported != head.exported) begin
      if (soft_valid && vif.m_soft_axis_tlast && !vif.m_soft_axis_tready && vif.m_axis_tready)
        hit("soft_last_waits_hard_ready");
      if (hard_valid && vif.m_axis_tlast && !vif.m_axis_tready && vif.m_soft_axis_tready)
        hit("hard_last_waits_soft_ready");
    end
    if ((soft_valid && vif.m_soft_axis_tlast || hard_valid && vif.m_axis_tlast) &&
        !hard_ready_before && !soft_ready_before && vif.m_axis_tready && vif.m_soft_axis_tready)
      hit("both_ready_rise_at_last");
  endfunction

  // First soft byte that differs, as position, row and column of the frame
  function string soft_mismatch(tb_top_expect exp, logic [`EKT_TB_SOFT_W-1:0] got);
    logic [`EKT_TB_SOFT_W-1:0] want = exp.soft_data[out_beat];
    int width = ((exp.code == 0) ? 106 : (exp.code == 1) ? 113 : (exp.code == 2) ? 120 : 26) -
        exp.s_cols;
    int plane_size = (26 - exp.s_rows) * width;
    int differ = 0;
    int first = -1;
    for (int n = 0; n < ekt_stream_widths::soft_pos; n++) begin
      if (got[8*n+:8] !== want[8*n+:8]) begin
        differ++;
        if (first < 0) first = n;
      end
    end
    if (first < 0) return "";
    begin
      int position = out_beat * ekt_stream_widths::soft_pos + first;
      logic [7:0] a = want[8*first+:8];
      logic [7:0] b = got[8*first+:8];
      string place = exp.cube() ?
          $sformatf("x %0d, y %0d, z %0d", exp.s_cols + position % width,
                    exp.s_rows + (position % plane_size) / width, position / plane_size) :
          $sformatf("row %0d, column %0d", exp.s_rows + position / width,
                    exp.s_cols + position % width);
      return $sformatf({"position %0d (%s) expected 0x%02h (D %0d SIGN %0d MAG %0d),",
                        " got 0x%02h (D %0d SIGN %0d MAG %0d), %0d of %0d bytes differ"}, position,
                       place, a,
                       a[`EKT_SB_D_BIT], a[`EKT_SB_SIGN_BIT], a[`EKT_SB_MAG_W-1:0], b,
                       b[`EKT_SB_D_BIT], b[`EKT_SB_SIGN_BIT], b[`EKT_SB_MAG_W-1:0], differ,
                       ekt_stream_widths::soft_pos);
    end
  endfunction

  function void output_beat(bit on_soft, ref int frames_done, ref int fails_done,
                            ref int lenerrs_done, ref int half_counts[16], ref bit [2:0] causes);
    tb_top_expect exp;
    bit last_expected;
    int user_expected;
    bit got_last = on_soft ? vif.m_soft_axis_tlast : vif.m_axis_tlast;
    logic [31:0] got_user = on_soft ? vif.m_soft_axis_tuser : vif.m_axis_tuser;

    if (expected.size() == 0) begin
      fail($sformatf("%s beat accepted with no frame outstanding (%0d delivered)",
                     on_soft ? "m_soft_axis" : "m_axis", delivered));
      return;
    end
    exp = expected[0];
    if (on_soft != exp.exported) begin
      fail($sformatf("frame %0d beat %0d of %0d accepted on %s, but its profile copy sends it on %s",
                     exp.number, out_beat, exp.beats(), on_soft ? "m_soft_axis" : "m_axis",
                     exp.stream()));
      return;
    end
    last_expected = (out_beat == exp.beats() - 1);
    user_expected = last_expected ? exp.user : 0;

    if (on_soft) begin
      string diff = soft_mismatch(exp, vif.m_soft_axis_tdata);
      if (diff != "" || got_last !== last_expected || got_user !== user_expected)
        fail($sformatf({"exported frame %0d beat %0d of %0d (%s, HALF %0d): expected last %0d",
                        " user 0x%08h, got last %0d user 0x%08h%s%s"}, exp.number, out_beat,
                       exp.beats(), exp.source_image, exp.half(), last_expected, user_expected,
                       got_last, got_user, (diff != "") ? ", " : "", diff));
    end else if (vif.m_axis_tdata !== exp.data[out_beat] || got_last !== last_expected ||
                 got_user !== user_expected) begin
      fail($sformatf({"frame %0d beat %0d of %0d (%s): expected data 0x%08h last %0d user 0x%08h,",
                      " got data 0x%08h last %0d user 0x%08h"}, exp.number, out_beat,
                     exp.data.size(), exp.source_image, exp.data[out_beat], last_expected,
                     user_expected, vif.m_axis_tdata, got_last, got_user));
    end
    out_beat++;
    if (!last_expected) return;

`ifndef EKT_NETLIST_NENG
    if (exp.coef_updates != exp.half())
      fail($sformatf("A check, frame %0d: %0d updates of A before its TLAST beat, HALF %0d (sequence number %0d)",
                     exp.number, exp.coef_updates, exp.half(), exp.seq));
`endif
    foreach (exp.covers[i]) hit(exp.covers[i]);
    void'(expected.pop_front());
    status_reads.delete();
    last_output_last = cycle;
    exp.data.delete();
    exp.soft_data.delete();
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
    if (exp.exported) soft_delivered_covers(exp);
    if (last_delivered_soft == 0 && exp.exported) hit("hard_then_soft");
    if (last_delivered_soft == 1 && !exp.exported) hit("soft_then_hard");
    last_delivered_soft = exp.exported;
  endfunction

  function void soft_delivered_covers(tb_top_expect exp);
    soft_delivered++;
    hit("soft_frame");
    hit($sformatf("soft_code_%0d", exp.code));
    if (exp.half() < exp.passes()) hit("soft_stop_early");
    else hit("soft_stop_limit");
    if (exp.half() == 16) hit("soft_half_16");
    if (exp.fail()) hit("soft_frame_failed");
    if (exp.lenerr()) hit("soft_lenerr");
    if (exp.s_rows == 48 && exp.s_cols == 48) hit("soft_max_shortening");
  endfunction

  function void report();
    string names[$];
    foreach (cover_hits[name]) names.push_back(name);
    $display("cover points (hits):");
    foreach (names[i]) $display("  %-30s %0d", names[i], cover_hits[names[i]]);
    $display("frames accepted %0d, delivered %0d, %0d of them on m_soft_axis", accepted, delivered,
             soft_delivered);
    $display("coefficient updates matched with the model: %0d", coef_checked);
  endfunction
endclass
