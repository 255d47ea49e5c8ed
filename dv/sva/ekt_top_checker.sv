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
    m_enc_axis_tuser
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

  always @(posedge clk) begin
    if (rst_n) begin
      a_order_bound_imm : assert (order_count <= ORDER_DEPTH);
    end
  end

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

  always @(posedge clk) begin
    if (rst_n && egr_take != {NENG{1'b0}}) begin
      a_take_in_order_imm : assert (taken_seq == take_count);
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
    .m_enc_axis_tuser(m_enc_axis_tuser)
);
