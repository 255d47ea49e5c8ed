// Encoder stream agents and scoreboard of the top-level testbench

class tb_top_enc_frame;
  int profile_idx;
  int code;
  int s_rows;
  int s_cols;
  int info_bits;
  int expected_beats;
  tb_top_length_e length_kind;
  int lead_gap;
  int pause_beat;
  int pause_cycles;
  bit [`EKT_TB_ENC_IN_W-1:0] data[$];
  bit [2:0] user[$];

  function new(int profile_idx);
    this.profile_idx = profile_idx;
    lead_gap = 0;
    pause_beat = -1;
  endfunction

  function int beats();
    return data.size();
  endfunction

  function string image();
    return $sformatf(
        "profile %0d (code %0d s_r %0d s_c %0d), %0d of %0d beats, %s",
        profile_idx,
        code,
        s_rows,
        s_cols,
        beats(),
        expected_beats,
        length_kind.name()
    );
  endfunction

  // Random information for the given copy of the profile. Bits past the end
  // of the last beat, TUSER after the first beat and extra beats are random,
  // and bits above the build's beat width are zero.
  function void build(tb_top_profile prof, tb_top_length_e length_kind, int extra_beats = 0);
    int total;
    code = prof.code;
    s_rows = prof.s_rows;
    s_cols = prof.s_cols;
    this.length_kind = length_kind;
    info_bits = prof.info_bits();
    expected_beats = ekt_stream_widths::enc_in_beats(info_bits);

    case (length_kind)
      LEN_EXACT: total = expected_beats;
      LEN_EARLY: total = (expected_beats > 2) ? $urandom_range(expected_beats - 1, 2) : 1;
      LEN_SINGLE: total = 1;
      default: total = expected_beats + ((extra_beats > 0) ? extra_beats : $urandom_range(40, 1));
    endcase

    data.delete();
    user.delete();
    for (int b = 0; b < total; b++) begin
      bit [`EKT_TB_ENC_IN_W-1:0] beat_data = '0;
      for (int w = 0; w < ekt_stream_widths::enc_in_w; w += 32) beat_data[w+:32] = $urandom;
      data.push_back(beat_data);
      user.push_back((b == 0) ? 3'(profile_idx) : 3'($urandom_range(7, 0)));
    end
  endfunction

  // Information bit n as the decoder will deliver it
  function bit info_bit(int n);
    return data[n/ekt_stream_widths::enc_in_w][n%ekt_stream_widths::enc_in_w];
  endfunction
endclass

class tb_top_enc_source;
  virtual tb_top_if vif;
  tb_top_enc_frame queue[$];
  tb_top_enc_frame current;
  int beat;
  int gap;
  int gap_pct;
  int max_gap;
  bit fired;

  function new(virtual tb_top_if vif);
    this.vif = vif;
    gap_pct  = 0;
    max_gap  = 1;
  endfunction

  function bit idle();
    return (current == null) && (queue.size() == 0);
  endfunction

  function void flush();
    queue.delete();
    current = null;
    fired   = 0;
  endfunction

  function void sample ();
    fired = vif.rst_n && vif.s_enc_axis_tvalid && vif.s_enc_axis_tready;
  endfunction

  function void drive_idle();
    vif.s_enc_axis_tvalid <= 1'b0;
    vif.s_enc_axis_tdata  <= {$urandom, $urandom};
    vif.s_enc_axis_tlast  <= 1'($urandom_range(1, 0));
    vif.s_enc_axis_tuser  <= 3'($urandom_range(7, 0));
  endfunction

  function void drive(bit rst_next);
    if (fired && current != null) begin
      beat++;
      if (beat == current.beats()) current = null;
      else if (beat == current.pause_beat) gap = current.pause_cycles;
      else if ($urandom_range(99, 0) < gap_pct) gap = $urandom_range(max_gap, 1);
    end
    fired = 0;

    if (!rst_next) begin
      drive_idle();
      return;
    end

    if (current == null && queue.size() != 0) begin
      current = queue.pop_front();
      beat = 0;
      gap = current.lead_gap;
      if (gap == 0 && $urandom_range(99, 0) < gap_pct) gap = $urandom_range(max_gap, 1);
    end

    if (current == null || gap > 0) begin
      if (gap > 0) gap--;
      drive_idle();
      return;
    end

    vif.s_enc_axis_tvalid <= 1'b1;
    vif.s_enc_axis_tdata  <= current.data[beat];
    vif.s_enc_axis_tlast  <= (beat == current.beats() - 1);
    vif.s_enc_axis_tuser  <= current.user[beat];
  endfunction
