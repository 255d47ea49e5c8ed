// We form W, V and D for m positions a cycle from the band's R', its old D and
// the select result in the half of the double buffer that belongs to this
// band. W comes from the first competitor that differs from the decision at a
// position, or from beta where none does, and V is W scaled by alpha/16,
// rounded half up and saturated. The band's changed and codeword flags come
// with its last word.
`include "ekt_defs.vh"

module ekt_emit (
    clk,
    rst_n,
    clk_gated,
    emit_valid,
    emit_rp,
    emit_dold,
    gate_en,
    result_has,
    result_mask,
    result_pick,
    result_delta,
    result_shortening,
    result_alpha,
    result_beta,
    out_valid,
    out_first,
    out_last,
    out_v,
    out_d,
    out_w,
    out_codeword,
    out_changed
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer N = `EKT_N;
  localparam integer POS_W = `EKT_POS_W;
  localparam integer SUB_W = POS_W - TILE_W;
  localparam integer NCOMP = `EKT_NCOMP;
  localparam integer ABS_W = W_W - 1;
  localparam integer PROD_W = `EKT_ALPHA_W + ABS_W;
  localparam integer STAGES = 4;
  localparam [PROD_W-1:0] ROUND_HALF = 8;
  localparam [PROD_W-5:0] VMAX_WIDE = {{(PROD_W - 4 - Q) {1'b0}}, {Q{1'b1}}};
  localparam [V_W-1:0] VMAX_V = {1'b0, {Q{1'b1}}};

  input wire clk;
  input wire rst_n;
  input wire clk_gated;
  input wire emit_valid;
  input wire [MPAR*RP_W-1:0] emit_rp;
  input wire [MPAR-1:0] emit_dold;
  output wire gate_en;
  input wire [1:0] result_has;
  input wire [2*N-1:0] result_mask;
  input wire [2*2*N-1:0] result_pick;
  input wire [2*NCOMP*MET_W-1:0] result_delta;
  input wire [2*`EKT_SHORT_W-1:0] result_shortening;
  input wire [2*`EKT_ALPHA_W-1:0] result_alpha;
  input wire [2*BETA_W-1:0] result_beta;
  output wire out_valid;
  output wire out_first;
  output wire out_last;
  output wire [MPAR*V_W-1:0] out_v;
  output wire [MPAR-1:0] out_d;
  output wire [MPAR*W_W-1:0] out_w;
  output wire out_codeword;
  output wire out_changed;

  // Word count and stage flags, ungated
  reg [TILE_W-1:0] count_reg;
  reg [TILE_W-1:0] word_reg;
  reg read_sel_reg;
  reg [STAGES:0] stage_valid_reg;
  reg [STAGES:0] stage_first_reg;
  reg [STAGES:0] stage_last_reg;
  wire in_first;
  wire in_last;

  assign in_first = emit_valid && (count_reg == {TILE_W{1'b0}});
  assign in_last  = emit_valid && (count_reg == {TILE_W{1'b1}});

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {TILE_W{1'b0}};
      word_reg <= {TILE_W{1'b0}};
      read_sel_reg <= 1'b0;
      stage_valid_reg <= {(STAGES + 1) {1'b0}};
      stage_first_reg <= {(STAGES + 1) {1'b0}};
      stage_last_reg <= {(STAGES + 1) {1'b0}};
    end else begin
      if (emit_valid) begin
        count_reg <= count_reg + 1'b1;
        word_reg  <= count_reg;
      end
      if (stage_valid_reg[0] && stage_last_reg[0]) begin
        read_sel_reg <= ~read_sel_reg;
      end
      stage_valid_reg <= {stage_valid_reg[STAGES-1:0], emit_valid};
      stage_first_reg <= {stage_first_reg[STAGES-1:0], in_first};
      stage_last_reg  <= {stage_last_reg[STAGES-1:0], in_last};
    end
  end

  assign gate_en = emit_valid | (|stage_valid_reg[STAGES-1:0]);

  // Input word
  reg [MPAR*RP_W-1:0] rp_reg;
  reg [MPAR-1:0] dold0_reg;

  always @(posedge clk_gated) begin
    if (emit_valid) begin
      rp_reg <= emit_rp;
      dold0_reg <= emit_dold;
    end
  end

  // Decision bit and the W terms
  wire has;
  wire [`EKT_SHORT_W-1:0] shortening;
  wire [BETA_W-1:0] beta;
  wire [NCOMP*MET_W-1:0] deltas;
  wire [MPAR-1:0] mask_slice;
  wire [2*MPAR-1:0] pick_slice;
  reg [MPAR-1:0] decision;
  reg [MPAR-1:0] shortened;
  reg [MPAR*W_W-1:0] base;
  reg [MPAR*RP_W-1:0] reliability;
  reg [W_W-1:0] term;
  reg [1:0] pick;
  reg [POS_W-1:0] position;

  assign has = result_has[read_sel_reg];
  assign shortening = result_shortening[read_sel_reg*`EKT_SHORT_W+:`EKT_SHORT_W];
  assign beta = result_beta[read_sel_reg*BETA_W+:BETA_W];
  assign deltas = result_delta[read_sel_reg*NCOMP*MET_W+:NCOMP*MET_W];
  assign mask_slice = result_mask[read_sel_reg*N+word_reg*MPAR+:MPAR];
  assign pick_slice = result_pick[read_sel_reg*2*N+word_reg*2*MPAR+:2*MPAR];

  // A word without a candidate keeps D = y and gets W = 0.
  always @(*) begin : decision_form
    integer i;
    for (i = 0; i < MPAR; i = i + 1) begin
      position = {word_reg, i[SUB_W-1:0]};
      pick = pick_slice[2*i+:2];
      decision[i] = rp_reg[i*RP_W+RP_W-1] ^ (has & mask_slice[i]);
      shortened[i] = position < {1'b0, shortening};
      if (!has) begin
        term = {W_W{1'b0}};
      end else if (pick == 2'd0) begin
        term = {{(W_W - BETA_W) {1'b0}}, beta};
      end else if (pick == 2'd1) begin
        term = {{(W_W - MET_W) {1'b0}}, deltas[0+:MET_W]};
      end else if (pick == 2'd2) begin
        term = {{(W_W - MET_W) {1'b0}}, deltas[MET_W+:MET_W]};
      end else begin
        term = {{(W_W - MET_W) {1'b0}}, deltas[2*MET_W+:MET_W]};
      end
      base[i*W_W+:W_W] = decision[i] ? (~term + 1'b1) : term;
      if (has && (pick != 2'd0)) begin
        reliability[i*RP_W+:RP_W] = rp_reg[i*RP_W+:RP_W];
      end else begin
        reliability[i*RP_W+:RP_W] = {RP_W{1'b0}};
      end
    end
  end

  reg [MPAR*W_W-1:0] base_reg;
  reg [MPAR*RP_W-1:0] reliability_reg;
  reg [MPAR-1:0] decision1_reg;
  reg [MPAR-1:0] shortened1_reg;
  reg [MPAR-1:0] dold1_reg;
  reg has1_reg;
  reg [`EKT_ALPHA_W-1:0] alpha1_reg;

  always @(posedge clk_gated) begin
    if (stage_valid_reg[0]) begin
      base_reg <= base;
      reliability_reg <= reliability;
      decision1_reg <= decision;
      shortened1_reg <= shortened;
      dold1_reg <= dold0_reg;
      has1_reg <= has;
      alpha1_reg <= result_alpha[read_sel_reg*`EKT_ALPHA_W+:`EKT_ALPHA_W];
    end
  end

  // W and its magnitude
  reg [MPAR*W_W-1:0] w_next;
  reg [MPAR*ABS_W-1:0] abs_next;
  reg [W_W-1:0] w_ext;
  reg [W_W-1:0] w_diff;
  reg [ABS_W-1:0] w_neg;

  always @(*) begin : extrinsic_form
    integer i;
    for (i = 0; i < MPAR; i = i + 1) begin
      w_ext = {{(W_W - RP_W) {reliability_reg[i*RP_W+RP_W-1]}}, reliability_reg[i*RP_W+:RP_W]};
      w_diff = base_reg[i*W_W+:W_W] - w_ext;
      w_neg = w_ext[ABS_W-1:0] - base_reg[i*W_W+:ABS_W];
      w_next[i*W_W+:W_W] = w_diff;
      abs_next[i*ABS_W+:ABS_W] = w_diff[W_W-1] ? w_neg : w_diff[ABS_W-1:0];
    end
  end

  reg [MPAR*W_W-1:0] w2_reg;
  reg [MPAR*ABS_W-1:0] abs2_reg;
  reg [MPAR-1:0] decision2_reg;
  reg [MPAR-1:0] shortened2_reg;
  reg [MPAR-1:0] dold2_reg;
  reg has2_reg;
  reg [`EKT_ALPHA_W-1:0] alpha2_reg;

  always @(posedge clk_gated) begin
    if (stage_valid_reg[1]) begin
      w2_reg <= w_next;
      abs2_reg <= abs_next;
      decision2_reg <= decision1_reg;
      shortened2_reg <= shortened1_reg;
      dold2_reg <= dold1_reg;
      has2_reg <= has1_reg;
      alpha2_reg <= alpha1_reg;
    end
  end

  // Scale by alpha
  reg [MPAR*PROD_W-1:0] product_next;

  always @(*) begin : alpha_scale
    integer i;
    for (i = 0; i < MPAR; i = i + 1) begin
      product_next[i*PROD_W+:PROD_W] = {{ABS_W{1'b0}}, alpha2_reg} *
          {{`EKT_ALPHA_W{1'b0}}, abs2_reg[i*ABS_W+:ABS_W]} + ROUND_HALF;
    end
  end

  reg [MPAR*PROD_W-1:0] product_reg;
  reg [MPAR*W_W-1:0] w3_reg;
  reg [MPAR-1:0] decision3_reg;
  reg [MPAR-1:0] shortened3_reg;
  reg [MPAR-1:0] dold3_reg;
  reg has3_reg;

  always @(posedge clk_gated) begin
    if (stage_valid_reg[2]) begin
      product_reg <= product_next;
      w3_reg <= w2_reg;
      decision3_reg <= decision2_reg;
      shortened3_reg <= shortened2_reg;
      dold3_reg <= dold2_reg;
      has3_reg <= has2_reg;
    end
  end

  // Saturate, sign and write-back values
  reg [MPAR*V_W-1:0] v_next;
  reg [MPAR-1:0] d_next;
  reg [PROD_W-5:0] scaled;
  reg [V_W-1:0] magnitude;

  always @(*) begin : write_back
    integer i;
    for (i = 0; i < MPAR; i = i + 1) begin
      scaled = product_reg[i*PROD_W+4+:PROD_W-4];
      magnitude = (scaled > VMAX_WIDE) ? VMAX_V : scaled[V_W-1:0];
      if (shortened3_reg[i]) begin
        v_next[i*V_W+:V_W] = {V_W{1'b0}};
        d_next[i] = 1'b0;
      end else begin
        v_next[i*V_W+:V_W] = w3_reg[i*W_W+W_W-1] ? (~magnitude + 1'b1) : magnitude;
        d_next[i] = decision3_reg[i];
      end
    end
  end

  reg [MPAR*V_W-1:0] v_reg;
  reg [MPAR-1:0] d_reg;
  reg [MPAR*W_W-1:0] w4_reg;
  reg codeword_reg;
  reg changed_reg;

  always @(posedge clk_gated) begin
    if (stage_valid_reg[3]) begin
      v_reg <= v_next;
      d_reg <= d_next;
      w4_reg <= w3_reg;
      codeword_reg <= has3_reg;
      changed_reg <= (changed_reg & ~stage_first_reg[3]) | (d_next != dold3_reg);
    end
  end

  assign out_valid = stage_valid_reg[STAGES];
  assign out_first = stage_first_reg[STAGES];
  assign out_last = stage_last_reg[STAGES];
  assign out_v = v_reg;
  assign out_d = d_reg;
  assign out_w = w4_reg;
  assign out_codeword = codeword_reg;
  assign out_changed = changed_reg;

endmodule
