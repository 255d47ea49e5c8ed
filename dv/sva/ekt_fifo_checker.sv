// Overflow and underflow of every ekt_fifo
module ekt_fifo_checker (
    input wire clk,
    input wire rst_n,
    input wire push,
    input wire pop,
    input wire empty,
    input wire full
);

  // The FIFO drops a push when full, even with a pop in the same cycle
  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("fifo: push while full, entry dropped");

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("fifo: pop while empty");

endmodule

bind ekt_fifo ekt_fifo_checker u_fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full)
);
