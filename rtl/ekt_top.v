`include "ekt_defs.vh"

// Elkford-TPC top level: ingress, order FIFO, NENG engines with their frame
// stores, egress, the encoder and the register block, all on one clock.
module ekt_top #(
    parameter integer NENG = 4,
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    input  wire                                         s_axis_tvalid,
    output wire                                         s_axis_tready,
    input  wire [`EKT_IN_SAMPLES_M(MPAR)*LLR_WIDTH-1:0] s_axis_tdata,
    input  wire                                         s_axis_tlast,
    input  wire [                                  2:0] s_axis_tuser,

    output wire                          m_axis_tvalid,
    input  wire                          m_axis_tready,
    output wire [`EKT_OUT_W_M(MPAR)-1:0] m_axis_tdata,
    output wire                          m_axis_tlast,
    output wire [                  31:0] m_axis_tuser,

    output wire                                              m_soft_axis_tvalid,
    input  wire                                              m_soft_axis_tready,
    output wire [`EKT_SOFT_POS_M(MPAR)*`EKT_SOFT_BYTE_W-1:0] m_soft_axis_tdata,
    output wire                                              m_soft_axis_tlast,
    output wire [                                      31:0] m_soft_axis_tuser,

    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    // PPROT carries no meaning for this slave.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,

    output wire irq,

    input  wire                             s_enc_axis_tvalid,
    output wire                             s_enc_axis_tready,
    input  wire [`EKT_ENC_IN_W_M(MPAR)-1:0] s_enc_axis_tdata,
    input  wire                             s_enc_axis_tlast,
    input  wire [                      2:0] s_enc_axis_tuser,

    output wire                              m_enc_axis_tvalid,
    input  wire                              m_enc_axis_tready,
    output wire [`EKT_ENC_OUT_W_M(MPAR)-1:0] m_enc_axis_tdata,
    output wire                              m_enc_axis_tlast,
    output wire                              m_enc_axis_tuser
);

  `include "ekt_params.vh"

  localparam integer ENG_W = `EKT_ENG_W;
  localparam integer SIDX_W = `EKT_SLOT_IDX_W;
  localparam integer SLOT_W = `EKT_SLOT_W;
  localparam integer ORDER_W = ENG_W + SIDX_W;
  localparam integer ORDER_DEPTH = 3 * NENG;

  // Register block
  wire [`EKT_NPROF*PROFILE_W-1:0] profiles;
  wire [NENG-1:0] engine_en;
  wire [NENG-1:0] engine_busy;
  wire [SKIP_INC_W*NENG-1:0] skip_row_inc;
  wire [SKIP_INC_W*NENG-1:0] skip_col_inc;
  wire [SKIP_INC_W*NENG-1:0] skip_z_inc;
  wire ingress_busy;
  wire egress_busy;
  wire frame_event;
  wire [`EKT_HALF_W-1:0] frame_half;
  wire frame_fail;
  wire frame_lenerr;

  ekt_csr #(
      .NENG(NENG),
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .profiles(profiles),
      .engine_en(engine_en),
      .frame_event(frame_event),
      .frame_half(frame_half),
      .frame_fail(frame_fail),
      .frame_lenerr(frame_lenerr),
      .skip_row_inc(skip_row_inc),
      .skip_col_inc(skip_col_inc),
      .skip_z_inc(skip_z_inc),
      .engine_busy(engine_busy),
      .ingress_busy(ingress_busy),
      .egress_busy(egress_busy),
      .irq(irq)
  );

  // Slot state of every engine
  wire [NENG*3*SLOT_W-1:0] slot_state;
  wire [NENG*3*DESC_W-1:0] slot_desc;

  // Ingress
  wire [NENG-1:0] ing_claim;
  wire [SIDX_W-1:0] ing_claim_slot;
  wire [PROFILE_W-1:0] ing_claim_profile;
  wire [`EKT_PROF_W-1:0] ing_claim_pidx;
  wire [`EKT_SEQ_W-1:0] ing_claim_seq;
  wire [NENG-1:0] ing_wr_en;
  wire [SIDX_W-1:0] ing_wr_slot;
  wire [ADDR_W-1:0] ing_wr_addr;
  wire [WORD_W-1:0] ing_wr_data;
  wire [NENG-1:0] ing_ready;
  wire [SIDX_W-1:0] ing_ready_slot;
  wire ing_ready_lenerr;
  wire [SR_W-1:0] ing_ready_sr;
  wire order_push;
  wire [ORDER_W-1:0] order_push_data;

  ekt_ingress #(
      .NENG(NENG),
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .profiles(profiles),
      .engine_en(engine_en),
      .slot_state(slot_state),
      .ing_claim(ing_claim),
      .ing_claim_slot(ing_claim_slot),
      .ing_claim_profile(ing_claim_profile),
      .ing_claim_pidx(ing_claim_pidx),
      .ing_claim_seq(ing_claim_seq),
      .ing_wr_en(ing_wr_en),
      .ing_wr_slot(ing_wr_slot),
      .ing_wr_addr(ing_wr_addr),
      .ing_wr_data(ing_wr_data),
      .ing_ready(ing_ready),
      .ing_ready_slot(ing_ready_slot),
      .ing_ready_lenerr(ing_ready_lenerr),
      .ing_ready_sr(ing_ready_sr),
      .order_push(order_push),
      .order_data(order_push_data),
      .busy(ingress_busy)
  );

  // Order FIFO, one entry per slot of the block
  wire order_pop;
  wire [ORDER_W-1:0] order_head;
  wire order_empty;
  // Full and count are watched by the bound checker only, because a FIFO
  // with one entry per slot cannot overflow.
  /* verilator lint_off UNUSEDSIGNAL */
  wire order_full;
  wire [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ekt_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(order_push),
      .push_data(order_push_data),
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

  // Encoder, sharing only the profiles with the decoder
  ekt_encoder #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_encoder (
      .clk(clk),
      .rst_n(rst_n),
      .s_enc_axis_tvalid(s_enc_axis_tvalid),
      .s_enc_axis_tready(s_enc_axis_tready),
      .s_enc_axis_tdata(s_enc_axis_tdata),
      .s_enc_axis_tlast(s_enc_axis_tlast),
      .s_enc_axis_tuser(s_enc_axis_tuser),
      .m_enc_axis_tvalid(m_enc_axis_tvalid),
      .m_enc_axis_tready(m_enc_axis_tready),
      .m_enc_axis_tdata(m_enc_axis_tdata),
      .m_enc_axis_tlast(m_enc_axis_tlast),
      .m_enc_axis_tuser(m_enc_axis_tuser),
      .profiles(profiles)
  );

  // Engines and frame stores
  // The lane gate enables are brought out for power measurement only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NENG*3*MPAR-1:0] lane_gate_en;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar ge;
  generate
    for (ge = 0; ge < NENG; ge = ge + 1) begin : g_engine
      wire eng_take;
      wire [SIDX_W-1:0] eng_take_slot;
      wire eng_rd_en;
      wire [SIDX_W-1:0] eng_rd_slot;
      wire [ADDR_W-1:0] eng_rd_addr;
      wire [WORD_W-1:0] eng_rd_data;
      wire eng_wr_en;
      wire [SIDX_W-1:0] eng_wr_slot;
      wire [ADDR_W-1:0] eng_wr_addr;
      wire [WORD_W-1:0] eng_wr_data;
      wire eng_done;
      wire [SIDX_W-1:0] eng_done_slot;
      wire [`EKT_HALF_W-1:0] eng_done_half;
      wire eng_done_fail;

      ekt_frame_store #(
          .MPAR(MPAR),
          .LLR_WIDTH(LLR_WIDTH)
      ) u_frame_store (
          .clk(clk),
          .rst_n(rst_n),
          .ing_claim(ing_claim[ge]),
          .ing_claim_slot(ing_claim_slot),
          .ing_claim_profile(ing_claim_profile),
          .ing_claim_pidx(ing_claim_pidx),
          .ing_claim_seq(ing_claim_seq),
          .ing_wr_en(ing_wr_en[ge]),
          .ing_wr_slot(ing_wr_slot),
          .ing_wr_addr(ing_wr_addr),
          .ing_wr_data(ing_wr_data),
          .ing_ready(ing_ready[ge]),
          .ing_ready_slot(ing_ready_slot),
          .ing_ready_lenerr(ing_ready_lenerr),
          .ing_ready_sr(ing_ready_sr),
          .eng_take(eng_take),
          .eng_take_slot(eng_take_slot),
          .eng_rd_en(eng_rd_en),
          .eng_rd_slot(eng_rd_slot),
          .eng_rd_addr(eng_rd_addr),
          .eng_rd_data(eng_rd_data),
          .eng_wr_en(eng_wr_en),
          .eng_wr_slot(eng_wr_slot),
          .eng_wr_addr(eng_wr_addr),
          .eng_wr_data(eng_wr_data),
          .eng_done(eng_done),
          .eng_done_slot(eng_done_slot),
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
          .slot_state(slot_state[ge*3*SLOT_W+:3*SLOT_W]),
          .slot_desc(slot_desc[ge*3*DESC_W+:3*DESC_W])
      );

      ekt_engine #(
          .MPAR(MPAR),
          .LLR_WIDTH(LLR_WIDTH)
      ) u_engine (
          .clk(clk),
          .rst_n(rst_n),
          .test_en(test_en),
          .slot_state(slot_state[ge*3*SLOT_W+:3*SLOT_W]),
          .slot_desc(slot_desc[ge*3*DESC_W+:3*DESC_W]),
          .eng_rd_data(eng_rd_data),
          .eng_take(eng_take),
          .eng_take_slot(eng_take_slot),
          .eng_rd_en(eng_rd_en),
          .eng_rd_slot(eng_rd_slot),
          .eng_rd_addr(eng_rd_addr),
          .eng_wr_en(eng_wr_en),
          .eng_wr_slot(eng_wr_slot),
          .eng_wr_addr(eng_wr_addr),
          .eng_wr_data(eng_wr_data),
          .eng_done(eng_done),
          .eng_done_slot(eng_done_slot),
          .eng_done_half(eng_done_half),
          .eng_done_fail(eng_done_fail),
          .busy(engine_busy[ge]),
          .skip_row_inc(skip_row_inc[SKIP_INC_W*ge+:SKIP_INC_W]),
          .skip_col_inc(skip_col_inc[SKIP_INC_W*ge+:SKIP_INC_W]),
          .skip_z_inc(skip_z_inc[SKIP_INC_W*ge+:SKIP_INC_W]),
          .lane_gate_en(lane_gate_en[ge*3*MPAR+:3*MPAR])
      );
    end
  endgenerate

endmodule
