// Pins of ekt_word_check, driven and sampled on the falling edge
interface word_check_if #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    input logic clk
);
  `include "ekt_params.vh"

  logic                     rst_n;
  longint                   cycle;

  logic                     in_valid;
  logic                     in_first;
  logic                     in_last;
  logic   [`EKT_COMP_W-1:0] in_comp;
  logic   [       MPAR-1:0] in_mask;
  logic   [  MPAR*RP_W-1:0] in_rp;

  logic                     out_valid;
  logic   [  `EKT_GF_W-1:0] out_s1;
  logic   [  `EKT_GF_W-1:0] out_s3;
  logic   [  `EKT_GF_W-1:0] out_s5;
  logic                     out_parity;
  logic   [      MAG_W-1:0] out_minmag;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface
