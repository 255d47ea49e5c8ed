// F, W, V and the word statistics of every emitted word against exact arithmetic
`include "ekt_defs.vh"

module ekt_emit_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    stage_valid,
    word,
    valid,
    has,
    adapt,
    shortening,
    pick_slice,
    beta,
    deltas,
    decision,
    rp_reg,
    base_reg,
    reliability_reg,
    w2_reg,
    abs2_reg,
    coef2_reg,
    shortened2_reg,
    competitor2_reg,
    beta_count2_reg,
    v_reg,
    out_wsum,
    out_bcount
);

  `include "ekt_params.vh"

  localparam integer NCOMP = `EKT_NCOMP;
  localparam integer COEF_W = `EKT_COEF_W;
  localparam integer ABS_W = W_W - 1;
  // Stage of the output registers, 3 where scaling and saturation share a stage
  localparam integer OUT = LANE_EMIT_LAT - 1;

  input wire clk;
  input wire rst_n;
  input wire [OUT:0] stage_valid;
  input wire [TILE_W-1:0] word;
  input wire [MPAR-1:0] valid;
  input wire has;
  input wire adapt;
  input wire [`EKT_SHORT_W-1:0] shortening;
  input wire [2*MPAR-1:0] pick_slice;
  input wire [BETA_W-1:0] beta;
  input wire [NCOMP*MET_W-1:0] deltas;
  input wire [MPAR-1:0] decision;
  input wire [MPAR*RP_W-1:0] rp_reg;
  input wire [MPAR*W_W-1:0] base_reg;
  input wire [MPAR*RP_W-1:0] reliability_reg;
  input wire [MPAR*W_W-1:0] w2_reg;
  input wire [MPAR*ABS_W-1:0] abs2_reg;
  input wire [COEF_W-1:0] coef2_reg;
  input wire [MPAR-1:0] shortened2_reg;
  input wire [MPAR-1:0] competitor2_reg;
  input wire [MPAR-1:0] beta_count2_reg;
  input wire [MPAR*V_W-1:0] v_reg;
  input wire [LANE_SUM_W-1:0] out_wsum;
  input wire [LANE_CNT_W-1:0] out_bcount;

  function automatic int signed_field(input logic [31:0] value, input int width);
    return (value[width-1] && width < 32) ? int'(value) - (1 << width) : int'(value);
  endfunction

  // Magnitude scaled by A / 128, rounded half up and saturated at VMAX
  function automatic int coef_scale(input int coef, input int magnitude, output bit saturated);
    int product;
    product   = (coef * magnitude + 64) >> 7;
    saturated = product > VMAX;
    return saturated ? VMAX : product;
  endfunction

  // Exact values, one pipeline stage behind the design's registers
  int f_exact[MPAR];
  int r_exact[MPAR];
  int w_exact[MPAR];
  int v_exact3[MPAR];
  int v_exact4[MPAR];
  logic [MPAR-1:0] beta_path1;
  logic [MPAR-1:0] beta_path2;
  logic [MPAR-1:0] counted1;
  logic [MPAR-1:0] counted2;
  logic adapt1;
  logic adapt2;
  int wsum_exact3;
  int wsum_exact4;
  int bcount_exact3;
  int bcount_exact4;
  logic decoded_saturated3;
  logic beta_saturated3;
  logic decoded_saturated4;
  logic beta_saturated4;

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      for (int i = 0; i < MPAR; i++) begin
        int pick;
        int term;
        pick = int'(pick_slice[2*i+:2]);
        term = !has ? 0 : (pick == 0) ? int'(beta) : int'(deltas[(pick-1)*MET_W+:MET_W]);
        f_exact[i] <= decision[i] ? -term : term;
        r_exact[i] <= (has && pick != 0) ? signed_field(32'(rp_reg[i*RP_W+:RP_W]), RP_W) : 0;
        beta_path1[i] <= has && (pick == 0);
        counted1[i] <= has && valid[i] && (int'(word) * MPAR + i >= int'(shortening));
      end
      adapt1 <= adapt;
    end

    if (stage_valid[1]) begin
      for (int i = 0; i < MPAR; i++) w_exact[i] <= f_exact[i] - r_exact[i];
      beta_path2 <= beta_path1;
      counted2 <= counted1;
      adapt2 <= adapt1;
    end

    if (stage_valid[2]) begin
      logic decoded_saturated;
      logic beta_saturated;
      int   wsum;
      int   bcount;
      decoded_saturated = 1'b0;
      beta_saturated = 1'b0;
      wsum = 0;
      bcount = 0;
      for (int i = 0; i < MPAR; i++) begin
        int magnitude;
        int scaled;
        bit saturated;
        magnitude = (w_exact[i] < 0) ? -w_exact[i] : w_exact[i];
        scaled = coef_scale(int'(coef2_reg), magnitude, saturated);
        if (adapt2 && counted2[i]) begin
          if (beta_path2[i]) bcount++;
          else wsum += magnitude;
        end
        if (!shortened2_reg[i] && saturated) begin
          if (beta_path2[i]) beta_saturated = 1'b1;
          else decoded_saturated = 1'b1;
        end
        v_exact3[i] <= shortened2_reg[i] ? 0 : (w_exact[i] < 0) ? -scaled : scaled;
      end
      decoded_saturated3 <= decoded_saturated;
      beta_saturated3 <= beta_saturated;
      wsum_exact3 <= wsum;
      bcount_exact3 <= bcount;
    end

    if (OUT == 4 && stage_valid[3]) begin
      v_exact4 <= v_exact3;
      decoded_saturated4 <= decoded_saturated3;
      beta_saturated4 <= beta_saturated3;
      wsum_exact4 <= wsum_exact3;
      bcount_exact4 <= bcount_exact3;
    end
  end

  // Exact values at the output stage
  int v_out[MPAR];
  int wsum_out;
  int bcount_out;
  logic decoded_saturated_out;
  logic beta_saturated_out;

  always_comb begin
    for (int i = 0; i < MPAR; i++) v_out[i] = (OUT == 4) ? v_exact4[i] : v_exact3[i];
    wsum_out = (OUT == 4) ? wsum_exact4 : wsum_exact3;
    bcount_out = (OUT == 4) ? bcount_exact4 : bcount_exact3;
    decoded_saturated_out = (OUT == 4) ? decoded_saturated4 : decoded_saturated3;
    beta_saturated_out = (OUT == 4) ? beta_saturated4 : beta_saturated3;
  end

  logic f_match;
  logic w_match;
  logic v_match;

  always_comb begin
    f_match = 1'b1;
    w_match = 1'b1;
    v_match = 1'b1;
    for (int i = 0; i < MPAR; i++) begin
      if (signed_field(32'(base_reg[i*W_W+:W_W]), W_W) != f_exact[i]) f_match = 1'b0;
      if (signed_field(32'(reliability_reg[i*RP_W+:RP_W]), RP_W) != r_exact[i]) f_match = 1'b0;
      if (signed_field(32'(w2_reg[i*W_W+:W_W]), W_W) != w_exact[i]) w_match = 1'b0;
      if (int'(abs2_reg[i*ABS_W+:ABS_W]) != ((w_exact[i] < 0) ? -w_exact[i] : w_exact[i]))
        w_match = 1'b0;
      if (signed_field(32'(v_reg[i*V_W+:V_W]), V_W) != v_out[i]) v_match = 1'b0;
    end
  end

  // F = (M_c - M_d) pm(d) or beta pm(d), and W = F - R', never wrapped
  a_emit_f_exact :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[1] |-> f_match)
  else $error("emit: F or R' term %h %h off the exact value", base_reg, reliability_reg);

  a_emit_w_exact :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[2] |-> w_match)
  else $error("emit: W %h, |W| %h off the exact difference", w2_reg, abs2_reg);

  // V = sign(W) min(VMAX, (A |W| + 64) >> 7), zero where shortened
  a_emit_v_saturated :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[OUT] |-> v_match)
  else $error("emit: V %h off the saturated exact value", v_reg);

  // |W| sum over competitor positions and beta count, valid and unshortened only
  a_emit_stat_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[OUT] |-> int'(out_wsum) == wsum_out && int'(out_bcount) == bcount_out)
  else
    $error(
        "emit: word statistics %0d %0d, exact %0d %0d",
        out_wsum,
        out_bcount,
        wsum_out,
        bcount_out
    );

  // The statistics adders see zeros for a band with ADAPT clear
  a_emit_stat_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[2] && !adapt2 |-> competitor2_reg == '0 && beta_count2_reg == '0);

  c_emit_v_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) stage_valid[OUT] && decoded_saturated_out);

  c_beta_v_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) stage_valid[OUT] && beta_saturated_out);

  c_emit_stat_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      stage_valid[OUT] && wsum_out > 0 && bcount_out > 0);

endmodule

bind ekt_emit ekt_emit_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_emit_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .stage_valid    (stage_valid_reg),
    .word           (word_reg),
    .valid          (valid0_reg),
    .has            (has),
    .adapt          (adapt),
    .shortening     (shortening),
    .pick_slice     (pick_slice),
    .beta           (beta),
    .deltas         (deltas),
    .decision       (decision),
    .rp_reg         (rp_reg),
    .base_reg       (base_reg),
    .reliability_reg(reliability_reg),
    .w2_reg         (w2_reg),
    .abs2_reg       (abs2_reg),
    .coef2_reg      (coef2_reg),
    .shortened2_reg (shortened2_reg),
    .competitor2_reg(competitor2_reg),
    .beta_count2_reg(beta_count2_reg),
    .v_reg          (v_reg),
    .out_wsum       (out_wsum),
    .out_bcount     (out_bcount)
);
