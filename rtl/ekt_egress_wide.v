`include "ekt_defs.vh"

// Extractor of egress at m = 16. A cursor walks the information rows of the
// two band buffer halves, and every cycle it takes the next positions of the
// frame, up to a whole 64-position beat, from the end of one row and the
// start of the next, which may lie in the other half. Each take becomes a
// record that selects both rows, shifts each segment out of its row and
// merges them into the beat in three register stages. The soft unit under
// it follows the same records with bytes.
module ekt_egress_wide #(
    parameter integer MPAR = 16,
    parameter integer LLR_WIDTH = 5,
    parameter integer QUEUE_DEPTH = 5
) (
    clk,
    rst_n,
    run,
    prep,
    k_value,
    row_length,
    shift,
    export_frame,
    first_row,
    last_row,
    final_band,
    full,
    corr_done,
    status,
    queue_count,
    rows,
    soft_read_word,
    soft_capture,
    soft_write,
    capture_half,
    capture_word,
    issue,
    cursor_half,
    cursor_fresh,
    release_valid,
    release_half,
    frame_done,
    push,
    push_data,
    acc,
    acc_fill,
    acc_export,
    soft_acc,
    soft_row_load,
    busy
);

  `include "ekt_params.vh"

  localparam integer LOG2M = $clog2(MPAR);
  localparam integer SELECT_W = LOG2M + 1;
  localparam integer COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam integer POS_W = 7;
  localparam integer ROW_BITS = `EKT_N;
  localparam integer BEAT_VALUE = OUT_W;
  localparam [POS_W-1:0] BEAT = BEAT_VALUE[POS_W-1:0];
  localparam integer DEPTH_VALUE = QUEUE_DEPTH;
  localparam [COUNT_W:0] QUEUE_LIMIT = DEPTH_VALUE[COUNT_W:0];
  localparam integer FIFO_W = SOFT_W + 2 + `EKT_ST_W;

  input wire clk;
  input wire rst_n;
  input wire run;
  input wire prep;

  input wire [POS_W-1:0] k_value;
  input wire [POS_W-1:0] row_length;
  input wire [`EKT_SHORT_W-1:0] shift;
  input wire export_frame;
  input wire [2*LOG2M-1:0] first_row;
  input wire [2*LOG2M-1:0] last_row;
  input wire [1:0] final_band;

  input wire [1:0] full;
  input wire corr_done;
  input wire [`EKT_ST_W-1:0] status;
  input wire [COUNT_W-1:0] queue_count;
  input wire [2*MPAR*ROW_BITS-1:0] rows;

  input wire [WORD_W-1:0] soft_read_word;
  input wire soft_capture;
  input wire soft_write;
  input wire capture_half;
  input wire [TILE_W-1:0] capture_word;

  output wire issue;
  output wire cursor_half;
  output wire cursor_fresh;
  output wire release_valid;
  output wire release_half;
  output wire frame_done;

  output wire push;
  output wire [FIFO_W-1:0] push_data;
  output wire [OUT_W-1:0] acc;
  output wire [POS_W-1:0] acc_fill;
  output wire acc_export;
  output wire [SOFT_W-1:0] soft_acc;
  output wire soft_row_load;
  output wire busy;

  // Cursor. Row A holds the next position and row B is the row after it.
  // Half O is the half that the cursor is not in.
  reg cursor_half_reg;
  reg cursor_fresh_reg;
  reg [LOG2M-1:0] cursor_row_reg;
  reg [POS_W-1:0] rem_reg;
  reg [POS_W-1:0] space_reg;
  reg [POS_W-1:0] length_reg;

  wire half_a = cursor_half_reg;
  wire half_o = !cursor_half_reg;
  wire [LOG2M-1:0] first_a = first_row[half_a*LOG2M+:LOG2M];
  wire [LOG2M-1:0] first_o = first_row[half_o*LOG2M+:LOG2M];
  wire [LOG2M-1:0] last_a = last_row[half_a*LOG2M+:LOG2M];
  wire [LOG2M-1:0] last_o = last_row[half_o*LOG2M+:LOG2M];
  wire [LOG2M-1:0] row_a = cursor_fresh_reg ? first_a : cursor_row_reg;
  wire [LOG2M-1:0] row_a_next = row_a + 1'b1;
  wire [POS_W-1:0] rem_a = cursor_fresh_reg ? length_reg : rem_reg;
  wire a_half_end = (row_a == last_a);
  wire a_frame_end = a_half_end && final_band[half_a];

  wire b_other = a_half_end;
  wire half_b = b_other ? half_o : half_a;
  wire [LOG2M-1:0] row_b = b_other ? first_o : row_a_next;
  wire [LOG2M-1:0] row_b_next = row_b + 1'b1;
  wire b_half_end = b_other ? (first_o == last_o) : (row_a_next == last_a);
  wire b_frame_end = b_half_end && final_band[half_b];
  wire b_ready = !b_other || full[half_o];

  // Positions taken, up to the space left in the beat. A row B that is the
  // only row of the other half is never taken whole together with A, so
  // that one take never releases both halves.
  wire [POS_W-1:0] space = space_reg;
  wire a_fills = (rem_a >= space);
  wire [POS_W-1:0] gap = space - rem_a;
  wire [POS_W-1:0] gap_after_b = gap - length_reg;
  wire b_partial = (length_reg > gap);
  wire a_rest = !a_fills && !a_frame_end;
  wire a_alone = a_rest && (!b_ready || (!b_partial && b_other && b_half_end));
  wire b_part = a_rest && !a_alone && b_partial;
  wire b_whole = a_rest && !a_alone && !b_partial;
  wire a_done = a_fills ? (rem_a == space) : 1'b1;

  wire [POS_W-1:0] count_a = a_fills ? space : rem_a;
  wire [POS_W-1:0] count_b = b_part ? gap : b_whole ? length_reg : {POS_W{1'b0}};
  wire take_push = a_fills || a_frame_end || b_part || (b_whole && (gap_after_b == 0 || b_frame_end));
  wire take_last = (a_frame_end && a_done) || (b_whole && b_frame_end);
  wire [POS_W-1:0] space_next = take_push ? BEAT : a_alone ? gap : gap_after_b;

  // Queue room for every beat still in the pipeline and this one
  reg select_valid_reg;
  reg select_push_reg;
  reg segment_valid_reg;
  reg segment_push_reg;
  reg merge_valid_reg;
  reg merge_push_reg;
  wire [COUNT_W:0] pending = {1'b0, queue_count} + {{COUNT_W{1'b0}}, select_valid_reg && select_push_reg} +
      {{COUNT_W{1'b0}}, segment_valid_reg && segment_push_reg} + {{COUNT_W{1'b0}}, merge_valid_reg && merge_push_reg};
  wire room = (pending < QUEUE_LIMIT);

  assign issue = run && full[half_a] && room && (!take_last || corr_done);

  // Cursor moves to the row after A, into B or past B
  wire move_a = a_done && !b_part && !b_whole;
  wire leave_half = (move_a && a_half_end) || ((b_part || b_whole) && b_other) || (b_whole && b_half_end);

  always @(posedge clk) begin
    if (prep) begin
      length_reg <= row_length;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cursor_half_reg <= 1'b0;
      cursor_fresh_reg <= 1'b1;
      cursor_row_reg <= {LOG2M{1'b0}};
      rem_reg <= {POS_W{1'b0}};
      space_reg <= BEAT;
    end else if (issue) begin
      space_reg <= space_next;
      if (!a_done) begin
        cursor_fresh_reg <= 1'b0;
        cursor_row_reg <= row_a;
        rem_reg <= rem_a - space;
      end else if (move_a) begin
        if (a_half_end) begin
          cursor_half_reg  <= half_o;
          cursor_fresh_reg <= 1'b1;
        end else begin
          cursor_fresh_reg <= 1'b0;
          cursor_row_reg <= row_a_next;
          rem_reg <= length_reg;
        end
      end else if (b_part) begin
        cursor_half_reg <= half_b;
        cursor_fresh_reg <= 1'b0;
        cursor_row_reg <= row_b;
        rem_reg <= length_reg - gap;
      end else if (b_half_end) begin
        cursor_half_reg  <= !half_b;
        cursor_fresh_reg <= 1'b1;
      end else begin
        cursor_half_reg <= half_b;
        cursor_fresh_reg <= 1'b0;
        cursor_row_reg <= row_b_next;
        rem_reg <= length_reg;
      end
    end
  end

  assign cursor_half = cursor_half_reg;
  assign cursor_fresh = cursor_fresh_reg;
  assign release_valid = issue && leave_half;
  assign release_half = half_a;
  assign frame_done = issue && take_last;

  // Select stage record. The shifts, export flag and status travel with it
  // because the next frame can be taken before the record reaches the queue.
  reg [SELECT_W-1:0] select_a_reg;
  reg [SELECT_W-1:0] select_b_reg;
  reg [POS_W-1:0] select_shift_a_reg;
  reg [POS_W-1:0] select_shift_b_reg;
  reg [POS_W-1:0] select_count_a_reg;
  reg [POS_W-1:0] select_count_b_reg;
  reg [POS_W-1:0] select_space_reg;
  reg select_last_reg;
  reg select_export_reg;
  reg [`EKT_ST_W-1:0] select_user_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      select_valid_reg <= 1'b0;
    end else begin
      select_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      select_a_reg <= {half_a, row_a};
      select_b_reg <= {half_b, row_b};
      select_shift_a_reg <= k_value - rem_a;
      select_shift_b_reg <= {1'b0, shift};
      select_count_a_reg <= count_a;
      select_count_b_reg <= count_b;
      select_space_reg <= space;
      select_push_reg <= take_push;
      select_last_reg <= take_last;
      select_export_reg <= export_frame;
      select_user_reg <= take_last ? status : {`EKT_ST_W{1'b0}};
    end
  end

  // Both rows of a take
  reg [ROW_BITS-1:0] row_a_reg;
  reg [ROW_BITS-1:0] row_b_reg;
  reg [POS_W-1:0] segment_shift_a_reg;
  reg [POS_W-1:0] segment_shift_b_reg;
  reg [POS_W-1:0] segment_count_a_reg;
  reg [POS_W-1:0] segment_count_b_reg;
  reg [POS_W-1:0] segment_fill_reg;
  reg segment_last_reg;
  reg segment_export_reg;
  reg [`EKT_ST_W-1:0] segment_user_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      segment_valid_reg <= 1'b0;
    end else begin
      segment_valid_reg <= select_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (select_valid_reg) begin
      segment_shift_a_reg <= select_shift_a_reg;
      segment_shift_b_reg <= select_shift_b_reg;
      segment_count_a_reg <= select_count_a_reg;
      segment_count_b_reg <= select_count_b_reg;
      segment_fill_reg <= BEAT - select_space_reg;
      segment_push_reg <= select_push_reg;
      segment_last_reg <= select_last_reg;
      segment_export_reg <= select_export_reg;
      segment_user_reg <= select_user_reg;
    end
    if (select_valid_reg && !select_export_reg) begin
      row_a_reg <= rows[select_a_reg*ROW_BITS+:ROW_BITS];
      row_b_reg <= rows[select_b_reg*ROW_BITS+:ROW_BITS];
    end
  end

  // Each segment shifted down and cut to its count. Only the low beat of each
  // shifted row is kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROW_BITS-1:0] row_a_shifted = row_a_reg >> segment_shift_a_reg;
  wire [ROW_BITS-1:0] row_b_shifted = row_b_reg >> segment_shift_b_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] keep_a = ~({OUT_W{1'b1}} << segment_count_a_reg);
  wire [OUT_W-1:0] keep_b = ~({OUT_W{1'b1}} << segment_count_b_reg);
  reg [OUT_W-1:0] segment_a_reg;
  reg [OUT_W-1:0] segment_b_reg;
  reg [POS_W-1:0] merge_fill_reg;
  reg [POS_W-1:0] merge_fill_a_reg;
  reg [POS_W-1:0] merge_fill_end_reg;
  reg merge_last_reg;
  reg merge_export_reg;
  reg [`EKT_ST_W-1:0] merge_user_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      merge_valid_reg <= 1'b0;
    end else begin
      merge_valid_reg <= segment_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (segment_valid_reg) begin
      merge_fill_reg <= segment_fill_reg;
      merge_fill_a_reg <= segment_fill_reg + segment_count_a_reg;
      merge_fill_end_reg <= segment_push_reg ? {POS_W{1'b0}} :
          segment_fill_reg + segment_count_a_reg + segment_count_b_reg;
      merge_push_reg <= segment_push_reg;
      merge_last_reg <= segment_last_reg;
      merge_export_reg <= segment_export_reg;
      merge_user_reg <= segment_user_reg;
    end
    if (segment_valid_reg && !segment_export_reg) begin
      segment_a_reg <= row_a_shifted[OUT_W-1:0] & keep_a;
      segment_b_reg <= row_b_shifted[OUT_W-1:0] & keep_b;
    end
  end

  // The accumulator holds the positions of a beat that one take could not
  // fill, which happens only for rows under 64 positions.
  reg [OUT_W-1:0] acc_reg;
  reg [POS_W-1:0] acc_fill_reg;
  reg acc_export_reg;
  wire [OUT_W-1:0] merged = acc_reg | (segment_a_reg << merge_fill_reg) | (segment_b_reg << merge_fill_a_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg <= {OUT_W{1'b0}};
    end else if (merge_valid_reg && !merge_export_reg) begin
      acc_reg <= merge_push_reg ? {OUT_W{1'b0}} : merged;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_fill_reg   <= {POS_W{1'b0}};
      acc_export_reg <= 1'b0;
    end else if (merge_valid_reg) begin
      acc_fill_reg   <= merge_fill_end_reg;
      acc_export_reg <= merge_export_reg;
    end
  end

  // Soft bytes of exported frames, moved by the same records
  wire [SOFT_W-1:0] soft_beat;

  assign soft_row_load = issue && export_frame;

  ekt_egress_wide_soft #(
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
      .select_valid(select_valid_reg && select_export_reg),
      .select_a(select_a_reg),
      .select_b(select_b_reg),
      .segment_valid(segment_valid_reg && segment_export_reg),
      .shift_a(segment_shift_a_reg),
      .shift_b(segment_shift_b_reg),
      .count_a(segment_count_a_reg),
      .count_b(segment_count_b_reg),
      .merge_valid(merge_valid_reg && merge_export_reg),
      .fill(merge_fill_reg),
      .fill_a(merge_fill_a_reg),
      .merge_push(merge_push_reg),
      .beat(soft_beat),
      .acc(soft_acc)
  );

  // Queue entry: port bit, TUSER, TLAST and the beat of its stream
  assign push = merge_valid_reg && merge_push_reg;
  assign push_data = {
    merge_export_reg,
    merge_user_reg,
    merge_last_reg,
    merge_export_reg ? soft_beat : {{(SOFT_W - OUT_W) {1'b0}}, merged}
  };
  assign acc = acc_reg;
  assign acc_fill = acc_fill_reg;
  assign acc_export = acc_export_reg;
  assign busy = select_valid_reg || segment_valid_reg || merge_valid_reg;

endmodule
