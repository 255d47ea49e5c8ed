`include "ekt_defs.vh"

// Input gearbox of ingress at MPAR = 16. A beat waits in a one-beat hold and
// leaves it as one chunk, 128 samples of a square frame or a quarter of a 3D
// beat, which touches at most three rows. Each row segment is the chunk
// rotated to its first column and masked to its columns, and the three
// segments are written into the band buffer in one cycle, so square frames
// go at one beat a cycle. Once the input has ended early, chunks of erasures
// (R = 0) complete the frame.
module ekt_wide_gearbox #(
    parameter integer MPAR = 16,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    start,
    start_srow,
    start_scol,
    start_cube,
    beat_valid,
    beat_data,
    input_end,
    room,
    busy,
    half_full,
    seg_valid,
    seg_slot,
    seg_mask,
    seg_data,
    seg_band_done,
    seg_half
);

  `include "ekt_params.vh"

  localparam integer NSEG = 3;
  localparam integer COLS = `EKT_N;
  localparam integer COL_W = 7;
  localparam integer ROW_BITS = COLS * Q;
  localparam integer SLOT_W = 5;
  localparam integer ROW_W = 9;
  localparam integer QUARTER = 32;

  input wire clk;
  input wire rst_n;

  input wire start;
  input wire [`EKT_SHORT_W-1:0] start_srow;
  input wire [`EKT_SHORT_W-1:0] start_scol;
  input wire start_cube;
  input wire beat_valid;
  input wire [IN_DATA_W-1:0] beat_data;
  input wire input_end;
  output wire room;
  output wire busy;

  input wire [1:0] half_full;
  output wire [NSEG-1:0] seg_valid;
  output wire [NSEG*SLOT_W-1:0] seg_slot;
  output wire [NSEG*COLS-1:0] seg_mask;
  output wire [NSEG*ROW_BITS-1:0] seg_data;
  output wire seg_band_done;
  output wire seg_half;

  localparam [ROW_W-1:0] LAST_SQUARE_ROW = 9'd127;
  localparam [ROW_W-1:0] LAST_CUBE_ROW = 9'd511;
  localparam [7:0] SQUARE_CHUNK = 8'd128;
  localparam [7:0] CUBE_CHUNK = 8'd32;

  // Sign-magnitude to two's complement
  function [Q-1:0] to_r;
    input [Q-1:0] sample;
    begin
      to_r = sample[Q-1] ? ~{1'b0, sample[Q-2:0]} + 1'b1 : {1'b0, sample[Q-2:0]};
    end
  endfunction

  // Row helpers. A square half is a band of 16 rows, and a 3D half is two
  // planes, 64 cube rows, placed as four bands of 32 columns side by side.
  reg cube_reg;
  reg [4:0] plane_first_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  function frame_last;
    input cube;
    input [ROW_W-1:0] row;
    begin
      frame_last = cube ? (row == LAST_CUBE_ROW) : (row == LAST_SQUARE_ROW);
    end
  endfunction

  function group_last;
    input cube;
    input [ROW_W-1:0] row;
    begin
      group_last = cube ? (row[5:0] == 6'd63) : (row[3:0] == 4'd15);
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function [ROW_W-1:0] next_row;
    input cube;
    input [4:0] plane_first;
    input [ROW_W-1:0] row;
    begin
      if (cube && row[4:0] == 5'd31) begin
        next_row = {row[ROW_W-1:5] + 1'b1, plane_first};
      end else begin
        next_row = row + 1'b1;
      end
    end
  endfunction

  // Hold
  reg hold_valid_reg;
  reg [IN_DATA_W-1:0] hold_data_reg;
  reg [1:0] quarter_reg;

  // Frame state
  reg active_reg;
  reg ended_reg;
  reg [7:0] len_reg;
  reg [5:0] base_reg;
  reg [ROW_W-1:0] row_reg;
  reg [7:0] off_reg;
  reg half_reg;

  // Halves taken by the writer or by a band that is still in the pipeline
  reg s1_done_reg;
  reg s1_half_reg;
  reg s2_done_reg;
  reg s2_half_reg;
  wire [1:0] half_busy = half_full
      | ({2{s1_done_reg}} & {s1_half_reg, !s1_half_reg})
      | ({2{s2_done_reg}} & {s2_half_reg, !s2_half_reg});

  // Chunk geometry
  wire [7:0] chunk = cube_reg ? CUBE_CHUNK : SQUARE_CHUNK;
  wire [ROW_W-1:0] row0 = row_reg;
  wire [ROW_W-1:0] row1 = next_row(cube_reg, plane_first_reg, row0);
  wire [ROW_W-1:0] row2 = next_row(cube_reg, plane_first_reg, row1);
  wire last0 = frame_last(cube_reg, row0);
  wire last1 = frame_last(cube_reg, row1);
  wire group0 = group_last(cube_reg, row0);
  wire group1 = group_last(cube_reg, row1);

  wire [7:0] left0 = len_reg - off_reg;
  wire ends0 = (left0 <= chunk);
  wire [7:0] rem1 = chunk - left0;
  wire valid1 = ends0 && !last0 && (rem1 != 8'd0);
  wire ends1 = valid1 && (rem1 >= len_reg);
  wire [7:0] rem2 = rem1 - len_reg;
  wire valid2 = ends1 && !last1 && (rem2 != 8'd0);

  wire half1 = half_reg ^ (ends0 && group0);
  wire half2 = half1 ^ (ends1 && group1);
  wire spill = (valid1 && group0) || (valid2 && group1);
  wire completes = (ends0 && last0) || (ends1 && last1);
  wire band_done = (ends0 && group0) || (ends1 && group1);
  wire done_half = (ends0 && group0) ? half_reg : half1;

  wire chunk_ready = hold_valid_reg || (active_reg && ended_reg);
  wire go = chunk_ready && !half_busy[half_reg] && (!spill || !half_busy[!half_reg]);
  wire hold_leaving = go && (!cube_reg || quarter_reg == 2'd3 || completes);

  // Columns of each segment and the rotation that puts sample j there
  /* verilator lint_off UNUSEDSIGNAL */
  function [COL_W-1:0] row_base;
    input cube;
    input [5:0] base;
    input [ROW_W-1:0] row;
    begin
      row_base = cube ? {row[5:4], 5'd0} + {1'b0, base} : {1'b0, base};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [COL_W-1:0] col0 = row_base(cube_reg, base_reg, row0) + off_reg[COL_W-1:0];
  wire [COL_W-1:0] col1 = row_base(cube_reg, base_reg, row1);
  wire [COL_W-1:0] col2 = row_base(cube_reg, base_reg, row2);
  wire [7:0] len0 = ends0 ? left0 : chunk;
  wire [7:0] len1 = ends1 ? len_reg : rem1;
  wire [COL_W-1:0] start1 = left0[COL_W-1:0];
  wire [COL_W-1:0] start2 = left0[COL_W-1:0] + len_reg[COL_W-1:0];

  // Chunk samples, from the hold or erasures
  reg [ROW_BITS-1:0] chunk_data;
  always @(*) begin : chunk_select
    chunk_data = {ROW_BITS{1'b0}};
    if (hold_valid_reg) begin
      if (cube_reg) begin
        chunk_data[QUARTER*Q-1:0] = hold_data_reg[quarter_reg*QUARTER*Q+:QUARTER*Q];
      end else begin
        chunk_data = hold_data_reg;
      end
    end
  end

  // Hold and frame state
  integer n;
  always @(posedge clk) begin
    if (beat_valid) begin
      for (n = 0; n < IN_SAMPLES; n = n + 1) begin
        hold_data_reg[n*Q+:Q] <= to_r(beat_data[n*Q+:Q]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      quarter_reg <= 2'd0;
      active_reg <= 1'b0;
      ended_reg <= 1'b0;
      cube_reg <= 1'b0;
      plane_first_reg <= 5'd0;
      len_reg <= 8'd0;
      base_reg <= 6'd0;
      row_reg <= {ROW_W{1'b0}};
      off_reg <= 8'd0;
      half_reg <= 1'b0;
    end else begin
      if (beat_valid) begin
        hold_valid_reg <= 1'b1;
        quarter_reg <= 2'd0;
      end else if (hold_leaving) begin
        hold_valid_reg <= 1'b0;
      end else if (go && hold_valid_reg) begin
        quarter_reg <= quarter_reg + 1'b1;
      end

      if (go) begin
        row_reg  <= ends1 ? row2 : ends0 ? row1 : row0;
        off_reg  <= ends1 ? rem2 : ends0 ? rem1 : off_reg + chunk;
        half_reg <= half2;
        if (completes) begin
          active_reg <= 1'b0;
          ended_reg  <= 1'b0;
        end
      end

      if (beat_valid && input_end) begin
        ended_reg <= 1'b1;
      end

      // A first beat is taken only in a cycle in which the frame before
      // completes, so the new frame's state overrides that update.
      if (start) begin
        active_reg <= 1'b1;
        ended_reg <= input_end;
        cube_reg <= start_cube;
        plane_first_reg <= start_srow[4:0];
        len_reg <= start_cube ? 8'd32 - {2'b00, start_scol} : 8'd128 - {2'b00, start_scol};
        base_reg <= start_scol;
        row_reg <= {3'b000, start_srow};
        off_reg <= 8'd0;
      end
    end
  end

  // A beat enters the hold when it is empty or its last chunk leaves, and a
  // first beat also needs the frame before to complete in that cycle.
  assign room = !hold_valid_reg || hold_leaving;
  assign busy = !(!active_reg && !hold_valid_reg) && !(go && completes);

  // Stage 1: chunk, rotations and column ranges
  reg [ROW_BITS-1:0] s1_data_reg;
  reg [NSEG-1:0] s1_valid_reg;
  reg [NSEG*COL_W-1:0] s1_rotate_reg;
  reg [NSEG*COL_W-1:0] s1_low_reg;
  reg [NSEG*8-1:0] s1_high_reg;
  reg [NSEG*SLOT_W-1:0] s1_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= {NSEG{1'b0}};
      s1_done_reg  <= 1'b0;
    end else begin
      s1_valid_reg <= {valid2, valid1, go} & {NSEG{go}};
      s1_done_reg  <= go && band_done;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      s1_data_reg <= chunk_data;
      s1_half_reg <= done_half;
      s1_rotate_reg <= {start2 - col2, start1 - col1, -col0};
      s1_low_reg <= {col2, col1, col0};
      s1_high_reg <= {{1'b0, col2} + rem2, {1'b0, col1} + len1, {1'b0, col0} + len0};
      s1_slot_reg <= {half2, row2[3:0], half1, row1[3:0], half_reg, row0[3:0]};
    end
  end

  // Stage 2: rotate and mask each segment
  reg [NSEG*ROW_BITS-1:0] rotate_next;
  reg [NSEG*COLS-1:0] mask_next;
  reg [2*ROW_BITS-1:0] doubled;
  reg [7:0] column;
  always @(*) begin : segment_form
    integer k;
    integer c;
    doubled = {s1_data_reg, s1_data_reg};
    for (k = 0; k < NSEG; k = k + 1) begin
      rotate_next[k*ROW_BITS+:ROW_BITS] = doubled[s1_rotate_reg[k*COL_W+:COL_W]*Q+:ROW_BITS];
      for (c = 0; c < COLS; c = c + 1) begin
        column = c[7:0];
        mask_next[k*COLS+c] = (column >= {1'b0, s1_low_reg[k*COL_W+:COL_W]})
            && (column < s1_high_reg[k*8+:8]);
      end
    end
  end

  reg [NSEG-1:0] s2_valid_reg;
  reg [NSEG*ROW_BITS-1:0] s2_data_reg;
  reg [NSEG*COLS-1:0] s2_mask_reg;
  reg [NSEG*SLOT_W-1:0] s2_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= {NSEG{1'b0}};
      s2_done_reg  <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s2_done_reg  <= s1_done_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg[0]) begin
      s2_data_reg <= rotate_next;
      s2_mask_reg <= mask_next;
      s2_slot_reg <= s1_slot_reg;
      s2_half_reg <= s1_half_reg;
    end
  end

  assign seg_valid = s2_valid_reg;
  assign seg_slot = s2_slot_reg;
  assign seg_mask = s2_mask_reg;
  assign seg_data = s2_data_reg;
  assign seg_band_done = s2_done_reg;
  assign seg_half = s2_half_reg;

endmodule
