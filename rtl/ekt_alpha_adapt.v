// Effective coefficient A of the two contexts of one engine
`include "ekt_defs.vh"

// Each context keeps the S_C and N_B sums of its frame's current
// half-iteration, fed by the lanes' emit statistics through a pipelined adder
// tree and by the skip counts of iteration control, each tagged with its
// frame's sequence number. A take sets A = 8 x alpha[2]. A continue decision
// sets the next A from the table at once for a frame with ADAPT clear, and
// for an adaptive frame snapshots the sums once they are complete, forms E and
// the numerator, and runs the shared divider.
module ekt_alpha_adapt (
    clk,
    rst_n,
    slot_desc,
    take,
    take_ctx,
    take_slot,
    dec_valid,
    dec_ctx,
    dec_stop,
    dec_half,
    lane_stat_valid,
    lane_stat_wsum,
    lane_stat_bcount,
    lane_stat_ctx,
    lane_stat_seq,
    skip_stat_valid,
    skip_stat_ctx,
    skip_stat_seq,
    skip_stat_count,
    coef,
    coef_update,
    coef_update_ctx,
    coef_update_seq,
    coef_update_half,
    coef_update_value
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer NSLOT = `EKT_NSLOT;
  localparam integer SLOT_IDX_W = `EKT_SLOT_IDX_W;
  localparam integer SEQ_W = `EKT_SEQ_W;
  localparam integer HALF_W = `EKT_HALF_W;
  localparam integer COEF_W = `EKT_COEF_W;
  localparam integer ALPHA_W = `EKT_ALPHA_W;
  localparam integer LANE_W = $clog2(MPAR);
  localparam integer HALF_LANES = MPAR / 2;
  localparam integer TREE_SUM_W = LANE_SUM_W + LANE_W;
  localparam integer TREE_CNT_W = LANE_CNT_W + LANE_W;
  localparam integer PRODUCT_W = NB_W + BETA_W;
  localparam integer SCALED_W = SR_W + ALPHA_W;

  // The last lane statistics of a half-iteration leave the lanes with the
  // merge of its last word, two cycles before the decision, and land in the
  // accumulators four cycles later. The snapshot therefore waits two cycles
  // after the decision, and the bound checker asserts that nothing of the
  // frame is in flight then. The first statistics of the next half-iteration
  // come from its first band's skip decision, more than 20 cycles on.
  localparam integer SNAP_DELAY = 2;

  input wire clk;
  input wire rst_n;
  input wire [NSLOT*DESC_W-1:0] slot_desc;
  input wire take;
  input wire take_ctx;
  input wire [SLOT_IDX_W-1:0] take_slot;
  input wire dec_valid;
  input wire dec_ctx;
  input wire dec_stop;
  input wire [HALF_W-1:0] dec_half;
  input wire [MPAR-1:0] lane_stat_valid;
  input wire [MPAR*LANE_SUM_W-1:0] lane_stat_wsum;
  input wire [MPAR*LANE_CNT_W-1:0] lane_stat_bcount;
  input wire lane_stat_ctx;
  input wire [SEQ_W-1:0] lane_stat_seq;
  input wire skip_stat_valid;
  input wire skip_stat_ctx;
  input wire [SEQ_W-1:0] skip_stat_seq;
  input wire [NB_W-1:0] skip_stat_count;
  output wire [2*COEF_W-1:0] coef;
  output wire coef_update;
  output wire coef_update_ctx;
  output wire [SEQ_W-1:0] coef_update_seq;
  output wire [HALF_W-1:0] coef_update_half;
  output wire [COEF_W-1:0] coef_update_value;

  // Contexts
  reg  [           1:0] ctx_active_reg;
  reg  [           1:0] ctx_adapt_reg;
  reg  [     SEQ_W-1:0] ctx_seq_reg     [0:1];
  reg  [SLOT_IDX_W-1:0] ctx_slot_reg    [0:1];
  reg  [      SR_W-1:0] ctx_sr_reg      [0:1];
  reg  [      SC_W-1:0] acc_sc_reg      [0:1];
  reg  [      NB_W-1:0] acc_nb_reg      [0:1];
  reg  [    COEF_W-1:0] coef_reg        [0:1];

  // Descriptor of a take and of a decision
  wire [    DESC_W-1:0] take_desc;
  wire [    DESC_W-1:0] dec_desc;
  wire [           3:0] dec_alpha_entry;
  wire [           3:0] dec_beta_entry;
  wire [   ALPHA_W-1:0] take_alpha;
  wire [   ALPHA_W-1:0] dec_alpha;
  wire [    BETA_W-1:0] dec_beta;
  wire                  dec_continue;

  assign take_desc       = slot_desc[take_slot*DESC_W+:DESC_W];
  assign dec_desc        = slot_desc[ctx_slot_reg[dec_ctx]*DESC_W+:DESC_W];
  assign take_alpha      = take_desc[DS_PROFILE_LSB+PF_ALPHA_LSB+ALPHA_W+:ALPHA_W];

  // Half-iteration h = dec_half + 1 scales by alpha[h+1], alpha[16] at h = 16
  assign dec_alpha_entry = (dec_half[3:0] == 4'd15) ? 4'd15 : dec_half[3:0] + 4'd1;
  assign dec_beta_entry  = dec_half[3:0];
  assign dec_alpha       = dec_desc[DS_PROFILE_LSB+PF_ALPHA_LSB+dec_alpha_entry*ALPHA_W+:ALPHA_W];
  assign dec_beta        = dec_desc[DS_PROFILE_LSB+PF_BETA_LSB+dec_beta_entry*BETA_W+:BETA_W];
  assign dec_continue    = dec_valid && !dec_stop && ctx_active_reg[dec_ctx];

  // Lane statistics, stage 1: inputs
  reg                       lane_valid_reg;
  reg                       lane_ctx_reg;
  reg [          SEQ_W-1:0] lane_seq_reg;
  reg [MPAR*LANE_SUM_W-1:0] lane_wsum_reg;
  reg [MPAR*LANE_CNT_W-1:0] lane_bcount_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_reg <= 1'b0;
    end else begin
      lane_valid_reg <= |lane_stat_valid;
    end
  end

  always @(posedge clk) begin
    if (|lane_stat_valid) begin
      lane_ctx_reg    <= lane_stat_ctx;
      lane_seq_reg    <= lane_stat_seq;
      lane_wsum_reg   <= lane_stat_wsum;
      lane_bcount_reg <= lane_stat_bcount;
    end
  end

  // Stage 2: the two halves of the lanes
  reg [TREE_SUM_W-1:0] low_wsum;
  reg [TREE_SUM_W-1:0] high_wsum;
  reg [TREE_CNT_W-1:0] low_bcount;
  reg [TREE_CNT_W-1:0] high_bcount;
  integer i;

  always @(*) begin
    low_wsum    = {TREE_SUM_W{1'b0}};
    high_wsum   = {TREE_SUM_W{1'b0}};
    low_bcount  = {TREE_CNT_W{1'b0}};
    high_bcount = {TREE_CNT_W{1'b0}};
    for (i = 0; i < HALF_LANES; i = i + 1) begin
      low_wsum = low_wsum + {{LANE_W{1'b0}}, lane_wsum_reg[i*LANE_SUM_W+:LANE_SUM_W]};
      high_wsum = high_wsum + {{LANE_W{1'b0}}, lane_wsum_reg[(i+HALF_LANES)*LANE_SUM_W+:LANE_SUM_W]};
      low_bcount = low_bcount + {{LANE_W{1'b0}}, lane_bcount_reg[i*LANE_CNT_W+:LANE_CNT_W]};
      high_bcount = high_bcount
          + {{LANE_W{1'b0}}, lane_bcount_reg[(i+HALF_LANES)*LANE_CNT_W+:LANE_CNT_W]};
    end
  end

  reg                  part_valid_reg;
  reg                  part_ctx_reg;
  reg [     SEQ_W-1:0] part_seq_reg;
  reg [TREE_SUM_W-1:0] part_low_wsum_reg;
  reg [TREE_SUM_W-1:0] part_high_wsum_reg;
  reg [TREE_CNT_W-1:0] part_low_bcount_reg;
  reg [TREE_CNT_W-1:0] part_high_bcount_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      part_valid_reg <= 1'b0;
    end else begin
      part_valid_reg <= lane_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (lane_valid_reg) begin
      part_ctx_reg         <= lane_ctx_reg;
      part_seq_reg         <= lane_seq_reg;
      part_low_wsum_reg    <= low_wsum;
      part_high_wsum_reg   <= high_wsum;
      part_low_bcount_reg  <= low_bcount;
      part_high_bcount_reg <= high_bcount;
    end
  end

  // Stage 3: word totals
  reg                  total_valid_reg;
  reg                  total_ctx_reg;
  reg [     SEQ_W-1:0] total_seq_reg;
  reg [TREE_SUM_W-1:0] total_wsum_reg;
  reg [TREE_CNT_W-1:0] total_bcount_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      total_valid_reg <= 1'b0;
    end else begin
      total_valid_reg <= part_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (part_valid_reg) begin
      total_ctx_reg    <= part_ctx_reg;
      total_seq_reg    <= part_seq_reg;
      total_wsum_reg   <= part_low_wsum_reg + part_high_wsum_reg;
      total_bcount_reg <= part_low_bcount_reg + part_high_bcount_reg;
    end
  end

  // Decision pipeline: wait, snapshot, products, estimate, division
  reg  [SNAP_DELAY-1:0] wait_reg;
  reg                   pend_ctx_reg;
  reg  [     SEQ_W-1:0] pend_seq_reg;
  reg  [    HALF_W-1:0] pend_half_reg;
  reg  [   ALPHA_W-1:0] pend_alpha_reg;
  reg  [    BETA_W-1:0] pend_beta_reg;
  reg  [      SR_W-1:0] pend_sr_reg;
  reg                   snap_valid_reg;
  reg  [      SC_W-1:0] snap_sc_reg;
  reg  [      NB_W-1:0] snap_nb_reg;
  reg                   product_valid_reg;
  reg  [      SC_W-1:0] product_sc_reg;
  reg  [ PRODUCT_W-1:0] product_nb_reg;
  reg  [  SCALED_W-1:0] scaled_sr_reg;
  reg                   estimate_valid_reg;
  reg  [     EST_W-1:0] estimate_reg;
  reg  [     NUM_W-1:0] numerator_reg;
  reg                   table_valid_reg;
  wire                  snap_now;
  wire                  divide_start;
  // Busy is watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  divide_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  divide_done;
  wire [    COEF_W-1:0] divide_quotient;
  wire [    COEF_W-1:0] pend_table;

  assign snap_now     = wait_reg[SNAP_DELAY-1];
  assign divide_start = estimate_valid_reg && (estimate_reg != {EST_W{1'b0}});
  assign pend_table   = {pend_alpha_reg, 3'b000};

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg           <= {SNAP_DELAY{1'b0}};
      snap_valid_reg     <= 1'b0;
      product_valid_reg  <= 1'b0;
      estimate_valid_reg <= 1'b0;
      table_valid_reg    <= 1'b0;
    end else begin
      wait_reg           <= {wait_reg[SNAP_DELAY-2:0], dec_continue && ctx_adapt_reg[dec_ctx]};
      snap_valid_reg     <= snap_now;
      product_valid_reg  <= snap_valid_reg;
      estimate_valid_reg <= product_valid_reg;
      table_valid_reg    <= dec_continue && !ctx_adapt_reg[dec_ctx];
    end
  end

  always @(posedge clk) begin
    if (dec_continue) begin
      pend_ctx_reg   <= dec_ctx;
      pend_seq_reg   <= ctx_seq_reg[dec_ctx];
      pend_half_reg  <= dec_half + 1'b1;
      pend_alpha_reg <= dec_alpha;
      pend_beta_reg  <= dec_beta;
      pend_sr_reg    <= ctx_sr_reg[dec_ctx];
    end
    if (snap_now) begin
      snap_sc_reg <= acc_sc_reg[pend_ctx_reg];
      snap_nb_reg <= acc_nb_reg[pend_ctx_reg];
    end
    if (snap_valid_reg) begin
      product_sc_reg <= snap_sc_reg;
      product_nb_reg <= snap_nb_reg * pend_beta_reg;
      scaled_sr_reg  <= pend_sr_reg * pend_alpha_reg;
    end
    if (product_valid_reg) begin
      estimate_reg  <= {1'b0, product_sc_reg} + {{(EST_W - PRODUCT_W) {1'b0}}, product_nb_reg};
      numerator_reg <= {scaled_sr_reg, 3'b000};
    end
  end

  ekt_coef_divide #(
      .NUM_W(NUM_W),
      .EST_W(EST_W)
  ) u_divide (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (divide_start),
      .numerator(numerator_reg),
      .estimate (estimate_reg),
      .busy     (divide_busy),
      .done     (divide_done),
      .quotient (divide_quotient)
  );

  // Result of a decision, applied at once or held for a cycle behind a take
  reg               held_valid_reg;
  reg               held_ctx_reg;
  reg  [ SEQ_W-1:0] held_seq_reg;
  reg  [HALF_W-1:0] held_half_reg;
  reg  [COEF_W-1:0] held_value_reg;
  wire              result_valid;
  wire              result_ctx;
  wire [ SEQ_W-1:0] result_seq;
  wire [HALF_W-1:0] result_half;
  wire [COEF_W-1:0] result_value;
  wire              result_current;
  wire              zero_estimate;

  assign zero_estimate = estimate_valid_reg && (estimate_reg == {EST_W{1'b0}});
  assign result_valid = held_valid_reg || table_valid_reg || zero_estimate || divide_done;
  assign result_ctx = held_valid_reg ? held_ctx_reg : pend_ctx_reg;
  assign result_seq = held_valid_reg ? held_seq_reg : pend_seq_reg;
  assign result_half = held_valid_reg ? held_half_reg : pend_half_reg;
  assign result_value   = held_valid_reg ? held_value_reg : (divide_done ? divide_quotient : pend_table);

  // A result whose context has since taken another frame is dropped
  assign result_current = ctx_active_reg[result_ctx] && (ctx_seq_reg[result_ctx] == result_seq);

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid_reg <= 1'b0;
    end else begin
      held_valid_reg <= take && result_valid;
    end
  end

  always @(posedge clk) begin
    if (take && result_valid) begin
      held_ctx_reg   <= result_ctx;
      held_seq_reg   <= result_seq;
      held_half_reg  <= result_half;
      held_value_reg <= result_value;
    end
  end

  // Contexts, sums and A
  reg                  update_reg;
  reg                  update_ctx_reg;
  reg     [ SEQ_W-1:0] update_seq_reg;
  reg     [HALF_W-1:0] update_half_reg;
  reg     [COEF_W-1:0] update_value_reg;
  wire    [       1:0] lane_hit;
  wire    [       1:0] skip_hit;
  integer              c;

  assign lane_hit[0] = total_valid_reg && !total_ctx_reg && (total_seq_reg == ctx_seq_reg[0]);
  assign lane_hit[1] = total_valid_reg && total_ctx_reg && (total_seq_reg == ctx_seq_reg[1]);
  assign skip_hit[0] = skip_stat_valid && !skip_stat_ctx && (skip_stat_seq == ctx_seq_reg[0]);
  assign skip_hit[1] = skip_stat_valid && skip_stat_ctx && (skip_stat_seq == ctx_seq_reg[1]);

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_active_reg <= 2'b00;
      ctx_adapt_reg  <= 2'b00;
      update_reg     <= 1'b0;
      for (c = 0; c < 2; c = c + 1) begin
        ctx_seq_reg[c]  <= {SEQ_W{1'b0}};
        ctx_slot_reg[c] <= {SLOT_IDX_W{1'b0}};
        ctx_sr_reg[c]   <= {SR_W{1'b0}};
        acc_sc_reg[c]   <= {SC_W{1'b0}};
        acc_nb_reg[c]   <= {NB_W{1'b0}};
        coef_reg[c]     <= {COEF_W{1'b0}};
      end
    end else begin
      update_reg <= take || (result_valid && result_current);
      if (dec_valid && dec_stop) begin
        ctx_active_reg[dec_ctx] <= 1'b0;
      end
      for (c = 0; c < 2; c = c + 1) begin
        if (take && (take_ctx == c[0])) begin
          acc_sc_reg[c] <= {SC_W{1'b0}};
          acc_nb_reg[c] <= {NB_W{1'b0}};
        end else if (snap_now && (pend_ctx_reg == c[0])) begin
          acc_sc_reg[c] <= {SC_W{1'b0}};
          acc_nb_reg[c] <= {NB_W{1'b0}};
        end else begin
          if (lane_hit[c]) begin
            acc_sc_reg[c] <= acc_sc_reg[c] + {{(SC_W - TREE_SUM_W) {1'b0}}, total_wsum_reg};
          end
          acc_nb_reg[c] <= acc_nb_reg[c]
              + (lane_hit[c] ? {{(NB_W - TREE_CNT_W) {1'b0}}, total_bcount_reg} : {NB_W{1'b0}})
              + (skip_hit[c] ? skip_stat_count : {NB_W{1'b0}});
        end
      end
      if (take) begin
        ctx_active_reg[take_ctx] <= 1'b1;
        ctx_adapt_reg[take_ctx]  <= take_desc[DS_PROFILE_LSB+PF_ADAPT_BIT];
        ctx_seq_reg[take_ctx]    <= take_desc[DS_SEQ_LSB+:SEQ_W];
        ctx_slot_reg[take_ctx]   <= take_slot;
        ctx_sr_reg[take_ctx]     <= take_desc[DS_SR_LSB+:SR_W];
        coef_reg[take_ctx]       <= {take_alpha, 3'b000};
      end else if (result_valid && result_current) begin
        coef_reg[result_ctx] <= result_value;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      update_ctx_reg   <= take_ctx;
      update_seq_reg   <= take_desc[DS_SEQ_LSB+:SEQ_W];
      update_half_reg  <= {{(HALF_W - 1) {1'b0}}, 1'b1};
      update_value_reg <= {take_alpha, 3'b000};
    end else if (result_valid) begin
      update_ctx_reg   <= result_ctx;
      update_seq_reg   <= result_seq;
      update_half_reg  <= result_half;
      update_value_reg <= result_value;
    end
  end

  assign coef              = {coef_reg[1], coef_reg[0]};
  assign coef_update       = update_reg;
  assign coef_update_ctx   = update_ctx_reg;
  assign coef_update_seq   = update_seq_reg;
  assign coef_update_half  = update_half_reg;
  assign coef_update_value = update_value_reg;

endmodule
