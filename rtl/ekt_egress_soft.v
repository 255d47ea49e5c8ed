`include "ekt_defs.vh"

// Soft data path of egress for exported frames. Every sample of a word read
// becomes the byte {D, SIGN, MAG} of sat(R + V), the bytes of a band are kept
// in a double-buffered register array, and rows are cut into 32-byte beats.
// There is no control of its own here: egress drives every enable from the
// hard packer's sequencing, so a byte moves wherever the bit of the same
// position would move.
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
  localparam integer TILE_BITS = MPAR * MPAR * BYTE_W;
  localparam integer SLICE_BITS = MPAR * BYTE_W;
  localparam integer ROW_BITS = `EKT_N * BYTE_W;
  localparam integer RAW_W = Q + 2;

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

  localparam integer VMAX_VALUE = VMAX;
  localparam [Q-1:0] MAG_LIMIT = VMAX_VALUE[Q-1:0];

  // Byte forming: MAG = min(|R + V|, VMAX), the same as |sat(R + V)|
  reg [TILE_BITS-1:0] tile_bytes;
  reg [RAW_W-1:0] sum;
  reg [RAW_W-2:0] magnitude;
  reg [BYTE_W-1:0] soft_byte;

  always @(*) begin : byte_form
    integer n;
    for (n = 0; n < MPAR * MPAR; n = n + 1) begin
      sum = {{2{read_word[n*SAMPLE_W+SMP_R_LSB+R_W-1]}}, read_word[n*SAMPLE_W+SMP_R_LSB+:R_W]} +
          {read_word[n*SAMPLE_W+SMP_V_LSB+V_W-1], read_word[n*SAMPLE_W+SMP_V_LSB+:V_W]};
      magnitude = sum[RAW_W-1] ? ~sum[RAW_W-2:0] + 1'b1 : sum[RAW_W-2:0];
      soft_byte = {BYTE_W{1'b0}};
      soft_byte[`EKT_SB_MAG_LSB+:Q] = magnitude[Q] ? MAG_LIMIT : magnitude[Q-1:0];
      soft_byte[`EKT_SB_SIGN_BIT] = sum[RAW_W-1];
      soft_byte[`EKT_SB_D_BIT] = read_word[n*SAMPLE_W+SMP_D_BIT];
      tile_bytes[n*BYTE_W+:BYTE_W] = soft_byte;
    end
  end

  reg [TILE_BITS-1:0] capture_reg;

  always @(posedge clk) begin
    if (capture_enable) begin
      capture_reg <= tile_bytes;
    end
  end

  // Soft band buffer, two halves of m rows by 128 bytes
  //
  // Rows are separate registers, as in the hard buffer, because a 16,384-bit
  // array would be mapped to a RAM that cannot give a whole row a cycle.
  wire [2*MPAR*ROW_BITS-1:0] rows;

  genvar row;
  generate
    for (row = 0; row < 2 * MPAR; row = row + 1) begin : g_row
      localparam integer HALF = row / MPAR;
      localparam integer LANE = row % MPAR;
      reg [ROW_BITS-1:0] data_reg;
      wire row_hit = write_enable && (write_half == HALF[0]);

      always @(posedge clk) begin
        if (row_hit) begin
          data_reg[write_word*SLICE_BITS+:SLICE_BITS] <= capture_reg[LANE*SLICE_BITS+:SLICE_BITS];
        end
      end

      assign rows[row*ROW_BITS+:ROW_BITS] = data_reg;
    end
  endgenerate

  // Row select and column shift
  reg [ROW_BITS-1:0] row_reg;
  reg [ROW_BITS-1:0] shifted_reg;

  always @(posedge clk) begin
    if (row_load) begin
      row_reg <= rows[{row_half, row_index}*ROW_BITS+:ROW_BITS];
    end
    if (row_move) begin
      shifted_reg <= row_reg >> {shift, 3'b000};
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
