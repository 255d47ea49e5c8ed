// We insert two candidates a cycle, patterns 2k and 2k+1, into the sorted
// list of the decision and three competitors, with the same result as taking
// 2k and then 2k+1 alone. Each candidate finds its place among the kept
// entries by metric, 2k goes ahead of 2k+1 on a tie because its pattern is
// lower, and 2k+1 is dropped when it is the same codeword as a 2k that was
// taken. The two masks are compared a cycle early, off the list's loop.
`include "ekt_defs.vh"

module ekt_select_pair (
    clk_gated,
    rst_n,
    same_valid,
    first_mask1,
    second_mask1,
    update,
    restart,
    first_ok,
    first_metric,
    first_mask,
    second_ok,
    second_metric,
    second_mask,
    keep_valid,
    keep_metric,
    keep_mask
);

  parameter integer MPAR = 16;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer N = `EKT_N;
  localparam integer NKEEP = `EKT_NCOMP + 1;
  localparam integer RANK_W = 3;

  input wire clk_gated;
  input wire rst_n;
  input wire same_valid;
  input wire [N-1:0] first_mask1;
  input wire [N-1:0] second_mask1;
  input wire update;
  input wire restart;
  input wire first_ok;
  input wire [MET_W-1:0] first_metric;
  input wire [N-1:0] first_mask;
  input wire second_ok;
  input wire [MET_W-1:0] second_metric;
  input wire [N-1:0] second_mask;
  output wire [NKEEP-1:0] keep_valid;
  output wire [NKEEP*MET_W-1:0] keep_metric;
  output wire [NKEEP*N-1:0] keep_mask;

  // Same codeword inside the pair
  reg same_reg;

  always @(posedge clk_gated) begin
    if (same_valid) begin
      same_reg <= first_mask1 == second_mask1;
    end
  end

  // Places of the two candidates. An entry stays ahead of a candidate when
  // its metric is not larger, and because the list is sorted, ahead_first and
  // ahead_second are thermometer codes.
  reg [NKEEP-1:0] keep_valid_reg;
  reg [MET_W-1:0] keep_metric_reg[0:NKEEP-1];
  reg [N-1:0] keep_mask_reg[0:NKEEP-1];
  reg [NKEEP-1:0] old_valid;
  reg [NKEEP-1:0] duplicate_first;
  reg [NKEEP-1:0] duplicate_second;
  reg [NKEEP-1:0] ahead_first;
  reg [NKEEP-1:0] ahead_second;
  reg first_ahead;
  reg take_first;
  reg take_second;
  reg [RANK_W-1:0] rank_first;
  reg [RANK_W-1:0] rank_second;

  always @(*) begin : pair_compare
    integer i;
    for (i = 0; i < NKEEP; i = i + 1) begin
      old_valid[i] = keep_valid_reg[i] & ~restart;
      duplicate_first[i] = old_valid[i] && (keep_mask_reg[i] == first_mask);
      duplicate_second[i] = old_valid[i] && (keep_mask_reg[i] == second_mask);
      ahead_first[i] = old_valid[i] && !(first_metric < keep_metric_reg[i]);
      ahead_second[i] = old_valid[i] && !(second_metric < keep_metric_reg[i]);
    end
    first_ahead = !(second_metric < first_metric);

    take_first = first_ok && (duplicate_first == {NKEEP{1'b0}}) && !ahead_first[NKEEP-1];

    // The second needs a free place behind the first when the first is
    // taken ahead of it
    take_second = second_ok && (duplicate_second == {NKEEP{1'b0}}) && !(take_first && same_reg)
        && !((take_first && first_ahead) ? ahead_second[NKEEP-2] : ahead_second[NKEEP-1]);

    rank_first = {RANK_W{1'b0}};
    rank_second = {RANK_W{1'b0}};
    for (i = 0; i < NKEEP; i = i + 1) begin
      rank_first  = rank_first + {{(RANK_W - 1) {1'b0}}, ahead_first[i]};
      rank_second = rank_second + {{(RANK_W - 1) {1'b0}}, ahead_second[i]};
    end
    if (take_second && !first_ahead) begin
      rank_first = rank_first + 1'b1;
    end
    if (take_first && first_ahead) begin
      rank_second = rank_second + 1'b1;
    end
  end

  // Merge. Entry k takes a candidate placed there, or else the old entry
  // k, k-1 or k-2, as one or two candidates are placed ahead of it.
  reg [NKEEP-1:0] place_first;
  reg [NKEEP-1:0] place_second;
  reg [NKEEP-1:0] shift_one;
  reg [NKEEP-1:0] shift_two;

  always @(*) begin : pair_place
    integer k;
    for (k = 0; k < NKEEP; k = k + 1) begin
      place_first[k] = take_first && (rank_first == k[RANK_W-1:0]);
      place_second[k] = take_second && (rank_second == k[RANK_W-1:0]);
      shift_one[k] = (take_first && (rank_first < k[RANK_W-1:0])) !=
          (take_second && (rank_second < k[RANK_W-1:0]));
      shift_two[k] = take_first && (rank_first < k[RANK_W-1:0]) && take_second &&
          (rank_second < k[RANK_W-1:0]);
    end
  end

  always @(posedge clk_gated) begin : pair_update
    integer k;
    if (!rst_n) begin
      keep_valid_reg <= {NKEEP{1'b0}};
    end else if (update) begin
      for (k = 0; k < NKEEP; k = k + 1) begin
        if (place_first[k]) begin
          keep_valid_reg[k]  <= 1'b1;
          keep_metric_reg[k] <= first_metric;
          keep_mask_reg[k]   <= first_mask;
        end else if (place_second[k]) begin
          keep_valid_reg[k]  <= 1'b1;
          keep_metric_reg[k] <= second_metric;
          keep_mask_reg[k]   <= second_mask;
        end else begin
          keep_valid_reg[k] <= old_valid[k];
        end
      end
      for (k = 1; k < NKEEP; k = k + 1) begin
        if (!place_first[k] && !place_second[k] && shift_one[k]) begin
          keep_valid_reg[k]  <= old_valid[k-1];
          keep_metric_reg[k] <= keep_metric_reg[k-1];
          keep_mask_reg[k]   <= keep_mask_reg[k-1];
        end
      end
      for (k = 2; k < NKEEP; k = k + 1) begin
        if (!place_first[k] && !place_second[k] && shift_two[k]) begin
          keep_valid_reg[k]  <= old_valid[k-2];
          keep_metric_reg[k] <= keep_metric_reg[k-2];
          keep_mask_reg[k]   <= keep_mask_reg[k-2];
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NKEEP; g = g + 1) begin : pack
      assign keep_metric[g*MET_W+:MET_W] = keep_metric_reg[g];
      assign keep_mask[g*N+:N] = keep_mask_reg[g];
    end
  endgenerate

  assign keep_valid = keep_valid_reg;

endmodule
