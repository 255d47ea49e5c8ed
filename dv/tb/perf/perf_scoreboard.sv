// Scoreboard: every output beat and status word against the C model

class perf_expect;
  int number;
  int user;
  bit exported;
  bit [`EKT_TB_OUT_W-1:0] data[$];
  logic [`EKT_TB_SOFT_W-1:0] soft_data[$];
  int skip_rows;
  int skip_cols;
  int skip_z;
  int words;
  byte info[];
endclass

class perf_scoreboard;
  virtual tb_top_if vif;
  int q;
  int seed;
  perf_source source;
  perf_expect expected[$];
  int profile_code[8];

  // Input side
  bit in_frame;
  int in_code;
  int accepted;
  perf_frame in_source_frame;

  longint first_in_cycle;
  int in_sample_count;

  // Output side
  int out_beat;
  int delivered;
  int delivered_soft;
  longint tlast_cycle[$];
  int half_total;
  int failures;
  longint model_skip_rows;
  longint model_skip_cols;
  longint model_skip_z;
  longint model_words;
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
    model_skip_z = 0;
    model_words = 0;
    info_errors = 0;
    info_frames = 0;
  endfunction

  function bit quiet();
    return !in_frame && expected.size() == 0 && out_beat == 0;
  endfunction

  // Seen at the falling edge, for the transfers of the next rising edge
  function void check_cycle(longint cycle);
    if (!vif.rst_n) return;
    if (vif.m_axis_tvalid && vif.m_soft_axis_tvalid)
      $fatal(1, "seed %0d cycle %0d: m_axis_tvalid and m_soft_axis_tvalid both high", seed, cycle);
    if (vif.s_axis_tvalid && vif.s_axis_tready) input_beat(cycle);
    if (vif.m_axis_tvalid && vif.m_axis_tready) output_beat(cycle);
    if (vif.m_soft_axis_tvalid && vif.m_soft_axis_tready) soft_beat(cycle);
  endfunction

  function void input_beat(longint cycle);
    logic [`EKT_TB_IN_DATA_W-1:0] data = vif.s_axis_tdata;

    if (first_in_cycle < 0) first_in_cycle = cycle;
    if (!in_frame) begin
      in_frame = 1;
      in_source_frame = source.current;
      in_code = profile_code[int'(vif.s_axis_tuser)];
      in_sample_count = 0;
      ekt_dpi_frame_begin(q, int'(vif.s_axis_tuser));
    end

    // The model counts beats of 32 samples, so the padding of the last beat is left out
    for (int n = 0; n < ekt_stream_widths::in_samples; n++) begin
      if (in_source_frame == null || in_sample_count < in_source_frame.samples)
        ekt_dpi_frame_sample(int'(data[n*q+:6]) & ((1 << q) - 1));
      in_sample_count++;
    end
    if (!vif.s_axis_tlast) return;

    begin
      perf_expect exp = new();
      ekt_dpi_frame_end();
      exp.number = accepted++;
      exp.user = ekt_dpi_out_user();
      exp.exported = ekt_dpi_frame_export() != 0;
      for (int b = 0; b < ekt_stream_widths::model_out_beats(); b++)
        exp.data.push_back(ekt_stream_widths::model_out_beat(b));
      if (exp.exported)
        for (int b = 0; b < ekt_stream_widths::model_soft_beats(); b++)
          exp.soft_data.push_back(ekt_stream_widths::model_soft_beat(b));

      // Cube X skips count with the rows, Y with the columns and Z on their own
      for (int h = 1; h <= ekt_dpi_frame_half(); h++) begin
        if (in_code == `EKT_CODE_3D) begin
          exp.words += (h % 3 == 0) ? 1024 : 512;
          if (h % 3 == 1) exp.skip_rows += ekt_dpi_frame_skipped(h);
          else if (h % 3 == 2) exp.skip_cols += ekt_dpi_frame_skipped(h);
          else exp.skip_z += ekt_dpi_frame_skipped(h);
        end else begin
          exp.words += 128;
          if (h % 2 == 1) exp.skip_rows += ekt_dpi_frame_skipped(h);
          else exp.skip_cols += ekt_dpi_frame_skipped(h);
        end
      end
      if (in_source_frame != null) exp.info = in_source_frame.info;
      expected.push_back(exp);
      in_frame = 0;
    end
  endfunction

  function perf_expect head(longint cycle, bit soft_port);
    perf_expect exp;
    if (expected.size() == 0)
      $fatal(1, "seed %0d cycle %0d: %0s beat with no frame outstanding", seed, cycle,
             soft_port ? "m_soft_axis" : "m_axis");
    exp = expected[0];
    if (exp.exported != soft_port)
      $fatal(1, "seed %0d cycle %0d: frame %0d beat %0d left on %0s, expected on %0s", seed, cycle,
             exp.number, out_beat, soft_port ? "m_soft_axis" : "m_axis",
             exp.exported ? "m_soft_axis" : "m_axis");
    return exp;
  endfunction

  function void frame_left(perf_expect exp, longint cycle);
    void'(expected.pop_front());
    out_beat = 0;
    delivered++;
    delivered_soft += exp.exported;
    tlast_cycle.push_back(cycle);
    half_total += exp.user[4:0];
    failures += exp.user[`EKT_ST_FAIL_BIT];
    model_skip_rows += exp.skip_rows;
    model_skip_cols += exp.skip_cols;
    model_skip_z += exp.skip_z;
    model_words += exp.words;
    if (exp.info.size() != 0) info_frames++;
  endfunction

  function void soft_beat(longint cycle);
    perf_expect exp = head(cycle, 1'b1);
    bit last_expected = (out_beat == exp.soft_data.size() - 1);
    int user_expected = last_expected ? exp.user : 0;
    int positions = ekt_stream_widths::soft_pos;

    if (vif.m_soft_axis_tdata !== exp.soft_data[out_beat] ||
        vif.m_soft_axis_tlast !== last_expected || vif.m_soft_axis_tuser !== user_expected) begin
      $display("MISMATCH seed %0d cycle %0d frame %0d soft beat %0d of %0d", seed, cycle,
               exp.number, out_beat, exp.soft_data.size());
      $display("  expected last %0d user 0x%08h, got last %0d user 0x%08h", last_expected,
               user_expected, vif.m_soft_axis_tlast, vif.m_soft_axis_tuser);
      for (int n = 0; n < positions; n++)
        if (vif.m_soft_axis_tdata[8*n+:8] !== exp.soft_data[out_beat][8*n+:8])
          $display("  position %0d: expected 0x%02h, got 0x%02h", positions * out_beat + n,
                   exp.soft_data[out_beat][8*n+:8], vif.m_soft_axis_tdata[8*n+:8]);
      $fatal(1, "soft output differs from the C model");
    end

    if (exp.info.size() != 0) begin
      for (int n = 0; n < positions && positions * out_beat + n < exp.info.size(); n++)
        if (vif.m_soft_axis_tdata[8*n+`EKT_SB_D_BIT] != exp.info[positions*out_beat+n][0])
          info_errors++;
    end

    out_beat++;
    if (last_expected) frame_left(exp, cycle);
  endfunction

  function void output_beat(longint cycle);
    perf_expect exp;
    bit last_expected;
    int user_expected;
    int width = ekt_stream_widths::out_w;

    exp = head(cycle, 1'b0);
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
      for (int n = 0; n < width && width * out_beat + n < exp.info.size(); n++)
        if (vif.m_axis_tdata[n] != exp.info[width*out_beat+n][0]) info_errors++;
    end

    out_beat++;
    if (last_expected) frame_left(exp, cycle);
  endfunction
endclass
