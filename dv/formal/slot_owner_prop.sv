// Slot ownership of one frame store, with every request free
`include "ekt_defs.vh"

module slot_owner_prop #(
    parameter integer MPAR = 2,
    parameter integer LLR_WIDTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire ing_claim,
    input wire [1:0] ing_claim_slot,
    input wire [`EKT_SEQ_W-1:0] ing_claim_seq,
    input wire [255:0] ing_claim_profile_free,
    input wire [2:0] ing_claim_pidx,
    input wire ing_wr_en,
    input wire [1:0] ing_wr_slot,
    input wire [15:0] ing_wr_addr_free,
    input wire [63:0] ing_wr_data_free,
    input wire ing_ready,
    input wire [1:0] ing_ready_slot,
    input wire ing_ready_lenerr,
    input wire [31:0] ing_ready_sr_free,
    input wire eng_take,
    input wire [1:0] eng_take_slot,
    input wire eng_rd_en,
    input wire [1:0] eng_rd_slot,
    input wire [15:0] eng_rd_addr_free,
    input wire eng_wr_en,
    input wire [1:0] eng_wr_slot,
    input wire [15:0] eng_wr_addr_free,
    input wire [63:0] eng_wr_data_free,
    input wire eng_done,
    input wire [1:0] eng_done_slot,
    input wire [`EKT_HALF_W-1:0] eng_done_half,
    input wire eng_done_fail,
    input wire egr_take,
    input wire [1:0] egr_take_slot,
    input wire egr_rd_en,
    input wire [1:0] egr_rd_slot,
    input wire [15:0] egr_rd_addr_free,
    input wire egr_free,
    input wire [1:0] egr_free_slot
);

  `include "ekt_params.vh"

  localparam integer NSLOT = `EKT_NSLOT;
  localparam integer STATE_W = `EKT_SLOT_W;
  localparam integer READ_LAT = `EKT_RAM_RD_LAT;

  localparam [STATE_W-1:0] FREE = `EKT_SLOT_FREE;
  localparam [STATE_W-1:0] LOADING = `EKT_SLOT_LOADING;
  localparam [STATE_W-1:0] READY = `EKT_SLOT_READY;
  localparam [STATE_W-1:0] DECODING = `EKT_SLOT_DECODING;
  localparam [STATE_W-1:0] DONE = `EKT_SLOT_DONE;
  localparam [STATE_W-1:0] DRAINING = `EKT_SLOT_DRAINING;

  // Reset in the first cycle, free afterwards
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  // Narrow free inputs widened to the store's ports
  wire [ADDR_W-1:0] ing_wr_addr = ing_wr_addr_free[ADDR_W-1:0];
  wire [ADDR_W-1:0] eng_rd_addr = eng_rd_addr_free[ADDR_W-1:0];
  wire [ADDR_W-1:0] eng_wr_addr = eng_wr_addr_free[ADDR_W-1:0];
  wire [ADDR_W-1:0] egr_rd_addr = egr_rd_addr_free[ADDR_W-1:0];
  wire [WORD_W-1:0] ing_wr_data = ing_wr_data_free[WORD_W-1:0];
  wire [WORD_W-1:0] eng_wr_data = eng_wr_data_free[WORD_W-1:0];
  wire [PROFILE_W-1:0] ing_claim_profile = ing_claim_profile_free[PROFILE_W-1:0];
  wire [SR_W-1:0] ing_ready_sr = ing_ready_sr_free[SR_W-1:0];

  wire [WORD_W-1:0] eng_rd_data;
  wire [WORD_W-1:0] egr_rd_data;
  wire [NSLOT*STATE_W-1:0] slot_state;
  wire [NSLOT*DESC_W-1:0] slot_desc;

  ekt_frame_store #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .ing_claim(ing_claim),
      .ing_claim_slot(ing_claim_slot),
      .ing_claim_profile(ing_claim_profile),
      .ing_claim_pidx(ing_claim_pidx),
      .ing_claim_seq(ing_claim_seq),
      .ing_wr_en(ing_wr_en),
      .ing_wr_slot(ing_wr_slot),
      .ing_wr_addr(ing_wr_addr),
      .ing_wr_data(ing_wr_data),
      .ing_ready(ing_ready),
      .ing_ready_slot(ing_ready_slot),
      .ing_ready_lenerr(ing_ready_lenerr),
      .ing_ready_sr(ing_ready_sr),
      .eng_take(eng_take),
      .eng_take_slot(eng_take_slot),
      .eng_rd_en(eng_rd_en),
      .eng_rd_slot(eng_rd_slot),
      .eng_rd_addr(eng_rd_addr),
      .eng_rd_data(eng_rd_data),
      .eng_wr_en(eng_wr_en),
      .eng_wr_slot(eng_wr_slot),
      .eng_wr_addr(eng_wr_addr),
      .eng_wr_data(eng_wr_data),
      .eng_done(eng_done),
      .eng_done_slot(eng_done_slot),
      .eng_done_half(eng_done_half),
      .eng_done_fail(eng_done_fail),
      .egr_take(egr_take),
      .egr_take_slot(egr_take_slot),
      .egr_rd_en(egr_rd_en),
      .egr_rd_slot(egr_rd_slot),
      .egr_rd_addr(egr_rd_addr),
      .egr_rd_data(egr_rd_data),
      .egr_free(egr_free),
      .egr_free_slot(egr_free_slot),
      .slot_state(slot_state),
      .slot_desc(slot_desc)
  );

  // Previous cycle
  reg                     past_valid_reg = 1'b0;
  reg [NSLOT*STATE_W-1:0] past_state_reg;
  reg [ NSLOT*DESC_W-1:0] past_desc_reg;
  reg                     past_claim_reg;
  reg [              1:0] past_claim_slot_reg;
  reg                     past_ready_reg;
  reg [              1:0] past_ready_slot_reg;
  reg                     past_eng_take_reg;
  reg [              1:0] past_eng_take_slot_reg;
  reg                     past_done_reg;
  reg [              1:0] past_done_slot_reg;
  reg                     past_egr_take_reg;
  reg [              1:0] past_egr_take_slot_reg;
  reg                     past_free_reg;
  reg [              1:0] past_free_slot_reg;
  reg [   `EKT_SEQ_W-1:0] past_claim_seq_reg;
  reg [    PROFILE_W-1:0] past_profile_reg;
  reg [              2:0] past_pidx_reg;
  reg                     past_lenerr_reg;
  reg [         SR_W-1:0] past_sr_reg;
  reg [  `EKT_HALF_W-1:0] past_half_reg;
  reg                     past_fail_reg;
  reg [              1:0] since_reset_reg = 2'd0;
  reg [   READ_LAT*2-1:0] eng_read_slot_pipe;
  reg [   READ_LAT*2-1:0] egr_read_slot_pipe;

  always @(posedge clk) begin
    past_valid_reg <= rst_n;
    past_state_reg <= slot_state;
    past_desc_reg <= slot_desc;
    past_claim_reg <= ing_claim;
    past_claim_slot_reg <= ing_claim_slot;
    past_ready_reg <= ing_ready;
    past_ready_slot_reg <= ing_ready_slot;
    past_eng_take_reg <= eng_take;
    past_eng_take_slot_reg <= eng_take_slot;
    past_done_reg <= eng_done;
    past_done_slot_reg <= eng_done_slot;
    past_egr_take_reg <= egr_take;
    past_egr_take_slot_reg <= egr_take_slot;
    past_free_reg <= egr_free;
    past_free_slot_reg <= egr_free_slot;
    past_claim_seq_reg <= ing_claim_seq;
    past_profile_reg <= ing_claim_profile;
    past_pidx_reg <= ing_claim_pidx;
    past_lenerr_reg <= ing_ready_lenerr;
    past_sr_reg <= ing_ready_sr;
    past_half_reg <= eng_done_half;
    past_fail_reg <= eng_done_fail;
    since_reset_reg <= !rst_n ? 2'd0 : (since_reset_reg == 2'd3) ? 2'd3 : since_reset_reg + 2'd1;
    eng_read_slot_pipe <= {eng_read_slot_pipe[READ_LAT*2-3:0], eng_rd_slot};
    egr_read_slot_pipe <= {egr_read_slot_pipe[READ_LAT*2-3:0], egr_rd_slot};
  end

  // Properties of each slot
  genvar slot;
  generate
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin : g_slot
      localparam [1:0] INDEX = slot;

      wire [STATE_W-1:0] state = slot_state[slot*STATE_W+:STATE_W];
      wire [STATE_W-1:0] last = past_state_reg[slot*STATE_W+:STATE_W];
      wire [DESC_W-1:0] desc = slot_desc[slot*DESC_W+:DESC_W];
      wire [DESC_W-1:0] last_desc = past_desc_reg[slot*DESC_W+:DESC_W];

      // Requests that the owner makes in this state, last cycle
      wire claimed = past_claim_reg && (past_claim_slot_reg == INDEX);
      wire readied = past_ready_reg && (past_ready_slot_reg == INDEX);
      wire taken = past_eng_take_reg && (past_eng_take_slot_reg == INDEX);
      wire finished = past_done_reg && (past_done_slot_reg == INDEX);
      wire drained = past_egr_take_reg && (past_egr_take_slot_reg == INDEX);
      wire freed = past_free_reg && (past_free_slot_reg == INDEX);

      wire [STATE_W-1:0] expected =
          (last == FREE && claimed) ? LOADING :
          (last == LOADING && readied) ? READY :
          (last == READY && taken) ? DECODING :
          (last == DECODING && finished) ? DONE :
          (last == DONE && drained) ? DRAINING :
          (last == DRAINING && freed) ? FREE : last;

      // Descriptor fields that the step just made may change
      wire desc_claim = (last == FREE) && claimed;
      wire desc_ready = (last == LOADING) && readied;
      wire desc_done = (last == DECODING) && finished;
      wire [DESC_W-1:0] done_fields = {{(DESC_W - `EKT_HALF_W - 1) {1'b0}}, 1'b1, {`EKT_HALF_W{1'b1}}} << DS_HALF_LSB;
      wire [DESC_W-1:0] ready_fields = ({{(DESC_W - 1) {1'b0}}, 1'b1} << DS_LENERR_BIT)
          | ({{(DESC_W - SR_W) {1'b0}}, {SR_W{1'b1}}} << DS_SR_LSB);
      wire [DESC_W-1:0] open_fields = (desc_ready ? ready_fields : {DESC_W{1'b0}})
          | (desc_done ? done_fields : {DESC_W{1'b0}});
      wire [DESC_W-1:0] changed = desc ^ last_desc;

      // Port steering inside the store
      wire write_enable = u_store.g_slot[slot].write_enable;
      wire read_enable = u_store.g_slot[slot].read_enable;
      wire [ADDR_W-1:0] write_addr = u_store.g_slot[slot].write_addr;
      wire [WORD_W-1:0] write_data = u_store.g_slot[slot].write_data;
      wire [ADDR_W-1:0] read_addr = u_store.g_slot[slot].read_addr;

      wire ingress_writes = ing_wr_en && (ing_wr_slot == INDEX) && (state == LOADING);
      wire engine_writes = eng_wr_en && (eng_wr_slot == INDEX) && (state == DECODING);
      wire engine_reads = eng_rd_en && (eng_rd_slot == INDEX) && (state == DECODING);
      wire egress_reads = egr_rd_en && (egr_rd_slot == INDEX) && (state == DRAINING);

      always @(posedge clk) begin
        if (rst_n) begin
          // One owner state at a time
          assert (state <= DRAINING);

          // Ports driven only by the owner, with the owner's address and data
          assert (write_enable == (ingress_writes || engine_writes));
          assert (read_enable == (engine_reads || egress_reads));
          if (ingress_writes) assert (write_addr == ing_wr_addr && write_data == ing_wr_data);
          if (engine_writes) assert (write_addr == eng_wr_addr && write_data == eng_wr_data);
          if (engine_reads) assert (read_addr == eng_rd_addr);
          if (egress_reads) assert (read_addr == egr_rd_addr);
        end

        // Only the owner's request moves the slot, to its successor
        if (rst_n && past_valid_reg) begin
          assert (state == expected);
          assert (desc_claim || (changed & ~open_fields) == {DESC_W{1'b0}});
          if (desc_claim) begin
            assert (desc[DS_SEQ_LSB+:`EKT_SEQ_W] == past_claim_seq_reg);
            assert (desc[DS_PROFILE_LSB+:PROFILE_W] == past_profile_reg);
            assert (desc[DS_PIDX_LSB+:`EKT_PROF_W] == past_pidx_reg);
            assert (desc[DS_LENERR_BIT] == 1'b0);
            assert (desc[DS_HALF_LSB+:`EKT_HALF_W] == {`EKT_HALF_W{1'b0}});
            assert (desc[DS_SR_LSB+:SR_W] == {SR_W{1'b0}});
          end
          if (desc_ready) begin
            assert (desc[DS_LENERR_BIT] == past_lenerr_reg);
            assert (desc[DS_SR_LSB+:SR_W] == past_sr_reg);
          end
          if (desc_done) begin
            assert (desc[DS_HALF_LSB+:`EKT_HALF_W] == past_half_reg);
            assert (desc[DS_FAIL_BIT] == past_fail_reg);
          end
        end
        if (rst_n && !past_valid_reg) begin
          assert (state == FREE);
        end
      end
    end
  endgenerate

  // Read data comes from the slot named READ_LAT cycles earlier
  wire [1:0] eng_data_slot = eng_read_slot_pipe[READ_LAT*2-1-:2];
  wire [1:0] egr_data_slot = egr_read_slot_pipe[READ_LAT*2-1-:2];
  wire [NSLOT*WORD_W-1:0] read_bus = u_store.read_bus;
  wire [WORD_W-1:0] eng_expected = (eng_data_slot == 2'd1) ? read_bus[WORD_W+:WORD_W]
      : (eng_data_slot == 2'd2) ? read_bus[2*WORD_W+:WORD_W] : read_bus[0+:WORD_W];
  wire [WORD_W-1:0] egr_expected = (egr_data_slot == 2'd1) ? read_bus[WORD_W+:WORD_W]
      : (egr_data_slot == 2'd2) ? read_bus[2*WORD_W+:WORD_W] : read_bus[0+:WORD_W];

  always @(posedge clk) begin
    if (rst_n && since_reset_reg >= READ_LAT) begin
      if (eng_data_slot < NSLOT) assert (eng_rd_data == eng_expected);
      if (egr_data_slot < NSLOT) assert (egr_rd_data == egr_expected);
    end
  end

endmodule
