// Row 67: the pass number's own checks, included into the generated miter

// A decision loaded since the last reset
reg loaded_reg;

always @(posedge clk) begin
  if (!rst_n) loaded_reg <= 1'b0;
  else if (flag_valid && flag_last) loaded_reg <= 1'b1;
end

always @(*) begin
  if (started_reg) begin
    if (loaded_reg) assert (gold_dec_half == gate_dec_half);
    else assert (!gold_dec_valid);
  end
end
