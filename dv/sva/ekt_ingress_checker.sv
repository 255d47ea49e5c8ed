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
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [       NENG*3*`EKT_SLOT_W-1:0] slot_state,
    input wire                                 accept_first,
    input wire [                          1:0] alloc_eng,
    input wire [          `EKT_SLOT_IDX_W-1:0] alloc_slot,
    input wire                                 in_frame,
    input wire [                          1:0] rec_valid,
    input wire [                          1:0] rec_tlast,
    input wire                                 rec_push_ptr,
    input wire                                 rec_pop_ptr,
    input wire                                 rec_in_ptr,
    input wire                                 writer_done,
    input wire                                 gear_start,
    input wire                                 gear_beat,
    input wire                                 gear_active,
    input wire                                 gear_ended,
    input wire                                 gear_emit,
    input wire                                 gear_frame_done,
    input wire [                          6:0] ring_count,
    input wire [                          6:0] ring_take,
    input wire [                          6:0] ring_read,
    input wire [                          1:0] ring_write,
    input wire [                          1:0] seg_valid,
    input wire                                 seg_half,
    input wire                                 seg_band_done,
    input wire [                          1:0] full,
    input wire [                          1:0] open_half,
    input wire                                 writer_half,
    input wire                                 writer_issue,
    input wire                                 writer_shortened,
    input wire                                 release_half,
    input wire                                 accept,
    input wire [`EKT_IN_SAMPLES*LLR_WIDTH-1:0] beat_data,
    input wire                                 beat_tlast,
    input wire [             `EKT_SHORT_W-1:0] named_srow,
    input wire [             `EKT_SHORT_W-1:0] named_scol,
    input wire                                 named_cube,
    input wire                                 beat_in_frame,
    input wire                                 beat_last,
    input wire                                 sum_beat,
    input wire                                 sum_beat_rec,
    input wire [                          2:0] sum_valid,
    input wire [                          2:0] sum_rec,
    input wire                                 sum_masked,
    input wire                                 ready_valid,
    input wire [                  SR_BITS-1:0] ready_sr,
    input wire                                 ready_lenerr,
    input wire                                 wr_valid,
    input wire [                ADDR_BITS-1:0] wr_addr,
    input wire [                WORD_BITS-1:0] wr_data
);

  `include "ekt_params.vh"

  localparam integer RING = 3 * `EKT_IN_SAMPLES;
  localparam integer ROOM = RING - `EKT_IN_SAMPLES;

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
      gear_active |-> rec_valid[rec_in_ptr] && rec_in_ptr != rec_push_ptr);

  // Gearbox ring. Beats are written whole, so one lands only on a free third.
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ring_count <= RING);

  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n) gear_beat |-> ring_count - ring_take <= ROOM)
  else $error("ingress: beat written over %0d unread samples", ring_count - ring_take);

  a_ring_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      gear_active && !gear_ended |-> (ring_read + ring_count) % RING == ring_write * `EKT_IN_SAMPLES);

  a_ring_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gear_active |-> ring_count == 0 && ring_read == 0 && ring_write == 0 && !gear_ended);

  a_beat_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      gear_beat |-> (gear_start ? !gear_active : gear_active && !gear_ended));

  a_gear_done_after_input :
  assert property (@(posedge clk) disable iff (!rst_n) gear_emit && gear_frame_done |-> gear_ended);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) ring_count == RING);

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
      || (sum_valid[2] && sum_rec[2] == rec_pop_ptr);

  a_sr_complete :
  assert property (@(posedge clk) disable iff (!rst_n) writer_done |-> !sum_pending)
  else $error("ingress: S_R taken while a beat of its frame is still in the adder tree");

  // Reference frame, built from the accepted beats and the named profile
  // alone. A frame expects (128 - s_r)(128 - s_c) samples, or
  // (32 - s_x)(32 - s_y) x 16 for a 3D frame, in ceil(/32) beats.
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
        for (int n = 0; n < `EKT_IN_SAMPLES; n++) begin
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
          ref_lenerr[rec] <= (beats + 1) * `EKT_IN_SAMPLES < expected ||
              beats * `EKT_IN_SAMPLES >= expected;
        end
      end
      if (writer_done) begin
        ready_ref <= ref_sr[rec_pop_ptr];
        ready_lenerr_ref <= ref_lenerr[rec_pop_ptr];
      end
    end
  end

  // Beat E of the frame, and no other, is its last expected beat.
  wire [31:0] beat_end = 32'((ref_beats + 1) * `EKT_IN_SAMPLES);

  a_length_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_in_frame |-> beat_last == (beat_end >= ref_expected && beat_end < ref_expected + 32))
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
        for (int n = 0; n < `EKT_IN_SAMPLES; n++) begin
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
    .gear_start      (u_gearbox.start),
    .gear_beat       (u_gearbox.beat_valid),
    .gear_active     (u_gearbox.active_reg),
    .gear_ended      (u_gearbox.ended_reg),
    .gear_emit       (u_gearbox.emit),
    .gear_frame_done (u_gearbox.frame_done),
    .ring_count      (u_gearbox.cnt_reg),
    .ring_take       (u_gearbox.emit ? u_gearbox.take : 7'd0),
    .ring_read       (u_gearbox.rp_reg),
    .ring_write      (u_gearbox.wp_reg),
    .seg_valid       (u_band_buffer.seg_valid),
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
    .sum_valid       ({sr_valid3_reg, sr_valid2_reg, sr_valid1_reg}),
    .sum_rec         ({sr_rec3_reg, sr_rec2_reg, sr_rec1_reg}),
    .sum_masked      (beat_valid && beat_samples != 6'd32),
    .ready_valid     (ready_valid_reg),
    .ready_sr        (ing_ready_sr),
    .ready_lenerr    (ing_ready_lenerr),
    .wr_valid        (wr_valid),
    .wr_addr         (wr_addr),
    .wr_data         (wr_data)
);
