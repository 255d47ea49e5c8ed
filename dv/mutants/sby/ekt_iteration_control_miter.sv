// Iteration control and a changed copy side by side, from reset
`include "ekt_defs.vh"

module iteration_control_miter #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    check_valid,
    check_first,
    check_last,
    check_rp,
    check_mask,
    check_band_comp,
    check_comp,
    check_thr,
    check_pass,
    check_whole,
    check_coef,
    check_adapt,
    check_beta,
    check_short,
    check_ctx,
    check_seq,
    ctx_cube,
    flag_valid,
    flag_ctx,
    flag_half,
    flag_last,
    flag_limit,
    flag_et,
    flag_skip,
    flag_codeword,
    flag_changed
);

  `include "ekt_params.vh"

  input wire clk;
  input wire rst_n;
  input wire check_valid;
  input wire check_first;
  input wire check_last;
  input wire [MPAR*MPAR*RP_W-1:0] check_rp;
  input wire [MPAR-1:0] check_mask;
  input wire [`EKT_COMP_W-1:0] check_band_comp;
  input wire [`EKT_COMP_W-1:0] check_comp;
  input wire [THR_W-1:0] check_thr;
  input wire [`EKT_PASS_W-1:0] check_pass;
  input wire [MPAR-1:0] check_whole;
  input wire [`EKT_COEF_W-1:0] check_coef;
  input wire check_adapt;
  input wire [BETA_W-1:0] check_beta;
  input wire [`EKT_SHORT_W-1:0] check_short;
  input wire check_ctx;
  input wire [`EKT_SEQ_W-1:0] check_seq;
  input wire [1:0] ctx_cube;
  input wire flag_valid;
  input wire flag_ctx;
  input wire [`EKT_HALF_W-1:0] flag_half;
  input wire flag_last;
  input wire [`EKT_LIMIT_W-1:0] flag_limit;
  input wire flag_et;
  input wire [MPAR-1:0] flag_skip;
  input wire [MPAR-1:0] flag_codeword;
  input wire [MPAR-1:0] flag_changed;

  wire gold_skip_valid;
  wire [MPAR-1:0] gold_skip_mask;
  wire [V_W-1:0] gold_skip_mag;
  wire gold_skip_stat_valid;
  wire gold_skip_stat_ctx;
  wire [`EKT_SEQ_W-1:0] gold_skip_stat_seq;
  wire [NB_W-1:0] gold_skip_stat_count;
  wire [MPAR*`EKT_GF_W-1:0] gold_word_s1;
  wire [MPAR*`EKT_GF_W-1:0] gold_word_s3;
  wire [MPAR*`EKT_GF_W-1:0] gold_word_s5;
  wire [MPAR-1:0] gold_word_parity;
  wire [3:0] gold_skip_row_inc;
  wire [3:0] gold_skip_col_inc;
  wire [3:0] gold_skip_z_inc;
  wire gold_dec_valid;
  wire gold_dec_ctx;
  wire gold_dec_stop;
  wire [`EKT_HALF_W-1:0] gold_dec_half;
  wire gold_dec_fail;
  wire gate_skip_valid;
  wire [MPAR-1:0] gate_skip_mask;
  wire [V_W-1:0] gate_skip_mag;
  wire gate_skip_stat_valid;
  wire gate_skip_stat_ctx;
  wire [`EKT_SEQ_W-1:0] gate_skip_stat_seq;
  wire [NB_W-1:0] gate_skip_stat_count;
  wire [MPAR*`EKT_GF_W-1:0] gate_word_s1;
  wire [MPAR*`EKT_GF_W-1:0] gate_word_s3;
  wire [MPAR*`EKT_GF_W-1:0] gate_word_s5;
  wire [MPAR-1:0] gate_word_parity;
  wire [3:0] gate_skip_row_inc;
  wire [3:0] gate_skip_col_inc;
  wire [3:0] gate_skip_z_inc;
  wire gate_dec_valid;
  wire gate_dec_ctx;
  wire gate_dec_stop;
  wire [`EKT_HALF_W-1:0] gate_dec_half;
  wire gate_dec_fail;

  ekt_iteration_control #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .check_valid    (check_valid),
      .check_first    (check_first),
      .check_last     (check_last),
      .check_rp       (check_rp),
      .check_mask     (check_mask),
      .check_band_comp(check_band_comp),
      .check_comp     (check_comp),
      .check_thr      (check_thr),
      .check_pass     (check_pass),
      .check_whole    (check_whole),
      .check_coef     (check_coef),
      .check_adapt    (check_adapt),
      .check_beta     (check_beta),
      .check_short    (check_short),
      .check_ctx      (check_ctx),
      .check_seq      (check_seq),
      .skip_valid     (gold_skip_valid),
      .skip_mask      (gold_skip_mask),
      .skip_mag       (gold_skip_mag),
      .skip_stat_valid(gold_skip_stat_valid),
      .skip_stat_ctx  (gold_skip_stat_ctx),
      .skip_stat_seq  (gold_skip_stat_seq),
      .skip_stat_count(gold_skip_stat_count),
      .word_s1        (gold_word_s1),
      .word_s3        (gold_word_s3),
      .word_s5        (gold_word_s5),
      .word_parity    (gold_word_parity),
      .skip_row_inc   (gold_skip_row_inc),
      .skip_col_inc   (gold_skip_col_inc),
      .skip_z_inc     (gold_skip_z_inc),
      .ctx_cube       (ctx_cube),
      .flag_valid     (flag_valid),
      .flag_ctx       (flag_ctx),
      .flag_half      (flag_half),
      .flag_last      (flag_last),
      .flag_limit     (flag_limit),
      .flag_et        (flag_et),
      .flag_skip      (flag_skip),
      .flag_codeword  (flag_codeword),
      .flag_changed   (flag_changed),
      .dec_valid      (gold_dec_valid),
      .dec_ctx        (gold_dec_ctx),
      .dec_stop       (gold_dec_stop),
      .dec_half       (gold_dec_half),
      .dec_fail       (gold_dec_fail)
  );

  iteration_control_gate #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .check_valid    (check_valid),
      .check_first    (check_first),
      .check_last     (check_last),
      .check_rp       (check_rp),
      .check_mask     (check_mask),
      .check_band_comp(check_band_comp),
      .check_comp     (check_comp),
      .check_thr      (check_thr),
      .check_pass     (check_pass),
      .check_whole    (check_whole),
      .check_coef     (check_coef),
      .check_adapt    (check_adapt),
      .check_beta     (check_beta),
      .check_short    (check_short),
      .check_ctx      (check_ctx),
      .check_seq      (check_seq),
      .skip_valid     (gate_skip_valid),
      .skip_mask      (gate_skip_mask),
      .skip_mag       (gate_skip_mag),
      .skip_stat_valid(gate_skip_stat_valid),
      .skip_stat_ctx  (gate_skip_stat_ctx),
      .skip_stat_seq  (gate_skip_stat_seq),
      .skip_stat_count(gate_skip_stat_count),
      .word_s1        (gate_word_s1),
      .word_s3        (gate_word_s3),
      .word_s5        (gate_word_s5),
      .word_parity    (gate_word_parity),
      .skip_row_inc   (gate_skip_row_inc),
      .skip_col_inc   (gate_skip_col_inc),
      .skip_z_inc     (gate_skip_z_inc),
      .ctx_cube       (ctx_cube),
      .flag_valid     (flag_valid),
      .flag_ctx       (flag_ctx),
      .flag_half      (flag_half),
      .flag_last      (flag_last),
      .flag_limit     (flag_limit),
      .flag_et        (flag_et),
      .flag_skip      (flag_skip),
      .flag_codeword  (flag_codeword),
      .flag_changed   (flag_changed),
      .dec_valid      (gate_dec_valid),
      .dec_ctx        (gate_dec_ctx),
      .dec_stop       (gate_dec_stop),
      .dec_half       (gate_dec_half),
      .dec_fail       (gate_dec_fail)
  );

  // Reset in the first cycle, free afterwards
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  // Registers of the two copies but the pass number
  `define EKT_SAME(name) (gold.name == gate.u_control.name)
  `define EKT_SAME_CHECK(name) `EKT_SAME(g_check[lane].u_word_check.name)

  wire [MPAR-1:0] same_check;
  wire same_state;

  genvar lane;
  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_same
      assign same_check[lane] = `EKT_SAME_CHECK(word_count_reg) && `EKT_SAME_CHECK(valid1_reg)
          && `EKT_SAME_CHECK(first1_reg) && `EKT_SAME_CHECK(last1_reg) && `EKT_SAME_CHECK(term1_reg)
          && `EKT_SAME_CHECK(parity1_reg) && `EKT_SAME_CHECK(rp1_reg) && `EKT_SAME_CHECK(mask1_reg)
          && `EKT_SAME_CHECK(valid2_reg) && `EKT_SAME_CHECK(first2_reg) && `EKT_SAME_CHECK(last2_reg)
          && `EKT_SAME_CHECK(term2_reg) && `EKT_SAME_CHECK(parity2_reg)
          && `EKT_SAME_CHECK(min_low2_reg) && `EKT_SAME_CHECK(min_high2_reg)
          && `EKT_SAME_CHECK(done_reg) && `EKT_SAME_CHECK(syn_acc_reg)
          && `EKT_SAME_CHECK(parity_acc_reg) && `EKT_SAME_CHECK(min_acc_reg);
    end
  endgenerate

  assign same_state = (&same_check) && `EKT_SAME(first_pipe_reg) && `EKT_SAME(s1_hold_reg)
      && `EKT_SAME(s3_hold_reg) && `EKT_SAME(s5_hold_reg) && `EKT_SAME(parity_hold_reg)
      && `EKT_SAME(minmag_hold_reg) && `EKT_SAME(s1_reg) && `EKT_SAME(s3_reg) && `EKT_SAME(s5_reg)
      && `EKT_SAME(parity_reg) && `EKT_SAME(skip_mag_reg) && `EKT_SAME(stat_valid_reg)
      && `EKT_SAME(stat_ctx_reg) && `EKT_SAME(stat_seq_reg) && `EKT_SAME(stat_words_reg)
      && `EKT_SAME(stat_length_reg) && `EKT_SAME(count_valid_reg) && `EKT_SAME(count_ctx_reg)
      && `EKT_SAME(count_seq_reg) && `EKT_SAME(count_reg) && `EKT_SAME(skip_row_reg)
      && `EKT_SAME(skip_col_reg) && `EKT_SAME(skip_z_reg) && `EKT_SAME(codeword_acc_reg)
      && `EKT_SAME(changed_acc_reg) && `EKT_SAME(codeword_prev_reg) && `EKT_SAME(changed_prev_reg)
      && `EKT_SAME(codeword_prev2_reg) && `EKT_SAME(changed_prev2_reg) && `EKT_SAME(dec_valid_reg)
      && `EKT_SAME(dec_ctx_reg) && `EKT_SAME(dec_stop_reg) && `EKT_SAME(dec_fail_reg);

  `undef EKT_SAME_CHECK
  `undef EKT_SAME

  // Both copies power up alike
  always @(*) begin
    if (!started_reg) assume (same_state && gold.dec_half_reg == gate.u_control.dec_half_reg);
  end

  // A decision loaded since the last reset
  reg loaded_reg;

  always @(posedge clk) begin
    if (!rst_n) loaded_reg <= 1'b0;
    else if (flag_valid && flag_last) loaded_reg <= 1'b1;
  end

  // Ports
  always @(*) begin
    if (started_reg) begin
      assert (gold_skip_valid == gate_skip_valid);
      assert (gold_skip_mask == gate_skip_mask);
      assert (gold_skip_mag == gate_skip_mag);
      assert (gold_skip_stat_valid == gate_skip_stat_valid);
      assert (gold_skip_stat_ctx == gate_skip_stat_ctx);
      assert (gold_skip_stat_seq == gate_skip_stat_seq);
      assert (gold_skip_stat_count == gate_skip_stat_count);
      assert (gold_word_s1 == gate_word_s1);
      assert (gold_word_s3 == gate_word_s3);
      assert (gold_word_s5 == gate_word_s5);
      assert (gold_word_parity == gate_word_parity);
      assert (gold_skip_row_inc == gate_skip_row_inc);
      assert (gold_skip_col_inc == gate_skip_col_inc);
      assert (gold_skip_z_inc == gate_skip_z_inc);
      assert (gold_dec_valid == gate_dec_valid);
      assert (gold_dec_ctx == gate_dec_ctx);
      assert (gold_dec_stop == gate_dec_stop);
      assert (gold_dec_fail == gate_dec_fail);
      if (loaded_reg) assert (gold_dec_half == gate_dec_half);
      else assert (!gold_dec_valid);
    end
  end

  // Helper invariant for the induction
  always @(*) begin
    if (started_reg) assert (same_state);
  end

endmodule

// The changed copy, declared inside its own wrapper so that its module
// names do not meet those of the original
module iteration_control_gate (
    clk,
    rst_n,
    check_valid,
    check_first,
    check_last,
    check_rp,
    check_mask,
    check_band_comp,
    check_comp,
    check_thr,
    check_pass,
    check_whole,
    check_coef,
    check_adapt,
    check_beta,
    check_short,
    check_ctx,
    check_seq,
    skip_valid,
    skip_mask,
    skip_mag,
    skip_stat_valid,
    skip_stat_ctx,
    skip_stat_seq,
    skip_stat_count,
    word_s1,
    word_s3,
    word_s5,
    word_parity,
    skip_row_inc,
    skip_col_inc,
    skip_z_inc,
    ctx_cube,
    flag_valid,
    flag_ctx,
    flag_half,
    flag_last,
    flag_limit,
    flag_et,
    flag_skip,
    flag_codeword,
    flag_changed,
    dec_valid,
    dec_ctx,
    dec_stop,
    dec_half,
    dec_fail
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  input wire clk;
  input wire rst_n;
  input wire check_valid;
  input wire check_first;
  input wire check_last;
  input wire [MPAR*MPAR*RP_W-1:0] check_rp;
  input wire [MPAR-1:0] check_mask;
  input wire [`EKT_COMP_W-1:0] check_band_comp;
  input wire [`EKT_COMP_W-1:0] check_comp;
  input wire [THR_W-1:0] check_thr;
  input wire [`EKT_PASS_W-1:0] check_pass;
  input wire [MPAR-1:0] check_whole;
  input wire [`EKT_COEF_W-1:0] check_coef;
  input wire check_adapt;
  input wire [BETA_W-1:0] check_beta;
  input wire [`EKT_SHORT_W-1:0] check_short;
  input wire check_ctx;
  input wire [`EKT_SEQ_W-1:0] check_seq;
  output wire skip_valid;
  output wire [MPAR-1:0] skip_mask;
  output wire [V_W-1:0] skip_mag;
  output wire skip_stat_valid;
  output wire skip_stat_ctx;
  output wire [`EKT_SEQ_W-1:0] skip_stat_seq;
  output wire [NB_W-1:0] skip_stat_count;
  output wire [MPAR*`EKT_GF_W-1:0] word_s1;
  output wire [MPAR*`EKT_GF_W-1:0] word_s3;
  output wire [MPAR*`EKT_GF_W-1:0] word_s5;
  output wire [MPAR-1:0] word_parity;
  output wire [3:0] skip_row_inc;
  output wire [3:0] skip_col_inc;
  output wire [3:0] skip_z_inc;
  input wire [1:0] ctx_cube;
  input wire flag_valid;
  input wire flag_ctx;
  input wire [`EKT_HALF_W-1:0] flag_half;
  input wire flag_last;
  input wire [`EKT_LIMIT_W-1:0] flag_limit;
  input wire flag_et;
  input wire [MPAR-1:0] flag_skip;
  input wire [MPAR-1:0] flag_codeword;
  input wire [MPAR-1:0] flag_changed;
  output wire dec_valid;
  output wire dec_ctx;
  output wire dec_stop;
  output wire [`EKT_HALF_W-1:0] dec_half;
  output wire dec_fail;

  `include "gate/ekt_gf_position_rom.v"
  `include "gate/ekt_gf5_position_rom.v"
  `include "gate/ekt_gf4_position_rom.v"
  `include "gate/ekt_word_check.v"
  `include "gate/ekt_iteration_control.v"

  ekt_iteration_control #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_control (
      .clk            (clk),
      .rst_n          (rst_n),
      .check_valid    (check_valid),
      .check_first    (check_first),
      .check_last     (check_last),
      .check_rp       (check_rp),
      .check_mask     (check_mask),
      .check_band_comp(check_band_comp),
      .check_comp     (check_comp),
      .check_thr      (check_thr),
      .check_pass     (check_pass),
      .check_whole    (check_whole),
      .check_coef     (check_coef),
      .check_adapt    (check_adapt),
      .check_beta     (check_beta),
      .check_short    (check_short),
      .check_ctx      (check_ctx),
      .check_seq      (check_seq),
      .skip_valid     (skip_valid),
      .skip_mask      (skip_mask),
      .skip_mag       (skip_mag),
      .skip_stat_valid(skip_stat_valid),
      .skip_stat_ctx  (skip_stat_ctx),
      .skip_stat_seq  (skip_stat_seq),
      .skip_stat_count(skip_stat_count),
      .word_s1        (word_s1),
      .word_s3        (word_s3),
      .word_s5        (word_s5),
      .word_parity    (word_parity),
      .skip_row_inc   (skip_row_inc),
      .skip_col_inc   (skip_col_inc),
      .skip_z_inc     (skip_z_inc),
      .ctx_cube       (ctx_cube),
      .flag_valid     (flag_valid),
      .flag_ctx       (flag_ctx),
      .flag_half      (flag_half),
      .flag_last      (flag_last),
      .flag_limit     (flag_limit),
      .flag_et        (flag_et),
      .flag_skip      (flag_skip),
      .flag_codeword  (flag_codeword),
      .flag_changed   (flag_changed),
      .dec_valid      (dec_valid),
      .dec_ctx        (dec_ctx),
      .dec_stop       (dec_stop),
      .dec_half       (dec_half),
      .dec_fail       (dec_fail)
  );

endmodule
