// Measurement probes inside ekt_top, bound from the performance testbench

interface perf_probe_if #(
    parameter integer NENG = 4,
    parameter integer MPAR = 8
) (
    input logic clk,
    input logic [NENG*3*MPAR-1:0] lane_gate_en_top,
    input logic [NENG-1:0] engine_busy_top,
    input logic [4*NENG-1:0] skip_row_inc_top,
    input logic [4*NENG-1:0] skip_col_inc_top
);
  localparam integer MAX_ENG = 4;
  localparam integer MAX_GATE_W = MAX_ENG * 3 * 8;

  // Padded to four engines of eight lanes for the counters
  logic [MAX_GATE_W-1:0] lane_gate_en;
  logic [   MAX_ENG-1:0] engine_busy;
  logic [   MAX_ENG-1:0] engine_rd_en;
  logic [ 4*MAX_ENG-1:0] skip_row_inc;
  logic [ 4*MAX_ENG-1:0] skip_col_inc;

  assign lane_gate_en = MAX_GATE_W'(lane_gate_en_top);
  assign engine_busy  = MAX_ENG'(engine_busy_top);
  assign skip_row_inc = (4 * MAX_ENG)'(skip_row_inc_top);
  assign skip_col_inc = (4 * MAX_ENG)'(skip_col_inc_top);

  // The read enables have no top-level wire, so they are taken from each engine's scope
  for (genvar e = 0; e < MAX_ENG; e++) begin : g_read
    if (e < NENG) begin : g_used
      assign engine_rd_en[e] = g_engine[e].eng_rd_en;
    end else begin : g_unused
      assign engine_rd_en[e] = 1'b0;
    end
  end
endinterface

bind ekt_top perf_probe_if #(
    .NENG(NENG),
    .MPAR(MPAR)
) u_perf_probe (
    .clk             (clk),
    .lane_gate_en_top(lane_gate_en),
    .engine_busy_top (engine_busy),
    .skip_row_inc_top(skip_row_inc),
    .skip_col_inc_top(skip_col_inc)
);
