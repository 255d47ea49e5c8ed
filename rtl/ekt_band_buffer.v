`include "ekt_defs.vh"

// Band transpose buffer of ingress and its tile-word writer. The gearbox fills
// one half (m rows of 128 samples) while the writer turns the other half into
// 128/m tile words, one a cycle. Bands above the first unshortened row need no
// input, and shortened positions are forced as the words are formed. A half of
// a 3D frame holds four bands of m rows of 32 side by side, which puts its
// words at the same addresses as a square band's.
module ekt_band_buffer #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    seg_valid,
    seg_half,
    seg_row,
    seg_index,
    seg_data,
    seg_data_odd,
    seg_band_done,
    wide_valid,
    wide_slot,
    wide_mask,
    wide_data,
    half_full,
    half_open,
    frame_valid,
    frame_srow,
    frame_scol,
    frame_cube,
    frame_tlast,
    frame_done,
    wr_valid,
    wr_addr,
    wr_data
);

  `include "ekt_params.vh"

  localparam integer LOG2M = $clog2(MPAR);
  localparam integer WIDE_SEGS = 3;

  input wire clk;
  input wire rst_n;

  // Each tile size uses one of the two write ports.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] seg_valid;
  input wire seg_half;
  input wire [LOG2M-1:0] seg_row;
  input wire [1:0] seg_index;
  input wire [`EKT_IN_SAMPLES*Q-1:0] seg_data;
  input wire [`EKT_IN_SAMPLES*Q-1:0] seg_data_odd;
  input wire seg_band_done;
  input wire [WIDE_SEGS-1:0] wide_valid;
  input wire [WIDE_SEGS*5-1:0] wide_slot;
  input wire [WIDE_SEGS*`EKT_N-1:0] wide_mask;
  input wire [WIDE_SEGS*`EKT_N*Q-1:0] wide_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [1:0] half_full;
  output wire [1:0] half_open;

  input wire frame_valid;
  input wire [`EKT_SHORT_W-1:0] frame_srow;
  input wire [`EKT_SHORT_W-1:0] frame_scol;
  input wire frame_cube;
  input wire frame_tlast;
  output wire frame_done;

  output wire wr_valid;
  output wire [ADDR_W-1:0] wr_addr;
  output wire [WORD_W-1:0] wr_data;

  localparam integer ROW_BITS = `EKT_N * Q;
  localparam integer SEG_BITS = `EKT_IN_SAMPLES * Q;
  localparam [TILE_W-1:0] LAST_TILE = {TILE_W{1'b1}};
  localparam [TILE_W-1:0] LAST_TILE_BUT_TWO = LAST_TILE - {{(TILE_W - 2) {1'b0}}, 2'd2};
  localparam integer RMAX_VALUE = RMAX;
  localparam [Q-1:0] R_SHORT = RMAX_VALUE[Q-1:0];
  localparam integer CUBE_ROW_W = TILE_W + 2 + LOG2M;
  localparam integer CUBE_COL_W = TILE_W - 2 + LOG2M;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;
  localparam [1:0] ST_READY = 2'd3;

  // Row registers of both halves
  //
  // A tile word reads one slice of every row of a half in the same cycle, so
  // the rows are separate registers rather than one array. As an array the
  // flow would have to map 10,240 bits at MPAR = 8 to a RAM it cannot read
  // that way. Below m = 16 even rows take lane 0 of the gearbox and odd rows
  // lane 1, and at m = 16 each of the three row segments of a chunk names its
  // row and its columns.
  wire [2*MPAR*ROW_BITS-1:0] rows;

  genvar row;
  generate
    if (MPAR == 16) begin : g_wide
      for (row = 0; row < 2 * MPAR; row = row + 1) begin : g_row
        localparam [4:0] SLOT = row;
        reg  [ ROW_BITS-1:0] data_reg;
        wire [WIDE_SEGS-1:0] hit;
        genvar seg;
        for (seg = 0; seg < WIDE_SEGS; seg = seg + 1) begin : g_hit
          assign hit[seg] = wide_valid[seg] && (wide_slot[seg*5+:5] == SLOT);
        end

        always @(posedge clk) begin : row_write
          integer c;
          for (c = 0; c < `EKT_N; c = c + 1) begin
            if (hit[0] && wide_mask[c]) begin
              data_reg[c*Q+:Q] <= wide_data[c*Q+:Q];
            end else if (hit[1] && wide_mask[`EKT_N+c]) begin
              data_reg[c*Q+:Q] <= wide_data[(`EKT_N+c)*Q+:Q];
            end else if (hit[2] && wide_mask[2*`EKT_N+c]) begin
              data_reg[c*Q+:Q] <= wide_data[(2*`EKT_N+c)*Q+:Q];
            end
          end
        end

        assign rows[row*ROW_BITS+:ROW_BITS] = data_reg;
      end
    end else begin : g_narrow
      wire [LOG2M:0] seg_pair_index = {seg_half, seg_row} >> 1;

      for (row = 0; row < 2 * MPAR; row = row + 1) begin : g_row
        localparam [LOG2M:0] PAIR_INDEX = row / 2;
        localparam integer LANE = row % 2;
        reg [ROW_BITS-1:0] data_reg;
        wire row_hit = seg_valid[LANE] && (seg_pair_index == PAIR_INDEX);
        wire [SEG_BITS-1:0] lane_data = (LANE == 0) ? seg_data : seg_data_odd;

        always @(posedge clk) begin
          if (row_hit) begin
            data_reg[seg_index*SEG_BITS+:SEG_BITS] <= lane_data;
          end
        end

        assign rows[row*ROW_BITS+:ROW_BITS] = data_reg;
      end
    end
  endgenerate

  reg [1:0] full_reg;

  // Writer state
  reg [1:0] state_reg;
  reg [TILE_W-1:0] band_reg;
  reg [TILE_W-1:0] word_reg;
  reg half_reg;
  reg [1:0] drain_reg;
  reg [TILE_W-1:0] short_bands_reg;

  // A 3D half is wholly shortened only at m = 2, as rows 0 to 7 of a plane.
  // Only the low five bits of a cube row, its row within the plane, are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CUBE_ROW_W-1:0] half_last_row = {band_reg, 2'b11, {LOG2M{1'b1}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire cube_half_shortened = ({1'b0, half_last_row[4:0]} < frame_srow);
  wire band_shortened = frame_cube ? cube_half_shortened : (band_reg < short_bands_reg);
  wire issue = (state_reg == ST_RUN) && (band_shortened || full_reg[half_reg]);
  wire last_word = (word_reg == LAST_TILE);
  wire release_half = issue && !band_shortened && last_word;

  // At m = 8 the gearbox may refill a 3D half once words 0 to 7 (its first
  // two bands) have been read. At two rows a cycle it reaches band 2 of the
  // half only after the writer has read it, and the half stays full for the
  // writer until its last word. The half that takes the frame's last plane is
  // not opened early, so that the last beat's wait for READY stays within the
  // square code's bound.
  localparam [TILE_W-1:0] OPEN_WORD = 7;
  wire open_early = (MPAR == 8) && frame_cube && issue && (word_reg == OPEN_WORD) &&
      (band_reg != LAST_TILE_BUT_TWO);
  reg [1:0] open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 2'b00;
    end else begin
      if (open_early) begin
        open_reg[half_reg] <= 1'b1;
      end
      if (release_half) begin
        open_reg[half_reg] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      full_reg <= 2'b00;
    end else begin
      if (seg_band_done) begin
        full_reg[seg_half] <= 1'b1;
      end
      if (release_half) begin
        full_reg[half_reg] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      band_reg <= {TILE_W{1'b0}};
      word_reg <= {TILE_W{1'b0}};
      half_reg <= 1'b0;
      drain_reg <= 2'd0;
      short_bands_reg <= {TILE_W{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (frame_valid) begin
            state_reg <= ST_RUN;
            band_reg <= {TILE_W{1'b0}};
            word_reg <= {TILE_W{1'b0}};
            short_bands_reg <= {1'b0, frame_srow[`EKT_SHORT_W-1:LOG2M]};
          end
        end
        ST_RUN: begin
          if (issue) begin
            word_reg <= word_reg + 1'b1;
            if (last_word) begin
              band_reg <= band_reg + 1'b1;
              if (!band_shortened) begin
                half_reg <= !half_reg;
              end
              if (band_reg == LAST_TILE) begin
                state_reg <= ST_DRAIN;
                drain_reg <= 2'd2;
              end
            end
          end
        end
        ST_DRAIN: begin
          // Let the last word leave the two output stages first.
          drain_reg <= drain_reg - 1'b1;
          if (drain_reg == 2'd0) begin
            state_reg <= ST_READY;
          end
        end
        default: begin
          if (frame_tlast) begin
            state_reg <= ST_IDLE;
          end
        end
      endcase
    end
  end

  assign half_full  = full_reg;
  assign half_open  = open_reg;
  assign frame_done = (state_reg == ST_READY) && frame_tlast;

  // Tile read and shortening flags
  reg [MPAR*MPAR*Q-1:0] tile_next;
  reg [MPAR-1:0] row_short_next;
  reg [MPAR-1:0] col_short_next;
  reg [ROW_BITS-1:0] source_row;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CUBE_ROW_W-1:0] cube_row;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CUBE_COL_W-1:0] cube_col;

  // In a 3D half, word J holds band J div (32/m) of the four, at x tile
  // J mod (32/m).
  //
  // The half is chosen by a two-way mux of fixed slices. Indexed by half_reg,
  // the part-select over all rows became a shifter as wide as the buffer,
  // which took Yosys past 17 GB at MPAR = 16.
  always @(*) begin : tile_read
    integer r;
    integer c;
    for (r = 0; r < MPAR; r = r + 1) begin
      source_row = half_reg ? rows[(MPAR+r)*ROW_BITS+:ROW_BITS] : rows[r*ROW_BITS+:ROW_BITS];
      tile_next[r*MPAR*Q+:MPAR*Q] = source_row[word_reg*MPAR*Q+:MPAR*Q];
      cube_row = {band_reg, word_reg[TILE_W-1:TILE_W-2], r[LOG2M-1:0]};
      row_short_next[r] = frame_cube ? ({1'b0, cube_row[4:0]} < frame_srow) :
          ({1'b0, band_reg, r[LOG2M-1:0]} < {2'b00, frame_srow});
    end
    for (c = 0; c < MPAR; c = c + 1) begin
      cube_col = {word_reg[TILE_W-3:0], c[LOG2M-1:0]};
      col_short_next[c] = frame_cube ? ({1'b0, cube_col} < frame_scol) :
          ({1'b0, word_reg, c[LOG2M-1:0]} < {2'b00, frame_scol});
    end
  end

  reg stage1_valid_reg;
  reg [ADDR_W-1:0] stage1_addr_reg;
  reg [MPAR*MPAR*Q-1:0] stage1_tile_reg;
  reg [MPAR-1:0] stage1_row_short_reg;
  reg [MPAR-1:0] stage1_col_short_reg;

  always @(posedge clk) begin
    if (issue) begin
      stage1_addr_reg <= {band_reg, word_reg};
      stage1_tile_reg <= tile_next;
      stage1_row_short_reg <= row_short_next;
      stage1_col_short_reg <= col_short_next;
    end
  end

  // Sample formation: R, V = 0, D = sign(R)
  reg [WORD_W-1:0] word_next;
  reg [Q-1:0] sample_r;
  always @(*) begin : sample_form
    integer r;
    integer c;
    for (r = 0; r < MPAR; r = r + 1) begin
      for (c = 0; c < MPAR; c = c + 1) begin
        sample_r = stage1_tile_reg[(r*MPAR+c)*Q+:Q];
        if (stage1_row_short_reg[r] || stage1_col_short_reg[c]) begin
          sample_r = R_SHORT;
        end
        word_next[(r*MPAR+c)*SAMPLE_W+:SAMPLE_W] = {sample_r[Q-1], {V_W{1'b0}}, sample_r};
      end
    end
  end

  reg stage2_valid_reg;
  reg [ADDR_W-1:0] stage2_addr_reg;
  reg [WORD_W-1:0] stage2_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= issue;
      stage2_valid_reg <= stage1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (stage1_valid_reg) begin
      stage2_addr_reg <= stage1_addr_reg;
      stage2_data_reg <= word_next;
    end
  end

  assign wr_valid = stage2_valid_reg;
  assign wr_addr  = stage2_addr_reg;
  assign wr_data  = stage2_data_reg;

endmodule
