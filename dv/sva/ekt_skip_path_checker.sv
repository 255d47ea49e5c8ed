// Changed flag of skipped words against the D bits the skip path writes
module ekt_skip_path_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   word_valid,
    input wire                   word_first,
    input wire [       MPAR-1:0] skip_mask,
    input wire [  MPAR*MPAR-1:0] word_dold,
    input wire [  MPAR*MPAR-1:0] skip_d,
    input wire [       MPAR-1:0] skip_changed
);

  logic [MPAR-1:0] word_change;
  logic [MPAR-1:0] band_change_reg;

  always_comb begin
    for (int lane = 0; lane < MPAR; lane++) begin
      word_change[lane] = skip_mask[lane] && (skip_d[lane*MPAR+:MPAR] != word_dold[lane*MPAR+:MPAR]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) band_change_reg <= '0;
    else if (word_valid) band_change_reg <= (word_first ? '0 : band_change_reg) | word_change;
  end

  // Any D bit of a skipped word that differs from the D it read sets the band's flag
  a_band_changed :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid |-> skip_changed == ((word_first ? '0 : band_change_reg) | word_change));

endmodule

bind ekt_skip_path ekt_skip_path_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_skip_path_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .word_valid  (word_valid),
    .word_first  (word_first),
    .skip_mask   (skip_mask),
    .word_dold   (word_dold),
    .skip_d      (skip_d),
    .skip_changed(skip_changed)
);
