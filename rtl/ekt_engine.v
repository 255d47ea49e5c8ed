// Decoding engine: sequencer, R' stage, band delays, lanes and write-back
`include "ekt_defs.vh"

// We read one tile word a cycle, transpose it for column passes and form R',
// and each word goes to the word checks, a one-band receive delay and, as it
// was read, the band-delay FIFO. Every band's record waits in a small ring with its start
// time, and the receive, emit and write-back stages fire a fixed number of
// cycles after that start, so nothing inside the engine ever stalls. Once a
// band's skip mask is known its decoded words are steered onto the lowest
// lanes, and write-back puts them back in place. The receive feed and the
// skip decision read each band's coefficient A by its context from the
// adaptive coefficient unit.
module ekt_engine (
    clk,
    rst_n,
    test_en,
    slot_state,
    slot_desc,
    eng_rd_data,
    eng_take,
    eng_take_slot,
    eng_rd_en,
    eng_rd_slot,
    eng_rd_addr,
    eng_wr_en,
    eng_wr_slot,
    eng_wr_addr,
    eng_wr_data,
    eng_done,
    eng_done_slot,
    eng_done_half,
    eng_done_fail,
    busy,
    skip_row_inc,
    skip_col_inc,
    skip_z_inc,
    lane_gate_en
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer NSLOT = `EKT_NSLOT;
  localparam integer SLOT_IDX_W = `EKT_SLOT_IDX_W;
  localparam integer STATE_W = `EKT_SLOT_W;
  localparam integer HALF_W = `EKT_HALF_W;
  localparam integer COEF_W = `EKT_COEF_W;
  localparam integer SEQ_W = `EKT_SEQ_W;
  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer COMP_W = `EKT_COMP_W;
  localparam integer PASS_W = `EKT_PASS_W;
  localparam integer LIMIT_W = `EKT_LIMIT_W;
  localparam integer GF_W = `EKT_GF_W;
  localparam integer LANE_W = $clog2(MPAR);
  localparam integer SAMPLES = MPAR * MPAR;
  localparam integer RP_WORD_W = SAMPLES * RP_W;
  localparam integer RD_LAT = `EKT_RAM_RD_LAT;

  // Band schedule, in cycles after the band's first read request. Every
  // offset is sized for the longest band, BAND_READS reads.
  localparam integer FETCH_OFS = RD_LAT + 1;
  localparam integer CHECK_OFS = FETCH_OFS + 1;
  localparam integer RCV_OFS = CHECK_OFS + BAND_READS + WCHK_LAT + 6;
  localparam integer EMIT_OFS = RCV_OFS + LANE_EMIT_OFS;
  localparam integer MERGE_OFS = EMIT_OFS + LANE_EMIT_LAT;
  localparam integer WRITE_LAT = MERGE_OFS + 1;
  localparam integer RCV_POP = RCV_OFS - RD_LAT - 1;
  localparam integer EMIT_POP = EMIT_OFS - RD_LAT - 1;
  localparam integer SPAN = MERGE_OFS + BAND_READS + 2;
  localparam integer TIME_W = $clog2(SPAN) + 1;
  localparam integer RING_W = $clog2(SPAN / BAND_CYCLES + 2);
  localparam integer RING = 1 << RING_W;
  localparam integer RCV_DEPTH = 1 << $clog2(RCV_POP + RCV_LATE - CHECK_OFS + 2);
  localparam integer BAND_DEPTH = 1 << $clog2(EMIT_POP - CHECK_OFS + 2);
  localparam integer RCV_HIT = RCV_POP - 1;
  localparam integer EMIT_HIT = EMIT_POP - 1;
  localparam integer MERGE_HIT = MERGE_OFS - 1;

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire [NSLOT*STATE_W-1:0] slot_state;
  input wire [NSLOT*DESC_W-1:0] slot_desc;
  input wire [WORD_W-1:0] eng_rd_data;

  output wire eng_take;
  output wire [SLOT_IDX_W-1:0] eng_take_slot;
  output wire eng_rd_en;
  output wire [SLOT_IDX_W-1:0] eng_rd_slot;
  output wire [ADDR_W-1:0] eng_rd_addr;
  output wire eng_wr_en;
  output wire [SLOT_IDX_W-1:0] eng_wr_slot;
  output wire [ADDR_W-1:0] eng_wr_addr;
  output wire [WORD_W-1:0] eng_wr_data;
  output wire eng_done;
  output wire [SLOT_IDX_W-1:0] eng_done_slot;
  output wire [HALF_W-1:0] eng_done_half;
  output wire eng_done_fail;
  output wire busy;
  // Skipped words of a release, up to the 16 lanes of m = 16
  output wire [SKIP_INC_W-1:0] skip_row_inc;
  output wire [SKIP_INC_W-1:0] skip_col_inc;
  output wire [SKIP_INC_W-1:0] skip_z_inc;
  output wire [3*MPAR-1:0] lane_gate_en;

  // Sequencer
  wire                  band_start;
  wire                  band_ctx;
  wire [SLOT_IDX_W-1:0] band_slot;
  wire [    HALF_W-1:0] band_half;
  wire [    PASS_W-1:0] band_pass;
  wire                  band_cube;
  wire [    BAND_W-1:0] band_index;
  wire                  band_last;
  wire [    READ_W-1:0] band_span;
  wire [    COMP_W-1:0] band_comp;
  wire [   SHORT_W-1:0] band_short;
  wire [      MPAR-1:0] band_whole;
  wire [     THR_W-1:0] band_thr;
  wire [    BETA_W-1:0] band_beta;
  wire [     SEQ_W-1:0] band_seq;
  wire                  band_adapt;
  wire                  take_ctx;
  wire [           1:0] ctx_cube;
  wire [   LIMIT_W-1:0] band_limit;
  wire                  band_et;
  wire                  read_first;
  wire                  read_last;
  wire [    READ_W-1:0] read_word;
  wire                  dec_valid;
  wire                  dec_ctx;
  wire                  dec_stop;
  wire [    HALF_W-1:0] dec_half;
  wire                  dec_fail;

  ekt_sequencer #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH),
      .WRITE_LAT(WRITE_LAT)
  ) u_sequencer (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_state   (slot_state),
      .slot_desc    (slot_desc),
      .eng_take     (eng_take),
      .eng_take_ctx (take_ctx),
      .eng_take_slot(eng_take_slot),
      .ctx_cube     (ctx_cube),
      .eng_rd_en    (eng_rd_en),
      .eng_rd_slot  (eng_rd_slot),
      .eng_rd_addr  (eng_rd_addr),
      .eng_done     (eng_done),
      .eng_done_slot(eng_done_slot),
      .eng_done_half(eng_done_half),
      .eng_done_fail(eng_done_fail),
      .busy         (busy),
      .band_start   (band_start),
      .band_ctx     (band_ctx),
      .band_slot    (band_slot),
      .band_half    (band_half),
      .band_pass    (band_pass),
      .band_cube    (band_cube),
      .band_index   (band_index),
      .band_last    (band_last),
      .band_span    (band_span),
      .band_comp    (band_comp),
      .band_short   (band_short),
      .band_whole   (band_whole),
      .band_thr     (band_thr),
      .band_beta    (band_beta),
      .band_seq     (band_seq),
      .band_adapt   (band_adapt),
      .band_limit   (band_limit),
      .band_et      (band_et),
      .read_first   (read_first),
      .read_last    (read_last),
      .read_word    (read_word),
      .dec_valid    (dec_valid),
      .dec_ctx      (dec_ctx),
      .dec_stop     (dec_stop),
      .dec_half     (dec_half),
      .dec_fail     (dec_fail)
  );

  // Band ring
  reg [     TIME_W-1:0] now_reg;
  reg [     RING_W-1:0] ring_wr_ptr_reg;
  reg [     TIME_W-1:0] ring_time       [0:RING-1];
  reg                   ring_ctx        [0:RING-1];
  reg [ SLOT_IDX_W-1:0] ring_slot       [0:RING-1];
  reg [     HALF_W-1:0] ring_half       [0:RING-1];
  reg [     PASS_W-1:0] ring_pass       [0:RING-1];
  reg                   ring_cube       [0:RING-1];
  reg [     BAND_W-1:0] ring_index      [0:RING-1];
  reg                   ring_last       [0:RING-1];
  reg [     READ_W-1:0] ring_span       [0:RING-1];
  reg [     COMP_W-1:0] ring_comp       [0:RING-1];
  reg [    SHORT_W-1:0] ring_short      [0:RING-1];
  reg [       MPAR-1:0] ring_whole      [0:RING-1];
  reg [      THR_W-1:0] ring_thr        [0:RING-1];
  reg [     BETA_W-1:0] ring_beta       [0:RING-1];
  reg [      SEQ_W-1:0] ring_seq        [0:RING-1];
  reg                   ring_adapt      [0:RING-1];
  reg [    LIMIT_W-1:0] ring_limit      [0:RING-1];
  reg                   ring_et         [0:RING-1];
  reg [       MPAR-1:0] ring_skip       [0:RING-1];
  reg [        V_W-1:0] ring_mag        [0:RING-1];
  reg [       MPAR-1:0] ring_used       [0:RING-1];
  reg [MPAR*LANE_W-1:0] ring_src        [0:RING-1];
  reg [MPAR*LANE_W-1:0] ring_dst        [0:RING-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg         <= {TIME_W{1'b0}};
      ring_wr_ptr_reg <= {RING_W{1'b0}};
    end else begin
      now_reg <= now_reg + 1'b1;
      if (band_start) begin
        ring_wr_ptr_reg <= ring_wr_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (band_start) begin
      ring_time[ring_wr_ptr_reg]  <= now_reg;
      ring_ctx[ring_wr_ptr_reg]   <= band_ctx;
      ring_slot[ring_wr_ptr_reg]  <= band_slot;
      ring_half[ring_wr_ptr_reg]  <= band_half;
      ring_pass[ring_wr_ptr_reg]  <= band_pass;
      ring_cube[ring_wr_ptr_reg]  <= band_cube;
      ring_index[ring_wr_ptr_reg] <= band_index;
      ring_last[ring_wr_ptr_reg]  <= band_last;
      ring_span[ring_wr_ptr_reg]  <= band_span;
      ring_comp[ring_wr_ptr_reg]  <= band_comp;
      ring_short[ring_wr_ptr_reg] <= band_short;
      ring_whole[ring_wr_ptr_reg] <= band_whole;
      ring_thr[ring_wr_ptr_reg]   <= band_thr;
      ring_beta[ring_wr_ptr_reg]  <= band_beta;
      ring_seq[ring_wr_ptr_reg]   <= band_seq;
      ring_adapt[ring_wr_ptr_reg] <= band_adapt;
      ring_limit[ring_wr_ptr_reg] <= band_limit;
      ring_et[ring_wr_ptr_reg]    <= band_et;
    end
  end

  // Fetch, transpose and R'
  wire                 check_valid;
  wire                 check_first;
  wire                 check_last;
  wire [     MPAR-1:0] check_mask;
  wire [   COMP_W-1:0] check_band_comp;
  wire [   WORD_W-1:0] check_data;
  wire [RP_WORD_W-1:0] check_rp;

  ekt_rprime_stage #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_rprime_stage (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_en        (eng_rd_en),
      .read_first   (read_first),
      .read_last    (read_last),
      .read_word    (read_word),
      .read_pass    (band_pass),
      .read_comp    (band_comp),
      .read_tile_row(band_index[BAND_W-1-:LANE_W]),
      .read_short   (band_short),
      .rd_data      (eng_rd_data),
      .check_valid  (check_valid),
      .check_first  (check_first),
      .check_last   (check_last),
      .check_mask   (check_mask),
      .check_comp   (check_band_comp),
      .check_data   (check_data),
      .check_rp     (check_rp)
  );

  // Iteration control
  wire [ 2*COEF_W-1:0] coef;
  reg  [   RING_W-1:0] check_ptr_reg;
  reg  [   COMP_W-1:0] check_comp_reg;
  reg  [    THR_W-1:0] check_thr_reg;
  reg  [   PASS_W-1:0] check_pass_reg;
  reg  [  SHORT_W-1:0] check_short_reg;
  reg  [     MPAR-1:0] check_whole_reg;
  reg  [   COEF_W-1:0] check_coef_reg;
  reg                  check_adapt_reg;
  reg  [   BETA_W-1:0] check_beta_reg;
  reg                  check_ctx_reg;
  reg  [    SEQ_W-1:0] check_seq_reg;
  wire                 skip_valid;
  wire [     MPAR-1:0] skip_mask;
  wire [      V_W-1:0] skip_mag;
  wire                 skip_stat_valid;
  wire                 skip_stat_ctx;
  wire [    SEQ_W-1:0] skip_stat_seq;
  wire [     NB_W-1:0] skip_stat_count;
  wire [MPAR*GF_W-1:0] word_s1;
  wire [MPAR*GF_W-1:0] word_s3;
  wire [MPAR*GF_W-1:0] word_s5;
  wire [     MPAR-1:0] word_parity;
  wire                 flag_valid;
  wire                 flag_ctx;
  wire [   HALF_W-1:0] flag_half;
  wire                 flag_last;
  wire [  LIMIT_W-1:0] flag_limit;
  wire                 flag_et;
  wire [     MPAR-1:0] flag_skip;
  wire [     MPAR-1:0] flag_codeword;
  wire [     MPAR-1:0] flag_changed;

  // The checked band's fields are held a band ahead of its word-check
  // result. A is read here every cycle, and the value the skip decision uses
  // is the one read in the cycle before skip_valid.
  always @(posedge clk) begin
    check_comp_reg  <= ring_comp[check_ptr_reg];
    check_thr_reg   <= ring_thr[check_ptr_reg];
    check_pass_reg  <= ring_pass[check_ptr_reg];
    check_short_reg <= ring_short[check_ptr_reg];
    check_whole_reg <= ring_whole[check_ptr_reg];
    check_coef_reg  <= coef[ring_ctx[check_ptr_reg]*COEF_W+:COEF_W];
    check_adapt_reg <= ring_adapt[check_ptr_reg];
    check_beta_reg  <= ring_beta[check_ptr_reg];
    check_ctx_reg   <= ring_ctx[check_ptr_reg];
    check_seq_reg   <= ring_seq[check_ptr_reg];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check_ptr_reg <= {RING_W{1'b0}};
    end else if (skip_valid) begin
      check_ptr_reg <= check_ptr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (skip_valid) begin
      ring_skip[check_ptr_reg] <= skip_mask;
    end
  end

  // Lane steering. The permutation is written a cycle after the skip mask,
  // which leaves one cycle before the receive stage reads the entry.
  reg                    steer_valid_reg;
  reg  [     RING_W-1:0] steer_ptr_reg;
  reg  [       MPAR-1:0] steer_mask_reg;
  wire [       MPAR-1:0] steer_used;
  wire [MPAR*LANE_W-1:0] steer_src;
  wire [MPAR*LANE_W-1:0] steer_dst;

  always @(posedge clk) begin
    if (!rst_n) begin
      steer_valid_reg <= 1'b0;
    end else begin
      steer_valid_reg <= skip_valid;
    end
  end

  always @(posedge clk) begin
    if (skip_valid) begin
      steer_ptr_reg  <= check_ptr_reg;
      steer_mask_reg <= skip_mask;
    end
  end

  ekt_lane_steer #(
      .MPAR(MPAR)
  ) u_lane_steer (
      .skip_mask(steer_mask_reg),
      .used     (steer_used),
      .src      (steer_src),
      .dst      (steer_dst)
  );

  // The skip magnitude comes a cycle after the mask, with the steering
  always @(posedge clk) begin
    if (steer_valid_reg) begin
      ring_mag[steer_ptr_reg]  <= skip_mag;
      ring_used[steer_ptr_reg] <= steer_used;
      ring_src[steer_ptr_reg]  <= steer_src;
      ring_dst[steer_ptr_reg]  <= steer_dst;
    end
  end

  ekt_iteration_control #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_iteration_control (
      .clk            (clk),
      .rst_n          (rst_n),
      .check_valid    (check_valid),
      .check_first    (check_first),
      .check_last     (check_last),
      .check_rp       (check_rp),
      .check_mask     (check_mask),
      .check_band_comp(check_band_comp),
      .check_comp     (check_comp_reg),
      .check_thr      (check_thr_reg),
      .check_pass     (check_pass_reg),
      .check_whole    (check_whole_reg),
      .check_coef     (check_coef_reg),
      .check_adapt    (check_adapt_reg),
      .check_beta     (check_beta_reg),
      .check_short    (check_short_reg),
      .check_ctx      (check_ctx_reg),
      .check_seq      (check_seq_reg),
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

  // Receive input
  wire [          RING_W-1:0] rcv_ptr;
  wire [            MPAR-1:0] lane_rcv_valid;
  wire                        lane_rcv_first;
  wire                        lane_rcv_last;
  wire [            MPAR-1:0] lane_rcv_mask;
  wire [       RP_WORD_W-1:0] lane_rcv_rp;
  wire [MPAR*BAND_INFO_W-1:0] lane_rcv_info;

  ekt_receive_feed #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH),
      .RING_W   (RING_W),
      .TIME_W   (TIME_W),
      .RCV_HIT  (RCV_HIT),
      .DEPTH    (RCV_DEPTH)
  ) u_receive_feed (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (now_reg),
      .ring_wr_ptr   (ring_wr_ptr_reg),
      .rcv_ptr       (rcv_ptr),
      .entry_time    (ring_time[rcv_ptr]),
      .entry_span    (ring_span[rcv_ptr]),
      .entry_z       (ring_pass[rcv_ptr] == `EKT_PASS_Z),
      .entry_used    (ring_used[rcv_ptr]),
      .entry_src     (ring_src[rcv_ptr]),
      .entry_comp    (ring_comp[rcv_ptr]),
      .entry_short   (ring_short[rcv_ptr]),
      .entry_coef    (coef[ring_ctx[rcv_ptr]*COEF_W+:COEF_W]),
      .entry_adapt   (ring_adapt[rcv_ptr]),
      .entry_beta    (ring_beta[rcv_ptr]),
      .push          (check_valid),
      .push_rp       (check_rp),
      .word_s1       (word_s1),
      .word_s3       (word_s3),
      .word_s5       (word_s5),
      .word_parity   (word_parity),
      .lane_rcv_valid(lane_rcv_valid),
      .lane_rcv_first(lane_rcv_first),
      .lane_rcv_last (lane_rcv_last),
      .lane_rcv_mask (lane_rcv_mask),
      .lane_rcv_rp   (lane_rcv_rp),
      .lane_rcv_info (lane_rcv_info)
  );

  // Emit input
  localparam integer HOLD_W = SAMPLES * (SAMPLE_W + 1);

  wire [   RING_W-1:0] emit_ptr;
  wire [     MPAR-1:0] lane_emit_valid;
  wire [     MPAR-1:0] lane_emit_mask;
  wire [RP_WORD_W-1:0] lane_emit_rp;
  wire [  SAMPLES-1:0] lane_emit_dold;
  wire [   HOLD_W-1:0] merge_hold;

  ekt_emit_feed #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH),
      .RING_W   (RING_W),
      .TIME_W   (TIME_W),
      .EMIT_HIT (EMIT_HIT),
      .DEPTH    (BAND_DEPTH)
  ) u_emit_feed (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now_reg),
      .ring_wr_ptr    (ring_wr_ptr_reg),
      .emit_ptr       (emit_ptr),
      .entry_time     (ring_time[emit_ptr]),
      .entry_span     (ring_span[emit_ptr]),
      .entry_z        (ring_pass[emit_ptr] == `EKT_PASS_Z),
      .entry_tile_row (ring_index[emit_ptr][BAND_W-1-:LANE_W]),
      .entry_short    (ring_short[emit_ptr]),
      .entry_used     (ring_used[emit_ptr]),
      .entry_src      (ring_src[emit_ptr]),
      .push           (check_valid),
      .push_data      (check_data),
      .lane_emit_valid(lane_emit_valid),
      .lane_emit_mask (lane_emit_mask),
      .lane_emit_rp   (lane_emit_rp),
      .lane_emit_dold (lane_emit_dold),
      .merge_hold     (merge_hold)
  );

  // Lanes. Write-back runs on the fixed schedule, so the lanes' output
  // strobes are only checked by the bound checker, and W is for lane tests.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           MPAR-1:0] lane_out_valid;
  wire [           MPAR-1:0] lane_out_first;
  wire [           MPAR-1:0] lane_out_last;
  wire [    SAMPLES*W_W-1:0] lane_out_w;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    SAMPLES*V_W-1:0] lane_out_v;
  wire [MPAR*LANE_SUM_W-1:0] lane_out_wsum;
  wire [MPAR*LANE_CNT_W-1:0] lane_out_bcount;
  wire [        SAMPLES-1:0] lane_out_d;
  wire [           MPAR-1:0] lane_out_codeword;
  wire [           MPAR-1:0] lane_out_changed;

  genvar lane;
  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_lane
      ekt_lane #(
          .MPAR     (MPAR),
          .LLR_WIDTH(LLR_WIDTH)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .test_en     (test_en),
          .rcv_valid   (lane_rcv_valid[lane]),
          .rcv_first   (lane_rcv_first & lane_rcv_valid[lane]),
          .rcv_last    (lane_rcv_last & lane_rcv_valid[lane]),
          .rcv_mask    (lane_rcv_mask),
          .rcv_rp      (lane_rcv_rp[lane*MPAR*RP_W+:MPAR*RP_W]),
          .rcv_info    (lane_rcv_info[lane*BAND_INFO_W+:BAND_INFO_W]),
          .emit_valid  (lane_emit_valid[lane]),
          .emit_mask   (lane_emit_mask),
          .emit_rp     (lane_emit_rp[lane*MPAR*RP_W+:MPAR*RP_W]),
          .emit_dold   (lane_emit_dold[lane*MPAR+:MPAR]),
          .out_valid   (lane_out_valid[lane]),
          .out_first   (lane_out_first[lane]),
          .out_last    (lane_out_last[lane]),
          .out_v       (lane_out_v[lane*MPAR*V_W+:MPAR*V_W]),
          .out_d       (lane_out_d[lane*MPAR+:MPAR]),
          .out_w       (lane_out_w[lane*MPAR*W_W+:MPAR*W_W]),
          .out_wsum    (lane_out_wsum[lane*LANE_SUM_W+:LANE_SUM_W]),
          .out_bcount  (lane_out_bcount[lane*LANE_CNT_W+:LANE_CNT_W]),
          .out_codeword(lane_out_codeword[lane]),
          .out_changed (lane_out_changed[lane]),
          .gate_rcv_en (lane_gate_en[3*lane]),
          .gate_proc_en(lane_gate_en[3*lane+1]),
          .gate_emit_en(lane_gate_en[3*lane+2])
      );
    end
  endgenerate

  // Update strobes of A are for the bound checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  wire              coef_update;
  wire              coef_update_ctx;
  wire [ SEQ_W-1:0] coef_update_seq;
  wire [HALF_W-1:0] coef_update_half;
  wire [COEF_W-1:0] coef_update_value;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write-back. Its word strobes are used by the bound checker only.
  wire [RING_W-1:0] merge_ptr;
  wire              merge_ctx;
  wire [ SEQ_W-1:0] merge_seq;
  /* verilator lint_off UNUSEDSIGNAL */
  wire              merge_active;
  wire              merge_first;
  wire              merge_final;
  wire [  MPAR-1:0] merge_skip;
  wire [  MPAR-1:0] merge_used;
  /* verilator lint_on UNUSEDSIGNAL */

  ekt_write_back #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH),
      .RING_W   (RING_W),
      .TIME_W   (TIME_W),
      .MERGE_HIT(MERGE_HIT)
  ) u_write_back (
      .clk              (clk),
      .rst_n            (rst_n),
      .now              (now_reg),
      .ring_wr_ptr      (ring_wr_ptr_reg),
      .merge_ptr        (merge_ptr),
      .entry_time       (ring_time[merge_ptr]),
      .entry_ctx        (ring_ctx[merge_ptr]),
      .entry_seq        (ring_seq[merge_ptr]),
      .entry_slot       (ring_slot[merge_ptr]),
      .entry_half       (ring_half[merge_ptr]),
      .entry_pass       (ring_pass[merge_ptr]),
      .entry_cube       (ring_cube[merge_ptr]),
      .entry_index      (ring_index[merge_ptr]),
      .entry_last       (ring_last[merge_ptr]),
      .entry_span       (ring_span[merge_ptr]),
      .entry_short      (ring_short[merge_ptr]),
      .entry_whole      (ring_whole[merge_ptr]),
      .entry_limit      (ring_limit[merge_ptr]),
      .entry_et         (ring_et[merge_ptr]),
      .entry_skip       (ring_skip[merge_ptr]),
      .entry_used       (ring_used[merge_ptr]),
      .entry_dst        (ring_dst[merge_ptr]),
      .entry_mag        (ring_mag[merge_ptr]),
      .merge_hold       (merge_hold),
      .lane_out_v       (lane_out_v),
      .lane_out_d       (lane_out_d),
      .lane_out_codeword(lane_out_codeword),
      .lane_out_changed (lane_out_changed),
      .merge_active     (merge_active),
      .merge_first      (merge_first),
      .merge_final      (merge_final),
      .merge_ctx        (merge_ctx),
      .merge_seq        (merge_seq),
      .merge_skip       (merge_skip),
      .merge_used       (merge_used),
      .eng_wr_en        (eng_wr_en),
      .eng_wr_slot      (eng_wr_slot),
      .eng_wr_addr      (eng_wr_addr),
      .eng_wr_data      (eng_wr_data),
      .flag_valid       (flag_valid),
      .flag_ctx         (flag_ctx),
      .flag_half        (flag_half),
      .flag_last        (flag_last),
      .flag_limit       (flag_limit),
      .flag_et          (flag_et),
      .flag_skip        (flag_skip),
      .flag_codeword    (flag_codeword),
      .flag_changed     (flag_changed)
  );

  // Adaptive coefficient. The lanes' statistics of a word come with its
  // write-back merge, so they carry the merging band's tag.
  ekt_alpha_adapt #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_alpha_adapt (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_desc        (slot_desc),
      .take             (eng_take),
      .take_ctx         (take_ctx),
      .take_slot        (eng_take_slot),
      .dec_valid        (dec_valid),
      .dec_ctx          (dec_ctx),
      .dec_stop         (dec_stop),
      .dec_half         (dec_half),
      .lane_stat_valid  (lane_out_valid),
      .lane_stat_wsum   (lane_out_wsum),
      .lane_stat_bcount (lane_out_bcount),
      .lane_stat_ctx    (merge_ctx),
      .lane_stat_seq    (merge_seq),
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
