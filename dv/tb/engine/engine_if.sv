// Signals between the engine testbench, the frame store and the engine
interface engine_if #(
    parameter int MPAR = 8,
    parameter int LLR_WIDTH = 5
) (
    input logic clk
);
  `include "ekt_params.vh"

  logic rst_n;
  logic test_en;
  logic ready_hidden;

  // Ingress side
  logic ing_claim;
  logic [1:0] ing_claim_slot;
  logic [PROFILE_W-1:0] ing_claim_profile;
  logic [2:0] ing_claim_pidx;
  logic [7:0] ing_claim_seq;
  logic ing_wr_en;
  logic [1:0] ing_wr_slot;
  logic [ADDR_W-1:0] ing_wr_addr;
  logic [WORD_W-1:0] ing_wr_data;
  logic ing_ready;
  logic [1:0] ing_ready_slot;
  logic ing_ready_lenerr;
  logic [SR_W-1:0] ing_ready_sr;

  // Engine side
  logic eng_take;
  logic [1:0] eng_take_slot;
  logic eng_rd_en;
  logic [1:0] eng_rd_slot;
  logic [ADDR_W-1:0] eng_rd_addr;
  logic [WORD_W-1:0] eng_rd_data;
  logic eng_wr_en;
  logic [1:0] eng_wr_slot;
  logic [ADDR_W-1:0] eng_wr_addr;
  logic [WORD_W-1:0] eng_wr_data;
  logic eng_done;
  logic [1:0] eng_done_slot;
  logic [4:0] eng_done_half;
  logic eng_done_fail;

  // Egress side
  logic egr_take;
  logic [1:0] egr_take_slot;
  logic egr_rd_en;
  logic [1:0] egr_rd_slot;
  logic [ADDR_W-1:0] egr_rd_addr;
  logic [WORD_W-1:0] egr_rd_data;
  logic egr_free;
  logic [1:0] egr_free_slot;

  // Slot view and engine status
  logic [3*`EKT_SLOT_W-1:0] slot_state;
  logic [3*DESC_W-1:0] slot_desc;
  logic busy;
  logic [SKIP_INC_W-1:0] skip_row_inc;
  logic [SKIP_INC_W-1:0] skip_col_inc;
  logic [SKIP_INC_W-1:0] skip_z_inc;
  logic [3*MPAR-1:0] lane_gate_en;

  // Lane outputs inside the engine, for the W check
  logic [MPAR-1:0] lane_out_valid;
  logic [MPAR-1:0] lane_out_first;
  logic [MPAR*MPAR*W_W-1:0] lane_out_w;

  // Updates of the coefficient A inside the engine
  logic coef_update;
  logic coef_update_ctx;
  logic [`EKT_SEQ_W-1:0] coef_update_seq;
  logic [`EKT_HALF_W-1:0] coef_update_half;
  logic [`EKT_COEF_W-1:0] coef_update_value;
  logic coef_held;
endinterface
