// Frame-store word of the write-back merge against its sources
`include "ekt_defs.vh"

module ekt_write_back_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    merge_active,
    merge_row,
    merge_skip,
    merge_dst,
    merge_hold,
    lane_out_v,
    lane_out_d,
    skip_v,
    skip_d,
    write_valid,
    write_data
);

  `include "ekt_params.vh"

  localparam integer SAMPLES = MPAR * MPAR;
  localparam integer LANE_W = $clog2(MPAR);
  localparam integer HOLD_W = SAMPLES * (R_W + 2);

  input wire clk;
  input wire rst_n;
  input wire merge_active;
  input wire merge_row;
  input wire [MPAR-1:0] merge_skip;
  input wire [MPAR*LANE_W-1:0] merge_dst;
  input wire [HOLD_W-1:0] merge_hold;
  input wire [SAMPLES*V_W-1:0] lane_out_v;
  input wire [SAMPLES-1:0] lane_out_d;
  input wire [SAMPLES*V_W-1:0] skip_v;
  input wire [SAMPLES-1:0] skip_d;
  input wire write_valid;
  input wire [WORD_W-1:0] write_data;

  // Word i of the band takes V and D from the skip path or from lane dst[i],
  // keeps its R, and lands at sample i*m + k of a row word or k*m + i of a
  // column word.
  logic [WORD_W-1:0] expected;

  always_comb begin
    expected = '0;
    for (int word = 0; word < MPAR; word++) begin
      int source;
      source = int'(merge_dst[word*LANE_W+:LANE_W]);
      for (int k = 0; k < MPAR; k++) begin
        logic [V_W-1:0] v;
        logic d;
        logic [R_W-1:0] r;
        int position;
        v = merge_skip[word] ? skip_v[(word*MPAR+k)*V_W+:V_W] : lane_out_v[(source*MPAR+k)*V_W+:V_W];
        d = merge_skip[word] ? skip_d[word*MPAR+k] : lane_out_d[source*MPAR+k];
        r = merge_hold[(word*MPAR+k)*(R_W+2)+:R_W];
        position = merge_row ? word * MPAR + k : k * MPAR + word;
        expected[position*SAMPLE_W+:SAMPLE_W] = {d, v, r};
      end
    end
  end

  logic [WORD_W-1:0] expected_reg;

  always_ff @(posedge clk) begin
    if (merge_active) expected_reg <= expected;
  end

  a_merge_word :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> write_data == expected_reg)
  else $error("write-back: word %h, sources give %h", write_data, expected_reg);

endmodule

bind ekt_write_back ekt_write_back_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_write_back_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .merge_active(merge_active),
    .merge_row   (merge_row_reg),
    .merge_skip  (merge_skip_reg),
    .merge_dst   (merge_dst_reg),
    .merge_hold  (merge_hold),
    .lane_out_v  (lane_out_v),
    .lane_out_d  (lane_out_d),
    .skip_v      (skip_v),
    .skip_d      (skip_d),
    .write_valid (write_valid_reg),
    .write_data  (write_data_reg)
);
