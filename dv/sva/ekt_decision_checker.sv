// Take and decision rules at the adaptive coefficient unit, which its mutant proof assumes
`include "ekt_defs.vh"

module ekt_decision_checker (
    input wire clk,
    input wire rst_n,
    input wire take,
    input wire take_ctx,
    input wire dec_valid,
    input wire dec_ctx,
    input wire dec_stop
);

  // The same spacing as in the proof, far below the shortest pass
  localparam int SPACING = 17;

  // Contexts holding a frame, and cycles since the last decision. We check
  // from the first reset on, in the first cycle of a later reset too,
  // because a decision loaded just before that reset still arrives then.
  logic reset_seen_reg = 1'b0;
  logic [1:0] holding_reg;
  int since_reg;

  always_ff @(posedge clk) begin
    reset_seen_reg <= reset_seen_reg || !rst_n;
    if (!rst_n) begin
      holding_reg <= 2'b00;
      since_reg   <= SPACING;
    end else begin
      if (dec_valid && dec_stop) holding_reg[dec_ctx] <= 1'b0;
      if (take) holding_reg[take_ctx] <= 1'b1;
      if (dec_valid) since_reg <= 1;
      else if (since_reg < SPACING) since_reg <= since_reg + 1;
    end
  end

  a_take_free :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) take |-> !holding_reg[take_ctx])
  else $error("decision rules: take into context %0d, which holds a frame", take_ctx);

  a_decision_held :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) dec_valid |-> holding_reg[dec_ctx])
  else $error("decision rules: decision for context %0d, which holds no frame", dec_ctx);

  a_decision_spacing :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) dec_valid |-> since_reg >= SPACING)
  else $error("decision rules: decision %0d cycles after the previous one", since_reg);

endmodule

bind ekt_alpha_adapt ekt_decision_checker u_decision_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .take     (take),
    .take_ctx (take_ctx),
    .dec_valid(dec_valid),
    .dec_ctx  (dec_ctx),
    .dec_stop (dec_stop)
);
