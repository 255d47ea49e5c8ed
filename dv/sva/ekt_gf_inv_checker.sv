// GF(2^7) inverse of the algebraic unit against a multiply of our own
`include "ekt_defs.vh"

module ekt_gf_inv_checker (
    input logic                 clk,
    input logic                 rst_n,
    input logic [`EKT_GF_W-1:0] value,
    input logic [`EKT_GF_W-1:0] inverse
);

  // Shift-and-add product modulo x^7 + x + 1
  function automatic logic [`EKT_GF_W-1:0] gf_product(logic [`EKT_GF_W-1:0] a,
                                                      logic [`EKT_GF_W-1:0] b);
    logic [`EKT_GF_W-1:0] sum;
    logic [`EKT_GF_W-1:0] shifted;
    sum = '0;
    shifted = a;
    for (int bit_index = 0; bit_index < `EKT_GF_W; bit_index++) begin
      if (b[bit_index]) sum ^= shifted;
      shifted = shifted[`EKT_GF_W-1] ? ((shifted << 1) ^ 7'h03) : (shifted << 1);
    end
    return sum;
  endfunction

  logic [`EKT_GF_W-1:0] value_last;
  logic was_reset;

  always_ff @(posedge clk) begin
    value_last <= value;
    was_reset  <= rst_n;
  end

  a_inverse :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_reset |-> (value_last == '0) ? (inverse == '0) : (gf_product(
      value_last, inverse
  ) == 7'd1))
  else $error("gf inverse: inv(%h) = %h", value_last, inverse);

endmodule

bind ekt_algebraic ekt_gf_inv_checker u_gf_inv_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .value  (g_pattern[0].u_inv.in_value),
    .inverse(g_pattern[0].u_inv.out_inverse)
);

// The last pipeline of a pair, the same one again at one pattern a cycle
bind ekt_algebraic ekt_gf_inv_checker u_gf_inv_last_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .value  (g_pattern[PPC-1].u_inv.in_value),
    .inverse(g_pattern[PPC-1].u_inv.out_inverse)
);
