// One elementary decoder: receive, algebraic, select and emit, each stage on
// its own gated clock. A stage's gate is open only while a band occupies it,
// and the flags that drive the gates and the stage timing run on the free
// clock. The schedule is fixed, so emit meets its band's select result
// exactly LANE_EMIT_OFS cycles after the band's first receive word, for a
// band of any length up to BAND_READS words. A band of at most TILES words
// may come RCV_LATE cycles late, and its emit words stay where they were.
`include "ekt_defs.vh"

module ekt_lane (
    clk,
    rst_n,
    test_en,
    rcv_valid,
    rcv_first,
    rcv_last,
    rcv_mask,
    rcv_rp,
    rcv_info,
    emit_valid,
    emit_mask,
    emit_rp,
    emit_dold,
    out_valid,
    out_first,
    out_last,
    out_v,
    out_d,
    out_w,
    out_wsum,
    out_bcount,
    out_codeword,
    out_changed,
    gate_rcv_en,
    gate_proc_en,
    gate_emit_en
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  // Receive writes a band's bank from 1 cycle after its first word, and
  // select reads it until the last candidate, RCV_LAST_LOOKUP cycles after it.
  localparam integer RCV_FIRST_WRITE = 1;
  localparam integer RCV_LAST_LOOKUP = BAND_READS + 3 + ALG_LAT + `EKT_NPAT / PPC - 1;
  localparam integer NBANK = (RCV_LAST_LOOKUP - RCV_FIRST_WRITE + BAND_CYCLES) / BAND_CYCLES;
  localparam integer BANK_W = (NBANK > 2) ? $clog2(NBANK) : 1;

  localparam integer POS_W = `EKT_POS_W;
  localparam integer NLEAST = `EKT_NLEAST;
  localparam integer NCOMP = `EKT_NCOMP;
  localparam integer N = `EKT_N;
  localparam integer NREAD = PPC * NCOMP;

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire rcv_valid;
  input wire rcv_first;
  input wire rcv_last;
  input wire [MPAR-1:0] rcv_mask;
  input wire [MPAR*RP_W-1:0] rcv_rp;
  input wire [BAND_INFO_W-1:0] rcv_info;
  input wire emit_valid;
  input wire [MPAR-1:0] emit_mask;
  input wire [MPAR*RP_W-1:0] emit_rp;
  input wire [MPAR-1:0] emit_dold;
  output wire out_valid;
  output wire out_first;
  output wire out_last;
  output wire [MPAR*V_W-1:0] out_v;
  output wire [MPAR-1:0] out_d;
  output wire [MPAR*W_W-1:0] out_w;
  output wire [LANE_SUM_W-1:0] out_wsum;
  output wire [LANE_CNT_W-1:0] out_bcount;
  output wire out_codeword;
  output wire out_changed;
  output wire gate_rcv_en;
  output wire gate_proc_en;
  output wire gate_emit_en;

  // Clock gates are forced open during reset to let gated flops see reset edges
  wire rcv_busy;
  wire proc_busy;
  wire emit_busy;
  wire clk_rcv;
  wire clk_proc;
  wire clk_emit;

  assign gate_rcv_en  = rcv_busy | ~rst_n;
  assign gate_proc_en = proc_busy | ~rst_n;
  assign gate_emit_en = emit_busy | ~rst_n;

  ekt_clock_gate u_gate_rcv (
      .clk      (clk),
      .enable   (gate_rcv_en),
      .test_en  (test_en),
      .clk_gated(clk_rcv)
  );

  ekt_clock_gate u_gate_proc (
      .clk      (clk),
      .enable   (gate_proc_en),
      .test_en  (test_en),
      .clk_gated(clk_proc)
  );

  ekt_clock_gate u_gate_emit (
      .clk      (clk),
      .enable   (gate_emit_en),
      .test_en  (test_en),
      .clk_gated(clk_emit)
  );

  // Receive
  wire band_start;
  wire [BANK_W-1:0] band_bank;
  wire [`EKT_COMP_W-1:0] band_comp;
  wire [`EKT_SHORT_W-1:0] band_shortening;
  wire [`EKT_GF_W-1:0] band_s1;
  wire [`EKT_GF_W-1:0] band_s3;
  wire [`EKT_GF_W-1:0] band_s5;
  wire [NLEAST*POS_W-1:0] band_least_pos;
  wire [BANK_W-1:0] ctx_rd_bank;
  wire [NLEAST*POS_W-1:0] ctx_least_pos;
  wire [NLEAST*MAG_W-1:0] ctx_least_mag;
  wire ctx_parity;
  wire [`EKT_COMP_W-1:0] ctx_comp;
  wire [`EKT_SHORT_W-1:0] ctx_shortening;
  wire [`EKT_COEF_W-1:0] ctx_coef;
  wire ctx_adapt;
  wire [BETA_W-1:0] ctx_beta;
  wire [BANK_W-1:0] mag_rd_bank;
  wire [NREAD*POS_W-1:0] mag_rd_pos;
  wire [NREAD*MAG_W-1:0] mag_rd_data;
  wire [POS_W-1:0] mag_rd_last_pos;
  wire [MAG_W-1:0] mag_rd_last;

  ekt_receive #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH),
      .NBANK    (NBANK),
      .BANK_W   (BANK_W)
  ) u_receive (
      .clk            (clk),
      .rst_n          (rst_n),
      .clk_gated      (clk_rcv),
      .rcv_valid      (rcv_valid),
      .rcv_first      (rcv_first),
      .rcv_last       (rcv_last),
      .rcv_mask       (rcv_mask),
      .rcv_rp         (rcv_rp),
      .rcv_info       (rcv_info),
      .gate_en        (rcv_busy),
      .band_start     (band_start),
      .band_bank      (band_bank),
      .band_comp      (band_comp),
      .band_shortening(band_shortening),
      .band_s1        (band_s1),
      .band_s3        (band_s3),
      .band_s5        (band_s5),
      .band_least_pos (band_least_pos),
      .ctx_rd_bank    (ctx_rd_bank),
      .ctx_least_pos  (ctx_least_pos),
      .ctx_least_mag  (ctx_least_mag),
      .ctx_parity     (ctx_parity),
      .ctx_comp       (ctx_comp),
      .ctx_shortening (ctx_shortening),
      .ctx_coef       (ctx_coef),
      .ctx_adapt      (ctx_adapt),
      .ctx_beta       (ctx_beta),
      .mag_rd_bank    (mag_rd_bank),
      .mag_rd_pos     (mag_rd_pos),
      .mag_rd_data    (mag_rd_data),
      .mag_rd_last_pos(mag_rd_last_pos),
      .mag_rd_last    (mag_rd_last)
  );

  // Algebraic
  wire cand_valid;
  wire [`EKT_PAT_W-1:0] cand_pattern;
  wire [PPC-1:0] cand_ok;
  wire [PPC*2-1:0] cand_nerr;
  wire [NREAD*POS_W-1:0] cand_err;

  ekt_algebraic #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_algebraic (
      .clk         (clk_proc),
      .rst_n       (rst_n),
      .start       (band_start),
      .comp        (band_comp),
      .shortening  (band_shortening),
      .syn_s1      (band_s1),
      .syn_s3      (band_s3),
      .syn_s5      (band_s5),
      .least_pos   (band_least_pos),
      .cand_valid  (cand_valid),
      .cand_pattern(cand_pattern),
      .cand_ok     (cand_ok),
      .cand_nerr   (cand_nerr),
      .cand_err    (cand_err)
  );

  // Select
  wire [1:0] result_has;
  wire [2*N-1:0] result_mask;
  wire [2*2*N-1:0] result_pick;
  wire [2*NCOMP*MET_W-1:0] result_delta;
  wire [2*`EKT_COMP_W-1:0] result_comp;
  wire [2*`EKT_SHORT_W-1:0] result_shortening;
  wire [2*`EKT_COEF_W-1:0] result_coef;
  wire [1:0] result_adapt;
  wire [2*BETA_W-1:0] result_beta;

  ekt_select #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH),
      .BANK_W   (BANK_W)
  ) u_select (
      .clk              (clk),
      .rst_n            (rst_n),
      .clk_gated        (clk_proc),
      .band_start       (band_start),
      .band_bank        (band_bank),
      .gate_en          (proc_busy),
      .cand_valid       (cand_valid),
      .cand_pattern     (cand_pattern),
      .cand_ok          (cand_ok),
      .cand_nerr        (cand_nerr),
      .cand_err         (cand_err),
      .ctx_rd_bank      (ctx_rd_bank),
      .ctx_least_pos    (ctx_least_pos),
      .ctx_least_mag    (ctx_least_mag),
      .ctx_parity       (ctx_parity),
      .ctx_comp         (ctx_comp),
      .ctx_shortening   (ctx_shortening),
      .ctx_coef         (ctx_coef),
      .ctx_adapt        (ctx_adapt),
      .ctx_beta         (ctx_beta),
      .mag_rd_bank      (mag_rd_bank),
      .mag_rd_pos       (mag_rd_pos),
      .mag_rd_data      (mag_rd_data),
      .mag_rd_last_pos  (mag_rd_last_pos),
      .mag_rd_last      (mag_rd_last),
      .result_has       (result_has),
      .result_mask      (result_mask),
      .result_pick      (result_pick),
      .result_delta     (result_delta),
      .result_comp      (result_comp),
      .result_shortening(result_shortening),
      .result_coef      (result_coef),
      .result_adapt     (result_adapt),
      .result_beta      (result_beta)
  );

  // Emit
  ekt_emit #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_emit (
      .clk              (clk),
      .rst_n            (rst_n),
      .clk_gated        (clk_emit),
      .emit_valid       (emit_valid),
      .emit_mask        (emit_mask),
      .emit_rp          (emit_rp),
      .emit_dold        (emit_dold),
      .gate_en          (emit_busy),
      .result_has       (result_has),
      .result_mask      (result_mask),
      .result_pick      (result_pick),
      .result_delta     (result_delta),
      .result_comp      (result_comp),
      .result_shortening(result_shortening),
      .result_coef      (result_coef),
      .result_adapt     (result_adapt),
      .result_beta      (result_beta),
      .out_valid        (out_valid),
      .out_first        (out_first),
      .out_last         (out_last),
      .out_v            (out_v),
      .out_d            (out_d),
      .out_w            (out_w),
      .out_wsum         (out_wsum),
      .out_bcount       (out_bcount),
      .out_codeword     (out_codeword),
      .out_changed      (out_changed)
  );

endmodule
