`include "ekt_defs.vh"

// Soft data path of egress below m = 16. Each row of an exported frame is
// taken from the soft band buffer, shifted right by s_c bytes and cut into
// 32-byte beats. The unit has no control of its own. Egress drives every
// enable from the hard packer's sequencing, so a byte moves wherever the bit
// of the same position would move.
module ekt_egress_soft #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    read_word,
    capture_enable,
    write_enable,
    write_half,
    write_word,
    row_load,
    row_half,
    row_index,
    row_move,
    shift,
    chunk,
    chunk_length,
    acc_count,
    acc_clear,
    acc_carry,
    acc_append,
    beat_from_acc,
    beat,
    acc
);

  `include "ekt_params.vh"

  localparam integer LOG2M = $clog2(MPAR);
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

  input wire row_load;
  input wire row_half;
  input wire [LOG2M-1:0] row_index;
  input wire row_move;
  input wire [`EKT_SHORT_W-1:0] shift;

  input wire [1:0] chunk;
  input wire [5:0] chunk_length;
  input wire [4:0] acc_count;
  input wire acc_clear;
  input wire acc_carry;
  input wire acc_append;
  input wire beat_from_acc;
  output wire [SOFT_W-1:0] beat;
  output wire [SOFT_W-1:0] acc;

  // Soft band buffer and the row of the current take
  wire [ROW_BITS-1:0] row_bytes;

  ekt_egress_soft_buffer #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH),
      .READS(1)
  ) u_buffer (
      .clk(clk),
      .read_word(read_word),
      .capture_enable(capture_enable),
      .write_enable(write_enable),
      .write_half(write_half),
      .write_word(write_word),
      .read_enable(row_load),
      .read_select({row_half, row_index}),
      .read_rows(row_bytes)
  );

  // Column shift
  reg [ROW_BITS-1:0] shifted_reg;

  always @(posedge clk) begin
    if (row_move) begin
      shifted_reg <= row_bytes >> {shift, 3'b000};
    end
  end

  // Chunk and accumulator
  wire [BEAT_BYTES-1:0] chunk_keep = (chunk_length == 6'd32) ? {BEAT_BYTES{1'b1}} :
      ~({BEAT_BYTES{1'b1}} << chunk_length[4:0]);
  reg [SOFT_W-1:0] chunk_mask;

  always @(*) begin : chunk_mask_bytes
    integer b;
    for (b = 0; b < BEAT_BYTES; b = b + 1) begin
      chunk_mask[b*BYTE_W+:BYTE_W] = {BYTE_W{chunk_keep[b]}};
    end
  end

  wire [SOFT_W-1:0] chunk_bytes = shifted_reg[chunk*SOFT_W+:SOFT_W] & chunk_mask;

  reg [SOFT_W-1:0] acc_reg;
  wire [2*SOFT_W-1:0] combined = {{SOFT_W{1'b0}}, acc_reg} |
      ({{SOFT_W{1'b0}}, chunk_bytes} << {acc_count, 3'b000});

  // The accumulator is reset because the bytes above acc_count must be zero
  // when a beat is formed by OR.
  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg <= {SOFT_W{1'b0}};
    end else if (acc_clear) begin
      acc_reg <= {SOFT_W{1'b0}};
    end else if (acc_carry) begin
      acc_reg <= combined[2*SOFT_W-1:SOFT_W];
    end else if (acc_append) begin
      acc_reg <= combined[SOFT_W-1:0];
    end
  end

  assign beat = beat_from_acc ? acc_reg : combined[SOFT_W-1:0];
  assign acc  = acc_reg;

endmodule
