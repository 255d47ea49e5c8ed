// Write-back merge of one engine
`include "ekt_defs.vh"

// MERGE_HIT cycles after a band's start we walk its span + 1 words again,
// take each line's V and D from the skip path or, when it was decoded, from
// lane dst[i] that it was steered to, and write the word back to the address
// it was read from. Row and column words are written whole, in tile order. A
// Z band rewrites each word as it was read with only tile row r replaced, so
// line c's sample of read z lands at (r, c). With the band's last word the
// codeword and changed flags of every line go to iteration control in line
// order. The band's context and sequence number tag the lanes' statistics.
module ekt_write_back (
    clk,
    rst_n,
    now,
    ring_wr_ptr,
    merge_ptr,
    entry_time,
    entry_ctx,
    entry_seq,
    entry_slot,
    entry_half,
    entry_pass,
    entry_cube,
    entry_index,
    entry_last,
    entry_span,
    entry_short,
    entry_whole,
    entry_limit,
    entry_et,
    entry_skip,
    entry_used,
    entry_dst,
    entry_mag,
    merge_hold,
    lane_out_v,
    lane_out_d,
    lane_out_codeword,
    lane_out_changed,
    merge_active,
    merge_first,
    merge_final,
    merge_ctx,
    merge_seq,
    merge_skip,
    merge_used,
    eng_wr_en,
    eng_wr_slot,
    eng_wr_addr,
    eng_wr_data,
    flag_valid,
    flag_ctx,
    flag_half,
    flag_last,
    flag_limit,
    flag_et,
    flag_skip,
    flag_codeword,
    flag_changed
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;
  parameter integer RING_W = 3;
  parameter integer TIME_W = 7;
  parameter integer MERGE_HIT = 1;

  `include "ekt_params.vh"

  localparam integer SLOT_IDX_W = `EKT_SLOT_IDX_W;
  localparam integer HALF_W = `EKT_HALF_W;
  localparam integer SEQ_W = `EKT_SEQ_W;
  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer PASS_W = `EKT_PASS_W;
  localparam integer LIMIT_W = `EKT_LIMIT_W;
  localparam integer LINE_W = `EKT_POS_W;
  localparam integer SAMPLES = MPAR * MPAR;
  localparam integer HOLD_W = SAMPLES * (SAMPLE_W + 1);
  localparam integer HELD_W = SAMPLE_W + 1;
  localparam integer LANE_W = $clog2(MPAR);

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] now;
  input wire [RING_W-1:0] ring_wr_ptr;
  output wire [RING_W-1:0] merge_ptr;
  input wire [TIME_W-1:0] entry_time;
  input wire entry_ctx;
  input wire [SEQ_W-1:0] entry_seq;
  input wire [SLOT_IDX_W-1:0] entry_slot;
  input wire [HALF_W-1:0] entry_half;
  input wire [PASS_W-1:0] entry_pass;
  input wire entry_cube;
  input wire [BAND_W-1:0] entry_index;
  input wire entry_last;
  input wire [READ_W-1:0] entry_span;
  input wire [SHORT_W-1:0] entry_short;
  input wire [MPAR-1:0] entry_whole;
  input wire [LIMIT_W-1:0] entry_limit;
  input wire entry_et;
  input wire [MPAR-1:0] entry_skip;
  input wire [MPAR-1:0] entry_used;
  input wire [MPAR*LANE_W-1:0] entry_dst;
  input wire [V_W-1:0] entry_mag;
  input wire [HOLD_W-1:0] merge_hold;
  input wire [SAMPLES*V_W-1:0] lane_out_v;
  input wire [SAMPLES-1:0] lane_out_d;
  input wire [MPAR-1:0] lane_out_codeword;
  input wire [MPAR-1:0] lane_out_changed;
  output wire merge_active;
  output wire merge_first;
  output wire merge_final;
  output wire merge_ctx;
  output wire [SEQ_W-1:0] merge_seq;
  output wire [MPAR-1:0] merge_skip;
  output wire [MPAR-1:0] merge_used;
  output wire eng_wr_en;
  output wire [SLOT_IDX_W-1:0] eng_wr_slot;
  output wire [ADDR_W-1:0] eng_wr_addr;
  output wire [WORD_W-1:0] eng_wr_data;
  output wire flag_valid;
  output wire flag_ctx;
  output wire [HALF_W-1:0] flag_half;
  output wire flag_last;
  output wire [LIMIT_W-1:0] flag_limit;
  output wire flag_et;
  output wire [MPAR-1:0] flag_skip;
  output wire [MPAR-1:0] flag_codeword;
  output wire [MPAR-1:0] flag_changed;

  // Band fields at the merge
  wire              merge_hit;
  wire [READ_W-1:0] merge_word;
  // The merge works in the hit cycle itself (PIPE = 0) and carries no
  // payload, so the follower's delayed strobes and payload are left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire              merge_pipe_valid;
  wire              merge_pipe_first;
  wire              merge_pipe_last;
  wire              merge_pipe_payload;
  /* verilator lint_on UNUSEDSIGNAL */

  ekt_stage_follower #(
      .RING_W(RING_W),
      .TIME_W(TIME_W),
      .READ_W(READ_W),
      .HIT   (MERGE_HIT),
      .PIPE  (0)
  ) u_merge_follower (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .ring_wr_ptr  (ring_wr_ptr),
      .entry_time   (entry_time),
      .entry_span   (entry_span),
      .entry_payload(1'b0),
      .hit          (merge_hit),
      .ptr          (merge_ptr),
      .active       (merge_active),
      .word         (merge_word),
      .first        (merge_first),
      .last         (merge_final),
      .pipe_valid   (merge_pipe_valid),
      .pipe_first   (merge_pipe_first),
      .pipe_last    (merge_pipe_last),
      .pipe_payload (merge_pipe_payload)
  );

  reg                   merge_ctx_reg;
  reg [      SEQ_W-1:0] merge_seq_reg;
  reg [ SLOT_IDX_W-1:0] merge_slot_reg;
  reg [     HALF_W-1:0] merge_half_reg;
  reg [     PASS_W-1:0] merge_pass_reg;
  reg                   merge_cube_reg;
  reg [     BAND_W-1:0] merge_index_reg;
  reg                   merge_last_reg;
  reg [    SHORT_W-1:0] merge_short_reg;
  reg [    LIMIT_W-1:0] merge_limit_reg;
  reg                   merge_et_reg;
  reg [       MPAR-1:0] merge_skip_reg;
  reg [       MPAR-1:0] merge_used_reg;
  reg [MPAR*LANE_W-1:0] merge_dst_reg;
  reg [       MPAR-1:0] merge_whole_reg;
  reg [        V_W-1:0] merge_mag_reg;

  genvar lane;
  genvar k;

  always @(posedge clk) begin
    if (merge_hit) begin
      merge_ctx_reg   <= entry_ctx;
      merge_seq_reg   <= entry_seq;
      merge_slot_reg  <= entry_slot;
      merge_half_reg  <= entry_half;
      merge_pass_reg  <= entry_pass;
      merge_cube_reg  <= entry_cube;
      merge_index_reg <= entry_index;
      merge_last_reg  <= entry_last;
      merge_short_reg <= entry_short;
      merge_limit_reg <= entry_limit;
      merge_et_reg    <= entry_et;
      merge_skip_reg  <= entry_skip;
      merge_used_reg  <= entry_used;
      merge_dst_reg   <= entry_dst;
      merge_whole_reg <= entry_whole;
      merge_mag_reg   <= entry_mag;
    end
  end

  // Line view of the held word. Row and column words are held in lane order,
  // and in a Z band line c is sample (r, c) in every slot.
  wire                      merge_z;
  wire [        LANE_W-1:0] merge_tile_row;
  wire [        LANE_W-1:0] merge_slot;
  wire [SAMPLES*HELD_W-1:0] merge_line;

  assign merge_z        = (merge_pass_reg == `EKT_PASS_Z);
  assign merge_tile_row = merge_index_reg[BAND_W-1-:LANE_W];
  assign merge_slot     = merge_word[LANE_W-1:0];

  // The Z sample of a line is picked from its own slot of every tile row.
  // Indexing the whole held word instead made Yosys build a shifter as wide
  // as the word for every sample, which ran out of memory at MPAR = 16.
  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_line
      wire [MPAR*HELD_W-1:0] z_column;
      wire [      HELD_W-1:0] z_held;

      for (k = 0; k < MPAR; k = k + 1) begin : g_z_column
        assign z_column[k*HELD_W+:HELD_W] = merge_hold[(k*MPAR+lane)*HELD_W+:HELD_W];
      end
      assign z_held = z_column[merge_tile_row*HELD_W+:HELD_W];

      for (k = 0; k < MPAR; k = k + 1) begin : g_sample
        localparam integer S = lane * MPAR + k;
        assign merge_line[S*HELD_W+:HELD_W] = merge_z ? z_held : merge_hold[S*HELD_W+:HELD_W];
      end
    end
  endgenerate

  // Skip path
  wire [    SAMPLES-1:0] merge_y;
  wire [    SAMPLES-1:0] merge_dold;
  wire [       MPAR-1:0] merge_short_mask;
  wire [SAMPLES*V_W-1:0] skip_v;
  wire [    SAMPLES-1:0] skip_d;
  wire [       MPAR-1:0] skip_changed;

  generate
    for (k = 0; k < SAMPLES; k = k + 1) begin : g_merge_bits
      assign merge_y[k]    = merge_line[k*HELD_W+SAMPLE_W];
      assign merge_dold[k] = merge_line[k*HELD_W+SMP_D_BIT];
    end
    for (k = 0; k < MPAR; k = k + 1) begin : g_merge_short
      localparam integer SAMPLE = k;
      wire [LINE_W-1:0] position;
      assign position = {merge_word[TILE_W-1:0], SAMPLE[LINE_W-TILE_W-1:0]};
      assign merge_short_mask[k] = ({1'b0, position} < {2'b00, merge_short_reg});
    end
  endgenerate

  ekt_skip_path #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_skip_path (
      .clk         (clk),
      .rst_n       (rst_n),
      .word_valid  (merge_active),
      .word_first  (merge_first),
      .skip_mask   (merge_skip_reg),
      .whole_mask  (merge_whole_reg),
      .short_mask  (merge_short_mask),
      .skip_mag    (merge_mag_reg),
      .word_y      (merge_y),
      .word_dold   (merge_dold),
      .skip_v      (skip_v),
      .skip_d      (skip_d),
      .skip_changed(skip_changed)
  );

  // Merge in line view. Line i comes back from lane dst[i] through an
  // MPAR-to-1 mux, which selects from the lane outputs regrouped by slot.
  wire [SAMPLES*V_W-1:0] line_v;
  wire [    SAMPLES-1:0] line_d;
  wire [       MPAR-1:0] lane_codeword;
  wire [       MPAR-1:0] lane_changed;
  wire [SAMPLES*V_W-1:0] slot_v;

  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_slot_lane
      for (k = 0; k < MPAR; k = k + 1) begin : g_slot
        assign slot_v[(k*MPAR+lane)*V_W+:V_W] = lane_out_v[(lane*MPAR+k)*V_W+:V_W];
      end
    end

    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_merge_lane
      wire [LANE_W-1:0] from;
      assign from = merge_dst_reg[lane*LANE_W+:LANE_W];
      assign lane_codeword[lane] = lane_out_codeword[from];
      assign lane_changed[lane] = lane_out_changed[from];

      for (k = 0; k < MPAR; k = k + 1) begin : g_merge_sample
        localparam integer S = lane * MPAR + k;
        wire [MPAR*V_W-1:0] slot_lanes;
        assign slot_lanes = slot_v[k*MPAR*V_W+:MPAR*V_W];
        assign line_v[S*V_W+:V_W] = merge_skip_reg[lane] ? skip_v[S*V_W+:V_W]
            : slot_lanes[from*V_W+:V_W];
        assign line_d[S] = merge_skip_reg[lane] ? skip_d[S] : lane_out_d[from*MPAR+k];
      end
    end
  endgenerate

  // Word in tile order. Sample (t, c) is line t slot c of a row word, line c
  // slot t of a column word, and in a Z word line c at the read's slot when
  // t is the band's tile row, or else the sample as read.
  wire [WORD_W-1:0] merge_data;

  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_tile_row
      localparam integer TILE_ROW = lane;
      for (k = 0; k < MPAR; k = k + 1) begin : g_tile_column
        localparam integer COLUMN = k;
        localparam integer S = lane * MPAR + k;
        localparam integer T = k * MPAR + lane;
        wire [SAMPLE_W-1:0] held;
        wire [SAMPLE_W-1:0] row_sample;
        wire [SAMPLE_W-1:0] column_sample;
        wire [SAMPLE_W-1:0] z_sample;
        wire [MPAR*V_W-1:0] z_line_v;
        wire [MPAR-1:0] z_line_d;

        assign held = merge_hold[S*HELD_W+:SAMPLE_W];
        assign z_line_v = line_v[COLUMN*MPAR*V_W+:MPAR*V_W];
        assign z_line_d = line_d[COLUMN*MPAR+:MPAR];
        assign row_sample = {line_d[S], line_v[S*V_W+:V_W], held[SMP_R_LSB+:R_W]};
        assign column_sample = {line_d[T], line_v[T*V_W+:V_W], merge_hold[T*HELD_W+SMP_R_LSB+:R_W]};
        assign z_sample = (merge_tile_row == TILE_ROW[LANE_W-1:0]) ? {
          z_line_d[merge_slot], z_line_v[merge_slot*V_W+:V_W],
          held[SMP_R_LSB+:R_W]
        } : held;
        assign merge_data[S*SAMPLE_W+:SAMPLE_W] = merge_z ? z_sample
            : (merge_pass_reg == `EKT_PASS_COL) ? column_sample : row_sample;
      end
    end
  endgenerate

  // Write address, from the band's own fields
  wire [ADDR_W-1:0] merge_addr;

  ekt_band_addr #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_band_addr (
      .pass (merge_pass_reg),
      .cube (merge_cube_reg),
      .index(merge_index_reg),
      .word (merge_word),
      .addr (merge_addr)
  );

  reg                  write_valid_reg;
  reg [SLOT_IDX_W-1:0] write_slot_reg;
  reg [    ADDR_W-1:0] write_addr_reg;
  reg [    WORD_W-1:0] write_data_reg;
  reg                  flag_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
      flag_valid_reg  <= 1'b0;
    end else begin
      write_valid_reg <= merge_active;
      flag_valid_reg  <= merge_final;
    end
  end

  always @(posedge clk) begin
    if (merge_active) begin
      write_slot_reg <= merge_slot_reg;
      write_addr_reg <= merge_addr;
      write_data_reg <= merge_data;
    end
  end

  // Band flags
  reg               flag_ctx_reg;
  reg [ HALF_W-1:0] flag_half_reg;
  reg               flag_last_reg;
  reg [LIMIT_W-1:0] flag_limit_reg;
  reg               flag_et_reg;
  reg [   MPAR-1:0] flag_skip_reg;
  reg [   MPAR-1:0] flag_codeword_reg;
  reg [   MPAR-1:0] flag_changed_reg;

  always @(posedge clk) begin
    if (merge_final) begin
      flag_ctx_reg      <= merge_ctx_reg;
      flag_half_reg     <= merge_half_reg;
      flag_last_reg     <= merge_last_reg;
      flag_limit_reg    <= merge_limit_reg;
      flag_et_reg       <= merge_et_reg;
      flag_skip_reg     <= merge_skip_reg;
      flag_codeword_reg <= lane_codeword;
      flag_changed_reg  <= (merge_skip_reg & skip_changed) | (~merge_skip_reg & lane_changed);
    end
  end

  assign merge_ctx     = merge_ctx_reg;
  assign merge_seq     = merge_seq_reg;
  assign merge_skip    = merge_skip_reg;
  assign merge_used    = merge_used_reg;
  assign eng_wr_en     = write_valid_reg;
  assign eng_wr_slot   = write_slot_reg;
  assign eng_wr_addr   = write_addr_reg;
  assign eng_wr_data   = write_data_reg;
  assign flag_valid    = flag_valid_reg;
  assign flag_ctx      = flag_ctx_reg;
  assign flag_half     = flag_half_reg;
  assign flag_last     = flag_last_reg;
  assign flag_limit    = flag_limit_reg;
  assign flag_et       = flag_et_reg;
  assign flag_skip     = flag_skip_reg;
  assign flag_codeword = flag_codeword_reg;
  assign flag_changed  = flag_changed_reg;

endmodule
