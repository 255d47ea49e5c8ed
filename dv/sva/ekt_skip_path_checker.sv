// Changed flag and V of skipped words against the skip path's inputs
module ekt_skip_path_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire                               word_valid,
    input wire                               word_first,
    input wire [                   MPAR-1:0] skip_mask,
    input wire [                   MPAR-1:0] whole_mask,
    input wire [                   MPAR-1:0] short_mask,
    input wire [                LLR_WIDTH:0] skip_mag,
    input wire [              MPAR*MPAR-1:0] word_y,
    input wire [              MPAR*MPAR-1:0] word_dold,
    input wire [MPAR*MPAR*(LLR_WIDTH+1)-1:0] skip_v,
    input wire [              MPAR*MPAR-1:0] skip_d,
    input wire [                   MPAR-1:0] skip_changed
);

  localparam integer V_W = LLR_WIDTH + 1;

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

  // V = +mag or -mag by y, and zero where shortened, with no wrap
  logic v_match;

  always_comb begin
    v_match = 1'b1;
    for (int lane = 0; lane < MPAR; lane++) begin
      for (int k = 0; k < MPAR; k++) begin
        logic signed [V_W-1:0] value;
        int expected;
        value = skip_v[(lane*MPAR+k)*V_W+:V_W];
        expected = (whole_mask[lane] || short_mask[k]) ? 0
            : word_y[lane*MPAR+k] ? -int'(skip_mag) : int'(skip_mag);
        if (skip_mask[lane] && int'(value) != expected) v_match = 1'b0;
      end
    end
  end

  a_skip_v_signed :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> v_match)
  else $error("skip path: V %h for magnitude %0d, y %h", skip_v, skip_mag, word_y);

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
    .whole_mask  (whole_mask),
    .short_mask  (short_mask),
    .skip_mag    (skip_mag),
    .word_y      (word_y),
    .word_dold   (word_dold),
    .skip_v      (skip_v),
    .skip_d      (skip_d),
    .skip_changed(skip_changed)
);
