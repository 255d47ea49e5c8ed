// Stream handshakes, row queue, snapshot, idle registers, stage loads and frame count of ekt_encoder's
// square path, and the cube path and frame order
`include "ekt_defs.vh"

module ekt_encoder_checker #(
    parameter int QUEUE_DEPTH = 4,
    parameter int MPAR = 8,
    // Register groups, in the order the bind concatenates them
    localparam int BEAT_W = `EKT_ENC_IN_W_M(MPAR),
    localparam int CODED_W = `EKT_ENC_OUT_W_M(MPAR),
    localparam int BITS_W = $clog2(BEAT_W + 1),
    localparam int ROW_W = `EKT_N,
    localparam int CHECK_MAX = 21,
    localparam int QUEUE_W = ROW_W + 8 + 1,
    localparam int INPUT_STATE_W = `EKT_CODE_W + `EKT_SHORT_W + 3 * 7 + 1,
    localparam int SPLIT_STATE_W = BEAT_W + 2,
    localparam int BEAT_STATE_W = BEAT_W + 2 + BITS_W + 7 + 3 + `EKT_CODE_W + `EKT_SHORT_W,
    localparam int INFO_STATE_W = ROW_W + 3 + `EKT_CODE_W + `EKT_SHORT_W,
    localparam int CODED_STATE_W = ROW_W + 3 + `EKT_CODE_W + 8,
    localparam int COLUMN_STATE_W = ROW_W * (CHECK_MAX + 1),
    localparam int SNAPSHOT_STATE_W = COLUMN_STATE_W + 8 + 1
) (
    input logic clk,
    input logic rst_n,
    input logic s_tvalid,
    input logic s_tready,
    input logic m_tvalid,
    input logic m_tready,
    input logic [CODED_W-1:0] m_tdata,
    input logic m_tlast,
    input logic m_tuser,
    input logic [1:0] in_state,
    input logic [6:0] offset,
    input logic [6:0] frame_width,
    input logic [6:0] rows_left,
    input logic advance,
    input logic coded_valid,
    input logic coded_last,
    input logic [`EKT_CODE_W-1:0] coded_code,
    input logic row_accept,
    input logic queue_full,
    input logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input logic queue_empty,
    input logic queue_pop,
    input logic snap_busy,
    input logic parity_pop,
    input logic source_parity,
    input logic beat_valid,
    input logic beat_end,
    input logic info_valid,
    input logic out_valid,
    input logic split,
    input logic [INPUT_STATE_W-1:0] input_state,
    input logic [SPLIT_STATE_W-1:0] split_state,
    input logic [BEAT_STATE_W-1:0] beat_state,
    input logic [ROW_W-1:0] row_state,
    input logic [INFO_STATE_W-1:0] info_state,
    input logic [CODED_STATE_W-1:0] coded_state,
    input logic [QUEUE_W-1:0] queue_storage[QUEUE_DEPTH],
    input logic [COLUMN_STATE_W-1:0] column_state,
    input logic [SNAPSHOT_STATE_W-1:0] snapshot_state
);

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_FILL = 2'd2;
  localparam logic [1:0] ST_DROP = 2'd3;
  // Rows of the smallest frame before its last one
  localparam int MIN_ROWS_BEFORE_LAST = 57;
  // Rows ahead of the one being assembled that the path holds before any
  // beat of their frame leaves: information and coded row, queue, gearbox.
  // The 128-bit gearbox holds 383 bits, which touch at most 6 rows of 80.
  localparam int GEARBOX_ROWS = (CODED_W > 32) ? 6 : 1;
  localparam int ROWS_HELD = QUEUE_DEPTH + 2 + GEARBOX_ROWS;
  // While ROWS_HELD is short of a frame, a frame's input ends only after its
  // first beat has left, so the path holds the frame leaving and the one
  // coming in. A queue of up to about two frames holds one more, whose last
  // row may wait for the snapshot.
  localparam int MAX_IN_FLIGHT = (ROWS_HELD < MIN_ROWS_BEFORE_LAST) ? 2 : 3;

  initial
    assert (ROWS_HELD < 2 * MIN_ROWS_BEFORE_LAST)
    else $fatal(1, "no frame bound derived for QUEUE_DEPTH %0d", QUEUE_DEPTH);

  // Parity rows of a frame, the code's check rows and the overall parity row
  function automatic logic [4:0] parity_rows(logic [`EKT_CODE_W-1:0] code);
    case (code)
      `EKT_CODE_T2: return 5'd15;
      `EKT_CODE_T1: return 5'd8;
      default: return 5'd22;
    endcase
  endfunction

  // Nothing moves while in reset
  a_no_input_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_tready);
  a_no_output_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_tvalid);

  // Output payload held under backpressure
  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && !m_tready |=> m_tvalid && $stable(
      m_tdata
  ) && $stable(
      m_tlast
  ) && $stable(
      m_tuser
  ));
  a_user_on_last_only :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tlast |-> !m_tuser);

  // Input gearbox position stays inside the frame
  a_offset_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_state != ST_IDLE && in_state != ST_DROP |-> offset < frame_width && rows_left != 7'd0);

  // The pipeline stops only for a coded row that cannot leave
  a_stall_reason :
  assert property (@(posedge clk) disable iff (!rst_n) !advance |-> coded_valid && !row_accept);

  // Row queue and snapshot
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) row_accept |-> !queue_full || queue_pop);
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count) <= QUEUE_DEPTH);
  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !queue_empty);
  a_snapshot_free_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) row_accept && coded_last |-> !snap_busy);
  // A queue too short to hold a frame's earlier rows never makes the last row wait
  a_no_snapshot_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      QUEUE_DEPTH < MIN_ROWS_BEFORE_LAST && coded_valid && coded_last |-> !snap_busy);
  a_parity_from_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) source_parity |-> snap_busy);
  a_parity_pop_busy :
  assert property (@(posedge clk) disable iff (!rst_n) parity_pop |-> snap_busy);

  // Data registers hold while their stage is idle. Together these mean that
  // an encoder with no frame inside and no input beat toggles none of them.
  logic input_transfer;
  logic fill_beat;
  logic rest_beat;
  logic beat_moves;
  logic snap_moves;
  logic [QUEUE_DEPTH*QUEUE_W-1:0] queue_flat;

  assign input_transfer = s_tvalid && s_tready;
  assign fill_beat = (in_state == ST_FILL) && !split && advance;
  assign rest_beat = split && advance;
  assign beat_moves = beat_valid && advance;
  assign snap_moves = (row_accept && coded_last) || parity_pop;

  for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_queue_flat
    assign queue_flat[entry*QUEUE_W+:QUEUE_W] = queue_storage[entry];
  end

  a_input_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !input_transfer && !fill_beat |=> $stable(
      input_state
  ));
  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !input_transfer && !fill_beat && !rest_beat |=> $stable(
      beat_state
  ));
  a_split_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(input_transfer || fill_beat) || split |=> $stable(
      split_state
  ));
  a_row_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_moves |=> $stable(row_state));
  a_info_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_moves && beat_end) |=> $stable(
      info_state
  ));
  a_coded_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(info_valid && advance) |=> $stable(
      coded_state
  ));
  a_queue_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !row_accept |=> $stable(queue_flat));
  a_column_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !row_accept |=> $stable(column_state));
  a_snapshot_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !snap_moves |=> $stable(snapshot_state));

  // A beat that ends two rows is passed on in two cycles. Only a beat with
  // room for a whole row after the current row's end can do so, and the input
  // waits while its rest goes.
  int row_room;

  assign row_room = BEAT_W - int'(frame_width) + int'(offset);

  a_split_from_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(split) |-> $past(input_transfer || fill_beat) && $past(row_room) >= int'($past(frame_width)));
  a_split_one_rest :
  assert property (@(posedge clk) disable iff (!rst_n) split && advance |=> !split);
  a_split_holds_input :
  assert property (@(posedge clk) disable iff (!rst_n) split && in_state != ST_DROP |-> !s_tready);
  a_split_short_rows :
  assert property (@(posedge clk) disable iff (!rst_n) split |-> int'(frame_width) < BEAT_W);

  // Stage contents from the handshakes alone
  // The valid bits and the parity rows left are rebuilt here from the input
  // beats, the pipeline advance and the snapshot pops, and the design's own
  // must agree with them.
  logic beat_take;
  logic beat_full;
  logic info_full;
  logic coded_full;
  logic snap_take;
  logic [4:0] parity_left;
  logic output_free_before;

  assign beat_take = (input_transfer && in_state != ST_DROP) || fill_beat || rest_beat;
  assign snap_take = coded_full && advance && coded_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_full   <= 1'b0;
      info_full   <= 1'b0;
      coded_full  <= 1'b0;
      parity_left <= 5'd0;
    end else begin
      if (advance) begin
        beat_full  <= beat_take;
        info_full  <= beat_full && beat_end;
        coded_full <= info_full;
      end
      if (snap_take) begin
        parity_left <= parity_rows(coded_code);
      end else if (parity_pop) begin
        parity_left <= parity_left - 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    output_free_before <= rst_n && (!out_valid || m_tready);
  end

  a_stage_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid == beat_full && info_valid == info_full && coded_valid == coded_full);
  a_snapshot_rows :
  assert property (@(posedge clk) disable iff (!rst_n) snap_busy == (parity_left != 5'd0));

  // Stage loads
  // Each cover counts the cycles in which a group of data registers must
  // take a new value. The coverage report bounds the cycles in which the
  // RTL's enable of each register is high by these counts, which catches a
  // register that reloads the value it already holds. Reset cycles are left
  // out here and allowed for there, because the data registers have no reset.
  c_enc_first_beat :
  cover property (@(posedge clk) disable iff (!rst_n) input_transfer && in_state == ST_IDLE);
  c_enc_beat_take :
  cover property (@(posedge clk) disable iff (!rst_n) beat_take);
  c_enc_row_take :
  cover property (@(posedge clk) disable iff (!rst_n) beat_full && advance);
  c_enc_row_done :
  cover property (@(posedge clk) disable iff (!rst_n) beat_full && beat_end && advance);
  c_enc_coded_take :
  cover property (@(posedge clk) disable iff (!rst_n) info_full && advance);
  c_enc_queue_take :
  cover property (@(posedge clk) disable iff (!rst_n) coded_full && advance);
  c_enc_snap_load :
  cover property (@(posedge clk) disable iff (!rst_n) snap_take);
  c_enc_snap_shift :
  cover property (@(posedge clk) disable iff (!rst_n) parity_pop && parity_left != 5'd1);
  c_enc_split :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(split));
  c_enc_gearbox_take :
  cover property (@(posedge clk) disable iff (!rst_n) queue_pop || parity_pop);
  // Counted a cycle late, when the output register shows the beat it took
  c_enc_output_take :
  cover property (@(posedge clk) output_free_before && out_valid);
  c_enc_reset_cycle :
  cover property (@(posedge clk) !rst_n);

  // Frames leave no faster than they came, and only a few are held
  int frames_in;
  int frames_out;

  always @(posedge clk) begin
    if (!rst_n) begin
      frames_in  <= 0;
      frames_out <= 0;
    end else begin
      if (s_tvalid && s_tready && in_state == ST_IDLE) frames_in <= frames_in + 1;
      if (m_tvalid && m_tready && m_tlast) frames_out <= frames_out + 1;
    end
  end

  a_frame_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      frames_out <= frames_in && frames_in - frames_out <= MAX_IN_FLIGHT);
  a_no_output_without_frame :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> frames_out < frames_in);

endmodule

bind ekt_encoder ekt_encoder_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .MPAR(MPAR)
) u_encoder_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_tvalid(square_valid),
    .s_tready(in_ready),
    .m_tvalid(square_out_valid),
    .m_tready(square_out_ready),
    .m_tdata(square_out_data),
    .m_tlast(square_out_last),
    .m_tuser(square_out_user),
    .in_state(in_state_reg),
    .offset(offset_reg),
    .frame_width(frame_width_reg),
    .rows_left(rows_left_reg),
    .advance(advance),
    .coded_valid(coded_valid_reg),
    .coded_last(coded_last_reg),
    .coded_code(coded_code_reg),
    .row_accept(row_accept),
    .queue_full(queue_full),
    .queue_count(queue_count),
    .queue_empty(queue_empty),
    .queue_pop(queue_pop),
    .snap_busy(snap_busy),
    .parity_pop(parity_pop),
    .source_parity(g_output.u_output.source_parity_reg),
    .beat_valid(beat_valid_reg),
    .beat_end(beat_end_reg),
    .info_valid(info_valid_reg),
    .out_valid(g_output.u_output.out_valid_reg),
    .split(split_reg),
    .input_state({
      frame_code_reg, frame_scol_reg, frame_width_reg, offset_reg, rows_left_reg, row_zero_reg
    }),
    .split_state({rest_data_reg, rest_last_reg, rest_lenerr_reg}),
    .beat_state({
      beat_data_reg,
      beat_start_reg,
      beat_end_reg,
      beat_bits_reg,
      beat_place_reg,
      beat_row_zero_reg,
      beat_last_reg,
      beat_lenerr_reg,
      beat_code_reg,
      beat_scol_reg
    }),
    .row_state(row_reg),
    .info_state({
      info_row_reg, info_row_zero_reg, info_last_reg, info_lenerr_reg, info_code_reg, info_scol_reg
    }),
    .coded_state({
      coded_row_reg,
      coded_row_zero_reg,
      coded_last_reg,
      coded_lenerr_reg,
      coded_code_reg,
      coded_width_reg
    }),
    .queue_storage(u_row_queue.mem_reg),
    .column_state({u_columns.check_reg, u_columns.parity_reg}),
    .snapshot_state({
      u_columns.snap_check_reg,
      u_columns.snap_parity_reg,
      u_columns.snap_width_reg,
      u_columns.snap_lenerr_reg
    })
);

// Held rows and output register of the 32-bit gearbox
module ekt_enc_output_checker #(
    localparam int ROW_W = `EKT_N,
    localparam int GEARBOX_STATE_W = ROW_W + 1 + 7 + 8 + 1,
    localparam int OUTPUT_STATE_W = `EKT_OUT_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic m_tvalid,
    input logic m_tready,
    input logic queue_pop,
    input logic parity_pop,
    input logic cur_valid,
    input logic [GEARBOX_STATE_W-1:0] gearbox_state,
    input logic [OUTPUT_STATE_W-1:0] output_state
);

  logic gearbox_moves;

  assign gearbox_moves = queue_pop || parity_pop || (cur_valid && (!m_tvalid || m_tready));

  a_gearbox_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !gearbox_moves |=> $stable(gearbox_state));
  a_output_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cur_valid && (!m_tvalid || m_tready)) |=> $stable(
      output_state
  ));

endmodule

bind ekt_enc_output ekt_enc_output_checker u_output_checker (
    .clk(clk),
    .rst_n(rst_n),
    .m_tvalid(m_enc_axis_tvalid),
    .m_tready(m_enc_axis_tready),
    .queue_pop(queue_pop),
    .parity_pop(parity_pop),
    .cur_valid(cur_valid_reg),
    .gearbox_state({cur_row_reg, cur_lenerr_reg, cur_offset_reg, cur_left_reg, cur_last_reg}),
    .output_state({out_data_reg, out_last_reg, out_user_reg})
);

// Bit buffer and output register of the 128-bit gearbox
module ekt_enc_output_wide_checker #(
    parameter int BEAT_W = 128,
    localparam int ROW_W = `EKT_N,
    localparam int BUFFER_W = 2 * BEAT_W,
    localparam int FILL_W = $clog2(BUFFER_W)
) (
    input logic clk,
    input logic rst_n,
    input logic m_tvalid,
    input logic m_tready,
    input logic m_tlast,
    input logic queue_pop,
    input logic parity_pop,
    input logic [ROW_W-1:0] head_row,
    input logic [7:0] head_width,
    input logic [BUFFER_W-1:0] buffer,
    input logic [FILL_W-1:0] fill,
    input logic frame_end,
    input logic [BEAT_W+1:0] output_state
);

  logic take;
  logic send;

  assign take = queue_pop || parity_pop;
  assign send = (fill >= FILL_W'(BEAT_W) || (frame_end && fill != '0)) && (!m_tvalid || m_tready);

  // Bits above a row's width and above the fill level are zero, so rows and
  // beats are joined with an OR and the last beat needs no mask
  a_row_zero_above_width :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> (head_row >> head_width) == '0);
  a_row_width :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> head_width >= 8'd80 && head_width <= 8'd128);
  a_zero_above_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill != '0 |-> (buffer >> fill) == '0);
  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> int'(fill) - (send ? BEAT_W : 0) + int'(head_width) < BUFFER_W);
  a_no_take_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) take && frame_end |-> send && fill <= FILL_W'(BEAT_W));

  // Register loads
  a_buffer_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !take && !send |=> $stable(buffer) && $stable(fill));
  a_output_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !send |=> $stable(output_state));
  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      send |=> m_tlast == ($past(frame_end) && $past(fill) <= FILL_W'(BEAT_W)));

  c_enc_wide_three_rows :
  cover property (@(posedge clk) disable iff (!rst_n) take && fill != '0 && fill < FILL_W'(BEAT_W - 80));
  c_enc_wide_stalled_full :
  cover property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready && fill > FILL_W'(BEAT_W));

endmodule

bind ekt_enc_output_wide ekt_enc_output_wide_checker #(
    .BEAT_W(BEAT_W)
) u_output_checker (
    .clk(clk),
    .rst_n(rst_n),
    .m_tvalid(m_enc_axis_tvalid),
    .m_tready(m_enc_axis_tready),
    .m_tlast(m_enc_axis_tlast),
    .queue_pop(queue_pop),
    .parity_pop(parity_pop),
    .head_row(head_row),
    .head_width(head_width),
    .buffer(buffer_reg),
    .fill(fill_reg),
    .frame_end(end_reg),
    .output_state({out_data_reg, out_last_reg, out_user_reg})
);

