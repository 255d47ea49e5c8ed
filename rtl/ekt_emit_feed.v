// Emit input of the lanes of one engine
`include "ekt_defs.vh"

// EMIT_HIT cycles after a band's start we pop its span + 1 words from the
// band-delay FIFO, which holds them exactly as read, and form R' again with
// ekt_rprime_word, as the R' stage does. Used lane j gets the R', old D and
// valid mask of line src[j], the line it received (in a Z band sample
// (r, src[j]) at slot z mod m). Every word and the sign of its R' are held
// for LANE_EMIT_LAT cycles more, until write-back.
module ekt_emit_feed (
    clk,
    rst_n,
    now,
    ring_wr_ptr,
    emit_ptr,
    entry_time,
    entry_span,
    entry_z,
    entry_tile_row,
    entry_short,
    entry_used,
    entry_src,
    push,
    push_data,
    lane_emit_valid,
    lane_emit_mask,
    lane_emit_rp,
    lane_emit_dold,
    merge_hold
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;
  parameter integer RING_W = 3;
  parameter integer TIME_W = 7;
  parameter integer EMIT_HIT = 1;
  parameter integer DEPTH = 64;

  `include "ekt_params.vh"

  localparam integer RD_LAT = `EKT_RAM_RD_LAT;
  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer SAMPLES = MPAR * MPAR;
  localparam integer RP_WORD_W = SAMPLES * RP_W;
  localparam integer HOLD_W = SAMPLES * (SAMPLE_W + 1);
  localparam integer ROW_W = MPAR * SAMPLE_W;
  localparam integer LANE_W = $clog2(MPAR);
  localparam integer STEER_W = 1 + LANE_W + SHORT_W + MPAR + MPAR * LANE_W;

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] now;
  input wire [RING_W-1:0] ring_wr_ptr;
  output wire [RING_W-1:0] emit_ptr;
  input wire [TIME_W-1:0] entry_time;
  input wire [READ_W-1:0] entry_span;
  input wire entry_z;
  input wire [LANE_W-1:0] entry_tile_row;
  input wire [SHORT_W-1:0] entry_short;
  input wire [MPAR-1:0] entry_used;
  input wire [MPAR*LANE_W-1:0] entry_src;
  input wire push;
  input wire [WORD_W-1:0] push_data;
  output wire [MPAR-1:0] lane_emit_valid;
  output wire [MPAR-1:0] lane_emit_mask;
  output wire [RP_WORD_W-1:0] lane_emit_rp;
  output wire [SAMPLES-1:0] lane_emit_dold;
  output wire [HOLD_W-1:0] merge_hold;

  // Band walk
  wire                   emit_active;
  wire                   in_valid;
  wire                   in_first;
  wire [    STEER_W-1:0] in_steer;
  wire                   in_z;
  wire [     LANE_W-1:0] in_tile_row;
  wire [    SHORT_W-1:0] in_short;
  wire [       MPAR-1:0] in_used;
  wire [MPAR*LANE_W-1:0] in_src;
  // The band-delay FIFO and the lanes need only the delayed strobes
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   emit_hit;
  wire [     READ_W-1:0] emit_word;
  wire                   emit_first;
  wire                   emit_last;
  wire                   in_last;
  /* verilator lint_on UNUSEDSIGNAL */

  ekt_stage_follower #(
      .RING_W   (RING_W),
      .TIME_W   (TIME_W),
      .READ_W   (READ_W),
      .HIT      (EMIT_HIT),
      .PIPE     (RD_LAT),
      .PAYLOAD_W(STEER_W)
  ) u_follower (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .ring_wr_ptr  (ring_wr_ptr),
      .entry_time   (entry_time),
      .entry_span   (entry_span),
      .entry_payload({entry_z, entry_tile_row, entry_short, entry_used, entry_src}),
      .hit          (emit_hit),
      .ptr          (emit_ptr),
      .active       (emit_active),
      .word         (emit_word),
      .first        (emit_first),
      .last         (emit_last),
      .pipe_valid   (in_valid),
      .pipe_first   (in_first),
      .pipe_last    (in_last),
      .pipe_payload (in_steer)
  );

  assign {in_z, in_tile_row, in_short, in_used, in_src} = in_steer;

  // Band-delay FIFO
  wire [WORD_W-1:0] band_fifo_data;

  ekt_band_delay #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_band_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (emit_active),
      .pop_data (band_fifo_data)
  );

  // Read count within the band
  reg  [READ_W-1:0] read_count_reg;
  wire [READ_W-1:0] in_read_count;

  assign in_read_count = in_first ? {READ_W{1'b0}} : read_count_reg;

  always @(posedge clk) begin
    if (in_valid) begin
      read_count_reg <= in_read_count + 1'b1;
    end
  end

  // R' in lane order, and the held word with the sign y of every sample
  wire [    ROW_W-1:0] z_row;
  wire [RP_WORD_W-1:0] line_rp;
  wire [  SAMPLES-1:0] line_dold;
  wire [     MPAR-1:0] line_mask;
  wire [  SAMPLES-1:0] held_sign;
  wire [   HOLD_W-1:0] hold_word;

  assign z_row = band_fifo_data[in_tile_row*ROW_W+:ROW_W];

  ekt_rprime_word #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_rprime_word (
      .word      (band_fifo_data),
      .count     (in_read_count),
      .shortening(in_short),
      .z         (in_z),
      .z_row     (z_row),
      .rp        (line_rp),
      .mask      (line_mask),
      .word_sign (held_sign),
      .line_d    (line_dold)
  );

  genvar s;
  generate
    for (s = 0; s < SAMPLES; s = s + 1) begin : g_hold
      assign hold_word[s*(SAMPLE_W+1)+:SAMPLE_W+1] = {
        held_sign[s], band_fifo_data[s*SAMPLE_W+:SAMPLE_W]
      };
    end
  endgenerate

  // Emit inputs, and the same word held for write-back
  reg [         MPAR-1:0] valid_reg;
  reg [         MPAR-1:0] mask_reg;
  reg [    RP_WORD_W-1:0] rp_reg;
  reg [      SAMPLES-1:0] dold_reg;
  reg [       HOLD_W-1:0] hold_reg;
  reg [LANE_EMIT_LAT-1:0] hold_valid_pipe;
  reg [       HOLD_W-1:0] hold_ring       [0:LANE_EMIT_LAT-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg       <= {MPAR{1'b0}};
      hold_valid_pipe <= {LANE_EMIT_LAT{1'b0}};
    end else begin
      valid_reg       <= in_valid ? in_used : {MPAR{1'b0}};
      hold_valid_pipe <= {hold_valid_pipe[LANE_EMIT_LAT-2:0], in_valid};
    end
  end

  // Lane j takes line src[j] through an MPAR-to-1 mux
  //
  // The mux selects from R' and D regrouped by slot. Indexing the whole word
  // made Yosys build a shifter as wide as the word for every sample, which
  // ran out of memory at MPAR = 16.
  wire [RP_WORD_W-1:0] slot_rp;
  wire [  SAMPLES-1:0] slot_dold;
  wire [RP_WORD_W-1:0] rp_next;
  wire [  SAMPLES-1:0] dold_next;

  genvar source;
  genvar lane;
  genvar slot;
  generate
    for (source = 0; source < MPAR; source = source + 1) begin : g_regroup
      for (slot = 0; slot < MPAR; slot = slot + 1) begin : g_slot
        assign slot_rp[(slot*MPAR+source)*RP_W+:RP_W] = line_rp[(source*MPAR+slot)*RP_W+:RP_W];
        assign slot_dold[slot*MPAR+source] = line_dold[source*MPAR+slot];
      end
    end

    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_lane_mux
      wire [LANE_W-1:0] line;
      assign line = in_src[lane*LANE_W+:LANE_W];

      for (slot = 0; slot < MPAR; slot = slot + 1) begin : g_slot
        wire [MPAR*RP_W-1:0] slot_lines_rp;
        wire [     MPAR-1:0] slot_lines_dold;
        assign slot_lines_rp = slot_rp[slot*MPAR*RP_W+:MPAR*RP_W];
        assign slot_lines_dold = slot_dold[slot*MPAR+:MPAR];
        assign rp_next[(lane*MPAR+slot)*RP_W+:RP_W] = slot_lines_rp[line*RP_W+:RP_W];
        assign dold_next[lane*MPAR+slot] = slot_lines_dold[line];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (in_valid) begin
      mask_reg <= line_mask;
      rp_reg   <= rp_next;
      dold_reg <= dold_next;
      hold_reg <= hold_word;
    end
  end

  // Held-word ring. Each word is written once, one entry on from the word
  // before, and merge_hold shows it LANE_EMIT_LAT cycles after hold_reg did.
  reg [LANE_EMIT_LAT-1:0] hold_write_reg;
  reg [LANE_EMIT_LAT-1:0] hold_read_reg;
  reg [       HOLD_W-1:0] hold_read;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_write_reg <= {{(LANE_EMIT_LAT - 1) {1'b0}}, 1'b1};
      hold_read_reg  <= {1'b1, {(LANE_EMIT_LAT - 1) {1'b0}}};
    end else begin
      if (hold_valid_pipe[0]) begin
        hold_write_reg <= {hold_write_reg[LANE_EMIT_LAT-2:0], hold_write_reg[LANE_EMIT_LAT-1]};
      end
      if (hold_valid_pipe[LANE_EMIT_LAT-1]) begin
        hold_read_reg <= {hold_read_reg[LANE_EMIT_LAT-2:0], hold_read_reg[LANE_EMIT_LAT-1]};
      end
    end
  end

  // Word n + LANE_EMIT_LAT can overwrite the entry of word n in the last cycle
  // that word n is read, when the words come back to back. The write lands at
  // the clock edge after that read, so the ring needs no more entries.
  always @(posedge clk) begin : hold_write
    integer entry;
    for (entry = 0; entry < LANE_EMIT_LAT; entry = entry + 1) begin
      if (hold_valid_pipe[0] && hold_write_reg[entry]) begin
        hold_ring[entry] <= hold_reg;
      end
    end
  end

  // One-hot read as a shallow AND-OR
  always @(*) begin : hold_read_mux
    integer entry;
    hold_read = {HOLD_W{1'b0}};
    for (entry = 0; entry < LANE_EMIT_LAT; entry = entry + 1) begin
      hold_read = hold_read | ({HOLD_W{hold_read_reg[entry]}} & hold_ring[entry]);
    end
  end

  assign lane_emit_valid = valid_reg;
  assign lane_emit_mask  = mask_reg;
  assign lane_emit_rp    = rp_reg;
  assign lane_emit_dold  = dold_reg;
  assign merge_hold      = hold_read;

endmodule
