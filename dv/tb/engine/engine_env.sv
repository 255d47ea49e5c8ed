// Ingress and egress roles, slot monitor and scenarios of the engine testbench

`include "engine_grid.sv"

// A band as the engine reads it, with the words the model decodes
class engine_band;
  engine_frame f;
  int h;
  int band;
  int words[$];
  // Emit words of the band, and for a Z band the one valid sample of each
  int span;
  bit z_band;
endclass

class engine_env #(
    int MPAR = 8,
    int LLR_WIDTH = 5
);
  `include "ekt_params.vh"

  localparam int NSLOT = `EKT_NSLOT;
  localparam int IDLE_LIMIT = 16;
  localparam int REQUEST_LIMIT = 3;
  localparam int COLLISION_OFFSETS = 8;

  typedef enum int {
    REQ_CLAIM,
    REQ_READY,
    REQ_TAKE,
    REQ_DONE,
    REQ_DRAIN,
    REQ_FREE
  } request_e;

  virtual engine_if #(.MPAR(MPAR), .LLR_WIDTH(LLR_WIDTH)) vif;

  // Frames
  engine_frame load_queue[$];
  engine_frame order[$];
  engine_frame slot_frame[NSLOT];
  int max_in_flight;
  bit burst_start;
  bit long_drains;
  int frames_expected;
  int frames_done;
  int seq_next;
  int exp_skip_rows;
  int exp_skip_cols;
  int exp_skip_z;

  // Monitor state
  int cycle;
  int state_prev[NSLOT];
  int state_last[NSLOT];
  int pending[NSLOT][6];
  int done_half[NSLOT];
  int reads[NSLOT][];
  int writes[NSLOT][];
  int decoding_since[NSLOT];
  int idle_cycles;
  int last_change;
  int stall_limit;
  int max_decoding;
  int skip_rows;
  int skip_cols;
  int skip_z;
  bit gates_seen;
  int choices;
  int mixed_seen;
  int takes[$];
  bit out_of_reset;

  // W check
  int read_count[NSLOT];
  engine_band band_queue[$];
  engine_band band_out;
  int band_word;
  int w_bands;
  longint w_words;

  // A check
  int coef_updates;
  int coef_adapted;
  int coef_clamped;
  int zero_estimates;
  int stop_then_table;
  int adaptive_stop;
  int coef_held;

  // Band schedule seen at the memory ports: the cycle of each word's last
  // read and write, the read-to-write latency of Z and other words, the
  // shortest wait between a word's write and its next read in a Z pass, and
  // the spacing of band starts within a pass
  int read_cycle[NSLOT][];
  int write_cycle[NSLOT][];
  int latency_max;
  int z_latency_max;
  int z_revisit_min;
  int band_start_cycle[NSLOT];
  int band_start_half[NSLOT];
  int square_period_min;
  int square_period_max;
  int xy_period_min;
  int xy_period_max;
  int z_period_min;
  int z_period_max;
  int z_bands;
  int last_words[NSLOT][$];
  int square_mask_changes;
  int xy_mask_changes;

  // D check of write-backs
  longint d_writes;
  longint d_writes_expected;
  longint z_new_samples;
  longint z_old_samples;

  function new(virtual engine_if #(.MPAR(MPAR), .LLR_WIDTH(LLR_WIDTH)) vif);
    this.vif = vif;
    max_in_flight = NSLOT;
    burst_start = 0;
    long_drains = 0;
    frames_expected = 0;
    frames_done = 0;
    seq_next = $urandom_range(255);
    exp_skip_rows = 0;
    exp_skip_cols = 0;
    exp_skip_z = 0;
    stall_limit = 40 * (NWORDS + 400);
    choices = 0;
    mixed_seen = 0;
    adaptive_stop = -100;
    for (int s = 0; s < NSLOT; s++) begin
      reads[s] = new[NWORDS];
      writes[s] = new[NWORDS];
      read_cycle[s] = new[NWORDS];
      write_cycle[s] = new[NWORDS];
    end
    latency_max = 0;
    z_latency_max = 0;
    z_revisit_min = 1 << 30;
    square_period_min = 1 << 30;
    square_period_max = 0;
    xy_period_min = 1 << 30;
    xy_period_max = 0;
    z_period_min = 1 << 30;
    z_period_max = 0;
    z_bands = 0;
    square_mask_changes = 0;
    xy_mask_changes = 0;
    monitor_reset();
  endfunction

  // Field helpers
  function int state_of(int slot);
    return int'(vif.slot_state[slot*`EKT_SLOT_W+:`EKT_SLOT_W]);
  endfunction

  function logic [DESC_W-1:0] desc_of(int slot);
    return vif.slot_desc[slot*DESC_W+:DESC_W];
  endfunction

  function string state_name(int state);
    case (state)
      `EKT_SLOT_FREE: return "FREE";
      `EKT_SLOT_LOADING: return "LOADING";
      `EKT_SLOT_READY: return "READY";
      `EKT_SLOT_DECODING: return "DECODING";
      `EKT_SLOT_DONE: return "DONE";
      `EKT_SLOT_DRAINING: return "DRAINING";
      default: return $sformatf("state %0d", state);
    endcase
  endfunction

  function logic [PROFILE_W-1:0] pack_profile(engine_profile p);
    logic [PROFILE_W-1:0] vector = '0;
    vector[PF_CODE_LSB+:`EKT_CODE_W] = p.code[`EKT_CODE_W-1:0];
    vector[PF_SROW_LSB+:`EKT_SHORT_W] = p.s_rows[`EKT_SHORT_W-1:0];
    vector[PF_SCOL_LSB+:`EKT_SHORT_W] = p.s_cols[`EKT_SHORT_W-1:0];
    vector[PF_LIMIT_LSB+:`EKT_LIMIT_W] = 3'(p.limit - 1);
    vector[PF_ET_BIT] = p.early_term[0];
    vector[PF_THR_LSB+:THR_W] = p.threshold[THR_W-1:0];
    vector[PF_ADAPT_BIT] = p.adapt[0];
    for (int h = 1; h <= `EKT_NHALF; h++) begin
      vector[PF_ALPHA_LSB+(h-1)*`EKT_ALPHA_W+:`EKT_ALPHA_W] = p.alpha[h][`EKT_ALPHA_W-1:0];
      vector[PF_BETA_LSB+(h-1)*BETA_W+:BETA_W] = p.beta[h][BETA_W-1:0];
    end
    return vector;
  endfunction

  function int to_signed(int value, int width);
    return (value >= (1 << (width - 1))) ? value - (1 << width) : value;
  endfunction

  function bit older(int a, int b);
    int diff = (b - a) & 8'hff;
    return diff >= 1 && diff <= 127;
  endfunction

  function void fail(string message);
    $display("FAIL seed %0d test %s cycle %0d: %s", seed, test_name, cycle, message);
    $fatal(1, "%s", message);
  endfunction

  // Array position of sample (r, c) of a tile word. The cube sits as 512
  // rows (32 z + y) by 32 columns in the same tile words.
  function void word_position(engine_frame f, int addr, int r, int c, output int row, output int col);
    if (f.prof.cube()) begin
      int flat = 32 * (MPAR * (addr / TILES3) + r) + MPAR * (addr % TILES3) + c;
      row = flat / 128;
      col = flat % 128;
    end else begin
      row = MPAR * (addr / TILES) + r;
      col = MPAR * (addr % TILES) + c;
    end
  endfunction

  // Tile word of a loaded frame: R, V = 0, D = sign(R)
  function logic [WORD_W-1:0] build_word(engine_frame f, int addr);
    logic [WORD_W-1:0] word = '0;
    for (int r = 0; r < MPAR; r++)
      for (int c = 0; c < MPAR; c++) begin
        int row;
        int col;
        int value;
        logic [SAMPLE_W-1:0] sample = '0;
        word_position(f, addr, r, c, row, col);
        value = f.r[row][col];
        sample[SMP_R_LSB+:R_W] = value[R_W-1:0];
        sample[SMP_D_BIT] = value < 0;
        word[(r*MPAR+c)*SAMPLE_W+:SAMPLE_W] = sample;
      end
    return word;
  endfunction

  // Final R, V and D of one word against the model
  function void check_word(engine_frame f, int addr, logic [WORD_W-1:0] word);
    for (int r = 0; r < MPAR; r++)
      for (int c = 0; c < MPAR; c++) begin
        int row;
        int col;
        logic [SAMPLE_W-1:0] sample;
        int got_r;
        int got_v;
        int got_d;
        word_position(f, addr, r, c, row, col);
        sample = word[(r*MPAR+c)*SAMPLE_W+:SAMPLE_W];
        got_r = to_signed(int'(sample[SMP_R_LSB+:R_W]), R_W);
        got_v = to_signed(int'(sample[SMP_V_LSB+:V_W]), V_W);
        got_d = int'(sample[SMP_D_BIT]);
        if (got_r != f.r[row][col] || got_v != f.exp_v[row][col] || got_d != int'(f.exp_d[row][col]))
          fail($sformatf(
               "%s, word %0d, row %0d col %0d: expected R %0d V %0d D %0d, got R %0d V %0d D %0d",
               f.describe(), addr, row, col, f.r[row][col], f.exp_v[row][col], f.exp_d[row][col],
               got_r, got_v, got_d));
      end
  endfunction

  function void check_status(engine_frame f);
    logic [DESC_W-1:0] desc = desc_of(f.slot);
    int half = int'(desc[DS_HALF_LSB+:`EKT_HALF_W]);
    int failure = int'(desc[DS_FAIL_BIT]);
    if (half != f.exp_half || failure != f.exp_fail)
      fail($sformatf("%s, slot %0d status: expected half %0d fail %0d, got half %0d fail %0d",
                     f.describe(), f.slot, f.exp_half, f.exp_fail, half, failure));
    check_desc_fields(f, "at DONE");
    if (f.coef_seen != f.exp_half)
      fail($sformatf("%s: %0d updates of A for %0d half-iterations", f.describe(), f.coef_seen, f.exp_half));
    if (int'(desc[DS_LENERR_BIT]) != f.lenerr)
      fail($sformatf("%s, slot %0d length error: expected %0d, got %0d", f.describe(), f.slot,
                     f.lenerr, desc[DS_LENERR_BIT]));
  endfunction

  function void check_desc_fields(engine_frame f, string when);
    logic [DESC_W-1:0] desc = desc_of(f.slot);
    if (desc[DS_PROFILE_LSB+:PROFILE_W] != pack_profile(f.prof) ||
        int'(desc[DS_PIDX_LSB+:`EKT_PROF_W]) != f.prof.idx ||
        int'(desc[DS_SEQ_LSB+:`EKT_SEQ_W]) != f.seq ||
        (when != "after claim" && int'(desc[DS_SR_LSB+:SR_W]) != f.sr))
      fail($sformatf("%s, slot %0d descriptor %s: expected profile %h index %0d seq %0d, got %h %0d %0d",
                     f.describe(), f.slot, when, pack_profile(f.prof), f.prof.idx, f.seq,
                     desc[DS_PROFILE_LSB+:PROFILE_W], desc[DS_PIDX_LSB+:`EKT_PROF_W],
                     desc[DS_SEQ_LSB+:`EKT_SEQ_W]));
  endfunction

  task wait_state(int slot, int state, int limit, string what);
    for (int n = 0; state_of(slot) != state; n++) begin
      if (n >= limit)
        fail($sformatf("slot %0d still %s %0d cycles after %s, expected %s", slot,
                       state_name(state_of(slot)), limit, what, state_name(state)));
      @(negedge vif.clk);
    end
  endtask

  // Ingress role
  task drive_idle();
    vif.ready_hidden = 0;
    vif.test_en = 0;
    vif.ing_claim = 0;
    vif.ing_claim_slot = 0;
    vif.ing_claim_profile = '0;
    vif.ing_claim_pidx = 0;
    vif.ing_claim_seq = 0;
    vif.ing_wr_en = 0;
    vif.ing_wr_slot = 0;
    vif.ing_wr_addr = '0;
    vif.ing_wr_data = '0;
    vif.ing_ready = 0;
    vif.ing_ready_slot = 0;
    vif.ing_ready_lenerr = 0;
    vif.ing_ready_sr = '0;
    vif.egr_take = 0;
    vif.egr_take_slot = 0;
    vif.egr_rd_en = 0;
    vif.egr_rd_slot = 0;
    vif.egr_rd_addr = '0;
    vif.egr_free = 0;
    vif.egr_free_slot = 0;
  endtask

  // The claim is driven at the current negedge when now is set
  task claim(engine_frame f, int slot, bit now = 0);
    if (!now) @(negedge vif.clk);
    f.seq = seq_next & 8'hff;
    f.slot = slot;
    seq_next++;
    vif.ing_claim = 1;
    vif.ing_claim_slot = 2'(slot);
    vif.ing_claim_profile = pack_profile(f.prof);
    vif.ing_claim_pidx = 3'(f.prof.idx);
    vif.ing_claim_seq = 8'(f.seq);
    slot_frame[slot] = f;
    order.push_back(f);
    @(negedge vif.clk);
    vif.ing_claim = 0;
    wait_state(slot, `EKT_SLOT_LOADING, REQUEST_LIMIT, "claim");
    check_desc_fields(f, "after claim");
    begin
      logic [DESC_W-1:0] desc = desc_of(slot);
      if (desc[DS_LENERR_BIT] !== 1'b0 || desc[DS_HALF_LSB+:`EKT_HALF_W] !== '0 || desc[DS_FAIL_BIT] !== 1'b0)
        fail($sformatf("slot %0d claim left length error %0d half %0d fail %0d, expected all clear",
                       slot, desc[DS_LENERR_BIT], desc[DS_HALF_LSB+:`EKT_HALF_W], desc[DS_FAIL_BIT]));
    end
  endtask

  task write_words(engine_frame f);
    for (int addr = 0; addr < NWORDS; addr++) begin
      @(negedge vif.clk);
      while ($urandom_range(7) == 0) begin
        vif.ing_wr_en = 0;
        @(negedge vif.clk);
      end
      vif.ing_wr_en = 1;
      vif.ing_wr_slot = 2'(f.slot);
      vif.ing_wr_addr = ADDR_W'(addr);
      vif.ing_wr_data = build_word(f, addr);
    end
    @(negedge vif.clk);
    vif.ing_wr_en = 0;
  endtask

  task request_ready(engine_frame f);
    @(negedge vif.clk);
    vif.ing_ready = 1;
    vif.ing_ready_slot = 2'(f.slot);
    vif.ing_ready_lenerr = f.lenerr[0];
    vif.ing_ready_sr = SR_W'(f.sr);
    @(negedge vif.clk);
    vif.ing_ready = 0;
  endtask

  task mark_ready(engine_frame f);
    request_ready(f);
    for (int n = 0; state_of(f.slot) == `EKT_SLOT_LOADING; n++) begin
      if (n >= REQUEST_LIMIT) fail($sformatf("slot %0d still LOADING after ready", f.slot));
      @(negedge vif.clk);
    end
  endtask

  function int free_slot();
    for (int s = 0; s < NSLOT; s++)
      if (slot_frame[s] == null && state_of(s) == `EKT_SLOT_FREE) return s;
    return -1;
  endfunction

  task ingress_run();
    // Claim every slot first and mark them READY youngest first on back-to-back
    // cycles, so that a free context may find more than one READY slot.
    if (burst_start) begin
      engine_frame batch[$];
      while (batch.size() < NSLOT && load_queue.size() > 0) begin
        batch.push_back(load_queue.pop_front());
        claim(batch[batch.size()-1], free_slot());
      end
      foreach (batch[i]) write_words(batch[i]);
      for (int i = batch.size() - 1; i >= 0; i--) begin
        @(negedge vif.clk);
        vif.ing_ready = 1;
        vif.ing_ready_slot = 2'(batch[i].slot);
        vif.ing_ready_lenerr = batch[i].lenerr[0];
        vif.ing_ready_sr = SR_W'(batch[i].sr);
      end
      @(negedge vif.clk);
      vif.ing_ready = 0;
      repeat (REQUEST_LIMIT) @(negedge vif.clk);
      foreach (batch[i])
        if (state_of(batch[i].slot) == `EKT_SLOT_LOADING)
          fail($sformatf("slot %0d still LOADING after ready", batch[i].slot));
    end

    while (load_queue.size() > 0) begin
      engine_frame f;
      f = load_queue.pop_front();
      @(negedge vif.clk);
      while (order.size() >= max_in_flight || free_slot() < 0) @(negedge vif.clk);
      claim(f, free_slot(), 1);
      write_words(f);
      mark_ready(f);
    end
  endtask

  // Egress role, in acceptance order as the real egress drains
  task egress_run();
    while (frames_done < frames_expected) begin
      engine_frame f;
      int requested[4];
      int issued;
      int received;
      int tick;
      int back;
      issued = 0;
      received = 0;
      tick = 0;
      @(negedge vif.clk);
      while (order.size() == 0 || state_of(order[0].slot) != `EKT_SLOT_DONE) @(negedge vif.clk);
      f = order[0];
      check_status(f);
      if (long_drains && $urandom_range(3) == 0) repeat ($urandom_range(2 * NWORDS)) @(negedge vif.clk);
      else repeat ($urandom_range(3)) @(negedge vif.clk);

      vif.egr_take = 1;
      vif.egr_take_slot = 2'(f.slot);
      @(negedge vif.clk);
      vif.egr_take = 0;
      wait_state(f.slot, `EKT_SLOT_DRAINING, REQUEST_LIMIT, "egress take");

      // Read data arrives EKT_RAM_RD_LAT cycles after its request
      for (int i = 0; i < 4; i++) requested[i] = -1;
      while (received < NWORDS) begin
        back = requested[(tick-`EKT_RAM_RD_LAT)&3];
        if (tick > 0) @(negedge vif.clk);
        if (back >= 0) begin
          check_word(f, back, vif.egr_rd_data);
          received++;
        end
        requested[tick&3] = -1;
        vif.egr_rd_en = 0;
        if (issued < NWORDS && $urandom_range(5) != 0) begin
          vif.egr_rd_en = 1;
          vif.egr_rd_slot = 2'(f.slot);
          vif.egr_rd_addr = ADDR_W'(issued);
          requested[tick&3] = issued;
          issued++;
        end
        tick++;
      end
      vif.egr_rd_en = 0;

      vif.egr_free = 1;
      vif.egr_free_slot = 2'(f.slot);
      @(negedge vif.clk);
      vif.egr_free = 0;
      wait_state(f.slot, `EKT_SLOT_FREE, REQUEST_LIMIT, "egress free");
      void'(order.pop_front());
      slot_frame[f.slot] = null;
      exp_skip_rows += f.exp_skip_rows;
      exp_skip_cols += f.exp_skip_cols;
      exp_skip_z += f.exp_skip_z;
      frames_done++;
      $display("[%0d] frame seq %0d (%s) slot %0d: half %0d fail %0d, matches the model", cycle,
               f.seq, f.kind, f.slot, f.exp_half, f.exp_fail);
    end
  endtask

  // Slot monitor
  function void monitor_reset();
    for (int s = 0; s < NSLOT; s++) begin
      state_prev[s] = `EKT_SLOT_FREE;
      state_last[s] = `EKT_SLOT_FREE;
      done_half[s] = 0;
      decoding_since[s] = -1;
      for (int k = 0; k < 6; k++) pending[s][k] = -1;
      for (int a = 0; a < NWORDS; a++) begin
        reads[s][a] = 0;
        writes[s][a] = 0;
      end
    end
    idle_cycles = 0;
    last_change = cycle;
    skip_rows = 0;
    skip_cols = 0;
    skip_z = 0;
    out_of_reset = 0;
    for (int s = 0; s < NSLOT; s++) begin
      read_count[s] = 0;
      band_start_half[s] = -1;
    end
    band_queue.delete();
    band_out = null;
  endfunction

  function string request_name(int kind);
    case (kind)
      REQ_CLAIM: return "claim";
      REQ_READY: return "ready";
      REQ_TAKE: return "engine take";
      REQ_DONE: return "done";
      REQ_DRAIN: return "egress take";
      default: return "free";
    endcase
  endfunction

  function int request_to(request_e kind);
    case (kind)
      REQ_CLAIM: return `EKT_SLOT_LOADING;
      REQ_READY: return `EKT_SLOT_READY;
      REQ_TAKE: return `EKT_SLOT_DECODING;
      REQ_DONE: return `EKT_SLOT_DONE;
      REQ_DRAIN: return `EKT_SLOT_DRAINING;
      default: return `EKT_SLOT_FREE;
    endcase
  endfunction

  function int request_from(request_e kind);
    case (kind)
      REQ_CLAIM: return `EKT_SLOT_FREE;
      REQ_READY: return `EKT_SLOT_LOADING;
      REQ_TAKE: return `EKT_SLOT_READY;
      REQ_DONE: return `EKT_SLOT_DECODING;
      REQ_DRAIN: return `EKT_SLOT_DONE;
      default: return `EKT_SLOT_DRAINING;
    endcase
  endfunction

  function void note_request(request_e kind, int slot, string who);
    int state = state_of(slot);
    if (slot >= NSLOT || state != request_from(kind))
      fail($sformatf("%s request %s for slot %0d in state %s", who, request_name(kind), slot,
                     slot < NSLOT ? state_name(state) : "none"));
    pending[slot][kind] = cycle;
  endfunction

  function void monitor_cycle();
    int decoding = 0;
    int held = 0;
    int state[NSLOT];

    // Slot transitions, each answering its own request
    for (int s = 0; s < NSLOT; s++) begin
      state[s] = state_of(s);
      if (!out_of_reset && state[s] != `EKT_SLOT_FREE)
        fail($sformatf("slot %0d is %s after reset, expected FREE", s, state_name(state[s])));
      if (state[s] != state_prev[s]) begin
        bit matched = 0;
        for (int k = 0; k < 6; k++)
          if (request_from(request_e'(k)) == state_prev[s] && request_to(request_e'(k)) == state[s] &&
              pending[s][k] >= 0) begin
            matched = 1;
            pending[s][k] = -1;
          end
        if (!matched)
          fail($sformatf("slot %0d moved from %s to %s without a request for it", s,
                         state_name(state_prev[s]), state_name(state[s])));
        last_change = cycle;
        if (state[s] == `EKT_SLOT_DECODING) decoding_since[s] = cycle;
        if (state[s] == `EKT_SLOT_DONE) check_write_counts(s);
      end
      for (int k = 0; k < 6; k++)
        if (pending[s][k] >= 0 && cycle - pending[s][k] > REQUEST_LIMIT)
          fail($sformatf("request %s for slot %0d was ignored", request_name(k), s));
      if (state[s] == `EKT_SLOT_DECODING) decoding++;
      if (state[s] == `EKT_SLOT_READY || state[s] == `EKT_SLOT_DECODING) held++;
      state_last[s] = state_prev[s];
      state_prev[s] = state[s];
    end
    out_of_reset = 1;

    // Requests of this cycle
    if (vif.ing_claim) note_request(REQ_CLAIM, vif.ing_claim_slot, "ingress");
    if (vif.ing_ready) note_request(REQ_READY, vif.ing_ready_slot, "ingress");
    if (vif.egr_take) note_request(REQ_DRAIN, vif.egr_take_slot, "egress");
    if (vif.egr_free) note_request(REQ_FREE, vif.egr_free_slot, "egress");
    if (vif.eng_take) begin
      takes.push_back(int'(vif.eng_take_slot));
      note_request(REQ_TAKE, vif.eng_take_slot, "engine");
      check_oldest(vif.eng_take_slot);
      read_count[vif.eng_take_slot] = 0;
      for (int a = 0; a < NWORDS; a++) begin
        reads[vif.eng_take_slot][a] = 0;
        writes[vif.eng_take_slot][a] = 0;
      end
    end
    if (vif.eng_done) begin
      if (slot_frame[vif.eng_done_slot] != null && slot_frame[vif.eng_done_slot].prof.adapt) adaptive_stop = cycle;
      note_request(REQ_DONE, vif.eng_done_slot, "engine");
      done_half[vif.eng_done_slot] = vif.eng_done_half;
    end
    if (vif.eng_take && adaptive_stop >= 0 && cycle - adaptive_stop <= 4 && slot_frame[vif.eng_take_slot] != null &&
        !slot_frame[vif.eng_take_slot].prof.adapt)
      stop_then_table++;

    // Port ownership
    if (vif.ing_wr_en && state_of(vif.ing_wr_slot) != `EKT_SLOT_LOADING)
      fail($sformatf("ingress write to slot %0d in state %s", vif.ing_wr_slot,
                     state_name(state_of(vif.ing_wr_slot))));
    if (vif.egr_rd_en && state_of(vif.egr_rd_slot) != `EKT_SLOT_DRAINING)
      fail($sformatf("egress read of slot %0d in state %s", vif.egr_rd_slot,
                     state_name(state_of(vif.egr_rd_slot))));
    if (vif.eng_rd_en) begin
      if (vif.eng_rd_slot >= NSLOT || state_of(vif.eng_rd_slot) != `EKT_SLOT_DECODING)
        fail($sformatf("engine read of slot %0d in state %s", vif.eng_rd_slot,
                       state_name(state_of(vif.eng_rd_slot))));
      note_word_read(vif.eng_rd_slot, vif.eng_rd_addr);
      reads[vif.eng_rd_slot][vif.eng_rd_addr]++;
      note_band_read(vif.eng_rd_slot);
    end
    check_lane_outputs();
    if (vif.coef_update) check_coef_update();
    if (vif.coef_held) coef_held++;
    if (vif.eng_wr_en) begin
      if (vif.eng_wr_slot >= NSLOT || state_of(vif.eng_wr_slot) != `EKT_SLOT_DECODING)
        fail($sformatf("engine write to slot %0d in state %s", vif.eng_wr_slot,
                       state_name(state_of(vif.eng_wr_slot))));
      note_word_write(vif.eng_wr_slot, vif.eng_wr_addr);
      writes[vif.eng_wr_slot][vif.eng_wr_addr]++;
      check_write_back();
    end
    if (vif.eng_rd_en && vif.eng_wr_en && vif.eng_rd_slot == vif.eng_wr_slot &&
        vif.eng_rd_addr == vif.eng_wr_addr)
      fail($sformatf("engine reads and writes word %0d of slot %0d in one cycle", vif.eng_rd_addr,
                     vif.eng_rd_slot));

    // Contexts, busy and clock gates
    if (decoding > 2) fail($sformatf("%0d slots DECODING, the engine has two contexts", decoding));
    if (decoding > max_decoding) max_decoding = decoding;
    begin
      int cubes = 0;
      int squares = 0;
      for (int s = 0; s < NSLOT; s++)
        if (state[s] == `EKT_SLOT_DECODING && slot_frame[s] != null) begin
          if (slot_frame[s].prof.cube()) cubes++;
          else squares++;
        end
      if (cubes != 0 && squares != 0) mixed_seen++;
    end
    idle_cycles = (held == 0) ? idle_cycles + 1 : 0;
    if (idle_cycles > IDLE_LIMIT && (vif.busy !== 1'b0 || vif.lane_gate_en !== '0))
      fail($sformatf("engine holds no frame for %0d cycles but busy %b lane_gate_en %b", idle_cycles,
                     vif.busy, vif.lane_gate_en));
    for (int s = 0; s < NSLOT; s++)
      if (state[s] == `EKT_SLOT_DECODING && cycle - decoding_since[s] >= 2 && vif.busy !== 1'b1)
        fail($sformatf("slot %0d DECODING since cycle %0d but busy is %b", s, decoding_since[s],
                       vif.busy));
    if (vif.lane_gate_en != '0) gates_seen = 1;
    skip_rows += vif.skip_row_inc;
    skip_cols += vif.skip_col_inc;
    skip_z += vif.skip_z_inc;

    if (cycle - last_change > stall_limit)
      fail($sformatf("no slot changed state for %0d cycles", stall_limit));
  endfunction

  // Every half-iteration of a frame gets exactly one A, the model's
  function void check_coef_update();
    engine_frame f = null;
    int half = int'(vif.coef_update_half);
    int value = int'(vif.coef_update_value);
    foreach (order[i]) if (order[i].seq == int'(vif.coef_update_seq)) f = order[i];
    if (f == null) fail($sformatf("update of A for frame seq %0d, which is not held", vif.coef_update_seq));
    if (half != f.coef_seen + 1 || half > f.exp_half)
      fail($sformatf("%s: update of A for half-iteration %0d after %0d updates, model stops at %0d",
                     f.describe(), half, f.coef_seen, f.exp_half));
    if (value != f.exp_coef[half])
      fail($sformatf("%s: A(%0d) = %0d, model gives %0d", f.describe(), half, value, f.exp_coef[half]));
    f.coef_seen++;
    coef_updates++;
    if (f.prof.adapt && half > 1 && value != 8 * f.prof.alpha[(half == 16) ? 16 : half + 1]) coef_adapted++;
    if (f.prof.adapt && half > 1 && value == `EKT_COEF_MAX) coef_clamped++;
  endfunction

  // A word may be read again only after the band that read it last has
  // written it back, in every pass of both codes
  function void note_word_read(int slot, int addr);
    engine_frame f = slot_frame[slot];
    if (reads[slot][addr] != writes[slot][addr])
      fail($sformatf("engine reads word %0d of slot %0d again at cycle %0d, read at %0d and not yet written back",
                     addr, slot, cycle, read_cycle[slot][addr]));
    if (f != null && f.prof.cube() && in_z_pass(read_count[slot]) && reads[slot][addr] > 0 &&
        cycle - write_cycle[slot][addr] < z_revisit_min)
      z_revisit_min = cycle - write_cycle[slot][addr];
    read_cycle[slot][addr] = cycle;
  endfunction

  function void note_word_write(int slot, int addr);
    engine_frame f = slot_frame[slot];
    int latency = cycle - read_cycle[slot][addr];
    if (writes[slot][addr] >= reads[slot][addr])
      fail($sformatf("engine writes word %0d of slot %0d, which it has not read since its last write", addr, slot));
    if (f != null && f.prof.cube() && in_z_pass(read_count[slot] - 1)) begin
      if (latency > z_latency_max) z_latency_max = latency;
    end else if (latency > latency_max) latency_max = latency;
    write_cycle[slot][addr] = cycle;
  endfunction

  // Whether read n of a cube frame falls in a Z pass
  function bit in_z_pass(int n);
    return n % (NWORDS * (MPAR + 2)) >= 2 * NWORDS;
  endfunction

  // Spacing of band starts within one pass of one frame
  function void note_band_start(int slot, int h, int band, int kind);
    int period = cycle - band_start_cycle[slot];
    if (band > 0 && band_start_half[slot] == h) begin
      case (kind)
        0: begin
          if (period < square_period_min) square_period_min = period;
          if (period > square_period_max) square_period_max = period;
        end
        1: begin
          if (period < xy_period_min) xy_period_min = period;
          if (period > xy_period_max) xy_period_max = period;
        end
        default: begin
          if (period < z_period_min) z_period_min = period;
          if (period > z_period_max) z_period_max = period;
        end
      endcase
    end
    if (kind == 2) z_bands++;
    band_start_cycle[slot] = cycle;
    band_start_half[slot] = h;
  endfunction

  // Whether the lanes that decode a band differ from those of the band before
  // it in the same pass
  function bit note_mask(int slot, engine_band b);
    bit changed = 0;
    if (b.band > 0 && b.h <= b.f.exp_half) begin
      if (last_words[slot].size() != b.words.size()) changed = 1;
      else foreach (b.words[i]) if (last_words[slot][i] % MPAR != b.words[i] % MPAR) changed = 1;
    end
    last_words[slot].delete();
    foreach (b.words[i]) last_words[slot].push_back(b.words[i]);
    return changed;
  endfunction

  // Decoded words of a band go to lanes 0, 1, ... in the order of their index
  function void note_band_read(int slot);
    int n = read_count[slot]++;
    engine_band b;
    engine_frame f = slot_frame[slot];
    if (f == null) fail($sformatf("engine reads slot %0d, which holds no frame", slot));
    if (f.prof.cube()) begin
      note_cube_read(f, n);
      return;
    end
    if (n % TILES != 0) return;
    b = new();
    b.f = f;
    b.h = n / NWORDS + 1;
    b.band = (n % NWORDS) / TILES;
    b.span = TILES;
    b.z_band = 0;
    note_band_start(slot, b.h, b.band, 0);
    if (b.h <= b.f.exp_half)
      for (int i = 0; i < MPAR; i++)
        if (!b.f.word_skipped[b.h][b.band*MPAR+i]) b.words.push_back(b.band * MPAR + i);
    if (note_mask(slot, b)) square_mask_changes++;
    band_queue.push_back(b);
  endfunction

  // An iteration of a cube frame reads every word in its X and Y passes and
  // m times in its Z pass. The model's word index is 32 z + y (X), 32 z + x
  // (Y) or 32 y + x (Z).
  function void note_cube_read(engine_frame f, int n);
    int iteration = n / (NWORDS * (MPAR + 2));
    int offset = n % (NWORDS * (MPAR + 2));
    int pass = (offset < NWORDS) ? 0 : (offset < 2 * NWORDS) ? 1 : 2;
    int span = (pass == 2) ? `EKT_NZ : TILES3;
    engine_band b;
    offset -= (pass == 2) ? 2 * NWORDS : pass * NWORDS;
    if (offset % span != 0) return;
    b = new();
    b.f = f;
    b.h = 3 * iteration + pass + 1;
    b.band = offset / span;
    b.span = span;
    b.z_band = pass == 2;
    note_band_start(f.slot, b.h, b.band, (pass == 2) ? 2 : 1);
    if (b.h <= f.exp_half)
      for (int i = 0; i < MPAR; i++) begin
        int index;
        if (pass == 2) begin
          int x = MPAR * (b.band % TILES3) + i;
          int y = MPAR * ((b.band / TILES3) % TILES3) + b.band / (TILES3 * TILES3);
          index = 32 * y + x;
        end else begin
          index = 32 * (b.band / TILES3) + MPAR * (b.band % TILES3) + i;
        end
        if (!f.word_skipped[b.h][index]) b.words.push_back(index);
      end
    if (note_mask(f.slot, b) && !b.z_band) xy_mask_changes++;
    band_queue.push_back(b);
  endfunction

  // Each band's lane outputs come in read order, on lanes 0 to n-1 for n decoded words
  function void check_lane_outputs();
    logic [MPAR-1:0] used;
    if (vif.lane_out_first != '0) begin
      if (band_out != null)
        fail($sformatf("lanes %b start a band while %s half %0d band %0d is at word %0d", vif.lane_out_first,
                       band_out.f.describe(), band_out.h, band_out.band, band_word));
      while (band_queue.size() > 0 && band_queue[0].words.size() == 0) void'(band_queue.pop_front());
      if (band_queue.size() == 0) fail($sformatf("lanes %b give a band that the model does not decode", vif.lane_out_first));
      band_out = band_queue.pop_front();
      band_word = 0;
      used = MPAR'((1 << band_out.words.size()) - 1);
      if (vif.lane_out_first !== used)
        fail($sformatf("%s half %0d band %0d: lanes %b start, expected %b for words %p", band_out.f.describe(),
                       band_out.h, band_out.band, vif.lane_out_first, used, band_out.words));
    end
    if (band_out == null) begin
      if (vif.lane_out_valid !== '0) fail($sformatf("lanes %b give output outside a band", vif.lane_out_valid));
      return;
    end
    used = MPAR'((1 << band_out.words.size()) - 1);
    if (vif.lane_out_valid !== used)
      fail($sformatf("%s half %0d band %0d word %0d: lanes %b valid, expected %b", band_out.f.describe(), band_out.h,
                     band_out.band, band_word, vif.lane_out_valid, used));
    // A Z band's word z carries its one valid sample at z mod m
    foreach (band_out.words[lane])
      for (int k = 0; k < MPAR; k++) begin
        int position = band_out.z_band ? band_word : band_word * MPAR + k;
        int expected;
        int got;
        if (band_out.z_band && k != band_word % MPAR) continue;
        expected = band_out.f.word_w[band_out.h*1024+band_out.words[lane]][position];
        got = to_signed(int'(vif.lane_out_w[(lane*MPAR+k)*W_W+:W_W]), W_W);
        if (got != expected)
          fail($sformatf("%s pass %0d word %0d position %0d on lane %0d: expected W %0d, got %0d",
                         band_out.f.describe(), band_out.h, band_out.words[lane], position, lane,
                         expected, got));
      end
    w_words += band_out.words.size();
    if (++band_word == band_out.span) begin
      band_out = null;
      w_bands++;
    end
  endfunction

  // R and D of every write-back of a frame that kept its passes against the
  // model's D after the write's pass. A word is written once in each X and Y
  // pass and m times in a Z pass, for tile rows 0 to m - 1 in turn, and the Z
  // write of tile row r carries rows 0 to r from this pass and the later rows
  // from the last. The counts are of Z-pass samples whose D differs between
  // the two passes, so that both parts of that rule are seen to be checked.
  function void check_write_back();
    engine_pass_frame f;
    int slot = int'(vif.eng_wr_slot);
    int addr = int'(vif.eng_wr_addr);
    int count;
    int step;
    int h;
    int last_row;
    if (slot >= NSLOT || slot_frame[slot] == null || !$cast(f, slot_frame[slot])) return;
    count = writes[slot][addr] - 1;
    step = count % (MPAR + 2);
    h = 3 * (count / (MPAR + 2)) + ((step < 2) ? step + 1 : 3);
    last_row = (step < 2) ? MPAR - 1 : step - 2;
    if (h > f.exp_half)
      fail($sformatf("%s: word %0d written in pass %0d, the model stops at %0d", f.describe(), addr, h,
                     f.exp_half));

    for (int r = 0; r < MPAR; r++)
      for (int c = 0; c < MPAR; c++) begin
        logic [SAMPLE_W-1:0] sample;
        int row;
        int col;
        int pass;
        int got_r;
        bit expected;
        word_position(f, addr, r, c, row, col);
        sample = vif.eng_wr_data[(r*MPAR+c)*SAMPLE_W+:SAMPLE_W];
        got_r = to_signed(int'(sample[SMP_R_LSB+:R_W]), R_W);
        pass = (r <= last_row) ? h : h - 1;
        expected = f.pass_d[pass][128*row+col];
        if (h % 3 == 0 && f.pass_d[h][128*row+col] != f.pass_d[h-1][128*row+col]) begin
          if (pass == h) z_new_samples++;
          else z_old_samples++;
        end
        if (sample[SMP_D_BIT] !== expected || got_r != f.r[row][col])
          fail($sformatf({"%s, pass %0d write of word %0d, x %0d y %0d z %0d: ",
                          "expected R %0d and the D %0d of pass %0d, got R %0d D %b"},
                         f.describe(), h, addr, f.cube_x(row, col), f.cube_y(row, col), f.cube_z(row, col),
                         f.r[row][col], expected, pass, got_r, sample[SMP_D_BIT]));
      end

    d_writes++;
  endfunction

  // The choice may be made on the slot states of the cycle before the take,
  // so only a slot READY in both cycles has to lose to an older one.
  function void check_oldest(int slot);
    int seq = int'(vif.slot_desc[slot*DESC_W+DS_SEQ_LSB+:`EKT_SEQ_W]);
    for (int s = 0; s < NSLOT; s++) begin
      int other = int'(vif.slot_desc[s*DESC_W+DS_SEQ_LSB+:`EKT_SEQ_W]);
      bit waiting = state_of(s) == `EKT_SLOT_READY && state_last[s] == `EKT_SLOT_READY;
      if (s != slot && waiting) choices++;
      if (s != slot && waiting && older(other, seq))
        fail($sformatf("engine took slot %0d (seq %0d) while slot %0d (seq %0d) was READY and older",
                       slot, seq, s, other));
    end
  endfunction

  // A Z pass reads and writes every word once for each tile row
  function void check_write_counts(int slot);
    int expected = done_half[slot];
    if (slot_frame[slot] != null && slot_frame[slot].prof.cube())
      expected += (MPAR - 1) * (done_half[slot] / 3);
    for (int a = 0; a < NWORDS; a++)
      if (reads[slot][a] != expected || writes[slot][a] != expected)
        fail($sformatf("slot %0d word %0d read %0d and written %0d times in %0d passes, expected %0d",
                       slot, a, reads[slot][a], writes[slot][a], done_half[slot], expected));
  endfunction

  task monitor_run();
    forever begin
      @(negedge vif.clk);
      // Sample after the drivers of this negedge have settled
      #1;
      cycle++;
      if (!vif.rst_n) monitor_reset();
      else monitor_cycle();
    end
  endtask

  task reset(int cycles);
    @(negedge vif.clk);
    vif.rst_n = 0;
    drive_idle();
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1;
  endtask

  // Frame construction
  function engine_frame make_frame(engine_profile p, string kind);
    engine_frame f = new(p, kind);
    real amplitude = 0.5 * p.rmax();
    case (kind)
      "light": f.fill_noisy(amplitude, amplitude / 2.6);
      "medium": f.fill_noisy(amplitude, amplitude / 2.0);
      "heavy": f.fill_noisy(amplitude, amplitude / 1.6);
      "random": f.fill_random();
      "one_flip": f.fill_flips(1);
      "skip_sign": f.fill_skip_sign();
      "steer":
      if (p.cube()) f.fill_steer_cube(MPAR, p.threshold);
      else f.fill_steer(MPAR, p.threshold);
      "clean": f.fill_flips(0);
      default: $fatal(1, "unknown frame kind %s", kind);
    endcase
    f.lenerr = ($urandom_range(7) == 0);
    f.predict();
    return f;
  endfunction

  function void add(engine_profile p, string kind);
    engine_frame f = make_frame(p, kind);
    load_queue.push_back(f);
    frames_expected++;
    if (p.adapt)
      for (int h = 2; h <= f.exp_half; h++)
        if (ekt_dpi_frame_sc(h - 1) + ekt_dpi_frame_nb(h - 1) * p.beta[h] == 0) zero_estimates++;
  endfunction

  function engine_profile random_profile(int idx, int q);
    engine_profile p = new(idx, q);
    p.code = $urandom_range(2);
    p.s_rows = $urandom_range(48);
    p.s_cols = $urandom_range(48);
    return p;
  endfunction

  // A 3D profile with shortening of 0 to 12 on either side, maximum
  // shortening now and then, and one to three iterations (one or two at m = 2)
  function engine_profile cube_profile(int idx, int q);
    engine_profile p = new(idx, q);
    int short_choice[5] = '{0, 1, 5, 12, 12};
    p.code = `EKT_CODE_3D;
    p.s_rows = ($urandom_range(1) == 0) ? short_choice[$urandom_range(4)] : $urandom_range(`EKT_SMAX3);
    p.s_cols = ($urandom_range(1) == 0) ? short_choice[$urandom_range(4)] : $urandom_range(`EKT_SMAX3);
    p.limit = $urandom_range((MPAR == 2) ? 2 : 3, 1);
    return p;
  endfunction

  // The published schedule in normalized units (0, 0.2, 0.3, 0.5, 0.7, 0.9,
  // 1, 1) with ADAPT set
  function void adaptive(engine_profile p);
    int schedule[8] = '{0, 3, 5, 8, 11, 14, 16, 16};
    p.adapt = 1;
    for (int h = 1; h <= `EKT_NHALF; h++) p.alpha[h] = (h <= 8) ? schedule[h-1] : `EKT_ALPHA_MAX;
  endfunction

  // Adaptive, eight iterations and no early termination, so h reaches 16
  function engine_profile adaptive_limit(int idx);
    engine_profile p = new(idx, Q);
    adaptive(p);
    p.limit = 8;
    p.early_term = 0;
    p.alpha[16] = 12;
    return p;
  endfunction

  // Scenarios
  function int frames(int count);
    return (MPAR == 2) ? count : 3 * count;
  endfunction

  function void build(string name);
    engine_profile p[8];
    string noisy[4] = '{"light", "medium", "heavy", "one_flip"};
    string rough[4] = '{"light", "medium", "heavy", "random"};
    for (int i = 0; i < 8; i++) p[i] = new(i, Q);
    case (name)
      "eng_one_context": begin
        max_in_flight = 1;
        p[3] = random_profile(3, Q);
        p[3].limit = 3;
        for (int n = 0; n < frames(6); n++) add(p[(n%3 == 1) ? 3 : 0], rough[n%4]);
        add(p[0], "one_flip");
      end
      "eng_two_contexts": begin
        burst_start = 1;
        long_drains = 1;
        p[1].code = 1;
        p[1].s_rows = 10;
        p[1].s_cols = 20;
        p[1].limit = 3;
        p[1].threshold = 6;
        for (int n = 0; n < frames(10); n++) add(p[n%2], noisy[$urandom_range(3)]);
      end
      "eng_et_off": begin
        p[2] = random_profile(2, Q);
        p[2].early_term = 0;
        p[2].limit = (MPAR > 2) ? 3 : 2;
        p[5].early_term = 0;
        p[5].limit = 1;
        for (int n = 0; n < frames(6); n++) add(p[(n%3 == 2) ? 5 : 2], noisy[$urandom_range(3)]);
      end
      "eng_limits": begin
        p[4].limit = 1;
        p[6].limit = 8;
        p[7].limit = 8;
        p[7].early_term = 0;
        p[7].threshold = Q;
        for (int n = 0; n < frames(2); n++) begin
          add(p[4], "light");
          add(p[6], "random");
          add(p[4], "heavy");
          add(p[7], "light");
          add(p[6], "medium");
          add(p[4], "random");
        end
      end
      "eng_codes": begin
        for (int code = 0; code < 3; code++) begin
          p[code] = random_profile(code, Q);
          p[code].code = code;
          p[code].limit = 3;
          p[code].threshold = (code == 1) ? VMAX : $urandom_range(8, 2);
        end
        for (int n = 0; n < frames(9); n++) add(p[n%3], noisy[$urandom_range(2)]);
      end
      "eng_max_shorten": begin
        for (int i = 0; i < 3; i++) begin
          p[i].s_rows = 48;
          p[i].s_cols = 48;
        end
        p[1].code = 2;
        p[1].threshold = 4;
        p[1].alpha[2] = 2;
        p[1].alpha[3] = 3;
        p[2].code = 1;
        p[2].early_term = 0;
        p[2].limit = 2;
        for (int n = 0; n < frames(9); n++) add(p[n%3], rough[$urandom_range(3)]);
      end
      "eng_skip_sign": begin
        p[2].alpha[2] = 1;
        p[2].alpha[3] = 2;
        p[2].threshold = 3;
        for (int n = 0; n < frames(4); n++) add(p[2], (n%3 == 2) ? "medium" : "skip_sign");
      end
      "eng_limit_one_late_fix": begin
        p[1] = random_profile(1, Q);
        p[1].limit = 1;
        p[3] = random_profile(3, Q);
        p[3].limit = 1;
        p[3].early_term = 0;
        for (int n = 0; n < frames(6); n++) add(p[(n%2) ? 3 : 1], "one_flip");
        foreach (load_queue[i])
          if (load_queue[i].exp_half != 2 || load_queue[i].exp_fail != 0)
            $fatal(1, "seed %0d: model gives half %0d fail %0d for %s, expected half 2 fail 0",
                   seed, load_queue[i].exp_half, load_queue[i].exp_fail, load_queue[i].describe());
      end
      "eng_random_profiles": begin
        long_drains = 1;
        for (int n = 0; n < frames(8); n++) begin
          engine_profile profile = random_profile(n % 8, Q);
          profile.limit = ($urandom_range(3) == 0) ? $urandom_range(8, 1) : $urandom_range(3, 1);
          profile.early_term = $urandom_range(3) != 0;
          profile.threshold = $urandom_range(VMAX);
          for (int h = 1; h <= `EKT_NHALF; h++) begin
            profile.alpha[h] = ($urandom_range(3) == 0) ? `EKT_ALPHA_MAX * $urandom_range(1) : $urandom_range(`EKT_ALPHA_MAX);
            profile.beta[h] = ($urandom_range(3) == 0) ? (1 << BETA_W) - 1 : $urandom_range((1 << BETA_W) - 1);
          end
          add(profile, rough[$urandom_range(3)]);
        end
      end
      "eng_oldest_ready": begin
        p[1].limit = 2;
        p[1].early_term = 0;
        for (int n = 0; n < NSLOT; n++) add(p[1], "light");
      end
      "eng_steer": begin
        for (int i = 0; i < 4; i++) begin
          int short_choice[4] = '{0, 13, 20, 48};
          p[i] = random_profile(i, Q);
          p[i].s_rows = short_choice[$urandom_range(3)];
          p[i].s_cols = short_choice[$urandom_range(3)];
          p[i].threshold = (Q == 4) ? $urandom_range(6, 2) : $urandom_range(10, 3);
          p[i].alpha[2] = 0;
          p[i].limit = 2;
        end
        p[0].s_rows = 20;
        p[0].s_cols = 13;
        p[1].s_rows = 0;
        p[1].s_cols = 0;
        for (int n = 0; n < frames(8); n++) add(p[n%4], "steer");
      end
      "eng_cube_steer": begin
        // X and Y bands whose decoded lines change from band to band. With
        // alpha[2] = 0 the Y pass sees the channel values again.
        for (int i = 0; i < 3; i++) begin
          p[i] = cube_profile(i, Q);
          p[i].threshold = (Q == 4) ? $urandom_range(6, 2) : $urandom_range(10, 3);
          p[i].alpha[2] = 0;
          p[i].limit = 1;
        end
        p[0].s_rows = 0;
        p[0].s_cols = 0;
        p[1].s_rows = `EKT_SMAX3;
        p[1].s_cols = 5;
        for (int n = 0; n < ((MPAR == 2) ? 2 : 6); n++) add(p[n%3], "steer");
      end
      "eng_z_period": begin
        // Two iterations of noisy 3D frames in both contexts, so that Z
        // passes follow other passes and each other's words
        burst_start = 1;
        for (int i = 0; i < 2; i++) begin
          p[i] = cube_profile(i, Q);
          p[i].early_term = 0;
          p[i].limit = 2;
          p[i].threshold = $urandom_range(4, 1);
        end
        for (int n = 0; n < ((MPAR == 2) ? 2 : 4); n++) add(p[n%2], (n % 2) ? "heavy" : "medium");
      end
      "eng_cube_reset": begin
        p[0] = cube_profile(0, Q);
        p[0].early_term = 0;
        p[0].limit = 1;
        add(p[0], "heavy");
        add(p[0], "medium");
        add(p[0], "light");
      end
      "eng_reset", "eng_adapt_reset": begin
        if (name == "eng_adapt_reset") begin
          adaptive(p[0]);
          p[0].early_term = 0;
        end
        add(p[0], "heavy");
        add(p[0], "random");
        add(p[0], "medium");
      end
      "eng_reset_take", "eng_reset_take_done": begin
        p[1].limit = 1;
        p[1].early_term = 0;
        for (int n = 0; n < ((name == "eng_reset_take") ? 1 : NSLOT); n++) add(p[1], "light");
        add(p[0], "medium");
      end
      "eng_adapt_one_context": begin
        max_in_flight = 1;
        for (int i = 0; i < 3; i++) begin
          p[i] = random_profile(i, Q);
          p[i].limit = $urandom_range(4, 2);
          adaptive(p[i]);
        end
        p[1].early_term = 0;
        p[2].alpha[3] = 0;
        p[2].alpha[5] = 0;
        p[3] = adaptive_limit(3);
        for (int n = 0; n < frames(5); n++) add(p[n%3], rough[n%4]);
        add(p[3], "medium");
        add(p[0], "one_flip");
      end
      "eng_adapt_two_contexts": begin
        burst_start = 1;
        long_drains = 1;
        p[1] = random_profile(1, Q);
        p[1].limit = 3;
        p[1].threshold = $urandom_range(8, 3);
        adaptive(p[1]);
        p[2].code = 1;
        p[2].s_rows = 10;
        p[2].s_cols = 20;
        adaptive(p[2]);
        for (int n = 0; n < frames(9); n++) add(p[n%3], noisy[$urandom_range(3)]);
      end
      "eng_adapt_stop_then_table": begin
        // Adaptive frames that stop early between frames with ADAPT clear
        // that run to their limit, so the frame waiting READY when an
        // adaptive frame stops has ADAPT clear
        p[1] = random_profile(1, Q);
        adaptive(p[1]);
        p[2] = random_profile(2, Q);
        p[2].early_term = 0;
        p[2].limit = 3;
        for (int n = 0; n < frames(9); n++) add(p[(n%3 == 0) ? 1 : 2], (n % 3 == 0) ? "light" : "medium");
      end
      "eng_adapt_corners": begin
        // E = 0: a strong codeword gives every position beta, and beta[2] =
        // beta[3] = 0 make the estimate zero
        p[1].threshold = $urandom_range(1) ? VMAX : 4;
        adaptive(p[1]);
        p[1].early_term = 0;
        p[1].limit = 2;
        p[1].beta[2] = 0;
        p[1].beta[3] = 0;
        // Clamp: alpha 16 over an estimate of about one per position
        adaptive(p[2]);
        for (int h = 1; h <= `EKT_NHALF; h++) begin
          p[2].alpha[h] = `EKT_ALPHA_MAX;
          p[2].beta[h] = 1;
        end
        // A zero alpha and the last half-iteration
        p[3] = adaptive_limit(3);
        p[3].alpha[4] = 0;
        p[3].alpha[9] = 0;
        for (int n = 0; n < frames(2); n++) begin
          add(p[1], "clean");
          add(p[2], "light");
          add(p[3], "medium");
        end
        p[4] = random_profile(4, Q);
        adaptive(p[4]);
        p[4].limit = 3;
        add(p[4], "random");
        load_queue[load_queue.size()-1].sr_override = (1 << SR_W) - 1;
        load_queue[load_queue.size()-1].predict();
      end
      "eng_adapt_take_collision": begin
        adaptive(p[1]);
        p[1].limit = 1;
        p[1].early_term = 0;
        p[2].limit = 1;
        for (int n = 0; n < 2 * COLLISION_OFFSETS; n++) add(p[(n%2) ? 1 : 2], "light");
      end
      "eng_adapt_random_profiles": begin
        long_drains = 1;
        for (int n = 0; n < frames(8); n++) begin
          engine_profile profile = random_profile(n % 8, Q);
          profile.limit = ($urandom_range(3) == 0) ? $urandom_range(8, 1) : $urandom_range(3, 1);
          profile.early_term = $urandom_range(3) != 0;
          profile.threshold = $urandom_range(VMAX);
          profile.adapt = $urandom_range(3) != 0;
          for (int h = 1; h <= `EKT_NHALF; h++) begin
            profile.alpha[h] = ($urandom_range(3) == 0) ? `EKT_ALPHA_MAX * $urandom_range(1) : $urandom_range(`EKT_ALPHA_MAX);
            profile.beta[h] = ($urandom_range(3) == 0) ? (1 << BETA_W) - 1 : $urandom_range((1 << BETA_W) - 1);
          end
          add(profile, rough[$urandom_range(3)]);
        end
      end
      "eng_cube": begin
        // 3D frames, clean and noisy, shortened, early termination on
        string kinds[6] = '{"clean", "light", "medium", "one_flip", "heavy", "random"};
        long_drains = 1;
        for (int i = 0; i < 4; i++) begin
          p[i] = cube_profile(i, Q);
          p[i].threshold = (i == 3) ? VMAX : $urandom_range(8, 2);
        end
        p[0].s_rows = 0;
        p[0].s_cols = 0;
        p[1].s_rows = `EKT_SMAX3;
        p[1].s_cols = `EKT_SMAX3;
        for (int n = 0; n < ((MPAR == 2) ? 4 : 10); n++) add(p[n%4], kinds[n%6]);
      end
      "eng_cube_et_off": begin
        // Early termination off runs every frame to 3L passes, L = 1 and 5
        p[1] = cube_profile(1, Q);
        p[1].early_term = 0;
        p[1].limit = 1;
        p[2] = cube_profile(2, Q);
        p[2].early_term = 0;
        p[2].limit = (MPAR == 2) ? 2 : `EKT_LIMIT3_MAX;
        p[3] = cube_profile(3, Q);
        p[3].limit = `EKT_LIMIT3_MAX;
        for (int n = 0; n < ((MPAR == 2) ? 3 : 6); n++) add(p[n%3+1], noisy[$urandom_range(3)]);
      end
      "eng_cube_adapt": begin
        for (int i = 0; i < 3; i++) begin
          p[i] = cube_profile(i, Q);
          adaptive(p[i]);
        end
        p[1].early_term = 0;
        p[2].alpha[3] = 0;
        for (int n = 0; n < ((MPAR == 2) ? 3 : 6); n++) add(p[n%3], rough[n%4]);
      end
      "eng_mixed": begin
        // Square and 3D frames in turn, so that the two contexts hold one of each
        burst_start = 1;
        long_drains = 1;
        p[1] = random_profile(1, Q);
        p[1].limit = $urandom_range(4, 2);
        p[2] = cube_profile(2, Q);
        p[3] = random_profile(3, Q);
        p[3].early_term = 0;
        p[3].limit = 2;
        p[4] = cube_profile(4, Q);
        p[4].early_term = 0;
        p[4].limit = 1;
        adaptive(p[4]);
        for (int n = 0; n < ((MPAR == 2) ? 4 : 8); n++) add(p[(n%2) ? ((n%4 == 1) ? 2 : 4) : ((n%4 == 0) ? 1 : 3)], noisy[$urandom_range(3)]);
      end
      "eng_cube_grid": begin
        // The grid of the three-pass failure rule at s_y = 3, s_x = 2, L = 1,
        // ET off and no skipping, on the steered profile (alpha[2] = 0), where
        // the Y pass sets the grid again and FAIL must be set, and on the
        // carried one (alpha[2] = 16), which converges. Noisy frames follow
        // because the grid's Z pass changes no D bit.
        bit steered_set[4] = '{1, 0, 1, 1};
        bit carried_set[4] = '{1, 0, 0, 0};
        engine_grid grid;
        for (int i = 1; i <= 2; i++) begin
          p[i].code = `EKT_CODE_3D;
          p[i].s_rows = 3;
          p[i].s_cols = 2;
          p[i].limit = 1;
          p[i].early_term = 0;
          p[i].alpha[2] = (i == 1) ? 0 : `EKT_ALPHA_MAX;
        end
        grid = new(p[1].s_rows, p[1].s_cols);
        $display("grid at x0 %0d, y %p, z %p", grid.x0, grid.ys, grid.zs);
        for (int n = 0; n < ((MPAR == 2) ? 2 : 4); n++) begin
          engine_grid_frame f;
          if (n % 2 == 0) begin
            f = new(p[1], "grid, steered", grid);
            grid.check_model(f, steered_set, 1);
          end else begin
            f = new(p[2], "grid, carried", grid);
            grid.check_model(f, carried_set, 0);
          end
          load_queue.push_back(f);
          frames_expected++;
          d_writes_expected += f.writes(MPAR, NWORDS);
        end
        p[3] = cube_profile(3, Q);
        p[3].threshold = $urandom_range(8, 2);
        for (int n = 0; n < ((MPAR == 2) ? 1 : 2); n++) begin
          engine_pass_frame f = new(p[3], (n == 0) ? "heavy" : "medium");
          real amplitude = 0.5 * p[3].rmax();
          f.fill_noisy(amplitude, amplitude / ((n == 0) ? 1.6 : 2.0));
          f.predict();
          f.keep_passes();
          load_queue.push_back(f);
          frames_expected++;
          d_writes_expected += f.writes(MPAR, NWORDS);
        end
      end
      default: $fatal(1, "unknown test %s", name);
    endcase

    // Early termination off always runs the limit
    foreach (load_queue[i])
      if (!load_queue[i].prof.early_term && load_queue[i].exp_half != load_queue[i].prof.passes())
        $fatal(1, "seed %0d: model gives half %0d with early termination off for %s", seed,
               load_queue[i].exp_half, load_queue[i].describe());

    // A cube frame's passes last up to 1,024/m bands, and a frame beside one
    // waits for them
    foreach (load_queue[i])
      if (load_queue[i].prof.cube())
        stall_limit = max_int(stall_limit, 4 * (load_queue[i].exp_half + 2) * (BANDS_Z * z_band_bound() + 400));
  endfunction

  // Upper bound of a Z band's period. At m = 16 it depends on the Z
  // read-to-write latency, so the budgets allow four times the reads.
  function int z_band_bound();
    return (MPAR == 16) ? 4 * BAND_READS : BAND_CYCLES;
  endfunction

  function int max_int(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function int cycle_budget();
    int budget = 4 * NWORDS + 2000;
    foreach (load_queue[i])
      if (load_queue[i].prof.cube())
        budget += 3 * NWORDS + (load_queue[i].exp_half + 2) * 2 * (BANDS_Z * z_band_bound() + 400);
      else budget += 3 * NWORDS + (load_queue[i].exp_half + 2) * (NWORDS + 400);
    return 2 * budget;
  endfunction

  task watchdog(int limit);
    repeat (limit) @(negedge vif.clk);
    fail($sformatf("watchdog: test not finished after %0d cycles", limit));
  endtask

  task run(string name);
    int budget;
    drive_idle();
    vif.rst_n = 0;
    build(name);
    budget = cycle_budget();
    fork
      monitor_run();
      watchdog(budget);
    join_none
    repeat (6) @(negedge vif.clk);
    vif.rst_n = 1;

    if (name == "eng_reset" || name == "eng_adapt_reset" || name == "eng_cube_reset") run_reset();
    else if (name == "eng_reset_take") run_reset_take(0);
    else if (name == "eng_reset_take_done") run_reset_take(1);
    else if (name == "eng_oldest_ready") run_oldest_ready();
    else if (name == "eng_adapt_take_collision") run_take_collision();
    else
      fork
        ingress_run();
        egress_run();
      join

    // Idle engine and skip counts
    repeat (IDLE_LIMIT + 8) @(negedge vif.clk);
    if (skip_rows != exp_skip_rows || skip_cols != exp_skip_cols || skip_z != exp_skip_z)
      fail($sformatf("skipped words: expected rows %0d columns %0d Z %0d, got rows %0d columns %0d Z %0d",
                     exp_skip_rows, exp_skip_cols, exp_skip_z, skip_rows, skip_cols, skip_z));
    if ((name == "eng_two_contexts" || name == "eng_mixed") && max_decoding < 2)
      fail("the two contexts were never active together");
    if (name == "eng_mixed" && mixed_seen == 0) fail("a square and a 3D frame never decoded together");
    if (!gates_seen) fail("no lane clock gate ever opened");
    foreach (band_queue[i])
      if (band_queue[i].words.size() != 0)
        fail($sformatf("%s half %0d band %0d decoded by the model never left the lanes", band_queue[i].f.describe(),
                       band_queue[i].h, band_queue[i].band));
    if (w_bands == 0) fail("no lane W value was checked");
    if (name.substr(0, 8) == "eng_adapt" && coef_adapted == 0) fail("no adaptive A differed from the table");
    if (name == "eng_adapt_corners" && (coef_clamped == 0 || zero_estimates == 0))
      fail($sformatf("corners missed: %0d clamped A, %0d zero estimates", coef_clamped, zero_estimates));
    if (name == "eng_adapt_take_collision" && coef_held == 0)
      fail("no decision result waited behind a take");
    if (name == "eng_adapt_stop_then_table" && stop_then_table == 0)
      fail("no frame with ADAPT clear was taken right after an adaptive frame stopped");
    if (d_writes != d_writes_expected)
      fail($sformatf("D checked on %0d word writes, expected %0d", d_writes, d_writes_expected));
    if (name == "eng_cube_grid" && (z_new_samples == 0 || z_old_samples == 0))
      fail($sformatf("Z writes checked %0d changed samples of their own pass and %0d of the pass before",
                     z_new_samples, z_old_samples));
    check_schedule(name);
    $display("W checked on %0d bands, %0d lane words", w_bands, w_words);
    if (d_writes != 0)
      $display("R and D checked on %0d word writes, Z writes on %0d changed samples of their pass and %0d of the last",
               d_writes, z_new_samples, z_old_samples);
    $display("A checked on %0d updates, %0d adapted away from the table, %0d clamped, %0d zero estimates, %0d table takes after an adaptive stop",
             coef_updates, coef_adapted, coef_clamped, zero_estimates, stop_then_table);
    $display("%0d frames, %0d cycles, skipped rows %0d columns %0d Z %0d, %0d takes with a choice of slot",
             frames_done, cycle, skip_rows, skip_cols, skip_z, choices);
    if (mixed_seen != 0) $display("%0d cycles with a square and a 3D frame decoding together", mixed_seen);
    $display("TEST PASSED");
    $finish;
  endtask

  // Band spacing and Z revisits seen at the memory ports
  function void check_schedule(string name);
    int z_floor = (MPAR == 16) ? max_int(16, (z_latency_max + 4) / 4) : BAND_CYCLES;
    $display("read-to-write latency %0d (Z %0d), band periods square %0d to %0d, X and Y %0d to %0d, Z %0d to %0d",
             latency_max, z_latency_max, square_period_min, square_period_max, xy_period_min, xy_period_max,
             z_period_min, z_period_max);
    if (z_bands != 0)
      $display("%0d Z bands, shortest wait from a Z write-back to the next read of the word %0d cycles", z_bands,
               z_revisit_min);
    $display("bands whose decoded lanes differ from the band before: %0d square, %0d X and Y", square_mask_changes,
             xy_mask_changes);
    if (name == "eng_z_period") begin
      if (z_bands == 0 || xy_period_max == 0) fail("no X, Y or Z band was seen");
      if (xy_period_min != BAND_CYCLES || xy_period_max != BAND_CYCLES)
        fail($sformatf("X and Y bands start %0d to %0d cycles apart, expected %0d", xy_period_min, xy_period_max,
                       BAND_CYCLES));
      if (z_period_min != z_period_max)
        fail($sformatf("Z bands start %0d to %0d cycles apart, expected one period", z_period_min, z_period_max));
      if (z_period_min < z_floor || (MPAR != 16 && z_period_min != BAND_CYCLES))
        fail($sformatf("Z bands start %0d cycles apart with a Z read-to-write latency of %0d, expected %s%0d",
                       z_period_min, z_latency_max, (MPAR == 16) ? "at least " : "", z_floor));
    end
    if (name == "eng_cube_steer" && xy_mask_changes == 0) fail("no X or Y band decoded other lanes than the band before it");
    if (name == "eng_steer" && square_mask_changes == 0) fail("no square band decoded other lanes than the band before it");
  endfunction

  // A free context takes a slot in the cycle it becomes READY, and two busy
  // contexts leave one slot, so the frame store never offers a context two
  // READY slots in normal operation. Here every slot is loaded and marked
  // READY youngest first while the testbench shows the engine READY slots as
  // LOADING, and then all three appear at once. The sequence numbers wrap
  // (254, 255, 0) and the oldest frame sits in the highest slot, so neither
  // the slot index nor the READY order names the oldest. By the oldest-READY
  // rule the contexts must take 254 and then 255, and 0 only once a context
  // is free again.
  task run_oldest_ready();
    engine_frame batch[$];
    int slots[NSLOT] = '{2, 0, 1};
    int expected[$];
    vif.ready_hidden = 1;
    seq_next = 254;
    for (int i = 0; i < NSLOT; i++) begin
      batch.push_back(load_queue.pop_front());
      claim(batch[i], slots[i]);
      write_words(batch[i]);
    end
    for (int i = NSLOT - 1; i >= 0; i--) mark_ready(batch[i]);
    repeat (8) @(negedge vif.clk);
    if (takes.size() != 0) fail("engine took a slot that it was shown as LOADING");
    vif.ready_hidden = 0;

    egress_run();
    foreach (batch[i]) expected.push_back(batch[i].slot);
    if (takes != expected)
      fail($sformatf("engine took slots %p, expected %p (oldest READY first)", takes, expected));
    if (choices < 3) fail($sformatf("only %0d other READY slots were passed over", choices));
  endtask

  // A frame with ADAPT clear becomes READY, for a free context, close to the
  // cycle in which the division after the first half-iteration of an
  // adaptive frame ends, at a different offset each time, so that a take
  // and a division result meet in one cycle
  task run_take_collision();
    frames_expected = 0;
    for (int n = 0; n < COLLISION_OFFSETS; n++) begin
      engine_frame table_frame = load_queue.pop_front();
      engine_frame adaptive_frame = load_queue.pop_front();
      claim(table_frame, free_slot());
      write_words(table_frame);
      claim(adaptive_frame, free_slot());
      write_words(adaptive_frame);
      mark_ready(adaptive_frame);
      wait_state(adaptive_frame.slot, `EKT_SLOT_DECODING, REQUEST_LIMIT, "ready");
      @(negedge vif.clk);
      while (total_writes(adaptive_frame.slot) < NWORDS) @(negedge vif.clk);
      repeat (10 + n) @(negedge vif.clk);
      mark_ready(table_frame);
      frames_expected += 2;
      egress_run();
    end
    $display("%0d decision results waited behind a take", coef_held);
  endtask

  function int total_writes(int slot);
    int total = 0;
    for (int a = 0; a < NWORDS; a++) total += writes[slot][a];
    return total;
  endfunction

  // Reset with two frames decoding, then a claim in the first cycle after it
  task run_reset();
    engine_frame late = load_queue.pop_back();
    frames_expected = 0;
    ingress_run();
    while (state_of(order[0].slot) != `EKT_SLOT_DECODING ||
           state_of(order[1].slot) != `EKT_SLOT_DECODING)
      @(negedge vif.clk);
    // The adaptive variant resets inside the division that follows the
    // first half-iteration of the oldest frame
    if (test_name == "eng_adapt_reset") begin
      while (total_writes(order[0].slot) < NWORDS) @(negedge vif.clk);
      repeat ($urandom_range(14, 2)) @(negedge vif.clk);
    end else if (test_name == "eng_cube_reset") begin
      // Inside the Z pass of the oldest frame, while it still has words to read
      while (read_count[order[0].slot] == 0 || !in_z_pass(read_count[order[0].slot] - 1)) begin
        if (state_of(order[0].slot) != `EKT_SLOT_DECODING) fail("the oldest frame left DECODING before its Z pass");
        @(negedge vif.clk);
      end
      repeat ($urandom_range(BANDS_Z * BAND_CYCLES / 2, 2)) @(negedge vif.clk);
      if (!in_z_pass(read_count[order[0].slot] - 1) || read_count[order[0].slot] % (NWORDS * (MPAR + 2)) == 0)
        fail("the oldest frame's Z pass ended before the reset");
      $display("[%0d] reset in the Z pass of %s after %0d of its reads", cycle, order[0].describe(),
               read_count[order[0].slot]);
    end else begin
      repeat ($urandom_range(NWORDS, 20)) @(negedge vif.clk);
    end
    reset($urandom_range(8, 4));

    order.delete();
    for (int s = 0; s < NSLOT; s++) slot_frame[s] = null;
    frames_expected = 1;
    claim(late, 0, 1);
    write_words(late);
    mark_ready(late);
    egress_run();
  endtask

  // Drop rst_n in the cycle of a take. The first reset edge clears the slot
  // states and contexts that the take was decided from, so only the rst_n
  // term of the take keeps it low, and a_no_take_in_reset fails without it.
  task reset_at_take(int slot, bit done);
    int state[NSLOT];
    for (int s = 0; s < NSLOT; s++) state[s] = state_of(s);
    if (state[slot] != `EKT_SLOT_READY || vif.eng_take !== 1'b1 || vif.eng_take_slot !== 2'(slot) ||
        vif.eng_done !== done)
      fail($sformatf("expected a take of READY slot %0d with done %0d, got slot states %p take %b slot %0d done %b",
                     slot, done, state, vif.eng_take, vif.eng_take_slot, vif.eng_done));
    if (done) $display("[%0d] reset in the cycle of the take of slot %0d, a context freeing", cycle, slot);
    else $display("[%0d] reset in the cycle of the take of slot %0d, both contexts free", cycle, slot);
    vif.rst_n = 0;
    drive_idle();
    repeat ($urandom_range(8, 4)) @(negedge vif.clk);
    vif.rst_n = 1;
    order.delete();
    for (int s = 0; s < NSLOT; s++) slot_frame[s] = null;
  endtask

  // Reset in the cycle a slot becomes READY with both contexts free, or with
  // done set, in the cycle a context frees while the third slot waits READY.
  // A frame claimed in the first cycle after the reset must then decode
  // normally.
  task run_reset_take(bit done);
    engine_frame late = load_queue.pop_back();
    frames_expected = 0;
    if (!done) begin
      engine_frame first = load_queue.pop_front();
      claim(first, $urandom_range(NSLOT - 1));
      write_words(first);
      request_ready(first);
      reset_at_take(first.slot, 0);
    end else begin
      engine_frame batch[$];
      int slots[$] = '{0, 1, 2};
      int waiting;
      slots.shuffle();
      for (int i = 0; i < NSLOT; i++) begin
        batch.push_back(load_queue.pop_front());
        claim(batch[i], slots[i]);
        write_words(batch[i]);
      end
      foreach (batch[i]) mark_ready(batch[i]);
      waiting = batch[NSLOT-1].slot;
      if (state_of(waiting) != `EKT_SLOT_READY || state_of(batch[0].slot) != `EKT_SLOT_DECODING ||
          state_of(batch[1].slot) != `EKT_SLOT_DECODING)
        fail($sformatf("expected slot %0d READY behind two DECODING slots", waiting));
      while (vif.eng_done !== 1'b1) @(negedge vif.clk);
      reset_at_take(waiting, 1);
    end

    frames_expected = 1;
    claim(late, $urandom_range(NSLOT - 1), 1);
    write_words(late);
    mark_ready(late);
    egress_run();
  endtask
endclass
