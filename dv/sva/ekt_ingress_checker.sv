// Ingress slot claims, record queue, gearbox ring, band buffer halves, frame
// length, S_R and the tile words written
`include "ekt_defs.vh"

module ekt_ingress_checker #(
    parameter integer NENG = 4,
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5,
    parameter integer SR_BITS = 1,
    parameter integer ADDR_BITS = 1,
    parameter integer WORD_BITS = 1
) (
    input wire                                         clk,
    input wire                                         rst_n,
    input wire [               NENG*3*`EKT_SLOT_W-1:0] slot_state,
    input wire                                         accept_first,
    input wire [                                  1:0] alloc_eng,
    input wire [                  `EKT_SLOT_IDX_W-1:0] alloc_slot,
    input wire                                         in_frame,
    input wire [                                  1:0] rec_valid,
    input wire [                                  1:0] rec_tlast,
    input wire                                         rec_push_ptr,
    input wire                                         rec_pop_ptr,
    input wire                                         rec_in_ptr,
    input wire                                         writer_done,
    input wire                                         gear_busy,
    input wire [                                  1:0] seg_valid,
    input wire [                                  2:0] wide_valid,
    input wire [                                 14:0] wide_slot,
    input wire                                         seg_half,
    input wire                                         seg_band_done,
    input wire [                                  1:0] full,
    input wire [                                  1:0] open_half,
    input wire                                         writer_half,
    input wire                                         writer_issue,
    input wire                                         writer_shortened,
    input wire                                         release_half,
    input wire                                         accept,
    input wire [`EKT_IN_SAMPLES_M(MPAR)*LLR_WIDTH-1:0] beat_data,
    input wire                                         beat_tlast,
    input wire [                     `EKT_SHORT_W-1:0] named_srow,
    input wire [                     `EKT_SHORT_W-1:0] named_scol,
    input wire                                         named_cube,
    input wire                                         beat_in_frame,
    input wire                                         beat_last,
    input wire                                         sum_beat,
    input wire                                         sum_beat_rec,
    input wire [                                  3:0] sum_valid,
    input wire [                                  3:0] sum_rec,
    input wire                                         sum_masked,
    input wire                                         ready_valid,
    input wire [                          SR_BITS-1:0] ready_sr,
    input wire                                         ready_lenerr,
    input wire                                         wr_valid,
    input wire [                        ADDR_BITS-1:0] wr_addr,
    input wire [                        WORD_BITS-1:0] wr_data
);

  `include "ekt_params.vh"

  function automatic logic [`EKT_SLOT_W-1:0] state_of(input logic [1:0] engine,
                                                      input logic [`EKT_SLOT_IDX_W-1:0] slot);
    return slot_state[(engine*3+slot)*`EKT_SLOT_W+:`EKT_SLOT_W];
  endfunction

  // Slot claims. A new claim shows in the slot states two cycles after its
  // first beat, and the choice is registered from them a cycle later, so the
  // claimed slot stays on offer until the claim has been shown for a cycle.
  // Only gear_busy keeps the next first beat away that long.
  logic                       claim_open;
  logic [                1:0] claim_eng;
  logic [`EKT_SLOT_IDX_W-1:0] claim_slot;
  int                         claim_age;
  wire                        claim_shown = state_of(claim_eng, claim_slot) != `EKT_SLOT_FREE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_open <= 1'b0;
      claim_age  <= 0;
    end else if (accept_first) begin
      claim_open <= 1'b1;
      claim_eng  <= alloc_eng;
      claim_slot <= alloc_slot;
      claim_age  <= 1;
    end else if (claim_open) begin
      claim_open <= !claim_shown;
      claim_age  <= claim_age + 1;
    end
  end

  wire alloc_free = state_of(alloc_eng, alloc_slot) == `EKT_SLOT_FREE;

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_first |-> alloc_eng < NENG && alloc_free);

  a_claim_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_first && claim_open |-> {alloc_eng, alloc_slot} != {claim_eng, claim_slot})
  else
    $error(
        "ingress: slot %0d of engine %0d claimed again before the choice saw it taken",
        alloc_slot,
        alloc_eng
    );

  a_claim_shown :
  assert property (@(posedge clk) disable iff (!rst_n) claim_open && claim_age >= 2 |-> claim_shown);

  // Record queue of two entries, valid from the pop pointer on
  a_rec_push_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept_first |-> !rec_valid[rec_push_ptr]);

  a_rec_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) writer_done |-> rec_valid[rec_pop_ptr]);

  a_rec_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_push_ptr == rec_pop_ptr ? rec_valid[0] == rec_valid[1]
                                  : rec_valid[rec_pop_ptr] && !rec_valid[rec_push_ptr]);

  a_rec_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_frame |-> rec_valid[rec_in_ptr] && !rec_tlast[rec_in_ptr] && rec_in_ptr != rec_push_ptr);

  a_rec_gearbox :
  assert property (@(posedge clk) disable iff (!rst_n)
      gear_busy |-> rec_valid[rec_in_ptr] && rec_in_ptr != rec_push_ptr);

  // Band buffer halves. The gearbox fills them in turn and the writer reads
  // them in the same turn, each keeping its own half_reg, so the halves that
  // are full must be exactly those that the two toggle counts leave.
  int filled;
  logic oldest;
  wire fill_half;
  wire [1:0] model_full;

  ekt_two_half_model u_halves (
      .clk       (clk),
      .rst_n     (rst_n),
      .fill_done (seg_band_done),
      .empty_done(release_half),
      .filled    (filled),
      .oldest    (oldest),
      .fill_half (fill_half),
      .full      (model_full)
  );

  a_half_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid != 2'b00 |-> !full[seg_half] || open_half[seg_half])
  else $error("ingress: segment written into full band buffer half %0d", seg_half);

  a_half_fill_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid != 2'b00 |-> filled < 2 && seg_half == fill_half
      || filled == 2 && open_half[oldest] && seg_half == oldest);

  // At m = 16 the first row segment of a chunk goes to the half being filled,
  // and a later one goes to the other half only when the chunk completes
  // its own half and the other is empty.
  for (genvar k = 0; k < 3; k++) begin : g_wide_fill
    wire wide_half = wide_slot[k*5+4];

    a_wide_fill_free :
    assert property (@(posedge clk) disable iff (!rst_n) wide_valid[k] |-> !full[wide_half])
    else $error("ingress: row segment %0d written into full band buffer half %0d", k, wide_half);

    a_wide_fill_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        wide_valid[k] |-> filled < 2 && (wide_half == fill_half
        || k != 0 && seg_band_done && seg_half == fill_half && filled == 0));
  end

  c_wide_spill :
  cover property (@(posedge clk) disable iff (!rst_n)
      wide_valid[1] && wide_slot[9] != wide_slot[4]);

  // A 3D half refilled early is full again only after its last word was read.
  a_half_refill :
  assert property (@(posedge clk) disable iff (!rst_n) seg_band_done |-> !full[seg_half]);

  a_half_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_half != 2'b00 |-> MPAR == 8 && (open_half & ~full) == 2'b00);

  c_half_open_fill :
  cover property (@(posedge clk) disable iff (!rst_n) seg_valid != 2'b00 && full[seg_half]);

  c_row_pair :
  cover property (@(posedge clk) disable iff (!rst_n) seg_valid == 2'b11);

  a_half_read_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_issue && !writer_shortened |-> filled > 0 && writer_half == oldest);

  a_half_flags :
  assert property (@(posedge clk) disable iff (!rst_n) full == model_full)
  else
    $error(
        "ingress: band buffer full flags %b, halves filled and not read give %b", full, model_full
    );

  c_band_halves_full :
  cover property (@(posedge clk) disable iff (!rst_n) full == 2'b11);

  // S_R is taken from the record when the writer finishes, so every beat of
  // that frame must have left the adder tree by then.
  wire sum_pending = (sum_beat && sum_beat_rec == rec_pop_ptr)
      || (sum_valid[0] && sum_rec[0] == rec_pop_ptr)
      || (sum_valid[1] && sum_rec[1] == rec_pop_ptr)
      || (sum_valid[2] && sum_rec[2] == rec_pop_ptr)
      || (sum_valid[3] && sum_rec[3] == rec_pop_ptr);

  a_sr_complete :
  assert property (@(posedge clk) disable iff (!rst_n) writer_done |-> !sum_pending)
  else $error("ingress: S_R taken while a beat of its frame is still in the adder tree");

  // Reference frame, built from the accepted beats and the named profile
  // alone. A frame expects (128 - s_r)(128 - s_c) samples, or
  // (32 - s_x)(32 - s_y) x 16 for a 3D frame, in ceil(N / IN_SAMPLES) beats.
  int ref_expected;
  int ref_count;
  int ref_beats;
  longint ref_sum;
  logic ref_rec;
  longint ref_sr[2];
  logic ref_lenerr[2];
  longint ready_ref;
  logic ready_lenerr_ref;

  function automatic int expected_samples(input logic cube, input int srow, input int scol);
    return cube ? (32 - scol) * (32 - srow) * 16 : (128 - srow) * (128 - scol);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_expected <= 0;
      ref_count <= 0;
      ref_beats <= 0;
      ref_sum <= 0;
    end else begin
      if (accept) begin
        int expected;
        int counted;
        int beats;
        longint sum;
        logic rec;
        expected = accept_first ? expected_samples(named_cube, int'(named_srow), int'(named_scol)) :
            ref_expected;
        counted = accept_first ? 0 : ref_count;
        beats = accept_first ? 0 : ref_beats;
        sum = accept_first ? 0 : ref_sum;
        rec = accept_first ? rec_push_ptr : ref_rec;
        for (int n = 0; n < IN_SAMPLES; n++) begin
          if (counted < expected) begin
            sum += longint'(beat_data[n*LLR_WIDTH+:LLR_WIDTH-1]);
            counted++;
          end
        end
        ref_expected <= expected;
        ref_count <= counted;
        ref_beats <= beats + 1;
        ref_sum <= sum;
        ref_rec <= rec;
        if (beat_tlast) begin
          ref_sr[rec] <= sum;
          ref_lenerr[rec] <= (beats + 1) * IN_SAMPLES < expected || beats * IN_SAMPLES >= expected;
        end
      end
      if (writer_done) begin
        ready_ref <= ref_sr[rec_pop_ptr];
        ready_lenerr_ref <= ref_lenerr[rec_pop_ptr];
      end
    end
  end

  // Beat E of the frame, and no other, is its last expected beat.
  wire [31:0] beat_end = 32'((ref_beats + 1) * IN_SAMPLES);

  a_length_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_in_frame |-> beat_last == (beat_end >= ref_expected && beat_end < ref_expected + IN_SAMPLES))
  else
    $error(
        "ingress: beat %0d of a frame of %0d samples taken as last %0d",
        ref_beats,
        ref_expected,
        beat_last
    );

  a_lenerr_value :
  assert property (@(posedge clk) disable iff (!rst_n) ready_valid |-> ready_lenerr == ready_lenerr_ref)
  else
    $error(
        "ingress: length error %0d handed over, the frame's beats give %0d",
        ready_lenerr,
        ready_lenerr_ref
    );

  a_sr_value :
  assert property (@(posedge clk) disable iff (!rst_n) ready_valid |-> longint'(ready_sr) == ready_ref)
  else
    $error(
        "ingress: S_R %0d handed over, the frame's accepted samples give %0d", ready_sr, ready_ref
    );

  c_sr_tail_masked :
  cover property (@(posedge clk) disable iff (!rst_n) sum_masked);

  // Ingress time: a frame of its expected length is READY within the
  // ingress bound I of its TLAST beat, as the top checker's a_ingress_time
  // states it. The limits are restated here so that the unit testbench
  // checks the same figures at every MPAR.
  localparam int CUBE_ROW = `EKT_N3 - `EKT_SMAX3;
  localparam int CUBE_HALF_ROWS = (`EKT_N / `EKT_N3) * MPAR;
  localparam int CUBE_LAST_ROWS = (CUBE_HALF_ROWS < CUBE_ROW) ? CUBE_HALF_ROWS : CUBE_ROW;
  localparam int CUBE_LAST_HALF = CUBE_LAST_ROWS * CUBE_ROW;
  localparam int CUBE_RING = 2 * `EKT_IN_SAMPLES + `EKT_SMAX3;
  localparam int CUBE_BEATS_AFTER =
      (CUBE_LAST_HALF - CUBE_RING + `EKT_IN_SAMPLES - 1) / `EKT_IN_SAMPLES;
  localparam int SQUARE_LIMIT = (MPAR == 16) ? TILES + 9 : (MPAR == 8) ? TILES + 12 : 2 * TILES + 7;
  localparam int CUBE_LIMIT = (MPAR == 16) ? TILES + 12 : 2 * TILES + 8 - CUBE_BEATS_AFTER;

  longint cycle;
  longint tlast_time[$];
  bit frame_cube[$];
  int worst_square;
  int worst_cube;
  bit ingress_report;

  initial ingress_report = $test$plusargs("ingress_report");

  wire [31:0] ready_cycles = (tlast_time.size() != 0) ? 32'(cycle + 1 - tlast_time[0]) : 32'hffff_ffff;
  wire ready_cube = (frame_cube.size() != 0) ? frame_cube[0] : 1'b0;
  wire [31:0] ready_limit = ready_cube ? CUBE_LIMIT : SQUARE_LIMIT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      tlast_time.delete();
      frame_cube.delete();
    end else begin
      cycle <= cycle + 1;
      if (ready_valid && !ready_lenerr && tlast_time.size() != 0) begin
        if (ready_cube && int'(ready_cycles) > worst_cube) worst_cube <= int'(ready_cycles);
        if (!ready_cube && int'(ready_cycles) > worst_square) worst_square <= int'(ready_cycles);
      end
      if (ready_valid && tlast_time.size() != 0) void'(tlast_time.pop_front());
      if (ready_valid && frame_cube.size() != 0) void'(frame_cube.pop_front());
      if (accept && beat_tlast) tlast_time.push_back(cycle);
      if (accept_first) frame_cube.push_back(named_cube);
    end
  end

  initial begin
    worst_square = 0;
    worst_cube   = 0;
  end

  a_ingress_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_valid && !ready_lenerr |-> tlast_time.size() != 0 && ready_cycles <= ready_limit)
  else
    $error(
        "ingress: frame READY %0d cycles after its TLAST beat, limit %0d (%s)",
        ready_cycles,
        ready_limit,
        ready_cube ? "3D" : "square"
    );

  final
    if (ingress_report)
      $display(
          "ingress: worst ingress time %0d cycles for square frames (limit %0d), %0d for 3D frames (limit %0d)",
          worst_square,
          SQUARE_LIMIT,
          worst_cube,
          CUBE_LIMIT
      );

  // Tile words. Each record keeps the R that every matrix position must get,
  // zero until a sample arrives, and every word written is compared with it,
  // position by position, at the address the layout gives. The image is
  // updated with blocking writes, because as a register array it would be
  // copied every cycle, so the comparison is procedural too.
  localparam int NPOS = 128 * 128;

  logic [LLR_WIDTH-1:0] image_r[2][NPOS];
  logic image_cube[2];
  int image_srow[2];
  int image_scol[2];
  int image_count;
  logic image_rec;
  bit word_seen[NWORDS];
  int words_written;
  int word_errors;

  // Row x 128 + column of the k-th sample, or (32z + y) x 32 + x in a 3D frame
  function automatic int position_of(input logic cube, input int srow, input int scol, input int k);
    int line;
    if (cube) begin
      line = k / (32 - scol);
      return (32 * (line / (32 - srow)) + srow + line % (32 - srow)) * 32 + scol + k % (32 - scol);
    end
    return (srow + k / (128 - scol)) * 128 + scol + k % (128 - scol);
  endfunction

  function automatic logic [LLR_WIDTH-1:0] to_r(input logic [LLR_WIDTH-1:0] sample);
    logic [LLR_WIDTH-1:0] magnitude;
    magnitude = {1'b0, sample[LLR_WIDTH-2:0]};
    return sample[LLR_WIDTH-1] ? -magnitude : magnitude;
  endfunction

  always @(posedge clk) begin : tile_words
    if (!rst_n) begin
      words_written = 0;
      foreach (word_seen[i]) word_seen[i] = 1'b0;
    end else begin
      if (wr_valid) begin
        logic rec;
        int tiles;
        int row;
        int col;
        int position;
        logic shortened;
        logic [LLR_WIDTH-1:0] expected_r;
        logic [SAMPLE_W-1:0] expected;
        logic [SAMPLE_W-1:0] got;
        rec   = rec_pop_ptr;
        tiles = (image_cube[rec] ? 32 : 128) / MPAR;
        a_word_once :
        assert (!word_seen[wr_addr])
        else $error("ingress: tile word %0d written twice in one frame", wr_addr);
        word_seen[wr_addr] = 1'b1;
        words_written++;
        for (int r = 0; r < MPAR; r++) begin
          for (int c = 0; c < MPAR; c++) begin
            row = (int'(wr_addr) / tiles) * MPAR + r;
            col = (int'(wr_addr) % tiles) * MPAR + c;
            if (image_cube[rec]) begin
              shortened = row % 32 < image_srow[rec] || col < image_scol[rec];
              position  = row * 32 + col;
            end else begin
              shortened = row < image_srow[rec] || col < image_scol[rec];
              position  = row * 128 + col;
            end
            expected_r = shortened ? RMAX[LLR_WIDTH-1:0] : image_r[rec][position];
            expected = {expected_r[LLR_WIDTH-1], {(LLR_WIDTH + 1) {1'b0}}, expected_r};
            got = wr_data[(r*MPAR+c)*SAMPLE_W+:SAMPLE_W];
            a_word_sample :
            assert (got == expected)
            else begin
              word_errors++;
              if (word_errors <= 8)
                $error(
                    "ingress: word %0d sample (%0d, %0d), matrix row %0d column %0d, holds %h, expected %h",
                    wr_addr,
                    r,
                    c,
                    row,
                    col,
                    got,
                    expected
                );
            end
          end
        end
      end

      if (writer_done) begin
        a_words_all :
        assert (words_written == NWORDS)
        else
          $error("ingress: frame ready after %0d tile words, %0d expected", words_written, NWORDS);
        words_written = 0;
        foreach (word_seen[i]) word_seen[i] = 1'b0;
      end

      if (accept) begin
        int expected_count;
        if (accept_first) begin
          image_rec = rec_push_ptr;
          image_cube[image_rec] = named_cube;
          image_srow[image_rec] = int'(named_srow);
          image_scol[image_rec] = int'(named_scol);
          image_count = 0;
          for (int i = 0; i < NPOS; i++) image_r[image_rec][i] = '0;
        end
        expected_count =
            expected_samples(image_cube[image_rec], image_srow[image_rec], image_scol[image_rec]);
        for (int n = 0; n < IN_SAMPLES; n++) begin
          if (image_count < expected_count) begin
            image_r[image_rec][position_of(image_cube[image_rec], image_srow[image_rec],
                                           image_scol[image_rec], image_count)] =
                to_r(beat_data[n*LLR_WIDTH+:LLR_WIDTH]);
            image_count++;
          end
        end
      end
    end
  end

endmodule

bind ekt_ingress ekt_ingress_checker #(
    .NENG(NENG),
    .MPAR(MPAR),
    .LLR_WIDTH(LLR_WIDTH),
    .SR_BITS(SR_W),
    .ADDR_BITS(ADDR_W),
    .WORD_BITS(WORD_W)
) u_ingress_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .slot_state      (slot_state),
    .accept_first    (accept_first),
    .alloc_eng       (alloc_eng_reg),
    .alloc_slot      (alloc_slot_reg),
    .in_frame        (in_frame_reg),
    .rec_valid       (rec_valid_reg),
    .rec_tlast       (rec_tlast_reg),
    .rec_push_ptr    (rec_push_ptr_reg),
    .rec_pop_ptr     (rec_pop_ptr_reg),
    .rec_in_ptr      (rec_in_ptr_reg),
    .writer_done     (writer_done),
    .gear_busy       (gear_busy),
    .seg_valid       (u_band_buffer.seg_valid),
    .wide_valid      (u_band_buffer.wide_valid),
    .wide_slot       (u_band_buffer.wide_slot),
    .seg_half        (u_band_buffer.seg_half),
    .seg_band_done   (u_band_buffer.seg_band_done),
    .full            (u_band_buffer.full_reg),
    .open_half       (u_band_buffer.open_reg),
    .writer_half     (u_band_buffer.half_reg),
    .writer_issue    (u_band_buffer.issue),
    .writer_shortened(u_band_buffer.band_shortened),
    .release_half    (u_band_buffer.release_half),
    .accept          (accept),
    .beat_data       (s_axis_tdata),
    .beat_tlast      (s_axis_tlast),
    .named_srow      (named_srow),
    .named_scol      (named_scol),
    .named_cube      (named_cube),
    .beat_in_frame   (accept_data),
    .beat_last       (beat_is_last),
    .sum_beat        (beat_valid),
    .sum_beat_rec    (accept_first ? rec_push_ptr_reg : rec_in_ptr_reg),
    .sum_valid       ({sr_valid3_reg, part_valid, sr_valid2_reg, sr_valid1_reg}),
    .sum_rec         ({sr_rec3_reg, part_rec, sr_rec2_reg, sr_rec1_reg}),
    .sum_masked      (beat_valid && beat_samples != IN_SAMPLES),
    .ready_valid     (ready_valid_reg),
    .ready_sr        (ing_ready_sr),
    .ready_lenerr    (ing_ready_lenerr),
    .wr_valid        (wr_valid),
    .wr_addr         (wr_addr),
    .wr_data         (wr_data)
);

// Gearbox ring below m = 16
module ekt_gearbox_checker (
    input wire       clk,
    input wire       rst_n,
    input wire       start,
    input wire       beat,
    input wire       active,
    input wire       ended,
    input wire       emit,
    input wire       frame_done,
    input wire [6:0] ring_count,
    input wire [6:0] ring_take,
    input wire [6:0] ring_read,
    input wire [1:0] ring_write
);

  localparam integer RING = 3 * `EKT_IN_SAMPLES;
  localparam integer ROOM = RING - `EKT_IN_SAMPLES;

  // Beats are written whole, so one lands only on a free third.
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ring_count <= RING);

  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> ring_count - ring_take <= ROOM)
  else $error("ingress: beat written over %0d unread samples", ring_count - ring_take);

  a_ring_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && !ended |-> (ring_read + ring_count) % RING == ring_write * `EKT_IN_SAMPLES);

  a_ring_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active |-> ring_count == 0 && ring_read == 0 && ring_write == 0 && !ended);

  a_beat_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat |-> (start ? !active : active && !ended));

  a_gear_done_after_input :
  assert property (@(posedge clk) disable iff (!rst_n) emit && frame_done |-> ended);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) ring_count == RING);

endmodule

bind ekt_gearbox ekt_gearbox_checker u_gearbox_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .beat      (beat_valid),
    .active    (active_reg),
    .ended     (ended_reg),
    .emit      (emit),
    .frame_done(frame_done),
    .ring_count(cnt_reg),
    .ring_take (emit ? take : 7'd0),
    .ring_read (rp_reg),
    .ring_write(wp_reg)
);

// Hold and chunk geometry of the gearbox at m = 16
module ekt_wide_gearbox_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        start,
    input wire        beat,
    input wire        room,
    input wire        busy,
    input wire        hold_valid,
    input wire        active,
    input wire        cube,
    input wire        go,
    input wire        completes,
    input wire [ 2:0] valid,
    input wire [ 7:0] chunk,
    input wire [ 7:0] len0,
    input wire [ 7:0] len1,
    input wire [ 7:0] len2,
    input wire [14:0] slots,
    input wire [ 1:0] quarter
);

  a_wide_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> room);

  a_wide_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_wide_hold_active :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> active);

  a_wide_quarter :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid && !cube |-> quarter == 2'd0);

  // Every sample of a chunk lands in one segment, unless the frame ends in it.
  wire [9:0] placed = 10'(len0) + (valid[1] ? 10'(len1) : 10'd0) + (valid[2] ? 10'(len2) : 10'd0);

  a_wide_chunk_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      go |-> completes ? placed <= 10'(chunk) : placed == 10'(chunk))
  else $error("ingress: chunk of %0d samples placed as %0d", chunk, placed);

  a_wide_rows_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      go && valid[1] |-> slots[9:5] != slots[4:0]
      && (!valid[2] || slots[14:10] != slots[9:5] && slots[14:10] != slots[4:0]));

  c_wide_three_rows :
  cover property (@(posedge clk) disable iff (!rst_n) go && valid[2]);

  c_wide_erasure :
  cover property (@(posedge clk) disable iff (!rst_n) go && !hold_valid);

endmodule

bind ekt_wide_gearbox ekt_wide_gearbox_checker u_wide_gearbox_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .beat      (beat_valid),
    .room      (room),
    .busy      (busy),
    .hold_valid(hold_valid_reg),
    .active    (active_reg),
    .cube      (cube_reg),
    .go        (go),
    .completes (completes),
    .valid     ({valid2, valid1, 1'b1}),
    .chunk     (chunk),
    .len0      (len0),
    .len1      (len1),
    .len2      (rem2),
    .slots     ({half2, row2[3:0], half1, row1[3:0], half_reg, row0[3:0]}),
    .quarter   (quarter_reg)
);
