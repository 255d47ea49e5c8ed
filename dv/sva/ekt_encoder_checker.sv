// Stream handshakes, row queue, snapshot and frame count of ekt_encoder
`include "ekt_defs.vh"

module ekt_encoder_checker (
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
    input logic row_accept,
    input logic queue_full,
    input logic [2:0] queue_count,
    input logic queue_empty,
    input logic queue_pop,
    input logic snap_busy,
    input logic parity_pop,
    input logic source_parity
);

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_DROP = 2'd3;
  // The frame leaving, the frame whose last row waits for the snapshot, and
  // one more in the input pipeline
  localparam int MAX_IN_FLIGHT = 3;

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
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'd4);
  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !queue_empty);
  a_snapshot_free_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) row_accept && coded_last |-> !snap_busy);
  a_parity_from_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) source_parity |-> snap_busy);
  a_parity_pop_busy :
  assert property (@(posedge clk) disable iff (!rst_n) parity_pop |-> snap_busy);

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

bind ekt_encoder ekt_encoder_checker u_encoder_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_tvalid(s_enc_axis_tvalid),
    .s_tready(s_enc_axis_tready),
    .m_tvalid(m_enc_axis_tvalid),
    .m_tready(m_enc_axis_tready),
    .m_tdata(m_enc_axis_tdata),
    .m_tlast(m_enc_axis_tlast),
    .m_tuser(m_enc_axis_tuser),
    .in_state(in_state_reg),
    .offset(offset_reg),
    .frame_width(frame_width_reg),
    .rows_left(rows_left_reg),
    .advance(advance),
    .coded_valid(coded_valid_reg),
    .coded_last(coded_last_reg),
    .row_accept(row_accept),
    .queue_full(queue_full),
    .queue_count(queue_count),
    .queue_empty(queue_empty),
    .queue_pop(queue_pop),
    .snap_busy(snap_busy),
    .parity_pop(parity_pop),
    .source_parity(u_output.source_parity_reg)
);
