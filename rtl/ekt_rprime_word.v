// R' of one word read from the slot
`include "ekt_defs.vh"

// We form R' = sat(R + V) of a word in lane order and force positions below
// the shortening to +VMAX (a Z band has none, because Z lines are never
// shortened). In a Z read lane i takes sample (r, i) of the tile row in every
// slot, and the mask keeps only slot z mod m. The R' stage and the emit feed
// both register around this logic.
module ekt_rprime_word (
    word,
    count,
    shortening,
    z,
    z_row,
    rp,
    mask,
    word_sign,
    line_d
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer LINE_W = `EKT_POS_W;
  localparam integer LANE_W = $clog2(MPAR);
  localparam integer SAMPLES = MPAR * MPAR;
  localparam integer RP_WORD_W = SAMPLES * RP_W;
  localparam integer ROW_W = MPAR * SAMPLE_W;

  input wire [WORD_W-1:0] word;
  input wire [READ_W-1:0] count;
  input wire [SHORT_W-1:0] shortening;
  input wire z;
  input wire [ROW_W-1:0] z_row;
  output wire [RP_WORD_W-1:0] rp;
  output wire [MPAR-1:0] mask;
  output wire [SAMPLES-1:0] word_sign;
  output wire [SAMPLES-1:0] line_d;

  // Saturated R + V
  function [RP_W-1:0] saturate;
    input [SAMPLE_W-1:0] sample;
    reg signed [V_W:0] sum;
    begin
      sum = $signed({{2{sample[SMP_R_LSB+R_W-1]}}, sample[SMP_R_LSB+:R_W]}) +
          $signed({sample[SMP_V_LSB+V_W-1], sample[SMP_V_LSB+:V_W]});
      saturate = (sum > $signed(VMAX[V_W:0])) ?
          VMAX[RP_W-1:0] : (sum < -$signed(VMAX[V_W:0])) ? -VMAX[RP_W-1:0] : sum[RP_W-1:0];
    end
  endfunction

  assign mask = z ? ({{(MPAR - 1) {1'b0}}, 1'b1} << count[LANE_W-1:0]) : {MPAR{1'b1}};

  // Z tile row, one R' a lane
  wire [MPAR*RP_W-1:0] row_rp;

  genvar lane;
  genvar k;
  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_row
      assign row_rp[lane*RP_W+:RP_W] = saturate(z_row[lane*SAMPLE_W+:SAMPLE_W]);
    end

    for (k = 0; k < MPAR; k = k + 1) begin : g_position
      localparam integer SAMPLE = k;
      wire [LINE_W-1:0] position;
      wire              shortened;

      assign position  = {count[TILE_W-1:0], SAMPLE[LINE_W-TILE_W-1:0]};
      assign shortened = ({1'b0, position} < {2'b00, shortening});

      for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_lane
        localparam integer S = lane * MPAR + k;
        wire [SAMPLE_W-1:0] sample;
        wire [    RP_W-1:0] sample_rp;
        wire [    RP_W-1:0] own_rp;

        assign sample = word[S*SAMPLE_W+:SAMPLE_W];
        assign sample_rp = saturate(sample);
        assign own_rp = shortened ? VMAX[RP_W-1:0] : sample_rp;
        assign word_sign[S] = own_rp[RP_W-1];
        assign rp[S*RP_W+:RP_W] = shortened ? VMAX[RP_W-1:0] : z ? row_rp[lane*RP_W+:RP_W] : sample_rp;
        assign line_d[S] = z ? z_row[lane*SAMPLE_W+SMP_D_BIT] : sample[SMP_D_BIT];
      end
    end
  endgenerate

endmodule
