// Pins of ekt_algebraic, driven and sampled on the falling edge
interface alg_if (
    input logic clk
);
  logic        rst_n;
  longint      cycle;

  logic        start;
  logic [ 2:0] comp;
  logic [ 5:0] shortening;
  logic [ 6:0] syn_s1;
  logic [ 6:0] syn_s3;
  logic [ 6:0] syn_s5;
  logic [34:0] least_pos;

  // Wide enough for a pair, entry 1 zero with one pattern a cycle
  logic        cand_valid;
  logic [ 3:0] cand_pattern;
  logic [ 1:0] cand_ok;
  logic [ 3:0] cand_nerr;
  logic [41:0] cand_err;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface
