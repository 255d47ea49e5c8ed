// Divider handshake and quotient, and the sums and updates of the adaptive coefficient
`include "ekt_defs.vh"

module ekt_coef_divide_checker #(
    parameter integer NUM_W = 26,
    parameter integer EST_W = 24
) (
    input wire             clk,
    input wire             rst_n,
    input wire             start,
    input wire [NUM_W-1:0] numerator,
    input wire [EST_W-1:0] estimate,
    input wire             busy,
    input wire             done,
    input wire [      7:0] quotient
);

  localparam int LATENCY = `EKT_COEF_W + 2;

  longint numerator_reg;
  longint estimate_reg;
  int open_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) open_reg <= 0;
    else open_reg <= open_reg + int'(start) - int'(done);
    if (start) begin
      numerator_reg <= longint'(numerator);
      estimate_reg  <= longint'(estimate);
    end
  end

  // q = min(255, floor(N / E)) written without a divide, as in the proof
  logic quotient_right;
  assign quotient_right = (longint'(quotient) * estimate_reg <= numerator_reg)
      && (quotient == 8'd255 || numerator_reg < (longint'(quotient) + 1) * estimate_reg);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy && estimate != '0)
  else $error("coef divide: start while busy or with a zero estimate");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> open_reg == 1 && !busy)
  else $error("coef divide: done with %0d divisions open", open_reg);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ##LATENCY done);

  a_quotient :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> quotient_right)
  else $error("coef divide: %0d / %0d gave %0d", numerator_reg, estimate_reg, quotient);

  c_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) done && numerator_reg >= 256 * estimate_reg);

endmodule

bind ekt_coef_divide ekt_coef_divide_checker #(
    .NUM_W(NUM_W),
    .EST_W(EST_W)
) u_coef_divide_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (start),
    .numerator(numerator),
    .estimate (estimate),
    .busy     (busy),
    .done     (done),
    .quotient (quotient)
);

