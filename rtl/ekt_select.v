// We score the candidates of a band as algebraic hands them over, PPC a
// cycle in pattern order, and keep the decision and up to three distinct
// competitors sorted by metric. A candidate is held as the mask of positions
// where it differs from y, and two candidates are the same codeword when their
// masks match. After the last pattern the list is turned into a per-position
// competitor pick and written to one half of a double buffer that emit reads.
// A word of length n keeps its parity bit at position n-1 of the mask, so the
// masks of shorter words leave the positions from n upwards clear.
`include "ekt_defs.vh"

module ekt_select (
    clk,
    rst_n,
    clk_gated,
    band_start,
    band_bank,
    gate_en,
    cand_valid,
    cand_pattern,
    cand_ok,
    cand_nerr,
    cand_err,
    ctx_rd_bank,
    ctx_least_pos,
    ctx_least_mag,
    ctx_parity,
    ctx_comp,
    ctx_shortening,
    ctx_coef,
    ctx_adapt,
    ctx_beta,
    mag_rd_bank,
    mag_rd_pos,
    mag_rd_data,
    mag_rd_last_pos,
    mag_rd_last,
    result_has,
    result_mask,
    result_pick,
    result_delta,
    result_comp,
    result_shortening,
    result_coef,
    result_adapt,
    result_beta
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;
  parameter integer BANK_W = 2;

  `include "ekt_params.vh"

  localparam integer N = `EKT_N;
  localparam integer POS_W = `EKT_POS_W;
  localparam integer NLEAST = `EKT_NLEAST;
  localparam integer NCOMP = `EKT_NCOMP;
  localparam integer NKEEP = NCOMP + 1;
  localparam integer HOLD = ALG_LAT + `EKT_NPAT / PPC - 1 + SEL_LAT;
  localparam integer HOLD_W = $clog2(HOLD + 1);
  localparam integer COMP_W = `EKT_COMP_W;
  localparam integer PARITY_POS = N - 1;
  localparam integer PARITY_POS_X = `EKT_N3 - 1;
  localparam integer PARITY_POS_Z = `EKT_NZ - 1;
  localparam integer LAST_INDEX = `EKT_NPAT - PPC;
  localparam [`EKT_PAT_W-1:0] LAST_PATTERN = LAST_INDEX[`EKT_PAT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire clk_gated;
  input wire band_start;
  input wire [BANK_W-1:0] band_bank;
  output wire gate_en;
  input wire cand_valid;
  input wire [`EKT_PAT_W-1:0] cand_pattern;
  input wire [PPC-1:0] cand_ok;
  input wire [PPC*2-1:0] cand_nerr;
  input wire [PPC*NCOMP*POS_W-1:0] cand_err;
  output wire [BANK_W-1:0] ctx_rd_bank;
  input wire [NLEAST*POS_W-1:0] ctx_least_pos;
  input wire [NLEAST*MAG_W-1:0] ctx_least_mag;
  input wire ctx_parity;
  input wire [COMP_W-1:0] ctx_comp;
  input wire [`EKT_SHORT_W-1:0] ctx_shortening;
  input wire [`EKT_COEF_W-1:0] ctx_coef;
  input wire ctx_adapt;
  input wire [BETA_W-1:0] ctx_beta;
  output wire [BANK_W-1:0] mag_rd_bank;
  output wire [PPC*NCOMP*POS_W-1:0] mag_rd_pos;
  input wire [PPC*NCOMP*MAG_W-1:0] mag_rd_data;
  output wire [POS_W-1:0] mag_rd_last_pos;
  input wire [MAG_W-1:0] mag_rd_last;
  output wire [1:0] result_has;
  output wire [2*N-1:0] result_mask;
  output wire [2*2*N-1:0] result_pick;
  output wire [2*NCOMP*MET_W-1:0] result_delta;
  output wire [2*COMP_W-1:0] result_comp;
  output wire [2*`EKT_SHORT_W-1:0] result_shortening;
  output wire [2*`EKT_COEF_W-1:0] result_coef;
  output wire [1:0] result_adapt;
  output wire [2*BETA_W-1:0] result_beta;

  // Bank index, delayed to the cycle before the first candidate
  localparam integer LINE = ALG_LAT - 1;

  reg [LINE-1:0] line_start_reg;
  reg [LINE*BANK_W-1:0] line_bank_reg;
  wire ctx_load;

  always @(posedge clk) begin : line_shift
    integer k;
    if (!rst_n) begin
      line_start_reg <= {LINE{1'b0}};
      line_bank_reg  <= {(LINE * BANK_W) {1'b0}};
    end else begin
      line_start_reg[0] <= band_start;
      line_bank_reg[0+:BANK_W] <= band_bank;
      for (k = 1; k < LINE; k = k + 1) begin
        line_start_reg[k] <= line_start_reg[k-1];
        line_bank_reg[k*BANK_W+:BANK_W] <= line_bank_reg[(k-1)*BANK_W+:BANK_W];
      end
    end
  end

  assign ctx_load = line_start_reg[LINE-1];
  assign ctx_rd_bank = line_bank_reg[(LINE-1)*BANK_W+:BANK_W];

  // Stage flags and the process gate, ungated
  reg [1:0] stage_valid_reg;
  reg [1:0] stage_first_reg;
  reg [1:0] stage_last_reg;
  reg handoff_reg;
  reg write_sel_reg;
  reg [HOLD_W-1:0] hold_reg;
  wire cand_first;
  wire cand_last;

  assign cand_first = cand_valid && (cand_pattern == {`EKT_PAT_W{1'b0}});
  assign cand_last  = cand_valid && (cand_pattern == LAST_PATTERN);

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 2'b00;
      stage_first_reg <= 2'b00;
      stage_last_reg <= 2'b00;
      handoff_reg <= 1'b0;
      write_sel_reg <= 1'b0;
      hold_reg <= {HOLD_W{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[0], cand_valid};
      stage_first_reg <= {stage_first_reg[0], cand_first};
      stage_last_reg <= {stage_last_reg[0], cand_last};
      handoff_reg <= stage_valid_reg[1] & stage_last_reg[1];
      if (handoff_reg) begin
        write_sel_reg <= ~write_sel_reg;
      end
      if (band_start) begin
        hold_reg <= HOLD[HOLD_W-1:0];
      end else if (hold_reg != {HOLD_W{1'b0}}) begin
        hold_reg <= hold_reg - 1'b1;
      end
    end
  end

  assign gate_en = band_start | (hold_reg != {HOLD_W{1'b0}});

  // Band context
  reg [NLEAST*POS_W-1:0] work_pos_reg;
  reg [NLEAST*MAG_W-1:0] work_mag_reg;
  reg work_parity_reg;
  reg [COMP_W-1:0] work_comp_reg;
  reg [POS_W-1:0] work_parity_pos_reg;
  reg [BANK_W-1:0] work_bank_reg;
  reg [`EKT_SHORT_W-1:0] work_shortening_reg;
  reg [`EKT_COEF_W-1:0] work_coef_reg;
  reg work_adapt_reg;
  reg [BETA_W-1:0] work_beta_reg;
  reg [COMP_W-1:0] tail_comp_reg;
  reg [`EKT_SHORT_W-1:0] tail_shortening_reg;
  reg [`EKT_COEF_W-1:0] tail_coef_reg;
  reg tail_adapt_reg;
  reg [BETA_W-1:0] tail_beta_reg;

  // We keep the fields emit needs apart until the handoff, because the next
  // band's context is loaded while this band's last pattern is scored.
  always @(posedge clk_gated) begin
    if (ctx_load) begin
      work_pos_reg <= ctx_least_pos;
      work_mag_reg <= ctx_least_mag;
      work_parity_reg <= ctx_parity;
      work_comp_reg <= ctx_comp;
      if (ctx_comp == `EKT_COMP_X) begin
        work_parity_pos_reg <= PARITY_POS_X[POS_W-1:0];
      end else if (ctx_comp == `EKT_COMP_Z) begin
        work_parity_pos_reg <= PARITY_POS_Z[POS_W-1:0];
      end else begin
        work_parity_pos_reg <= PARITY_POS[POS_W-1:0];
      end
      work_bank_reg <= ctx_rd_bank;
      work_shortening_reg <= ctx_shortening;
      work_coef_reg <= ctx_coef;
      work_adapt_reg <= ctx_adapt;
      work_beta_reg <= ctx_beta;
    end
    if (cand_last) begin
      tail_comp_reg <= work_comp_reg;
      tail_shortening_reg <= work_shortening_reg;
      tail_coef_reg <= work_coef_reg;
      tail_adapt_reg <= work_adapt_reg;
      tail_beta_reg <= work_beta_reg;
    end
  end

  assign mag_rd_bank = work_bank_reg;
  assign mag_rd_pos = cand_err;
  assign mag_rd_last_pos = work_parity_pos_reg;

  // Candidate scores, entry e for pattern cand_pattern + e. Only the pair
  // compares the stage-one masks.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PPC*N-1:0] score_mask1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PPC*MET_W-1:0] score_metric;
  wire [PPC*N-1:0] score_mask;
  wire [PPC-1:0] score_ok;

  genvar e;
  genvar g;
  generate
    for (e = 0; e < PPC; e = e + 1) begin : score
      localparam [`EKT_PAT_W-1:0] OFFSET = e;

      ekt_select_score #(
          .MPAR     (MPAR),
          .LLR_WIDTH(LLR_WIDTH)
      ) u_score (
          .clk_gated (clk_gated),
          .in_valid  (cand_valid),
          .in_pattern(cand_pattern | OFFSET),
          .in_ok     (cand_ok[e]),
          .in_nerr   (cand_nerr[e*2+:2]),
          .in_err    (cand_err[e*NCOMP*POS_W+:NCOMP*POS_W]),
          .sum_valid (stage_valid_reg[0]),
          .least_pos (work_pos_reg),
          .least_mag (work_mag_reg),
          .parity    (work_parity_reg),
          .comp      (work_comp_reg),
          .parity_pos(work_parity_pos_reg),
          .mag_data  (mag_rd_data[e*NCOMP*MAG_W+:NCOMP*MAG_W]),
          .mag_last  (mag_rd_last),
          .mask1     (score_mask1[e*N+:N]),
          .metric    (score_metric[e*MET_W+:MET_W]),
          .mask      (score_mask[e*N+:N]),
          .ok        (score_ok[e])
      );
    end
  endgenerate

  // Decision and competitors
  wire [NKEEP-1:0] keep_valid;
  wire [NKEEP*MET_W-1:0] keep_metric;
  wire [NKEEP*N-1:0] keep_mask;

  generate
    if (PPC == 1) begin : single
      reg [NKEEP-1:0] keep_valid_reg;
      reg [MET_W-1:0] keep_score_metric[0:NKEEP-1];
      reg [N-1:0] keep_mask_reg[0:NKEEP-1];
      reg [NKEEP-1:0] old_valid;
      reg [NKEEP-1:0] duplicate;
      reg [NKEEP-1:0] better;
      reg take;

      always @(*) begin : keep_compare
        integer i;
        for (i = 0; i < NKEEP; i = i + 1) begin
          old_valid[i] = keep_valid_reg[i] & ~stage_first_reg[1];
          duplicate[i] = old_valid[i] && (keep_mask_reg[i] == score_mask);
          better[i] = !old_valid[i] || (score_metric < keep_score_metric[i]);
        end
        take = score_ok[0] && (duplicate == {NKEEP{1'b0}}) && better[NKEEP-1];
      end

      // The list stays sorted and better[] is a thermometer code. The new
      // entry goes in at its first set bit and pushes the rest down by one.
      always @(posedge clk_gated) begin : keep_update
        integer k;
        if (!rst_n) begin
          keep_valid_reg <= {NKEEP{1'b0}};
        end else if (stage_valid_reg[1]) begin
          if (take && better[0]) begin
            keep_valid_reg[0]  <= 1'b1;
            keep_score_metric[0] <= score_metric;
            keep_mask_reg[0]   <= score_mask;
          end else begin
            keep_valid_reg[0] <= old_valid[0];
          end
          for (k = 1; k < NKEEP; k = k + 1) begin
            if (take && better[k]) begin
              if (!better[k-1]) begin
                keep_valid_reg[k]  <= 1'b1;
                keep_score_metric[k] <= score_metric;
                keep_mask_reg[k]   <= score_mask;
              end else begin
                keep_valid_reg[k]  <= old_valid[k-1];
                keep_score_metric[k] <= keep_score_metric[k-1];
                keep_mask_reg[k]   <= keep_mask_reg[k-1];
              end
            end else begin
              keep_valid_reg[k] <= old_valid[k];
            end
          end
        end
      end

      for (g = 0; g < NKEEP; g = g + 1) begin : pack
        assign keep_metric[g*MET_W+:MET_W] = keep_score_metric[g];
        assign keep_mask[g*N+:N] = keep_mask_reg[g];
      end

      assign keep_valid = keep_valid_reg;
    end else begin : pair
      ekt_select_pair #(
          .MPAR     (MPAR),
          .LLR_WIDTH(LLR_WIDTH)
      ) u_pair (
          .clk_gated    (clk_gated),
          .rst_n        (rst_n),
          .same_valid   (stage_valid_reg[0]),
          .first_mask1  (score_mask1[0+:N]),
          .second_mask1 (score_mask1[N+:N]),
          .update       (stage_valid_reg[1]),
          .restart      (stage_first_reg[1]),
          .first_ok     (score_ok[0]),
          .first_metric (score_metric[0+:MET_W]),
          .first_mask   (score_mask[0+:N]),
          .second_ok    (score_ok[1]),
          .second_metric(score_metric[MET_W+:MET_W]),
          .second_mask  (score_mask[N+:N]),
          .keep_valid   (keep_valid),
          .keep_metric  (keep_metric),
          .keep_mask    (keep_mask)
      );
    end
  endgenerate

  // Handoff to emit
  reg [2*N-1:0] pick;
  reg [NCOMP*MET_W-1:0] delta;
  reg [NCOMP-1:0] differs;

  always @(*) begin : emit_fields
    integer i;
    integer k;
    for (i = 0; i < N; i = i + 1) begin
      for (k = 0; k < NCOMP; k = k + 1) begin
        differs[k] = keep_valid[k+1] && (keep_mask[(k+1)*N+i] != keep_mask[i]);
      end
      if (differs[0]) begin
        pick[2*i+:2] = 2'd1;
      end else if (differs[1]) begin
        pick[2*i+:2] = 2'd2;
      end else if (differs[2]) begin
        pick[2*i+:2] = 2'd3;
      end else begin
        pick[2*i+:2] = 2'd0;
      end
    end
    for (k = 0; k < NCOMP; k = k + 1) begin
      delta[k*MET_W+:MET_W] = keep_metric[(k+1)*MET_W+:MET_W] - keep_metric[0+:MET_W];
    end
  end

  reg has_reg[0:1];
  reg [N-1:0] mask_reg[0:1];
  reg [2*N-1:0] pick_reg[0:1];
  reg [NCOMP*MET_W-1:0] delta_reg[0:1];
  reg [COMP_W-1:0] comp_reg[0:1];
  reg [`EKT_SHORT_W-1:0] shortening_reg[0:1];
  reg [`EKT_COEF_W-1:0] coef_reg[0:1];
  reg adapt_reg[0:1];
  reg [BETA_W-1:0] beta_reg[0:1];

  always @(posedge clk_gated) begin
    if (handoff_reg) begin
      has_reg[write_sel_reg] <= keep_valid[0];
      mask_reg[write_sel_reg] <= keep_mask[0+:N];
      pick_reg[write_sel_reg] <= pick;
      delta_reg[write_sel_reg] <= delta;
      comp_reg[write_sel_reg] <= tail_comp_reg;
      shortening_reg[write_sel_reg] <= tail_shortening_reg;
      coef_reg[write_sel_reg] <= tail_coef_reg;
      adapt_reg[write_sel_reg] <= tail_adapt_reg;
      beta_reg[write_sel_reg] <= tail_beta_reg;
    end
  end

  assign result_has = {has_reg[1], has_reg[0]};
  assign result_mask = {mask_reg[1], mask_reg[0]};
  assign result_pick = {pick_reg[1], pick_reg[0]};
  assign result_delta = {delta_reg[1], delta_reg[0]};
  assign result_comp = {comp_reg[1], comp_reg[0]};
  assign result_shortening = {shortening_reg[1], shortening_reg[0]};
  assign result_coef = {coef_reg[1], coef_reg[0]};
  assign result_adapt = {adapt_reg[1], adapt_reg[0]};
  assign result_beta = {beta_reg[1], beta_reg[0]};

endmodule
