// We form W, V and D for m positions a cycle from the band's R', its old D and
// the select result in the half of the double buffer that belongs to this
// band. W comes from the first competitor that differs from the decision at a
// position, or from beta where none does, and V is W scaled by the effective
// coefficient A/128, rounded half up and saturated. The band's changed and
// codeword flags come with its last word, and for an adaptive band every word
// also carries its |W| sum and beta count. Only the samples set in emit_mask
// count, and the band ends with the word that holds position n-1 of the
// band's component.
`include "ekt_defs.vh"

module ekt_emit (
    clk,
    rst_n,
    clk_gated,
    emit_valid,
    emit_mask,
    emit_rp,
    emit_dold,
    gate_en,
    result_has,
    result_mask,
    result_pick,
    result_delta,
    result_comp,
    result_shortening,
    result_coef,
    result_adapt,
    result_beta,
    out_valid,
    out_first,
    out_last,
    out_v,
    out_d,
    out_w,
    out_wsum,
    out_bcount,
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
  localparam integer COEF_W = `EKT_COEF_W;
  localparam integer SHIFT = `EKT_COEF_SHIFT;
  localparam integer PROD_W = COEF_W + ABS_W;
  localparam integer SCALED_W = PROD_W - SHIFT;
  localparam integer STAGES = LANE_EMIT_LAT - 1;
  localparam integer COMP_W = `EKT_COMP_W;
  localparam integer LAST_WORD = TILES - 1;
  localparam integer LAST_WORD_X = `EKT_N3 / MPAR - 1;
  localparam integer LAST_WORD_Z = `EKT_NZ / MPAR - 1;
  localparam [PROD_W-1:0] ROUND_HALF = 1 << (SHIFT - 1);
  localparam [SCALED_W-1:0] VMAX_WIDE = {{(SCALED_W - Q) {1'b0}}, {Q{1'b1}}};
  localparam [V_W-1:0] VMAX_V = {1'b0, {Q{1'b1}}};

  input wire clk;
  input wire rst_n;
  input wire clk_gated;
  input wire emit_valid;
  input wire [MPAR-1:0] emit_mask;
  input wire [MPAR*RP_W-1:0] emit_rp;
  input wire [MPAR-1:0] emit_dold;
  output wire gate_en;
  input wire [1:0] result_has;
  input wire [2*N-1:0] result_mask;
  input wire [2*2*N-1:0] result_pick;
  input wire [2*NCOMP*MET_W-1:0] result_delta;
  input wire [2*COMP_W-1:0] result_comp;
  input wire [2*`EKT_SHORT_W-1:0] result_shortening;
  input wire [2*COEF_W-1:0] result_coef;
  input wire [1:0] result_adapt;
  input wire [2*BETA_W-1:0] result_beta;
  output wire out_valid;
  output wire out_first;
  output wire out_last;
  output wire [MPAR*V_W-1:0] out_v;
  output wire [MPAR-1:0] out_d;
  output wire [MPAR*W_W-1:0] out_w;
  output wire [LANE_SUM_W-1:0] out_wsum;
  output wire [LANE_CNT_W-1:0] out_bcount;
  output wire out_codeword;
  output wire out_changed;

  // Word base and stage flags, ungated. The base of a word's positions moves
  // on by m after a word whose last sample is valid. The band's last word is
  // known in stage 0, where the select result of the band is in place, and a
  // band may start in the next cycle.
  reg [TILE_W-1:0] base_next_reg;
  reg [TILE_W-1:0] word_reg;
  reg band_open_reg;
  reg read_sel_reg;
  reg [STAGES:0] stage_valid_reg;
  reg [STAGES:0] stage_first_reg;
  reg [STAGES:1] stage_last_reg;
  reg [MPAR-1:0] valid0_reg;
  wire [COMP_W-1:0] comp;
  wire [TILE_W-1:0] last_word;
  wire word_last;
  wire in_first;
  wire [TILE_W-1:0] in_word;

  assign comp = result_comp[read_sel_reg*COMP_W+:COMP_W];
  assign last_word = (comp == `EKT_COMP_X) ? LAST_WORD_X[TILE_W-1:0] :
      (comp == `EKT_COMP_Z) ? LAST_WORD_Z[TILE_W-1:0] : LAST_WORD[TILE_W-1:0];
  assign word_last = stage_valid_reg[0] && valid0_reg[MPAR-1] && (word_reg == last_word);
  assign in_first = emit_valid && (!band_open_reg || word_last);
  assign in_word = in_first ? {TILE_W{1'b0}} : base_next_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      base_next_reg <= {TILE_W{1'b0}};
      word_reg <= {TILE_W{1'b0}};
      band_open_reg <= 1'b0;
      read_sel_reg <= 1'b0;
      valid0_reg <= {MPAR{1'b0}};
      stage_valid_reg <= {(STAGES + 1) {1'b0}};
      stage_first_reg <= {(STAGES + 1) {1'b0}};
      stage_last_reg <= {STAGES{1'b0}};
    end else begin
      if (emit_valid) begin
        base_next_reg <= in_word + {{(TILE_W - 1) {1'b0}}, emit_mask[MPAR-1]};
        word_reg <= in_word;
        valid0_reg <= emit_mask;
        band_open_reg <= 1'b1;
      end else if (word_last) begin
        band_open_reg <= 1'b0;
      end
      if (word_last) begin
        read_sel_reg <= ~read_sel_reg;
      end
      stage_valid_reg <= {stage_valid_reg[STAGES-1:0], emit_valid};
      stage_first_reg <= {stage_first_reg[STAGES-1:0], in_first};
      stage_last_reg  <= {stage_last_reg[STAGES-1:1], word_last};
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
  wire adapt;
  wire [`EKT_SHORT_W-1:0] shortening;
  wire [BETA_W-1:0] beta;
  wire [NCOMP*MET_W-1:0] deltas;
  wire [MPAR-1:0] mask_slice;
  wire [2*MPAR-1:0] pick_slice;
  reg [MPAR-1:0] decision;
  reg [MPAR-1:0] shortened;
  reg [MPAR-1:0] competitor;
  reg [MPAR-1:0] beta_count;
  reg [MPAR*W_W-1:0] base;
  reg [MPAR*RP_W-1:0] reliability;
  reg [W_W-1:0] term;
  reg [1:0] pick;
  reg [POS_W-1:0] position;

  assign has = result_has[read_sel_reg];
  assign adapt = result_adapt[read_sel_reg];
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
      competitor[i] = adapt & has & valid0_reg[i] & ~shortened[i] & (pick != 2'd0);
      beta_count[i] = adapt & has & valid0_reg[i] & ~shortened[i] & (pick == 2'd0);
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
  reg [MPAR-1:0] competitor1_reg;
  reg [MPAR-1:0] beta_count1_reg;
  reg [MPAR-1:0] dold1_reg;
  reg [MPAR-1:0] valid1_reg;
  reg has1_reg;
  reg [COEF_W-1:0] coef1_reg;

  always @(posedge clk_gated) begin
    if (stage_valid_reg[0]) begin
      base_reg <= base;
      reliability_reg <= reliability;
      decision1_reg <= decision;
      shortened1_reg <= shortened;
      competitor1_reg <= competitor;
      beta_count1_reg <= beta_count;
      dold1_reg <= dold0_reg;
      valid1_reg <= valid0_reg;
      has1_reg <= has;
      coef1_reg <= result_coef[read_sel_reg*COEF_W+:COEF_W];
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
  reg [MPAR-1:0] competitor2_reg;
  reg [MPAR-1:0] beta_count2_reg;
  reg [MPAR-1:0] dold2_reg;
  reg [MPAR-1:0] valid2_reg;
  reg has2_reg;
  reg [COEF_W-1:0] coef2_reg;

  always @(posedge clk_gated) begin
    if (stage_valid_reg[1]) begin
      w2_reg <= w_next;
      abs2_reg <= abs_next;
      decision2_reg <= decision1_reg;
      shortened2_reg <= shortened1_reg;
      competitor2_reg <= competitor1_reg;
      beta_count2_reg <= beta_count1_reg;
      dold2_reg <= dold1_reg;
      valid2_reg <= valid1_reg;
      has2_reg <= has1_reg;
      coef2_reg <= coef1_reg;
    end
  end

  // Scale by A
  reg [MPAR*PROD_W-1:0] product_next;

  always @(*) begin : coef_scale
    integer i;
    for (i = 0; i < MPAR; i = i + 1) begin
      product_next[i*PROD_W+:PROD_W] = {{ABS_W{1'b0}}, coef2_reg} *
          {{COEF_W{1'b0}}, abs2_reg[i*ABS_W+:ABS_W]} + ROUND_HALF;
    end
  end

  // Word statistics. The flags are clear for bands with ADAPT clear, so the
  // adder inputs stay at zero and the trees do not toggle.
  reg [LANE_SUM_W-1:0] wsum_next;
  reg [LANE_CNT_W-1:0] bcount_next;

  always @(*) begin : word_statistics
    integer i;
    wsum_next   = {LANE_SUM_W{1'b0}};
    bcount_next = {LANE_CNT_W{1'b0}};
    for (i = 0; i < MPAR; i = i + 1) begin
      wsum_next = wsum_next +
          {{(LANE_SUM_W - ABS_W) {1'b0}}, abs2_reg[i*ABS_W+:ABS_W] & {ABS_W{competitor2_reg[i]}}};
      bcount_next = bcount_next + {{(LANE_CNT_W - 1) {1'b0}}, beta_count2_reg[i]};
    end
  end

  // At m = 16 the scaling and the saturation share one stage, which ends the
  // lane's enabled stretch a cycle earlier.
  wire [MPAR*PROD_W-1:0] product3;
  wire [MPAR*W_W-1:0] w3;
  wire [MPAR-1:0] decision3;
  wire [MPAR-1:0] shortened3;
  wire [MPAR-1:0] dold3;
  wire [MPAR-1:0] valid3;
  wire has3;
  wire [LANE_SUM_W-1:0] wsum3;
  wire [LANE_CNT_W-1:0] bcount3;

  generate
    if (STAGES == 4) begin : g_scale_stage
      reg [MPAR*PROD_W-1:0] product_reg;
      reg [MPAR*W_W-1:0] w3_reg;
      reg [MPAR-1:0] decision3_reg;
      reg [MPAR-1:0] shortened3_reg;
      reg [MPAR-1:0] dold3_reg;
      reg [MPAR-1:0] valid3_reg;
      reg has3_reg;
      reg [LANE_SUM_W-1:0] wsum3_reg;
      reg [LANE_CNT_W-1:0] bcount3_reg;

      always @(posedge clk_gated) begin
        if (stage_valid_reg[2]) begin
          product_reg <= product_next;
          w3_reg <= w2_reg;
          decision3_reg <= decision2_reg;
          shortened3_reg <= shortened2_reg;
          dold3_reg <= dold2_reg;
          valid3_reg <= valid2_reg;
          has3_reg <= has2_reg;
          wsum3_reg <= wsum_next;
          bcount3_reg <= bcount_next;
        end
      end

      assign product3 = product_reg;
      assign w3 = w3_reg;
      assign decision3 = decision3_reg;
      assign shortened3 = shortened3_reg;
      assign dold3 = dold3_reg;
      assign valid3 = valid3_reg;
      assign has3 = has3_reg;
      assign wsum3 = wsum3_reg;
      assign bcount3 = bcount3_reg;
    end else begin : g_scale_merged
      assign product3 = product_next;
      assign w3 = w2_reg;
      assign decision3 = decision2_reg;
      assign shortened3 = shortened2_reg;
      assign dold3 = dold2_reg;
      assign valid3 = valid2_reg;
      assign has3 = has2_reg;
      assign wsum3 = wsum_next;
      assign bcount3 = bcount_next;
    end
  endgenerate

  // Saturate, sign and write-back values
  reg [MPAR*V_W-1:0] v_next;
  reg [MPAR-1:0] d_next;
  reg [SCALED_W-1:0] scaled;
  reg [V_W-1:0] magnitude;

  always @(*) begin : write_back
    integer i;
    for (i = 0; i < MPAR; i = i + 1) begin
      scaled = product3[i*PROD_W+SHIFT+:SCALED_W];
      magnitude = (scaled > VMAX_WIDE) ? VMAX_V : scaled[V_W-1:0];
      if (shortened3[i]) begin
        v_next[i*V_W+:V_W] = {V_W{1'b0}};
        d_next[i] = 1'b0;
      end else begin
        v_next[i*V_W+:V_W] = w3[i*W_W+W_W-1] ? (~magnitude + 1'b1) : magnitude;
        d_next[i] = decision3[i];
      end
    end
  end

  reg [MPAR*V_W-1:0] v_reg;
  reg [MPAR-1:0] d_reg;
  reg [MPAR*W_W-1:0] w4_reg;
  reg [LANE_SUM_W-1:0] wsum4_reg;
  reg [LANE_CNT_W-1:0] bcount4_reg;
  reg codeword_reg;
  reg changed_reg;

  always @(posedge clk_gated) begin
    if (stage_valid_reg[STAGES-1]) begin
      v_reg <= v_next;
      d_reg <= d_next;
      w4_reg <= w3;
      wsum4_reg <= wsum3;
      bcount4_reg <= bcount3;
      codeword_reg <= has3;
      changed_reg <= (changed_reg & ~stage_first_reg[STAGES-1]) | (((d_next ^ dold3) & valid3) != {MPAR{1'b0}});
    end
  end

  assign out_valid = stage_valid_reg[STAGES];
  assign out_first = stage_first_reg[STAGES];
  assign out_last = stage_last_reg[STAGES];
  assign out_v = v_reg;
  assign out_d = d_reg;
  assign out_w = w4_reg;
  // Statistics read zero between words, so the engine can add them unqualified
  assign out_wsum = wsum4_reg & {LANE_SUM_W{out_valid}};
  assign out_bcount = bcount4_reg & {LANE_CNT_W{out_valid}};
  assign out_codeword = codeword_reg;
  assign out_changed = changed_reg;

endmodule
