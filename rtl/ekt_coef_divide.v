// Sequential divider of the effective coefficient
`include "ekt_defs.vh"

// A restoring divider that gives min(255, floor(numerator / estimate)) for a
// nonzero estimate. It compares the remainder with estimate << 8 first, so a
// quotient of 256 or more shows up as a ninth quotient bit and is clamped,
// and then produces one quotient bit a cycle. The result comes with done ten
// cycles after start, and start must wait until busy is low.
module ekt_coef_divide (
    clk,
    rst_n,
    start,
    numerator,
    estimate,
    busy,
    done,
    quotient
);

  parameter integer NUM_W = 26;
  parameter integer EST_W = 24;

  localparam integer COEF_W = `EKT_COEF_W;
  localparam integer STEPS = COEF_W + 1;
  localparam integer COUNT_W = $clog2(STEPS + 1);
  localparam integer SHIFTED_W = EST_W + COEF_W;
  localparam integer REM_W = (NUM_W > SHIFTED_W) ? NUM_W : SHIFTED_W;
  localparam [COUNT_W-1:0] STEP_COUNT = STEPS[COUNT_W-1:0];
  localparam [COUNT_W-1:0] LAST_STEP = 1;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [NUM_W-1:0] numerator;
  input wire [EST_W-1:0] estimate;
  output wire busy;
  output wire done;
  output wire [COEF_W-1:0] quotient;

  reg  [  COUNT_W-1:0] count_reg;
  reg                  done_reg;
  reg  [    REM_W-1:0] remainder_reg;
  reg  [SHIFTED_W-1:0] divisor_reg;
  reg  [    STEPS-1:0] quotient_reg;

  // One restoring step
  wire [      REM_W:0] difference;
  wire                 fits;

  assign difference = {1'b0, remainder_reg} - {{(REM_W - SHIFTED_W + 1) {1'b0}}, divisor_reg};
  assign fits       = !difference[REM_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      done_reg  <= 1'b0;
    end else begin
      done_reg <= (count_reg == LAST_STEP);
      if (start) begin
        count_reg <= STEP_COUNT;
      end else if (count_reg != {COUNT_W{1'b0}}) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      remainder_reg <= {{(REM_W - NUM_W) {1'b0}}, numerator};
      divisor_reg   <= {estimate, {COEF_W{1'b0}}};
      quotient_reg  <= {STEPS{1'b0}};
    end else if (count_reg != {COUNT_W{1'b0}}) begin
      if (fits) begin
        remainder_reg <= difference[REM_W-1:0];
      end
      divisor_reg  <= {1'b0, divisor_reg[SHIFTED_W-1:1]};
      quotient_reg <= {quotient_reg[STEPS-2:0], fits};
    end
  end

  // A set ninth bit means the quotient is 256 or more
  assign busy     = (count_reg != {COUNT_W{1'b0}});
  assign done     = done_reg;
  assign quotient = quotient_reg[STEPS-1] ? {COEF_W{1'b1}} : quotient_reg[COEF_W-1:0];

endmodule
