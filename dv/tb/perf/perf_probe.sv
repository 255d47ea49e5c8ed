// Measurement probes of the performance testbench, bound into every engine

interface perf_engine_probe_if #(
    parameter integer MPAR = 8
) (
    input logic clk,
    input logic rd_en,
    input logic busy,
    input logic [3*MPAR-1:0] lane_gate_en,
    input logic [4:0] skip_row_inc,
    input logic [4:0] skip_col_inc,
    input logic [4:0] skip_z_inc
);
endinterface

bind ekt_engine perf_engine_probe_if #(
    .MPAR(MPAR)
) u_perf_probe (
    .clk         (clk),
    .rd_en       (eng_rd_en),
    .busy        (busy),
    .lane_gate_en(lane_gate_en),
    .skip_row_inc(skip_row_inc),
    .skip_col_inc(skip_col_inc),
    .skip_z_inc  (skip_z_inc)
);

// The engines' probes gathered for the counters, padded to four engines of sixteen lanes
interface perf_probe_if;
  localparam integer MAX_ENG = 4;
  localparam integer MAX_LANES = 16;

  logic [MAX_ENG*3*MAX_LANES-1:0] lane_gate_en;
  logic [    MAX_ENG-1:0] engine_busy;
  logic [    MAX_ENG-1:0] engine_rd_en;
  logic [  5*MAX_ENG-1:0] skip_row_inc;
  logic [  5*MAX_ENG-1:0] skip_col_inc;
  logic [  5*MAX_ENG-1:0] skip_z_inc;
endinterface
