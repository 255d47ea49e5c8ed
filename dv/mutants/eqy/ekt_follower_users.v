// The three users of the stage follower side by side, for an eqy proof
`include "ekt_defs.vh"

module ekt_follower_users (
    clk,
    rst_n,
    rcv_now,
    rcv_ring_wr_ptr,
    rcv_ptr,
    rcv_entry_time,
    rcv_entry_span,
    rcv_entry_z,
    rcv_entry_used,
    rcv_entry_src,
    rcv_entry_comp,
    rcv_entry_short,
    rcv_entry_coef,
    rcv_entry_adapt,
    rcv_entry_beta,
    rcv_push,
    rcv_push_rp,
    rcv_word_s1,
    rcv_word_s3,
    rcv_word_s5,
    rcv_word_parity,
    lane_rcv_valid,
    lane_rcv_first,
    lane_rcv_last,
    lane_rcv_mask,
    lane_rcv_rp,
    lane_rcv_info,
    emit_now,
    emit_ring_wr_ptr,
    emit_ptr,
    emit_entry_time,
    emit_entry_span,
    emit_entry_z,
    emit_entry_tile_row,
    emit_entry_short,
    emit_entry_used,
    emit_entry_src,
    emit_push,
    emit_push_data,
    lane_emit_valid,
    lane_emit_mask,
    lane_emit_rp,
    lane_emit_dold,
    emit_merge_hold,
    merge_now,
    merge_ring_wr_ptr,
    merge_ptr,
    merge_entry_time,
    merge_entry_ctx,
    merge_entry_seq,
    merge_entry_slot,
    merge_entry_half,
    merge_entry_pass,
    merge_entry_cube,
    merge_entry_index,
    merge_entry_last,
    merge_entry_span,
    merge_entry_short,
    merge_entry_whole,
    merge_entry_limit,
    merge_entry_et,
    merge_entry_skip,
    merge_entry_used,
    merge_entry_dst,
    merge_entry_mag,
    merge_hold,
    lane_out_v,
    lane_out_d,
    lane_out_codeword,
    lane_out_changed,
    merge_active,
    merge_first,
    merge_final,
    merge_ctx,
    merge_seq,
    merge_skip,
    merge_used,
    eng_wr_en,
    eng_wr_slot,
    eng_wr_addr,
    eng_wr_data,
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

  parameter integer MPAR = 2;
  parameter integer LLR_WIDTH = 4;
  parameter integer RING_W = 2;
  parameter integer TIME_W = 4;
  parameter integer DEPTH = 4;

  `include "ekt_params.vh"

  localparam integer GF_W = `EKT_GF_W;
  localparam integer COMP_W = `EKT_COMP_W;
  localparam integer PASS_W = `EKT_PASS_W;
  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer SLOT_IDX_W = `EKT_SLOT_IDX_W;
  localparam integer HALF_W = `EKT_HALF_W;
  localparam integer LIMIT_W = `EKT_LIMIT_W;
  localparam integer SAMPLES = MPAR * MPAR;
  localparam integer RP_WORD_W = SAMPLES * RP_W;
  localparam integer HOLD_W = SAMPLES * (SAMPLE_W + 1);
  localparam integer LANE_W = $clog2(MPAR);

  input wire clk;
  input wire rst_n;

  // Receive feed
  input wire [TIME_W-1:0] rcv_now;
  input wire [RING_W-1:0] rcv_ring_wr_ptr;
  output wire [RING_W-1:0] rcv_ptr;
  input wire [TIME_W-1:0] rcv_entry_time;
  input wire [TILE_W-1:0] rcv_entry_span;
  input wire rcv_entry_z;
  input wire [MPAR-1:0] rcv_entry_used;
  input wire [MPAR*LANE_W-1:0] rcv_entry_src;
  input wire [COMP_W-1:0] rcv_entry_comp;
  input wire [SHORT_W-1:0] rcv_entry_short;
  input wire [`EKT_COEF_W-1:0] rcv_entry_coef;
  input wire rcv_entry_adapt;
  input wire [BETA_W-1:0] rcv_entry_beta;
  input wire rcv_push;
  input wire [RP_WORD_W-1:0] rcv_push_rp;
  input wire [MPAR*GF_W-1:0] rcv_word_s1;
  input wire [MPAR*GF_W-1:0] rcv_word_s3;
  input wire [MPAR*GF_W-1:0] rcv_word_s5;
  input wire [MPAR-1:0] rcv_word_parity;
  output wire [MPAR-1:0] lane_rcv_valid;
  output wire lane_rcv_first;
  output wire lane_rcv_last;
  output wire [MPAR-1:0] lane_rcv_mask;
  output wire [RP_WORD_W-1:0] lane_rcv_rp;
  output wire [MPAR*BAND_INFO_W-1:0] lane_rcv_info;

  // Emit feed
  input wire [TIME_W-1:0] emit_now;
  input wire [RING_W-1:0] emit_ring_wr_ptr;
  output wire [RING_W-1:0] emit_ptr;
  input wire [TIME_W-1:0] emit_entry_time;
  input wire [TILE_W-1:0] emit_entry_span;
  input wire emit_entry_z;
  input wire [LANE_W-1:0] emit_entry_tile_row;
  input wire [SHORT_W-1:0] emit_entry_short;
  input wire [MPAR-1:0] emit_entry_used;
  input wire [MPAR*LANE_W-1:0] emit_entry_src;
  input wire emit_push;
  input wire [WORD_W-1:0] emit_push_data;
  output wire [MPAR-1:0] lane_emit_valid;
  output wire [MPAR-1:0] lane_emit_mask;
  output wire [RP_WORD_W-1:0] lane_emit_rp;
  output wire [SAMPLES-1:0] lane_emit_dold;
  output wire [HOLD_W-1:0] emit_merge_hold;

  // Write-back
  input wire [TIME_W-1:0] merge_now;
  input wire [RING_W-1:0] merge_ring_wr_ptr;
  output wire [RING_W-1:0] merge_ptr;
  input wire [TIME_W-1:0] merge_entry_time;
  input wire merge_entry_ctx;
  input wire [`EKT_SEQ_W-1:0] merge_entry_seq;
  input wire [SLOT_IDX_W-1:0] merge_entry_slot;
  input wire [HALF_W-1:0] merge_entry_half;
  input wire [PASS_W-1:0] merge_entry_pass;
  input wire merge_entry_cube;
  input wire [BAND_W-1:0] merge_entry_index;
  input wire merge_entry_last;
  input wire [TILE_W-1:0] merge_entry_span;
  input wire [SHORT_W-1:0] merge_entry_short;
  input wire [MPAR-1:0] merge_entry_whole;
  input wire [LIMIT_W-1:0] merge_entry_limit;
  input wire merge_entry_et;
  input wire [MPAR-1:0] merge_entry_skip;
  input wire [MPAR-1:0] merge_entry_used;
  input wire [MPAR*LANE_W-1:0] merge_entry_dst;
  input wire [V_W-1:0] merge_entry_mag;
  input wire [HOLD_W-1:0] merge_hold;
  input wire [SAMPLES*V_W-1:0] lane_out_v;
  input wire [SAMPLES-1:0] lane_out_d;
  input wire [MPAR-1:0] lane_out_codeword;
  input wire [MPAR-1:0] lane_out_changed;
  output wire merge_active;
  output wire merge_first;
  output wire merge_final;
  output wire merge_ctx;
  output wire [`EKT_SEQ_W-1:0] merge_seq;
  output wire [MPAR-1:0] merge_skip;
  output wire [MPAR-1:0] merge_used;
  output wire eng_wr_en;
  output wire [SLOT_IDX_W-1:0] eng_wr_slot;
  output wire [ADDR_W-1:0] eng_wr_addr;
  output wire [WORD_W-1:0] eng_wr_data;
  output wire flag_valid;
  output wire flag_ctx;
  output wire [HALF_W-1:0] flag_half;
  output wire flag_last;
  output wire [LIMIT_W-1:0] flag_limit;
  output wire flag_et;
  output wire [MPAR-1:0] flag_skip;
  output wire [MPAR-1:0] flag_codeword;
  output wire [MPAR-1:0] flag_changed;

  ekt_receive_feed #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH),
      .RING_W   (RING_W),
      .TIME_W   (TIME_W),
      .RCV_HIT  (3),
      .DEPTH    (DEPTH)
  ) u_receive_feed (
      .clk           (clk),
      .rst_n         (rst_n),
      .now           (rcv_now),
      .ring_wr_ptr   (rcv_ring_wr_ptr),
      .rcv_ptr       (rcv_ptr),
      .entry_time    (rcv_entry_time),
      .entry_span    (rcv_entry_span),
      .entry_z       (rcv_entry_z),
      .entry_used    (rcv_entry_used),
      .entry_src     (rcv_entry_src),
      .entry_comp    (rcv_entry_comp),
      .entry_short   (rcv_entry_short),
      .entry_coef    (rcv_entry_coef),
      .entry_adapt   (rcv_entry_adapt),
      .entry_beta    (rcv_entry_beta),
      .push          (rcv_push),
      .push_rp       (rcv_push_rp),
      .word_s1       (rcv_word_s1),
      .word_s3       (rcv_word_s3),
      .word_s5       (rcv_word_s5),
      .word_parity   (rcv_word_parity),
      .lane_rcv_valid(lane_rcv_valid),
      .lane_rcv_first(lane_rcv_first),
      .lane_rcv_last (lane_rcv_last),
      .lane_rcv_mask (lane_rcv_mask),
      .lane_rcv_rp   (lane_rcv_rp),
      .lane_rcv_info (lane_rcv_info)
  );

  ekt_emit_feed #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH),
      .RING_W   (RING_W),
      .TIME_W   (TIME_W),
      .EMIT_HIT (5),
      .DEPTH    (DEPTH)
  ) u_emit_feed (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (emit_now),
      .ring_wr_ptr    (emit_ring_wr_ptr),
      .emit_ptr       (emit_ptr),
      .entry_time     (emit_entry_time),
      .entry_span     (emit_entry_span),
      .entry_z        (emit_entry_z),
      .entry_tile_row (emit_entry_tile_row),
      .entry_short    (emit_entry_short),
      .entry_used     (emit_entry_used),
      .entry_src      (emit_entry_src),
      .push           (emit_push),
      .push_data      (emit_push_data),
      .lane_emit_valid(lane_emit_valid),
      .lane_emit_mask (lane_emit_mask),
      .lane_emit_rp   (lane_emit_rp),
      .lane_emit_dold (lane_emit_dold),
      .merge_hold     (emit_merge_hold)
  );

  ekt_write_back #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH),
      .RING_W   (RING_W),
      .TIME_W   (TIME_W),
      .MERGE_HIT(7)
  ) u_write_back (
      .clk              (clk),
      .rst_n            (rst_n),
      .now              (merge_now),
      .ring_wr_ptr      (merge_ring_wr_ptr),
      .merge_ptr        (merge_ptr),
      .entry_time       (merge_entry_time),
      .entry_ctx        (merge_entry_ctx),
      .entry_seq        (merge_entry_seq),
      .entry_slot       (merge_entry_slot),
      .entry_half       (merge_entry_half),
      .entry_pass       (merge_entry_pass),
      .entry_cube       (merge_entry_cube),
      .entry_index      (merge_entry_index),
      .entry_last       (merge_entry_last),
      .entry_span       (merge_entry_span),
      .entry_short      (merge_entry_short),
      .entry_whole      (merge_entry_whole),
      .entry_limit      (merge_entry_limit),
      .entry_et         (merge_entry_et),
      .entry_skip       (merge_entry_skip),
      .entry_used       (merge_entry_used),
      .entry_dst        (merge_entry_dst),
      .entry_mag        (merge_entry_mag),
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

endmodule