// Word count and payload of the cube path's widener
module ekt_enc_widen_checker #(
    parameter int IN_W  = 32,
    parameter int OUT_W = 128
) (
    input logic clk,
    input logic rst_n,
    input logic s_tvalid,
    input logic s_tready,
    input logic s_tlast,
    input logic m_tvalid,
    input logic m_tready,
    input logic [OUT_W-1:0] m_tdata,
    input logic m_tlast,
    input logic m_tuser
);

  localparam int WORDS = OUT_W / IN_W;

  int unsigned words;

  always_ff @(posedge clk) begin
    if (!rst_n) words <= 0;
    else if (s_tvalid && s_tready) words <= (s_tlast || words == WORDS - 1) ? 0 : words + 1;
  end

  a_no_input_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_tready);
  a_no_output_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_tvalid);
  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && !m_tready |=> m_tvalid && $stable(
      m_tdata
  ) && $stable(
      m_tlast
  ) && $stable(
      m_tuser
  ));
  a_user_on_last_only :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tlast |-> !m_tuser);
  // Only a closing word waits for the output register, and it forms a beat
  a_ready_unless_closing :
  assert property (@(posedge clk) disable iff (!rst_n) !s_tlast && words != WORDS - 1 |-> s_tready);
  a_closing_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tvalid && s_tready && (s_tlast || words == WORDS - 1) |=> m_tvalid && m_tlast == $past(s_tlast));

  c_enc_widen_short_last :
  cover property (@(posedge clk) disable iff (!rst_n) s_tvalid && s_tready && s_tlast && words != WORDS - 1);

