// Egress head of the order FIFO, its band buffer halves and its output queue
`include "ekt_defs.vh"

module ekt_egress_checker #(
    parameter int MPAR = 8
) (
    input wire                                              clk,
    input wire                                              rst_n,
    input wire                                              order_valid,
    input wire [                                       3:0] order_data,
    input wire                                              order_pop,
    input wire [                           `EKT_SLOT_W-1:0] head_state,
    input wire                                              head_ready,
    input wire                                              take,
    input wire                                              take_cube,
    input wire                                              take_export,
    input wire                                              read_active,
    input wire                                              read_half,
    input wire                                              capture_info,
    input wire                                              capture_half,
    input wire                                              capture_band_end,
    input wire [                                       1:0] full,
    input wire                                              extract_issue,
    input wire                                              extract_half,
    input wire                                              extract_fresh,
    input wire                                              release_valid,
    input wire                                              release_half,
    input wire                                              acc_export,
    input wire                                              soft_write,
    input wire                                              soft_row_load,
    input wire                                              m_axis_tvalid,
    input wire                                              m_axis_tready,
    input wire [                    `EKT_OUT_W_M(MPAR)-1:0] m_axis_tdata,
    input wire                                              m_axis_tlast,
    input wire [                             `EKT_ST_W-1:0] m_axis_tuser,
    input wire                                              m_soft_axis_tvalid,
    input wire                                              m_soft_axis_tready,
    input wire [`EKT_SOFT_POS_M(MPAR)*`EKT_SOFT_BYTE_W-1:0] m_soft_axis_tdata,
    input wire                                              m_soft_axis_tlast,
    input wire [                             `EKT_ST_W-1:0] m_soft_axis_tuser,
    input wire                                              frame_event,
    input wire [                                       2:0] out_count,
    input wire [                    `EKT_OUT_W_M(MPAR)-1:0] hard_acc,
    input wire [`EKT_SOFT_POS_M(MPAR)*`EKT_SOFT_BYTE_W-1:0] soft_acc,
    input wire [                                       6:0] acc_fill
);

  // head_ready_reg is formed from the head of the previous cycle, so the take
  // is safe only while the head changes through egress's own pop alone.
  logic       last_valid;
  logic       last_pop;
  logic [3:0] last_data;

  always_ff @(posedge clk) begin
    last_valid <= rst_n && order_valid;
    last_pop   <= order_pop;
    last_data  <= order_data;
  end

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_valid && !last_pop |-> order_valid && order_data == last_data);

  a_head_ready_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_ready |-> order_valid && order_data == last_data && head_state == `EKT_SLOT_DONE);

  // D-bit halves. The reader fills them in turn and the extractor empties
  // them in the same turn, and neither half_reg is set at a frame start, so
  // the full flags must follow the halves filled and not yet emptied.
  int filled;
  logic oldest;
  wire fill_half;
  wire [1:0] model_full;
  ekt_two_half_model u_halves (
      .clk       (clk),
      .rst_n     (rst_n),
      .fill_done (capture_band_end),
      .empty_done(release_valid),
      .filled    (filled),
      .oldest    (oldest),
      .fill_half (fill_half),
      .full      (model_full)
  );

  a_dbuf_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n) capture_info |-> !full[capture_half])
  else $error("egress: D bits written into full half %0d", capture_half);

  a_dbuf_fill_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_info |-> filled < 2 && capture_half == fill_half);

  a_dbuf_read_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      extract_issue |-> filled > 0 && extract_half == oldest && full[extract_half]);

  a_dbuf_release_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> extract_issue && release_half == oldest);

  a_dbuf_flags :
  assert property (@(posedge clk) disable iff (!rst_n) full == model_full)
  else $error("egress: full flags %b, halves filled and not emptied give %b", full, model_full);

  // Every frame leaves both halves empty and the two half pointers together
  a_dbuf_frame_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> full == 2'b00 && !read_active && read_half == extract_half && extract_fresh);

  c_dbuf_halves_full :
  cover property (@(posedge clk) disable iff (!rst_n) full == 2'b11);

  // Soft halves follow the same flags as the D-bit halves
  a_sbuf_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n) soft_write |-> !full[capture_half])
  else $error("egress: soft bytes written into full half %0d", capture_half);

  a_sbuf_read_full :
  assert property (@(posedge clk) disable iff (!rst_n) soft_row_load |-> full[extract_half]);

  // Each accumulator is clear while the other kind of frame runs, and the
  // soft one holds no byte at or above the fill count
  a_hard_acc_idle :
  assert property (@(posedge clk) disable iff (!rst_n) acc_export |-> hard_acc == '0);

  a_soft_acc_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !acc_export |-> soft_acc == '0);

  a_soft_acc_tail :
  assert property (@(posedge clk) disable iff (!rst_n) (soft_acc >> {acc_fill, 3'b000}) == '0)
  else $error("egress: soft accumulator has bytes at or above count %0d", acc_fill);

  a_hard_acc_tail :
  assert property (@(posedge clk) disable iff (!rst_n) (hard_acc >> acc_fill) == '0)
  else $error("egress: accumulator has bits at or above count %0d", acc_fill);

  // Output queue: one head, offered on its own stream until accepted
  wire hard_accept = m_axis_tvalid && m_axis_tready;
  wire soft_accept = m_soft_axis_tvalid && m_soft_axis_tready;
  wire offered = m_axis_tvalid || m_soft_axis_tvalid;

  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid && !m_soft_axis_tvalid);

  a_one_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_axis_tvalid && m_soft_axis_tvalid));

  wire [$bits(m_axis_tdata)+`EKT_ST_W:0] hard_beat = {m_axis_tlast, m_axis_tuser, m_axis_tdata};
  wire [$bits(
m_soft_axis_tdata
)+`EKT_ST_W:0] soft_beat = {
    m_soft_axis_tlast, m_soft_axis_tuser, m_soft_axis_tdata
  };

  a_hard_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      hard_beat
  ))
  else $error("egress: m_axis beat withdrawn or changed before it was accepted");

  a_soft_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_soft_axis_tvalid && !m_soft_axis_tready |=> m_soft_axis_tvalid && $stable(
      soft_beat
  ))
  else $error("egress: m_soft_axis beat withdrawn or changed before it was accepted");

  a_hard_user_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tlast |-> m_axis_tuser == '0);

  a_soft_user_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_soft_axis_tvalid && !m_soft_axis_tlast |-> m_soft_axis_tuser == '0);

  a_frame_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_event == (hard_accept && m_axis_tlast || soft_accept && m_soft_axis_tlast));

  // The stream may change only after a TLAST beat has been accepted
  logic after_last;
  logic last_soft;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_last <= 1'b1;
      last_soft  <= 1'b0;
    end else if (hard_accept || soft_accept) begin
      after_last <= hard_accept ? m_axis_tlast : m_soft_axis_tlast;
      last_soft  <= soft_accept;
    end
  end

  a_frame_one_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      offered && !after_last |-> m_soft_axis_tvalid == last_soft)
  else $error("egress: a frame's beats moved to the other stream before its TLAST");

  c_soft_last_both_ready :
  cover property (@(posedge clk) disable iff (!rst_n)
      soft_accept && m_soft_axis_tlast && m_axis_tready && out_count > 3'd1);

  c_soft_last_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_soft_axis_tvalid && m_soft_axis_tlast && !m_soft_axis_tready && m_axis_tready
      && out_count > 3'd1);

  c_soft_to_hard :
  cover property (@(posedge clk) disable iff (!rst_n)
      soft_accept && m_soft_axis_tlast ##1 m_axis_tvalid);

  c_hard_to_soft :
  cover property (@(posedge clk) disable iff (!rst_n)
      hard_accept && m_axis_tlast ##1 m_soft_axis_tvalid);

  // 3D drain time. Frames taken and not yet sent are kept oldest first, and
  // each remembers whether the stream of the frame at the head of the queue
  // has stayed ready since its take. A 3D frame's bound is the read of every
  // word at m = 4 and 2, and the band buffer's turnaround at m = 8, where an
  // unshortened plane takes 32 cycles to read. At m = 16 it is extraction,
  // two takes for each of the 117 beats of an unshortened frame.
  localparam int TILES = 128 / MPAR;
  localparam int CUBE_TURN_LIMIT = (MPAR == 16) ? TILES + 9 + 234 : 438;
  localparam int CUBE_DRAIN_LIMIT = (TILES * TILES + 10 > CUBE_TURN_LIMIT) ? TILES * TILES + 10
      : CUBE_TURN_LIMIT;

  longint cycle;
  longint drain_take[$];
  bit drain_cube[$];
  bit drain_export[$];
  bit drain_held[$];
  logic drain_oldest_cube;
  logic drain_oldest_held;
  longint drain_oldest_take;
  logic drain_stream_ready;
  wire frame_left = hard_accept && m_axis_tlast || soft_accept && m_soft_axis_tlast;

  always_comb begin
    drain_oldest_cube = drain_cube.size() != 0 && drain_cube[0];
    drain_oldest_held = drain_held.size() != 0 && drain_held[0];
    drain_oldest_take = drain_take.size() != 0 ? drain_take[0] : 0;
    drain_stream_ready = drain_export.size() == 0 || (drain_export[0] ? m_soft_axis_tready
        : m_axis_tready);
  end

  always_ff @(posedge clk) begin
    bit ready_now;
    ready_now = drain_stream_ready;
    if (!rst_n) begin
      cycle <= 0;
      drain_take.delete();
      drain_cube.delete();
      drain_export.delete();
      drain_held.delete();
    end else begin
      cycle <= cycle + 1;
      foreach (drain_held[i]) drain_held[i] = drain_held[i] && ready_now;
      if (frame_left && drain_take.size() != 0) begin
        void'(drain_take.pop_front());
        void'(drain_cube.pop_front());
        void'(drain_export.pop_front());
        void'(drain_held.pop_front());
      end
      if (take) begin
        drain_take.push_back(cycle);
        drain_cube.push_back(take_cube);
        drain_export.push_back(take_export);
        drain_held.push_back(ready_now);
      end
    end
  end

  a_cube_drain_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_oldest_cube && drain_oldest_held |-> cycle - drain_oldest_take <= CUBE_DRAIN_LIMIT)
  else
    $error(
        "egress: 3D TLAST not sent %0d cycles after the take, limit %0d",
        cycle - drain_oldest_take,
        CUBE_DRAIN_LIMIT
    );

  // Drain bound G of a square frame. Extraction sets it at m = 8 and 16,
  // by 480 chunks of the (128,120) code at m = 8 and its 225 beats at
  // m = 16, and the read of every word at m = 4 and 2.
  localparam int EXTRACT_LIMIT = (MPAR == 16) ? TILES + 9 + 225 : TILES + 489;
  localparam int DRAIN_LIMIT = (TILES * TILES + 10 > EXTRACT_LIMIT) ? TILES * TILES + 10 : EXTRACT_LIMIT;

  a_drain_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_take.size() != 0 && !drain_oldest_cube && drain_oldest_held |->
      cycle - drain_oldest_take <= DRAIN_LIMIT)
  else
    $error(
        "egress: TLAST not sent %0d cycles after the take, limit %0d",
        cycle - drain_oldest_take,
        DRAIN_LIMIT
    );

  c_cube_drain_ready :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_left && drain_oldest_cube && drain_oldest_held && drain_take.size() == 1);

endmodule

bind ekt_egress ekt_egress_checker #(
    .MPAR(MPAR)
) u_egress_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .order_valid       (order_valid),
    .order_data        (order_data),
    .order_pop         (order_pop),
    .head_state        (head_state),
    .head_ready        (head_ready_reg),
    .take              (take),
    .take_cube         (head_desc[DS_PROFILE_LSB+PF_CODE_LSB+:`EKT_CODE_W] == `EKT_CODE_3D),
    .take_export       (head_desc[DS_PROFILE_LSB+PF_EXPORT_BIT]),
    .read_active       (read_active_reg),
    .read_half         (read_half_reg),
    .capture_info      (capture_info),
    .capture_half      (capture_half),
    .capture_band_end  (capture_band_end),
    .full              (full_reg),
    .extract_issue     (extract_issue),
    .extract_half      (extract_half),
    .extract_fresh     (extract_fresh),
    .release_valid     (half_release),
    .release_half      (release_half),
    .acc_export        (acc_export),
    .soft_write        (soft_write),
    .soft_row_load     (soft_row_load),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tlast      (m_axis_tlast),
    .m_axis_tuser      (m_axis_tuser),
    .m_soft_axis_tvalid(m_soft_axis_tvalid),
    .m_soft_axis_tready(m_soft_axis_tready),
    .m_soft_axis_tdata (m_soft_axis_tdata),
    .m_soft_axis_tlast (m_soft_axis_tlast),
    .m_soft_axis_tuser (m_soft_axis_tuser),
    .frame_event       (frame_event),
    .out_count         (out_count),
    .hard_acc          (hard_acc),
    .soft_acc          (soft_acc),
    .acc_fill          (acc_fill)
);
