// Ingress slot claims, record queue, gearbox ring and band buffer halves
`include "ekt_defs.vh"

module ekt_ingress_checker #(
    parameter integer NENG = 4,
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5,
    parameter integer SR_BITS = 1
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
    input wire [                          6:0] ring_read,
    input wire [                          1:0] ring_write,
    input wire                                 seg_valid,
    input wire                                 seg_half,
    input wire                                 seg_band_done,
    input wire [                          1:0] full,
    input wire                                 writer_half,
    input wire                                 writer_issue,
    input wire                                 writer_shortened,
    input wire                                 release_half,
    input wire                                 accept,
    input wire [`EKT_IN_SAMPLES*LLR_WIDTH-1:0] beat_data,
    input wire                                 beat_tlast,
    input wire [             `EKT_SHORT_W-1:0] named_srow,
    input wire [             `EKT_SHORT_W-1:0] named_scol,
    input wire                                 sum_beat,
    input wire                                 sum_beat_rec,
    input wire [                          2:0] sum_valid,
    input wire [                          2:0] sum_rec,
    input wire                                 sum_masked,
    input wire                                 ready_valid,
    input wire [                  SR_BITS-1:0] ready_sr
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
  assert property (@(posedge clk) disable iff (!rst_n) gear_beat |-> ring_count <= ROOM)
  else $error("ingress: beat written over %0d unread samples", ring_count);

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
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid |-> !full[seg_half])
  else $error("ingress: segment written into full band buffer half %0d", seg_half);

  a_half_fill_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid |-> filled < 2 && seg_half == fill_half);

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

  // Reference S_R, counted from the accepted beats and the named shortening
  // alone: the magnitudes of the first (128 - s_r)(128 - s_c) samples
  int ref_expected;
  int ref_count;
  longint ref_sum;
  logic ref_rec;
  longint ref_sr[2];
  longint ready_ref;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_expected <= 0;
      ref_count <= 0;
      ref_sum <= 0;
    end else begin
      if (accept) begin
        int expected;
        int counted;
        longint sum;
        logic rec;
        expected = accept_first ? (128 - int'(named_srow)) * (128 - int'(named_scol)) : ref_expected;
        counted = accept_first ? 0 : ref_count;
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
        ref_sum <= sum;
        ref_rec <= rec;
        if (beat_tlast) ref_sr[rec] <= sum;
      end
      if (writer_done) ready_ref <= ref_sr[rec_pop_ptr];
    end
  end

  a_sr_value :
  assert property (@(posedge clk) disable iff (!rst_n) ready_valid |-> longint'(ready_sr) == ready_ref)
  else
    $error(
        "ingress: S_R %0d handed over, the frame's accepted samples give %0d", ready_sr, ready_ref
    );

  c_sr_tail_masked :
  cover property (@(posedge clk) disable iff (!rst_n) sum_masked);

endmodule

bind ekt_ingress ekt_ingress_checker #(
    .NENG(NENG),
    .MPAR(MPAR),
    .LLR_WIDTH(LLR_WIDTH),
    .SR_BITS(SR_W)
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
    .ring_read       (u_gearbox.rp_reg),
    .ring_write      (u_gearbox.wp_reg),
    .seg_valid       (u_band_buffer.seg_valid),
    .seg_half        (u_band_buffer.seg_half),
    .seg_band_done   (u_band_buffer.seg_band_done),
    .full            (u_band_buffer.full_reg),
    .writer_half     (u_band_buffer.half_reg),
    .writer_issue    (u_band_buffer.issue),
    .writer_shortened(u_band_buffer.band_shortened),
    .release_half    (u_band_buffer.release_half),
    .accept          (accept),
    .beat_data       (s_axis_tdata),
    .beat_tlast      (s_axis_tlast),
    .named_srow      (named_srow),
    .named_scol      (named_scol),
    .sum_beat        (beat_valid),
    .sum_beat_rec    (accept_first ? rec_push_ptr_reg : rec_in_ptr_reg),
    .sum_valid       ({sr_valid3_reg, sr_valid2_reg, sr_valid1_reg}),
    .sum_rec         ({sr_rec3_reg, sr_rec2_reg, sr_rec1_reg}),
    .sum_masked      (beat_valid && beat_samples != 6'd32),
    .ready_valid     (ready_valid_reg),
    .ready_sr        (ing_ready_sr)
);
