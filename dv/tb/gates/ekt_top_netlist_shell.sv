// Parameterized ekt_top shell around the flattened gate-level netlist
module ekt_top #(
    parameter integer NENG = 1,
    parameter integer MPAR = 2,
    parameter integer LLR_WIDTH = 5
) (
    input wire clk,
    input wire rst_n,
    input wire test_en,

    input  wire                    s_axis_tvalid,
    output wire                    s_axis_tready,
    input  wire [32*LLR_WIDTH-1:0] s_axis_tdata,
    input  wire                    s_axis_tlast,
    input  wire [             2:0] s_axis_tuser,

    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [31:0] m_axis_tdata,
    output wire        m_axis_tlast,
    output wire [31:0] m_axis_tuser,

    output wire         m_soft_axis_tvalid,
    input  wire         m_soft_axis_tready,
    output wire [255:0] m_soft_axis_tdata,
    output wire         m_soft_axis_tlast,
    output wire [ 31:0] m_soft_axis_tuser,

    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,

    output wire irq,

    input  wire        s_enc_axis_tvalid,
    output wire        s_enc_axis_tready,
    input  wire [31:0] s_enc_axis_tdata,
    input  wire        s_enc_axis_tlast,
    input  wire [ 2:0] s_enc_axis_tuser,

    output wire        m_enc_axis_tvalid,
    input  wire        m_enc_axis_tready,
    output wire [31:0] m_enc_axis_tdata,
    output wire        m_enc_axis_tlast,
    output wire        m_enc_axis_tuser
);

  // The netlist is synthesized at one size only
  localparam integer NETLIST_NENG = `EKT_NETLIST_NENG;
  localparam integer NETLIST_MPAR = `EKT_NETLIST_MPAR;
  localparam integer NETLIST_LLR_WIDTH = `EKT_NETLIST_LLR_WIDTH;

  initial begin
    if (NENG != NETLIST_NENG || MPAR != NETLIST_MPAR || LLR_WIDTH != NETLIST_LLR_WIDTH) begin
      $fatal(1, "netlist was synthesized at NENG=%0d MPAR=%0d LLR_WIDTH=%0d", NETLIST_NENG,
             NETLIST_MPAR, NETLIST_LLR_WIDTH);
    end
  end

  ekt_top_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .test_en(test_en),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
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
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .s_enc_axis_tvalid(s_enc_axis_tvalid),
      .s_enc_axis_tready(s_enc_axis_tready),
      .s_enc_axis_tdata(s_enc_axis_tdata),
      .s_enc_axis_tlast(s_enc_axis_tlast),
      .s_enc_axis_tuser(s_enc_axis_tuser),
      .m_enc_axis_tvalid(m_enc_axis_tvalid),
      .m_enc_axis_tready(m_enc_axis_tready),
      .m_enc_axis_tdata(m_enc_axis_tdata),
      .m_enc_axis_tlast(m_enc_axis_tlast),
      .m_enc_axis_tuser(m_enc_axis_tuser)
  );

endmodule
