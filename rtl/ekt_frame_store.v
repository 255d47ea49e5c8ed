// Three frame slots of one engine, with owner states and descriptors
`include "ekt_defs.vh"

// Each slot is a 1R1W RAM whose write and read ports are steered by the
// slot's owner state, so only the owning unit reaches it. A request that
// finds its slot in any other state is dropped here and flagged by the
// bound checker. Descriptors are written at claim, ready and done.
module ekt_frame_store (
    clk,
    rst_n,
    ing_claim,
    ing_claim_slot,
    ing_claim_profile,
    ing_claim_pidx,
    ing_claim_seq,
    ing_wr_en,
    ing_wr_slot,
    ing_wr_addr,
    ing_wr_data,
    ing_ready,
    ing_ready_slot,
    ing_ready_lenerr,
    ing_ready_sr,
    eng_take,
    eng_take_slot,
    eng_rd_en,
    eng_rd_slot,
    eng_rd_addr,
    eng_rd_data,
    eng_wr_en,
    eng_wr_slot,
    eng_wr_addr,
    eng_wr_data,
    eng_done,
    eng_done_slot,
    eng_done_half,
    eng_done_fail,
    egr_take,
    egr_take_slot,
    egr_rd_en,
    egr_rd_slot,
    egr_rd_addr,
    egr_rd_data,
    egr_free,
    egr_free_slot,
    slot_state,
    slot_desc
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer NSLOT = `EKT_NSLOT;
  localparam integer SLOT_IDX_W = `EKT_SLOT_IDX_W;
  localparam integer STATE_W = `EKT_SLOT_W;
  localparam integer READ_LAT = `EKT_RAM_RD_LAT;
  localparam [SLOT_IDX_W-1:0] LAST_SLOT = NSLOT[SLOT_IDX_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;

  input wire ing_claim;
  input wire [SLOT_IDX_W-1:0] ing_claim_slot;
  input wire [PROFILE_W-1:0] ing_claim_profile;
  input wire [`EKT_PROF_W-1:0] ing_claim_pidx;
  input wire [`EKT_SEQ_W-1:0] ing_claim_seq;
  input wire ing_wr_en;
  input wire [SLOT_IDX_W-1:0] ing_wr_slot;
  input wire [ADDR_W-1:0] ing_wr_addr;
  input wire [WORD_W-1:0] ing_wr_data;
  input wire ing_ready;
  input wire [SLOT_IDX_W-1:0] ing_ready_slot;
  input wire ing_ready_lenerr;
  input wire [SR_W-1:0] ing_ready_sr;

  input wire eng_take;
  input wire [SLOT_IDX_W-1:0] eng_take_slot;
  input wire eng_rd_en;
  input wire [SLOT_IDX_W-1:0] eng_rd_slot;
  input wire [ADDR_W-1:0] eng_rd_addr;
  output wire [WORD_W-1:0] eng_rd_data;
  input wire eng_wr_en;
  input wire [SLOT_IDX_W-1:0] eng_wr_slot;
  input wire [ADDR_W-1:0] eng_wr_addr;
  input wire [WORD_W-1:0] eng_wr_data;
  input wire eng_done;
  input wire [SLOT_IDX_W-1:0] eng_done_slot;
  input wire [`EKT_HALF_W-1:0] eng_done_half;
  input wire eng_done_fail;

  input wire egr_take;
  input wire [SLOT_IDX_W-1:0] egr_take_slot;
  input wire egr_rd_en;
  input wire [SLOT_IDX_W-1:0] egr_rd_slot;
  input wire [ADDR_W-1:0] egr_rd_addr;
  output wire [WORD_W-1:0] egr_rd_data;
  input wire egr_free;
  input wire [SLOT_IDX_W-1:0] egr_free_slot;

  output wire [NSLOT*STATE_W-1:0] slot_state;
  output wire [NSLOT*DESC_W-1:0] slot_desc;

  reg     [     STATE_W-1:0] state_reg        [   0:NSLOT-1];
  reg     [      DESC_W-1:0] desc_reg         [   0:NSLOT-1];
  wire    [NSLOT*WORD_W-1:0] read_bus;

  // Read slot pipelines, matched to the RAM latency
  reg     [  SLOT_IDX_W-1:0] eng_read_slot_reg[0:READ_LAT-1];
  reg     [  SLOT_IDX_W-1:0] egr_read_slot_reg[0:READ_LAT-1];
  integer                    stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < READ_LAT; stage = stage + 1) begin
        eng_read_slot_reg[stage] <= {SLOT_IDX_W{1'b0}};
        egr_read_slot_reg[stage] <= {SLOT_IDX_W{1'b0}};
      end
    end else begin
      eng_read_slot_reg[0] <= eng_rd_slot;
      egr_read_slot_reg[0] <= egr_rd_slot;
      for (stage = 1; stage < READ_LAT; stage = stage + 1) begin
        eng_read_slot_reg[stage] <= eng_read_slot_reg[stage-1];
        egr_read_slot_reg[stage] <= egr_read_slot_reg[stage-1];
      end
    end
  end

  // Out-of-range slot numbers read slot 0 and are flagged by the checker
  wire [SLOT_IDX_W-1:0] eng_out_slot;
  wire [SLOT_IDX_W-1:0] egr_out_slot;

  assign eng_out_slot = (eng_read_slot_reg[READ_LAT-1] <= LAST_SLOT) ? eng_read_slot_reg[READ_LAT-1] : {SLOT_IDX_W{1'b0}};
  assign egr_out_slot = (egr_read_slot_reg[READ_LAT-1] <= LAST_SLOT) ? egr_read_slot_reg[READ_LAT-1] : {SLOT_IDX_W{1'b0}};
  assign eng_rd_data = read_bus[eng_out_slot*WORD_W+:WORD_W];
  assign egr_rd_data = read_bus[egr_out_slot*WORD_W+:WORD_W];

  genvar slot;
  generate
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin : g_slot
      localparam [SLOT_IDX_W-1:0] INDEX = slot;

      // Port steering by owner state
      wire ingress_write;
      wire engine_write;
      wire engine_read;
      wire egress_read;
      wire write_enable;
      wire read_enable;
      wire [ADDR_W-1:0] write_addr;
      wire [ADDR_W-1:0] read_addr;
      wire [WORD_W-1:0] write_data;

      assign ingress_write = ing_wr_en && (ing_wr_slot == INDEX) && (state_reg[slot] == `EKT_SLOT_LOADING);
      assign engine_write  = eng_wr_en && (eng_wr_slot == INDEX) && (state_reg[slot] == `EKT_SLOT_DECODING);
      assign engine_read   = eng_rd_en && (eng_rd_slot == INDEX) && (state_reg[slot] == `EKT_SLOT_DECODING);
      assign egress_read   = egr_rd_en && (egr_rd_slot == INDEX) && (state_reg[slot] == `EKT_SLOT_DRAINING);
      assign write_enable = ingress_write || engine_write;
      assign read_enable = engine_read || egress_read;
      assign write_addr = ingress_write ? ing_wr_addr : eng_wr_addr;
      assign write_data = ingress_write ? ing_wr_data : eng_wr_data;
      assign read_addr = engine_read ? eng_rd_addr : egr_rd_addr;

      ekt_ram_1r1w #(
          .DEPTH(NWORDS),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (write_enable),
          .wr_addr(write_addr),
          .wr_data(write_data),
          .rd_en  (read_enable),
          .rd_addr(read_addr),
          .rd_data(read_bus[slot*WORD_W+:WORD_W])
      );

      // Owner state
      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg[slot] <= `EKT_SLOT_FREE;
        end else begin
          case (state_reg[slot])
            `EKT_SLOT_FREE: begin
              if (ing_claim && (ing_claim_slot == INDEX)) begin
                state_reg[slot] <= `EKT_SLOT_LOADING;
              end
            end
            `EKT_SLOT_LOADING: begin
              if (ing_ready && (ing_ready_slot == INDEX)) begin
                state_reg[slot] <= `EKT_SLOT_READY;
              end
            end
            `EKT_SLOT_READY: begin
              if (eng_take && (eng_take_slot == INDEX)) begin
                state_reg[slot] <= `EKT_SLOT_DECODING;
              end
            end
            `EKT_SLOT_DECODING: begin
              if (eng_done && (eng_done_slot == INDEX)) begin
                state_reg[slot] <= `EKT_SLOT_DONE;
              end
            end
            `EKT_SLOT_DONE: begin
              if (egr_take && (egr_take_slot == INDEX)) begin
                state_reg[slot] <= `EKT_SLOT_DRAINING;
              end
            end
            `EKT_SLOT_DRAINING: begin
              if (egr_free && (egr_free_slot == INDEX)) begin
                state_reg[slot] <= `EKT_SLOT_FREE;
              end
            end
            default: state_reg[slot] <= `EKT_SLOT_FREE;
          endcase
        end
      end

      // Descriptor
      always @(posedge clk) begin
        if (!rst_n) begin
          desc_reg[slot] <= {DESC_W{1'b0}};
        end else begin
          if (ing_claim && (ing_claim_slot == INDEX) && (state_reg[slot] == `EKT_SLOT_FREE)) begin
            desc_reg[slot][DS_PROFILE_LSB+:PROFILE_W] <= ing_claim_profile;
            desc_reg[slot][DS_PIDX_LSB+:`EKT_PROF_W]  <= ing_claim_pidx;
            desc_reg[slot][DS_SEQ_LSB+:`EKT_SEQ_W]    <= ing_claim_seq;
            desc_reg[slot][DS_LENERR_BIT]             <= 1'b0;
            desc_reg[slot][DS_HALF_LSB+:`EKT_HALF_W]  <= {`EKT_HALF_W{1'b0}};
            desc_reg[slot][DS_FAIL_BIT]               <= 1'b0;
            desc_reg[slot][DS_SR_LSB+:SR_W]           <= {SR_W{1'b0}};
          end
          if (ing_ready && (ing_ready_slot == INDEX) && (state_reg[slot] == `EKT_SLOT_LOADING)) begin
            desc_reg[slot][DS_LENERR_BIT]   <= ing_ready_lenerr;
            desc_reg[slot][DS_SR_LSB+:SR_W] <= ing_ready_sr;
          end
          if (eng_done && (eng_done_slot == INDEX) && (state_reg[slot] == `EKT_SLOT_DECODING)) begin
            desc_reg[slot][DS_HALF_LSB+:`EKT_HALF_W] <= eng_done_half;
            desc_reg[slot][DS_FAIL_BIT]              <= eng_done_fail;
          end
        end
      end

      assign slot_state[slot*STATE_W+:STATE_W] = state_reg[slot];
      assign slot_desc[slot*DESC_W+:DESC_W]    = desc_reg[slot];
    end
  endgenerate

endmodule
