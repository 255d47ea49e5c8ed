// Pins of ekt_encoder and the profile fields it reads
`include "ekt_defs.vh"

interface enc_if (
    input logic clk
);
  localparam integer MAX_IN_W = `EKT_ENC_IN_W_M(16);
  localparam integer MAX_OUT_W = `EKT_ENC_OUT_W_M(16);

  logic                 rst_n;
  longint               cycle;

  // Data buses of the widest build, of which the testbench connects the low bits
  logic                 s_tvalid;
  logic                 s_tready;
  logic [ MAX_IN_W-1:0] s_tdata;
  logic                 s_tlast;
  logic [          2:0] s_tuser;

  logic                 m_tvalid;
  logic                 m_tready;
  logic [MAX_OUT_W-1:0] m_tdata;
  logic                 m_tlast;
  logic                 m_tuser;

  // Active copy of each profile: code, s_r and s_c
  logic [          1:0] code     [8];
  logic [          5:0] srow     [8];
  logic [          5:0] scol     [8];

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface
