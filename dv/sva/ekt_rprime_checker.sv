// R' of every sample against the saturated exact sum R + V
`include "ekt_defs.vh"

module ekt_rprime_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    fetch_valid,
    fetch_word,
    fetch_short,
    fetch_data,
    check_valid,
    check_data
);

  `include "ekt_params.vh"

  localparam integer SHORT_W = `EKT_SHORT_W;

  input wire clk;
  input wire rst_n;
  input wire fetch_valid;
  input wire [TILE_W-1:0] fetch_word;
  input wire [SHORT_W-1:0] fetch_short;
  input wire [WORD_W-1:0] fetch_data;
  input wire check_valid;
  input wire [WORD_W-1:0] check_data;

  logic [WORD_W-1:0] expected_reg;
  logic saturated_reg;

  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      logic [WORD_W-1:0] expected;
      logic saturated;
      saturated = 1'b0;
      for (int lane = 0; lane < MPAR; lane++) begin
        for (int k = 0; k < MPAR; k++) begin
          logic [SAMPLE_W-1:0] sample;
          logic signed [R_W-1:0] r;
          logic signed [V_W-1:0] v;
          int sum;
          int rp;
          sample = fetch_data[(lane*MPAR+k)*SAMPLE_W+:SAMPLE_W];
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
          expected[(lane*MPAR+k)*SAMPLE_W+:SAMPLE_W] = {
            sample[SMP_D_BIT], RP_W'(rp), sample[SMP_R_LSB+:R_W]
          };
        end
      end
      expected_reg  <= expected;
      saturated_reg <= saturated;
    end
  end

  a_rprime_saturated :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> check_data == expected_reg)
  else $error("rprime: word %h, expected %h", check_data, expected_reg);

  c_rprime_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) check_valid && saturated_reg);

endmodule

bind ekt_rprime_stage ekt_rprime_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_rprime_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .fetch_valid(fetch_valid_reg),
    .fetch_word (fetch_word_reg),
    .fetch_short(fetch_short_reg),
    .fetch_data (fetch_data_reg),
    .check_valid(check_valid_reg),
    .check_data (check_data_reg)
);
