// GF(2^7) multiplier over x^7 + x + 1
`include "ekt_defs.vh"

module ekt_gf_mul (
    input  wire [`EKT_GF_W-1:0] a,
    input  wire [`EKT_GF_W-1:0] b,
    output reg  [`EKT_GF_W-1:0] product
);

  localparam integer FULL_W = 2 * `EKT_GF_W - 1;

  reg [FULL_W-1:0] wide;
  integer i;

  always @(*) begin
    // Carry-less product
    wide = {FULL_W{1'b0}};
    for (i = 0; i < `EKT_GF_W; i = i + 1) begin
      if (b[i]) begin
        wide = wide ^ ({{(FULL_W - `EKT_GF_W) {1'b0}}, a} << i);
      end
    end

    // Fold x^i into x^(i-6) + x^(i-7), top bit first
    for (i = FULL_W - 1; i >= `EKT_GF_W; i = i - 1) begin
      if (wide[i]) begin
        wide = wide ^ ({{(FULL_W - 2) {1'b0}}, 2'b11} << (i - `EKT_GF_W));
        wide[i] = 1'b0;
      end
    end

    product = wide[`EKT_GF_W-1:0];
  end

endmodule
