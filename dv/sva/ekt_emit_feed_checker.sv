// Held-word ring pointers and the R' that the emit feed forms again
`include "ekt_defs.vh"

module ekt_emit_feed_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    hold_valid_pipe,
    hold_write_reg,
    hold_read_reg,
    in_valid,
    in_z,
    in_tile_row,
    in_short,
    in_src,
    in_word,
    band_fifo_data,
    lane_emit_valid,
    lane_emit_mask,
    lane_emit_rp,
    lane_emit_dold,
    hold_reg
);

  `include "ekt_params.vh"

  localparam integer LAT = LANE_EMIT_LAT;
  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer LANE_W = $clog2(MPAR);
  localparam integer SAMPLES = MPAR * MPAR;
  localparam integer RP_WORD_W = SAMPLES * RP_W;
  localparam integer HOLD_W = SAMPLES * (SAMPLE_W + 1);

  input wire clk;
  input wire rst_n;
  input wire [LAT-1:0] hold_valid_pipe;
  input wire [LAT-1:0] hold_write_reg;
  input wire [LAT-1:0] hold_read_reg;
  input wire in_valid;
  input wire in_z;
  input wire [LANE_W-1:0] in_tile_row;
  input wire [SHORT_W-1:0] in_short;
  input wire [MPAR*LANE_W-1:0] in_src;
  input wire [READ_W-1:0] in_word;
  input wire [WORD_W-1:0] band_fifo_data;
  input wire [MPAR-1:0] lane_emit_valid;
  input wire [MPAR-1:0] lane_emit_mask;
  input wire [RP_WORD_W-1:0] lane_emit_rp;
  input wire [SAMPLES-1:0] lane_emit_dold;
  input wire [HOLD_W-1:0] hold_reg;

  // The write pointer leads the read pointer by one entry, plus one for every
  // word written and not yet shown. At most LAT - 1 words are in flight, so
  // no entry is written again before merge_hold has shown it.
  function automatic logic [LAT-1:0] rotate(input logic [LAT-1:0] value, input int steps);
    logic [LAT-1:0] result;
    result = value;
    for (int step = 0; step < steps; step++) result = {result[LAT-2:0], result[LAT-1]};
    return result;
  endfunction

  int in_flight;
  always_comb in_flight = $countones(hold_valid_pipe[LAT-1:1]);

  a_write_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(hold_write_reg));

  a_read_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(hold_read_reg));

  a_ring_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_write_reg == rotate(hold_read_reg, 1 + in_flight));

  // R' = sat(R + V) of the word as read, +VMAX where shortened. Used lane j
  // gets line src[j], in a Z band sample (r, src[j]) at slot z mod m.
  function automatic logic [RP_W-1:0] rprime(input logic [SAMPLE_W-1:0] sample, input logic short);
    int sum;
    sum = int'($signed(sample[SMP_R_LSB+:R_W])) + int'($signed(sample[SMP_V_LSB+:V_W]));
    if (short || sum > VMAX) return RP_W'(VMAX);
    if (sum < -VMAX) return RP_W'(-VMAX);
    return RP_W'(sum);
  endfunction

  logic [RP_WORD_W-1:0] expected_rp;
  logic [SAMPLES-1:0] expected_dold;
  logic [MPAR-1:0] expected_mask;
  logic [HOLD_W-1:0] expected_hold;

  always_comb begin
    expected_mask = in_z ? MPAR'(1) << in_word[LANE_W-1:0] : '1;
    for (int s = 0; s < SAMPLES; s++) begin
      logic [SAMPLE_W-1:0] sample;
      logic short;
      logic [RP_W-1:0] rp;
      sample = band_fifo_data[s*SAMPLE_W+:SAMPLE_W];
      short = int'(in_word) * MPAR + s % MPAR < int'(in_short);
      rp = rprime(sample, short);
      expected_hold[s*(SAMPLE_W+1)+:SAMPLE_W+1] = {rp[RP_W-1], sample};
    end
    for (int lane = 0; lane < MPAR; lane++) begin
      int line;
      line = int'(in_src[lane*LANE_W+:LANE_W]);
      for (int k = 0; k < MPAR; k++) begin
        int s;
        logic short;
        s = in_z ? int'(in_tile_row) * MPAR + line : line * MPAR + k;
        short = int'(in_word) * MPAR + k < int'(in_short);
        expected_rp[(lane*MPAR+k)*RP_W+:RP_W] = rprime(band_fifo_data[s*SAMPLE_W+:SAMPLE_W], short);
        expected_dold[lane*MPAR+k] = band_fifo_data[s*SAMPLE_W+SMP_D_BIT];
      end
    end
  end

  logic [RP_WORD_W-1:0] expected_rp_reg;
  logic [SAMPLES-1:0] expected_dold_reg;
  logic [MPAR-1:0] expected_mask_reg;
  logic [HOLD_W-1:0] expected_hold_reg;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      expected_rp_reg <= expected_rp;
      expected_dold_reg <= expected_dold;
      expected_mask_reg <= expected_mask;
      expected_hold_reg <= expected_hold;
    end
  end

  logic emit_match;

  always_comb begin
    emit_match = (lane_emit_mask == expected_mask_reg);
    for (int lane = 0; lane < MPAR; lane++) begin
      for (int k = 0; k < MPAR; k++) begin
        if (lane_emit_valid[lane] && expected_mask_reg[k]
            && ((lane_emit_rp[(lane*MPAR+k)*RP_W+:RP_W] != expected_rp_reg[(lane*MPAR+k)*RP_W+:RP_W])
            || (lane_emit_dold[lane*MPAR+k] != expected_dold_reg[lane*MPAR+k])))
          emit_match = 1'b0;
      end
    end
  end

  a_emit_rprime :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_emit_valid != '0) |-> emit_match)
  else $error("emit feed: R' %h, expected %h", lane_emit_rp, expected_rp_reg);

  a_hold_word :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid_pipe[0] |-> hold_reg == expected_hold_reg)
  else $error("emit feed: held word %h, expected %h", hold_reg, expected_hold_reg);

endmodule

bind ekt_emit_feed ekt_emit_feed_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_emit_feed_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .hold_valid_pipe(hold_valid_pipe),
    .hold_write_reg (hold_write_reg),
    .hold_read_reg  (hold_read_reg),
    .in_valid       (in_valid),
    .in_z           (in_z),
    .in_tile_row    (in_tile_row),
    .in_short       (in_short),
    .in_src         (in_src),
    .in_word        (in_read_count),
    .band_fifo_data (band_fifo_data),
    .lane_emit_valid(lane_emit_valid),
    .lane_emit_mask (lane_emit_mask),
    .lane_emit_rp   (lane_emit_rp),
    .lane_emit_dold (lane_emit_dold),
    .hold_reg       (hold_reg)
);
