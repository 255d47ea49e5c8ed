// Emit input of the lanes of one engine
`include "ekt_defs.vh"

// EMIT_HIT cycles after a band's start we pop its words from the band-delay
// FIFO and give used lane j the R' and old D of word src[j], the word it
// received. The R, y and old D of every word are held in word order for
// LANE_EMIT_LAT cycles more, until write-back.
module ekt_emit_feed (
    clk,
    rst_n,
    now,
    ring_wr_ptr,
    emit_ptr,
    entry_time,
    entry_used,
    entry_src,
    push,
    push_data,
    lane_emit_valid,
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
  localparam integer SAMPLES = MPAR * MPAR;
  localparam integer RP_WORD_W = SAMPLES * RP_W;
  localparam integer HOLD_W = SAMPLES * (R_W + 2);
  localparam integer LANE_W = $clog2(MPAR);
  localparam integer STEER_W = MPAR + MPAR * LANE_W;

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] now;
  input wire [RING_W-1:0] ring_wr_ptr;
  output wire [RING_W-1:0] emit_ptr;
  input wire [TIME_W-1:0] entry_time;
  input wire [MPAR-1:0] entry_used;
  input wire [MPAR*LANE_W-1:0] entry_src;
  input wire push;
  input wire [WORD_W-1:0] push_data;
  output wire [MPAR-1:0] lane_emit_valid;
  output wire [RP_WORD_W-1:0] lane_emit_rp;
  output wire [SAMPLES-1:0] lane_emit_dold;
  output wire [HOLD_W-1:0] merge_hold;

  // Band walk
  wire                   emit_active;
  wire                   in_valid;
  wire [    STEER_W-1:0] in_steer;
  wire [       MPAR-1:0] in_used;
  wire [MPAR*LANE_W-1:0] in_src;
  // The band-delay FIFO and the lanes need only the delayed valid
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   emit_hit;
  wire [     TILE_W-1:0] emit_word;
  wire                   emit_first;
  wire                   emit_last;
  wire                   in_first;
  wire                   in_last;
  /* verilator lint_on UNUSEDSIGNAL */

  ekt_stage_follower #(
      .RING_W   (RING_W),
      .TIME_W   (TIME_W),
      .TILE_W   (TILE_W),
      .HIT      (EMIT_HIT),
      .PIPE     (RD_LAT),
      .PAYLOAD_W(STEER_W)
  ) u_follower (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .ring_wr_ptr  (ring_wr_ptr),
      .entry_time   (entry_time),
      .entry_payload({entry_used, entry_src}),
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

  assign {in_used, in_src} = in_steer;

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

  // Emit inputs, then the same word's R, y and old D held for write-back
  wire [       HOLD_W-1:0] hold_word;
  reg  [         MPAR-1:0] valid_reg;
  reg  [    RP_WORD_W-1:0] rp_reg;
  reg  [      SAMPLES-1:0] dold_reg;
  reg  [       HOLD_W-1:0] hold_reg;
  reg  [LANE_EMIT_LAT-1:0] hold_valid_pipe;
  reg  [       HOLD_W-1:0] hold_ring       [0:LANE_EMIT_LAT-1];

  genvar k;
  generate
    for (k = 0; k < SAMPLES; k = k + 1) begin : g_hold
      wire [SAMPLE_W-1:0] entry;
      assign entry = band_fifo_data[k*SAMPLE_W+:SAMPLE_W];
      assign hold_word[k*(R_W+2)+:R_W+2] = {
        entry[SMP_D_BIT], entry[SMP_V_LSB+RP_W-1], entry[SMP_R_LSB+:R_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg       <= {MPAR{1'b0}};
      hold_valid_pipe <= {LANE_EMIT_LAT{1'b0}};
    end else begin
      valid_reg       <= in_valid ? in_used : {MPAR{1'b0}};
      hold_valid_pipe <= {hold_valid_pipe[LANE_EMIT_LAT-2:0], in_valid};
    end
  end

  // Lane j takes word src[j] through an MPAR-to-1 mux
  always @(posedge clk) begin : emit_capture
    integer lane;
    integer sample;
    reg [LANE_W-1:0] word;
    if (in_valid) begin
      for (lane = 0; lane < MPAR; lane = lane + 1) begin
        word = in_src[lane*LANE_W+:LANE_W];
        for (sample = 0; sample < MPAR; sample = sample + 1) begin
          rp_reg[(lane*MPAR+sample)*RP_W+:RP_W] <=
              band_fifo_data[(word*MPAR+sample)*SAMPLE_W+SMP_V_LSB+:RP_W];
          dold_reg[lane*MPAR+sample] <= band_fifo_data[(word*MPAR+sample)*SAMPLE_W+SMP_D_BIT];
        end
      end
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
  assign lane_emit_rp    = rp_reg;
  assign lane_emit_dold  = dold_reg;
  assign merge_hold      = hold_read;

endmodule
