// Skip value magnitude against the saturated exact product alpha x beta
`include "ekt_defs.vh"

module ekt_iteration_control_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    skip_valid,
    skip_lane,
    check_index,
    check_whole,
    check_alpha,
    check_beta,
    skip_mag
);

  `include "ekt_params.vh"

  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer ALPHA_W = `EKT_ALPHA_W;

  input wire clk;
  input wire rst_n;
  input wire skip_valid;
  input wire [MPAR-1:0] skip_lane;
  input wire [TILE_W-1:0] check_index;
  input wire [SHORT_W-1:0] check_whole;
  input wire [ALPHA_W-1:0] check_alpha;
  input wire [BETA_W-1:0] check_beta;
  input wire [V_W-1:0] skip_mag;

  int   scaled;
  bit   saturated;
  logic mag_match;
  logic saturated_skip;

  always_comb begin
    logic [MPAR-1:0] whole;
    scaled = ekt_check_pkg::alpha_scale(int'(check_alpha), int'(check_beta), VMAX, saturated);
    mag_match = int'(skip_mag) == scaled;
    for (int lane = 0; lane < MPAR; lane++)
    whole[lane] = int'(check_index) * MPAR + lane < int'(check_whole);
    saturated_skip = saturated && ((skip_lane & ~whole) != '0);
  end

  // The magnitude of V = beta pm(y) scaled by alpha, as for a decoded word
  a_skip_mag_saturated :
  assert property (@(posedge clk) disable iff (!rst_n) skip_valid |-> mag_match)
  else
    $error(
        "iteration control: skip magnitude %0d for alpha %0d, beta %0d",
        skip_mag,
        check_alpha,
        check_beta
    );

  c_skip_v_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) skip_valid && saturated_skip);

endmodule

bind ekt_iteration_control ekt_iteration_control_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_iteration_control_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .skip_valid (check_any),
    .skip_lane  (skip_lane),
    .check_index(check_index),
    .check_whole(check_whole),
    .check_alpha(check_alpha),
    .check_beta (check_beta),
    .skip_mag   (skip_mag)
);