module ekt_alpha_adapt_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    take,
    take_ctx,
    dec_ctx,
    dec_continue,
    lane_stat_valid,
    lane_stat_wsum,
    lane_stat_bcount,
    lane_stat_ctx,
    lane_stat_seq,
    skip_stat_valid,
    skip_stat_ctx,
    skip_stat_seq,
    skip_stat_count,
    ctx_active,
    ctx_adapt,
    ctx_seq_0,
    ctx_seq_1,
    take_alpha,
    lane_valid,
    lane_ctx,
    lane_seq,
    part_valid,
    part_ctx,
    part_seq,
    total_valid,
    total_ctx,
    total_seq,
    wait_bits,
    snap_now,
    snap_valid,
    product_valid,
    estimate_valid,
    divide_busy,
    divide_done,
    snap_sc,
    snap_nb,
    pend_ctx,
    pend_seq,
    pend_alpha,
    pend_beta,
    pend_sr,
    held_valid,
    result_valid,
    result_current,
    coef_update,
    coef_update_ctx,
    coef_update_seq,
    coef_update_half,
    coef_update_value
);

  `include "ekt_params.vh"

  input wire clk;
  input wire rst_n;
  input wire take;
  input wire take_ctx;
  input wire dec_ctx;
  input wire dec_continue;
  input wire [MPAR-1:0] lane_stat_valid;
  input wire [MPAR*LANE_SUM_W-1:0] lane_stat_wsum;
  input wire [MPAR*LANE_CNT_W-1:0] lane_stat_bcount;
  input wire lane_stat_ctx;
  input wire [`EKT_SEQ_W-1:0] lane_stat_seq;
  input wire skip_stat_valid;
  input wire skip_stat_ctx;
  input wire [`EKT_SEQ_W-1:0] skip_stat_seq;
  input wire [NB_W-1:0] skip_stat_count;
  input wire [1:0] ctx_active;
  input wire [1:0] ctx_adapt;
  input wire [`EKT_SEQ_W-1:0] ctx_seq_0;
  input wire [`EKT_SEQ_W-1:0] ctx_seq_1;
  input wire [`EKT_ALPHA_W-1:0] take_alpha;
  input wire lane_valid;
  input wire lane_ctx;
  input wire [`EKT_SEQ_W-1:0] lane_seq;
  input wire part_valid;
  input wire part_ctx;
  input wire [`EKT_SEQ_W-1:0] part_seq;
  input wire total_valid;
  input wire total_ctx;
  input wire [`EKT_SEQ_W-1:0] total_seq;
  input wire [1:0] wait_bits;
  input wire snap_now;
  input wire snap_valid;
  input wire product_valid;
  input wire estimate_valid;
  input wire divide_busy;
  input wire divide_done;
  input wire [SC_W-1:0] snap_sc;
  input wire [NB_W-1:0] snap_nb;
  input wire pend_ctx;
  input wire [`EKT_SEQ_W-1:0] pend_seq;
  input wire [`EKT_ALPHA_W-1:0] pend_alpha;
  input wire [BETA_W-1:0] pend_beta;
  input wire [SR_W-1:0] pend_sr;
  input wire held_valid;
  input wire result_valid;
  input wire result_current;
  input wire coef_update;
  input wire coef_update_ctx;
  input wire [`EKT_SEQ_W-1:0] coef_update_seq;
  input wire [`EKT_HALF_W-1:0] coef_update_half;
  input wire [`EKT_COEF_W-1:0] coef_update_value;

  function automatic logic [`EKT_SEQ_W-1:0] seq_of(logic ctx);
    return ctx ? ctx_seq_1 : ctx_seq_0;
  endfunction

  // Sums of the statistics that enter with each context's current frame tag,
  // counted at the inputs and cleared at a take and at a snapshot
  longint lane_sum;
  longint lane_count;
  longint expected_sc[2];
  longint expected_nb[2];
  logic [1:0] lane_in;
  logic [1:0] skip_in;

  always_comb begin
    lane_sum   = 0;
    lane_count = 0;
    for (int lane = 0; lane < MPAR; lane++) begin
      lane_sum += longint'(lane_stat_wsum[lane*LANE_SUM_W+:LANE_SUM_W]);
      lane_count += longint'(lane_stat_bcount[lane*LANE_CNT_W+:LANE_CNT_W]);
    end
    for (int c = 0; c < 2; c++) begin
      lane_in[c] = (lane_stat_valid != '0) && lane_stat_ctx == c[0] && lane_stat_seq == seq_of(c[0]);
      skip_in[c] = skip_stat_valid && skip_stat_ctx == c[0] && skip_stat_seq == seq_of(c[0]);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (!rst_n || (take && take_ctx == c[0]) || (snap_now && pend_ctx == c[0])) begin
        expected_sc[c] <= 0;
        expected_nb[c] <= 0;
      end else begin
        expected_sc[c] <= expected_sc[c] + (lane_in[c] ? lane_sum : 0);
        expected_nb[c] <= expected_nb[c] + (lane_in[c] ? lane_count : 0)
            + (skip_in[c] ? longint'(skip_stat_count) : 0);
      end
    end
  end

  // Statistics of one frame never reach another frame's accumulators, and
  // the snapshot holds exactly the statistics of its half-iteration
  longint snap_expected_sc;
  longint snap_expected_nb;
  logic snap_sums_right;

  always_ff @(posedge clk) begin
    if (snap_now) begin
      snap_expected_sc <= expected_sc[pend_ctx];
      snap_expected_nb <= expected_nb[pend_ctx];
    end
  end

  assign snap_sums_right = (longint'(snap_sc) == snap_expected_sc)
      && (longint'(snap_nb) == snap_expected_nb);

  a_snapshot_sums :
  assert property (@(posedge clk) disable iff (!rst_n) snap_now |=> snap_sums_right)
  else
    $error(
        "alpha adapt: snapshot S_C %0d N_B %0d, statistics of the frame give %0d and %0d",
        snap_sc,
        snap_nb,
        snap_expected_sc,
        snap_expected_nb
    );

  // The snapshot comes when the last statistics of the half-iteration have
  // landed and before the first of the next one enter: from the decision on
  // no statistic with the frame's tag enters, and at the snapshot none is
  // left in the tree
  logic inputs_quiet;
  logic tree_quiet;
  assign inputs_quiet = !((lane_stat_valid != '0) && lane_stat_ctx == pend_ctx && lane_stat_seq == pend_seq)
      && !(skip_stat_valid && skip_stat_ctx == pend_ctx && skip_stat_seq == pend_seq);
  assign tree_quiet = !(lane_valid && lane_ctx == pend_ctx && lane_seq == pend_seq)
      && !(part_valid && part_ctx == pend_ctx && part_seq == pend_seq)
      && !(total_valid && total_ctx == pend_ctx && total_seq == pend_seq);

  a_snapshot_inputs_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (wait_bits != '0) |-> inputs_quiet)
  else $error("alpha adapt: statistics of frame %0d arrive between its decision and snapshot", pend_seq);

  a_snapshot_complete :
  assert property (@(posedge clk) disable iff (!rst_n) snap_now |-> tree_quiet)
  else $error("alpha adapt: statistics of frame %0d in flight at its snapshot", pend_seq);

  // The one divider and the stages before it are free at every decision
  // that needs them
  logic pipeline_idle;
  assign pipeline_idle = (wait_bits == '0) && !snap_valid && !product_valid && !estimate_valid
      && !divide_busy && !divide_done && !held_valid;

  a_divider_free :
  assert property (@(posedge clk) disable iff (!rst_n) dec_continue |-> pipeline_idle)
  else $error("alpha adapt: continue decision of context %0d while a division runs", dec_ctx);

  // A result waits at most one cycle behind a take
  a_held_once :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> !take);

  // Statistics of a frame with ADAPT clear are zero
  for (genvar c = 0; c < 2; c++) begin : g_table_zero
    a_table_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ctx_adapt[c] && ctx_active[c] && !(take && take_ctx == c) |->
        !(lane_in[c] && (lane_sum != 0 || lane_count != 0))
        && !(skip_in[c] && skip_stat_count != '0))
    else $error("alpha adapt: nonzero statistics for context %0d with ADAPT clear", c);
  end

  // h = 1 takes 8 x alpha[2], and an adaptive A follows the rule from its snapshot
  logic [`EKT_COEF_W-1:0] take_value;
  longint estimate;
  longint numerator;
  longint rule_value;

  always_ff @(posedge clk) begin
    if (take) take_value <= {take_alpha, 3'b000};
    if (snap_valid) begin
      estimate   <= longint'(snap_sc) + longint'(snap_nb) * longint'(pend_beta);
      numerator  <= 8 * longint'(pend_alpha) * longint'(pend_sr);
    end
  end

  always_comb begin
    rule_value = 8 * longint'(pend_alpha);
    if (estimate != 0) begin
      rule_value = numerator / estimate;
      if (rule_value > 255) rule_value = 255;
    end
  end

  a_first_coef :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_update && coef_update_half == 1 |-> coef_update_value == take_value)
  else $error("alpha adapt: A(1) = %0d, 8 x alpha[2] = %0d", coef_update_value, take_value);

  a_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      (divide_done || estimate_valid && estimate == 0) && result_current && !take |=>
      coef_update && coef_update_value == rule_value[7:0])
  else $error("alpha adapt: A = %0d, the rule gives %0d", coef_update_value, $past(rule_value));

  // Updates only for the frame the context holds
  a_update_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_update && coef_update_half != 1 |-> coef_update_seq == seq_of(coef_update_ctx));

  c_zero_estimate :
  cover property (@(posedge clk) disable iff (!rst_n) estimate_valid && estimate == 0);

  c_result_held :
  cover property (@(posedge clk) disable iff (!rst_n) held_valid);

  c_adaptive_update :
  cover property (@(posedge clk) disable iff (!rst_n) divide_done);

