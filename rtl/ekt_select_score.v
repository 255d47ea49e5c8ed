// We turn one candidate into the mask of positions where it differs from y
// and its metric, the sum of |R'| over that mask. The mask and the six
// magnitude terms are formed in the cycle the candidate arrives, and the terms
// are added in the next, so the metric and mask come out two cycles later.
// Select has one of these for each pattern it takes a cycle.
`include "ekt_defs.vh"

module ekt_select_score (
    clk_gated,
    in_valid,
    in_pattern,
    in_ok,
    in_nerr,
    in_err,
    sum_valid,
    least_pos,
    least_mag,
    parity,
    comp,
    parity_pos,
    mag_data,
    mag_last,
    mask1,
    metric,
    mask,
    ok
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer N = `EKT_N;
  localparam integer POS_W = `EKT_POS_W;
  localparam integer NLEAST = `EKT_NLEAST;
  localparam integer NCOMP = `EKT_NCOMP;
  localparam integer SUM_W = MAG_W + 1;
  localparam integer COMP_W = `EKT_COMP_W;

  input wire clk_gated;
  input wire in_valid;
  input wire [`EKT_PAT_W-1:0] in_pattern;
  input wire in_ok;
  input wire [1:0] in_nerr;
  input wire [NCOMP*POS_W-1:0] in_err;
  input wire sum_valid;
  input wire [NLEAST*POS_W-1:0] least_pos;
  input wire [NLEAST*MAG_W-1:0] least_mag;
  input wire parity;
  input wire [COMP_W-1:0] comp;
  input wire [POS_W-1:0] parity_pos;
  input wire [NCOMP*MAG_W-1:0] mag_data;
  input wire [MAG_W-1:0] mag_last;
  output wire [N-1:0] mask1;
  output wire [MET_W-1:0] metric;
  output wire [N-1:0] mask;
  output wire ok;

  // Flipped positions of the pattern
  reg [NLEAST-1:0] flip_set;
  reg [2:0] flip_a_idx;
  reg [2:0] flip_b_idx;
  wire flip_a;
  wire flip_b;

  always @(*) begin : flip_decode
    integer i;
    case (in_pattern)
      4'd0: flip_set = 5'b00000;
      4'd1: flip_set = 5'b00001;
      4'd2: flip_set = 5'b00010;
      4'd3: flip_set = 5'b00100;
      4'd4: flip_set = 5'b01000;
      4'd5: flip_set = 5'b10000;
      4'd6: flip_set = 5'b00011;
      4'd7: flip_set = 5'b00101;
      4'd8: flip_set = 5'b01001;
      4'd9: flip_set = 5'b10001;
      4'd10: flip_set = 5'b00110;
      4'd11: flip_set = 5'b01010;
      4'd12: flip_set = 5'b10010;
      4'd13: flip_set = 5'b01100;
      4'd14: flip_set = 5'b10100;
      default: flip_set = 5'b11000;
    endcase
    flip_a_idx = 3'd0;
    for (i = NLEAST - 1; i >= 0; i = i - 1) begin
      if (flip_set[i]) begin
        flip_a_idx = i[2:0];
      end
    end
    flip_b_idx = 3'd0;
    for (i = 0; i < NLEAST; i = i + 1) begin
      if (flip_set[i]) begin
        flip_b_idx = i[2:0];
      end
    end
  end

  assign flip_a = flip_set != {NLEAST{1'b0}};
  assign flip_b = (flip_set & (flip_set - 1'b1)) != {NLEAST{1'b0}};

  // Changed positions and their magnitudes
  wire [POS_W-1:0] pos_a;
  wire [POS_W-1:0] pos_b;
  wire [MAG_W-1:0] mag_a;
  wire [MAG_W-1:0] mag_b;
  wire live_a;
  wire live_b;
  reg [NCOMP-1:0] err_live;
  reg [NCOMP-1:0] err_hit_a;
  reg [NCOMP-1:0] err_hit_b;
  reg [N-1:0] change;
  reg [6*MAG_W-1:0] terms;
  reg [POS_W-1:0] err_pos;
  wire parity_flip;
  wire parity_at_x;
  wire parity_at_z;

  assign parity_flip = parity ^ live_a ^ live_b ^ in_nerr[0];
  assign parity_at_x = comp == `EKT_COMP_X;
  assign parity_at_z = comp == `EKT_COMP_Z;

  assign pos_a = least_pos[flip_a_idx*POS_W+:POS_W];
  assign pos_b = least_pos[flip_b_idx*POS_W+:POS_W];
  assign mag_a = least_mag[flip_a_idx*MAG_W+:MAG_W];
  assign mag_b = least_mag[flip_b_idx*MAG_W+:MAG_W];
  assign live_a = flip_a && (pos_a != parity_pos);
  assign live_b = flip_b && (pos_b != parity_pos);

  // Neither a flip of the parity position nor a flip cancelled by a located
  // error adds to the metric.
  always @(*) begin : metric_mask
    integer i;
    change = {N{1'b0}};
    if (live_a) begin
      change = change ^ ({{(N - 1) {1'b0}}, 1'b1} << pos_a);
    end
    if (live_b) begin
      change = change ^ ({{(N - 1) {1'b0}}, 1'b1} << pos_b);
    end
    for (i = 0; i < NCOMP; i = i + 1) begin
      err_pos = in_err[i*POS_W+:POS_W];
      err_live[i] = in_nerr > i[1:0];
      err_hit_a[i] = err_live[i] && live_a && (err_pos == pos_a);
      err_hit_b[i] = err_live[i] && live_b && (err_pos == pos_b);
      if (err_live[i]) begin
        change = change ^ ({{(N - 1) {1'b0}}, 1'b1} << err_pos);
      end
    end
    if (parity_at_x) begin
      change[`EKT_N3-1] = parity_flip;
    end else if (parity_at_z) begin
      change[`EKT_NZ-1] = parity_flip;
    end else begin
      change[N-1] = parity_flip;
    end

    terms = {(6 * MAG_W) {1'b0}};
    if (live_a && (err_hit_a == {NCOMP{1'b0}})) begin
      terms[0+:MAG_W] = mag_a;
    end
    if (live_b && (err_hit_b == {NCOMP{1'b0}})) begin
      terms[MAG_W+:MAG_W] = mag_b;
    end
    for (i = 0; i < NCOMP; i = i + 1) begin
      if (err_live[i] && !err_hit_a[i] && !err_hit_b[i]) begin
        terms[(2+i)*MAG_W+:MAG_W] = mag_data[i*MAG_W+:MAG_W];
      end
    end
    if (parity_flip) begin
      terms[5*MAG_W+:MAG_W] = mag_last;
    end
  end

  // Metric pipeline. The six Q-bit terms are added in one stage, as three
  // pair sums and a three-input add, to keep the lane span short.
  reg [6*MAG_W-1:0] terms_reg;
  reg [N-1:0] mask1_reg;
  reg ok1_reg;
  reg [MET_W-1:0] metric_sum;
  reg [MET_W-1:0] metric_reg;
  reg [N-1:0] mask3_reg;
  reg ok3_reg;

  reg [3*SUM_W-1:0] pair_sums;

  always @(*) begin : metric_add
    integer k;
    for (k = 0; k < 3; k = k + 1) begin
      pair_sums[k*SUM_W+:SUM_W] = {1'b0, terms_reg[2*k*MAG_W+:MAG_W]} +
          {1'b0, terms_reg[(2*k+1)*MAG_W+:MAG_W]};
    end
    metric_sum = {{(MET_W - SUM_W) {1'b0}}, pair_sums[0+:SUM_W]} +
        {{(MET_W - SUM_W) {1'b0}}, pair_sums[SUM_W+:SUM_W]} +
        {{(MET_W - SUM_W) {1'b0}}, pair_sums[2*SUM_W+:SUM_W]};
  end

  always @(posedge clk_gated) begin : metric_pipe
    if (in_valid) begin
      terms_reg <= terms;
      mask1_reg <= change;
      ok1_reg   <= in_ok;
    end
    if (sum_valid) begin
      metric_reg <= metric_sum;
      mask3_reg  <= mask1_reg;
      ok3_reg    <= ok1_reg;
    end
  end

  assign mask1  = mask1_reg;
  assign metric = metric_reg;
  assign mask   = mask3_reg;
  assign ok     = ok3_reg;

endmodule
