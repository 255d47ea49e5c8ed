// Stream handshakes, row queue, snapshot, idle registers, stage loads and frame count of ekt_encoder's
// square path, and the cube path and frame order
`include "ekt_defs.vh"

module ekt_encoder_checker #(
    parameter int QUEUE_DEPTH = 4,
    // Register groups, in the order the bind concatenates them
    localparam int ROW_W = `EKT_N,
    localparam int CHECK_MAX = 21,
    localparam int QUEUE_W = ROW_W + 8 + 1,
    localparam int INPUT_STATE_W = `EKT_CODE_W + `EKT_SHORT_W + 3 * 7 + 1,
    localparam int BEAT_STATE_W = `EKT_OUT_W + 2 + 6 + 7 + 3 + `EKT_CODE_W + `EKT_SHORT_W,
    localparam int INFO_STATE_W = ROW_W + 3 + `EKT_CODE_W + `EKT_SHORT_W,
    localparam int CODED_STATE_W = ROW_W + 3 + `EKT_CODE_W + 8,
    localparam int COLUMN_STATE_W = ROW_W * (CHECK_MAX + 1),
    localparam int SNAPSHOT_STATE_W = COLUMN_STATE_W + 8 + 1,
    localparam int GEARBOX_STATE_W = ROW_W + 1 + 7 + 8 + 1,
    localparam int OUTPUT_STATE_W = `EKT_OUT_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic s_tvalid,
    input logic s_tready,
    input logic m_tvalid,
    input logic m_tready,
    input logic [31:0] m_tdata,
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
    input logic cur_valid,
    input logic out_valid,
    input logic [INPUT_STATE_W-1:0] input_state,
    input logic [BEAT_STATE_W-1:0] beat_state,
    input logic [ROW_W-1:0] row_state,
    input logic [INFO_STATE_W-1:0] info_state,
    input logic [CODED_STATE_W-1:0] coded_state,
    input logic [QUEUE_W-1:0] queue_storage[QUEUE_DEPTH],
    input logic [COLUMN_STATE_W-1:0] column_state,
    input logic [SNAPSHOT_STATE_W-1:0] snapshot_state,
    input logic [GEARBOX_STATE_W-1:0] gearbox_state,
    input logic [OUTPUT_STATE_W-1:0] output_state
);

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_FILL = 2'd2;
  localparam logic [1:0] ST_DROP = 2'd3;
  // Rows of the smallest frame before its last one
  localparam int MIN_ROWS_BEFORE_LAST = 57;
  // Rows ahead of the one being assembled that the path holds before any
  // beat of their frame leaves: information and coded row, queue, gearbox
  localparam int ROWS_HELD = QUEUE_DEPTH + 3;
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
  logic beat_moves;
  logic snap_moves;
  logic gearbox_moves;
  logic [QUEUE_DEPTH*QUEUE_W-1:0] queue_flat;

  assign input_transfer = s_tvalid && s_tready;
  assign fill_beat = (in_state == ST_FILL) && advance;
  assign beat_moves = beat_valid && advance;
  assign snap_moves = (row_accept && coded_last) || parity_pop;
  assign gearbox_moves = queue_pop || parity_pop || (cur_valid && (!m_tvalid || m_tready));

  for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_queue_flat
    assign queue_flat[entry*QUEUE_W+:QUEUE_W] = queue_storage[entry];
  end

  a_input_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !input_transfer && !fill_beat |=> $stable(
      input_state
  ) && $stable(
      beat_state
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
  a_gearbox_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !gearbox_moves |=> $stable(gearbox_state));
  a_output_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cur_valid && (!m_tvalid || m_tready)) |=> $stable(
      output_state
  ));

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

  assign beat_take = (input_transfer && in_state != ST_DROP) || fill_beat;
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
    .QUEUE_DEPTH(QUEUE_DEPTH)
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
    .source_parity(u_output.source_parity_reg),
    .beat_valid(beat_valid_reg),
    .beat_end(beat_end_reg),
    .info_valid(info_valid_reg),
    .cur_valid(u_output.cur_valid_reg),
    .out_valid(u_output.out_valid_reg),
    .input_state({
      frame_code_reg, frame_scol_reg, frame_width_reg, offset_reg, rows_left_reg, row_zero_reg
    }),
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
    }),
    .gearbox_state({
      u_output.cur_row_reg,
      u_output.cur_lenerr_reg,
      u_output.cur_offset_reg,
      u_output.cur_left_reg,
      u_output.cur_last_reg
    }),
    .output_state({u_output.out_data_reg, u_output.out_last_reg, u_output.out_user_reg})
);

// Frame order between the two paths, at the encoder's ports
module ekt_enc_order_checker #(
    parameter int QUEUE_DEPTH = 4,
    parameter int CUBE_QUEUE_DEPTH = 8,
    parameter int ORDER_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic s_tvalid,
    input logic s_tready,
    input logic m_tvalid,
    input logic m_tready,
    input logic [31:0] m_tdata,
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
  // queue's pairs, three pair stages and 160 bits in the packer, against
  // the 57 and 154 rows of the smallest frames.
  localparam int SQUARE_ROWS_HELD = QUEUE_DEPTH + 3;
  localparam int SQUARE_ROWS_BEFORE_LAST = 57;
  localparam int CUBE_ROWS_HELD = 2 * CUBE_QUEUE_DEPTH + 14;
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
    .ORDER_DEPTH(ORDER_DEPTH)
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
    parameter int QUEUE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic [6:0] fill,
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
  assert property (@(posedge clk) disable iff (!rst_n) fill <= 7'd96);
  a_input_empty_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> fill == 7'd0);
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
    .QUEUE_DEPTH(QUEUE_DEPTH)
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
