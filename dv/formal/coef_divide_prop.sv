// Coefficient divider: every result is the floor quotient or the clamp at 255
`include "ekt_defs.vh"

module coef_divide_prop #(
    parameter integer NUM_W = 10,
    parameter integer EST_W = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             start,
    input wire [NUM_W-1:0] numerator,
    input wire [EST_W-1:0] estimate
);

  localparam integer COEF_W = `EKT_COEF_W;
  localparam integer WIDE_W = NUM_W + COEF_W + 2;

  wire              busy;
  wire              done;
  wire [COEF_W-1:0] quotient;

  ekt_coef_divide #(
      .NUM_W(NUM_W),
      .EST_W(EST_W)
  ) u_divide (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .numerator(numerator),
      .estimate (estimate),
      .busy     (busy),
      .done     (done),
      .quotient (quotient)
  );

  // The unit's users start only when idle and never with a zero estimate
  always @(*) begin
    if (rst_n && start) begin
      assume (!busy);
      assume (estimate != {EST_W{1'b0}});
    end
  end

  // Operands of the division in flight, and starts not yet answered
  reg [NUM_W-1:0] numerator_reg;
  reg [EST_W-1:0] estimate_reg;
  reg [      1:0] open_reg;
  reg             reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    reset_seen_reg <= reset_seen_reg || !rst_n;
    if (!rst_n) begin
      open_reg <= 2'd0;
    end else begin
      open_reg <= open_reg + {1'b0, start} - {1'b0, done};
    end
    if (start) begin
      numerator_reg <= numerator;
      estimate_reg  <= estimate;
    end
  end

  // q = min(255, floor(N / E)) without a divide: q E <= N < (q + 1) E below
  // the clamp, and N >= 255 E at it
  wire [WIDE_W-1:0] low;
  wire [WIDE_W-1:0] high;
  wire [WIDE_W-1:0] wide_numerator;

  assign low            = quotient * estimate_reg;
  assign high           = low + estimate_reg;
  assign wide_numerator = {{(WIDE_W - NUM_W) {1'b0}}, numerator_reg};

  always @(*) begin
    if (reset_seen_reg && rst_n) begin
      assert (open_reg <= 2'd1);
      assert (busy == (open_reg == 2'd1 && !done));
      if (done) begin
        assert (open_reg == 2'd1);
        assert (low <= wide_numerator);
        if (quotient != {COEF_W{1'b1}}) assert (wide_numerator < high);
      end
    end
  end

endmodule
