// Stream and APB handshakes, order FIFO bound and frame order over both output streams
`include "ekt_defs.vh"

module ekt_top_checker #(
    parameter integer NENG = 4,
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    s_axis_tready,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
    m_axis_tuser,
    m_soft_axis_tvalid,
    m_soft_axis_tready,
    m_soft_axis_tdata,
    m_soft_axis_tlast,
    m_soft_axis_tuser,
    s_apb_psel,
    s_apb_penable,
    s_apb_pready,
    s_apb_pslverr,
    order_push,
    order_pop,
    order_count,
    ing_claim,
    ing_claim_seq,
    egr_take,
    egr_take_slot,
    slot_desc,
    s_enc_axis_tready,
    m_enc_axis_tvalid,
    m_enc_axis_tready,
    m_enc_axis_tdata,
    m_enc_axis_tlast,
    m_enc_axis_tuser,
    slot_state,
    order_head,
    order_empty,
    order_push_data,
    ing_claim_slot,
    ing_claim_profile,
    egress_idle,
    s_axis_tvalid,
    s_axis_tlast,
    ing_ready,
    ing_ready_lenerr,
    egr_rd_en,
    egr_rd_slot,
    egr_free,
    egr_free_slot
);

  `include "ekt_params.vh"

  input wire clk;
  input wire rst_n;

  input wire s_axis_tready;
  input wire m_axis_tvalid;
  input wire m_axis_tready;
  input wire [OUT_W-1:0] m_axis_tdata;
  input wire m_axis_tlast;
  input wire [31:0] m_axis_tuser;
  input wire m_soft_axis_tvalid;
  input wire m_soft_axis_tready;
  input wire [SOFT_W-1:0] m_soft_axis_tdata;
  input wire m_soft_axis_tlast;
  input wire [31:0] m_soft_axis_tuser;

  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pready;
  input wire s_apb_pslverr;

  input wire order_push;
  input wire order_pop;
  input wire [$clog2(3*NENG+1)-1:0] order_count;
  input wire [NENG-1:0] ing_claim;
  input wire [`EKT_SEQ_W-1:0] ing_claim_seq;
  input wire [NENG-1:0] egr_take;
  input wire [`EKT_SLOT_IDX_W-1:0] egr_take_slot;
  input wire [NENG*3*DESC_W-1:0] slot_desc;
  input wire [NENG*3*`EKT_SLOT_W-1:0] slot_state;
  input wire [3:0] order_head;
  input wire order_empty;
  input wire [3:0] order_push_data;
  input wire [`EKT_SLOT_IDX_W-1:0] ing_claim_slot;
  input wire [PROFILE_W-1:0] ing_claim_profile;
  input wire egress_idle;
  input wire s_axis_tvalid;
  input wire s_axis_tlast;
  input wire [NENG-1:0] ing_ready;
  input wire ing_ready_lenerr;
  input wire [NENG-1:0] egr_rd_en;
  input wire [`EKT_SLOT_IDX_W-1:0] egr_rd_slot;
  input wire [NENG-1:0] egr_free;
  input wire [`EKT_SLOT_IDX_W-1:0] egr_free_slot;

  input wire s_enc_axis_tready;
  input wire m_enc_axis_tvalid;
  input wire m_enc_axis_tready;
  input wire [31:0] m_enc_axis_tdata;
  input wire m_enc_axis_tlast;
  input wire m_enc_axis_tuser;

  localparam integer ORDER_DEPTH = 3 * NENG;

  // Nothing moves while in reset
  a_no_input_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);
  a_no_output_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);
  a_no_soft_output_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_soft_axis_tvalid);
  a_no_apb_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  // Output payload held under backpressure
  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));
  a_status_on_last_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tlast |-> m_axis_tuser == 32'd0);
  a_soft_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_soft_axis_tvalid && !m_soft_axis_tready |=> m_soft_axis_tvalid && $stable(
      m_soft_axis_tdata
  ) && $stable(
      m_soft_axis_tlast
  ) && $stable(
      m_soft_axis_tuser
  ));
  a_soft_status_on_last_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_soft_axis_tvalid && !m_soft_axis_tlast |-> m_soft_axis_tuser == 32'd0);

  // One stream offers at a time, so at most one TLAST beat is accepted
  a_one_stream :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_axis_tvalid && m_soft_axis_tvalid));
  a_one_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(m_axis_tvalid && m_axis_tready && m_axis_tlast
        && m_soft_axis_tvalid && m_soft_axis_tready && m_soft_axis_tlast));

  // APB slave responses
  a_slverr_in_access :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready);

  // Order FIFO never holds more frames than there are slots
  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) order_count <= ORDER_DEPTH);
  a_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_push && !order_pop |-> order_count < ORDER_DEPTH);

  // Frames are claimed with consecutive sequence numbers and taken by egress
  // in the same order.
  reg [`EKT_SEQ_W-1:0] claim_count;
  reg [`EKT_SEQ_W-1:0] take_count;
  reg [`EKT_SEQ_W-1:0] taken_seq;
  integer e;

  always @(*) begin
    taken_seq = {`EKT_SEQ_W{1'b0}};
    for (e = 0; e < NENG; e = e + 1) begin
      if (egr_take[e]) begin
        taken_seq = slot_desc[(e*3+egr_take_slot)*DESC_W+DS_SEQ_LSB+:`EKT_SEQ_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      claim_count <= {`EKT_SEQ_W{1'b0}};
      take_count  <= {`EKT_SEQ_W{1'b0}};
    end else begin
      if (ing_claim != {NENG{1'b0}}) begin
        claim_count <= claim_count + 1'b1;
      end
      if (egr_take != {NENG{1'b0}}) begin
        take_count <= take_count + 1'b1;
      end
    end
  end

  a_claim_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_claim != {NENG{1'b0}} |-> ing_claim_seq == claim_count);
  a_take_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_take != {NENG{1'b0}} |-> taken_seq == take_count);
  a_one_claim :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ing_claim));
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(egr_take));

  // Ordering: every held frame has one order FIFO entry, the head is the
  // oldest frame not yet taken, and egress takes only the head when it is DONE
  reg [3:0] held_count;
  reg [3:0] claim_eng;
  wire [1:0] head_eng = order_head[3:2];
  wire [1:0] head_slot = order_head[1:0];
  wire head_valid = (head_eng < NENG) && (head_slot < 2'd3);
  wire [`EKT_SLOT_W-1:0] head_state = head_valid ? slot_state[(head_eng*3+head_slot)*`EKT_SLOT_W+:`EKT_SLOT_W] : 3'd7;
  wire [`EKT_SEQ_W-1:0] head_seq = head_valid ? slot_desc[(head_eng*3+head_slot)*DESC_W+DS_SEQ_LSB+:`EKT_SEQ_W] : 8'd0;
  integer s;
  integer engine;

  always @(*) begin
    held_count = 4'd0;
    claim_eng  = 4'd0;
    for (s = 0; s < 3 * NENG; s = s + 1) begin
      if (slot_state[s*`EKT_SLOT_W+:`EKT_SLOT_W] >=
          `EKT_SLOT_LOADING
          && slot_state[s*`EKT_SLOT_W+:`EKT_SLOT_W] <= `EKT_SLOT_DONE) begin
        held_count = held_count + 4'd1;
      end
    end
    for (engine = 0; engine < NENG; engine = engine + 1) begin
      if (ing_claim[engine]) claim_eng = engine[3:0];
    end
  end

  // Encoder streams
  a_enc_no_input_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_enc_axis_tready);
  a_enc_no_output_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_enc_axis_tvalid);
  a_enc_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_enc_axis_tvalid && !m_enc_axis_tready |=> m_enc_axis_tvalid && $stable(
      m_enc_axis_tdata
  ) && $stable(
      m_enc_axis_tlast
  ) && $stable(
      m_enc_axis_tuser
  ));
  a_enc_user_on_last_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_enc_axis_tvalid && !m_enc_axis_tlast |-> !m_enc_axis_tuser);
  a_order_held :
  assert property (@(posedge clk) disable iff (!rst_n) order_count == held_count)
  else $error("top: %0d order FIFO entries for %0d held frames", order_count, held_count);
  a_head_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      !order_empty |-> head_state >= `EKT_SLOT_LOADING && head_state <=
  `EKT_SLOT_DONE
  && head_seq == take_count);
  a_take_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_pop == (egr_take != {NENG{1'b0}})
      && (!order_pop || (egr_take[head_eng] && egr_take_slot == head_slot
                         && head_state == `EKT_SLOT_DONE)));

  // An idle egress takes a DONE head in the next cycle
  reg head_waiting;

  always @(posedge clk)
    head_waiting <= rst_n && egress_idle && !order_empty && !order_pop
      && head_state == `EKT_SLOT_DONE;

  a_take_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) head_waiting && egress_idle |-> order_pop);

  // What the ordering proof assumes of ingress and the CSR
  a_claim_pushed :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_push == (ing_claim != {NENG{1'b0}})
      && (!order_push || order_push_data == {claim_eng[1:0], ing_claim_slot}));
  // A 3D profile keeps its shortening to 12 and its limit to 5 iterations
  logic claim_cube;
  int   claim_short_max;

  assign claim_cube = ing_claim_profile[PF_CODE_LSB+:`EKT_CODE_W] == `EKT_CODE_3D;
  assign claim_short_max = claim_cube ? `EKT_SMAX3 : `EKT_SMAX;

  a_claim_profile :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_push |-> int'(ing_claim_profile[PF_SROW_LSB+:`EKT_SHORT_W]) <= claim_short_max
      && int'(ing_claim_profile[PF_SCOL_LSB+:`EKT_SHORT_W]) <= claim_short_max
      && (!claim_cube || int'(ing_claim_profile[PF_LIMIT_LSB+:`EKT_LIMIT_W]) < `EKT_LIMIT3_MAX));

  // Ingress time: a frame of its expected length is READY within
  // INGRESS_LIMIT cycles of its TLAST beat. At m = 8 and 16 the tile writer
  // keeps up with the input, and at smaller tiles it may still owe the band
  // before the last. At m = 16 the TLAST beat leaves the gearbox in the next
  // cycle, so I = T + 9. Frames become READY in the order of their TLAST beats.
  localparam int INGRESS_LIMIT = (MPAR == 16) ? TILES + 9 : (MPAR == 8) ? TILES + 12 : 2 * TILES + 7;

  // A 3D half of fewer than 32T samples leaves the gearbox faster than its
  // words are written, so at the TLAST beat the writer can still owe the half
  // before the last. The last two halves and the drain end 2T + 8 cycles after
  // the last row of that half, and the TLAST beat comes at least
  // ceil((N - 64 - s_x) / 32) cycles after that row, N being the samples of
  // the last half. The smallest last half, at s_x = s_y = 12, sets the limit.
  // At m = 16 a half of two planes takes at least 25 quarter beats against
  // the writer's 8 words, so the writer owes nothing, and the last quarter of
  // the TLAST beat leaves the gearbox 3 cycles after a square beat would.
  localparam int CUBE_ROW = `EKT_N3 - `EKT_SMAX3;
  localparam int CUBE_HALF_ROWS = (`EKT_N / `EKT_N3) * MPAR;
  localparam int CUBE_LAST_ROWS = (CUBE_HALF_ROWS < CUBE_ROW) ? CUBE_HALF_ROWS : CUBE_ROW;
  localparam int CUBE_LAST_HALF = CUBE_LAST_ROWS * CUBE_ROW;
  localparam int CUBE_RING = 2 * `EKT_IN_SAMPLES + `EKT_SMAX3;
  localparam int CUBE_BEATS_AFTER =
      (CUBE_LAST_HALF - CUBE_RING + `EKT_IN_SAMPLES - 1) / `EKT_IN_SAMPLES;
  localparam int INGRESS_LIMIT_CUBE = (MPAR == 16) ? TILES + 12 : 2 * TILES + 8 - CUBE_BEATS_AFTER;

  typedef struct packed {
    bit cube;
    int s_y;
    int s_x;
  } ingress_frame_t;

  longint cycle;
  longint tlast_time[$];
  ingress_frame_t claimed[$];
  ingress_frame_t ready_frame;
  longint ready_cycles;
  int ready_limit;
  logic ready_claimed;
  logic ingress_in_time;
  bit ingress_report;
  int worst_square;
  int worst_cube;

  initial ingress_report = $test$plusargs("ingress_report");

  // Frames are claimed, and become READY, in the order of their first beats.
  // The empty value is only a placeholder, because a READY with no claim
  // outstanding fails a_ready_claimed.
  assign ready_frame  = claimed.size() != 0 ? claimed[0] : '{0, 0, 0};
  assign ready_cycles = tlast_time.size() != 0 ? cycle + 1 - tlast_time[0] : -1;
  assign ready_limit  = ready_frame.cube ? INGRESS_LIMIT_CUBE : INGRESS_LIMIT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      tlast_time.delete();
      claimed.delete();
      worst_square <= 0;
      worst_cube   <= 0;
    end else begin
      cycle <= cycle + 1;

      // Worst times, and with +ingress_report every frame of its expected length
      if (ing_ready != '0 && !ing_ready_lenerr && tlast_time.size() != 0) begin
        if (ready_frame.cube && ready_cycles > worst_cube) worst_cube <= int'(ready_cycles);
        if (!ready_frame.cube && ready_cycles > worst_square) worst_square <= int'(ready_cycles);
        if (ingress_report)
          $display(
              "top: ingress %0d cycles, %s, s_y %0d, s_x %0d",
              ready_cycles,
              ready_frame.cube ? "3D" : "square",
              ready_frame.s_y,
              ready_frame.s_x
          );
      end

      if (ing_ready != '0 && tlast_time.size() != 0) void'(tlast_time.pop_front());
      if (ing_ready != '0 && claimed.size() != 0) void'(claimed.pop_front());
      if (s_axis_tvalid && s_axis_tready && s_axis_tlast) tlast_time.push_back(cycle);
      if (order_push)
        claimed.push_back('{claim_cube, int'(ing_claim_profile[PF_SROW_LSB+:`EKT_SHORT_W]),
                          int'(ing_claim_profile[PF_SCOL_LSB+:`EKT_SHORT_W])});
    end
  end

  // Every READY belongs to a claimed frame
  assign ready_claimed = ing_ready == '0 || claimed.size() != 0;

  a_ready_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) ready_claimed)
  else $error("top: slot READY with no claim outstanding");

  // The slot shows READY in the cycle after the ready request.
  assign ingress_in_time = ing_ready == '0 || ing_ready_lenerr
      || (tlast_time.size() != 0 && ready_cycles <= ready_limit);

  a_ingress_time :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_in_time)
  else
    $error(
        "top: frame READY %0d cycles after its TLAST beat, limit %0d (%s, s_y %0d, s_x %0d)",
        ready_cycles,
        ready_limit,
        ready_frame.cube ? "3D" : "square",
        ready_frame.s_y,
        ready_frame.s_x
    );

  c_ingress_cube_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      ing_ready != '0 && !ing_ready_lenerr && ready_frame.cube && ready_cycles == ready_limit);

  final
    if (ingress_report)
      $display(
          "top: worst ingress time %0d cycles for square frames (limit %0d), %0d for 3D frames (limit %0d)",
          worst_square,
          INGRESS_LIMIT,
          worst_cube,
          INGRESS_LIMIT_CUBE
      );

  // Frames taken and not yet left, oldest first, with their sequence number,
  // stream, descriptor status fields (CORR is not in the descriptor), take
  // cycle, and whether the head's own TREADY has stayed high since the take.
  localparam int EXTRACT_LIMIT = (MPAR == 16) ? TILES + 9 + 225 : TILES + 489;
  localparam int DRAIN_LIMIT = (TILES * TILES + 10 > EXTRACT_LIMIT) ? TILES * TILES + 10 : EXTRACT_LIMIT;
  // A 3D frame's drain is within G except at m = 16, where its extraction
  // takes two takes a beat
  localparam int CUBE_DRAIN_LIMIT = (MPAR == 16) ? TILES + 9 + 234 : DRAIN_LIMIT;
  localparam int UNSENT_LIMIT = 6;
  localparam logic [31:0] CORR_MASK = ((32'd1 << `EKT_ST_CORR_W) - 1) << `EKT_ST_CORR_LSB;

  wire take_now = egr_take != '0;
  wire hard_last = m_axis_tvalid && m_axis_tready && m_axis_tlast;
  wire soft_last = m_soft_axis_tvalid && m_soft_axis_tready && m_soft_axis_tlast;
  wire last_out = hard_last || soft_last;
  wire [31:0] last_user = soft_last ? m_soft_axis_tuser : m_axis_tuser;
  logic [DESC_W-1:0] taken_desc;
  logic [31:0] taken_status;
  integer d;

  always_comb begin
    taken_desc = '0;
    for (d = 0; d < NENG; d = d + 1) begin
      if (egr_take[d]) taken_desc = slot_desc[(d*3+egr_take_slot)*DESC_W+:DESC_W];
    end
    taken_status = '0;
    taken_status[`EKT_ST_HALF_LSB+:`EKT_HALF_W] = taken_desc[DS_HALF_LSB+:`EKT_HALF_W];
    taken_status[`EKT_ST_FAIL_BIT] = taken_desc[DS_FAIL_BIT];
    taken_status[`EKT_ST_LENERR_BIT] = taken_desc[DS_LENERR_BIT];
    taken_status[`EKT_ST_PROF_LSB+:`EKT_PROF_W] = taken_desc[DS_PIDX_LSB+:`EKT_PROF_W];
  end

  bit unsent_export[$];
  bit unsent_cube[$];
  logic [31:0] unsent_status[$];
  logic [`EKT_SEQ_W-1:0] unsent_seq[$];
  longint unsent_take[$];
  bit unsent_held[$];
  logic [`EKT_SEQ_W-1:0] left_count;
  int unsent_count;
  logic oldest_export;
  logic [31:0] oldest_status;
  logic [`EKT_SEQ_W-1:0] oldest_seq;
  longint oldest_take;
  logic oldest_held;
  logic oldest_cube;
  logic head_stream_ready;

  always_comb begin
    unsent_count = unsent_export.size();
    oldest_export = unsent_count != 0 && unsent_export[0];
    oldest_status = unsent_count != 0 ? unsent_status[0] : '0;
    oldest_seq = unsent_count != 0 ? unsent_seq[0] : '0;
    oldest_take = unsent_count != 0 ? unsent_take[0] : 0;
    oldest_held = unsent_count != 0 && unsent_held[0];
    oldest_cube = unsent_count != 0 && unsent_cube[0];
    head_stream_ready = unsent_count == 0 || (oldest_export ? m_soft_axis_tready : m_axis_tready);
  end

  always_ff @(posedge clk) begin
    bit ready_now;
    ready_now = head_stream_ready;
    if (!rst_n) begin
      unsent_export.delete();
      unsent_cube.delete();
      unsent_status.delete();
      unsent_seq.delete();
      unsent_take.delete();
      unsent_held.delete();
      left_count <= '0;
    end else begin
      foreach (unsent_held[i]) unsent_held[i] = unsent_held[i] && ready_now;
      if (last_out && unsent_count != 0) begin
        void'(unsent_export.pop_front());
        void'(unsent_cube.pop_front());
        void'(unsent_status.pop_front());
        void'(unsent_seq.pop_front());
        void'(unsent_take.pop_front());
        void'(unsent_held.pop_front());
      end
      if (last_out) left_count <= left_count + 1'b1;
      if (take_now) begin
        unsent_export.push_back(taken_desc[DS_PROFILE_LSB+PF_EXPORT_BIT]);
        unsent_cube.push_back(taken_desc[DS_PROFILE_LSB+PF_CODE_LSB+:`EKT_CODE_W] == `EKT_CODE_3D);
        unsent_status.push_back(taken_status);
        unsent_seq.push_back(taken_seq);
        unsent_take.push_back(cycle);
        unsent_held.push_back(ready_now);
      end
    end
  end

  // Every beat is offered on the stream of the oldest frame not yet left,
  // the one its EXPORT copy selects, and the TLAST beat that leaves is that
  // frame's, in acceptance order
  a_hard_beat_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> unsent_count != 0 && !oldest_export);
  a_soft_beat_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_soft_axis_tvalid |-> unsent_count != 0 && oldest_export);
  a_leave_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_out |-> unsent_count != 0 && (last_user & ~CORR_MASK) == oldest_status
      && oldest_seq == left_count)
  else
    $error(
        "top: frame %0d left with status %08h, expected frame %0d with %08h",
        left_count,
        last_user,
        oldest_seq,
        oldest_status
    );
  a_unsent_bound :
  assert property (@(posedge clk) disable iff (!rst_n) unsent_count < UNSENT_LIMIT);

  // Egress drain: with the head's own TREADY high since the take, the frame's
  // TLAST beat leaves within DRAIN_LIMIT cycles of it. The read of every word
  // bounds it at small tiles, the 480 row chunks of an unshortened (128,120)
  // frame at m = 8 and its 225 beats at m = 16.
  a_drain_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      unsent_count != 0 && oldest_held |->
      cycle - oldest_take <= (oldest_cube ? CUBE_DRAIN_LIMIT : DRAIN_LIMIT))
  else
    $error(
        "top: TLAST not sent %0d cycles after the take, limit %0d",
        cycle - oldest_take,
        oldest_cube ? CUBE_DRAIN_LIMIT : DRAIN_LIMIT
    );

  c_drain_ready :
  cover property (@(posedge clk) disable iff (!rst_n) last_out && unsent_count == 1 && oldest_held);

  // A DONE head waiting as the last frame's TLAST leaves is taken next
  reg head_after_last;

  always @(posedge clk)
    head_after_last <= rst_n && last_out && unsent_count == 1 && !order_pop && !order_empty
      && head_state == `EKT_SLOT_DONE;

  a_take_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) head_after_last |-> order_pop);

  // Egress reads and frees only the slot it took, and frees it once
  logic draining;
  logic [NENG-1:0] drain_engine;
  logic [`EKT_SLOT_IDX_W-1:0] drain_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= 1'b0;
    end else begin
      if (egr_free != '0) draining <= 1'b0;
      if (take_now) begin
        draining <= 1'b1;
        drain_engine <= egr_take;
        drain_slot <= egr_take_slot;
      end
    end
  end

  a_drain_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_rd_en != '0 |-> draining && egr_rd_en == drain_engine && egr_rd_slot == drain_slot);
  a_drain_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_free != '0 |-> draining && egr_free == drain_engine && egr_free_slot == drain_slot);
  a_drain_one :
  assert property (@(posedge clk) disable iff (!rst_n) take_now |-> !draining);

endmodule

bind ekt_top ekt_top_checker #(
    .NENG(NENG),
    .MPAR(MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_top_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tuser(m_axis_tuser),
    .m_soft_axis_tvalid(m_soft_axis_tvalid),
    .m_soft_axis_tready(m_soft_axis_tready),
    .m_soft_axis_tdata(m_soft_axis_tdata),
    .m_soft_axis_tlast(m_soft_axis_tlast),
    .m_soft_axis_tuser(m_soft_axis_tuser),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .order_push(order_push),
    .order_pop(order_pop),
    .order_count(order_count),
    .ing_claim(ing_claim),
    .ing_claim_seq(ing_claim_seq),
    .egr_take(egr_take),
    .egr_take_slot(egr_take_slot),
    .slot_desc(slot_desc),
    .s_enc_axis_tready(s_enc_axis_tready),
    .m_enc_axis_tvalid(m_enc_axis_tvalid),
    .m_enc_axis_tready(m_enc_axis_tready),
    .m_enc_axis_tdata(m_enc_axis_tdata),
    .m_enc_axis_tlast(m_enc_axis_tlast),
    .m_enc_axis_tuser(m_enc_axis_tuser),
    .slot_state(slot_state),
    .order_head(order_head),
    .order_empty(order_empty),
    .order_push_data(order_push_data),
    .ing_claim_slot(ing_claim_slot),
    .ing_claim_profile(ing_claim_profile),
    .egress_idle(u_egress.state_reg == 2'd0),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tlast(s_axis_tlast),
    .ing_ready(ing_ready),
    .ing_ready_lenerr(ing_ready_lenerr),
    .egr_rd_en(egr_rd_en),
    .egr_rd_slot(egr_rd_slot),
    .egr_free(egr_free),
    .egr_free_slot(egr_free_slot)
);
