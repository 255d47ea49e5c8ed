// Candidate metrics and competitor differences against exact sums
`include "ekt_defs.vh"

module ekt_select_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    metric_valid,
    terms_reg,
    metric_sum,
    handoff,
    keep_valid,
    keep_metric,
    delta
);

  `include "ekt_params.vh"

  localparam integer NCOMP = `EKT_NCOMP;
  localparam integer NKEEP = NCOMP + 1;

  input wire clk;
  input wire rst_n;
  input wire metric_valid;
  input wire [6*MAG_W-1:0] terms_reg;
  input wire [MET_W-1:0] metric_sum;
  input wire handoff;
  input wire [NKEEP-1:0] keep_valid;
  input wire [NKEEP*MET_W-1:0] keep_metric;
  input wire [NCOMP*MET_W-1:0] delta;

  logic metric_match;
  logic delta_match;

  always_comb begin
    int sum;
    sum = 0;
    for (int i = 0; i < 6; i++) sum += int'(terms_reg[i*MAG_W+:MAG_W]);
    metric_match = int'(metric_sum) == sum;
    delta_match  = 1'b1;
    for (int k = 0; k < NCOMP; k++) begin
      if (keep_valid[k+1] && int'(delta[k*MET_W+:MET_W]) != int'(keep_metric[(k+1)*MET_W+:MET_W])
          - int'(keep_metric[0+:MET_W]))
        delta_match = 1'b0;
    end
  end

  // M = sum of the six |R'| terms, never wrapped
  a_metric_exact :
  assert property (@(posedge clk) disable iff (!rst_n) metric_valid |-> metric_match)
  else $error("select: metric %0d, terms %h", metric_sum, terms_reg);

  // M_c - M_d of every competitor, never negative or wrapped
  a_delta_exact :
  assert property (@(posedge clk) disable iff (!rst_n) handoff |-> delta_match)
  else $error("select: differences %h from metrics %h", delta, keep_metric);

endmodule

bind ekt_select ekt_select_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_select_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .metric_valid(stage_valid_reg[0]),
    .terms_reg   (terms_reg),
    .metric_sum  (metric_sum),
    .handoff     (handoff_reg),
    .keep_valid  (keep_valid_reg),
    .keep_metric ({keep_metric_reg[3], keep_metric_reg[2], keep_metric_reg[1], keep_metric_reg[0]}),
    .delta       (delta)
);
