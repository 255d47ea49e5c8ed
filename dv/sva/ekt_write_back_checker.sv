// Frame-store word of the write-back merge against its sources
`include "ekt_defs.vh"

module ekt_write_back_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    merge_active,
    merge_pass,
    merge_tile_row,
    merge_slot,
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
  localparam integer HELD_W = SAMPLE_W + 1;
  localparam integer HOLD_W = SAMPLES * HELD_W;

  input wire clk;
  input wire rst_n;
  input wire merge_active;
  input wire [`EKT_PASS_W-1:0] merge_pass;
  input wire [LANE_W-1:0] merge_tile_row;
  input wire [LANE_W-1:0] merge_slot;
  input wire [MPAR-1:0] merge_skip;
  input wire [MPAR*LANE_W-1:0] merge_dst;
  input wire [HOLD_W-1:0] merge_hold;
  input wire [SAMPLES*V_W-1:0] lane_out_v;
  input wire [SAMPLES-1:0] lane_out_d;
  input wire [SAMPLES*V_W-1:0] skip_v;
  input wire [SAMPLES-1:0] skip_d;
  input wire write_valid;
  input wire [WORD_W-1:0] write_data;

  // Line i takes V and D from the skip path or from lane dst[i]. A row or
  // column word keeps R of the held sample i*m + k and lands at sample
  // i*m + k or k*m + i. A Z word is the held word with sample (r, i) replaced
  // by line i's V and D at the read's slot.
  logic [WORD_W-1:0] expected;

  always_comb begin
    for (int s = 0; s < SAMPLES; s++) begin
      expected[s*SAMPLE_W+:SAMPLE_W] = merge_hold[s*HELD_W+:SAMPLE_W];
    end
    for (int line = 0; line < MPAR; line++) begin
      int source;
      source = int'(merge_dst[line*LANE_W+:LANE_W]);
      for (int k = 0; k < MPAR; k++) begin
        logic [V_W-1:0] v;
        logic d;
        logic [R_W-1:0] r;
        int position;
        v = merge_skip[line] ? skip_v[(line*MPAR+k)*V_W+:V_W] : lane_out_v[(source*MPAR+k)*V_W+:V_W];
        d = merge_skip[line] ? skip_d[line*MPAR+k] : lane_out_d[source*MPAR+k];
        if (merge_pass == `EKT_PASS_Z) begin
          if (k == int'(merge_slot)) begin
            position = int'(merge_tile_row) * MPAR + line;
            r = merge_hold[position*HELD_W+SMP_R_LSB+:R_W];
            expected[position*SAMPLE_W+:SAMPLE_W] = {d, v, r};
          end
        end else begin
          r = merge_hold[(line*MPAR+k)*HELD_W+SMP_R_LSB+:R_W];
          position = (merge_pass == `EKT_PASS_COL) ? k * MPAR + line : line * MPAR + k;
          expected[position*SAMPLE_W+:SAMPLE_W] = {d, v, r};
        end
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

  c_merge_z :
  cover property (@(posedge clk) disable iff (!rst_n) merge_active && (merge_pass == `EKT_PASS_Z)
      && (merge_skip != '0) && (merge_skip != '1));

endmodule

bind ekt_write_back ekt_write_back_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_write_back_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .merge_active  (merge_active),
    .merge_pass    (merge_pass_reg),
    .merge_tile_row(merge_tile_row),
    .merge_slot    (merge_slot),
    .merge_skip    (merge_skip_reg),
    .merge_dst     (merge_dst_reg),
    .merge_hold    (merge_hold),
    .lane_out_v    (lane_out_v),
    .lane_out_d    (lane_out_d),
    .skip_v        (skip_v),
    .skip_d        (skip_d),
    .write_valid   (write_valid_reg),
    .write_data    (write_data_reg)
);
