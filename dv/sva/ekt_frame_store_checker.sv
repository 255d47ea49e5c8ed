// Slot ownership checks for ekt_frame_store
`include "ekt_defs.vh"

module ekt_frame_store_checker #(
    parameter int MPAR = 8,
    parameter int LLR_WIDTH = 5,
    parameter int DESC_BITS = 1,
    parameter int WORD_BITS = 1,
    parameter int PROFILE_BITS = 1,
    parameter int SR_BITS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic ing_claim,
    input logic [1:0] ing_claim_slot,
    input logic ing_wr_en,
    input logic [1:0] ing_wr_slot,
    input logic ing_ready,
    input logic [1:0] ing_ready_slot,
    input logic eng_take,
    input logic [1:0] eng_take_slot,
    input logic eng_rd_en,
    input logic [1:0] eng_rd_slot,
    input logic eng_wr_en,
    input logic [1:0] eng_wr_slot,
    input logic eng_done,
    input logic [1:0] eng_done_slot,
    input logic egr_take,
    input logic [1:0] egr_take_slot,
    input logic egr_rd_en,
    input logic [1:0] egr_rd_slot,
    input logic egr_free,
    input logic [1:0] egr_free_slot,
    input logic ing_ready_lenerr,
    input logic [SR_BITS-1:0] ing_ready_sr,
    input logic [`EKT_SEQ_W-1:0] ing_claim_seq,
    input logic [PROFILE_BITS-1:0] ing_claim_profile,
    input logic [`EKT_PROF_W-1:0] ing_claim_pidx,
    input logic [`EKT_HALF_W-1:0] eng_done_half,
    input logic eng_done_fail,
    input logic [3*`EKT_SLOT_W-1:0] slot_state,
    input logic [3*DESC_BITS-1:0] slot_desc,
    input logic [2:0] write_enable,
    input logic [2:0] read_enable,
    input logic [2:0] ingress_write,
    input logic [2:0] engine_write,
    input logic [2:0] engine_read,
    input logic [2:0] egress_read,
    input logic [3*WORD_BITS-1:0] read_bus,
    input logic [WORD_BITS-1:0] eng_rd_data,
    input logic [WORD_BITS-1:0] egr_rd_data
);

  `include "ekt_params.vh"

  localparam logic [2:0] FREE = `EKT_SLOT_FREE;
  localparam logic [2:0] LOADING = `EKT_SLOT_LOADING;
  localparam logic [2:0] READY = `EKT_SLOT_READY;
  localparam logic [2:0] DECODING = `EKT_SLOT_DECODING;
  localparam logic [2:0] DONE = `EKT_SLOT_DONE;
  localparam logic [2:0] DRAINING = `EKT_SLOT_DRAINING;

  function automatic logic [`EKT_SLOT_W-1:0] state_of(logic [1:0] slot);
    return (slot < 2'd3) ? slot_state[slot*`EKT_SLOT_W+:`EKT_SLOT_W] : 3'd7;
  endfunction

  // The slot's owner must be the requester, in the state the request expects
  function automatic logic allowed(logic request, logic [1:0] slot,
                                   logic [`EKT_SLOT_W-1:0] expected);
    return !request || (state_of(slot) == expected);
  endfunction

  logic requests_owned;
  assign requests_owned = allowed(
      ing_claim, ing_claim_slot, FREE
  ) && allowed(
      ing_wr_en, ing_wr_slot, LOADING
  ) && allowed(
      ing_ready, ing_ready_slot, LOADING
  ) && allowed(
      eng_take, eng_take_slot, READY
  ) && allowed(
      eng_rd_en, eng_rd_slot, DECODING
  ) && allowed(
      eng_wr_en, eng_wr_slot, DECODING
  ) && allowed(
      eng_done, eng_done_slot, DECODING
  ) && allowed(
      egr_take, egr_take_slot, DONE
  ) && allowed(
      egr_rd_en, egr_rd_slot, DRAINING
  ) && allowed(
      egr_free, egr_free_slot, DRAINING
  );

  // Each slot holds one legal state and moves only on its owner's request
  logic [2:0] state_legal;
  logic [2:0] step_legal;
  logic [2:0] desc_owned;
  logic [`EKT_SLOT_W-1:0] state_last[3];
  logic [DESC_W-1:0] desc_last[3];
  logic claim_last, ready_last, take_last, done_last, drain_last, free_last;
  logic [1:0] claim_slot_last, ready_slot_last, take_slot_last, done_slot_last;
  logic [1:0] drain_slot_last, free_slot_last;
  logic [`EKT_SEQ_W-1:0] seq_last;
  logic [PROFILE_W-1:0] profile_last;
  logic [`EKT_PROF_W-1:0] pidx_last;
  logic lenerr_last;
  logic [SR_W-1:0] sr_last;
  logic [`EKT_HALF_W-1:0] half_last;
  logic fail_last;

  always_ff @(posedge clk) begin
    for (int s = 0; s < 3; s++) begin
      state_last[s] <= slot_state[s*`EKT_SLOT_W+:`EKT_SLOT_W];
      desc_last[s]  <= slot_desc[s*DESC_W+:DESC_W];
    end
    claim_last <= ing_claim;
    claim_slot_last <= ing_claim_slot;
    ready_last <= ing_ready;
    ready_slot_last <= ing_ready_slot;
    take_last <= eng_take;
    take_slot_last <= eng_take_slot;
    done_last <= eng_done;
    done_slot_last <= eng_done_slot;
    drain_last <= egr_take;
    drain_slot_last <= egr_take_slot;
    free_last <= egr_free;
    free_slot_last <= egr_free_slot;
    seq_last <= ing_claim_seq;
    profile_last <= ing_claim_profile;
    pidx_last <= ing_claim_pidx;
    lenerr_last <= ing_ready_lenerr;
    sr_last <= ing_ready_sr;
    half_last <= eng_done_half;
    fail_last <= eng_done_fail;
  end

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      logic [`EKT_SLOT_W-1:0] now, last, expected;
      logic [DESC_W-1:0] desc, changed, open_fields;
      logic claimed, readied, finished;
      now = slot_state[s*`EKT_SLOT_W+:`EKT_SLOT_W];
      last = state_last[s];
      desc = slot_desc[s*DESC_W+:DESC_W];
      changed = desc ^ desc_last[s];
      claimed = (last == FREE) && claim_last && (claim_slot_last == s);
      readied = (last == LOADING) && ready_last && (ready_slot_last == s);
      finished = (last == DECODING) && done_last && (done_slot_last == s);
      expected = claimed ? LOADING : readied ? READY
          : (last == READY && take_last && take_slot_last == s) ? DECODING
          : finished ? DONE
          : (last == DONE && drain_last && drain_slot_last == s) ? DRAINING
          : (last == DRAINING && free_last && free_slot_last == s) ? FREE : last;
      state_legal[s] = (now <= DRAINING);
      step_legal[s] = (now == expected);

      // Descriptor fields change only at claim, ready and done
      open_fields = '0;
      if (readied) begin
        open_fields[DS_LENERR_BIT]   = 1'b1;
        open_fields[DS_SR_LSB+:SR_W] = '1;
      end
      if (finished) begin
        open_fields[DS_HALF_LSB+:`EKT_HALF_W] = '1;
        open_fields[DS_FAIL_BIT] = 1'b1;
      end
      desc_owned[s] = claimed ? (desc[DS_SEQ_LSB+:`EKT_SEQ_W] == seq_last && !desc[DS_LENERR_BIT]
                                 && desc[DS_PROFILE_LSB+:PROFILE_W] == profile_last
                                 && desc[DS_PIDX_LSB+:`EKT_PROF_W] == pidx_last
                                 && desc[DS_HALF_LSB+:`EKT_HALF_W] == '0 && !desc[DS_FAIL_BIT]
                                 && desc[DS_SR_LSB+:SR_W] == '0)
          : ((changed & ~open_fields) == '0
             && (!readied || (desc[DS_LENERR_BIT] == lenerr_last && desc[DS_SR_LSB+:SR_W] == sr_last))
             && (!finished || (desc[DS_HALF_LSB+:`EKT_HALF_W] == half_last && desc[DS_FAIL_BIT] == fail_last)));
    end
  end

  // Ports of each RAM driven only by its owner
  logic [2:0] ports_owned;

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      logic [`EKT_SLOT_W-1:0] now;
      now = slot_state[s*`EKT_SLOT_W+:`EKT_SLOT_W];
      ports_owned[s] = (ingress_write[s] == (ing_wr_en && ing_wr_slot == s && now == LOADING))
          && (engine_write[s] == (eng_wr_en && eng_wr_slot == s && now == DECODING))
          && (engine_read[s] == (eng_rd_en && eng_rd_slot == s && now == DECODING))
          && (egress_read[s] == (egr_rd_en && egr_rd_slot == s && now == DRAINING))
          && (write_enable[s] == (ingress_write[s] || engine_write[s]))
          && (read_enable[s] == (engine_read[s] || egress_read[s]));
    end
  end

  // Read data comes back from the slot named two cycles before
  logic [1:0] eng_slot_pipe[2];
  logic [1:0] egr_slot_pipe[2];
  logic [1:0] since_reset;
  logic read_routed;

  always_ff @(posedge clk) begin
    eng_slot_pipe <= '{eng_rd_slot, eng_slot_pipe[0]};
    egr_slot_pipe <= '{egr_rd_slot, egr_slot_pipe[0]};
    if (!rst_n) since_reset <= '0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
  end

  assign read_routed = (since_reset < 2'd2)
      || ((eng_slot_pipe[1] > 2'd2 || eng_rd_data == read_bus[eng_slot_pipe[1]*WORD_W+:WORD_W])
          && (egr_slot_pipe[1] > 2'd2 || egr_rd_data == read_bus[egr_slot_pipe[1]*WORD_W+:WORD_W]));

  logic was_reset;
  always_ff @(posedge clk) was_reset <= rst_n;

  a_request_owned :
  assert property (@(posedge clk) disable iff (!rst_n) requests_owned)
  else $error("frame store: request to a slot its requester does not own, states %h", slot_state);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) &state_legal);

  a_state_step :
  assert property (@(posedge clk) disable iff (!rst_n) was_reset |-> &step_legal)
  else $error("frame store: slot moved without its owner's request, states %h", slot_state);

  a_desc_owned :
  assert property (@(posedge clk) disable iff (!rst_n) was_reset |-> &desc_owned)
  else $error("frame store: descriptor changed outside claim, ready and done");

  a_ports_owned :
  assert property (@(posedge clk) disable iff (!rst_n) &ports_owned)
  else $error("frame store: RAM port driven by a unit that does not own the slot");

  a_read_routed :
  assert property (@(posedge clk) disable iff (!rst_n) read_routed);

  // Exit bound: a frame is DECODING for at most one period per pass, and
  // READY for at most the longest frame time of either context. A pass waits
  // for the other context's longest pass, so an engine that holds a 3D frame
  // gives every frame beside it waits of a whole Z pass.
  // The offsets are sized for the longest band, BAND_READS reads, and a Z
  // band lasts until the Z pass may read its words again (18 cycles at
  // m = 16, BAND_CYCLES below).
  localparam int WRITEBACK_BASE = (`EKT_RAM_RD_LAT + 2) + BAND_READS + WCHK_LAT + 6 + LANE_EMIT_OFS
      + LANE_EMIT_LAT + 1;
  localparam int Z_REVISIT = TILES3 * TILES3;
  localparam int Z_GAP = (WRITEBACK_BASE + Z_REVISIT) / Z_REVISIT;
  localparam int Z_CYCLES = (Z_GAP > BAND_CYCLES && Z_GAP > `EKT_NZ) ? Z_GAP
      : (BAND_CYCLES > `EKT_NZ) ? BAND_CYCLES : `EKT_NZ;
  // A Z band starts at least BAND_READS cycles after a band of another kind,
  // so every wait may take RCV_LATE cycles more.
  localparam int WAIT_SQUARE = (TILES + 1) * BAND_CYCLES - 1 + RCV_LATE;
  localparam int WAIT_CUBE = (BANDS_Z + 1) * Z_CYCLES - 1 + RCV_LATE;
  localparam int ISSUE_SQUARE = (TILES - 1) * BAND_CYCLES + WRITEBACK_BASE + TILES - 1 + 3;
  localparam int ISSUE_XY = (BANDS_XY - 1) * BAND_CYCLES + WRITEBACK_BASE + TILES3 - 1 + 3;
  localparam int ISSUE_Z = (BANDS_Z - 1) * Z_CYCLES + WRITEBACK_BASE + `EKT_NZ - 1 + 3;
  localparam int HALF_PERIOD = WAIT_SQUARE + ISSUE_SQUARE;
  localparam int READY_LIMIT = `EKT_NHALF * HALF_PERIOD + 2;
  localparam int SQUARE_MIXED = `EKT_NHALF * (WAIT_CUBE + ISSUE_SQUARE);
  localparam int CUBE_MIXED = `EKT_LIMIT3_MAX * (3 * WAIT_CUBE + 2 * ISSUE_XY + ISSUE_Z);
  localparam int READY_LIMIT_MIXED = ((SQUARE_MIXED > CUBE_MIXED) ? SQUARE_MIXED : CUBE_MIXED) + 2;

  function automatic int decoding_limit(logic cube, int limit, logic other_cube);
    int wait_cycles;
    wait_cycles = other_cube ? WAIT_CUBE : WAIT_SQUARE;
    return cube ? limit * (3 * wait_cycles + 2 * ISSUE_XY + ISSUE_Z)
        : 2 * limit * (wait_cycles + ISSUE_SQUARE);
  endfunction

  int state_cycles[3];
  logic [2:0] exit_in_time;
  logic [2:0] slot_cube;
  logic [2:0] cube_beside;
  logic [2:0] cube_seen;

  // A 3D frame in another slot's DECODING state, since the slot's last change
  always_comb begin
    for (int s = 0; s < 3; s++) begin
      slot_cube[s] = slot_desc[s*DESC_BITS+DS_PROFILE_LSB+PF_CODE_LSB+:`EKT_CODE_W] == `EKT_CODE_3D;
    end
    for (int s = 0; s < 3; s++) begin
      cube_beside[s] = 1'b0;
      for (int t = 0; t < 3; t++) begin
        if (t != s && slot_state[t*`EKT_SLOT_W+:`EKT_SLOT_W] == DECODING && slot_cube[t])
          cube_beside[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 3; s++) begin
      if (!rst_n || slot_state[s*`EKT_SLOT_W+:`EKT_SLOT_W] != state_last[s]) begin
        state_cycles[s] <= 2;
        cube_seen[s] <= rst_n && cube_beside[s];
      end else begin
        state_cycles[s] <= state_cycles[s] + 1;
        cube_seen[s] <= cube_seen[s] || cube_beside[s];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      int limit, cycles;
      logic [`EKT_SLOT_W-1:0] now;
      logic mixed;
      now = slot_state[s*`EKT_SLOT_W+:`EKT_SLOT_W];
      limit = int'(slot_desc[s*DESC_BITS+DS_PROFILE_LSB+PF_LIMIT_LSB+:`EKT_LIMIT_W]) + 1;
      cycles = (now != state_last[s]) ? 1 : state_cycles[s];
      mixed = cube_beside[s] || ((now == state_last[s]) && cube_seen[s]);
      exit_in_time[s] = (now != READY || cycles <= (mixed ? READY_LIMIT_MIXED : READY_LIMIT))
          && (now != DECODING || cycles <= decoding_limit(slot_cube[s], limit, mixed) + 1);
    end
  end

  a_exit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) was_reset |-> &exit_in_time)
  else $error("frame store: slot READY or DECODING past its bound, states %h", slot_state);

  c_drained :
  cover property (@(posedge clk) disable iff (!rst_n) egr_free);

