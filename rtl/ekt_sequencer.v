// Context and band sequencer of one engine
`include "ekt_defs.vh"

// Two contexts each hold one DECODING frame. A free context takes the
// oldest READY slot, and the sequencer issues one half-iteration at a time,
// one tile word a cycle and one band every BAND_CYCLES, alternating between
// the contexts so that one frame's drain hides behind the other's reads.
// Every band leaves with its own record of context, half-iteration and
// profile fields, and iteration control's verdict either frees the context
// through eng_done or makes its next half-iteration ready.
module ekt_sequencer (
    clk,
    rst_n,
    slot_state,
    slot_desc,
    eng_take,
    eng_take_ctx,
    eng_take_slot,
    eng_rd_en,
    eng_rd_slot,
    eng_rd_addr,
    eng_done,
    eng_done_slot,
    eng_done_half,
    eng_done_fail,
    busy,
    band_start,
    band_ctx,
    band_slot,
    band_half,
    band_row,
    band_index,
    band_last,
    band_code,
    band_short,
    band_whole,
    band_thr,
    band_beta,
    band_seq,
    band_adapt,
    band_limit,
    band_et,
    read_first,
    read_last,
    read_word,
    dec_valid,
    dec_ctx,
    dec_stop,
    dec_half,
    dec_fail
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer NSLOT = `EKT_NSLOT;
  localparam integer SLOT_IDX_W = `EKT_SLOT_IDX_W;
  localparam integer STATE_W = `EKT_SLOT_W;
  localparam integer SEQ_W = `EKT_SEQ_W;
  localparam integer HALF_W = `EKT_HALF_W;
  localparam integer WAIT_W = $clog2(BAND_CYCLES);
  localparam [TILE_W-1:0] LAST_TILE = {TILE_W{1'b1}};
  localparam integer BAND_WAIT_VALUE = BAND_CYCLES - 1;
  localparam [WAIT_W-1:0] BAND_WAIT = BAND_WAIT_VALUE[WAIT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [NSLOT*STATE_W-1:0] slot_state;
  input wire [NSLOT*DESC_W-1:0] slot_desc;

  output wire eng_take;
  output wire eng_take_ctx;
  output wire [SLOT_IDX_W-1:0] eng_take_slot;
  output wire eng_rd_en;
  output wire [SLOT_IDX_W-1:0] eng_rd_slot;
  output wire [ADDR_W-1:0] eng_rd_addr;
  output wire eng_done;
  output wire [SLOT_IDX_W-1:0] eng_done_slot;
  output wire [HALF_W-1:0] eng_done_half;
  output wire eng_done_fail;
  output wire busy;

  output wire band_start;
  output wire band_ctx;
  output wire [SLOT_IDX_W-1:0] band_slot;
  output wire [HALF_W-1:0] band_half;
  output wire band_row;
  output wire [TILE_W-1:0] band_index;
  output wire band_last;
  output wire [`EKT_CODE_W-1:0] band_code;
  output wire [`EKT_SHORT_W-1:0] band_short;
  output wire [`EKT_SHORT_W-1:0] band_whole;
  output wire [THR_W-1:0] band_thr;
  output wire [BETA_W-1:0] band_beta;
  output wire [SEQ_W-1:0] band_seq;
  output wire band_adapt;
  output wire [`EKT_LIMIT_W-1:0] band_limit;
  output wire band_et;
  output wire read_first;
  output wire read_last;
  output wire [TILE_W-1:0] read_word;

  input wire dec_valid;
  input wire dec_ctx;
  input wire dec_stop;
  input wire [HALF_W-1:0] dec_half;
  input wire dec_fail;

  // Contexts
  reg  [           1:0] ctx_active_reg;
  reg  [           1:0] ctx_ready_reg;
  reg  [SLOT_IDX_W-1:0] ctx_slot_reg   [      0:1];
  reg  [    HALF_W-1:0] ctx_half_reg   [      0:1];

  // Oldest READY slot
  wire [     NSLOT-1:0] slot_ready;
  wire [     NSLOT-1:0] slot_oldest;
  wire [     SEQ_W-1:0] slot_seq       [0:NSLOT-1];

  genvar s;
  generate
    for (s = 0; s < NSLOT; s = s + 1) begin : g_slot
      assign slot_ready[s] = (slot_state[s*STATE_W+:STATE_W] == `EKT_SLOT_READY);
      assign slot_seq[s]   = slot_desc[s*DESC_W+DS_SEQ_LSB+:SEQ_W];
    end
  endgenerate

  // Slot a is ahead of slot b when b's sequence number is 1 to 127 later
  function automatic ahead;
    input [SEQ_W-1:0] seq_a;
    input [SEQ_W-1:0] seq_b;
    input lower_index;
    reg [SEQ_W-1:0] distance;
    begin
      distance = seq_b - seq_a;
      ahead = (distance == {SEQ_W{1'b0}}) ? lower_index : !distance[SEQ_W-1];
    end
  endfunction

  assign slot_oldest[0] = slot_ready[0] && (!slot_ready[1] || ahead(
      slot_seq[0], slot_seq[1], 1'b1
  )) && (!slot_ready[2] || ahead(
      slot_seq[0], slot_seq[2], 1'b1
  ));
  assign slot_oldest[1] = slot_ready[1] && (!slot_ready[0] || ahead(
      slot_seq[1], slot_seq[0], 1'b0
  )) && (!slot_ready[2] || ahead(
      slot_seq[1], slot_seq[2], 1'b1
  ));
  assign slot_oldest[2] = slot_ready[2] && (!slot_ready[0] || ahead(
      slot_seq[2], slot_seq[0], 1'b0
  )) && (!slot_ready[1] || ahead(
      slot_seq[2], slot_seq[1], 1'b0
  ));

  wire [SLOT_IDX_W-1:0] take_slot;
  wire                  take_ctx;
  wire                  take_now;

  // The take leaves in the cycle it is decided, so it always names the slot
  // that is oldest in the frame store's current state
  assign take_slot = slot_oldest[0] ? 2'd0 : (slot_oldest[1] ? 2'd1 : 2'd2);
  assign take_ctx  = ctx_active_reg[0];
  assign take_now  = rst_n && (|slot_oldest) && !(&ctx_active_reg);

  // Issue arbitration
  reg               issuing_reg;
  reg               issue_ctx_reg;
  reg               last_ctx_reg;
  reg  [TILE_W-1:0] next_band_reg;
  reg  [WAIT_W-1:0] band_wait_reg;
  wire              slot_open;
  wire              other_ready;
  wire              pick_ctx;
  wire              new_half;
  wire              start_now;
  wire              start_ctx;
  wire [TILE_W-1:0] start_index;

  assign slot_open   = (band_wait_reg == {WAIT_W{1'b0}});
  assign other_ready = ctx_ready_reg[!last_ctx_reg];
  assign pick_ctx    = other_ready ? !last_ctx_reg : last_ctx_reg;
  assign new_half    = slot_open && !issuing_reg && (|ctx_ready_reg);
  assign start_now   = slot_open && (issuing_reg || (|ctx_ready_reg));
  assign start_ctx   = issuing_reg ? issue_ctx_reg : pick_ctx;
  assign start_index = issuing_reg ? next_band_reg : {TILE_W{1'b0}};

  // Profile fields of the starting band
  wire [SLOT_IDX_W-1:0] start_slot;
  wire [    HALF_W-1:0] start_half;
  wire [    DESC_W-1:0] start_desc;
  wire [           3:0] beta_entry;
  wire                  start_row;

  assign start_slot = ctx_slot_reg[start_ctx];
  assign start_half = ctx_half_reg[start_ctx];
  assign start_desc = slot_desc[start_slot*DESC_W+:DESC_W];
  assign start_row  = start_half[0];

  assign beta_entry = start_half[3:0] - 4'd1;

  reg                    band_start_reg;
  reg                    band_ctx_reg;
  reg [  SLOT_IDX_W-1:0] band_slot_reg;
  reg [      HALF_W-1:0] band_half_reg;
  reg                    band_row_reg;
  reg [      TILE_W-1:0] band_index_reg;
  reg                    band_last_reg;
  reg [ `EKT_CODE_W-1:0] band_code_reg;
  reg [`EKT_SHORT_W-1:0] band_short_reg;
  reg [`EKT_SHORT_W-1:0] band_whole_reg;
  reg [       THR_W-1:0] band_thr_reg;
  reg [      BETA_W-1:0] band_beta_reg;
  reg [       SEQ_W-1:0] band_seq_reg;
  reg                    band_adapt_reg;
  reg [`EKT_LIMIT_W-1:0] band_limit_reg;
  reg                    band_et_reg;
  reg                    read_valid_reg;
  reg [      TILE_W-1:0] read_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issuing_reg    <= 1'b0;
      issue_ctx_reg  <= 1'b0;
      last_ctx_reg   <= 1'b1;
      next_band_reg  <= {TILE_W{1'b0}};
      band_wait_reg  <= {WAIT_W{1'b0}};
      band_start_reg <= 1'b0;
      read_valid_reg <= 1'b0;
      read_word_reg  <= {TILE_W{1'b0}};
    end else begin
      band_start_reg <= start_now;
      if (start_now) begin
        issuing_reg    <= (start_index != LAST_TILE);
        issue_ctx_reg  <= start_ctx;
        next_band_reg  <= start_index + 1'b1;
        band_wait_reg  <= BAND_WAIT;
        read_valid_reg <= 1'b1;
        read_word_reg  <= {TILE_W{1'b0}};
        if (new_half) begin
          last_ctx_reg <= start_ctx;
        end
      end else begin
        if (!slot_open) begin
          band_wait_reg <= band_wait_reg - 1'b1;
        end
        if (read_valid_reg && (read_word_reg != LAST_TILE)) begin
          read_word_reg <= read_word_reg + 1'b1;
        end else begin
          read_valid_reg <= 1'b0;
        end
      end
    end
  end

  // Band record, held until the next band starts
  always @(posedge clk) begin
    if (start_now) begin
      band_ctx_reg <= start_ctx;
      band_slot_reg <= start_slot;
      band_half_reg <= start_half;
      band_row_reg <= start_row;
      band_index_reg <= start_index;
      band_last_reg <= (start_index == LAST_TILE);
      band_code_reg <= start_desc[DS_PROFILE_LSB+PF_CODE_LSB+:`EKT_CODE_W];
      band_short_reg <= start_row ? start_desc[DS_PROFILE_LSB+PF_SCOL_LSB+:`EKT_SHORT_W]
                                  : start_desc[DS_PROFILE_LSB+PF_SROW_LSB+:`EKT_SHORT_W];
      band_whole_reg <= start_row ? start_desc[DS_PROFILE_LSB+PF_SROW_LSB+:`EKT_SHORT_W]
                                  : start_desc[DS_PROFILE_LSB+PF_SCOL_LSB+:`EKT_SHORT_W];
      band_thr_reg <= start_desc[DS_PROFILE_LSB+PF_THR_LSB+:THR_W];
      band_beta_reg <= start_desc[DS_PROFILE_LSB+PF_BETA_LSB+beta_entry*BETA_W+:BETA_W];
      band_seq_reg <= start_desc[DS_SEQ_LSB+:SEQ_W];
      band_adapt_reg <= start_desc[DS_PROFILE_LSB+PF_ADAPT_BIT];
      band_limit_reg <= start_desc[DS_PROFILE_LSB+PF_LIMIT_LSB+:`EKT_LIMIT_W];
      band_et_reg <= start_desc[DS_PROFILE_LSB+PF_ET_BIT];
    end
  end

  // Context updates
  reg                      done_reg;
  reg     [SLOT_IDX_W-1:0] done_slot_reg;
  reg     [    HALF_W-1:0] done_half_reg;
  reg                      done_fail_reg;
  integer                  c;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_active_reg <= 2'b00;
      ctx_ready_reg  <= 2'b00;
      done_reg       <= 1'b0;
      done_slot_reg  <= {SLOT_IDX_W{1'b0}};
      done_half_reg  <= {HALF_W{1'b0}};
      done_fail_reg  <= 1'b0;
      for (c = 0; c < 2; c = c + 1) begin
        ctx_slot_reg[c] <= {SLOT_IDX_W{1'b0}};
        ctx_half_reg[c] <= {HALF_W{1'b0}};
      end
    end else begin
      done_reg <= dec_valid && dec_stop;
      if (take_now) begin
        ctx_active_reg[take_ctx] <= 1'b1;
        ctx_ready_reg[take_ctx]  <= 1'b1;
        ctx_slot_reg[take_ctx]   <= take_slot;
        ctx_half_reg[take_ctx]   <= {{(HALF_W - 1) {1'b0}}, 1'b1};
      end
      if (new_half) begin
        ctx_ready_reg[start_ctx] <= 1'b0;
      end
      if (dec_valid) begin
        if (dec_stop) begin
          ctx_active_reg[dec_ctx] <= 1'b0;
          done_slot_reg           <= ctx_slot_reg[dec_ctx];
          done_half_reg           <= dec_half;
          done_fail_reg           <= dec_fail;
        end else begin
          ctx_ready_reg[dec_ctx] <= 1'b1;
          ctx_half_reg[dec_ctx]  <= dec_half + 1'b1;
        end
      end
    end
  end

  assign eng_take = take_now;
  assign eng_take_ctx = take_ctx;
  assign eng_take_slot = take_slot;
  assign eng_rd_en = read_valid_reg;
  assign eng_rd_slot = band_slot_reg;
  assign eng_rd_addr   = band_row_reg ? {band_index_reg, read_word_reg} : {read_word_reg, band_index_reg};
  assign eng_done = done_reg;
  assign eng_done_slot = done_slot_reg;
  assign eng_done_half = done_half_reg;
  assign eng_done_fail = done_fail_reg;
  assign busy = (|ctx_active_reg) || done_reg;

  assign band_start = band_start_reg;
  assign band_ctx = band_ctx_reg;
  assign band_slot = band_slot_reg;
  assign band_half = band_half_reg;
  assign band_row = band_row_reg;
  assign band_index = band_index_reg;
  assign band_last = band_last_reg;
  assign band_code = band_code_reg;
  assign band_short = band_short_reg;
  assign band_whole = band_whole_reg;
  assign band_thr = band_thr_reg;
  assign band_beta = band_beta_reg;
  assign band_seq = band_seq_reg;
  assign band_adapt = band_adapt_reg;
  assign band_limit = band_limit_reg;
  assign band_et = band_et_reg;
  assign read_first = read_valid_reg && (read_word_reg == {TILE_W{1'b0}});
  assign read_last = read_valid_reg && (read_word_reg == LAST_TILE);
  assign read_word = read_word_reg;

endmodule
