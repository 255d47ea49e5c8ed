// Adaptive coefficient unit and a changed copy side by side, from reset
`include "ekt_defs.vh"

module alpha_adapt_miter #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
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
    skip_stat_count
);

  `include "ekt_params.vh"

  localparam integer NSLOT = `EKT_NSLOT;
  localparam integer SLOT_IDX_W = `EKT_SLOT_IDX_W;
  localparam integer SEQ_W = `EKT_SEQ_W;
  localparam integer HALF_W = `EKT_HALF_W;
  localparam integer COEF_W = `EKT_COEF_W;

  // Decisions of an engine come at least this many cycles apart. A pass
  // lasts 16 bands or more of at least 16 cycles, so the engine gives 240
  // or more. A result of the unit leaves at most 16 cycles after its
  // decision.
  localparam integer SPACING = 17;
  localparam integer SINCE_W = 5;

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

  wire [2*COEF_W-1:0] gold_coef;
  wire gold_update;
  wire gold_update_ctx;
  wire [SEQ_W-1:0] gold_update_seq;
  wire [HALF_W-1:0] gold_update_half;
  wire [COEF_W-1:0] gold_update_value;
  wire [2*COEF_W-1:0] gate_coef;
  wire gate_update;
  wire gate_update_ctx;
  wire [SEQ_W-1:0] gate_update_seq;
  wire [HALF_W-1:0] gate_update_half;
  wire [COEF_W-1:0] gate_update_value;

  ekt_alpha_adapt #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_desc        (slot_desc),
      .take             (take),
      .take_ctx         (take_ctx),
      .take_slot        (take_slot),
      .dec_valid        (dec_valid),
      .dec_ctx          (dec_ctx),
      .dec_stop         (dec_stop),
      .dec_half         (dec_half),
      .lane_stat_valid  (lane_stat_valid),
      .lane_stat_wsum   (lane_stat_wsum),
      .lane_stat_bcount (lane_stat_bcount),
      .lane_stat_ctx    (lane_stat_ctx),
      .lane_stat_seq    (lane_stat_seq),
      .skip_stat_valid  (skip_stat_valid),
      .skip_stat_ctx    (skip_stat_ctx),
      .skip_stat_seq    (skip_stat_seq),
      .skip_stat_count  (skip_stat_count),
      .coef             (gold_coef),
      .coef_update      (gold_update),
      .coef_update_ctx  (gold_update_ctx),
      .coef_update_seq  (gold_update_seq),
      .coef_update_half (gold_update_half),
      .coef_update_value(gold_update_value)
  );

  alpha_adapt_gate #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_desc        (slot_desc),
      .take             (take),
      .take_ctx         (take_ctx),
      .take_slot        (take_slot),
      .dec_valid        (dec_valid),
      .dec_ctx          (dec_ctx),
      .dec_stop         (dec_stop),
      .dec_half         (dec_half),
      .lane_stat_valid  (lane_stat_valid),
      .lane_stat_wsum   (lane_stat_wsum),
      .lane_stat_bcount (lane_stat_bcount),
      .lane_stat_ctx    (lane_stat_ctx),
      .lane_stat_seq    (lane_stat_seq),
      .skip_stat_valid  (skip_stat_valid),
      .skip_stat_ctx    (skip_stat_ctx),
      .skip_stat_seq    (skip_stat_seq),
      .skip_stat_count  (skip_stat_count),
      .coef             (gate_coef),
      .coef_update      (gate_update),
      .coef_update_ctx  (gate_update_ctx),
      .coef_update_seq  (gate_update_seq),
      .coef_update_half (gate_update_half),
      .coef_update_value(gate_update_value)
  );

  // Reset in the first cycle, free afterwards
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  // Contexts that hold a frame, and cycles since the last decision
  reg [1:0] holding_reg;
  reg [SINCE_W-1:0] since_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      holding_reg <= 2'b00;
      since_reg   <= SPACING;
    end else begin
      if (dec_valid && dec_stop) holding_reg[dec_ctx] <= 1'b0;
      if (take) holding_reg[take_ctx] <= 1'b1;
      if (dec_valid) since_reg <= 1;
      else if (since_reg < SPACING) since_reg <= since_reg + 1'b1;
    end
  end

  // The sequencer takes a frame only into a context that holds none, and
  // iteration control decides only for a context that holds one. A decision
  // can still arrive in the first cycle of a reset, from the register that
  // the reset has not yet cleared.
  always @(*) begin
    if (started_reg) begin
      if (take) assume (!holding_reg[take_ctx]);
      if (dec_valid) assume (holding_reg[dec_ctx] && since_reg >= SPACING);
    end
  end

  // Registers of the two copies but the active flags
  `define EKT_SAME(name) (gold.name == gate.u_adapt.name)

  wire same_state;

  assign same_state = `EKT_SAME(ctx_adapt_reg) && `EKT_SAME(ctx_seq_reg[0])
      && `EKT_SAME(ctx_seq_reg[1]) && `EKT_SAME(ctx_slot_reg[0]) && `EKT_SAME(ctx_slot_reg[1])
      && `EKT_SAME(ctx_sr_reg[0]) && `EKT_SAME(ctx_sr_reg[1]) && `EKT_SAME(acc_sc_reg[0])
      && `EKT_SAME(acc_sc_reg[1]) && `EKT_SAME(acc_nb_reg[0]) && `EKT_SAME(acc_nb_reg[1])
      && `EKT_SAME(coef_reg[0]) && `EKT_SAME(coef_reg[1]) && `EKT_SAME(lane_valid_reg)
      && `EKT_SAME(lane_ctx_reg) && `EKT_SAME(lane_seq_reg) && `EKT_SAME(lane_wsum_reg)
      && `EKT_SAME(lane_bcount_reg) && `EKT_SAME(part_valid_reg) && `EKT_SAME(part_ctx_reg)
      && `EKT_SAME(part_seq_reg) && `EKT_SAME(part_low_wsum_reg) && `EKT_SAME(part_high_wsum_reg)
      && `EKT_SAME(part_low_bcount_reg) && `EKT_SAME(part_high_bcount_reg)
      && `EKT_SAME(total_valid_reg) && `EKT_SAME(total_ctx_reg) && `EKT_SAME(total_seq_reg)
      && `EKT_SAME(total_wsum_reg) && `EKT_SAME(total_bcount_reg) && `EKT_SAME(wait_reg)
      && `EKT_SAME(pend_ctx_reg) && `EKT_SAME(pend_seq_reg) && `EKT_SAME(pend_half_reg)
      && `EKT_SAME(pend_alpha_reg) && `EKT_SAME(pend_beta_reg) && `EKT_SAME(pend_sr_reg)
      && `EKT_SAME(snap_valid_reg) && `EKT_SAME(snap_sc_reg) && `EKT_SAME(snap_nb_reg)
      && `EKT_SAME(product_valid_reg) && `EKT_SAME(product_sc_reg) && `EKT_SAME(product_nb_reg)
      && `EKT_SAME(scaled_sr_reg) && `EKT_SAME(estimate_valid_reg) && `EKT_SAME(estimate_reg)
      && `EKT_SAME(numerator_reg) && `EKT_SAME(table_valid_reg) && `EKT_SAME(held_valid_reg)
      && `EKT_SAME(held_ctx_reg) && `EKT_SAME(held_seq_reg) && `EKT_SAME(held_half_reg)
      && `EKT_SAME(held_value_reg) && `EKT_SAME(update_reg) && `EKT_SAME(update_ctx_reg)
      && `EKT_SAME(update_seq_reg) && `EKT_SAME(update_half_reg) && `EKT_SAME(update_value_reg)
      && `EKT_SAME(u_divide.count_reg) && `EKT_SAME(u_divide.done_reg)
      && `EKT_SAME(u_divide.remainder_reg) && `EKT_SAME(u_divide.divisor_reg)
      && `EKT_SAME(u_divide.quotient_reg);

  `undef EKT_SAME

  // Both copies power up alike
  always @(*) begin
    if (!started_reg) assume (same_state && gold.ctx_active_reg == gate.u_adapt.ctx_active_reg);
  end

  // Ports
  always @(*) begin
    assert (gold_coef == gate_coef);
    assert (gold_update == gate_update);
    if (gold_update) begin
      assert (gold_update_ctx == gate_update_ctx && gold_update_seq == gate_update_seq);
      assert (gold_update_half == gate_update_half && gold_update_value == gate_update_value);
    end
  end

  // Helper invariants for the induction
  wire [1:0] gold_active = gold.ctx_active_reg;
  wire [1:0] gate_active = gate.u_adapt.ctx_active_reg;
  wire [1:0] wait_bits = gold.wait_reg;
  wire [3:0] divide_count = gold.u_divide.count_reg;
  wire pend_ctx = gold.pend_ctx_reg;
  wire held_valid = gold.held_valid_reg;
  wire in_flight = (wait_bits != 2'b00) || gold.snap_valid_reg || gold.product_valid_reg
      || gold.estimate_valid_reg || (divide_count != 4'd0) || gold.u_divide.done_reg
      || gold.table_valid_reg || held_valid;

  always @(*) begin
    if (started_reg) begin
      assert (same_state);
      assert (gold_active == holding_reg);
      assert ((gate_active & holding_reg) == holding_reg);

      // A result in flight is as old as its stage, and its context still
      // holds the frame that decided
      if (wait_bits[0] || gold.table_valid_reg) assert (since_reg == 1);
      if (wait_bits[1]) assert (since_reg == 2);
      if (gold.snap_valid_reg) assert (since_reg == 3);
      if (gold.product_valid_reg) assert (since_reg == 4);
      if (gold.estimate_valid_reg) assert (since_reg == 5);
      assert (divide_count <= 4'd9);
      if (divide_count != 4'd0) assert (since_reg == 15 - divide_count);
      if (gold.u_divide.done_reg) assert (since_reg == 15);
      if (held_valid) assert ((since_reg == 2 || since_reg == 6 || since_reg == 16)
            && gold.held_ctx_reg == pend_ctx);
      if (in_flight) assert (holding_reg[pend_ctx]);
    end
  end

endmodule

// The changed copy, declared inside its own wrapper so that its module
// names do not meet those of the original
module alpha_adapt_gate (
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

  input wire clk;
  input wire rst_n;
  input wire [`EKT_NSLOT*DESC_W-1:0] slot_desc;
  input wire take;
  input wire take_ctx;
  input wire [`EKT_SLOT_IDX_W-1:0] take_slot;
  input wire dec_valid;
  input wire dec_ctx;
  input wire dec_stop;
  input wire [`EKT_HALF_W-1:0] dec_half;
  input wire [MPAR-1:0] lane_stat_valid;
  input wire [MPAR*LANE_SUM_W-1:0] lane_stat_wsum;
  input wire [MPAR*LANE_CNT_W-1:0] lane_stat_bcount;
  input wire lane_stat_ctx;
  input wire [`EKT_SEQ_W-1:0] lane_stat_seq;
  input wire skip_stat_valid;
  input wire skip_stat_ctx;
  input wire [`EKT_SEQ_W-1:0] skip_stat_seq;
  input wire [NB_W-1:0] skip_stat_count;
  output wire [2*`EKT_COEF_W-1:0] coef;
  output wire coef_update;
  output wire coef_update_ctx;
  output wire [`EKT_SEQ_W-1:0] coef_update_seq;
  output wire [`EKT_HALF_W-1:0] coef_update_half;
  output wire [`EKT_COEF_W-1:0] coef_update_value;

  `include "gate/ekt_coef_divide.v"
  `include "gate/ekt_alpha_adapt.v"

  ekt_alpha_adapt #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_adapt (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_desc        (slot_desc),
      .take             (take),
      .take_ctx         (take_ctx),
      .take_slot        (take_slot),
      .dec_valid        (dec_valid),
      .dec_ctx          (dec_ctx),
      .dec_stop         (dec_stop),
      .dec_half         (dec_half),
      .lane_stat_valid  (lane_stat_valid),
      .lane_stat_wsum   (lane_stat_wsum),
      .lane_stat_bcount (lane_stat_bcount),
      .lane_stat_ctx    (lane_stat_ctx),
      .lane_stat_seq    (lane_stat_seq),
      .skip_stat_valid  (skip_stat_valid),
      .skip_stat_ctx    (skip_stat_ctx),
      .skip_stat_seq    (skip_stat_seq),
      .skip_stat_count  (skip_stat_count),
      .coef             (coef),
      .coef_update      (coef_update),
      .coef_update_ctx  (coef_update_ctx),
      .coef_update_seq  (coef_update_seq),
      .coef_update_half (coef_update_half),
      .coef_update_value(coef_update_value)
  );

endmodule
