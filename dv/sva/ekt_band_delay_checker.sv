// Words in flight of a band delay
module ekt_band_delay_checker #(
    parameter integer DEPTH = 64
) (
    input wire clk,
    input wire rst_n,
    input wire push,
    input wire pop
);

  int held;
  int held_next;

  always_comb held_next = held + int'(push) - int'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 0;
    end else begin
      held <= held_next;
    end
  end

  // A pop must read a word pushed in an earlier cycle, because the RAM reads
  // the old entry when both ports meet on one address.
  a_delay_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> held > 0)
  else $error("band delay: pop with no word written");

  a_delay_depth :
  assert property (@(posedge clk) disable iff (!rst_n) held_next <= DEPTH)
  else $error("band delay: %0d words in flight, depth %0d", held_next, DEPTH);

endmodule

bind ekt_band_delay ekt_band_delay_checker #(
    .DEPTH(DEPTH)
) u_band_delay_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop)
);