endclass

class tb_top_enc_sink;
  virtual tb_top_if vif;
  int ready_pct;
  int stall_per_10k;
  int max_stall;
  int stall_left;
  bit hold_ready;

  function new(virtual tb_top_if vif);
    this.vif = vif;
    ready_pct = 100;
    stall_per_10k = 0;
    max_stall = 1;
  endfunction

  function void drive(bit rst_next);
    bit ready;
    if (hold_ready) begin
      ready = 1;
    end else if (stall_left > 0) begin
      stall_left--;
      ready = 0;
    end else if ($urandom_range(9999, 0) < stall_per_10k) begin
      stall_left = $urandom_range(max_stall, 1);
      ready = 0;
    end else begin
      ready = ($urandom_range(99, 0) < ready_pct);
    end
    vif.m_enc_axis_tready <= ready;
  endfunction
endclass

// One encoder frame from its first input beat to its last output beat
class tb_top_enc_record;
  int number;
  tb_top_enc_frame source;
  int profile_idx;
  int code;
  int s_rows;
  int s_cols;
  int in_beats;
  int in_expected_beats;
  bit [`EKT_TB_ENC_IN_W-1:0] info[$];
  bit ended;

  // Prediction, made when the input frame ends
  bit [`EKT_TB_ENC_OUT_W-1:0] expect_data[$];
  bit expect_user;

  // Output beats, kept until they can be compared
  bit [`EKT_TB_ENC_OUT_W-1:0] got_data[$];
  bit got_last[$];
  bit got_user[$];
  int checked;
  longint first_cycle;
  longint last_cycle;
  bit complete;

  function string image();
    return $sformatf(
        "encoder frame %0d, profile %0d (code %0d s_r %0d s_c %0d), %0d of %0d input beats",
        number,
        profile_idx,
        code,
        s_rows,
        s_cols,
        in_beats,
        in_expected_beats
    );
  endfunction
endclass

// A frame delivered by the decoder, kept for the loopback test
class tb_top_dec_capture;
  bit [`EKT_TB_OUT_W-1:0] data[$];
  bit [31:0] user;
endclass

