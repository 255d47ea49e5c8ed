// Ownership, write-back and clock-gate checks for ekt_engine
`include "ekt_defs.vh"

module ekt_engine_checker #(
    parameter int MPAR = 8,
    parameter int LLR_WIDTH = 5,
    parameter int RING_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [3*`EKT_SLOT_W-1:0] slot_state,
    input logic eng_take,
    input logic [1:0] eng_take_slot,
    input logic eng_rd_en,
    input logic [1:0] eng_rd_slot,
    input logic [$clog2((128/MPAR)*(128/MPAR))-1:0] eng_rd_addr,
    input logic eng_wr_en,
    input logic [1:0] eng_wr_slot,
    input logic [$clog2((128/MPAR)*(128/MPAR))-1:0] eng_wr_addr,
    input logic eng_done,
    input logic [1:0] eng_done_slot,
    input logic busy,
    input logic [3*MPAR-1:0] lane_gate_en,
    input logic [1:0] ctx_active,
    input logic [1:0] ctx_slot_a,
    input logic [1:0] ctx_slot_b,
    input logic dec_valid,
    input logic dec_ctx,
    input logic rcv_hit,
    input logic rcv_band_first,
    input logic [RING_W-1:0] rcv_ptr,
    input logic [RING_W-1:0] check_ptr,
    input logic [RING_W-1:0] ring_wr_ptr,
    input logic [RING_W-1:0] merge_ptr,
    input logic band_start,
    input logic merge_active,
    input logic merge_first,
    input logic merge_final,
    input logic [MPAR-1:0] merge_skip,
    input logic [MPAR-1:0] merge_used,
    input logic steer_valid,
    input logic [RING_W-1:0] steer_ptr,
    input logic [MPAR-1:0] steer_mask,
    input logic [MPAR-1:0] steer_used,
    input logic [MPAR*$clog2(MPAR)-1:0] steer_src,
    input logic [MPAR*$clog2(MPAR)-1:0] steer_dst,
    input logic [MPAR-1:0] lane_rcv_valid,
    input logic [MPAR-1:0] lane_emit_valid,
    input logic [MPAR-1:0] lane_out_valid,
    input logic [MPAR-1:0] lane_out_first,
    input logic [MPAR-1:0] lane_out_last,
    input logic band_last,
    input logic band_ctx,
    input logic [`EKT_HALF_W-1:0] band_half,
    input logic [`EKT_PASS_W-1:0] band_pass,
    input logic band_cube,
    input logic [$clog2((128 / MPAR > 16) ? 128 / MPAR : 16)-1:0] band_span,
    input logic [1:0] ctx_cube,
    input logic [`EKT_LIMIT_W-1:0] band_limit,
    input logic dec_stop,
    input logic [`EKT_HALF_W-1:0] dec_half,
    input logic [1:0] ctx_ready,
    input logic start_now,
    input logic start_ctx,
    input logic take_now,
    input logic take_ctx,
    input logic [2*`EKT_COEF_W-1:0] coef,
    input logic coef_update,
    input logic coef_update_ctx,
    input logic [`EKT_SEQ_W-1:0] coef_update_seq,
    input logic [`EKT_HALF_W-1:0] coef_update_half,
    input logic [`EKT_COEF_W-1:0] coef_update_value,
    input logic rcv_ctx,
    input logic [`EKT_SEQ_W-1:0] rcv_seq,
    input logic [`EKT_HALF_W-1:0] rcv_half,
    input logic skip_valid,
    input logic check_ctx,
    input logic [`EKT_SEQ_W-1:0] check_seq,
    input logic [`EKT_HALF_W-1:0] check_half,
    input logic [`EKT_COEF_W-1:0] check_coef
);

  `include "ekt_params.vh"

  localparam int GATE_OFF_LIMIT = 16;
  localparam int LANE_W = $clog2(MPAR);

  function automatic logic [`EKT_SLOT_W-1:0] state_of(logic [1:0] slot);
    return (slot < 2'd3) ? slot_state[slot*`EKT_SLOT_W+:`EKT_SLOT_W] : 3'd7;
  endfunction

  // Engine requests reach only slots the engine owns
  logic requests_owned;
  assign requests_owned = (!eng_take || state_of(
      eng_take_slot
  ) == `EKT_SLOT_READY) && (!eng_rd_en || state_of(
      eng_rd_slot
  ) == `EKT_SLOT_DECODING) && (!eng_wr_en || state_of(
      eng_wr_slot
  ) == `EKT_SLOT_DECODING) && (!eng_done || state_of(
      eng_done_slot
  ) == `EKT_SLOT_DECODING);

  // The two contexts never hold one slot
  logic contexts_apart;
  assign contexts_apart = (ctx_active != 2'b11) || (ctx_slot_a != ctx_slot_b);

  // Words read and not yet written back, per slot
  logic pending[3][NWORDS];
  int pending_count[3];
  int write_count[3];
  logic read_clean;
  logic write_matched;
  logic [1:0] decided_slot;
  logic half_complete;
  logic final_z;
  int pass_words;

  assign read_clean = !eng_rd_en || (eng_rd_slot > 2'd2) || !pending[eng_rd_slot][eng_rd_addr];
  assign write_matched = !eng_wr_en || ((eng_wr_slot <= 2'd2) && pending[eng_wr_slot][eng_wr_addr]);
  assign decided_slot = dec_ctx ? ctx_slot_b : ctx_slot_a;
  // A Z pass writes every word once for each of its m tile rows
  assign pass_words = final_z ? NWORDS * MPAR : NWORDS;
  assign half_complete = !dec_valid || ((pending_count[decided_slot] == 0)
      && (write_count[decided_slot] == pass_words));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 3; s++) begin
        for (int w = 0; w < NWORDS; w++) pending[s][w] <= 1'b0;
        pending_count[s] <= 0;
        write_count[s]   <= 0;
      end
    end else begin
      for (int s = 0; s < 3; s++) begin
        int delta;
        delta = 0;
        if (eng_rd_en && eng_rd_slot == s) begin
          pending[s][eng_rd_addr] <= 1'b1;
          delta++;
        end
        if (eng_wr_en && eng_wr_slot == s) begin
          pending[s][eng_wr_addr] <= 1'b0;
          delta--;
        end
        pending_count[s] <= pending_count[s] + delta;
        if (dec_valid && decided_slot == s) write_count[s] <= 0;
        else if (eng_wr_en && eng_wr_slot == s) write_count[s] <= write_count[s] + 1;
      end
    end
  end

  // Gates close within 16 cycles of the engine holding no frame
  int idle_cycles;
  always_ff @(posedge clk) begin
    if (!rst_n || busy) idle_cycles <= 0;
    else if (idle_cycles < GATE_OFF_LIMIT) idle_cycles <= idle_cycles + 1;
  end

  logic gates_closed;
  assign gates_closed = (idle_cycles < GATE_OFF_LIMIT) || (lane_gate_en == '0);

  // A band's skip decision is ready before its receive stream starts
  logic skip_decided;
  assign skip_decided = !rcv_hit || (check_ptr != rcv_ptr);

  // The steer stage writes an entry before the receive stage reads it
  logic steer_written;
  assign steer_written = !rcv_hit || !(steer_valid && (steer_ptr == rcv_ptr));

  // The used lanes are the lowest ones, one for every decoded word, and each
  // decoded word's lane takes exactly that word
  logic steer_matches_skip;
  always_comb begin
    steer_matches_skip = ($countones(steer_used) == $countones(~steer_mask))
        && ((steer_used & (steer_used + 1'b1)) == '0);
    for (int i = 0; i < MPAR; i++) begin
      int lane;
      lane = int'(steer_dst[i*LANE_W+:LANE_W]);
      if (!steer_mask[i] && !(steer_used[lane] && (int'(steer_src[lane*LANE_W+:LANE_W]) == i)))
        steer_matches_skip = 1'b0;
    end
  end

  // A lane is used in a band only when every lane below it is used too
  logic lanes_low;
  assign lanes_low = ((lane_rcv_valid & (lane_rcv_valid + 1'b1)) == '0)
      && ((lane_emit_valid & (lane_emit_valid + 1'b1)) == '0);

  // The band ring never laps its oldest entry. Write-back reads a record
  // last, at its merge hit, and at m = 16 about 11 bands are in flight.
  logic ring_room;
  assign ring_room = !band_start || (RING_W'(ring_wr_ptr + 1'b1) != merge_ptr);

  // Iteration control holds one band's syndromes and parities for the
  // receive feed, which takes them with the band's first receive word, or a
  // late band's before its replay. The next skip decision must not replace
  // them before that.
  int syndromes_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) syndromes_waiting <= 0;
    else syndromes_waiting <= syndromes_waiting + int'(skip_valid) - int'(rcv_band_first);
  end

  // Decoded lanes deliver exactly in the write-back slots
  logic lanes_on_time;
  assign lanes_on_time = merge_active ? ((lane_out_valid == merge_used)
      && (lane_out_first == (merge_first ? merge_used : '0))
      && (lane_out_last == (merge_final ? merge_used : '0))) : (lane_out_valid == '0);

  // Concurrent forms for simulation
  a_owned :
  assert property (@(posedge clk) disable iff (!rst_n) requests_owned)
  else $error("engine: request to a slot it does not own");

  a_contexts_apart :
  assert property (@(posedge clk) disable iff (!rst_n) contexts_apart);

  // No take request leaves an engine in reset
  a_no_take_in_reset :
  assert property (@(posedge clk) !rst_n |-> !eng_take)
  else $error("engine: take request for slot %0d while in reset", eng_take_slot);

  // No address of a slot is read while a write to it is pending, in every
  // pass of both codes. A Z band rewrites whole words from its copies, so a
  // read in between would lose the other tile rows' updates.
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) read_clean)
  else $error("engine: slot %0d word %0d read before its write-back", eng_rd_slot, eng_rd_addr);

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) write_matched)
  else
    $error("engine: slot %0d word %0d written without a matching read", eng_wr_slot, eng_wr_addr);

  a_half_complete :
  assert property (@(posedge clk) disable iff (!rst_n) half_complete)
  else
    $error(
        "engine: pass of slot %0d decided with %0d writes, %0d pending",
        decided_slot,
        write_count[decided_slot],
        pending_count[decided_slot]
    );

  a_gates_closed :
  assert property (@(posedge clk) disable iff (!rst_n) gates_closed)
  else
    $error(
        "engine: lane gates %h open %0d cycles after the engine went idle",
        lane_gate_en,
        idle_cycles
    );

  a_skip_decided :
  assert property (@(posedge clk) disable iff (!rst_n) skip_decided);

  a_steer_written :
  assert property (@(posedge clk) disable iff (!rst_n) steer_written);

  a_steer_matches_skip :
  assert property (@(posedge clk) disable iff (!rst_n) steer_valid |-> steer_matches_skip)
  else $error("engine: skip mask %b steered to lanes %b, src %h, dst %h", steer_mask, steer_used, steer_src, steer_dst);

  a_lanes_low :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_low)
  else $error("engine: lanes %b receive and %b emit, a lane above an idle one", lane_rcv_valid, lane_emit_valid);

  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n) ring_room)
  else $error("engine: band ring of %0d records full at a band start", 1 << RING_W);

  a_syndromes_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_valid |-> syndromes_waiting - int'(rcv_band_first) == 0)
  else $error("engine: skip decision replaces syndromes the receive feed has not taken");

  a_syndromes_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_band_first |-> syndromes_waiting == 1)
  else $error("engine: receive feed takes syndromes of no released band");

  a_lanes_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_on_time)
  else
    $error(
        "engine: lane outputs %b first %b last %b off the write-back slots, skip %b",
        lane_out_valid,
        lane_out_first,
        lane_out_last,
        merge_skip
    );

  // Decision time of a pass. The exit-bound proof replaces the lanes by
  // exactly this schedule, so a change of the engine's latencies must fail
  // here before the proof is believed. A band's last word is written back
  // WRITEBACK_BASE cycles after its first read plus its span, and a word of
  // a Z band is written WRITEBACK_BASE cycles after its read. The offsets are
  // sized for the longest band, BAND_READS reads.
  localparam int WRITEBACK_BASE = (`EKT_RAM_RD_LAT + 2) + BAND_READS + WCHK_LAT + 6 + LANE_EMIT_OFS
      + LANE_EMIT_LAT + 1;

  // Band periods. A Z band takes its 16 reads, and the Z pass reads tile
  // (I, J) again TILES3^2 bands later, which must come after the write.
  localparam int Z_REVISIT = TILES3 * TILES3;
  localparam int Z_GAP = (WRITEBACK_BASE + Z_REVISIT) / Z_REVISIT;
  localparam int Z_CYCLES = (Z_GAP > BAND_CYCLES && Z_GAP > `EKT_NZ) ? Z_GAP
      : (BAND_CYCLES > `EKT_NZ) ? BAND_CYCLES : `EKT_NZ;

  function automatic int band_period(logic cube, logic [`EKT_PASS_W-1:0] pass);
    return (cube && pass == `EKT_PASS_Z) ? Z_CYCLES : BAND_CYCLES;
  endfunction

  // Bands of a pass, and the longest pass a frame of either kind can run
  function automatic int pass_bands(logic cube, logic [`EKT_PASS_W-1:0] pass);
    return !cube ? TILES : (pass == `EKT_PASS_Z) ? BANDS_Z : BANDS_XY;
  endfunction

  function automatic int longest_bands(logic cube);
    return cube ? BANDS_Z : TILES;
  endfunction

  // A ready context waits through at most the other context's pass and one
  // band more, and a pass then takes its own bands and the write-back. The
  // longest pass of a 3D frame is its Z pass. A Z band starts at least
  // BAND_READS cycles after a band of another kind, whose words are replayed
  // RCV_LATE late, so a wait may take RCV_LATE cycles more.
  function automatic int wait_limit(logic other_cube);
    return (longest_bands(other_cube) + 1) * band_period(other_cube, `EKT_PASS_Z) - 1 + RCV_LATE;
  endfunction

  function automatic int pass_period(logic other_cube, logic cube, logic [`EKT_PASS_W-1:0] pass,
                                     int span);
    return wait_limit(other_cube) + (pass_bands(cube, pass) - 1) * band_period(cube, pass)
        + WRITEBACK_BASE + span + 3;
  endfunction

  // Last bands of passes whose decision is still due. At m = 16 a square
  // pass reads for 64 cycles, less than a decision's latency, so the other
  // context's last band can start before this one's decision. Decisions come
  // in the order of their last bands.
  typedef struct {
    longint due;
    int span;
    logic ctx;
    logic [`EKT_HALF_W-1:0] half;
    logic [`EKT_HALF_W-1:0] half_limit;
    logic [`EKT_PASS_W-1:0] pass;
    logic cube;
  } final_band_t;

  longint cycle;
  final_band_t finals[$];
  final_band_t final_band;
  int final_span;
  logic final_ctx;
  logic [`EKT_HALF_W-1:0] final_half;
  logic [`EKT_HALF_W-1:0] final_half_limit;
  logic [`EKT_PASS_W-1:0] final_pass;
  logic final_cube;
  logic decision_due;

  always_comb begin
    final_band = (finals.size() != 0) ? finals[0] : '{default: 0};
    final_span = final_band.span;
    final_ctx = final_band.ctx;
    final_half = final_band.half;
    final_half_limit = final_band.half_limit;
    final_pass = final_band.pass;
    final_cube = final_band.cube;
    decision_due = (finals.size() != 0) && (finals[0].due == cycle);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      finals.delete();
    end else begin
      cycle <= cycle + 1;
      if (decision_due) void'(finals.pop_front());
      if (band_start && band_last)
        finals.push_back('{
            due: cycle + WRITEBACK_BASE + int'(band_span) + 1,
            span: int'(band_span),
            ctx: band_ctx,
            half: band_half,
            half_limit: 5'((band_limit + 1) * (band_cube ? 3 : 2)),
            pass: band_pass,
            cube: band_cube
        });
    end
  end

  assign final_z = final_cube && final_pass == `EKT_PASS_Z;

  logic decision_on_time;
  assign decision_on_time = (dec_valid == decision_due)
      && (!dec_valid || (dec_ctx == final_ctx && dec_half == final_half));

  // Wait and frame time of each context. The wait limit and every pass's
  // period use the code of the frame the other context held meanwhile.
  int wait_cycles[2];
  int elapsed[2];
  int budget[2];
  logic [1:0] other_cube_seen;
  logic [1:0] wait_other_cube;
  logic [1:0] other_cube_now;

  assign other_cube_now = {ctx_active[0] && ctx_cube[0], ctx_active[1] && ctx_cube[1]};

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (!rst_n || !ctx_ready[c] || (start_now && start_ctx == c)) begin
        wait_cycles[c] <= 0;
        wait_other_cube[c] <= other_cube_now[c];
      end else begin
        wait_cycles[c] <= wait_cycles[c] + 1;
        wait_other_cube[c] <= wait_other_cube[c] || other_cube_now[c];
      end
      if (!rst_n) elapsed[c] <= 0;
      else if (take_now && take_ctx == c) elapsed[c] <= 1;
      else if (ctx_active[c]) elapsed[c] <= elapsed[c] + 1;
      if (!rst_n || (take_now && take_ctx == c)) begin
        budget[c] <= 0;
        other_cube_seen[c] <= other_cube_now[c];
      end else if (dec_valid && dec_ctx == c) begin
        budget[c] <= budget[c] + pass_period(other_cube_seen[c], final_cube, final_pass, final_span);
        other_cube_seen[c] <= other_cube_now[c];
      end else begin
        other_cube_seen[c] <= other_cube_seen[c] || other_cube_now[c];
      end
    end
  end

  logic within_limit;
  assign within_limit = !dec_valid || (dec_half != 0 && dec_half <= final_half_limit
      && (dec_half != final_half_limit || dec_stop)
      && (!dec_stop || elapsed[dec_ctx] <= budget[dec_ctx]
          + pass_period(other_cube_seen[dec_ctx], final_cube, final_pass, final_span)));

  a_decision_time :
  assert property (@(posedge clk) disable iff (!rst_n) decision_on_time)
  else
    $error(
        "engine: decision or its absence off the due cycle %0d of the pass's last band",
        final_band.due
    );

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_cycles[0] <= wait_limit(wait_other_cube[0])
      && wait_cycles[1] <= wait_limit(wait_other_cube[1]));

  a_frame_time :
  assert property (@(posedge clk) disable iff (!rst_n) within_limit)
  else
    $error(
        "engine: pass %0d decided beyond the limit or after %0d cycles",
        dec_half,
        elapsed[dec_ctx]
    );

  // Pass order of each frame: rows and columns alternate, X, Y and Z rotate
  a_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_start |-> band_pass == (band_cube ? ((band_half % 3 == 1) ? `EKT_PASS_ROW
          : (band_half % 3 == 2) ? `EKT_PASS_COL : `EKT_PASS_Z)
          : (band_half[0] ? `EKT_PASS_ROW : `EKT_PASS_COL)))
  else $error("engine: pass %0d of a %s frame issued as pass kind %0d", band_half,
              band_cube ? "3D" : "square", band_pass);

  // A(h) is final wherever a band reads it: the band's context has had the
  // update of the band's frame and half-iteration, and no later one. The
  // receive feed loads A at its hit, and the skip decision uses the A it
  // read in the cycle before skip_valid.
  logic [1:0] coef_known;
  logic [`EKT_SEQ_W-1:0] coef_seq[2];
  logic [`EKT_HALF_W-1:0] coef_half[2];
  logic [`EKT_COEF_W-1:0] coef_value[2];

  always_ff @(posedge clk) begin
    if (!rst_n) coef_known <= '0;
    else if (coef_update) coef_known[coef_update_ctx] <= 1'b1;
    if (coef_update) begin
      coef_seq[coef_update_ctx]   <= coef_update_seq;
      coef_half[coef_update_ctx]  <= coef_update_half;
      coef_value[coef_update_ctx] <= coef_update_value;
    end
  end

  logic update_now;
  logic rcv_coef_final;
  logic check_coef_final;

  assign update_now = coef_update && coef_update_ctx == rcv_ctx;
  assign rcv_coef_final = (update_now || coef_known[rcv_ctx])
      && (update_now ? coef_update_seq : coef_seq[rcv_ctx]) == rcv_seq
      && (update_now ? coef_update_half : coef_half[rcv_ctx]) == rcv_half
      && coef[rcv_ctx*`EKT_COEF_W+:`EKT_COEF_W] == (update_now ? coef_update_value : coef_value[rcv_ctx]);
  assign check_coef_final = coef_known[check_ctx] && coef_seq[check_ctx] == check_seq
      && coef_half[check_ctx] == check_half && check_coef == coef_value[check_ctx];

  a_rcv_coef_final :
  assert property (@(posedge clk) disable iff (!rst_n) rcv_hit |-> rcv_coef_final)
  else
    $error(
        "engine: receive of frame %0d half-iteration %0d reads A of frame %0d half-iteration %0d",
        rcv_seq,
        rcv_half,
        coef_seq[rcv_ctx],
        coef_half[rcv_ctx]
    );

  a_check_coef_final :
  assert property (@(posedge clk) disable iff (!rst_n) skip_valid |-> check_coef_final)
  else
    $error(
        "engine: skip decision of frame %0d half-iteration %0d used A %0d, final A is %0d of half-iteration %0d",
        check_seq,
        check_half,
        check_coef,
        coef_value[check_ctx],
        coef_half[check_ctx]
    );

  c_two_contexts :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_active == 2'b11);

  c_mixed_contexts :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_active == 2'b11 && ^ctx_cube);

  c_z_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n) eng_rd_en && band_cube
      && band_pass == `EKT_PASS_Z && eng_rd_slot <= 2'd2 && write_count[eng_rd_slot] >= NWORDS);

  c_skipped_lane :
  cover property (@(posedge clk) disable iff (!rst_n) merge_first && (merge_skip != '0));

  c_steered_lane :
  cover property (@(posedge clk) disable iff (!rst_n) steer_valid && (steer_used != ~steer_mask));

endmodule

bind ekt_engine ekt_engine_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH),
    .RING_W   (RING_W)
) u_engine_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot_state    (slot_state),
    .eng_take      (eng_take),
    .eng_take_slot (eng_take_slot),
    .eng_rd_en     (eng_rd_en),
    .eng_rd_slot   (eng_rd_slot),
    .eng_rd_addr   (eng_rd_addr),
    .eng_wr_en     (eng_wr_en),
    .eng_wr_slot   (eng_wr_slot),
    .eng_wr_addr   (eng_wr_addr),
    .eng_done      (eng_done),
    .eng_done_slot (eng_done_slot),
    .busy          (busy),
    .lane_gate_en  (lane_gate_en),
    .ctx_active    (u_sequencer.ctx_active_reg),
    .ctx_slot_a    (u_sequencer.ctx_slot_reg[0]),
    .ctx_slot_b    (u_sequencer.ctx_slot_reg[1]),
    .dec_valid     (dec_valid),
    .dec_ctx       (dec_ctx),
    .rcv_hit       (u_receive_feed.rcv_hit || u_receive_feed.early_take),
    .rcv_band_first(u_receive_feed.info_take),
    .rcv_ptr       (rcv_ptr),
    .check_ptr     (check_ptr_reg),
    .ring_wr_ptr   (ring_wr_ptr_reg),
    .merge_ptr     (merge_ptr),
    .band_start    (band_start),
    .merge_active  (merge_active),
    .merge_first   (merge_first),
    .merge_final   (merge_final),
    .merge_skip    (merge_skip),
    .merge_used    (merge_used),
    .steer_valid   (steer_valid_reg),
    .steer_ptr     (steer_ptr_reg),
    .steer_mask    (steer_mask_reg),
    .steer_used    (steer_used),
    .steer_src     (steer_src),
    .steer_dst     (steer_dst),
    .lane_rcv_valid(lane_rcv_valid),
    .lane_emit_valid(lane_emit_valid),
    .lane_out_valid(lane_out_valid),
    .lane_out_first(lane_out_first),
    .lane_out_last (lane_out_last),
    .band_last     (band_last),
    .band_ctx      (band_ctx),
    .band_half     (band_half),
    .band_pass     (band_pass),
    .band_cube     (band_cube),
    .band_span     (band_span),
    .ctx_cube      (u_sequencer.ctx_cube_reg),
    .band_limit    (band_limit),
    .dec_stop      (dec_stop),
    .dec_half      (dec_half),
    .ctx_ready     (u_sequencer.ctx_ready_reg),
    .start_now     (u_sequencer.start_now),
    .start_ctx     (u_sequencer.start_ctx),
    .take_now      (u_sequencer.take_now),
    .take_ctx      (u_sequencer.take_ctx),
    .coef          (coef),
    .coef_update   (coef_update),
    .coef_update_ctx(coef_update_ctx),
    .coef_update_seq(coef_update_seq),
    .coef_update_half(coef_update_half),
    .coef_update_value(coef_update_value),
    .rcv_ctx       (ring_ctx[rcv_ptr]),
    .rcv_seq       (ring_seq[rcv_ptr]),
    .rcv_half      (ring_half[rcv_ptr]),
    .skip_valid    (skip_valid),
    .check_ctx     (check_ctx_reg),
    .check_seq     (check_seq_reg),
    .check_half    (ring_half[check_ptr_reg]),
    .check_coef    (check_coef_reg)
);
