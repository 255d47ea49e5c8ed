// Depth that the band schedule gives the receive delay and the band-delay FIFO
module ekt_delay_schedule_checker #(
    parameter integer RCV_LAG = 22,
    parameter integer EMIT_LAG = 63,
    parameter integer RCV_DEPTH = 32,
    parameter integer BAND_DEPTH = 128
) (
    input wire clk,
    input wire rst_n,
    input wire push,
    input wire rcv_pop,
    input wire emit_pop
);

  // Both delays take every checked word. Each word leaves at most RCV_LAG or
  // EMIT_LAG cycles after it came, so at most that many are in flight, and
  // exactly that many while bands of the longest lag follow each other.
  int rcv_held;
  int emit_held;
  int rcv_next;
  int emit_next;

  always_comb begin
    rcv_next  = rcv_held + int'(push) - int'(rcv_pop);
    emit_next = emit_held + int'(push) - int'(emit_pop);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rcv_held  <= 0;
      emit_held <= 0;
    end else begin
      rcv_held  <= rcv_next;
      emit_held <= emit_next;
    end
  end

  a_rcv_lag :
  assert property (@(posedge clk) disable iff (!rst_n) rcv_next <= RCV_LAG)
  else $error("engine: %0d words in the receive delay, schedule allows %0d", rcv_next, RCV_LAG);

  a_emit_lag :
  assert property (@(posedge clk) disable iff (!rst_n) emit_next <= EMIT_LAG)
  else $error("engine: %0d words in the band-delay FIFO, schedule allows %0d", emit_next, EMIT_LAG);

  initial begin
    a_lag_margin : assert (RCV_LAG < RCV_DEPTH && EMIT_LAG < BAND_DEPTH);
  end

  c_rcv_delay_deepest :
  cover property (@(posedge clk) disable iff (!rst_n) rcv_next == RCV_LAG);

  c_band_delay_deepest :
  cover property (@(posedge clk) disable iff (!rst_n) emit_next == EMIT_LAG);

endmodule

bind ekt_engine ekt_delay_schedule_checker #(
    .RCV_LAG   (RCV_POP + RCV_LATE - CHECK_OFS),
    .EMIT_LAG  (EMIT_POP - CHECK_OFS),
    .RCV_DEPTH (RCV_DEPTH),
    .BAND_DEPTH(BAND_DEPTH)
) u_delay_schedule_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .push    (check_valid),
    .rcv_pop (u_receive_feed.rcv_active),
    .emit_pop(u_emit_feed.emit_active)
);
