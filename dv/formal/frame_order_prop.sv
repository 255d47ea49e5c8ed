// Frame order through the order FIFO, the frame stores and egress's take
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
    input wire m_axis_tready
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
      assume (claim_profile[PF_CODE_LSB+:`EKT_CODE_W] != 2'd3);
      assume (claim_profile[PF_SROW_LSB+:`EKT_SHORT_W] <= `EKT_SMAX);
      assume (claim_profile[PF_SCOL_LSB+:`EKT_SHORT_W] <= `EKT_SMAX);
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
          .ing_claim_pidx(3'd0),
          .ing_claim_seq(claim_count_reg),
          .ing_wr_en(1'b0),
          .ing_wr_slot(2'd0),
          .ing_wr_addr({ADDR_W{1'b0}}),
          .ing_wr_data({WORD_W{1'b0}}),
          .ing_ready(ready && (ready_eng == ENGINE)),
          .ing_ready_slot(ready_slot),
          .ing_ready_lenerr(ready_lenerr),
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

endmodule
