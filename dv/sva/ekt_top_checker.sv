// Stream and APB handshakes, order FIFO bound and frame order at the top level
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
    egress_idle
);

  `include "ekt_params.vh"

  input wire clk;
  input wire rst_n;

  input wire s_axis_tready;
  input wire m_axis_tvalid;
  input wire m_axis_tready;
  input wire [31:0] m_axis_tdata;
  input wire m_axis_tlast;
  input wire [31:0] m_axis_tuser;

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
  a_claim_profile :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_push |-> ing_claim_profile[PF_CODE_LSB+:`EKT_CODE_W] != 2'd3
      && ing_claim_profile[PF_SROW_LSB+:`EKT_SHORT_W] <=
  `EKT_SMAX
  && ing_claim_profile[PF_SCOL_LSB+:`EKT_SHORT_W] <= `EKT_SMAX);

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
    .egress_idle(u_egress.state_reg == 2'd0)
);
