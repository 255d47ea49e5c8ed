// GF(2^7) inverse: a * inv(a) = 1 for every nonzero a, inv(0) = 0
module gf_inv_prop (
    input wire       clk,
    input wire [6:0] value
);

  wire [6:0] inverse;
  wire [6:0] product;
  reg  [6:0] value_reg;
  reg        started_reg = 1'b0;

  ekt_gf_inv u_inv (
      .clk        (clk),
      .in_value   (value),
      .out_inverse(inverse)
  );

  ekt_gf_mul u_check (
      .a      (value_reg),
      .b      (inverse),
      .product(product)
  );

  always @(posedge clk) begin
    value_reg   <= value;
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (started_reg) begin
      if (value_reg != 7'd0) assert (product == 7'd1);
      else assert (inverse == 7'd0);
    end
  end

endmodule
