`include "ekt_defs.vh"

// Soft band buffer of egress, shared by both extractors. Every sample of a
// word read becomes the byte {D, SIGN, MAG} of sat(R + V), a captured tile
// of bytes is written into one half of a double-buffered array of 2 x m rows
// by 128 bytes, and READS rows are selected into registers a cycle.
module ekt_egress_soft_buffer #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5,
    parameter integer READS = 1
) (
    clk,
    read_word,
    capture_enable,
    write_enable,
    write_half,
    write_word,
    read_enable,
    read_select,
    read_rows
);

  `include "ekt_params.vh"

  localparam integer SELECT_W = $clog2(MPAR) + 1;
  localparam integer BYTE_W = `EKT_SOFT_BYTE_W;
  localparam integer TILE_BITS = MPAR * MPAR * BYTE_W;
  localparam integer SLICE_BITS = MPAR * BYTE_W;
  localparam integer ROW_BITS = `EKT_N * BYTE_W;
  localparam integer RAW_W = Q + 2;

  input wire clk;

  input wire [WORD_W-1:0] read_word;
  input wire capture_enable;

  input wire write_enable;
  input wire write_half;
  input wire [TILE_W-1:0] write_word;

  input wire read_enable;
  input wire [READS*SELECT_W-1:0] read_select;
  output wire [READS*ROW_BITS-1:0] read_rows;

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

  // Buffer rows
  //
  // Each row is a register of its own, as in the hard buffer, because one
  // array of the whole buffer would be mapped to a RAM, which cannot give a
  // whole row a cycle.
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

  // Row select, {half, row} for each read
  genvar port;
  generate
    for (port = 0; port < READS; port = port + 1) begin : g_read
      wire [SELECT_W-1:0] select = read_select[port*SELECT_W+:SELECT_W];
      reg  [ROW_BITS-1:0] row_reg;

      always @(posedge clk) begin
        if (read_enable) begin
          row_reg <= rows[select*ROW_BITS+:ROW_BITS];
        end
      end

      assign read_rows[port*ROW_BITS+:ROW_BITS] = row_reg;
    end
  endgenerate

endmodule