endmodule

bind ekt_enc_widen ekt_enc_widen_checker #(
    .IN_W (IN_W),
    .OUT_W(OUT_W)
) u_widen_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_tvalid(s_tvalid),
    .s_tready(s_tready),
    .s_tlast(s_tlast),
    .m_tvalid(m_tvalid),
    .m_tready(m_tready),
    .m_tdata(m_tdata),
    .m_tlast(m_tlast),
    .m_tuser(m_tuser)
);

// Frame order between the two paths, at the encoder's ports
module ekt_enc_order_checker #(
    parameter int QUEUE_DEPTH = 4,
    parameter int CUBE_QUEUE_DEPTH = 8,
    parameter int ORDER_DEPTH = 8,
    parameter int MPAR = 8,
    localparam int CODED_W = `EKT_ENC_OUT_W_M(MPAR)
) (
    input logic clk,
    input logic rst_n,
    input logic s_tvalid,
    input logic s_tready,
    input logic m_tvalid,
    input logic m_tready,
    input logic [CODED_W-1:0] m_tdata,
    input logic m_tlast,
    input logic m_tuser,
    input logic square_idle,
    input logic square_ready,
    input logic cube_busy,
    input logic cube_ready,
    input logic cube_first,
    input logic [`EKT_SHORT_W-1:0] named_scol,
    input logic [`EKT_SHORT_W-1:0] named_srow,
    input logic order_push,
    input logic order_pop,
    input logic order_full,
    input logic order_empty,
    input logic [$clog2(ORDER_DEPTH+1)-1:0] order_count
);

  // Frames the order queue can hold
  // A first beat is taken only after the frame before it has been taken in
  // whole, and neither path can take in a whole frame before a beat of it
  // has left, so by then the frame ahead has left too. The square path
  // holds the rows counted in its own checker, and the cube path the
  // queue's pairs, three pair stages and 160 bits in the packer (and 224
  // in the widener at MPAR = 16), against the 57 and 154 rows of the
  // smallest frames.
  localparam int SQUARE_ROWS_HELD = QUEUE_DEPTH + 2 + ((CODED_W > 32) ? 6 : 1);
  localparam int SQUARE_ROWS_BEFORE_LAST = 57;
  localparam int CUBE_ROWS_HELD = 2 * CUBE_QUEUE_DEPTH + ((CODED_W > 32) ? 26 : 14);
  localparam int CUBE_INFO_ROWS = 154;
  localparam int ORDER_BOUND = (SQUARE_ROWS_HELD < SQUARE_ROWS_BEFORE_LAST) ? 2 : 3;

  initial
    assert (CUBE_ROWS_HELD < CUBE_INFO_ROWS && SQUARE_ROWS_HELD < 2 * SQUARE_ROWS_BEFORE_LAST)
    else
      $fatal(
          1,
          "no order bound derived for QUEUE_DEPTH %0d and CUBE_QUEUE_DEPTH %0d",
          QUEUE_DEPTH,
          CUBE_QUEUE_DEPTH
      );

  // A shorter order queue would hold back first beats that the bound allows
  initial
    assert (ORDER_DEPTH >= ORDER_BOUND)
    else
      $fatal(
          1,
          "order queue of %0d frames is short of the bound of %0d for QUEUE_DEPTH %0d",
          ORDER_DEPTH,
          ORDER_BOUND,
          QUEUE_DEPTH
      );

  a_no_input_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_tready);
  a_no_output_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_tvalid);
  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && !m_tready |=> m_tvalid && $stable(
      m_tdata
  ) && $stable(
      m_tlast
  ) && $stable(
      m_tuser
  ));
  a_user_on_last_only :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tlast |-> !m_tuser);

  // One path owns the input between a first beat and its frame's end
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(cube_busy && !square_idle));
  // The register block keeps a cube profile's shortening at 12 or less
  a_cube_shortening :
  assert property (@(posedge clk) disable iff (!rst_n)
      cube_first |-> named_scol <= `EKT_SMAX3 && named_srow <= `EKT_SMAX3);
  a_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> !order_full);
  a_order_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) order_pop |-> !order_empty);
  a_output_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> !order_empty);

  c_enc_cube_first :
  cover property (@(posedge clk) disable iff (!rst_n) cube_first);

  // Order queue occupancy
  int unsigned order_held;
  logic first_open;

  assign first_open = square_idle && !cube_busy && square_ready && cube_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) order_held <= 0;
    else order_held <= order_held + int'(order_push) - int'(order_pop);
  end

  a_order_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(order_count) == order_held);
  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) order_held <= ORDER_BOUND);
  // At the bound no first beat could be taken even with room in the queue,
  // so a queue of ORDER_BOUND entries gives the same port behaviour
  a_order_bound_closed :
  assert property (@(posedge clk) disable iff (!rst_n) order_held == ORDER_BOUND |-> !first_open);
  // A full queue is never the only thing that holds back a first beat
  a_order_full_closed :
  assert property (@(posedge clk) disable iff (!rst_n) order_full |-> !first_open);

  c_enc_order_bound :
  cover property (@(posedge clk) disable iff (!rst_n) order_held == ORDER_BOUND);
  c_enc_order_bound_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      order_held == ORDER_BOUND && m_tvalid && !m_tready && s_tvalid && !s_tready);

endmodule

bind ekt_encoder ekt_enc_order_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .CUBE_QUEUE_DEPTH(CUBE_QUEUE_DEPTH),
    .ORDER_DEPTH(ORDER_DEPTH),
    .MPAR(MPAR)
) u_order_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_tvalid(s_enc_axis_tvalid),
    .s_tready(s_enc_axis_tready),
    .m_tvalid(m_enc_axis_tvalid),
    .m_tready(m_enc_axis_tready),
    .m_tdata(m_enc_axis_tdata),
    .m_tlast(m_enc_axis_tlast),
    .m_tuser(m_enc_axis_tuser),
    .square_idle(square_idle),
    .square_ready(in_ready),
    .cube_busy(cube_busy),
    .cube_ready(cube_ready),
    .cube_first(cube_first),
    .named_scol(named_scol),
    .named_srow(named_srow),
    .order_push(order_push),
    .order_pop(order_pop),
    .order_full(order_full),
    .order_empty(order_empty),
    .order_count(order_count)
);

// Bit buffers, stage order and queue of the cube path
module ekt_enc_cube_checker #(
    parameter int QUEUE_DEPTH = 8,
    parameter int IN_W = 32,
    localparam int BUFFER_W = 64 + IN_W,
    localparam int FILL_W = $clog2(BUFFER_W + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic [FILL_W-1:0] fill,
    input logic [1:0] setup,
    input logic beat_step,
    input logic frame_ends,
    input logic [1:0] y_pairs,
    input logic b_take,
    input logic parity_busy,
    input logic row_take,
    input logic queue_push,
    input logic queue_full,
    input logic queue_pop,
    input logic queue_empty,
    input logic queue_push_last,
    input logic queue_head_last,
    input logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input logic [7:0] pack_fill,
    input logic [127:0] pack_buffer,
    input logic pack_end
);

  a_input_fill :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fill) <= BUFFER_W);
  a_input_empty_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> fill == '0);
  // The last beat's index is ready three cycles after the first beat, before
  // the third beat can arrive
  a_last_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) beat_step && setup != 2'b00 |-> !frame_ends);
  a_y_rows_first :
  assert property (@(posedge clk) disable iff (!rst_n) y_pairs != 2'd0 |-> !b_take);
  a_z_planes_first :
  assert property (@(posedge clk) disable iff (!rst_n) parity_busy |-> !row_take);
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full);
  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !queue_empty);

  // Frames in the queue
  // Every frame has far more pairs than the queue, so it holds the end of
  // one frame at most, with the start of the next behind it.
  int unsigned queue_held;
  int unsigned queue_lasts;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_held  <= 0;
      queue_lasts <= 0;
    end else begin
      queue_held <= queue_held + int'(queue_push) - int'(queue_pop);
      queue_lasts <= queue_lasts + int'(queue_push && queue_push_last) - int'(queue_pop && queue_head_last);
    end
  end

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count) == queue_held);
  a_queue_two_frames :
  assert property (@(posedge clk) disable iff (!rst_n) queue_lasts <= 1);

  a_pack_fill :
  assert property (@(posedge clk) disable iff (!rst_n) pack_fill <= 8'd128);
  a_pack_zero_above_fill :
  assert property (@(posedge clk) disable iff (!rst_n) pack_fill != 8'd0 |-> (pack_buffer >> pack_fill) == '0);
  a_pack_end_has_bits :
  assert property (@(posedge clk) disable iff (!rst_n) pack_end |-> pack_fill != 8'd0);

  c_enc_cube_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full);
  c_enc_cube_queue_two_frames :
  cover property (@(posedge clk) disable iff (!rst_n) queue_lasts == 1 && queue_push && !queue_push_last && !(queue_pop && queue_head_last));
  c_enc_cube_y_rows :
  cover property (@(posedge clk) disable iff (!rst_n) y_pairs == 2'd1);
  c_enc_cube_z_planes :
  cover property (@(posedge clk) disable iff (!rst_n) parity_busy);

endmodule

bind ekt_enc_cube ekt_enc_cube_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .IN_W(IN_W)
) u_cube_checker (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy_reg),
    .fill(fill_reg),
    .setup(setup_reg),
    .beat_step(accept_data || fill_beat),
    .frame_ends(frame_ends),
    .y_pairs(y_pairs_reg),
    .b_take(b_take),
    .parity_busy(u_planes.parity_busy_reg),
    .row_take(u_planes.row_take),
    .queue_push(u_packer.row_pop),
    .queue_full(u_packer.queue_full),
    .queue_pop(u_packer.queue_pop),
    .queue_empty(u_packer.queue_empty),
    .queue_push_last(u_packer.row_last),
    .queue_head_last(u_packer.head_last),
    .queue_count(u_packer.queue_count),
    .pack_fill(u_packer.fill_reg),
    .pack_buffer(u_packer.buffer_reg),
    .pack_end(u_packer.end_reg)
);
