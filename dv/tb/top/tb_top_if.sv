// Signals of ekt_top as seen by the testbench

`include "ekt_stream_widths.svh"

interface tb_top_if (
    input logic clk
);
  // Data buses of the widest build. The top connects the low bits of each
  // and ties the rest of an output to zero.
  localparam integer MAX_DATA_W = `EKT_TB_IN_DATA_W;
  localparam integer MAX_OUT_W = `EKT_TB_OUT_W;
  localparam integer MAX_SOFT_W = `EKT_TB_SOFT_W;
  localparam integer MAX_ENC_IN_W = `EKT_TB_ENC_IN_W;
  localparam integer MAX_ENC_OUT_W = `EKT_TB_ENC_OUT_W;

  logic                  rst_n;
  logic                  test_en;

  logic                  s_axis_tvalid;
  logic                  s_axis_tready;
  logic [MAX_DATA_W-1:0] s_axis_tdata;
  logic                  s_axis_tlast;
  logic [           2:0] s_axis_tuser;

  logic                  m_axis_tvalid;
  logic                  m_axis_tready;
  logic [ MAX_OUT_W-1:0] m_axis_tdata;
  logic                  m_axis_tlast;
  logic [          31:0] m_axis_tuser;

  logic                  m_soft_axis_tvalid;
  logic                  m_soft_axis_tready;
  logic [MAX_SOFT_W-1:0] m_soft_axis_tdata;
  logic                  m_soft_axis_tlast;
  logic [          31:0] m_soft_axis_tuser;

  logic                  s_apb_psel;
  logic                  s_apb_penable;
  logic                  s_apb_pwrite;
  logic [          11:0] s_apb_paddr;
  logic [          31:0] s_apb_pwdata;
  logic [           3:0] s_apb_pstrb;
  logic [           2:0] s_apb_pprot;
  logic                  s_apb_pready;
  logic [          31:0] s_apb_prdata;
  logic                  s_apb_pslverr;

  logic                  irq;

  logic                  s_enc_axis_tvalid;
  logic                  s_enc_axis_tready;
  logic [MAX_ENC_IN_W-1:0] s_enc_axis_tdata;
  logic                  s_enc_axis_tlast;
  logic [           2:0] s_enc_axis_tuser;

  logic                  m_enc_axis_tvalid;
  logic                  m_enc_axis_tready;
  logic [MAX_ENC_OUT_W-1:0] m_enc_axis_tdata;
  logic                  m_enc_axis_tlast;
  logic                  m_enc_axis_tuser;
endinterface
