// Pins of ekt_lane, driven and sampled on the falling edge
interface lane_if #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    input logic clk
);
  `include "ekt_params.vh"

  logic                      rst_n;
  logic                      test_en;
  longint                    cycle;

  logic                      rcv_valid;
  logic                      rcv_first;
  logic                      rcv_last;
  logic [        MPAR-1:0]   rcv_mask;
  logic [   MPAR*RP_W-1:0]   rcv_rp;
  logic [ BAND_INFO_W-1:0]   rcv_info;

  logic                      emit_valid;
  logic [        MPAR-1:0]   emit_mask;
  logic [   MPAR*RP_W-1:0]   emit_rp;
  logic [        MPAR-1:0]   emit_dold;

  logic                      out_valid;
  logic                      out_first;
  logic                      out_last;
  logic [    MPAR*V_W-1:0]   out_v;
  logic [        MPAR-1:0]   out_d;
  logic [    MPAR*W_W-1:0]   out_w;
  logic [  LANE_SUM_W-1:0]   out_wsum;
  logic [  LANE_CNT_W-1:0]   out_bcount;
  logic                      out_codeword;
  logic                      out_changed;

  logic                      gate_rcv_en;
  logic                      gate_proc_en;
  logic                      gate_emit_en;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface
