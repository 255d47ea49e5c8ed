`include "ekt_defs.vh"

// Soft data path of egress at m = 16. The extractor's records take two rows
// of the soft band buffer at a time and move the bytes of both row segments
// of each take into a 64-byte beat, in step with the hard bits.
module ekt_egress_wide_soft #(
    parameter integer MPAR = 16,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    read_word,
    capture_enable,
    write_enable,
    write_half,
    write_word,
    select_valid,
    select_a,
    select_b,
    segment_valid,
    shift_a,
    shift_b,
    count_a,
    count_b,
    merge_valid,
    fill,
    fill_a,
    merge_push,
    beat,
    acc
);

  `include "ekt_params.vh"

  localparam integer LOG2M = $clog2(MPAR);
  localparam integer SELECT_W = LOG2M + 1;
  localparam integer POS_W = 7;
  localparam integer BYTE_W = `EKT_SOFT_BYTE_W;
  localparam integer BEAT_BYTES = SOFT_POS;
  localparam integer ROW_BITS = `EKT_N * BYTE_W;

  input wire clk;
  input wire rst_n;

  input wire [WORD_W-1:0] read_word;
  input wire capture_enable;

  input wire write_enable;
  input wire write_half;
  input wire [TILE_W-1:0] write_word;

  input wire select_valid;
  input wire [SELECT_W-1:0] select_a;
  input wire [SELECT_W-1:0] select_b;
  input wire segment_valid;
  input wire [POS_W-1:0] shift_a;
  input wire [POS_W-1:0] shift_b;
  input wire [POS_W-1:0] count_a;
  input wire [POS_W-1:0] count_b;
  input wire merge_valid;
  input wire [POS_W-1:0] fill;
  input wire [POS_W-1:0] fill_a;
  input wire merge_push;
  output wire [SOFT_W-1:0] beat;
  output wire [SOFT_W-1:0] acc;

  // Soft band buffer and both rows of a take
  wire [ROW_BITS-1:0] row_a_bytes;
  wire [ROW_BITS-1:0] row_b_bytes;

  ekt_egress_soft_buffer #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH),
      .READS(2)
  ) u_buffer (
      .clk(clk),
      .read_word(read_word),
      .capture_enable(capture_enable),
      .write_enable(write_enable),
      .write_half(write_half),
      .write_word(write_word),
      .read_enable(select_valid),
      .read_select({select_b, select_a}),
      .read_rows({row_b_bytes, row_a_bytes})
  );

  // Each segment shifted down by whole bytes and cut to its count. Only the
  // low beat of each shifted row is kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROW_BITS-1:0] row_a_shifted = row_a_bytes >> {shift_a, 3'b000};
  wire [ROW_BITS-1:0] row_b_shifted = row_b_bytes >> {shift_b, 3'b000};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BEAT_BYTES-1:0] keep_a = ~({BEAT_BYTES{1'b1}} << count_a);
  wire [BEAT_BYTES-1:0] keep_b = ~({BEAT_BYTES{1'b1}} << count_b);
  reg [SOFT_W-1:0] mask_a;
  reg [SOFT_W-1:0] mask_b;

  always @(*) begin : byte_masks
    integer b;
    for (b = 0; b < BEAT_BYTES; b = b + 1) begin
      mask_a[b*BYTE_W+:BYTE_W] = {BYTE_W{keep_a[b]}};
      mask_b[b*BYTE_W+:BYTE_W] = {BYTE_W{keep_b[b]}};
    end
  end

  reg [SOFT_W-1:0] segment_a_reg;
  reg [SOFT_W-1:0] segment_b_reg;

  always @(posedge clk) begin
    if (segment_valid) begin
      segment_a_reg <= row_a_shifted[SOFT_W-1:0] & mask_a;
      segment_b_reg <= row_b_shifted[SOFT_W-1:0] & mask_b;
    end
  end

  // Beat and the accumulator of a beat not yet full
  reg [SOFT_W-1:0] acc_reg;
  wire [SOFT_W-1:0] merged = acc_reg | (segment_a_reg << {fill, 3'b000}) |
      (segment_b_reg << {fill_a, 3'b000});

  // The accumulator is reset because the bytes above the fill must be zero
  // when a beat is formed by OR.
  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg <= {SOFT_W{1'b0}};
    end else if (merge_valid) begin
      acc_reg <= merge_push ? {SOFT_W{1'b0}} : merged;
    end
  end

  assign beat = merged;
  assign acc  = acc_reg;

endmodule
