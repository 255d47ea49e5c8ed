// We score the candidates of a band as algebraic hands them over, one a cycle
// in pattern order, and keep the decision and up to three distinct competitors
// sorted by metric. A candidate is held as the mask of positions where it
// differs from y, and two candidates are the same codeword when their masks
// match. After the last pattern the list is turned into a per-position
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
  localparam integer SUM_W = MAG_W + 1;
  localparam integer HOLD = ALG_LAT + 18;
  localparam integer HOLD_W = $clog2(HOLD + 1);
  localparam integer COMP_W = `EKT_COMP_W;
  localparam integer PARITY_POS = N - 1;
  localparam integer PARITY_POS_X = `EKT_N3 - 1;
  localparam integer PARITY_POS_Z = `EKT_NZ - 1;
  localparam [`EKT_PAT_W-1:0] LAST_PATTERN = {`EKT_PAT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire clk_gated;
  input wire band_start;
  input wire [BANK_W-1:0] band_bank;
  output wire gate_en;
  input wire cand_valid;
  input wire [`EKT_PAT_W-1:0] cand_pattern;
  input wire cand_ok;
  input wire [1:0] cand_nerr;
  input wire [NCOMP*POS_W-1:0] cand_err;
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
  output wire [NCOMP*POS_W-1:0] mag_rd_pos;
  input wire [NCOMP*MAG_W-1:0] mag_rd_data;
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

  // Flipped positions of the pattern
  reg [NLEAST-1:0] flip_set;
  reg [2:0] flip_a_idx;
  reg [2:0] flip_b_idx;
  wire flip_a;
  wire flip_b;

  always @(*) begin : flip_decode
    integer i;
    case (cand_pattern)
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
  reg [N-1:0] mask;
  reg [6*MAG_W-1:0] terms;
  reg [POS_W-1:0] err_pos;
  wire parity_flip;
  wire parity_at_x;
  wire parity_at_z;

  assign parity_flip = work_parity_reg ^ live_a ^ live_b ^ cand_nerr[0];
  assign parity_at_x = work_comp_reg == `EKT_COMP_X;
  assign parity_at_z = work_comp_reg == `EKT_COMP_Z;

  assign pos_a = work_pos_reg[flip_a_idx*POS_W+:POS_W];
  assign pos_b = work_pos_reg[flip_b_idx*POS_W+:POS_W];
  assign mag_a = work_mag_reg[flip_a_idx*MAG_W+:MAG_W];
  assign mag_b = work_mag_reg[flip_b_idx*MAG_W+:MAG_W];
  assign live_a = flip_a && (pos_a != work_parity_pos_reg);
  assign live_b = flip_b && (pos_b != work_parity_pos_reg);
  assign mag_rd_bank = work_bank_reg;
  assign mag_rd_pos = cand_err;
  assign mag_rd_last_pos = work_parity_pos_reg;

  // Neither a flip of the parity position nor a flip cancelled by a located
  // error adds to the metric.
  always @(*) begin : metric_mask
    integer i;
    mask = {N{1'b0}};
    if (live_a) begin
      mask = mask ^ ({{(N - 1) {1'b0}}, 1'b1} << pos_a);
    end
    if (live_b) begin
      mask = mask ^ ({{(N - 1) {1'b0}}, 1'b1} << pos_b);
    end
    for (i = 0; i < NCOMP; i = i + 1) begin
      err_pos = cand_err[i*POS_W+:POS_W];
      err_live[i] = cand_nerr > i[1:0];
      err_hit_a[i] = err_live[i] && live_a && (err_pos == pos_a);
      err_hit_b[i] = err_live[i] && live_b && (err_pos == pos_b);
      if (err_live[i]) begin
        mask = mask ^ ({{(N - 1) {1'b0}}, 1'b1} << err_pos);
      end
    end
    if (parity_at_x) begin
      mask[`EKT_N3-1] = parity_flip;
    end else if (parity_at_z) begin
      mask[`EKT_NZ-1] = parity_flip;
    end else begin
      mask[N-1] = parity_flip;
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
        terms[(2+i)*MAG_W+:MAG_W] = mag_rd_data[i*MAG_W+:MAG_W];
      end
    end
    if (parity_flip) begin
      terms[5*MAG_W+:MAG_W] = mag_rd_last;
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
    if (cand_valid) begin
      terms_reg <= terms;
      mask1_reg <= mask;
      ok1_reg   <= cand_ok;
    end
    if (stage_valid_reg[0]) begin
      metric_reg <= metric_sum;
      mask3_reg  <= mask1_reg;
      ok3_reg    <= ok1_reg;
    end
  end

  // Decision and competitors
  reg [NKEEP-1:0] keep_valid_reg;
  reg [MET_W-1:0] keep_metric_reg[0:NKEEP-1];
  reg [N-1:0] keep_mask_reg[0:NKEEP-1];
  reg [NKEEP-1:0] old_valid;
  reg [NKEEP-1:0] duplicate;
  reg [NKEEP-1:0] better;
  reg take;

  always @(*) begin : keep_compare
    integer i;
    for (i = 0; i < NKEEP; i = i + 1) begin
      old_valid[i] = keep_valid_reg[i] & ~stage_first_reg[1];
      duplicate[i] = old_valid[i] && (keep_mask_reg[i] == mask3_reg);
      better[i] = !old_valid[i] || (metric_reg < keep_metric_reg[i]);
    end
    take = ok3_reg && (duplicate == {NKEEP{1'b0}}) && better[NKEEP-1];
  end

  // The list stays sorted and better[] is a thermometer code. The new entry
  // goes in at its first set bit and pushes the rest down by one.
  always @(posedge clk_gated) begin : keep_update
    integer k;
    if (!rst_n) begin
      keep_valid_reg <= {NKEEP{1'b0}};
    end else if (stage_valid_reg[1]) begin
      if (take && better[0]) begin
        keep_valid_reg[0]  <= 1'b1;
        keep_metric_reg[0] <= metric_reg;
        keep_mask_reg[0]   <= mask3_reg;
      end else begin
        keep_valid_reg[0] <= old_valid[0];
      end
      for (k = 1; k < NKEEP; k = k + 1) begin
        if (take && better[k]) begin
          if (!better[k-1]) begin
            keep_valid_reg[k]  <= 1'b1;
            keep_metric_reg[k] <= metric_reg;
            keep_mask_reg[k]   <= mask3_reg;
          end else begin
            keep_valid_reg[k]  <= old_valid[k-1];
            keep_metric_reg[k] <= keep_metric_reg[k-1];
            keep_mask_reg[k]   <= keep_mask_reg[k-1];
          end
        end else begin
          keep_valid_reg[k] <= old_valid[k];
        end
      end
    end
  end

  // Handoff to emit
  reg [2*N-1:0] pick;
  reg [NCOMP*MET_W-1:0] delta;
  reg [NCOMP-1:0] differs;

  always @(*) begin : emit_fields
    integer i;
    integer k;
    for (i = 0; i < N; i = i + 1) begin
      for (k = 0; k < NCOMP; k = k + 1) begin
        differs[k] = keep_valid_reg[k+1] && (keep_mask_reg[k+1][i] != keep_mask_reg[0][i]);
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
      delta[k*MET_W+:MET_W] = keep_metric_reg[k+1] - keep_metric_reg[0];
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
      has_reg[write_sel_reg] <= keep_valid_reg[0];
      mask_reg[write_sel_reg] <= keep_mask_reg[0];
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
