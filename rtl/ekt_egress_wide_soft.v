`include "ekt_defs.vh"

// Soft data path of egress at m = 16. Every sample of a word read becomes
// the byte {D, SIGN, MAG} of sat(R + V), a band of bytes is kept in a
// double-buffered register array, and the extractor's records move the
// bytes of the two row segments of each take into a 64-byte beat in step
// with the hard bits.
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

  // Soft band buffer, two halves of 16 rows by 128 bytes, one register a row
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

  // Both rows of a take
  reg [ROW_BITS-1:0] row_a_reg;
  reg [ROW_BITS-1:0] row_b_reg;

  always @(posedge clk) begin
    if (select_valid) begin
      row_a_reg <= rows[select_a*ROW_BITS+:ROW_BITS];
      row_b_reg <= rows[select_b*ROW_BITS+:ROW_BITS];
    end
  end

  // Each segment shifted down by whole bytes and cut to its count. Only the
  // low beat of each shifted row is kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROW_BITS-1:0] row_a_shifted = row_a_reg >> {shift_a, 3'b000};
  wire [ROW_BITS-1:0] row_b_shifted = row_b_reg >> {shift_b, 3'b000};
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
