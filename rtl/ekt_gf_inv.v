// GF(2^7) inverse as a^126, one register stage inside
`include "ekt_defs.vh"

module ekt_gf_inv (
    input  wire                 clk,
    input  wire [`EKT_GF_W-1:0] in_value,
    output wire [`EKT_GF_W-1:0] out_inverse
);

  // Squaring is linear over x^7 + x + 1
  function [`EKT_GF_W-1:0] gf_square;
    input [`EKT_GF_W-1:0] value;
    begin
      gf_square = {
        value[3] ^ value[6],
        value[6],
        value[2] ^ value[5],
        value[5],
        value[1] ^ value[4],
        value[4],
        value[0]
      };
    end
  endfunction

  wire [`EKT_GF_W-1:0] pow2;
  wire [`EKT_GF_W-1:0] pow3;
  wire [`EKT_GF_W-1:0] pow4;
  wire [`EKT_GF_W-1:0] pow7;
  wire [`EKT_GF_W-1:0] pow56;
  wire [`EKT_GF_W-1:0] pow63;
  reg  [`EKT_GF_W-1:0] pow7_reg;

  // a^7 = a^3 a^4
  assign pow2 = gf_square(in_value);
  assign pow4 = gf_square(pow2);

  ekt_gf_mul u_mul_pow3 (
      .a      (pow2),
      .b      (in_value),
      .product(pow3)
  );

  ekt_gf_mul u_mul_pow7 (
      .a      (pow3),
      .b      (pow4),
      .product(pow7)
  );

  always @(posedge clk) begin
    pow7_reg <= pow7;
  end

  // a^126 = (a^7 a^56)^2
  assign pow56 = gf_square(gf_square(gf_square(pow7_reg)));

  ekt_gf_mul u_mul_pow63 (
      .a      (pow7_reg),
      .b      (pow56),
      .product(pow63)
  );

  assign out_inverse = gf_square(pow63);

endmodule
