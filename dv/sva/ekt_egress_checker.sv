// Egress head of the order FIFO and the halves of its D-bit band buffer
`include "ekt_defs.vh"

module ekt_egress_checker (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   order_valid,
    input wire [            3:0] order_data,
    input wire                   order_pop,
    input wire [`EKT_SLOT_W-1:0] head_state,
    input wire                   head_ready,
    input wire                   take,
    input wire                   read_active,
    input wire                   read_half,
    input wire                   capture_info,
    input wire                   capture_half,
    input wire                   capture_band_end,
    input wire [            1:0] full,
    input wire                   row_load,
    input wire                   x_half,
    input wire                   x_half_end,
    input wire                   x_fresh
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
  wire release_half = row_load && x_half_end;

  ekt_two_half_model u_halves (
      .clk       (clk),
      .rst_n     (rst_n),
      .fill_done (capture_band_end),
      .empty_done(release_half),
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
  assert property (@(posedge clk) disable iff (!rst_n) row_load |-> filled > 0 && x_half == oldest);

  a_dbuf_flags :
  assert property (@(posedge clk) disable iff (!rst_n) full == model_full)
  else $error("egress: full flags %b, halves filled and not emptied give %b", full, model_full);

  // Every frame leaves both halves empty and the two half pointers together
  a_dbuf_frame_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> full == 2'b00 && !read_active && read_half == x_half && x_fresh);

  c_dbuf_halves_full :
  cover property (@(posedge clk) disable iff (!rst_n) full == 2'b11);

endmodule

bind ekt_egress ekt_egress_checker u_egress_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .order_valid     (order_valid),
    .order_data      (order_data),
    .order_pop       (order_pop),
    .head_state      (head_state),
    .head_ready      (head_ready_reg),
    .take            (take),
    .read_active     (read_active_reg),
    .read_half       (read_half_reg),
    .capture_info    (capture_info),
    .capture_half    (capture_half),
    .capture_band_end(capture_band_end),
    .full            (full_reg),
    .row_load        (row_load),
    .x_half          (x_half_reg),
    .x_half_end      (x_half_end),
    .x_fresh         (x_fresh_reg)
);
