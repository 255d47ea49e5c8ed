`include "ekt_defs.vh"

// Input gearbox of ingress. Beats of 32 packed samples enter a 96-sample ring,
// and each cycle one 32-column segment of a matrix row (columns 32b to 32b+31)
// is cut from it with a rotate and handed to the band buffer. A row of a 3D
// frame is one segment of 20 to 32 samples, so a second rotate cuts the odd
// row after an even one and the pair leaves in one cycle. Shortened columns
// take no input and are forced later, when tile words are formed, and once the
// input has ended the missing samples of a segment become erasures (R = 0).
module ekt_gearbox #(
    parameter integer MPAR = 8,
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
    half_open,
    seg_valid,
    seg_half,
    seg_row,
    seg_index,
    seg_data,
    seg_data_odd,
    seg_band_done
);

  `include "ekt_params.vh"

  localparam integer LOG2M = $clog2(MPAR);
  localparam integer ROW_SEL_W = LOG2M;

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
  input wire [1:0] half_open;
  output wire [1:0] seg_valid;
  output wire seg_half;
  output wire [ROW_SEL_W-1:0] seg_row;
  output wire [1:0] seg_index;
  output wire [`EKT_IN_SAMPLES*Q-1:0] seg_data;
  output wire [`EKT_IN_SAMPLES*Q-1:0] seg_data_odd;
  output wire seg_band_done;

  localparam integer NSEG = `EKT_IN_SAMPLES;
  localparam integer RING = 3 * NSEG;
  localparam [6:0] RING_SIZE = 7'd96;
  localparam integer COARSE = NSEG + 7;
  localparam [ROW_SEL_W-1:0] LAST_ROW_IN_BAND = {ROW_SEL_W{1'b1}};
  localparam integer ROW_W = 9;
  localparam [ROW_W-1:0] LAST_SQUARE_ROW = 9'd127;
  localparam [ROW_W-1:0] LAST_CUBE_ROW = 9'd511;
  localparam [4:0] LAST_PLANE_ROW = 5'd31;
  localparam [LOG2M+1:0] LAST_ROW_IN_HALF = {(LOG2M + 2) {1'b1}};

  // Sign-magnitude to two's complement
  function [Q-1:0] to_r;
    input [Q-1:0] sample;
    begin
      to_r = sample[Q-1] ? ~{1'b0, sample[Q-2:0]} + 1'b1 : {1'b0, sample[Q-2:0]};
    end
  endfunction

  reg [Q-1:0] ring_reg[0:RING-1];
  reg [6:0] rp_reg;
  reg [6:0] cnt_reg;
  reg [1:0] wp_reg;
  reg active_reg;
  reg ended_reg;
  reg [ROW_W-1:0] row_reg;
  reg [1:0] seg_reg;
  reg half_reg;
  reg [5:0] first_ofs_reg;
  reg [5:0] second_ofs_reg;
  reg first_seg_reg;
  reg cube_reg;
  reg [4:0] plane_first_reg;
  reg [6:0] pair_need_reg;
  reg [6:0] pair_shift_reg;
  reg [6:0] room_limit_reg;

  // Segment geometry
  wire [5:0] seg_ofs = (seg_reg == 2'd0) ? first_ofs_reg : (seg_reg == 2'd1) ? second_ofs_reg : 6'd0;
  wire [6:0] seg_need = 7'd32 - {1'b0, seg_ofs};
  wire [6:0] seg_take = (cnt_reg < seg_need) ? cnt_reg : seg_need;
  wire half_free = !half_full[half_reg] || (cube_reg && half_open[half_reg]);
  wire emit = active_reg && half_free && (cnt_reg >= seg_need || ended_reg);
  wire last_seg = (seg_reg == 2'd3);
  wire [6:0] shift = (rp_reg < {1'b0, seg_ofs}) ? rp_reg + RING_SIZE - {1'b0, seg_ofs} : rp_reg - {1'b0, seg_ofs};

  // 3D row pairs. An even row leaves with the odd row after it once the ring
  // holds both, and pairs never straddle a band or a half.
  wire pair = cube_reg && !row_reg[0] && (cnt_reg >= pair_need_reg || ended_reg);
  wire [6:0] pair_take = (cnt_reg < pair_need_reg) ? cnt_reg : pair_need_reg;
  wire [6:0] take = pair ? pair_take : seg_take;
  wire [6:0] advance = pair ? pair_need_reg : seg_need;
  wire [ROW_W-1:0] cube_row = pair ? {row_reg[ROW_W-1:1], 1'b1} : row_reg;
  wire [ROW_W-1:0] cube_row_next = (cube_row[4:0] == LAST_PLANE_ROW) ?
      {cube_row[ROW_W-1:5] + 1'b1, plane_first_reg} : cube_row + 1'b1;

  wire band_done = cube_reg ? (cube_row[LOG2M+1:0] == LAST_ROW_IN_HALF) :
      last_seg && (row_reg[ROW_SEL_W-1:0] == LAST_ROW_IN_BAND);
  wire frame_done = cube_reg ? (cube_row == LAST_CUBE_ROW) : last_seg && (row_reg == LAST_SQUARE_ROW);

  // Read positions, both modulo the ring size
  wire [7:0] rp_sum = {1'b0, rp_reg} + {1'b0, advance};
  wire [6:0] rp_next = (rp_sum >= {1'b0, RING_SIZE}) ? rp_sum[6:0] - RING_SIZE : rp_sum[6:0];
  wire [7:0] pair_shift_sum = {1'b0, pair_shift_reg} + {1'b0, advance};
  wire [6:0] pair_shift_next = (pair_shift_sum >= {1'b0, RING_SIZE}) ?
      pair_shift_sum[6:0] - RING_SIZE : pair_shift_sum[6:0];

  // Ring and counters
  integer n;
  always @(posedge clk) begin
    if (beat_valid) begin
      for (n = 0; n < NSEG; n = n + 1) begin
        ring_reg[{wp_reg, n[4:0]}] <= to_r(beat_data[n*Q+:Q]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rp_reg <= 7'd0;
      cnt_reg <= 7'd0;
      wp_reg <= 2'd0;
      active_reg <= 1'b0;
      ended_reg <= 1'b0;
      row_reg <= {ROW_W{1'b0}};
      seg_reg <= 2'd0;
      half_reg <= 1'b0;
      first_ofs_reg <= 6'd0;
      second_ofs_reg <= 6'd0;
      first_seg_reg <= 1'b0;
      cube_reg <= 1'b0;
      plane_first_reg <= 5'd0;
      pair_need_reg <= 7'd0;
      pair_shift_reg <= 7'd0;
      room_limit_reg <= 7'd0;
    end else begin
      if (beat_valid) begin
        wp_reg <= (wp_reg == 2'd2) ? 2'd0 : wp_reg + 1'b1;
      end
      if (emit) begin
        rp_reg <= rp_next;
      end
      if (emit && cube_reg) begin
        pair_shift_reg <= pair_shift_next;
      end
      cnt_reg <= cnt_reg - (emit ? take : 7'd0) + (beat_valid ? 7'd32 : 7'd0);

      if (input_end) begin
        ended_reg <= 1'b1;
      end

      if (start) begin
        active_reg <= 1'b1;
        row_reg <= {3'b000, start_srow};
        first_seg_reg <= (start_scol >= 6'd32);
        seg_reg <= {1'b0, start_scol >= 6'd32};
        first_ofs_reg <= (start_scol >= 6'd32) ? 6'd32 : start_scol;
        second_ofs_reg <= (start_scol > 6'd32) ? start_scol - 6'd32 : 6'd0;
        cube_reg <= start_cube;
        plane_first_reg <= start_srow[4:0];
        pair_need_reg <= 7'd64 - {start_scol, 1'b0};
        pair_shift_reg <= 7'd32 - {start_scol, 1'b0};
        room_limit_reg <= 7'd96 - {1'b0, start_scol};
      end else if (emit) begin
        if (cube_reg) begin
          row_reg <= cube_row_next;
        end else if (last_seg) begin
          seg_reg <= {1'b0, first_seg_reg};
          row_reg <= row_reg + 1'b1;
        end else begin
          seg_reg <= seg_reg + 1'b1;
        end
        if (band_done) begin
          half_reg <= !half_reg;
        end
        if (frame_done) begin
          // The tail of the last beat past the frame is dropped here.
          active_reg <= 1'b0;
          ended_reg <= 1'b0;
          rp_reg <= 7'd0;
          cnt_reg <= 7'd0;
          wp_reg <= 2'd0;
        end
      end
    end
  end

  // A third of the ring must be free, because beats are written whole. A 3D
  // row that leaves in the same cycle counts as read, because a lone row at a
  // plane start would otherwise stall the input for a cycle.
  assign room = (cnt_reg <= 7'd64) || (cube_reg && emit && cnt_reg <= room_limit_reg);
  assign busy = active_reg;

  // Coarse rotate by multiples of 8, straight from the ring
  reg [Q-1:0] coarse_next  [0:COARSE-1];
  reg [  6:0] coarse_index;
  always @(*) begin : coarse_rotate
    integer i;
    for (i = 0; i < COARSE; i = i + 1) begin
      coarse_index = {shift[6:3], 3'b000} + i[6:0];
      if (coarse_index >= RING_SIZE) begin
        coarse_index = coarse_index - RING_SIZE;
      end
      coarse_next[i] = ring_reg[coarse_index];
    end
  end

  reg [Q-1:0] coarse_reg[0:COARSE-1];
  reg [2:0] fine_reg;
  reg [6:0] limit_reg;
  reg stage1_valid_reg;
  reg stage1_half_reg;
  reg [ROW_SEL_W-1:0] stage1_row_reg;
  reg [1:0] stage1_seg_reg;
  reg stage1_band_done_reg;
  reg [1:0] stage1_lanes_reg;
  reg stage1_pair_reg;

  // Even rows go to lane 0 and odd rows to lane 1, in either mode.
  wire [1:0] emit_lanes = pair ? 2'b11 : {row_reg[0], !row_reg[0]};

  always @(posedge clk) begin : coarse_capture
    integer i;
    if (emit) begin
      for (i = 0; i < COARSE; i = i + 1) begin
        coarse_reg[i] <= coarse_next[i];
      end
      fine_reg <= shift[2:0];
      limit_reg <= {1'b0, seg_ofs} + seg_take;
      stage1_half_reg <= half_reg;
      stage1_row_reg <= row_reg[ROW_SEL_W-1:0];
      stage1_seg_reg <= cube_reg ? row_reg[LOG2M+1:LOG2M] : seg_reg;
      stage1_band_done_reg <= band_done;
      stage1_lanes_reg <= emit_lanes;
      stage1_pair_reg <= pair;
    end
  end

  // Coarse rotate of the odd row of a pair
  reg [Q-1:0] pair_coarse_next  [0:COARSE-1];
  reg [  6:0] pair_coarse_index;
  always @(*) begin : pair_coarse_rotate
    integer i;
    for (i = 0; i < COARSE; i = i + 1) begin
      pair_coarse_index = {pair_shift_reg[6:3], 3'b000} + i[6:0];
      if (pair_coarse_index >= RING_SIZE) begin
        pair_coarse_index = pair_coarse_index - RING_SIZE;
      end
      pair_coarse_next[i] = ring_reg[pair_coarse_index];
    end
  end

  reg [Q-1:0] pair_coarse_reg[0:COARSE-1];
  reg [  2:0] pair_fine_reg;
  reg [  6:0] pair_limit_reg;

  always @(posedge clk) begin : pair_coarse_capture
    integer i;
    if (emit && pair) begin
      for (i = 0; i < COARSE; i = i + 1) begin
        pair_coarse_reg[i] <= pair_coarse_next[i];
      end
      pair_fine_reg  <= pair_shift_reg[2:0];
      pair_limit_reg <= {1'b0, seg_ofs} + pair_take - seg_take;
    end
  end

  // Fine rotate and erasure fill
  reg [NSEG*Q-1:0] fine_next;
  always @(*) begin : fine_rotate
    integer i;
    for (i = 0; i < NSEG; i = i + 1) begin
      fine_next[i*Q+:Q] = (i[6:0] < limit_reg) ? coarse_reg[i+{29'd0, fine_reg}] : {Q{1'b0}};
    end
  end

  reg [NSEG*Q-1:0] pair_fine_next;
  always @(*) begin : pair_fine_rotate
    integer i;
    for (i = 0; i < NSEG; i = i + 1) begin
      pair_fine_next[i*Q+:Q] = (i[6:0] < pair_limit_reg) ? pair_coarse_reg[i+{29'd0, pair_fine_reg}] : {Q{1'b0}};
    end
  end

  reg stage2_valid_reg;
  reg stage2_half_reg;
  reg [ROW_SEL_W-1:0] stage2_row_reg;
  reg [1:0] stage2_seg_reg;
  reg stage2_band_done_reg;
  reg [1:0] stage2_lanes_reg;
  reg [NSEG*Q-1:0] stage2_data_reg;
  reg [NSEG*Q-1:0] stage2_odd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= emit;
      stage2_valid_reg <= stage1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (stage1_valid_reg) begin
      stage2_half_reg <= stage1_half_reg;
      stage2_row_reg <= stage1_row_reg;
      stage2_seg_reg <= stage1_seg_reg;
      stage2_band_done_reg <= stage1_band_done_reg;
      stage2_lanes_reg <= stage1_lanes_reg;
    end
    if (stage1_valid_reg && stage1_lanes_reg[0]) begin
      stage2_data_reg <= fine_next;
    end
    if (stage1_valid_reg && stage1_lanes_reg[1]) begin
      stage2_odd_reg <= stage1_pair_reg ? pair_fine_next : fine_next;
    end
  end

  assign seg_valid = {2{stage2_valid_reg}} & stage2_lanes_reg;
  assign seg_half = stage2_half_reg;
  assign seg_row = stage2_row_reg;
  assign seg_index = stage2_seg_reg;
  assign seg_data = stage2_data_reg;
  assign seg_data_odd = stage2_odd_reg;
  assign seg_band_done = stage2_valid_reg && stage2_band_done_reg;

endmodule
