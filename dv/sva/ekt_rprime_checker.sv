// R' of every sample against the saturated exact sum R + V
`include "ekt_defs.vh"

module ekt_rprime_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    fetch_valid,
    fetch_z,
    fetch_word,
    fetch_short,
    fetch_data,
    fetch_row,
    check_valid,
    check_mask,
    check_data,
    check_rp
);

  `include "ekt_params.vh"

  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer LANE_W = $clog2(MPAR);
  localparam integer RP_WORD_W = MPAR * MPAR * RP_W;

  input wire clk;
  input wire rst_n;
  input wire fetch_valid;
  input wire fetch_z;
  input wire [READ_W-1:0] fetch_word;
  input wire [SHORT_W-1:0] fetch_short;
  input wire [WORD_W-1:0] fetch_data;
  input wire [MPAR*SAMPLE_W-1:0] fetch_row;
  input wire check_valid;
  input wire [MPAR-1:0] check_mask;
  input wire [WORD_W-1:0] check_data;
  input wire [RP_WORD_W-1:0] check_rp;

  // The word leaves as read. Lane i slot k takes sample i*m + k, or in a Z
  // band sample (r, i), and only the mask's slots are compared there.
  logic [RP_WORD_W-1:0] expected_reg;
  logic [WORD_W-1:0] data_reg;
  logic [MPAR-1:0] mask_reg;
  logic saturated_reg;

  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      logic [RP_WORD_W-1:0] expected;
      logic saturated;
      saturated = 1'b0;
      for (int lane = 0; lane < MPAR; lane++) begin
        for (int k = 0; k < MPAR; k++) begin
          logic [SAMPLE_W-1:0] sample;
          logic signed [R_W-1:0] r;
          logic signed [V_W-1:0] v;
          int sum;
          int rp;
          sample = fetch_z ? fetch_row[lane*SAMPLE_W+:SAMPLE_W]
              : fetch_data[(lane*MPAR+k)*SAMPLE_W+:SAMPLE_W];
          r = sample[SMP_R_LSB+:R_W];
          v = sample[SMP_V_LSB+:V_W];
          sum = int'(r) + int'(v);
          if (int'(fetch_word) * MPAR + k < int'(fetch_short)) begin
            rp = VMAX;
          end else if (sum > VMAX || sum < -VMAX) begin
            rp = (sum > 0) ? VMAX : -VMAX;
            saturated = 1'b1;
          end else begin
            rp = sum;
          end
          expected[(lane*MPAR+k)*RP_W+:RP_W] = RP_W'(rp);
        end
      end
      expected_reg <= expected;
      data_reg <= fetch_data;
      mask_reg <= fetch_z ? MPAR'(1) << fetch_word[LANE_W-1:0] : '1;
      saturated_reg <= saturated;
    end
  end

  logic rp_match;

  always_comb begin
    rp_match = 1'b1;
    for (int lane = 0; lane < MPAR; lane++) begin
      for (int k = 0; k < MPAR; k++) begin
        if (mask_reg[k] && check_rp[(lane*MPAR+k)*RP_W+:RP_W] != expected_reg[(lane*MPAR+k)*RP_W+:RP_W])
          rp_match = 1'b0;
      end
    end
  end

  a_rprime_saturated :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> rp_match)
  else $error("rprime: R' %h, expected %h", check_rp, expected_reg);

  a_rprime_word_as_read :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> check_data == data_reg)
  else $error("rprime: word %h, read %h", check_data, data_reg);

  a_rprime_mask :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> check_mask == mask_reg)
  else $error("rprime: mask %b, expected %b", check_mask, mask_reg);

  c_rprime_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) check_valid && saturated_reg);

  c_rprime_z :
  cover property (@(posedge clk) disable iff (!rst_n) check_valid && (check_mask != '1));

endmodule

bind ekt_rprime_stage ekt_rprime_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_rprime_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .fetch_valid(fetch_valid_reg),
    .fetch_z    (fetch_z_reg),
    .fetch_word (fetch_word_reg),
    .fetch_short(fetch_short_reg),
    .fetch_data (fetch_data_reg),
    .fetch_row  (fetch_row_reg),
    .check_valid(check_valid_reg),
    .check_mask (check_mask_reg),
    .check_data (check_data_reg),
    .check_rp   (check_rp_reg)
);
