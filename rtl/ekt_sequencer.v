// Context and band sequencer of one engine
`include "ekt_defs.vh"

// Two contexts each hold one DECODING frame. A free context takes the
// oldest READY slot, and the sequencer issues one pass at a time, one tile
// word a cycle and one band every BAND_CYCLES, alternating between the
// contexts so that one frame's drain hides behind the other's reads. A square
// frame alternates row and column passes, a 3D frame runs X, Y and Z passes,
// and every band leaves with its own record of context, pass and profile
// fields. Iteration control's verdict either frees the context through
// eng_done or makes its next pass ready.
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
    ctx_cube,
    band_start,
    band_ctx,
    band_slot,
    band_half,
    band_pass,
    band_cube,
    band_index,
    band_last,
    band_span,
    band_comp,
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
  parameter integer WRITE_LAT = 1;

  `include "ekt_params.vh"

  localparam integer NSLOT = `EKT_NSLOT;
  localparam integer SLOT_IDX_W = `EKT_SLOT_IDX_W;
  localparam integer STATE_W = `EKT_SLOT_W;
  localparam integer SEQ_W = `EKT_SEQ_W;
  localparam integer HALF_W = `EKT_HALF_W;
  localparam integer PASS_W = `EKT_PASS_W;
  localparam integer COMP_W = `EKT_COMP_W;
  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer LINE_W = `EKT_POS_W;
  localparam integer LANE_W = $clog2(MPAR);

  // Z band period. A Z pass reads tile (I, J) again TILES3^2 bands later, and
  // by then the band before must have written it back, WRITE_LAT cycles
  // after its read. Only at m = 16 does this stretch the period beyond 16.
  localparam integer Z_REVISIT = TILES3 * TILES3;
  localparam integer Z_GAP = (WRITE_LAT + Z_REVISIT) / Z_REVISIT;
  localparam integer Z_READS_CYCLES = (BAND_CYCLES > `EKT_NZ) ? BAND_CYCLES : `EKT_NZ;
  localparam integer Z_CYCLES = (Z_GAP > Z_READS_CYCLES) ? Z_GAP : Z_READS_CYCLES;

  localparam integer WAIT_W = $clog2(Z_CYCLES);
  localparam integer BAND_WAIT_VALUE = BAND_CYCLES - 1;
  localparam integer Z_WAIT_VALUE = Z_CYCLES - 1;
  localparam [WAIT_W-1:0] BAND_WAIT = BAND_WAIT_VALUE[WAIT_W-1:0];
  localparam [WAIT_W-1:0] Z_WAIT = Z_WAIT_VALUE[WAIT_W-1:0];

  // A band other than a Z band reaches the lanes RCV_LATE cycles late, so a Z
  // band after it waits until its own first replay word cannot overtake.
  localparam integer LATE_WAIT_VALUE = (RCV_LATE > 0) ? BAND_READS - 1 : 0;
  localparam [WAIT_W-1:0] LATE_WAIT = LATE_WAIT_VALUE[WAIT_W-1:0];

  // Last band index and last read count of each pass kind
  localparam integer LAST_SQUARE_VALUE = TILES - 1;
  localparam integer LAST_XY_VALUE = BANDS_XY - 1;
  localparam integer LAST_Z_VALUE = BANDS_Z - 1;
  localparam integer SPAN_XY_VALUE = TILES3 - 1;
  localparam integer SPAN_Z_VALUE = `EKT_NZ - 1;
  localparam [BAND_W-1:0] LAST_SQUARE = LAST_SQUARE_VALUE[BAND_W-1:0];
  localparam [BAND_W-1:0] LAST_XY = LAST_XY_VALUE[BAND_W-1:0];
  localparam [BAND_W-1:0] LAST_Z = LAST_Z_VALUE[BAND_W-1:0];
  localparam [READ_W-1:0] SPAN_SQUARE = LAST_SQUARE_VALUE[READ_W-1:0];
  localparam [READ_W-1:0] SPAN_XY = SPAN_XY_VALUE[READ_W-1:0];
  localparam [READ_W-1:0] SPAN_Z = SPAN_Z_VALUE[READ_W-1:0];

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
  output wire [1:0] ctx_cube;

  output wire band_start;
  output wire band_ctx;
  output wire [SLOT_IDX_W-1:0] band_slot;
  output wire [HALF_W-1:0] band_half;
  output wire [PASS_W-1:0] band_pass;
  output wire band_cube;
  output wire [BAND_W-1:0] band_index;
  output wire band_last;
  output wire [READ_W-1:0] band_span;
  output wire [COMP_W-1:0] band_comp;
  output wire [SHORT_W-1:0] band_short;
  output wire [MPAR-1:0] band_whole;
  output wire [THR_W-1:0] band_thr;
  output wire [BETA_W-1:0] band_beta;
  output wire [SEQ_W-1:0] band_seq;
  output wire band_adapt;
  output wire [`EKT_LIMIT_W-1:0] band_limit;
  output wire band_et;
  output wire read_first;
  output wire read_last;
  output wire [READ_W-1:0] read_word;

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
  reg  [    PASS_W-1:0] ctx_pass_reg   [      0:1];
  reg  [           1:0] ctx_cube_reg;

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

  wire [`EKT_CODE_W-1:0] take_code;
  wire                   take_cube;

  assign take_code = slot_desc[take_slot*DESC_W+DS_PROFILE_LSB+PF_CODE_LSB+:`EKT_CODE_W];
  assign take_cube = (take_code == `EKT_CODE_3D);

  // Issue arbitration
  reg               issuing_reg;
  reg               issue_ctx_reg;
  reg               last_ctx_reg;
  reg  [BAND_W-1:0] next_band_reg;
  reg  [WAIT_W-1:0] band_wait_reg;
  reg  [WAIT_W-1:0] late_wait_reg;
  wire              start_z;
  wire              late_open;
  wire              slot_open;
  wire              other_ready;
  wire              pick_ctx;
  wire              new_half;
  wire              start_now;
  wire              start_ctx;
  wire [BAND_W-1:0] start_index;

  assign late_open   = (RCV_LATE == 0) || !start_z || (late_wait_reg == {WAIT_W{1'b0}});
  assign slot_open   = (band_wait_reg == {WAIT_W{1'b0}}) && late_open;
  assign other_ready = ctx_ready_reg[!last_ctx_reg];
  assign pick_ctx    = other_ready ? !last_ctx_reg : last_ctx_reg;
  assign new_half    = slot_open && !issuing_reg && (|ctx_ready_reg);
  assign start_now   = slot_open && (issuing_reg || (|ctx_ready_reg));
  assign start_ctx   = issuing_reg ? issue_ctx_reg : pick_ctx;
  assign start_index = issuing_reg ? next_band_reg : {BAND_W{1'b0}};

  // Profile fields of the starting band
  wire [SLOT_IDX_W-1:0] start_slot;
  wire [    HALF_W-1:0] start_half;
  wire [    DESC_W-1:0] start_desc;
  wire [           3:0] beta_entry;
  wire [    PASS_W-1:0] start_pass;
  wire                  start_cube;
  wire [    BAND_W-1:0] start_last_index;
  wire [    READ_W-1:0] start_span;
  wire [    COMP_W-1:0] start_comp;
  wire [   SHORT_W-1:0] short_rows;
  wire [   SHORT_W-1:0] short_cols;
  wire [   SHORT_W-1:0] start_short;

  assign start_slot = ctx_slot_reg[start_ctx];
  assign start_half = ctx_half_reg[start_ctx];
  assign start_desc = slot_desc[start_slot*DESC_W+:DESC_W];
  assign start_pass = ctx_pass_reg[start_ctx];
  assign start_cube = ctx_cube_reg[start_ctx];

  assign beta_entry = start_half[3:0] - 4'd1;

  // Pass shape
  assign start_last_index = !start_cube ? LAST_SQUARE
      : (start_pass == `EKT_PASS_Z) ? LAST_Z : LAST_XY;
  assign start_z = start_cube && (start_pass == `EKT_PASS_Z);
  assign start_span = !start_cube ? SPAN_SQUARE : start_z ? SPAN_Z : SPAN_XY;
  assign start_comp = !start_cube ? {1'b0, start_desc[DS_PROFILE_LSB+PF_CODE_LSB+:`EKT_CODE_W]}
      : (start_pass == `EKT_PASS_Z) ? `EKT_COMP_Z : `EKT_COMP_X;

  // Shortening: rows and X lines lose s_c (s_x) leading positions, columns
  // and Y lines s_r (s_y), and Z lines none
  assign short_rows = start_desc[DS_PROFILE_LSB+PF_SROW_LSB+:SHORT_W];
  assign short_cols = start_desc[DS_PROFILE_LSB+PF_SCOL_LSB+:SHORT_W];
  assign start_short = (start_pass == `EKT_PASS_ROW) ? short_cols
      : (start_pass == `EKT_PASS_COL) ? short_rows : {SHORT_W{1'b0}};

  // Lines shortened throughout. A row band or X band is shortened by the
  // leading rows, a column band or Y band by the leading columns, and a Z
  // band's line (x, y) by either.
  wire [MPAR-1:0] start_whole;

  genvar lane;
  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_whole
      localparam integer LANE = lane;
      wire [LINE_W-1:0] line_square;
      wire [LINE_W-1:0] line_cube;
      wire [LINE_W-1:0] line;
      wire [LINE_W-1:0] line_z_row;
      wire              whole_z;

      assign line_square = {start_index[TILE_W-1:0], LANE[LANE_W-1:0]};
      assign line_cube = {
        {(LINE_W - TILE3_W - LANE_W) {1'b0}}, start_index[TILE3_W-1:0], LANE[LANE_W-1:0]
      };
      assign line = start_cube ? line_cube : line_square;
      assign line_z_row = {
        {(LINE_W - TILE3_W - LANE_W) {1'b0}},
        start_index[TILE3_W+:TILE3_W],
        start_index[2*TILE3_W+:LANE_W]
      };
      assign whole_z = ({1'b0, line} < {2'b00, short_cols})
          || ({1'b0, line_z_row} < {2'b00, short_rows});
      assign start_whole[lane] = (start_pass == `EKT_PASS_ROW) ? ({1'b0, line} < {2'b00, short_rows})
          : (start_pass == `EKT_PASS_COL) ? ({1'b0, line} < {2'b00, short_cols}) : whole_z;
    end
  endgenerate

  reg                    band_start_reg;
  reg                    band_ctx_reg;
  reg [  SLOT_IDX_W-1:0] band_slot_reg;
  reg [      HALF_W-1:0] band_half_reg;
  reg [      PASS_W-1:0] band_pass_reg;
  reg                    band_cube_reg;
  reg [      BAND_W-1:0] band_index_reg;
  reg                    band_last_reg;
  reg [      READ_W-1:0] band_span_reg;
  reg [      COMP_W-1:0] band_comp_reg;
  reg [     SHORT_W-1:0] band_short_reg;
  reg [        MPAR-1:0] band_whole_reg;
  reg [       THR_W-1:0] band_thr_reg;
  reg [      BETA_W-1:0] band_beta_reg;
  reg [       SEQ_W-1:0] band_seq_reg;
  reg                    band_adapt_reg;
  reg [`EKT_LIMIT_W-1:0] band_limit_reg;
  reg                    band_et_reg;
  reg                    read_valid_reg;
  reg [      READ_W-1:0] read_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issuing_reg    <= 1'b0;
      issue_ctx_reg  <= 1'b0;
      last_ctx_reg   <= 1'b1;
      next_band_reg  <= {BAND_W{1'b0}};
      band_wait_reg  <= {WAIT_W{1'b0}};
      late_wait_reg  <= {WAIT_W{1'b0}};
      band_start_reg <= 1'b0;
      read_valid_reg <= 1'b0;
      read_word_reg  <= {READ_W{1'b0}};
    end else begin
      band_start_reg <= start_now;
      if (start_now) begin
        issuing_reg    <= (start_index != start_last_index);
        issue_ctx_reg  <= start_ctx;
        next_band_reg  <= start_index + 1'b1;
        band_wait_reg  <= start_z ? Z_WAIT : BAND_WAIT;
        late_wait_reg  <= start_z ? {WAIT_W{1'b0}} : LATE_WAIT;
        read_valid_reg <= 1'b1;
        read_word_reg  <= {READ_W{1'b0}};
        if (new_half) begin
          last_ctx_reg <= start_ctx;
        end
      end else begin
        if (band_wait_reg != {WAIT_W{1'b0}}) begin
          band_wait_reg <= band_wait_reg - 1'b1;
        end
        if (late_wait_reg != {WAIT_W{1'b0}}) begin
          late_wait_reg <= late_wait_reg - 1'b1;
        end
        if (read_valid_reg && (read_word_reg != band_span_reg)) begin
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
      band_pass_reg <= start_pass;
      band_cube_reg <= start_cube;
      band_index_reg <= start_index;
      band_last_reg <= (start_index == start_last_index);
      band_span_reg <= start_span;
      band_comp_reg <= start_comp;
      band_short_reg <= start_short;
      band_whole_reg <= start_whole;
      band_thr_reg <= start_desc[DS_PROFILE_LSB+PF_THR_LSB+:THR_W];
      band_beta_reg <= start_desc[DS_PROFILE_LSB+PF_BETA_LSB+beta_entry*BETA_W+:BETA_W];
      band_seq_reg <= start_desc[DS_SEQ_LSB+:SEQ_W];
      band_adapt_reg <= start_desc[DS_PROFILE_LSB+PF_ADAPT_BIT];
      band_limit_reg <= start_desc[DS_PROFILE_LSB+PF_LIMIT_LSB+:`EKT_LIMIT_W];
      band_et_reg <= start_desc[DS_PROFILE_LSB+PF_ET_BIT];
    end
  end

  // Pass order: rows and columns alternate, X, Y and Z rotate
  wire [PASS_W-1:0] next_pass[0:1];

  genvar ctx_index;
  generate
    for (ctx_index = 0; ctx_index < 2; ctx_index = ctx_index + 1) begin : g_next_pass
      assign next_pass[ctx_index] = (ctx_pass_reg[ctx_index] == `EKT_PASS_ROW) ?
          `EKT_PASS_COL
          : (ctx_cube_reg[ctx_index] && (ctx_pass_reg[ctx_index] == `EKT_PASS_COL)) ?
          `EKT_PASS_Z
          : `EKT_PASS_ROW;
    end
  endgenerate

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
        ctx_pass_reg[c] <= `EKT_PASS_ROW;
      end
      ctx_cube_reg <= 2'b00;
    end else begin
      done_reg <= dec_valid && dec_stop;
      if (take_now) begin
        ctx_active_reg[take_ctx] <= 1'b1;
        ctx_ready_reg[take_ctx]  <= 1'b1;
        ctx_slot_reg[take_ctx]   <= take_slot;
        ctx_half_reg[take_ctx]   <= {{(HALF_W - 1) {1'b0}}, 1'b1};
        ctx_pass_reg[take_ctx]   <= `EKT_PASS_ROW;
        ctx_cube_reg[take_ctx]   <= take_cube;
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
          ctx_pass_reg[dec_ctx]  <= next_pass[dec_ctx];
        end
      end
    end
  end

  // Read address of the band's current read
  ekt_band_addr #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_band_addr (
      .pass (band_pass_reg),
      .cube (band_cube_reg),
      .index(band_index_reg),
      .word (read_word_reg),
      .addr (eng_rd_addr)
  );

  assign eng_take = take_now;
  assign eng_take_ctx = take_ctx;
  assign eng_take_slot = take_slot;
  assign eng_rd_en = read_valid_reg;
  assign eng_rd_slot = band_slot_reg;
  assign eng_done = done_reg;
  assign eng_done_slot = done_slot_reg;
  assign eng_done_half = done_half_reg;
  assign eng_done_fail = done_fail_reg;
  assign busy = (|ctx_active_reg) || done_reg;
  assign ctx_cube = ctx_cube_reg;

  assign band_start = band_start_reg;
  assign band_ctx = band_ctx_reg;
  assign band_slot = band_slot_reg;
  assign band_half = band_half_reg;
  assign band_pass = band_pass_reg;
  assign band_cube = band_cube_reg;
  assign band_index = band_index_reg;
  assign band_last = band_last_reg;
  assign band_span = band_span_reg;
  assign band_comp = band_comp_reg;
  assign band_short = band_short_reg;
  assign band_whole = band_whole_reg;
  assign band_thr = band_thr_reg;
  assign band_beta = band_beta_reg;
  assign band_seq = band_seq_reg;
  assign band_adapt = band_adapt_reg;
  assign band_limit = band_limit_reg;
  assign band_et = band_et_reg;
  assign read_first = read_valid_reg && (read_word_reg == {READ_W{1'b0}});
  assign read_last = read_valid_reg && (read_word_reg == band_span_reg);
  assign read_word = read_word_reg;

endmodule
