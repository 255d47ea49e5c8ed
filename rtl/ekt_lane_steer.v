// Lane assignment of one band's decoded words
`include "ekt_defs.vh"

// Decoded word i goes to lane dst[i], the number of decoded words below it,
// so a band with n decoded words uses lanes 0 to n-1 in word order, and lane
// j takes word src[j]. A lane is used when some decoded word names it. We
// never form n itself, because it runs to MPAR and would wrap in LANE_W bits
// for a band with every word decoded.
module ekt_lane_steer (
    skip_mask,
    used,
    src,
    dst
);

  parameter integer MPAR = 8;

  localparam integer LANE_W = $clog2(MPAR);

  input wire [MPAR-1:0] skip_mask;
  output reg [MPAR-1:0] used;
  output reg [MPAR*LANE_W-1:0] src;
  output reg [MPAR*LANE_W-1:0] dst;

  reg [LANE_W-1:0] below;

  always @(*) begin : prefix
    integer i;
    below = {LANE_W{1'b0}};
    for (i = 0; i < MPAR; i = i + 1) begin
      dst[i*LANE_W+:LANE_W] = below;
      below = below + {{(LANE_W - 1) {1'b0}}, ~skip_mask[i]};
    end
  end

  always @(*) begin : match
    integer i;
    integer j;
    used = {MPAR{1'b0}};
    src  = {(MPAR * LANE_W) {1'b0}};
    for (j = 0; j < MPAR; j = j + 1) begin
      for (i = 0; i < MPAR; i = i + 1) begin
        if (!skip_mask[i] && (dst[i*LANE_W+:LANE_W] == j[LANE_W-1:0])) begin
          used[j] = 1'b1;
          src[j*LANE_W+:LANE_W] = src[j*LANE_W+:LANE_W] | i[LANE_W-1:0];
        end
      end
    end
  end

endmodule
