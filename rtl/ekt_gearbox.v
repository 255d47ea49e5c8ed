`include "ekt_defs.vh"

// Input gearbox of ingress. Beats of 32 packed samples enter a 96-sample ring,
// and each cycle one 32-column segment of a matrix row (columns 32b to 32b+31)
// is cut from it with a rotate and handed to the band buffer. Shortened columns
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
    beat_valid,
    beat_data,
    input_end,
    room,
    busy,
    half_full,
    seg_valid,
    seg_half,
    seg_row,
    seg_index,
    seg_data,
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
  input wire beat_valid;
  input wire [IN_DATA_W-1:0] beat_data;
  input wire input_end;
  output wire room;
  output wire busy;

  input wire [1:0] half_full;
  output wire seg_valid;
  output wire seg_half;
  output wire [ROW_SEL_W-1:0] seg_row;
  output wire [1:0] seg_index;
  output wire [`EKT_IN_SAMPLES*Q-1:0] seg_data;
  output wire seg_band_done;

  localparam integer NSEG = `EKT_IN_SAMPLES;
  localparam integer RING = 3 * NSEG;
  localparam [6:0] RING_SIZE = 7'd96;
  localparam integer COARSE = NSEG + 7;
  localparam [ROW_SEL_W-1:0] LAST_ROW_IN_BAND = {ROW_SEL_W{1'b1}};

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
  reg [6:0] row_reg;
  reg [1:0] seg_reg;
  reg half_reg;
  reg [5:0] first_ofs_reg;
  reg [5:0] second_ofs_reg;
  reg first_seg_reg;

  // Segment geometry
  wire [5:0] seg_ofs = (seg_reg == 2'd0) ? first_ofs_reg : (seg_reg == 2'd1) ? second_ofs_reg : 6'd0;
  wire [6:0] seg_need = 7'd32 - {1'b0, seg_ofs};
  wire [6:0] seg_take = (cnt_reg < seg_need) ? cnt_reg : seg_need;
  wire emit = active_reg && !half_full[half_reg] && (cnt_reg >= seg_need || ended_reg);
  wire last_seg = (seg_reg == 2'd3);
  wire band_done = last_seg && (row_reg[ROW_SEL_W-1:0] == LAST_ROW_IN_BAND);
  wire frame_done = last_seg && (row_reg == 7'd127);
  wire [6:0] rp_sum = rp_reg + seg_need;
  wire [6:0] rp_next = (rp_sum >= RING_SIZE) ? rp_sum - RING_SIZE : rp_sum;
  wire [6:0] shift = (rp_reg < {1'b0, seg_ofs}) ? rp_reg + RING_SIZE - {1'b0, seg_ofs} : rp_reg - {1'b0, seg_ofs};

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
      row_reg <= 7'd0;
      seg_reg <= 2'd0;
      half_reg <= 1'b0;
      first_ofs_reg <= 6'd0;
      second_ofs_reg <= 6'd0;
      first_seg_reg <= 1'b0;
    end else begin
      if (beat_valid) begin
        wp_reg <= (wp_reg == 2'd2) ? 2'd0 : wp_reg + 1'b1;
      end
      if (emit) begin
        rp_reg <= rp_next;
      end
      cnt_reg <= cnt_reg - (emit ? seg_take : 7'd0) + (beat_valid ? 7'd32 : 7'd0);

      if (input_end) begin
        ended_reg <= 1'b1;
      end

      if (start) begin
        active_reg <= 1'b1;
        row_reg <= {1'b0, start_srow};
        first_seg_reg <= (start_scol >= 6'd32);
        seg_reg <= {1'b0, start_scol >= 6'd32};
        first_ofs_reg <= (start_scol >= 6'd32) ? 6'd32 : start_scol;
        second_ofs_reg <= (start_scol > 6'd32) ? start_scol - 6'd32 : 6'd0;
      end else if (emit) begin
        if (last_seg) begin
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

  // A third of the ring must be free, because beats are written whole.
  assign room = (cnt_reg <= 7'd64);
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
      stage1_seg_reg <= seg_reg;
      stage1_band_done_reg <= band_done;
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

  reg stage2_valid_reg;
  reg stage2_half_reg;
  reg [ROW_SEL_W-1:0] stage2_row_reg;
  reg [1:0] stage2_seg_reg;
  reg stage2_band_done_reg;
  reg [NSEG*Q-1:0] stage2_data_reg;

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
      stage2_data_reg <= fine_next;
    end
  end

  assign seg_valid = stage2_valid_reg;
  assign seg_half = stage2_half_reg;
  assign seg_row = stage2_row_reg;
  assign seg_index = stage2_seg_reg;
  assign seg_data = stage2_data_reg;
  assign seg_band_done = stage2_valid_reg && stage2_band_done_reg;

endmodule