endmodule

bind ekt_frame_store ekt_frame_store_checker #(
    .MPAR(MPAR),
    .LLR_WIDTH(LLR_WIDTH),
    .DESC_BITS(DESC_W),
    .WORD_BITS(WORD_W),
    .PROFILE_BITS(PROFILE_W),
    .SR_BITS(SR_W)
) u_frame_store_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ing_claim        (ing_claim),
    .ing_claim_slot   (ing_claim_slot),
    .ing_wr_en        (ing_wr_en),
    .ing_wr_slot      (ing_wr_slot),
    .ing_ready        (ing_ready),
    .ing_ready_slot   (ing_ready_slot),
    .eng_take         (eng_take),
    .eng_take_slot    (eng_take_slot),
    .eng_rd_en        (eng_rd_en),
    .eng_rd_slot      (eng_rd_slot),
    .eng_wr_en        (eng_wr_en),
    .eng_wr_slot      (eng_wr_slot),
    .eng_done         (eng_done),
    .eng_done_slot    (eng_done_slot),
    .egr_take         (egr_take),
    .egr_take_slot    (egr_take_slot),
    .egr_rd_en        (egr_rd_en),
    .egr_rd_slot      (egr_rd_slot),
    .egr_free         (egr_free),
    .egr_free_slot    (egr_free_slot),
    .ing_ready_lenerr (ing_ready_lenerr),
    .ing_ready_sr     (ing_ready_sr),
    .ing_claim_seq    (ing_claim_seq),
    .ing_claim_profile(ing_claim_profile),
    .ing_claim_pidx   (ing_claim_pidx),
    .eng_done_half    (eng_done_half),
    .eng_done_fail    (eng_done_fail),
    .slot_state       (slot_state),
    .slot_desc        (slot_desc),
    .write_enable     ({g_slot[2].write_enable, g_slot[1].write_enable, g_slot[0].write_enable}),
    .read_enable      ({g_slot[2].read_enable, g_slot[1].read_enable, g_slot[0].read_enable}),
    .ingress_write    ({g_slot[2].ingress_write, g_slot[1].ingress_write, g_slot[0].ingress_write}),
    .engine_write     ({g_slot[2].engine_write, g_slot[1].engine_write, g_slot[0].engine_write}),
    .engine_read      ({g_slot[2].engine_read, g_slot[1].engine_read, g_slot[0].engine_read}),
    .egress_read      ({g_slot[2].egress_read, g_slot[1].egress_read, g_slot[0].egress_read}),
    .read_bus         (read_bus),
    .eng_rd_data      (eng_rd_data),
    .egr_rd_data      (egr_rd_data)
);
