// Latch-based clock gate
module ekt_clock_gate (
    clk,
    enable,
    test_en,
    clk_gated
);

  input wire clk;
  input wire enable;
  input wire test_en;
  output wire clk_gated;

  reg enable_latch;

  // This latch is intended. It is open while clk is low and holds the enable
  // while clk is high, which keeps the gated clock free of glitches.
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk) begin
      enable_latch = enable | test_en;
    end
  end
  /* verilator lint_on LATCH */

  assign clk_gated = clk & enable_latch;

endmodule
