// Scoreboard: every output bit and status word against the C model

class perf_expect;
  int number;
  int user;
  int data[$];
  int skip_rows;
  int skip_cols;
  byte info[];
endclass

class perf_scoreboard;
  virtual tb_top_if vif;
  int q;
  int seed;
  perf_source source;
  perf_expect expected[$];

  // Input side
  bit in_frame;
  int accepted;
  perf_frame in_source_frame;

  longint first_in_cycle;

  // Output side
  int out_beat;
  int delivered;
  longint tlast_cycle[$];
  int half_total;
  int failures;
  longint model_skip_rows;
  longint model_skip_cols;
  longint info_errors;
  int info_frames;

  function new(virtual tb_top_if vif, int q, int seed, perf_source source);
    this.vif = vif;
    this.q = q;
    this.seed = seed;
    this.source = source;
  endfunction

  function void clear_results();
    first_in_cycle = -1;
    tlast_cycle.delete();
    half_total = 0;
    failures = 0;
    model_skip_rows = 0;
    model_skip_cols = 0;
    info_errors = 0;
    info_frames = 0;
  endfunction

  function bit quiet();
    return !in_frame && expected.size() == 0 && out_beat == 0;
  endfunction

  // Seen at the falling edge, for the transfers of the next rising edge
  function void check_cycle(longint cycle);
    if (!vif.rst_n) return;
    if (vif.s_axis_tvalid && vif.s_axis_tready) input_beat(cycle);
    if (vif.m_axis_tvalid && vif.m_axis_tready) output_beat(cycle);
  endfunction

  function void input_beat(longint cycle);
    logic [191:0] data = vif.s_axis_tdata;

    if (first_in_cycle < 0) first_in_cycle = cycle;
    if (!in_frame) begin
      in_frame = 1;
      in_source_frame = source.current;
      ekt_dpi_frame_begin(q, int'(vif.s_axis_tuser));
    end
    for (int n = 0; n < 32; n++) ekt_dpi_frame_sample(int'(data[n*q+:6]) & ((1 << q) - 1));
    if (!vif.s_axis_tlast) return;

    begin
      perf_expect exp = new();
      ekt_dpi_frame_end();
      exp.number = accepted++;
      exp.user = ekt_dpi_out_user();
      for (int b = 0; b < ekt_dpi_out_beats(); b++) exp.data.push_back(ekt_dpi_out_data(b));
      for (int h = 1; h <= 16; h += 2) exp.skip_rows += ekt_dpi_frame_skipped(h);
      for (int h = 2; h <= 16; h += 2) exp.skip_cols += ekt_dpi_frame_skipped(h);
      if (in_source_frame != null) exp.info = in_source_frame.info;
      expected.push_back(exp);
      in_frame = 0;
    end
  endfunction

  function void output_beat(longint cycle);
    perf_expect exp;
    bit last_expected;
    int user_expected;

    if (expected.size() == 0)
      $fatal(1, "seed %0d cycle %0d: output beat 0x%08h with no frame outstanding", seed, cycle,
             vif.m_axis_tdata);
    exp = expected[0];
    last_expected = (out_beat == exp.data.size() - 1);
    user_expected = last_expected ? exp.user : 0;
    if (vif.m_axis_tdata !== exp.data[out_beat] || vif.m_axis_tlast !== last_expected ||
        vif.m_axis_tuser !== user_expected) begin
      $display("MISMATCH seed %0d cycle %0d frame %0d beat %0d of %0d", seed, cycle, exp.number,
               out_beat, exp.data.size());
      $display("  expected data 0x%08h last %0d user 0x%08h", exp.data[out_beat], last_expected,
               user_expected);
      $display("  got      data 0x%08h last %0d user 0x%08h", vif.m_axis_tdata, vif.m_axis_tlast,
               vif.m_axis_tuser);
      $fatal(1, "output differs from the C model");
    end

    // Decoded bits against the information that was sent
    if (exp.info.size() != 0) begin
      for (int n = 0; n < 32 && 32 * out_beat + n < exp.info.size(); n++)
        if (vif.m_axis_tdata[n] != exp.info[32*out_beat+n][0]) info_errors++;
    end

    out_beat++;
    if (!last_expected) return;
    void'(expected.pop_front());
    out_beat = 0;
    delivered++;
    tlast_cycle.push_back(cycle);
    half_total += exp.user[4:0];
    failures += exp.user[`EKT_ST_FAIL_BIT];
    model_skip_rows += exp.skip_rows;
    model_skip_cols += exp.skip_cols;
    if (exp.info.size() != 0) info_frames++;
  endfunction
endclass
