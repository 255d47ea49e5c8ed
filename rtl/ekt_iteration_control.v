// Skip decisions and stopping rule of one engine
`include "ekt_defs.vh"

// One ungated word check per lane sees every R' word, and at each band's
// end we skip the lanes whose word is wholly shortened, or already a
// codeword whose weakest |R'| is above the threshold. At each band's
// write-back we fold the lanes' codeword and changed flags into the band's
// context, and after the last band of a pass we decide whether the frame
// stops, over the last two passes of a square frame or the last three of a
// 3D frame.
module ekt_iteration_control (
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

  localparam integer GF_W = `EKT_GF_W;
  localparam integer HALF_W = `EKT_HALF_W;
  localparam integer COEF_W = `EKT_COEF_W;
  localparam integer SEQ_W = `EKT_SEQ_W;
  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer LINE_W = `EKT_POS_W;
  localparam integer COMP_W = `EKT_COMP_W;
  localparam integer PASS_W = `EKT_PASS_W;
  localparam integer PRODUCT_W = COEF_W + BETA_W;
  localparam integer SHIFT = `EKT_COEF_SHIFT;
  localparam integer COUNT_W = SKIP_INC_W;
  localparam integer WORDS_W = $clog2(MPAR + 1);
  localparam integer LENGTH_W = LINE_W + 1;
  localparam [PRODUCT_W-1:0] ROUND_HALF = 1 << (SHIFT - 1);
  localparam [PRODUCT_W-SHIFT-1:0] MAG_LIMIT = VMAX[PRODUCT_W-SHIFT-1:0];
  localparam [LENGTH_W-1:0] WORD_LENGTH = `EKT_N;
  localparam [LENGTH_W-1:0] WORD_LENGTH_XY = `EKT_N3;
  localparam [LENGTH_W-1:0] WORD_LENGTH_Z = `EKT_NZ;

  // The skip decision leaves a fixed time after the band's first check word,
  // the time at which the longest band, BAND_READS words, has its word-check
  // result. Where bands start more often than that (m = 16), two bands can
  // wait for their release at once, so their results are held in two entries.
  localparam integer SKIP_DELAY = BAND_READS - 1 + WCHK_LAT;
  localparam integer HOLD_ENTRIES = (BAND_READS > BAND_CYCLES) ? 2 : 1;

  input wire clk;
  input wire rst_n;

  input wire check_valid;
  input wire check_first;
  input wire check_last;
  input wire [MPAR*MPAR*RP_W-1:0] check_rp;
  input wire [MPAR-1:0] check_mask;
  input wire [COMP_W-1:0] check_band_comp;
  input wire [COMP_W-1:0] check_comp;
  input wire [THR_W-1:0] check_thr;
  input wire [PASS_W-1:0] check_pass;
  input wire [MPAR-1:0] check_whole;
  input wire [COEF_W-1:0] check_coef;
  input wire check_adapt;
  input wire [BETA_W-1:0] check_beta;
  input wire [SHORT_W-1:0] check_short;
  input wire check_ctx;
  input wire [SEQ_W-1:0] check_seq;

  output wire skip_valid;
  output wire [MPAR-1:0] skip_mask;
  output wire [V_W-1:0] skip_mag;
  output wire skip_stat_valid;
  output wire skip_stat_ctx;
  output wire [SEQ_W-1:0] skip_stat_seq;
  output wire [NB_W-1:0] skip_stat_count;
  output wire [MPAR*GF_W-1:0] word_s1;
  output wire [MPAR*GF_W-1:0] word_s3;
  output wire [MPAR*GF_W-1:0] word_s5;
  output wire [MPAR-1:0] word_parity;
  output wire [COUNT_W-1:0] skip_row_inc;
  output wire [COUNT_W-1:0] skip_col_inc;
  output wire [COUNT_W-1:0] skip_z_inc;

  input wire [1:0] ctx_cube;
  input wire flag_valid;
  input wire flag_ctx;
  input wire [HALF_W-1:0] flag_half;
  input wire flag_last;
  input wire [`EKT_LIMIT_W-1:0] flag_limit;
  input wire flag_et;
  input wire [MPAR-1:0] flag_skip;
  input wire [MPAR-1:0] flag_codeword;
  input wire [MPAR-1:0] flag_changed;

  output wire dec_valid;
  output wire dec_ctx;
  output wire dec_stop;
  output wire [HALF_W-1:0] dec_half;
  output wire dec_fail;

  // Word checks, one per lane. They take the component of the band on the
  // check stream, because a band's first words arrive two cycles before the
  // previous band's release moves check_comp on to it.
  wire [MPAR-1:0] check_done;
  wire [MPAR*GF_W-1:0] s1_bus;
  wire [MPAR*GF_W-1:0] s3_bus;
  wire [MPAR*GF_W-1:0] s5_bus;
  wire [MPAR-1:0] parity_bus;
  wire [MPAR*MAG_W-1:0] minmag_bus;
  wire check_any;

  genvar lane;
  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_check
      ekt_word_check #(
          .MPAR     (MPAR),
          .LLR_WIDTH(LLR_WIDTH)
      ) u_word_check (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (check_valid),
          .in_first  (check_first),
          .in_last   (check_last),
          .in_comp   (check_band_comp),
          .in_mask   (check_mask),
          .in_rp     (check_rp[lane*MPAR*RP_W+:MPAR*RP_W]),
          .out_valid (check_done[lane]),
          .out_s1    (s1_bus[lane*GF_W+:GF_W]),
          .out_s3    (s3_bus[lane*GF_W+:GF_W]),
          .out_s5    (s5_bus[lane*GF_W+:GF_W]),
          .out_parity(parity_bus[lane]),
          .out_minmag(minmag_bus[lane*MAG_W+:MAG_W])
      );
    end
  endgenerate

  // The word checks run in lockstep, so any of them marks the band end
  assign check_any = |check_done;

  // Release time. A band shorter than BAND_READS words has its result early,
  // so we hold it until the release.
  reg  [SKIP_DELAY-1:0] first_pipe_reg;
  wire                  release_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_pipe_reg <= {SKIP_DELAY{1'b0}};
    end else begin
      first_pipe_reg <= {first_pipe_reg[SKIP_DELAY-2:0], check_valid && check_first};
    end
  end

  assign release_now = first_pipe_reg[SKIP_DELAY-1];

  wire [ MPAR*GF_W-1:0] s1_result;
  wire [ MPAR*GF_W-1:0] s3_result;
  wire [ MPAR*GF_W-1:0] s5_result;
  wire [      MPAR-1:0] parity_result;
  wire [MPAR*MAG_W-1:0] minmag_result;

  generate
    if (HOLD_ENTRIES == 1) begin : g_hold_one
      // The next band's result cannot come before this release, because
      // bands start at least BAND_READS cycles apart
      reg [ MPAR*GF_W-1:0] s1_hold_reg;
      reg [ MPAR*GF_W-1:0] s3_hold_reg;
      reg [ MPAR*GF_W-1:0] s5_hold_reg;
      reg [      MPAR-1:0] parity_hold_reg;
      reg [MPAR*MAG_W-1:0] minmag_hold_reg;

      always @(posedge clk) begin
        if (check_any) begin
          s1_hold_reg     <= s1_bus;
          s3_hold_reg     <= s3_bus;
          s5_hold_reg     <= s5_bus;
          parity_hold_reg <= parity_bus;
          minmag_hold_reg <= minmag_bus;
        end
      end

      assign s1_result     = check_any ? s1_bus : s1_hold_reg;
      assign s3_result     = check_any ? s3_bus : s3_hold_reg;
      assign s5_result     = check_any ? s5_bus : s5_hold_reg;
      assign parity_result = check_any ? parity_bus : parity_hold_reg;
      assign minmag_result = check_any ? minmag_bus : minmag_hold_reg;
    end else begin : g_hold_two
      // A result goes to the entry of its band's parity, and the release reads
      // the entry of the band it releases. A result that arrives in the cycle
      // of its own release is taken straight from the word checks.
      reg                  write_entry_reg;
      reg                  release_entry_reg;
      reg [ MPAR*GF_W-1:0] s1_hold_reg      [0:1];
      reg [ MPAR*GF_W-1:0] s3_hold_reg      [0:1];
      reg [ MPAR*GF_W-1:0] s5_hold_reg      [0:1];
      reg [      MPAR-1:0] parity_hold_reg  [0:1];
      reg [MPAR*MAG_W-1:0] minmag_hold_reg  [0:1];
      wire                 bypass;

      always @(posedge clk) begin
        if (!rst_n) begin
          write_entry_reg   <= 1'b0;
          release_entry_reg <= 1'b0;
        end else begin
          if (check_any) begin
            write_entry_reg <= !write_entry_reg;
          end
          if (release_now) begin
            release_entry_reg <= !release_entry_reg;
          end
        end
      end

      always @(posedge clk) begin
        if (check_any) begin
          s1_hold_reg[write_entry_reg]     <= s1_bus;
          s3_hold_reg[write_entry_reg]     <= s3_bus;
          s5_hold_reg[write_entry_reg]     <= s5_bus;
          parity_hold_reg[write_entry_reg] <= parity_bus;
          minmag_hold_reg[write_entry_reg] <= minmag_bus;
        end
      end

      assign bypass        = check_any && (write_entry_reg == release_entry_reg);
      assign s1_result     = bypass ? s1_bus : s1_hold_reg[release_entry_reg];
      assign s3_result     = bypass ? s3_bus : s3_hold_reg[release_entry_reg];
      assign s5_result     = bypass ? s5_bus : s5_hold_reg[release_entry_reg];
      assign parity_result = bypass ? parity_bus : parity_hold_reg[release_entry_reg];
      assign minmag_result = bypass ? minmag_bus : minmag_hold_reg[release_entry_reg];
    end
  endgenerate

  // Skip rule. The small fields have t = 1, and their S3 and S5 are zero.
  wire [MPAR-1:0] skip_lane;
  wire [MPAR-1:0] whole_lane;
  wire            single_error;

  assign single_error = (check_comp == `EKT_COMP_T1) || (check_comp == `EKT_COMP_X)
      || (check_comp == `EKT_COMP_Z);

  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_lane
      wire syndromes_zero;
      wire codeword;

      assign syndromes_zero = (s1_result[lane*GF_W+:GF_W] == {GF_W{1'b0}})
          && (single_error || (s3_result[lane*GF_W+:GF_W] == {GF_W{1'b0}}))
          && ((check_comp != `EKT_COMP_T3) || (s5_result[lane*GF_W+:GF_W] == {GF_W{1'b0}}));
      assign codeword = syndromes_zero && !parity_result[lane];
      assign skip_lane[lane] = check_whole[lane]
          || (codeword && (minmag_result[lane*MAG_W+:MAG_W] > check_thr));
      assign whole_lane[lane] = check_whole[lane];
    end
  endgenerate

  // Results held for the lanes' receive
  reg [MPAR*GF_W-1:0] s1_reg;
  reg [MPAR*GF_W-1:0] s3_reg;
  reg [MPAR*GF_W-1:0] s5_reg;
  reg [     MPAR-1:0] parity_reg;

  always @(posedge clk) begin
    if (release_now) begin
      s1_reg     <= s1_result;
      s3_reg     <= s3_result;
      s5_reg     <= s5_result;
      parity_reg <= parity_result;
    end
  end

  // Skip value magnitude, min(VMAX, (A x beta[h] + 64) >> 7), one cycle
  // after the skip mask to keep the multiply out of the word-check path
  wire [PRODUCT_W-1:0] product;
  // The low bits lie below the 1/128 unit of A and are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] product_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PRODUCT_W-SHIFT-1:0] rounded;
  reg [V_W-1:0] skip_mag_reg;

  assign product         = check_coef * check_beta;
  assign product_rounded = product + ROUND_HALF;
  assign rounded         = product_rounded[PRODUCT_W-1:SHIFT];

  always @(posedge clk) begin
    if (release_now) begin
      skip_mag_reg <= (rounded > MAG_LIMIT) ? VMAX[V_W-1:0] : rounded[V_W-1:0];
    end
  end

  // Beta positions of the band's skipped words that are not wholly
  // shortened, n - s each, reported two cycles after the skip mask
  reg                    stat_valid_reg;
  reg                    stat_ctx_reg;
  reg     [   SEQ_W-1:0] stat_seq_reg;
  reg     [ WORDS_W-1:0] stat_words_reg;
  reg     [LENGTH_W-1:0] stat_length_reg;
  reg                    count_valid_reg;
  reg                    count_ctx_reg;
  reg     [   SEQ_W-1:0] count_seq_reg;
  reg     [    NB_W-1:0] count_reg;
  reg     [ WORDS_W-1:0] open_words;
  integer                w;
  wire    [LENGTH_W-1:0] word_length;

  assign word_length = (check_comp == `EKT_COMP_Z) ? WORD_LENGTH_Z
      : (check_comp == `EKT_COMP_X) ? WORD_LENGTH_XY : WORD_LENGTH;

  always @(*) begin
    open_words = {WORDS_W{1'b0}};
    for (w = 0; w < MPAR; w = w + 1) begin
      open_words = open_words + {{(WORDS_W - 1) {1'b0}}, skip_lane[w] && !whole_lane[w]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_valid_reg  <= 1'b0;
      count_valid_reg <= 1'b0;
    end else begin
      stat_valid_reg  <= release_now;
      count_valid_reg <= stat_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (release_now) begin
      stat_ctx_reg    <= check_ctx;
      stat_seq_reg    <= check_seq;
      stat_words_reg  <= check_adapt ? open_words : {WORDS_W{1'b0}};
      stat_length_reg <= word_length - {2'b00, check_short};
    end
    if (stat_valid_reg) begin
      count_ctx_reg <= stat_ctx_reg;
      count_seq_reg <= stat_seq_reg;
      count_reg     <= {{(NB_W - WORDS_W) {1'b0}}, stat_words_reg}
          * {{(NB_W - LENGTH_W) {1'b0}}, stat_length_reg};
    end
  end

  // Skipped words counted per pass
  reg     [COUNT_W-1:0] skip_count;
  reg     [COUNT_W-1:0] skip_row_reg;
  reg     [COUNT_W-1:0] skip_col_reg;
  reg     [COUNT_W-1:0] skip_z_reg;
  integer               i;

  always @(*) begin
    skip_count = {COUNT_W{1'b0}};
    for (i = 0; i < MPAR; i = i + 1) begin
      skip_count = skip_count + {{(COUNT_W - 1) {1'b0}}, skip_lane[i]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      skip_row_reg <= {COUNT_W{1'b0}};
      skip_col_reg <= {COUNT_W{1'b0}};
      skip_z_reg   <= {COUNT_W{1'b0}};
    end else begin
      skip_row_reg <= (release_now && (check_pass == `EKT_PASS_ROW)) ? skip_count : {COUNT_W{1'b0}};
      skip_col_reg <= (release_now && (check_pass == `EKT_PASS_COL)) ? skip_count : {COUNT_W{1'b0}};
      skip_z_reg <= (release_now && (check_pass == `EKT_PASS_Z)) ? skip_count : {COUNT_W{1'b0}};
    end
  end

  // Codeword and changed flags per context, of this pass and the two before
  wire              band_codeword;
  wire              band_changed;
  wire              codeword_now;
  wire              changed_now;
  wire              flag_cube;
  wire              converged_square;
  wire              converged_cube;
  wire              converged;
  wire              fail_square;
  wire              fail_cube;
  wire [HALF_W-1:0] passes;
  wire [HALF_W-1:0] last_pass;
  wire              at_limit;
  reg  [       1:0] codeword_acc_reg;
  reg  [       1:0] changed_acc_reg;
  reg  [       1:0] codeword_prev_reg;
  reg  [       1:0] changed_prev_reg;
  reg  [       1:0] codeword_prev2_reg;
  reg  [       1:0] changed_prev2_reg;

  assign band_codeword = &(flag_skip | flag_codeword);
  assign band_changed = |flag_changed;
  assign codeword_now = codeword_acc_reg[flag_ctx] && band_codeword;
  assign changed_now = changed_acc_reg[flag_ctx] || band_changed;
  // A context takes its next frame only after the stop of this one, so the
  // sequencer's frame kind of the context holds for every flag of the pass
  assign flag_cube = ctx_cube[flag_ctx];

  assign converged_square = (flag_half != {{(HALF_W - 1) {1'b0}}, 1'b1})
      && codeword_prev_reg[flag_ctx] && codeword_now && !changed_prev_reg[flag_ctx] && !changed_now;
  assign converged_cube = (flag_half > {{(HALF_W - 2) {1'b0}}, 2'd2})
      && codeword_prev2_reg[flag_ctx] && codeword_prev_reg[flag_ctx] && codeword_now
      && !changed_prev2_reg[flag_ctx] && !changed_prev_reg[flag_ctx] && !changed_now;
  assign converged = flag_cube ? converged_cube : converged_square;

  // A 3D frame at its limit passes only when its last full iteration
  // decoded to codewords and its last two passes changed no D bit
  assign fail_square = !(codeword_prev_reg[flag_ctx] && codeword_now && !changed_now);
  assign fail_cube = !(codeword_prev2_reg[flag_ctx] && codeword_prev_reg[flag_ctx] && codeword_now
      && !changed_prev_reg[flag_ctx] && !changed_now);

  // Last pass: 2L for a square frame, 3L for a 3D frame
  assign passes = {{(HALF_W - `EKT_LIMIT_W) {1'b0}}, flag_limit} + 1'b1;
  assign last_pass = {passes[HALF_W-2:0], 1'b0} + (flag_cube ? passes : {HALF_W{1'b0}});
  assign at_limit = (flag_half == last_pass);

  reg              dec_valid_reg;
  reg              dec_ctx_reg;
  reg              dec_stop_reg;
  reg [HALF_W-1:0] dec_half_reg;
  reg              dec_fail_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      codeword_acc_reg   <= 2'b11;
      changed_acc_reg    <= 2'b00;
      codeword_prev_reg  <= 2'b00;
      changed_prev_reg   <= 2'b11;
      codeword_prev2_reg <= 2'b00;
      changed_prev2_reg  <= 2'b11;
      dec_valid_reg      <= 1'b0;
      dec_ctx_reg        <= 1'b0;
      dec_stop_reg       <= 1'b0;
      dec_half_reg       <= {HALF_W{1'b0}};
      dec_fail_reg       <= 1'b0;
    end else begin
      dec_valid_reg <= flag_valid && flag_last;
      if (flag_valid) begin
        if (flag_last) begin
          codeword_acc_reg[flag_ctx] <= 1'b1;
          changed_acc_reg[flag_ctx] <= 1'b0;
          codeword_prev_reg[flag_ctx] <= codeword_now;
          changed_prev_reg[flag_ctx] <= changed_now;
          codeword_prev2_reg[flag_ctx] <= codeword_prev_reg[flag_ctx];
          changed_prev2_reg[flag_ctx] <= changed_prev_reg[flag_ctx];
          dec_ctx_reg <= flag_ctx;
          dec_stop_reg <= (flag_et && converged) || at_limit;
          dec_half_reg <= flag_half;
          dec_fail_reg <= flag_cube ? fail_cube : fail_square;
        end else begin
          codeword_acc_reg[flag_ctx] <= codeword_now;
          changed_acc_reg[flag_ctx]  <= changed_now;
        end
      end
    end
  end

  assign skip_valid      = release_now;
  assign skip_mask       = skip_lane;
  assign skip_mag        = skip_mag_reg;
  assign skip_stat_valid = count_valid_reg;
  assign skip_stat_ctx   = count_ctx_reg;
  assign skip_stat_seq   = count_seq_reg;
  assign skip_stat_count = count_reg;
  assign word_s1         = s1_reg;
  assign word_s3         = s3_reg;
  assign word_s5         = s5_reg;
  assign word_parity     = parity_reg;
  assign skip_row_inc    = skip_row_reg;
  assign skip_col_inc    = skip_col_reg;
  assign skip_z_inc      = skip_z_reg;
  assign dec_valid       = dec_valid_reg;
  assign dec_ctx         = dec_ctx_reg;
  assign dec_stop        = dec_stop_reg;
  assign dec_half        = dec_half_reg;
  assign dec_fail        = dec_fail_reg;

endmodule
