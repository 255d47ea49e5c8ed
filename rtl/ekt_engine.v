// Decoding engine: sequencer, R' stage, band delays, lanes and write-back
`include "ekt_defs.vh"

// We read one tile word a cycle, transpose it for column passes and form R',
// and each word goes to the word checks, a one-band receive delay and the
// band-delay FIFO. Every band's record waits in a small ring with its start
// time, and the receive, emit and write-back stages fire a fixed number of
// cycles after that start, so nothing inside the engine ever stalls.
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
    lane_gate_en
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer NSLOT = `EKT_NSLOT;
  localparam integer SLOT_IDX_W = `EKT_SLOT_IDX_W;
  localparam integer STATE_W = `EKT_SLOT_W;
  localparam integer HALF_W = `EKT_HALF_W;
  localparam integer ALPHA_W = `EKT_ALPHA_W;
  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer CODE_W = `EKT_CODE_W;
  localparam integer LIMIT_W = `EKT_LIMIT_W;
  localparam integer GF_W = `EKT_GF_W;
  localparam integer LINE_W = `EKT_POS_W;
  localparam integer SAMPLES = MPAR * MPAR;
  localparam integer RP_WORD_W = SAMPLES * RP_W;
  localparam integer RD_LAT = `EKT_RAM_RD_LAT;
  localparam [TILE_W-1:0] LAST_TILE = {TILE_W{1'b1}};

  // Band schedule, in cycles after the band's first read request
  localparam integer FETCH_OFS = RD_LAT + 1;
  localparam integer CHECK_OFS = FETCH_OFS + 1;
  localparam integer RCV_OFS = CHECK_OFS + TILES + WCHK_LAT + 6;
  localparam integer EMIT_OFS = RCV_OFS + LANE_EMIT_OFS;
  localparam integer MERGE_OFS = EMIT_OFS + LANE_EMIT_LAT;
  localparam integer RCV_POP = RCV_OFS - RD_LAT - 1;
  localparam integer EMIT_POP = EMIT_OFS - RD_LAT - 1;
  localparam integer SPAN = MERGE_OFS + TILES + 2;
  localparam integer TIME_W = $clog2(SPAN) + 1;
  localparam integer RING_W = $clog2(SPAN / BAND_CYCLES + 2);
  localparam integer RING = 1 << RING_W;
  localparam integer RCV_DEPTH = 1 << $clog2(RCV_POP - CHECK_OFS + 2);
  localparam integer BAND_DEPTH = 1 << $clog2(EMIT_POP - CHECK_OFS + 2);
  localparam integer RCV_HIT_VALUE = RCV_POP - 1;
  localparam integer EMIT_HIT_VALUE = EMIT_POP - 1;
  localparam integer MERGE_HIT_VALUE = MERGE_OFS - 1;
  localparam [TIME_W-1:0] RCV_HIT = RCV_HIT_VALUE[TIME_W-1:0];
  localparam [TIME_W-1:0] EMIT_HIT = EMIT_HIT_VALUE[TIME_W-1:0];
  localparam [TIME_W-1:0] MERGE_HIT = MERGE_HIT_VALUE[TIME_W-1:0];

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
  output wire [3:0] skip_row_inc;
  output wire [3:0] skip_col_inc;
  output wire [3*MPAR-1:0] lane_gate_en;

  // Sequencer
  wire                  band_start;
  wire                  band_ctx;
  wire [SLOT_IDX_W-1:0] band_slot;
  wire [    HALF_W-1:0] band_half;
  wire                  band_row;
  wire [    TILE_W-1:0] band_index;
  wire                  band_last;
  wire [    CODE_W-1:0] band_code;
  wire [   SHORT_W-1:0] band_short;
  wire [   SHORT_W-1:0] band_whole;
  wire [     THR_W-1:0] band_thr;
  wire [   ALPHA_W-1:0] band_alpha;
  wire [    BETA_W-1:0] band_beta;
  wire [   LIMIT_W-1:0] band_limit;
  wire                  band_et;
  wire                  read_first;
  wire                  read_last;
  wire [    TILE_W-1:0] read_word;
  wire                  dec_valid;
  wire                  dec_ctx;
  wire                  dec_stop;
  wire [    HALF_W-1:0] dec_half;
  wire                  dec_fail;

  ekt_sequencer #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_sequencer (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_state   (slot_state),
      .slot_desc    (slot_desc),
      .eng_take     (eng_take),
      .eng_take_slot(eng_take_slot),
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
      .band_row     (band_row),
      .band_index   (band_index),
      .band_last    (band_last),
      .band_code    (band_code),
      .band_short   (band_short),
      .band_whole   (band_whole),
      .band_thr     (band_thr),
      .band_alpha   (band_alpha),
      .band_beta    (band_beta),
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
  reg [    TIME_W-1:0] now_reg;
  reg [    RING_W-1:0] ring_wr_ptr_reg;
  reg [    TIME_W-1:0] ring_time       [0:RING-1];
  reg                  ring_ctx        [0:RING-1];
  reg [SLOT_IDX_W-1:0] ring_slot       [0:RING-1];
  reg [    HALF_W-1:0] ring_half       [0:RING-1];
  reg                  ring_row        [0:RING-1];
  reg [    TILE_W-1:0] ring_index      [0:RING-1];
  reg                  ring_last       [0:RING-1];
  reg [    CODE_W-1:0] ring_code       [0:RING-1];
  reg [   SHORT_W-1:0] ring_short      [0:RING-1];
  reg [   SHORT_W-1:0] ring_whole      [0:RING-1];
  reg [     THR_W-1:0] ring_thr        [0:RING-1];
  reg [   ALPHA_W-1:0] ring_alpha      [0:RING-1];
  reg [    BETA_W-1:0] ring_beta       [0:RING-1];
  reg [   LIMIT_W-1:0] ring_limit      [0:RING-1];
  reg                  ring_et         [0:RING-1];
  reg [      MPAR-1:0] ring_skip       [0:RING-1];
  reg [       V_W-1:0] ring_mag        [0:RING-1];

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
      ring_row[ring_wr_ptr_reg]   <= band_row;
      ring_index[ring_wr_ptr_reg] <= band_index;
      ring_last[ring_wr_ptr_reg]  <= band_last;
      ring_code[ring_wr_ptr_reg]  <= band_code;
      ring_short[ring_wr_ptr_reg] <= band_short;
      ring_whole[ring_wr_ptr_reg] <= band_whole;
      ring_thr[ring_wr_ptr_reg]   <= band_thr;
      ring_alpha[ring_wr_ptr_reg] <= band_alpha;
      ring_beta[ring_wr_ptr_reg]  <= band_beta;
      ring_limit[ring_wr_ptr_reg] <= band_limit;
      ring_et[ring_wr_ptr_reg]    <= band_et;
    end
  end

  // Fetch and transpose
  reg [ RD_LAT-1:0] read_valid_pipe;
  reg [ RD_LAT-1:0] read_first_pipe;
  reg [ RD_LAT-1:0] read_last_pipe;
  reg [ RD_LAT-1:0] read_row_pipe;
  reg [ TILE_W-1:0] read_word_pipe  [0:RD_LAT-1];
  reg [SHORT_W-1:0] read_short_pipe [0:RD_LAT-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_pipe <= {RD_LAT{1'b0}};
    end else begin
      read_valid_pipe <= {read_valid_pipe[RD_LAT-2:0], eng_rd_en};
    end
  end

  always @(posedge clk) begin : read_shift
    integer stage;
    read_first_pipe    <= {read_first_pipe[RD_LAT-2:0], read_first};
    read_last_pipe     <= {read_last_pipe[RD_LAT-2:0], read_last};
    read_row_pipe      <= {read_row_pipe[RD_LAT-2:0], band_row};
    read_word_pipe[0]  <= read_word;
    read_short_pipe[0] <= band_short;
    for (stage = 1; stage < RD_LAT; stage = stage + 1) begin
      read_word_pipe[stage]  <= read_word_pipe[stage-1];
      read_short_pipe[stage] <= read_short_pipe[stage-1];
    end
  end

  wire [ WORD_W-1:0] lane_word;
  reg                fetch_valid_reg;
  reg                fetch_first_reg;
  reg                fetch_last_reg;
  reg  [ TILE_W-1:0] fetch_word_reg;
  reg  [SHORT_W-1:0] fetch_short_reg;
  reg  [ WORD_W-1:0] fetch_data_reg;

  // Lane i takes tile row i in a row pass and tile column i in a column pass
  genvar lane;
  genvar k;
  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_transpose
      for (k = 0; k < MPAR; k = k + 1) begin : g_sample
        assign lane_word[(lane*MPAR+k)*SAMPLE_W+:SAMPLE_W] = read_row_pipe[RD_LAT-1]
            ? eng_rd_data[(lane*MPAR+k)*SAMPLE_W+:SAMPLE_W]
            : eng_rd_data[(k*MPAR+lane)*SAMPLE_W+:SAMPLE_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_reg <= 1'b0;
    end else begin
      fetch_valid_reg <= read_valid_pipe[RD_LAT-1];
    end
  end

  always @(posedge clk) begin
    if (read_valid_pipe[RD_LAT-1]) begin
      fetch_first_reg <= read_first_pipe[RD_LAT-1];
      fetch_last_reg  <= read_last_pipe[RD_LAT-1];
      fetch_word_reg  <= read_word_pipe[RD_LAT-1];
      fetch_short_reg <= read_short_pipe[RD_LAT-1];
      fetch_data_reg  <= lane_word;
    end
  end

  // R' stage, stored as {D, R', R} so the band-delay FIFO keeps what emit
  // and write-back need in the width of a sample
  wire [   WORD_W-1:0] rp_word;
  reg                  check_valid_reg;
  reg                  check_first_reg;
  reg                  check_last_reg;
  reg  [   WORD_W-1:0] check_data_reg;
  wire [RP_WORD_W-1:0] check_rp;

  generate
    for (k = 0; k < MPAR; k = k + 1) begin : g_position
      localparam integer SAMPLE = k;
      wire [LINE_W-1:0] position;
      wire              shortened;

      assign position  = {fetch_word_reg, SAMPLE[LINE_W-TILE_W-1:0]};
      assign shortened = ({1'b0, position} < {2'b00, fetch_short_reg});

      for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_lane
        localparam integer S = lane * MPAR + k;
        wire [SAMPLE_W-1:0] sample;
        wire signed [V_W:0] sum;
        wire [RP_W-1:0] rp;

        assign sample = fetch_data_reg[S*SAMPLE_W+:SAMPLE_W];
        assign sum = $signed(
            {{2{sample[SMP_R_LSB+R_W-1]}}, sample[SMP_R_LSB+:R_W]}
        ) + $signed(
            {sample[SMP_V_LSB+V_W-1], sample[SMP_V_LSB+:V_W]}
        );
        assign rp = shortened ? VMAX[RP_W-1:0] : (sum > $signed(
            VMAX[V_W:0]
        )) ? VMAX[RP_W-1:0] : (sum < -$signed(
            VMAX[V_W:0]
        )) ? -VMAX[RP_W-1:0] : sum[RP_W-1:0];
        assign rp_word[S*SAMPLE_W+:SAMPLE_W] = {sample[SMP_D_BIT], rp, sample[SMP_R_LSB+:R_W]};
        assign check_rp[S*RP_W+:RP_W] = check_data_reg[S*SAMPLE_W+R_W+:RP_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg <= 1'b0;
    end else begin
      check_valid_reg <= fetch_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (fetch_valid_reg) begin
      check_first_reg <= fetch_first_reg;
      check_last_reg  <= fetch_last_reg;
      check_data_reg  <= rp_word;
    end
  end

  // Iteration control
  reg  [   RING_W-1:0] check_ptr_reg;
  reg  [   CODE_W-1:0] check_code_reg;
  reg  [    THR_W-1:0] check_thr_reg;
  reg                  check_row_reg;
  reg  [   TILE_W-1:0] check_index_reg;
  reg  [  SHORT_W-1:0] check_whole_reg;
  reg  [  ALPHA_W-1:0] check_alpha_reg;
  reg  [   BETA_W-1:0] check_beta_reg;
  wire                 skip_valid;
  wire [     MPAR-1:0] skip_mask;
  wire [      V_W-1:0] skip_mag;
  wire [MPAR*GF_W-1:0] word_s1;
  wire [MPAR*GF_W-1:0] word_s3;
  wire [MPAR*GF_W-1:0] word_s5;
  wire [     MPAR-1:0] word_parity;
  reg                  flag_valid_reg;
  reg                  flag_ctx_reg;
  reg  [   HALF_W-1:0] flag_half_reg;
  reg                  flag_last_reg;
  reg  [  LIMIT_W-1:0] flag_limit_reg;
  reg                  flag_et_reg;
  reg  [     MPAR-1:0] flag_skip_reg;
  reg  [     MPAR-1:0] flag_codeword_reg;
  reg  [     MPAR-1:0] flag_changed_reg;

  // The checked band's fields are held a band ahead of its word-check result
  always @(posedge clk) begin
    check_code_reg  <= ring_code[check_ptr_reg];
    check_thr_reg   <= ring_thr[check_ptr_reg];
    check_row_reg   <= ring_row[check_ptr_reg];
    check_index_reg <= ring_index[check_ptr_reg];
    check_whole_reg <= ring_whole[check_ptr_reg];
    check_alpha_reg <= ring_alpha[check_ptr_reg];
    check_beta_reg  <= ring_beta[check_ptr_reg];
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
      ring_mag[check_ptr_reg]  <= skip_mag;
    end
  end

  ekt_iteration_control #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_iteration_control (
      .clk          (clk),
      .rst_n        (rst_n),
      .check_valid  (check_valid_reg),
      .check_first  (check_first_reg),
      .check_last   (check_last_reg),
      .check_rp     (check_rp),
      .check_code   (check_code_reg),
      .check_thr    (check_thr_reg),
      .check_row    (check_row_reg),
      .check_index  (check_index_reg),
      .check_whole  (check_whole_reg),
      .check_alpha  (check_alpha_reg),
      .check_beta   (check_beta_reg),
      .skip_valid   (skip_valid),
      .skip_mask    (skip_mask),
      .skip_mag     (skip_mag),
      .word_s1      (word_s1),
      .word_s3      (word_s3),
      .word_s5      (word_s5),
      .word_parity  (word_parity),
      .skip_row_inc (skip_row_inc),
      .skip_col_inc (skip_col_inc),
      .flag_valid   (flag_valid_reg),
      .flag_ctx     (flag_ctx_reg),
      .flag_half    (flag_half_reg),
      .flag_last    (flag_last_reg),
      .flag_limit   (flag_limit_reg),
      .flag_et      (flag_et_reg),
      .flag_skip    (flag_skip_reg),
      .flag_codeword(flag_codeword_reg),
      .flag_changed (flag_changed_reg),
      .dec_valid    (dec_valid),
      .dec_ctx      (dec_ctx),
      .dec_stop     (dec_stop),
      .dec_half     (dec_half),
      .dec_fail     (dec_fail)
  );

  // Receive delay and band-delay FIFO
  wire [RP_WORD_W-1:0] rcv_fifo_data;
  wire [   WORD_W-1:0] band_fifo_data;
  reg                  rcv_active_reg;
  reg                  emit_active_reg;

  ekt_band_delay #(
      .DEPTH(RCV_DEPTH),
      .WIDTH(RP_WORD_W)
  ) u_receive_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (check_valid_reg),
      .push_data(check_rp),
      .pop      (rcv_active_reg),
      .pop_data (rcv_fifo_data)
  );

  ekt_band_delay #(
      .DEPTH(BAND_DEPTH),
      .WIDTH(WORD_W)
  ) u_band_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (check_valid_reg),
      .push_data(check_data_reg),
      .pop      (emit_active_reg),
      .pop_data (band_fifo_data)
  );

  // Receive stage
  reg  [ RING_W-1:0] rcv_ptr_reg;
  reg  [ TILE_W-1:0] rcv_word_reg;
  reg  [   MPAR-1:0] rcv_skip_reg;
  reg  [ CODE_W-1:0] rcv_code_reg;
  reg  [SHORT_W-1:0] rcv_short_reg;
  reg  [ALPHA_W-1:0] rcv_alpha_reg;
  reg  [ BETA_W-1:0] rcv_beta_reg;
  reg  [ RD_LAT-1:0] rcv_valid_pipe;
  reg  [ RD_LAT-1:0] rcv_first_pipe;
  reg  [ RD_LAT-1:0] rcv_last_pipe;
  reg  [   MPAR-1:0] rcv_skip_pipe  [0:RD_LAT-1];
  wire               rcv_hit;

  assign rcv_hit = (rcv_ptr_reg != ring_wr_ptr_reg) && ((now_reg - ring_time[rcv_ptr_reg]) == RCV_HIT);

  always @(posedge clk) begin
    if (!rst_n) begin
      rcv_ptr_reg    <= {RING_W{1'b0}};
      rcv_active_reg <= 1'b0;
      rcv_word_reg   <= {TILE_W{1'b0}};
      rcv_valid_pipe <= {RD_LAT{1'b0}};
    end else begin
      rcv_valid_pipe <= {rcv_valid_pipe[RD_LAT-2:0], rcv_active_reg};
      if (rcv_hit) begin
        rcv_ptr_reg    <= rcv_ptr_reg + 1'b1;
        rcv_active_reg <= 1'b1;
        rcv_word_reg   <= {TILE_W{1'b0}};
      end else if (rcv_active_reg) begin
        rcv_active_reg <= (rcv_word_reg != LAST_TILE);
        rcv_word_reg   <= rcv_word_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rcv_hit) begin
      rcv_skip_reg  <= ring_skip[rcv_ptr_reg];
      rcv_code_reg  <= ring_code[rcv_ptr_reg];
      rcv_short_reg <= ring_short[rcv_ptr_reg];
      rcv_alpha_reg <= ring_alpha[rcv_ptr_reg];
      rcv_beta_reg  <= ring_beta[rcv_ptr_reg];
    end
  end

  always @(posedge clk) begin : receive_shift
    integer stage;
    rcv_first_pipe   <= {rcv_first_pipe[RD_LAT-2:0], rcv_word_reg == {TILE_W{1'b0}}};
    rcv_last_pipe    <= {rcv_last_pipe[RD_LAT-2:0], rcv_word_reg == LAST_TILE};
    rcv_skip_pipe[0] <= rcv_skip_reg;
    for (stage = 1; stage < RD_LAT; stage = stage + 1) begin
      rcv_skip_pipe[stage] <= rcv_skip_pipe[stage-1];
    end
  end

  wire                   rcv_in_valid;
  wire                   rcv_in_first;
  wire                   rcv_in_last;
  wire [       MPAR-1:0] rcv_in_skip;
  reg  [       MPAR-1:0] lane_rcv_valid_reg;
  reg                    lane_rcv_first_reg;
  reg                    lane_rcv_last_reg;
  reg  [  RP_WORD_W-1:0] lane_rcv_rp_reg;
  reg  [BAND_INFO_W-1:0] lane_rcv_info_reg  [0:MPAR-1];

  assign rcv_in_valid = rcv_valid_pipe[RD_LAT-1];
  assign rcv_in_first = rcv_first_pipe[RD_LAT-1];
  assign rcv_in_last  = rcv_last_pipe[RD_LAT-1];
  assign rcv_in_skip  = rcv_skip_pipe[RD_LAT-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_rcv_valid_reg <= {MPAR{1'b0}};
    end else begin
      lane_rcv_valid_reg <= rcv_in_valid ? ~rcv_in_skip : {MPAR{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rcv_in_valid) begin
      lane_rcv_first_reg <= rcv_in_first;
      lane_rcv_last_reg  <= rcv_in_last;
      lane_rcv_rp_reg    <= rcv_fifo_data;
    end
  end

  always @(posedge clk) begin : receive_info
    integer i;
    if (rcv_in_valid && rcv_in_first) begin
      for (i = 0; i < MPAR; i = i + 1) begin
        lane_rcv_info_reg[i]                        <= {BAND_INFO_W{1'b0}};
        lane_rcv_info_reg[i][BI_S1_LSB+:GF_W]       <= word_s1[i*GF_W+:GF_W];
        lane_rcv_info_reg[i][BI_S3_LSB+:GF_W]       <= word_s3[i*GF_W+:GF_W];
        lane_rcv_info_reg[i][BI_S5_LSB+:GF_W]       <= word_s5[i*GF_W+:GF_W];
        lane_rcv_info_reg[i][BI_PAR_BIT]            <= word_parity[i];
        lane_rcv_info_reg[i][BI_CODE_LSB+:CODE_W]   <= rcv_code_reg;
        lane_rcv_info_reg[i][BI_SHORT_LSB+:SHORT_W] <= rcv_short_reg;
        lane_rcv_info_reg[i][BI_ALPHA_LSB+:ALPHA_W] <= rcv_alpha_reg;
        lane_rcv_info_reg[i][BI_BETA_LSB+:BETA_W]   <= rcv_beta_reg;
      end
    end
  end

  // Emit stage
  reg  [RING_W-1:0] emit_ptr_reg;
  reg  [TILE_W-1:0] emit_word_reg;
  reg  [  MPAR-1:0] emit_skip_reg;
  reg  [RD_LAT-1:0] emit_valid_pipe;
  reg  [  MPAR-1:0] emit_skip_pipe  [0:RD_LAT-1];
  wire              emit_hit;

  assign emit_hit = (emit_ptr_reg != ring_wr_ptr_reg) && ((now_reg - ring_time[emit_ptr_reg]) == EMIT_HIT);

  always @(posedge clk) begin
    if (!rst_n) begin
      emit_ptr_reg    <= {RING_W{1'b0}};
      emit_active_reg <= 1'b0;
      emit_word_reg   <= {TILE_W{1'b0}};
      emit_valid_pipe <= {RD_LAT{1'b0}};
    end else begin
      emit_valid_pipe <= {emit_valid_pipe[RD_LAT-2:0], emit_active_reg};
      if (emit_hit) begin
        emit_ptr_reg    <= emit_ptr_reg + 1'b1;
        emit_active_reg <= 1'b1;
        emit_word_reg   <= {TILE_W{1'b0}};
      end else if (emit_active_reg) begin
        emit_active_reg <= (emit_word_reg != LAST_TILE);
        emit_word_reg   <= emit_word_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (emit_hit) begin
      emit_skip_reg <= ring_skip[emit_ptr_reg];
    end
  end

  always @(posedge clk) begin : emit_skip_shift
    integer stage;
    emit_skip_pipe[0] <= emit_skip_reg;
    for (stage = 1; stage < RD_LAT; stage = stage + 1) begin
      emit_skip_pipe[stage] <= emit_skip_pipe[stage-1];
    end
  end

  // Emit inputs, then the same word's R, y and old D held for write-back
  localparam integer HOLD_W = SAMPLES * (R_W + 2);

  wire                     emit_in_valid;
  wire [       HOLD_W-1:0] hold_word;
  reg  [         MPAR-1:0] lane_emit_valid_reg;
  reg  [    RP_WORD_W-1:0] lane_emit_rp_reg;
  reg  [      SAMPLES-1:0] lane_emit_dold_reg;
  reg  [       HOLD_W-1:0] emit_hold_reg;
  reg  [LANE_EMIT_LAT-1:0] hold_valid_pipe;
  reg  [       HOLD_W-1:0] hold_pipe           [0:LANE_EMIT_LAT-1];

  assign emit_in_valid = emit_valid_pipe[RD_LAT-1];

  generate
    for (k = 0; k < SAMPLES; k = k + 1) begin : g_hold
      wire [SAMPLE_W-1:0] entry;
      assign entry = band_fifo_data[k*SAMPLE_W+:SAMPLE_W];
      assign hold_word[k*(R_W+2)+:R_W+2] = {
        entry[SMP_D_BIT], entry[SMP_V_LSB+RP_W-1], entry[SMP_R_LSB+:R_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_emit_valid_reg <= {MPAR{1'b0}};
      hold_valid_pipe     <= {LANE_EMIT_LAT{1'b0}};
    end else begin
      lane_emit_valid_reg <= emit_in_valid ? ~emit_skip_pipe[RD_LAT-1] : {MPAR{1'b0}};
      hold_valid_pipe     <= {hold_valid_pipe[LANE_EMIT_LAT-2:0], emit_in_valid};
    end
  end

  always @(posedge clk) begin : emit_capture
    integer i;
    if (emit_in_valid) begin
      for (i = 0; i < SAMPLES; i = i + 1) begin
        lane_emit_rp_reg[i*RP_W+:RP_W] <= band_fifo_data[i*SAMPLE_W+SMP_V_LSB+:RP_W];
        lane_emit_dold_reg[i]          <= band_fifo_data[i*SAMPLE_W+SMP_D_BIT];
      end
      emit_hold_reg <= hold_word;
    end
  end

  always @(posedge clk) begin : hold_shift
    integer stage;
    if (hold_valid_pipe[0]) begin
      hold_pipe[0] <= emit_hold_reg;
    end
    for (stage = 1; stage < LANE_EMIT_LAT; stage = stage + 1) begin
      if (hold_valid_pipe[stage]) begin
        hold_pipe[stage] <= hold_pipe[stage-1];
      end
    end
  end

  // Lanes. Write-back runs on the fixed schedule, so the lanes' output
  // strobes are only checked by the bound checker, and W is for lane tests.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       MPAR-1:0] lane_out_valid;
  wire [       MPAR-1:0] lane_out_first;
  wire [       MPAR-1:0] lane_out_last;
  wire [SAMPLES*W_W-1:0] lane_out_w;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SAMPLES*V_W-1:0] lane_out_v;
  wire [    SAMPLES-1:0] lane_out_d;
  wire [       MPAR-1:0] lane_out_codeword;
  wire [       MPAR-1:0] lane_out_changed;

  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_lane
      ekt_lane #(
          .MPAR     (MPAR),
          .LLR_WIDTH(LLR_WIDTH)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .test_en     (test_en),
          .rcv_valid   (lane_rcv_valid_reg[lane]),
          .rcv_first   (lane_rcv_first_reg & lane_rcv_valid_reg[lane]),
          .rcv_last    (lane_rcv_last_reg & lane_rcv_valid_reg[lane]),
          .rcv_rp      (lane_rcv_rp_reg[lane*MPAR*RP_W+:MPAR*RP_W]),
          .rcv_info    (lane_rcv_info_reg[lane]),
          .emit_valid  (lane_emit_valid_reg[lane]),
          .emit_rp     (lane_emit_rp_reg[lane*MPAR*RP_W+:MPAR*RP_W]),
          .emit_dold   (lane_emit_dold_reg[lane*MPAR+:MPAR]),
          .out_valid   (lane_out_valid[lane]),
          .out_first   (lane_out_first[lane]),
          .out_last    (lane_out_last[lane]),
          .out_v       (lane_out_v[lane*MPAR*V_W+:MPAR*V_W]),
          .out_d       (lane_out_d[lane*MPAR+:MPAR]),
          .out_w       (lane_out_w[lane*MPAR*W_W+:MPAR*W_W]),
          .out_codeword(lane_out_codeword[lane]),
          .out_changed (lane_out_changed[lane]),
          .gate_rcv_en (lane_gate_en[3*lane]),
          .gate_proc_en(lane_gate_en[3*lane+1]),
          .gate_emit_en(lane_gate_en[3*lane+2])
      );
    end
  endgenerate

  // Write-back stage
  reg  [    RING_W-1:0] merge_ptr_reg;
  reg                   merge_active_reg;
  reg  [    TILE_W-1:0] merge_word_reg;
  reg                   merge_ctx_reg;
  reg  [SLOT_IDX_W-1:0] merge_slot_reg;
  reg  [    HALF_W-1:0] merge_half_reg;
  reg                   merge_row_reg;
  reg  [    TILE_W-1:0] merge_index_reg;
  reg                   merge_last_reg;
  reg  [   SHORT_W-1:0] merge_short_reg;
  reg  [   LIMIT_W-1:0] merge_limit_reg;
  reg                   merge_et_reg;
  reg  [      MPAR-1:0] merge_skip_reg;
  reg  [      MPAR-1:0] merge_whole_reg;
  reg  [       V_W-1:0] merge_mag_reg;
  wire                  merge_hit;
  wire [      MPAR-1:0] hit_whole;

  assign merge_hit = (merge_ptr_reg != ring_wr_ptr_reg) && ((now_reg - ring_time[merge_ptr_reg]) == MERGE_HIT);

  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_whole
      localparam integer LANE = lane;
      wire [LINE_W-1:0] line;
      assign line = {ring_index[merge_ptr_reg], LANE[LINE_W-TILE_W-1:0]};
      assign hit_whole[lane] = ({1'b0, line} < {2'b00, ring_whole[merge_ptr_reg]});
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      merge_ptr_reg    <= {RING_W{1'b0}};
      merge_active_reg <= 1'b0;
      merge_word_reg   <= {TILE_W{1'b0}};
    end else begin
      if (merge_hit) begin
        merge_ptr_reg    <= merge_ptr_reg + 1'b1;
        merge_active_reg <= 1'b1;
        merge_word_reg   <= {TILE_W{1'b0}};
      end else if (merge_active_reg) begin
        merge_active_reg <= (merge_word_reg != LAST_TILE);
        merge_word_reg   <= merge_word_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (merge_hit) begin
      merge_ctx_reg   <= ring_ctx[merge_ptr_reg];
      merge_slot_reg  <= ring_slot[merge_ptr_reg];
      merge_half_reg  <= ring_half[merge_ptr_reg];
      merge_row_reg   <= ring_row[merge_ptr_reg];
      merge_index_reg <= ring_index[merge_ptr_reg];
      merge_last_reg  <= ring_last[merge_ptr_reg];
      merge_short_reg <= ring_short[merge_ptr_reg];
      merge_limit_reg <= ring_limit[merge_ptr_reg];
      merge_et_reg    <= ring_et[merge_ptr_reg];
      merge_skip_reg  <= ring_skip[merge_ptr_reg];
      merge_whole_reg <= hit_whole;
      merge_mag_reg   <= ring_mag[merge_ptr_reg];
    end
  end

  // Skip path
  wire [     HOLD_W-1:0] merge_hold;
  wire [    SAMPLES-1:0] merge_y;
  wire [    SAMPLES-1:0] merge_dold;
  wire [       MPAR-1:0] merge_short_mask;
  wire [SAMPLES*V_W-1:0] skip_v;
  wire [    SAMPLES-1:0] skip_d;
  wire [       MPAR-1:0] skip_changed;
  wire                   merge_first;
  wire                   merge_final;

  assign merge_hold  = hold_pipe[LANE_EMIT_LAT-1];
  assign merge_first = merge_active_reg && (merge_word_reg == {TILE_W{1'b0}});
  assign merge_final = merge_active_reg && (merge_word_reg == LAST_TILE);

  generate
    for (k = 0; k < SAMPLES; k = k + 1) begin : g_merge_bits
      assign merge_y[k]    = merge_hold[k*(R_W+2)+R_W];
      assign merge_dold[k] = merge_hold[k*(R_W+2)+R_W+1];
    end
    for (k = 0; k < MPAR; k = k + 1) begin : g_merge_short
      localparam integer SAMPLE = k;
      wire [LINE_W-1:0] position;
      assign position = {merge_word_reg, SAMPLE[LINE_W-TILE_W-1:0]};
      assign merge_short_mask[k] = ({1'b0, position} < {2'b00, merge_short_reg});
    end
  endgenerate

  ekt_skip_path #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_skip_path (
      .clk         (clk),
      .rst_n       (rst_n),
      .word_valid  (merge_active_reg),
      .word_first  (merge_first),
      .skip_mask   (merge_skip_reg),
      .whole_mask  (merge_whole_reg),
      .short_mask  (merge_short_mask),
      .skip_mag    (merge_mag_reg),
      .word_y      (merge_y),
      .word_dold   (merge_dold),
      .skip_v      (skip_v),
      .skip_d      (skip_d),
      .skip_changed(skip_changed)
  );

  // Merge, transpose back and write
  wire [WORD_W-1:0] merge_word;
  wire [WORD_W-1:0] merge_word_column;

  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_merge_lane
      for (k = 0; k < MPAR; k = k + 1) begin : g_merge_sample
        localparam integer S = lane * MPAR + k;
        localparam integer ROW_TILE = lane * MPAR + k;
        localparam integer COL_TILE = k * MPAR + lane;
        wire [     V_W-1:0] v_value;
        wire                d_value;
        wire [SAMPLE_W-1:0] sample;

        assign v_value = merge_skip_reg[lane] ? skip_v[S*V_W+:V_W] : lane_out_v[S*V_W+:V_W];
        assign d_value = merge_skip_reg[lane] ? skip_d[S] : lane_out_d[S];
        assign sample = {d_value, v_value, merge_hold[S*(R_W+2)+:R_W]};
        assign merge_word[ROW_TILE*SAMPLE_W+:SAMPLE_W] = merge_row_reg ? sample
            : merge_word_column[ROW_TILE*SAMPLE_W+:SAMPLE_W];
        assign merge_word_column[COL_TILE*SAMPLE_W+:SAMPLE_W] = sample;
      end
    end
  endgenerate

  reg                  write_valid_reg;
  reg [SLOT_IDX_W-1:0] write_slot_reg;
  reg [    ADDR_W-1:0] write_addr_reg;
  reg [    WORD_W-1:0] write_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
      flag_valid_reg  <= 1'b0;
    end else begin
      write_valid_reg <= merge_active_reg;
      flag_valid_reg  <= merge_final;
    end
  end

  always @(posedge clk) begin
    if (merge_active_reg) begin
      write_slot_reg <= merge_slot_reg;
      write_addr_reg <= merge_row_reg ? {merge_index_reg, merge_word_reg} : {merge_word_reg, merge_index_reg};
      write_data_reg <= merge_word;
    end
  end

  always @(posedge clk) begin
    if (merge_final) begin
      flag_ctx_reg      <= merge_ctx_reg;
      flag_half_reg     <= merge_half_reg;
      flag_last_reg     <= merge_last_reg;
      flag_limit_reg    <= merge_limit_reg;
      flag_et_reg       <= merge_et_reg;
      flag_skip_reg     <= merge_skip_reg;
      flag_codeword_reg <= lane_out_codeword;
      flag_changed_reg  <= (merge_skip_reg & skip_changed) | (~merge_skip_reg & lane_out_changed);
    end
  end

  assign eng_wr_en   = write_valid_reg;
  assign eng_wr_slot = write_slot_reg;
  assign eng_wr_addr = write_addr_reg;
  assign eng_wr_data = write_data_reg;

endmodule
