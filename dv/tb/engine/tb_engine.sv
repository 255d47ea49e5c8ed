// One frame store and one engine, with the testbench in the ingress and egress roles
module tb_engine #(
    parameter int MPAR = 8,
    parameter int LLR_WIDTH = 5,
    parameter int NENG = 1
);
  import engine_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  engine_if #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) bus (
      .clk(clk)
  );

  ekt_frame_store #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_frame_store (
      .clk(clk),
      .rst_n(bus.rst_n),
      .ing_claim(bus.ing_claim),
      .ing_claim_slot(bus.ing_claim_slot),
      .ing_claim_profile(bus.ing_claim_profile),
      .ing_claim_pidx(bus.ing_claim_pidx),
      .ing_claim_seq(bus.ing_claim_seq),
      .ing_wr_en(bus.ing_wr_en),
      .ing_wr_slot(bus.ing_wr_slot),
      .ing_wr_addr(bus.ing_wr_addr),
      .ing_wr_data(bus.ing_wr_data),
      .ing_ready(bus.ing_ready),
      .ing_ready_slot(bus.ing_ready_slot),
      .ing_ready_lenerr(bus.ing_ready_lenerr),
      .ing_ready_sr(bus.ing_ready_sr),
      .eng_take(bus.eng_take),
      .eng_take_slot(bus.eng_take_slot),
      .eng_rd_en(bus.eng_rd_en),
      .eng_rd_slot(bus.eng_rd_slot),
      .eng_rd_addr(bus.eng_rd_addr),
      .eng_rd_data(bus.eng_rd_data),
      .eng_wr_en(bus.eng_wr_en),
      .eng_wr_slot(bus.eng_wr_slot),
      .eng_wr_addr(bus.eng_wr_addr),
      .eng_wr_data(bus.eng_wr_data),
      .eng_done(bus.eng_done),
      .eng_done_slot(bus.eng_done_slot),
      .eng_done_half(bus.eng_done_half),
      .eng_done_fail(bus.eng_done_fail),
      .egr_take(bus.egr_take),
      .egr_take_slot(bus.egr_take_slot),
      .egr_rd_en(bus.egr_rd_en),
      .egr_rd_slot(bus.egr_rd_slot),
      .egr_rd_addr(bus.egr_rd_addr),
      .egr_rd_data(bus.egr_rd_data),
      .egr_free(bus.egr_free),
      .egr_free_slot(bus.egr_free_slot),
      .slot_state(bus.slot_state),
      .slot_desc(bus.slot_desc)
  );

  // The testbench can show READY slots to the engine as LOADING for a while,
  // so that several wait for its first choice
  logic [3*`EKT_SLOT_W-1:0] engine_slot_state;

  always_comb begin
    engine_slot_state = bus.slot_state;
    for (int s = 0; s < 3; s++)
      if (bus.ready_hidden && bus.slot_state[s*`EKT_SLOT_W+:`EKT_SLOT_W] == `EKT_SLOT_READY)
        engine_slot_state[s*`EKT_SLOT_W+:`EKT_SLOT_W] = `EKT_SLOT_LOADING;
  end

  ekt_engine #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_engine (
      .clk(clk),
      .rst_n(bus.rst_n),
      .test_en(bus.test_en),
      .slot_state(engine_slot_state),
      .slot_desc(bus.slot_desc),
      .eng_rd_data(bus.eng_rd_data),
      .eng_take(bus.eng_take),
      .eng_take_slot(bus.eng_take_slot),
      .eng_rd_en(bus.eng_rd_en),
      .eng_rd_slot(bus.eng_rd_slot),
      .eng_rd_addr(bus.eng_rd_addr),
      .eng_wr_en(bus.eng_wr_en),
      .eng_wr_slot(bus.eng_wr_slot),
      .eng_wr_addr(bus.eng_wr_addr),
      .eng_wr_data(bus.eng_wr_data),
      .eng_done(bus.eng_done),
      .eng_done_slot(bus.eng_done_slot),
      .eng_done_half(bus.eng_done_half),
      .eng_done_fail(bus.eng_done_fail),
      .busy(bus.busy),
      .skip_row_inc(bus.skip_row_inc),
      .skip_col_inc(bus.skip_col_inc),
      .skip_z_inc(bus.skip_z_inc),
      .lane_gate_en(bus.lane_gate_en)
  );

  // Lane outputs for the W check
  assign bus.lane_out_valid = u_engine.lane_out_valid;
  assign bus.lane_out_first = u_engine.lane_out_first;
  assign bus.lane_out_w     = u_engine.lane_out_w;

  // Updates of A for the coefficient check
  assign bus.coef_update       = u_engine.coef_update;
  assign bus.coef_update_ctx   = u_engine.coef_update_ctx;
  assign bus.coef_update_seq   = u_engine.coef_update_seq;
  assign bus.coef_update_half  = u_engine.coef_update_half;
  assign bus.coef_update_value = u_engine.coef_update_value;
  assign bus.coef_held         = u_engine.u_alpha_adapt.held_valid_reg;

  initial begin
    engine_env #(MPAR, LLR_WIDTH) env;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "eng_one_context";
    void'($urandom(seed));
    $display("%s seed %0d MPAR %0d LLR_WIDTH %0d", test_name, seed, MPAR, LLR_WIDTH);
    env = new(bus);
    env.run(test_name);
  end
endmodule
