// Receive input of the lanes of one engine
`include "ekt_defs.vh"

// RCV_HIT cycles after a band's start we replay its span + 1 R' words from
// the receive delay, now that the band's lane steering is known. Used lane j
// takes word src[j] of the band with that word's syndromes and the band's
// component, shortening, coefficient A, ADAPT bit and beta. Every word goes
// out with its valid mask, all ones except in a Z band, where read z holds
// one sample at slot z mod m. A is read by the band's context here, so it
// must be final by the hit. A band other than a Z band is replayed RCV_LATE
// cycles later, and its band information is taken from the ring before its
// replay, because the word checks' syndromes move on to the next band first.
module ekt_receive_feed (
    clk,
    rst_n,
    now,
    ring_wr_ptr,
    rcv_ptr,
    entry_time,
    entry_span,
    entry_z,
    entry_used,
    entry_src,
    entry_comp,
    entry_short,
    entry_coef,
    entry_adapt,
    entry_beta,
    push,
    push_rp,
    word_s1,
    word_s3,
    word_s5,
    word_parity,
    lane_rcv_valid,
    lane_rcv_first,
    lane_rcv_last,
    lane_rcv_mask,
    lane_rcv_rp,
    lane_rcv_info
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;
  parameter integer RING_W = 3;
  parameter integer TIME_W = 7;
  parameter integer RCV_HIT = 1;
  parameter integer DEPTH = 64;

  `include "ekt_params.vh"

  localparam integer GF_W = `EKT_GF_W;
  localparam integer COMP_W = `EKT_COMP_W;
  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer COEF_W = `EKT_COEF_W;
  localparam integer RD_LAT = `EKT_RAM_RD_LAT;
  localparam integer RP_WORD_W = MPAR * MPAR * RP_W;
  localparam integer LANE_W = $clog2(MPAR);
  localparam integer LANE_RP_W = MPAR * RP_W;
  localparam integer STEER_W = 1 + MPAR + MPAR * LANE_W;

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] now;
  input wire [RING_W-1:0] ring_wr_ptr;
  output wire [RING_W-1:0] rcv_ptr;
  input wire [TIME_W-1:0] entry_time;
  input wire [READ_W-1:0] entry_span;
  input wire entry_z;
  input wire [MPAR-1:0] entry_used;
  input wire [MPAR*LANE_W-1:0] entry_src;
  input wire [COMP_W-1:0] entry_comp;
  input wire [SHORT_W-1:0] entry_short;
  input wire [COEF_W-1:0] entry_coef;
  input wire entry_adapt;
  input wire [BETA_W-1:0] entry_beta;
  input wire push;
  input wire [RP_WORD_W-1:0] push_rp;
  input wire [MPAR*GF_W-1:0] word_s1;
  input wire [MPAR*GF_W-1:0] word_s3;
  input wire [MPAR*GF_W-1:0] word_s5;
  input wire [MPAR-1:0] word_parity;
  output wire [MPAR-1:0] lane_rcv_valid;
  output wire lane_rcv_first;
  output wire lane_rcv_last;
  output wire [MPAR-1:0] lane_rcv_mask;
  output wire [RP_WORD_W-1:0] lane_rcv_rp;
  output wire [MPAR*BAND_INFO_W-1:0] lane_rcv_info;

  // Band walk
  localparam [TIME_W-1:0] LATE_TIME = RCV_LATE[TIME_W-1:0];
  localparam integer EARLY_VALUE = RCV_HIT + RD_LAT + 2;
  localparam [TIME_W-1:0] EARLY_TIME = EARLY_VALUE[TIME_W-1:0];

  wire                   entry_late;
  wire [     TIME_W-1:0] hit_time;
  wire                   rcv_hit;
  wire                   rcv_active;
  wire                   in_valid;
  wire                   in_first;
  wire                   in_last;
  wire [    STEER_W-1:0] in_steer;
  wire                   in_z;
  wire [       MPAR-1:0] in_used;
  wire [MPAR*LANE_W-1:0] in_src;
  // Only the delayed strobes reach the lanes, so the undelayed ones are unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     READ_W-1:0] rcv_word;
  wire                   rcv_first;
  wire                   rcv_last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign entry_late = (RCV_LATE > 0) && !entry_z;
  assign hit_time   = entry_late ? entry_time + LATE_TIME : entry_time;

  ekt_stage_follower #(
      .RING_W   (RING_W),
      .TIME_W   (TIME_W),
      .READ_W   (READ_W),
      .HIT      (RCV_HIT),
      .PIPE     (RD_LAT),
      .PAYLOAD_W(STEER_W)
  ) u_follower (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .ring_wr_ptr  (ring_wr_ptr),
      .entry_time   (hit_time),
      .entry_span   (entry_span),
      .entry_payload({entry_z, entry_used, entry_src}),
      .hit          (rcv_hit),
      .ptr          (rcv_ptr),
      .active       (rcv_active),
      .word         (rcv_word),
      .first        (rcv_first),
      .last         (rcv_last),
      .pipe_valid   (in_valid),
      .pipe_first   (in_first),
      .pipe_last    (in_last),
      .pipe_payload (in_steer)
  );

  assign {in_z, in_used, in_src} = in_steer;

  // Receive delay
  wire [RP_WORD_W-1:0] delay_rp;

  ekt_band_delay #(
      .DEPTH(DEPTH),
      .WIDTH(RP_WORD_W)
  ) u_receive_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_rp),
      .pop      (rcv_active),
      .pop_data (delay_rp)
  );

  // Band fields
  reg [ COMP_W-1:0] comp_reg;
  reg [SHORT_W-1:0] short_reg;
  reg [ COEF_W-1:0] coef_reg;
  reg               adapt_reg;
  reg [ BETA_W-1:0] beta_reg;

  always @(posedge clk) begin
    if (rcv_hit) begin
      comp_reg  <= entry_comp;
      short_reg <= entry_short;
      coef_reg  <= entry_coef;
      adapt_reg <= entry_adapt;
      beta_reg  <= entry_beta;
    end
  end

  // Lane inputs, each through an MPAR-to-1 word mux
  reg [       MPAR-1:0] valid_reg;
  reg                   first_reg;
  reg                   last_reg;
  reg [       MPAR-1:0] mask_reg;
  reg [  RP_WORD_W-1:0] rp_reg;
  reg [BAND_INFO_W-1:0] info_reg  [0:MPAR-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {MPAR{1'b0}};
    end else begin
      valid_reg <= in_valid ? in_used : {MPAR{1'b0}};
    end
  end

  // Slot of a Z band's sample, counted over the band's reads
  reg  [LANE_W-1:0] slot_reg;
  wire [LANE_W-1:0] in_slot;

  assign in_slot = in_first ? {LANE_W{1'b0}} : slot_reg;

  always @(posedge clk) begin
    if (in_valid) begin
      slot_reg <= in_slot + 1'b1;
    end
  end

  always @(posedge clk) begin : word_mux
    integer i;
    if (in_valid) begin
      first_reg <= in_first;
      last_reg  <= in_last;
      mask_reg  <= in_z ? ({{(MPAR - 1) {1'b0}}, 1'b1} << in_slot) : {MPAR{1'b1}};
      for (i = 0; i < MPAR; i = i + 1) begin
        rp_reg[i*LANE_RP_W+:LANE_RP_W] <= delay_rp[in_src[i*LANE_W+:LANE_W]*LANE_RP_W+:LANE_RP_W];
      end
    end
  end

  // Band information. A late band takes it from its ring entry one cycle
  // after an on-time band would, while the follower still points at the
  // entry, and keeps it through its replay.
  wire                   early_take;
  wire                   info_take;
  wire [MPAR*LANE_W-1:0] info_src;
  wire [     COMP_W-1:0] info_comp;
  wire [    SHORT_W-1:0] info_short;
  wire [     COEF_W-1:0] info_coef;
  wire                   info_adapt;
  wire [     BETA_W-1:0] info_beta;

  assign early_take = entry_late && (rcv_ptr != ring_wr_ptr) && ((now - entry_time) == EARLY_TIME);
  assign info_take  = early_take || (in_valid && in_first && ((RCV_LATE == 0) || in_z));
  assign info_src   = early_take ? entry_src : in_src;
  assign info_comp  = early_take ? entry_comp : comp_reg;
  assign info_short = early_take ? entry_short : short_reg;
  assign info_coef  = early_take ? entry_coef : coef_reg;
  assign info_adapt = early_take ? entry_adapt : adapt_reg;
  assign info_beta  = early_take ? entry_beta : beta_reg;

  always @(posedge clk) begin : band_info
    integer i;
    reg [LANE_W-1:0] word;
    if (info_take) begin
      for (i = 0; i < MPAR; i = i + 1) begin
        word = info_src[i*LANE_W+:LANE_W];
        info_reg[i]                        <= {BAND_INFO_W{1'b0}};
        info_reg[i][BI_S1_LSB+:GF_W]       <= word_s1[word*GF_W+:GF_W];
        info_reg[i][BI_S3_LSB+:GF_W]       <= word_s3[word*GF_W+:GF_W];
        info_reg[i][BI_S5_LSB+:GF_W]       <= word_s5[word*GF_W+:GF_W];
        info_reg[i][BI_PAR_BIT]            <= word_parity[word];
        info_reg[i][BI_COMP_LSB+:COMP_W]   <= info_comp;
        info_reg[i][BI_SHORT_LSB+:SHORT_W] <= info_short;
        info_reg[i][BI_COEF_LSB+:COEF_W]   <= info_coef;
        info_reg[i][BI_ADAPT_BIT]          <= info_adapt;
        info_reg[i][BI_BETA_LSB+:BETA_W]   <= info_beta;
      end
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_info
      assign lane_rcv_info[lane*BAND_INFO_W+:BAND_INFO_W] = info_reg[lane];
    end
  endgenerate

  assign lane_rcv_valid = valid_reg;
  assign lane_rcv_first = first_reg;
  assign lane_rcv_last  = last_reg;
  assign lane_rcv_mask  = mask_reg;
  assign lane_rcv_rp    = rp_reg;

endmodule