endmodule

bind ekt_alpha_adapt ekt_alpha_adapt_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_alpha_adapt_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .take             (take),
    .take_ctx         (take_ctx),
    .dec_ctx          (dec_ctx),
    .dec_continue     (dec_continue && ctx_adapt_reg[dec_ctx]),
    .lane_stat_valid  (lane_stat_valid),
    .lane_stat_wsum   (lane_stat_wsum),
    .lane_stat_bcount (lane_stat_bcount),
    .lane_stat_ctx    (lane_stat_ctx),
    .lane_stat_seq    (lane_stat_seq),
    .skip_stat_valid  (skip_stat_valid),
    .skip_stat_ctx    (skip_stat_ctx),
    .skip_stat_seq    (skip_stat_seq),
    .skip_stat_count  (skip_stat_count),
    .ctx_active       (ctx_active_reg),
    .ctx_adapt        (ctx_adapt_reg),
    .ctx_seq_0        (ctx_seq_reg[0]),
    .ctx_seq_1        (ctx_seq_reg[1]),
    .take_alpha       (take_alpha),
    .lane_valid       (lane_valid_reg),
    .lane_ctx         (lane_ctx_reg),
    .lane_seq         (lane_seq_reg),
    .part_valid       (part_valid_reg),
    .part_ctx         (part_ctx_reg),
    .part_seq         (part_seq_reg),
    .total_valid      (total_valid_reg),
    .total_ctx        (total_ctx_reg),
    .total_seq        (total_seq_reg),
    .wait_bits        (wait_reg),
    .snap_now         (snap_now),
    .snap_valid       (snap_valid_reg),
    .product_valid    (product_valid_reg),
    .estimate_valid   (estimate_valid_reg),
    .divide_busy      (divide_busy),
    .divide_done      (divide_done),
    .snap_sc          (snap_sc_reg),
    .snap_nb          (snap_nb_reg),
    .pend_ctx         (pend_ctx_reg),
    .pend_seq         (pend_seq_reg),
    .pend_alpha       (pend_alpha_reg),
    .pend_beta        (pend_beta_reg),
    .pend_sr          (pend_sr_reg),
    .held_valid       (held_valid_reg),
    .result_valid     (result_valid),
    .result_current   (result_current),
    .coef_update      (coef_update),
    .coef_update_ctx  (coef_update_ctx),
    .coef_update_seq  (coef_update_seq),
    .coef_update_half (coef_update_half),
    .coef_update_value(coef_update_value)
);