class tb_top_enc_scoreboard;
  virtual tb_top_if vif;
  int seed;
  tb_top_scoreboard sb;
  tb_top_enc_record records[$];
  tb_top_enc_record history[$];
  tb_top_enc_record in_record;
  int accepted;
  int delivered;
  longint cycle;
  int since_reset;
  int in_last_profile;
  bit in_gap;
  int in_idle;
  int out_stall;
  longint last_first_beat[8];
  longint last_commit[8];
  bit capture_decoder;
  tb_top_dec_capture dec_frames[$];
  tb_top_dec_capture dec_current;

  function new(virtual tb_top_if vif, int seed, tb_top_scoreboard sb);
    this.vif = vif;
    this.seed = seed;
    this.sb = sb;
    in_last_profile = -1;
    since_reset = -1;
    for (int p = 0; p < 8; p++) begin
      last_first_beat[p] = -10;
      last_commit[p] = -10;
    end
  endfunction

  function void fail(string what);
    sb.fail({"encoder: ", what});
  endfunction

  function void hit(string name);
    sb.hit(name);
  endfunction

  // Every accepted frame has left
  function bit quiet();
    return in_record == null && records.size() == 0;
  endfunction

  function void handle_reset();
    records.delete();
    in_record = null;
    in_last_profile = -1;
    out_stall = 0;
    in_idle = 0;
    since_reset = -1;
    dec_current = null;
  endfunction

  // Runs before the decoder scoreboard, so regs still hold the active copies of
  // this cycle and a commit of this edge has not landed yet
  function void check_cycle(tb_top_apb_req apb_done, tb_top_regs regs, longint cycle);
    bit [7:0] commit_now = 0;
    this.cycle = cycle;
    if (!vif.rst_n) begin
      handle_reset();
      return;
    end
    since_reset++;

    if (apb_done != null && apb_done.write && apb_done.addr[11:2] == `EKT_REG_COMMIT >> 2) begin
      if (!regs.expect_error(apb_done)) commit_now = apb_done.wdata[7:0];
    end
    for (int p = 0; p < 8; p++) begin
      if (commit_now[p]) begin
        last_commit[p] = cycle;
        if (last_first_beat[p] == cycle - 1) hit("enc_commit_after_first_beat");
        foreach (records[i]) if (records[i].profile_idx == p) hit("enc_commit_mid_frame");
      end
    end

    // A first beat offered in the first cycle after reset must be taken
    if (since_reset == 0 && vif.s_enc_axis_tvalid) begin
      if (!vif.s_enc_axis_tready)
        fail("s_enc_axis_tready low for a beat in the first cycle after reset");
      else hit("enc_first_cycle_beat");
    end

    if (vif.s_enc_axis_tvalid && vif.s_enc_axis_tready) input_beat(regs, commit_now);
    else if (in_record != null) in_gap = in_gap | !vif.s_enc_axis_tvalid;
    if (in_record != null && !vif.s_enc_axis_tvalid) begin
      in_idle++;
      if (in_idle == 100) hit("enc_input_pause_100");
    end else begin
      in_idle = 0;
    end
    if (in_record != null && vif.s_enc_axis_tvalid && !vif.s_enc_axis_tready)
      hit("enc_input_throttled");

    if (vif.m_enc_axis_tvalid && !vif.m_enc_axis_tready) begin
      out_stall++;
      if (out_stall == 100) hit("enc_output_stall_100");
    end else begin
      out_stall = 0;
    end
    if (vif.m_enc_axis_tvalid && vif.m_enc_axis_tready) output_beat();

    if ((vif.s_enc_axis_tvalid && vif.s_enc_axis_tready || vif.m_enc_axis_tvalid && vif.m_enc_axis_tready) &&
        (vif.s_axis_tvalid && vif.s_axis_tready || vif.m_axis_tvalid && vif.m_axis_tready))
      hit("enc_beside_decoder");
    if (vif.s_enc_axis_tvalid && vif.s_enc_axis_tready &&
        (regs.engine_en & ((1 << regs.neng) - 1)) == 0)
      hit("enc_beat_engines_off");

    if (capture_decoder && vif.m_axis_tvalid && vif.m_axis_tready) begin
      if (dec_current == null) dec_current = new();
      dec_current.data.push_back(vif.m_axis_tdata);
      if (vif.m_axis_tlast) begin
        dec_current.user = vif.m_axis_tuser;
        dec_frames.push_back(dec_current);
        dec_current = null;
      end
    end
  endfunction

  function void input_beat(tb_top_regs regs, bit [7:0] commit_now);
    if (in_record == null) begin
      tb_top_profile prof;
      in_record = new();
      in_record.number = accepted++;
      in_record.profile_idx = vif.s_enc_axis_tuser;
      prof = regs.active[in_record.profile_idx];
      in_record.code = prof.code;
      in_record.s_rows = prof.s_rows;
      in_record.s_cols = prof.s_cols;
      in_record.in_expected_beats = ekt_stream_widths::enc_in_beats(prof.info_bits());
      records.push_back(in_record);
      in_gap = 0;

      last_first_beat[in_record.profile_idx] = cycle;
      if (commit_now[in_record.profile_idx]) hit("enc_commit_meets_first_beat");
      if (last_commit[in_record.profile_idx] == cycle - 1) hit("enc_commit_before_first_beat");
      if (in_last_profile >= 0 && in_last_profile != in_record.profile_idx)
        hit("enc_profile_switch");
      in_last_profile = in_record.profile_idx;
      hit($sformatf("enc_code_%0d", prof.code));
      if (prof.s_rows == 48 && prof.s_cols == 48) hit("enc_max_shortening");
      if (prof.cube() && prof.s_rows == 12 && prof.s_cols == 12) hit("enc_cube_max_shortening");
      if (prof.s_rows == 0 && prof.s_cols == 0) hit("enc_no_shortening");
    end

    in_record.info.push_back(vif.s_enc_axis_tdata);
    in_record.in_beats++;
    if (!vif.s_enc_axis_tlast) return;

    if (in_gap) hit("enc_input_gap");
    if (in_record.in_beats == in_record.in_expected_beats) hit("enc_length_exact");
    else if (in_record.in_beats == 1) hit("enc_length_single");
    else if (in_record.in_beats < in_record.in_expected_beats) hit("enc_length_early");
    else hit("enc_length_late");
    predict(in_record);
    in_record = null;
  endfunction

  // The model's encoder state is used only inside this call. The model packs
  // 32 coded bits a word, and a wide beat takes enc_out_w / 32 of them, the
  // words past the model's last being zero. The length error is judged here
  // from the build's own beats.
  function void predict(tb_top_enc_record rec);
    int words;
    int per_beat = ekt_stream_widths::enc_out_w / 32;
    ekt_dpi_enc_begin(rec.code, rec.s_rows, rec.s_cols);
    foreach (rec.info[b]) for (int n = 0; n < ekt_stream_widths::enc_in_w; n++) ekt_dpi_enc_bit(int'(rec.info[b][n]));
    ekt_dpi_enc_end();
    words = ekt_dpi_enc_beats();
    for (int b = 0; b < (words + per_beat - 1) / per_beat; b++) begin
      bit [`EKT_TB_ENC_OUT_W-1:0] beat_data = '0;
      for (int w = 0; w < per_beat; w++)
        if (b * per_beat + w < words) beat_data[32*w+:32] = ekt_dpi_enc_data(b * per_beat + w);
      rec.expect_data.push_back(beat_data);
    end
    rec.expect_user = (rec.in_beats != rec.in_expected_beats);
    rec.ended = 1;
    compare(rec);
  endfunction

  // Output beats of the oldest frame not yet complete
  function void output_beat();
    tb_top_enc_record rec;
    foreach (records[i]) begin
      if (!records[i].complete) begin
        rec = records[i];
        break;
      end
    end
    if (rec == null) begin
      fail($sformatf(
           "output beat 0x%0h with no frame outstanding (%0d delivered)",
           vif.m_enc_axis_tdata,
           delivered
           ));
      return;
    end
    if (rec.got_data.size() == 0) rec.first_cycle = cycle;
    rec.got_data.push_back(vif.m_enc_axis_tdata);
    rec.got_last.push_back(vif.m_enc_axis_tlast);
    rec.got_user.push_back(vif.m_enc_axis_tuser);
    if (vif.m_enc_axis_tlast) begin
      rec.last_cycle = cycle;
      rec.complete   = 1;
    end
    if (rec.ended) compare(rec);
  endfunction

  // Every output beat received so far against the prediction
  function void compare(tb_top_enc_record rec);
    while (rec.checked < rec.got_data.size()) begin
      int b = rec.checked;
      bit last_expected = (b == rec.expect_data.size() - 1);
      bit user_expected = last_expected ? rec.expect_user : 1'b0;
      bit [`EKT_TB_ENC_OUT_W-1:0] data_expected = (b < rec.expect_data.size()) ? rec.expect_data[b] : '0;
      if (b >= rec.expect_data.size())
        fail($sformatf(
             "%s: beat %0d sent past the expected TLAST beat %0d",
             rec.image(),
             b,
             rec.expect_data.size() - 1
             ));
      if (rec.got_data[b] !== data_expected || rec.got_last[b] !== last_expected ||
          rec.got_user[b] !== user_expected)
        fail($sformatf(
             {
               "%s, beat %0d of %0d: expected data 0x%0h last %0d user %0d,",
               " got data 0x%0h last %0d user %0d"
             },
             rec.image(),
             b,
             rec.expect_data.size(),
             data_expected,
             last_expected,
             user_expected,
             rec.got_data[b],
             rec.got_last[b],
             rec.got_user[b]
             ));
      rec.checked++;
    end
    if (!rec.complete) return;

    if (rec.checked < rec.expect_data.size())
      fail($sformatf(
           "%s: TLAST after %0d of %0d beats", rec.image(), rec.checked, rec.expect_data.size()));
    while (records.size() != 0 && records[0].complete && records[0].ended) begin
      tb_top_enc_record done = records.pop_front();
      history.push_back(done);
      delivered++;
      if (done.expect_user) hit("enc_frame_lenerr");
    end
  endfunction
endclass

class tb_top_enc_env;
  tb_top_enc_source source;
  tb_top_enc_sink sink;
  tb_top_enc_scoreboard sb;

  function new(virtual tb_top_if vif, int seed, tb_top_scoreboard dec_sb);
    source = new(vif);
    sink = new(vif);
    sb = new(vif, seed, dec_sb);
  endfunction

  function void init(virtual tb_top_if vif);
    vif.s_enc_axis_tvalid = 1'b0;
    vif.s_enc_axis_tdata  = '0;
    vif.s_enc_axis_tlast  = 1'b0;
    vif.s_enc_axis_tuser  = '0;
    vif.m_enc_axis_tready = 1'b0;
  endfunction

  function bit idle();
    return source.idle() && sb.quiet();
  endfunction
endclass
