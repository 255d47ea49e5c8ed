// Frame order from claim to the TLAST beat on either output stream
`include "ekt_defs.vh"

module frame_order_prop #(
    parameter integer NENG = 2,
    parameter integer MPAR = 2,
    parameter integer LLR_WIDTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire claim,
    input wire [1:0] claim_eng,
    input wire [1:0] claim_slot,
    input wire [255:0] claim_profile_free,
    input wire ready,
    input wire [1:0] ready_eng,
    input wire [1:0] ready_slot,
    input wire ready_lenerr,
    input wire [3:0] eng_take_free,
    input wire [7:0] eng_take_slot_free,
    input wire [3:0] eng_done_free,
    input wire [7:0] eng_done_slot_free,
    input wire [`EKT_HALF_W-1:0] eng_done_half,
    input wire eng_done_fail,
    input wire [`EKT_PROF_W-1:0] claim_pidx,
    input wire m_axis_tready,
    input wire m_soft_axis_tready
);

  `include "ekt_params.vh"

  localparam integer ENG_W = 2;
  localparam integer SIDX_W = `EKT_SLOT_IDX_W;
  localparam integer STATE_W = `EKT_SLOT_W;
  localparam integer SEQ_W = `EKT_SEQ_W;
  localparam integer ORDER_W = ENG_W + SIDX_W;
  localparam integer ORDER_DEPTH = 3 * NENG;
  localparam integer NSLOTS = 3 * NENG;

  localparam [STATE_W-1:0] FREE = `EKT_SLOT_FREE;
  localparam [STATE_W-1:0] LOADING = `EKT_SLOT_LOADING;
  localparam [STATE_W-1:0] DONE = `EKT_SLOT_DONE;

  // Reset in the first cycle, free afterwards
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  wire [NSLOTS*STATE_W-1:0] slot_state;
  wire [ NSLOTS*DESC_W-1:0] slot_desc;

  function automatic [STATE_W-1:0] state_of;
    input [ENG_W-1:0] engine;
    input [SIDX_W-1:0] slot;
    integer index;
    begin
      index = engine * 3 + slot;
      state_of = (engine < NENG && slot < 3) ? slot_state[index*STATE_W+:STATE_W] : 3'd7;
    end
  endfunction

  function automatic [SEQ_W-1:0] seq_of;
    input [ENG_W-1:0] engine;
    input [SIDX_W-1:0] slot;
    integer index;
    begin
      index = engine * 3 + slot;
      seq_of = (engine < NENG && slot < 3) ? slot_desc[index*DESC_W+DS_SEQ_LSB+:SEQ_W] : {SEQ_W{1'b0}};
    end
  endfunction

  // Ingress model: one claim a cycle, to a FREE slot, with consecutive
  // sequence numbers and a profile that the CSR can hold
  reg [SEQ_W-1:0] claim_count_reg;
  wire [PROFILE_W-1:0] claim_profile = claim_profile_free[PROFILE_W-1:0];

  always @(*) begin
    if (claim) begin
      assume (state_of(claim_eng, claim_slot) == FREE);
      assume (claim_profile[PF_SROW_LSB+:`EKT_SHORT_W] <= `EKT_SMAX);
      assume (claim_profile[PF_SCOL_LSB+:`EKT_SHORT_W] <= `EKT_SMAX);
      if (claim_profile[PF_CODE_LSB+:`EKT_CODE_W] == `EKT_CODE_3D) begin
        assume (claim_profile[PF_SROW_LSB+:`EKT_SHORT_W] <= `EKT_SMAX3);
        assume (claim_profile[PF_SCOL_LSB+:`EKT_SHORT_W] <= `EKT_SMAX3);
        assume (claim_profile[PF_LIMIT_LSB+:`EKT_LIMIT_W] < `EKT_LIMIT3_MAX);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) claim_count_reg <= {SEQ_W{1'b0}};
    else if (claim) claim_count_reg <= claim_count_reg + 1'b1;
  end

  // Order FIFO
  wire order_pop;
  wire [ORDER_W-1:0] order_head;
  wire order_empty;
  wire order_full;
  wire [$clog2(ORDER_DEPTH+1)-1:0] order_count;

  ekt_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(claim),
      .push_data({claim_eng, claim_slot}),
      .pop(order_pop),
      .head_data(order_head),
      .empty(order_empty),
      .full(order_full),
      .count(order_count)
  );

  // Egress
  wire [NENG-1:0] egr_take;
  wire [SIDX_W-1:0] egr_take_slot;
  wire [NENG-1:0] egr_rd_en;
  wire [SIDX_W-1:0] egr_rd_slot;
  wire [ADDR_W-1:0] egr_rd_addr;
  wire [NENG*WORD_W-1:0] egr_rd_data;
  wire [NENG-1:0] egr_free;
  wire [SIDX_W-1:0] egr_free_slot;
  wire m_axis_tvalid;
  wire [31:0] m_axis_tdata;
  wire m_axis_tlast;
  wire [31:0] m_axis_tuser;
  wire m_soft_axis_tvalid;
  wire [`EKT_SOFT_W-1:0] m_soft_axis_tdata;
  wire m_soft_axis_tlast;
  wire [31:0] m_soft_axis_tuser;
  wire frame_event;
  wire [`EKT_HALF_W-1:0] frame_half;
  wire frame_fail;
  wire frame_lenerr;
  wire egress_busy;

  ekt_egress #(
      .NENG(NENG),
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .order_valid(!order_empty),
      .order_data(order_head),
      .order_pop(order_pop),
      .slot_state(slot_state),
      .slot_desc(slot_desc),
      .egr_rd_data(egr_rd_data),
      .egr_take(egr_take),
      .egr_take_slot(egr_take_slot),
      .egr_rd_en(egr_rd_en),
      .egr_rd_slot(egr_rd_slot),
      .egr_rd_addr(egr_rd_addr),
      .egr_free(egr_free),
      .egr_free_slot(egr_free_slot),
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
      .frame_event(frame_event),
      .frame_half(frame_half),
      .frame_fail(frame_fail),
      .frame_lenerr(frame_lenerr),
      .busy(egress_busy)
  );

  // Frame stores, with the engines' take and completion free
  genvar ge;
  generate
    for (ge = 0; ge < NENG; ge = ge + 1) begin : g_engine
      localparam [ENG_W-1:0] ENGINE = ge;

      ekt_frame_store #(
          .MPAR(MPAR),
          .LLR_WIDTH(LLR_WIDTH)
      ) u_frame_store (
          .clk(clk),
          .rst_n(rst_n),
          .ing_claim(claim && (claim_eng == ENGINE)),
          .ing_claim_slot(claim_slot),
          .ing_claim_profile(claim_profile),
          .ing_claim_pidx(claim_pidx),
          .ing_claim_seq(claim_count_reg),
          .ing_wr_en(1'b0),
          .ing_wr_slot(2'd0),
          .ing_wr_addr({ADDR_W{1'b0}}),
          .ing_wr_data({WORD_W{1'b0}}),
          .ing_ready(ready && (ready_eng == ENGINE)),
          .ing_ready_slot(ready_slot),
          .ing_ready_lenerr(ready_lenerr),
          .ing_ready_sr({SR_W{1'b0}}),
          .eng_take(eng_take_free[ge]),
          .eng_take_slot(eng_take_slot_free[2*ge+:2]),
          .eng_rd_en(1'b0),
          .eng_rd_slot(2'd0),
          .eng_rd_addr({ADDR_W{1'b0}}),
          .eng_rd_data(),
          .eng_wr_en(1'b0),
          .eng_wr_slot(2'd0),
          .eng_wr_addr({ADDR_W{1'b0}}),
          .eng_wr_data({WORD_W{1'b0}}),
          .eng_done(eng_done_free[ge]),
          .eng_done_slot(eng_done_slot_free[2*ge+:2]),
          .eng_done_half(eng_done_half),
          .eng_done_fail(eng_done_fail),
          .egr_take(egr_take[ge]),
          .egr_take_slot(egr_take_slot),
          .egr_rd_en(egr_rd_en[ge]),
          .egr_rd_slot(egr_rd_slot),
          .egr_rd_addr(egr_rd_addr),
          .egr_rd_data(egr_rd_data[ge*WORD_W+:WORD_W]),
          .egr_free(egr_free[ge]),
          .egr_free_slot(egr_free_slot),
          .slot_state(slot_state[ge*3*STATE_W+:3*STATE_W]),
          .slot_desc(slot_desc[ge*3*DESC_W+:3*DESC_W])
      );
    end
  endgenerate

  // Frames held between claim and take
  reg [3:0] held_count;
  integer s;

  always @(*) begin
    held_count = 4'd0;
    for (s = 0; s < NSLOTS; s = s + 1) begin
      if (slot_state[s*STATE_W+:STATE_W] >= LOADING && slot_state[s*STATE_W+:STATE_W] <= DONE) begin
        held_count = held_count + 4'd1;
      end
    end
  end

  // Egress takes frames with consecutive sequence numbers
  reg [SEQ_W-1:0] take_count_reg;

  always @(posedge clk) begin
    if (!rst_n) take_count_reg <= {SEQ_W{1'b0}};
    else if (egr_take != {NENG{1'b0}}) take_count_reg <= take_count_reg + 1'b1;
  end

  wire [ENG_W-1:0] head_eng = order_head[SIDX_W+:ENG_W];
  wire [SIDX_W-1:0] head_slot = order_head[SIDX_W-1:0];

  // An idle egress takes a DONE head in the next cycle
  wire egress_idle = (u_egress.state_reg == 2'd0);
  wire head_done = !order_empty && state_of(head_eng, head_slot) == DONE;
  reg head_waiting_reg;

  always @(posedge clk) head_waiting_reg <= rst_n && egress_idle && head_done && !order_pop;

  // Ordering
  always @(posedge clk) begin
    if (rst_n) begin
      // Every held frame has exactly one entry, none is lost or doubled
      assert (order_count == held_count);
      assert (!(claim && order_full));

      // The head is the oldest frame not yet taken
      if (!order_empty) begin
        assert (state_of(head_eng, head_slot) >= LOADING && state_of(head_eng, head_slot) <= DONE);
        assert (seq_of(head_eng, head_slot) == take_count_reg);
      end

      // Egress takes only the head, and only when it is DONE
      assert ((egr_take & (egr_take - 1'b1)) == {NENG{1'b0}});
      assert (order_pop == (egr_take != {NENG{1'b0}}));
      if (order_pop) begin
        assert (!order_empty && egr_take[head_eng] && egr_take_slot == head_slot);
        assert (state_of(head_eng, head_slot) == DONE);
      end
      if (head_waiting_reg && egress_idle) assert (order_pop);
    end
  end

  // Helper invariants for the ordering induction: entry i of the order FIFO
  // holds the frame taken i frames from now
  localparam integer PTR_W = $clog2(ORDER_DEPTH);
  wire [PTR_W-1:0] read_ptr = u_order_fifo.rd_ptr_reg;
  wire [PTR_W-1:0] write_ptr = u_order_fifo.wr_ptr_reg;
  wire head_ready = u_egress.head_ready_reg;
  reg [ORDER_W-1:0] entry;
  reg [PTR_W:0] index;
  integer i;

  always @(posedge clk) begin
    if (rst_n) begin
      assert (claim_count_reg == take_count_reg + order_count);
      assert (read_ptr < ORDER_DEPTH && write_ptr < ORDER_DEPTH);
      index = read_ptr + order_count;
      assert (write_ptr == ((index >= ORDER_DEPTH) ? index - ORDER_DEPTH : index));
      for (i = 0; i < ORDER_DEPTH; i = i + 1) begin
        index = read_ptr + i;
        entry = u_order_fifo.mem_reg[(index>=ORDER_DEPTH)?index-ORDER_DEPTH : index];
        if (i < order_count) begin
          assert (state_of(entry[SIDX_W+:ENG_W], entry[SIDX_W-1:0]) >= LOADING);
          assert (state_of(entry[SIDX_W+:ENG_W], entry[SIDX_W-1:0]) <= DONE);
          assert (seq_of(entry[SIDX_W+:ENG_W], entry[SIDX_W-1:0]) == take_count_reg + i[SEQ_W-1:0]);
        end
      end
      if (head_ready) assert (!order_empty && state_of(head_eng, head_slot) == DONE);
    end
  end

  // Frames taken and not yet left, oldest first. Each keeps its sequence
  // number, its stream and the status fields that come from its descriptor.
  // CORR is left out because it depends on the slot data, which is free here.
  localparam integer GHOST_DEPTH = 6;
  localparam integer GHOST_W = 3;
  localparam [31:0] CORR_MASK = ((32'd1 << `EKT_ST_CORR_W) - 1) << `EKT_ST_CORR_LSB;

  wire [DESC_W-1:0] take_desc = slot_desc[(head_eng*3+head_slot)*DESC_W+:DESC_W];
  wire take_export = take_desc[DS_PROFILE_LSB+PF_EXPORT_BIT];
  reg [31:0] take_status;

  always @(*) begin
    take_status = 32'd0;
    take_status[`EKT_ST_HALF_LSB+:`EKT_HALF_W] = take_desc[DS_HALF_LSB+:`EKT_HALF_W];
    take_status[`EKT_ST_FAIL_BIT] = take_desc[DS_FAIL_BIT];
    take_status[`EKT_ST_LENERR_BIT] = take_desc[DS_LENERR_BIT];
    take_status[`EKT_ST_PROF_LSB+:`EKT_PROF_W] = take_desc[DS_PIDX_LSB+:`EKT_PROF_W];
  end

  reg [GHOST_W-1:0] ghost_count_reg;
  reg ghost_export_reg[0:GHOST_DEPTH-1];
  reg [31:0] ghost_status_reg[0:GHOST_DEPTH-1];
  reg [SEQ_W-1:0] ghost_seq_reg[0:GHOST_DEPTH-1];
  reg [SEQ_W-1:0] left_count_reg;

  wire hard_beat = m_axis_tvalid && m_axis_tready;
  wire soft_beat = m_soft_axis_tvalid && m_soft_axis_tready;
  wire hard_last = hard_beat && m_axis_tlast;
  wire soft_last = soft_beat && m_soft_axis_tlast;
  wire left = hard_last || soft_last;
  wire [31:0] left_user = soft_last ? m_soft_axis_tuser : m_axis_tuser;
  wire [GHOST_W-1:0] take_index = ghost_count_reg - left;
  integer g;

  always @(posedge clk) begin
    if (!rst_n) begin
      ghost_count_reg <= {GHOST_W{1'b0}};
      left_count_reg  <= {SEQ_W{1'b0}};
    end else begin
      ghost_count_reg <= ghost_count_reg + order_pop - left;
      if (left) left_count_reg <= left_count_reg + 1'b1;
    end
    for (g = 0; g < GHOST_DEPTH; g = g + 1) begin
      if (left && g < GHOST_DEPTH - 1) begin
        ghost_export_reg[g] <= ghost_export_reg[g+1];
        ghost_status_reg[g] <= ghost_status_reg[g+1];
        ghost_seq_reg[g] <= ghost_seq_reg[g+1];
      end
      if (order_pop && take_index == g) begin
        ghost_export_reg[g] <= take_export;
        ghost_status_reg[g] <= take_status;
        ghost_seq_reg[g] <= seq_of(head_eng, head_slot);
      end
    end
  end

  // Previous cycle's offer on both streams
  reg hard_held_reg;
  reg soft_held_reg;
  reg [31:0] hard_data_reg;
  reg hard_last_reg;
  reg [31:0] hard_user_reg;
  reg [`EKT_SOFT_W-1:0] soft_data_reg;
  reg soft_last_reg;
  reg [31:0] soft_user_reg;

  always @(posedge clk) begin
    hard_held_reg <= rst_n && m_axis_tvalid && !m_axis_tready;
    soft_held_reg <= rst_n && m_soft_axis_tvalid && !m_soft_axis_tready;
    hard_data_reg <= m_axis_tdata;
    hard_last_reg <= m_axis_tlast;
    hard_user_reg <= m_axis_tuser;
    soft_data_reg <= m_soft_axis_tdata;
    soft_last_reg <= m_soft_axis_tlast;
    soft_user_reg <= m_soft_axis_tuser;
  end

  // Output order over both streams
  always @(posedge clk) begin
    if (rst_n) begin
      // One stream offers at a time, so one TLAST is accepted at most
      assert (!(m_axis_tvalid && m_soft_axis_tvalid));
      assert (!(hard_last && soft_last));

      // Every beat offered belongs to the oldest frame not yet left, on the
      // stream its EXPORT copy selects
      if (m_axis_tvalid) assert (ghost_count_reg != 0 && !ghost_export_reg[0]);
      if (m_soft_axis_tvalid) assert (ghost_count_reg != 0 && ghost_export_reg[0]);

      // The frame that leaves is that oldest frame, in acceptance order
      if (left) begin
        assert (ghost_count_reg != 0);
        assert ((left_user & ~CORR_MASK) == ghost_status_reg[0]);
        assert (ghost_seq_reg[0] == left_count_reg);
      end
      assert (ghost_count_reg < GHOST_DEPTH);
      if (m_axis_tvalid && !m_axis_tlast) assert (m_axis_tuser == 32'd0);
      if (m_soft_axis_tvalid && !m_soft_axis_tlast) assert (m_soft_axis_tuser == 32'd0);

      // An offered beat stays offered, unchanged
      if (hard_held_reg) begin
        assert (m_axis_tvalid && m_axis_tdata == hard_data_reg);
        assert (m_axis_tlast == hard_last_reg && m_axis_tuser == hard_user_reg);
      end
      if (soft_held_reg) begin
        assert (m_soft_axis_tvalid && m_soft_axis_tdata == soft_data_reg);
        assert (m_soft_axis_tlast == soft_last_reg && m_soft_axis_tuser == soft_user_reg);
      end
    end
  end

  // Helper invariants for the output induction. The ghost frames are the
  // frames whose TLAST beat waits in the output queue, oldest first, and then
  // the frame egress works on, if any. Every queue entry carries its frame's
  // stream and status.
  localparam integer ENTRY_LAST_BIT = SOFT_W;
  localparam integer ENTRY_USER_LSB = SOFT_W + 1;
  localparam integer ENTRY_PORT_BIT = SOFT_W + 1 + `EKT_ST_W;
  localparam integer QUEUE_DEPTH = 4;

  wire working = !egress_idle;
  wire [2:0] queue_count = u_egress.u_out_fifo.count_reg;
  wire [1:0] queue_read = u_egress.u_out_fifo.rd_ptr_reg;
  wire [1:0] queue_write = u_egress.u_out_fifo.wr_ptr_reg;
  reg [31:0] work_status;
  reg [ENTRY_PORT_BIT:0] queue_entry;
  reg [GHOST_W-1:0] frame;
  reg [1:0] position;
  integer q;

  always @(*) begin
    work_status = 32'd0;
    work_status[`EKT_ST_HALF_LSB+:`EKT_HALF_W] = u_egress.half_reg;
    work_status[`EKT_ST_FAIL_BIT] = u_egress.fail_reg;
    work_status[`EKT_ST_LENERR_BIT] = u_egress.lenerr_reg;
    work_status[`EKT_ST_PROF_LSB+:`EKT_PROF_W] = u_egress.pidx_reg;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (queue_count <= QUEUE_DEPTH);
      assert (queue_write == queue_read + queue_count[1:0]);
      frame = {GHOST_W{1'b0}};
      for (q = 0; q < QUEUE_DEPTH; q = q + 1) begin
        position = queue_read + q[1:0];
        queue_entry = u_egress.u_out_fifo.mem_reg[position];
        if (q < queue_count) begin
          assert (frame < ghost_count_reg);
          assert (queue_entry[ENTRY_PORT_BIT] == ghost_export_reg[frame]);
          if (queue_entry[ENTRY_LAST_BIT])
            assert ((queue_entry[ENTRY_USER_LSB+:`EKT_ST_W] & ~CORR_MASK) == ghost_status_reg[frame]);
            else assert (queue_entry[ENTRY_USER_LSB+:`EKT_ST_W] == 32'd0);
          if (queue_entry[ENTRY_LAST_BIT]) frame = frame + 1'b1;
        end
      end
      assert (ghost_count_reg == frame + working);
      if (working) begin
        assert (u_egress.export_reg == ghost_export_reg[frame]);
        assert (work_status == ghost_status_reg[frame]);
      end
      for (q = 0; q < GHOST_DEPTH - 1; q = q + 1) begin
        if (q + 1 < ghost_count_reg) assert (ghost_seq_reg[q+1] == ghost_seq_reg[q] + 1'b1);
      end
      if (ghost_count_reg != 0) assert (ghost_seq_reg[0] == left_count_reg);
      assert (take_count_reg == left_count_reg + ghost_count_reg);
    end
  end

  // Helper invariants on egress under any backpressure. A frame pushes its
  // TLAST beat only once its count is done, which follows its last read, and
  // after its last row, so egress is quiet when it returns to idle. The band
  // buffer halves alternate between reader and extraction in band order. A
  // 3D band is m rows of one plane, and its place in that order is its
  // address without the word, {plane, band of the plane}.
  localparam integer LOG2M = $clog2(MPAR);
  localparam [1:0] IDLE = 2'd0;
  localparam [1:0] PREP = 2'd1;
  localparam [1:0] RUN = 2'd2;
  localparam integer TAG_INFO = 0;
  localparam integer TAG_HALF = 1;
  localparam integer TAG_BAND_END = 2;
  localparam integer TAG_FRAME_END = 3;
  localparam [LOG2M-1:0] LAST_ROW = {LOG2M{1'b1}};
  localparam integer PLANE_W = ADDR_W - 2 * TILE3_W;
  localparam integer BAND_ORDER_W = ADDR_W - TILE3_W;
  localparam [PLANE_W-1:0] LAST_PLANE = 10;

  wire [1:0] state = u_egress.state_reg;
  wire read_active = u_egress.read_active_reg;
  wire [TILE_W-1:0] read_band = u_egress.read_band_reg;
  wire [TILE_W-1:0] read_word = u_egress.read_word_reg;
  wire read_half = u_egress.read_half_reg;
  wire [TILE_W-1:0] band_lo = u_egress.band_lo_reg;
  wire [TILE_W-1:0] band_hi = u_egress.band_hi_reg;
  wire [TILE_W-1:0] half_band_0 = u_egress.half_band_reg[0];
  wire [TILE_W-1:0] half_band_1 = u_egress.half_band_reg[1];
  wire [1:0] full = u_egress.full_reg;
  wire [2:0] tag_valid = u_egress.tag_valid_reg;
  wire [TILE_W+3:0] tag_0 = u_egress.tag_reg[0];
  wire [TILE_W+3:0] tag_1 = u_egress.tag_reg[1];
  wire [TILE_W+3:0] tag_2 = u_egress.tag_reg[2];
  wire capture_valid = u_egress.capture_valid_reg;
  wire [TILE_W+3:0] capture_tag = u_egress.capture_tag_reg;
  wire x_half = u_egress.g_narrow.u_chunk.x_half_reg;
  wire x_fresh = u_egress.g_narrow.u_chunk.x_fresh_reg;
  wire [LOG2M-1:0] x_row = u_egress.g_narrow.u_chunk.x_row_reg;
  wire row_valid = u_egress.g_narrow.u_chunk.row_valid_reg;
  wire row_frame_end = u_egress.g_narrow.u_chunk.row_frame_end_reg;
  wire chunk_valid = u_egress.g_narrow.u_chunk.chunk_valid_reg;
  wire chunk_frame_end = u_egress.g_narrow.u_chunk.chunk_frame_end_reg;
  wire flush = u_egress.g_narrow.u_chunk.flush_reg;
  wire row_count_end = u_egress.row_count_end_reg;
  wire word_count_end = u_egress.word_count_end_reg;
  wire corr_done = u_egress.corr_done_reg;
  wire [5:0] srow = u_egress.srow_reg;
  wire [5:0] scol = u_egress.scol_reg;
  wire cube = u_egress.code_reg == `EKT_CODE_3D;
  wire [6:0] k_last = (cube ? 7'd26 : (u_egress.code_reg == `EKT_CODE_T3) ? 7'd106
      : (u_egress.code_reg == `EKT_CODE_T2) ? 7'd113 : 7'd120) - 1'b1;
  wire half_final_0 = u_egress.half_final_reg[0];
  wire half_final_1 = u_egress.half_final_reg[1];

  // Band fields of the reader's address
  wire [ADDR_W-1:0] read_address = {read_band, read_word};
  wire [PLANE_W-1:0] read_plane = read_address[ADDR_W-1-:PLANE_W];
  wire [TILE_W-1:0] read_key = cube ? {{(TILE_W - TILE3_W) {1'b0}}, read_address[TILE3_W+:TILE3_W]}
      : read_band;
  wire [TILE_W-1:0] read_column = cube ? {{(TILE_W - TILE3_W) {1'b0}}, read_address[TILE3_W-1:0]}
      : read_word;
  wire [BAND_ORDER_W-1:0] read_order = cube ? read_address[ADDR_W-1:TILE3_W]
      : {{(BAND_ORDER_W - TILE_W) {1'b0}}, read_band};
  wire read_final = !cube || read_plane == LAST_PLANE;
  wire [BAND_ORDER_W-1:0] last_order = cube ? {LAST_PLANE, band_hi[TILE3_W-1:0]}
      : {{(BAND_ORDER_W - TILE_W) {1'b0}}, band_hi};

  // Plane of the band each half holds, written with its band number
  reg [PLANE_W-1:0] half_plane_reg[0:1];

  always @(posedge clk) begin
    if (rst_n && state != PREP && u_egress.read_issue && u_egress.read_info
        && u_egress.read_band_first) begin
      half_plane_reg[read_half] <= read_plane;
    end
  end

  function automatic [BAND_ORDER_W-1:0] half_order;
    input half;
    reg [TILE_W-1:0] band;
    begin
      band = half ? half_band_1 : half_band_0;
      half_order = cube ? {half_plane_reg[half], band[TILE3_W-1:0]}
          : {{(BAND_ORDER_W - TILE_W) {1'b0}}, band};
    end
  endfunction

  // The half holds an information band and the plane 10 flag matches it
  function automatic half_info;
    input half;
    reg [TILE_W-1:0] band;
    reg final_plane;
    begin
      band = half ? half_band_1 : half_band_0;
      final_plane = half ? half_final_1 : half_final_0;
      half_info = band >= band_lo && band <= band_hi
          && (!cube || half_plane_reg[half] <= LAST_PLANE)
          && final_plane == (!cube || half_plane_reg[half] == LAST_PLANE);
    end
  endfunction

  // Information band after a band, in read order
  function automatic [BAND_ORDER_W-1:0] next_info;
    input [BAND_ORDER_W-1:0] order;
    begin
      if (cube && order[TILE3_W-1:0] >= band_hi[TILE3_W-1:0])
        next_info = {order[BAND_ORDER_W-1:TILE3_W] + 1'b1, band_lo[TILE3_W-1:0]};
      else next_info = order + 1'b1;
    end
  endfunction

  // Band ends in flight to the full flags, by stage and half
  wire [3:0] end_stage = {
    capture_valid && capture_tag[TAG_BAND_END],
    tag_valid[2] && tag_2[TAG_BAND_END],
    tag_valid[1] && tag_1[TAG_BAND_END],
    tag_valid[0] && tag_0[TAG_BAND_END]
  };
  wire [3:0] end_half = {capture_tag[TAG_HALF], tag_2[TAG_HALF], tag_1[TAG_HALF], tag_0[TAG_HALF]};
  wire [1:0] end_flight = {|(end_stage & end_half), |(end_stage & ~end_half)};
  wire [1:0] pending = full | end_flight;
  wire x_pending = x_half ? pending[1] : pending[0];
  wire other_pending = x_half ? pending[0] : pending[1];
  wire x_full = x_half ? full[1] : full[0];
  wire [TILE_W-1:0] x_band = x_half ? half_band_1 : half_band_0;
  wire [TILE_W-1:0] read_half_band = read_half ? half_band_1 : half_band_0;
  wire [BAND_ORDER_W-1:0] x_order = half_order(x_half);
  wire [BAND_ORDER_W-1:0] other_order = half_order(!x_half);
  wire read_info = read_key >= band_lo && read_key <= band_hi
      && (!cube || read_plane <= LAST_PLANE);
  wire read_past = !read_active || read_order > last_order;
  wire [LOG2M-1:0] x_first = (x_band == band_lo) ? u_egress.row_lo_reg : {LOG2M{1'b0}};
  wire [LOG2M-1:0] x_end = (x_band == band_hi) ? u_egress.row_hi_reg : LAST_ROW;

  always @(posedge clk) begin
    if (rst_n) begin
      assert (state != 2'd3);

      // Idle and prepare: nothing in flight
      if (state != RUN) begin
        assert (!read_active && tag_valid == 3'b000 && !capture_valid);
        assert (!u_egress.port_valid_reg && !u_egress.free_reg);
        assert (!row_count_end && !word_count_end);
        assert (!row_valid && !chunk_valid && !flush && full == 2'b00);
        assert (x_fresh && x_half == read_half && u_egress.g_narrow.u_chunk.acc_count_reg == 5'd0);
      end
      if (state != IDLE) begin
        assert (srow <= `EKT_SMAX && scol <= `EKT_SMAX);
        if (cube) assert (srow <= `EKT_SMAX3 && scol <= `EKT_SMAX3);
      end
      if (state == RUN) begin
        assert (band_lo == srow[5:LOG2M] && band_hi == k_last[6:LOG2M]);
        assert (u_egress.row_lo_reg == srow[LOG2M-1:0]);
        assert (u_egress.row_hi_reg == k_last[LOG2M-1:0]);
      end

      // Read pipeline: the frame's last word closes it, and the count
      // follows that word
      assert (u_egress.port_valid_reg == tag_valid[0]);
      if (tag_valid[0] && tag_0[TAG_FRAME_END]) assert (!read_active);
      if (tag_valid[1] && tag_1[TAG_FRAME_END]) assert (!read_active && !tag_valid[0]);
      if (tag_valid[2] && tag_2[TAG_FRAME_END]) assert (!read_active && tag_valid[1:0] == 2'b00);
      if (capture_valid && capture_tag[TAG_FRAME_END]) begin
        assert (!read_active && tag_valid == 3'b000);
        assert (!row_count_end && !word_count_end && !corr_done);
      end
      assert (u_egress.free_reg == row_count_end);
      if (row_count_end) assert (!word_count_end && !corr_done);
      if (word_count_end) assert (!corr_done);
      if (row_count_end || word_count_end || (corr_done && state == RUN)) begin
        assert (!read_active && tag_valid == 3'b000 && !capture_valid);
      end

      // Band buffer: at most one band end in flight, never onto a full
      // half, and the reader has moved to the other half
      assert ((end_stage & (end_stage - 1'b1)) == 4'd0);
      if (end_flight[0]) assert (!full[0] && read_half);
      if (end_flight[1]) assert (!full[1] && !read_half);
      if (end_stage[0]) assert (read_column == 0);
      if (end_stage[1]) assert (read_column <= 1);
      if (end_stage[2]) assert (read_column <= 2);
      if (end_stage[3]) assert (read_column <= 3);
      if (read_active && read_info && read_column != 0) begin
        assert (read_half_band == read_key && !(read_half ? pending[1] : pending[0]));
        assert (half_plane_reg[read_half] == read_plane);
        assert ((read_half ? half_final_1 : half_final_0) == read_final);
      end

      // Halves are taken in band order: the one extraction works on is the
      // older, and the reader fills the next free one
      if (state == RUN) begin
        assert (read_half == (x_half ^ pending[0] ^ pending[1]));
        if (other_pending) assert (x_full);
        if (!x_fresh) begin
          assert (x_full && x_row > x_first && x_row <= x_end);
        end
        if (x_pending) begin
          assert (half_info(x_half));
          if (!other_pending) begin
            if (x_order != last_order)
              assert (read_active && read_order > x_order && read_order <= next_info(x_order));
              else assert (read_past);
          end else begin
            assert (half_info(!x_half) && other_order == next_info(x_order));
            if (other_order != last_order) begin
              assert (read_active && read_order > other_order);
              assert (read_order <= next_info(other_order));
              if (read_order == next_info(other_order)) assert (read_column == 0);
            end else assert (read_past);
          end
        end

        // The frame's last row ends extraction
        if (row_valid && row_frame_end) assert (pending == 2'b00 && x_fresh && read_past);
        if (chunk_valid && chunk_frame_end) begin
          assert (pending == 2'b00 && x_fresh && read_past && !row_valid);
        end
        if (flush) begin
          assert (pending == 2'b00 && x_fresh && read_past && !row_valid && !chunk_valid);
          assert (corr_done);
        end
      end
    end
  end

  // Descriptors of held slots carry a profile the CSR can hold
  reg [PROFILE_W-1:0] held_profile;

  always @(posedge clk) begin
    if (rst_n) begin
      for (s = 0; s < NSLOTS; s = s + 1) begin
        held_profile = slot_desc[s*DESC_W+DS_PROFILE_LSB+:PROFILE_W];
        if (slot_state[s*STATE_W+:STATE_W] >= LOADING && slot_state[s*STATE_W+:STATE_W] <= DONE) begin
          assert (held_profile[PF_SROW_LSB+:`EKT_SHORT_W] <= `EKT_SMAX);
          assert (held_profile[PF_SCOL_LSB+:`EKT_SHORT_W] <= `EKT_SMAX);
          if (held_profile[PF_CODE_LSB+:`EKT_CODE_W] == `EKT_CODE_3D) begin
            assert (held_profile[PF_SROW_LSB+:`EKT_SHORT_W] <= `EKT_SMAX3);
            assert (held_profile[PF_SCOL_LSB+:`EKT_SHORT_W] <= `EKT_SMAX3);
            assert (held_profile[PF_LIMIT_LSB+:`EKT_LIMIT_W] < `EKT_LIMIT3_MAX);
          end
        end
      end
    end
  end

endmodule
