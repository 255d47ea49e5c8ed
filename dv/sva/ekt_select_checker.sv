// Candidate metrics, the kept list and competitor differences
`include "ekt_defs.vh"

module ekt_select_score_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    metric_valid,
    terms_reg,
    metric_sum
);

  `include "ekt_params.vh"

  input wire clk;
  input wire metric_valid;
  input wire [6*MAG_W-1:0] terms_reg;
  input wire [MET_W-1:0] metric_sum;

  logic metric_match;

  always_comb begin
    int sum;
    sum = 0;
    for (int i = 0; i < 6; i++) sum += int'(terms_reg[i*MAG_W+:MAG_W]);
    metric_match = int'(metric_sum) == sum;
  end

  // M = sum of the six |R'| terms, never wrapped
  a_metric_exact :
  assert property (@(posedge clk) metric_valid |-> metric_match)
  else $error("select: metric %0d, terms %h", metric_sum, terms_reg);

endmodule

bind ekt_select_score ekt_select_score_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_score_checker (
    .clk         (clk_gated),
    .metric_valid(sum_valid),
    .terms_reg   (terms_reg),
    .metric_sum  (metric_sum)
);

module ekt_select_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    handoff,
    keep_valid,
    keep_metric,
    keep_mask,
    delta
);

  `include "ekt_params.vh"

  localparam integer NCOMP = `EKT_NCOMP;
  localparam integer NKEEP = NCOMP + 1;
  localparam integer N = `EKT_N;

  input wire clk;
  input wire rst_n;
  input wire handoff;
  input wire [NKEEP-1:0] keep_valid;
  input wire [NKEEP*MET_W-1:0] keep_metric;
  input wire [NKEEP*N-1:0] keep_mask;
  input wire [NCOMP*MET_W-1:0] delta;

  logic delta_match;
  logic list_sorted;
  logic list_distinct;
  logic list_packed;

  always_comb begin
    delta_match = 1'b1;
    for (int k = 0; k < NCOMP; k++) begin
      if (keep_valid[k+1] && int'(delta[k*MET_W+:MET_W]) != int'(keep_metric[(k+1)*MET_W+:MET_W])
          - int'(keep_metric[0+:MET_W]))
        delta_match = 1'b0;
    end
    list_sorted = 1'b1;
    list_distinct = 1'b1;
    list_packed = 1'b1;
    for (int k = 1; k < NKEEP; k++) begin
      if (keep_valid[k] && !keep_valid[k-1]) list_packed = 1'b0;
      if (keep_valid[k] && keep_metric[k*MET_W+:MET_W] < keep_metric[(k-1)*MET_W+:MET_W])
        list_sorted = 1'b0;
      for (int j = 0; j < k; j++) begin
        if (keep_valid[k] && keep_mask[k*N+:N] == keep_mask[j*N+:N]) list_distinct = 1'b0;
      end
    end
  end

  // The kept entries fill the list from the top, sorted by metric, and are
  // distinct codewords
  a_list_packed :
  assert property (@(posedge clk) disable iff (!rst_n) list_packed);

  a_list_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) list_packed |-> list_sorted)
  else $error("select: kept metrics %h out of order", keep_metric);

  a_list_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) list_packed |-> list_distinct)
  else $error("select: one codeword kept twice");

  // M_c - M_d of every competitor, never negative or wrapped
  a_delta_exact :
  assert property (@(posedge clk) disable iff (!rst_n) handoff |-> delta_match)
  else $error("select: differences %h from metrics %h", delta, keep_metric);

endmodule

bind ekt_select ekt_select_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_select_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .handoff    (handoff_reg),
    .keep_valid (keep_valid),
    .keep_metric(keep_metric),
    .keep_mask  (keep_mask),
    .delta      (delta)
);
