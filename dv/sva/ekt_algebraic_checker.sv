// Assertions on the algebraic unit's start spacing, result timing and located errors
`include "ekt_defs.vh"

module ekt_algebraic_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5,
    parameter integer NCAND = 1
) (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire [`EKT_COMP_W-1:0] comp,
    input wire [`EKT_SHORT_W-1:0] shortening,
    input wire [`EKT_GF_W-1:0] syn_s1,
    input wire [`EKT_NLEAST*`EKT_POS_W-1:0] least_pos,
    input wire cand_valid,
    input wire [`EKT_PAT_W-1:0] cand_pattern,
    input wire [NCAND-1:0] cand_ok,
    input wire [NCAND*2-1:0] cand_nerr,
    input wire [NCAND*`EKT_NCOMP*`EKT_POS_W-1:0] cand_err
);

  `include "ekt_params.vh"

  localparam integer POS_W = `EKT_POS_W;
  localparam integer COMP_W = `EKT_COMP_W;
  localparam integer REQ_W = COMP_W + `EKT_SHORT_W;
  localparam integer NERR_W = `EKT_NCOMP * POS_W;
  localparam integer STEPS = `EKT_NPAT / NCAND;
  localparam [`EKT_PAT_W-1:0] PAT_STEP = NCAND;
  localparam [`EKT_PAT_W-1:0] LAST_PATTERN = `EKT_NPAT - NCAND;

  // Cycles since the last start, saturating
  reg [4:0] since_start_reg;
  reg       seen_start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_start_reg <= 5'd0;
      seen_start_reg  <= 1'b0;
    end else if (start) begin
      since_start_reg <= 5'd1;
      seen_start_reg  <= 1'b1;
    end else if (since_start_reg != 5'd31) begin
      since_start_reg <= since_start_reg + 5'd1;
    end
  end

  wire start_too_soon = start && seen_start_reg && (since_start_reg < STEPS);

  // Start and request fields delayed to the first result
  reg [ALG_LAT:1] start_pipe_reg;
  reg [REQ_W-1:0] request_pipe_reg[1:ALG_LAT];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_pipe_reg <= {ALG_LAT{1'b0}};
    end else begin
      start_pipe_reg <= {start_pipe_reg[ALG_LAT-1:1], start};
    end
  end

  always @(posedge clk) begin
    request_pipe_reg[1] <= {comp, shortening};
    for (stage = 2; stage <= ALG_LAT; stage = stage + 1) begin
      request_pipe_reg[stage] <= request_pipe_reg[stage-1];
    end
  end

  // Request of the pattern group on the outputs
  reg [      COMP_W-1:0] group_comp_reg;
  reg [`EKT_SHORT_W-1:0] group_short_reg;

  always @(posedge clk) begin
    if (start_pipe_reg[ALG_LAT]) begin
      {group_comp_reg, group_short_reg} <= request_pipe_reg[ALG_LAT];
    end
  end

  wire [COMP_W-1:0] result_comp = start_pipe_reg[ALG_LAT] ? request_pipe_reg[ALG_LAT][`EKT_SHORT_W+:COMP_W] : group_comp_reg;
  wire [`EKT_SHORT_W-1:0] result_short = start_pipe_reg[ALG_LAT] ? request_pipe_reg[ALG_LAT][0+:`EKT_SHORT_W] : group_short_reg;
  wire [1:0] code_t = (result_comp == `EKT_COMP_T3) ? 2'd3 : (result_comp == `EKT_COMP_T2) ? 2'd2 : 2'd1;
  wire [POS_W-1:0] parity_pos = (result_comp == `EKT_COMP_X) ? 7'd31 : (result_comp == `EKT_COMP_Z) ? 7'd15 : 7'd127;

  // Located errors in range and distinct, for each pattern of the cycle
  logic [NCAND-1:0] entry_bad;

  always_comb begin
    for (int c = 0; c < NCAND; c++) begin
      logic [1:0] nerr;
      logic [POS_W-1:0] err0;
      logic [POS_W-1:0] err1;
      logic [POS_W-1:0] err2;
      logic err0_bad;
      logic err1_bad;
      logic err2_bad;
      nerr = cand_nerr[2*c+:2];
      err0 = cand_err[c*NERR_W+:POS_W];
      err1 = cand_err[c*NERR_W+POS_W+:POS_W];
      err2 = cand_err[c*NERR_W+2*POS_W+:POS_W];
      err0_bad = (nerr >= 2'd1) && ((err0 < {1'b0, result_short}) || (err0 >= parity_pos));
      err1_bad = (nerr >= 2'd2) && ((err1 < {1'b0, result_short}) || (err1 >= parity_pos) || (err1 == err0));
      err2_bad = (nerr == 2'd3) && ((err2 < {1'b0, result_short}) || (err2 >= parity_pos) || (err2 == err0) || (err2 == err1));
      entry_bad[c] = cand_ok[c] ? (nerr > code_t) || err0_bad || err1_bad || err2_bad : (nerr != 2'd0);
    end
  end

  // A line of the three-dimensional code comes with S1 of its own field and
  // positions inside the line
  wire start_small = (comp == `EKT_COMP_X) || (comp == `EKT_COMP_Z);
  wire [POS_W-1:0] start_length = (comp == `EKT_COMP_X) ? 7'd32 : 7'd16;
  wire [`EKT_GF_W-1:0] start_s1_limit = (comp == `EKT_COMP_X) ? 7'd31 : 7'd15;
  logic start_small_bad;

  always_comb begin
    start_small_bad = start_small && (syn_s1 > start_s1_limit);
    for (int i = 0; i < `EKT_NLEAST; i++) begin
      if (start_small && least_pos[i*POS_W+:POS_W] >= start_length) start_small_bad = 1'b1;
    end
  end

  a_start_small_field :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !start_small_bad)
  else $error("comp %0d: S1 %0d or a least position outside the line", comp, syn_s1);

  a_start_comp_known :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> comp <= `EKT_COMP_Z);
  wire result_bad = cand_valid && (entry_bad != '0);

  // Concurrent forms for simulation
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !start_too_soon)
  else $error("start less than %0d cycles after the previous one", STEPS);

  a_first_result_timing :
  assert property (@(posedge clk) disable iff (!rst_n) start_pipe_reg[ALG_LAT] |-> cand_valid && (cand_pattern == 4'd0))
  else $error("pattern 0 not on the outputs %0d cycles after start", ALG_LAT);

  a_no_stray_group :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid && (cand_pattern == 4'd0) |-> start_pipe_reg[ALG_LAT])
  else $error("pattern 0 without a start %0d cycles earlier", ALG_LAT);

  a_pattern_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid && (cand_pattern != LAST_PATTERN) |=> cand_valid && (cand_pattern == $past(
      cand_pattern
  ) + PAT_STEP))
  else $error("results not on consecutive cycles in pattern order");

  a_group_end :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid && (cand_pattern == LAST_PATTERN) |=> !cand_valid || (cand_pattern == 4'd0))
  else $error("result after pattern %0d without a new start", LAST_PATTERN);

  a_pair_even :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> cand_pattern % NCAND == 0);

  a_located_errors :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> !result_bad)
  else
    $error(
        "pattern %0d: bad error count or position (ok %b nerr %h err %h)",
        cand_pattern,
        cand_ok,
        cand_nerr,
        cand_err
    );

  // Single-expression forms for the formal flow
  a_start_spacing_f :
  assert property (@(posedge clk) !(rst_n && start_too_soon));

  a_located_errors_f :
  assert property (@(posedge clk) !(rst_n && result_bad));

endmodule

bind ekt_algebraic ekt_algebraic_checker #(
    .MPAR(MPAR),
    .LLR_WIDTH(LLR_WIDTH),
    .NCAND(PPC)
) u_ekt_algebraic_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .comp(comp),
    .shortening(shortening),
    .syn_s1(syn_s1),
    .least_pos(least_pos),
    .cand_valid(cand_valid),
    .cand_pattern(cand_pattern),
    .cand_ok(cand_ok),
    .cand_nerr(cand_nerr),
    .cand_err(cand_err)
);
