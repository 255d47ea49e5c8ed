`include "ekt_defs.vh"

// Extractor of egress below m = 16. Rows of the band buffer are taken one at
// a time, shifted right by s_c and cut into chunks of up to 32 positions,
// and each chunk is appended to a 32-bit accumulator, so rows join with no
// gap. The soft unit moves the bytes of exported frames with the same enables.
module ekt_egress_chunk #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    prep,
    run,
    row_length,
    shift,
    export_frame,
    first_row,
    last_row,
    final_band,
    full,
    corr_done,
    status,
    out_full,
    rows,
    soft_read_word,
    soft_capture,
    soft_write,
    capture_half,
    capture_word,
    push,
    push_data,
    frame_done,
    release_valid,
    release_half,
    row_load,
    cursor_half,
    cursor_fresh,
    hard_acc,
    soft_acc,
    acc_fill,
    soft_row_load
);

  `include "ekt_params.vh"

  localparam integer LOG2M = $clog2(MPAR);
  localparam integer FIFO_W = SOFT_W + 2 + `EKT_ST_W;

  input wire clk;
  input wire rst_n;
  input wire prep;
  input wire run;

  input wire [6:0] row_length;
  input wire [`EKT_SHORT_W-1:0] shift;
  input wire export_frame;
  input wire [2*LOG2M-1:0] first_row;
  input wire [2*LOG2M-1:0] last_row;
  input wire [1:0] final_band;

  input wire [1:0] full;
  input wire corr_done;
  input wire [`EKT_ST_W-1:0] status;
  input wire out_full;
  input wire [2*MPAR*`EKT_N-1:0] rows;

  input wire [WORD_W-1:0] soft_read_word;
  input wire soft_capture;
  input wire soft_write;
  input wire capture_half;
  input wire [TILE_W-1:0] capture_word;

  output wire push;
  output wire [FIFO_W-1:0] push_data;
  output wire frame_done;
  output wire release_valid;
  output wire release_half;
  output wire row_load;
  output wire cursor_half;
  output wire cursor_fresh;
  output wire [OUT_W-1:0] hard_acc;
  output wire [SOFT_W-1:0] soft_acc;
  output wire [6:0] acc_fill;
  output wire soft_row_load;

  // Chunk counts of a row
  reg [1:0] chunk_last_reg;
  reg [5:0] tail_length_reg;

  always @(posedge clk) begin
    if (prep) begin
      chunk_last_reg  <= row_length[6:5] - (row_length[4:0] == 5'd0 ? 2'd1 : 2'd0);
      tail_length_reg <= (row_length[4:0] == 5'd0) ? 6'd32 : {1'b0, row_length[4:0]};
    end
  end

  // Extraction: row select, column shift, chunking
  reg x_fresh_reg;
  reg x_half_reg;
  reg [LOG2M-1:0] x_row_reg;
  reg row_valid_reg;
  reg row_frame_end_reg;
  reg [`EKT_N-1:0] row_bits_reg;
  reg chunk_valid_reg;
  reg chunk_frame_end_reg;
  reg [`EKT_N-1:0] shifted_reg;
  reg [1:0] chunk_reg;

  wire [LOG2M-1:0] x_row_first = first_row[x_half_reg*LOG2M+:LOG2M];
  wire [LOG2M-1:0] x_row_end = last_row[x_half_reg*LOG2M+:LOG2M];
  wire [LOG2M-1:0] x_row = x_fresh_reg ? x_row_first : x_row_reg;
  wire x_half_end = (x_row == x_row_end);
  wire x_frame_end = x_half_end && final_band[x_half_reg];

  reg flush_reg;
  wire chunk_frame_last = (chunk_reg == chunk_last_reg) && chunk_frame_end_reg;
  wire pack = chunk_valid_reg && !out_full && !flush_reg && (!chunk_frame_last || corr_done);
  wire chunk_row_end = pack && (chunk_reg == chunk_last_reg);
  wire chunk_load = !chunk_valid_reg || chunk_row_end;
  wire row_move = row_valid_reg && chunk_load;
  assign row_load = run && full[x_half_reg] && (!row_valid_reg || row_move);

  always @(posedge clk) begin
    if (!rst_n) begin
      x_fresh_reg <= 1'b1;
      x_half_reg <= 1'b0;
      x_row_reg <= {LOG2M{1'b0}};
      row_valid_reg <= 1'b0;
      chunk_valid_reg <= 1'b0;
      chunk_reg <= 2'd0;
    end else begin
      if (row_load) begin
        if (x_half_end) begin
          x_half_reg  <= !x_half_reg;
          x_fresh_reg <= 1'b1;
        end else begin
          x_fresh_reg <= 1'b0;
          x_row_reg   <= x_row + 1'b1;
        end
      end
      if (row_load) begin
        row_valid_reg <= 1'b1;
      end else if (row_move) begin
        row_valid_reg <= 1'b0;
      end
      if (row_move) begin
        chunk_valid_reg <= 1'b1;
        chunk_reg <= 2'd0;
      end else if (chunk_row_end) begin
        chunk_valid_reg <= 1'b0;
      end else if (pack) begin
        chunk_reg <= chunk_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (row_load) begin
      row_frame_end_reg <= x_frame_end;
    end
    if (row_move) begin
      chunk_frame_end_reg <= row_frame_end_reg;
    end
    if (row_load && !export_frame) begin
      row_bits_reg <= rows[{x_half_reg, x_row}*`EKT_N+:`EKT_N];
    end
    if (row_move && !export_frame) begin
      shifted_reg <= row_bits_reg >> shift;
    end
  end

  // Packing into 32-bit beats
  wire [5:0] chunk_length = (chunk_reg == chunk_last_reg) ? tail_length_reg : 6'd32;
  wire [OUT_W-1:0] chunk_mask = (chunk_length == 6'd32) ? {OUT_W{1'b1}} : ~({OUT_W{1'b1}} << chunk_length[4:0]);
  wire [OUT_W-1:0] chunk_bits = shifted_reg[chunk_reg*OUT_W+:OUT_W] & chunk_mask;

  reg [OUT_W-1:0] acc_reg;
  reg [4:0] acc_count_reg;
  wire [2*OUT_W-1:0] combined = {{OUT_W{1'b0}}, acc_reg} | ({{OUT_W{1'b0}}, chunk_bits} << acc_count_reg);
  wire [6:0] total = {2'b00, acc_count_reg} + {1'b0, chunk_length};


  // Beat push and accumulator
  wire flush_push = flush_reg && !out_full;
  wire pack_last = pack && chunk_frame_last && (total <= 7'd32);
  wire pack_carry = pack && !pack_last && (total >= 7'd32);
  wire pack_append = pack && !pack_last && (total < 7'd32);
  wire acc_clear = flush_push || pack_last;
  assign frame_done = acc_clear;
  assign push = acc_clear || pack_carry;

  wire [OUT_W-1:0] hard_beat = flush_reg ? acc_reg : combined[OUT_W-1:0];
  wire [SOFT_W-1:0] soft_beat;
  wire [SOFT_W-1:0] beat = export_frame ? soft_beat : {{(SOFT_W - OUT_W) {1'b0}}, hard_beat};
  wire [`EKT_ST_W-1:0] beat_user = frame_done ? status : {`EKT_ST_W{1'b0}};
  assign push_data = {export_frame, beat_user, frame_done, beat};

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_count_reg <= 5'd0;
      flush_reg <= 1'b0;
    end else begin
      if (acc_clear) begin
        acc_count_reg <= 5'd0;
      end else if (pack_carry || pack_append) begin
        acc_count_reg <= total[4:0];
      end
      if (flush_push) begin
        flush_reg <= 1'b0;
      end else if (pack_carry) begin
        flush_reg <= chunk_frame_last;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg <= {OUT_W{1'b0}};
    end else if (!export_frame) begin
      if (acc_clear) begin
        acc_reg <= {OUT_W{1'b0}};
      end else if (pack_carry) begin
        acc_reg <= combined[2*OUT_W-1:OUT_W];
      end else if (pack_append) begin
        acc_reg <= combined[OUT_W-1:0];
      end
    end
  end

  // Soft bytes of exported frames, moved by the same control
  assign soft_row_load = row_load && export_frame;
  wire soft_row_move = row_move && export_frame;

  ekt_egress_soft #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_soft (
      .clk(clk),
      .rst_n(rst_n),
      .read_word(soft_read_word),
      .capture_enable(soft_capture),
      .write_enable(soft_write),
      .write_half(capture_half),
      .write_word(capture_word),
      .row_load(soft_row_load),
      .row_half(x_half_reg),
      .row_index(x_row),
      .row_move(soft_row_move),
      .shift(shift),
      .chunk(chunk_reg),
      .chunk_length(chunk_length),
      .acc_count(acc_count_reg),
      .acc_clear(acc_clear && export_frame),
      .acc_carry(pack_carry && export_frame),
      .acc_append(pack_append && export_frame),
      .beat_from_acc(flush_reg),
      .beat(soft_beat),
      .acc(soft_acc)
  );

  assign release_valid = row_load && x_half_end;
  assign release_half = x_half_reg;
  assign cursor_half = x_half_reg;
  assign cursor_fresh = x_fresh_reg;
  assign hard_acc = acc_reg;
  assign acc_fill = {2'b00, acc_count_reg};

endmodule
