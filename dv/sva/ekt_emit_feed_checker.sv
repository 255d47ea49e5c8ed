// Held-word ring pointers of the emit feed
module ekt_emit_feed_checker #(
    parameter integer LAT = 5
) (
    input wire           clk,
    input wire           rst_n,
    input wire [LAT-1:0] hold_valid_pipe,
    input wire [LAT-1:0] hold_write_reg,
    input wire [LAT-1:0] hold_read_reg
);

  // The write pointer leads the read pointer by one entry, plus one for every
  // word written and not yet shown. At most LAT - 1 words are in flight, so
  // no entry is written again before merge_hold has shown it.
  function automatic logic [LAT-1:0] rotate(input logic [LAT-1:0] value, input int steps);
    logic [LAT-1:0] result;
    result = value;
    for (int step = 0; step < steps; step++) result = {result[LAT-2:0], result[LAT-1]};
    return result;
  endfunction

  int in_flight;
  always_comb in_flight = $countones(hold_valid_pipe[LAT-1:1]);

  a_write_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(hold_write_reg));

  a_read_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(hold_read_reg));

  a_ring_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_write_reg == rotate(hold_read_reg, 1 + in_flight));

endmodule

bind ekt_emit_feed ekt_emit_feed_checker #(
    .LAT(LANE_EMIT_LAT)
) u_emit_feed_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .hold_valid_pipe(hold_valid_pipe),
    .hold_write_reg (hold_write_reg),
    .hold_read_reg  (hold_read_reg)
);
