// Slot ownership checks for ekt_frame_store
`include "ekt_defs.vh"

module ekt_frame_store_checker #(
    parameter int MPAR = 8,
    parameter int LLR_WIDTH = 5
) (
    input logic clk,
    input logic rst_n,
    input logic ing_claim,
    input logic [1:0] ing_claim_slot,
    input logic ing_wr_en,
    input logic [1:0] ing_wr_slot,
    input logic ing_ready,
    input logic [1:0] ing_ready_slot,
    input logic eng_take,
    input logic [1:0] eng_take_slot,
    input logic eng_rd_en,
    input logic [1:0] eng_rd_slot,
    input logic eng_wr_en,
    input logic [1:0] eng_wr_slot,
    input logic eng_done,
    input logic [1:0] eng_done_slot,
    input logic egr_take,
    input logic [1:0] egr_take_slot,
    input logic egr_rd_en,
    input logic [1:0] egr_rd_slot,
    input logic egr_free,
    input logic [1:0] egr_free_slot,
    input logic [3*`EKT_SLOT_W-1:0] slot_state
);

  localparam logic [2:0] FREE = `EKT_SLOT_FREE;
  localparam logic [2:0] LOADING = `EKT_SLOT_LOADING;
  localparam logic [2:0] READY = `EKT_SLOT_READY;
  localparam logic [2:0] DECODING = `EKT_SLOT_DECODING;
  localparam logic [2:0] DONE = `EKT_SLOT_DONE;
  localparam logic [2:0] DRAINING = `EKT_SLOT_DRAINING;

  function automatic logic [`EKT_SLOT_W-1:0] state_of(logic [1:0] slot);
    return (slot < 2'd3) ? slot_state[slot*`EKT_SLOT_W+:`EKT_SLOT_W] : 3'd7;
  endfunction

  // The slot's owner must be the requester, in the state the request expects
  function automatic logic allowed(logic request, logic [1:0] slot,
                                   logic [`EKT_SLOT_W-1:0] expected);
    return !request || (state_of(slot) == expected);
  endfunction

  logic requests_owned;
  assign requests_owned = allowed(
      ing_claim, ing_claim_slot, FREE
  ) && allowed(
      ing_wr_en, ing_wr_slot, LOADING
  ) && allowed(
      ing_ready, ing_ready_slot, LOADING
  ) && allowed(
      eng_take, eng_take_slot, READY
  ) && allowed(
      eng_rd_en, eng_rd_slot, DECODING
  ) && allowed(
      eng_wr_en, eng_wr_slot, DECODING
  ) && allowed(
      eng_done, eng_done_slot, DECODING
  ) && allowed(
      egr_take, egr_take_slot, DONE
  ) && allowed(
      egr_rd_en, egr_rd_slot, DRAINING
  ) && allowed(
      egr_free, egr_free_slot, DRAINING
  );

  // Each slot holds one legal state and only steps to its successor
  logic [2:0] state_legal;
  logic [2:0] step_legal;
  logic [`EKT_SLOT_W-1:0] state_last[3];

  always_ff @(posedge clk) begin
    for (int s = 0; s < 3; s++) state_last[s] <= slot_state[s*`EKT_SLOT_W+:`EKT_SLOT_W];
  end

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      logic [`EKT_SLOT_W-1:0] now, successor;
      now = slot_state[s*`EKT_SLOT_W+:`EKT_SLOT_W];
      successor = (state_last[s] == DRAINING) ? `EKT_SLOT_FREE : state_last[s] + 3'd1;
      state_legal[s] = (now <= DRAINING);
      step_legal[s] = (now == state_last[s]) || (now == successor);
    end
  end

  logic was_reset;
  always_ff @(posedge clk) was_reset <= rst_n;

  // Forms for the formal run
  always @(posedge clk) begin
    if (rst_n) begin
      assert (requests_owned);
      assert (&state_legal);
    end
    if (rst_n && was_reset) begin
      assert (&step_legal);
    end
  end

  // Concurrent forms for simulation
  a_request_owned :
  assert property (@(posedge clk) disable iff (!rst_n) requests_owned)
  else $error("frame store: request to a slot its requester does not own, states %h", slot_state);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) &state_legal);

  a_state_step :
  assert property (@(posedge clk) disable iff (!rst_n) was_reset |-> &step_legal)
  else $error("frame store: slot skipped a state, states %h", slot_state);

  c_drained :
  cover property (@(posedge clk) disable iff (!rst_n) egr_free);

endmodule

bind ekt_frame_store ekt_frame_store_checker #(
    .MPAR(MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_frame_store_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ing_claim     (ing_claim),
    .ing_claim_slot(ing_claim_slot),
    .ing_wr_en     (ing_wr_en),
    .ing_wr_slot   (ing_wr_slot),
    .ing_ready     (ing_ready),
    .ing_ready_slot(ing_ready_slot),
    .eng_take      (eng_take),
    .eng_take_slot (eng_take_slot),
    .eng_rd_en     (eng_rd_en),
    .eng_rd_slot   (eng_rd_slot),
    .eng_wr_en     (eng_wr_en),
    .eng_wr_slot   (eng_wr_slot),
    .eng_done      (eng_done),
    .eng_done_slot (eng_done_slot),
    .egr_take      (egr_take),
    .egr_take_slot (egr_take_slot),
    .egr_rd_en     (egr_rd_en),
    .egr_rd_slot   (egr_rd_slot),
    .egr_free      (egr_free),
    .egr_free_slot (egr_free_slot),
    .slot_state    (slot_state)
);
