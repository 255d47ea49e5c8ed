`include "ekt_defs.vh"

// Output side of the decoder. We wait for the slot at the head of the order
// FIFO to be DONE, take it with a copy of its descriptor, and read it band by
// band. Every word adds to the corrected-bit count, and the D bits of bands
// holding information rows go to a double-buffered band buffer, from which
// an extractor packs them into output beats, one chunk of one row a cycle
// below m = 16 and a whole beat across row ends at m = 16.
// A 3D frame is read in the same address order, as m rows of one plane a
// band, and its rows take the low 32 bits of the buffer rows. Beats of both
// streams share one output queue, and only its head is offered, on the
// stream its port bit names.
module ekt_egress #(
    parameter integer NENG = 4,
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    order_valid,
    order_data,
    order_pop,
    slot_state,
    slot_desc,
    egr_rd_data,
    egr_take,
    egr_take_slot,
    egr_rd_en,
    egr_rd_slot,
    egr_rd_addr,
    egr_free,
    egr_free_slot,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
    m_axis_tuser,
    m_soft_axis_tvalid,
    m_soft_axis_tready,
    m_soft_axis_tdata,
    m_soft_axis_tlast,
    m_soft_axis_tuser,
    frame_event,
    frame_half,
    frame_fail,
    frame_lenerr,
    busy
);

  `include "ekt_params.vh"

  localparam integer ENG_W = `EKT_ENG_W;

  input wire clk;
  input wire rst_n;

  input wire order_valid;
  input wire [ENG_W+`EKT_SLOT_IDX_W-1:0] order_data;
  output wire order_pop;

  input wire [NENG*3*`EKT_SLOT_W-1:0] slot_state;
  // Egress takes only the descriptor fields it reports.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NENG*3*DESC_W-1:0] slot_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NENG*WORD_W-1:0] egr_rd_data;

  output wire [NENG-1:0] egr_take;
  output wire [`EKT_SLOT_IDX_W-1:0] egr_take_slot;
  output wire [NENG-1:0] egr_rd_en;
  output wire [`EKT_SLOT_IDX_W-1:0] egr_rd_slot;
  output wire [ADDR_W-1:0] egr_rd_addr;
  output wire [NENG-1:0] egr_free;
  output wire [`EKT_SLOT_IDX_W-1:0] egr_free_slot;

  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [OUT_W-1:0] m_axis_tdata;
  output wire m_axis_tlast;
  output wire [`EKT_ST_W-1:0] m_axis_tuser;

  output wire m_soft_axis_tvalid;
  input wire m_soft_axis_tready;
  output wire [SOFT_W-1:0] m_soft_axis_tdata;
  output wire m_soft_axis_tlast;
  output wire [`EKT_ST_W-1:0] m_soft_axis_tuser;

  output wire frame_event;
  output wire [`EKT_HALF_W-1:0] frame_half;
  output wire frame_fail;
  output wire frame_lenerr;
  output wire busy;

  localparam integer ENG_MAX = 4;
  localparam integer SIDX_W = `EKT_SLOT_IDX_W;
  localparam integer SLOT_W = `EKT_SLOT_W;
  localparam integer LOG2M = $clog2(MPAR);
  localparam integer TILE_SAMPLES = MPAR * MPAR;
  localparam integer CORR_W = `EKT_ST_CORR_W;
  localparam integer ROWCOUNT_W = LOG2M + 1;
  localparam integer ENTRY_LAST_BIT = SOFT_W;
  localparam integer ENTRY_USER_LSB = SOFT_W + 1;
  localparam integer ENTRY_PORT_BIT = SOFT_W + 1 + `EKT_ST_W;
  localparam integer FIFO_W = ENTRY_PORT_BIT + 1;
  localparam integer FIFO_DEPTH = (MPAR == 16) ? 5 : 4;
  localparam integer COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam [TILE_W-1:0] LAST_TILE = {TILE_W{1'b1}};
  localparam integer PLANE_W = ADDR_W - 2 * TILE3_W;
  localparam [PLANE_W-1:0] LAST_INFO_PLANE = 10;
  localparam [TILE3_W-1:0] LAST_TILE3 = {TILE3_W{1'b1}};
  localparam [LOG2M-1:0] LAST_ROW = {LOG2M{1'b1}};

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PREP = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;

  // Head of the order FIFO
  wire [ENG_W-1:0] head_eng = order_data[SIDX_W+:ENG_W];
  wire [SIDX_W-1:0] head_slot = order_data[SIDX_W-1:0];
  reg [ENG_MAX*3*SLOT_W-1:0] state_pad;
  reg [ENG_MAX*3*DESC_W-1:0] desc_pad;

  always @(*) begin
    state_pad = {ENG_MAX * 3 * SLOT_W{1'b0}};
    desc_pad = {ENG_MAX * 3 * DESC_W{1'b0}};
    state_pad[NENG*3*SLOT_W-1:0] = slot_state;
    desc_pad[NENG*3*DESC_W-1:0] = slot_desc;
  end

  wire [3:0] head_index = {head_eng, 2'b00} - {2'b00, head_eng} + {2'b00, head_slot};
  wire [SLOT_W-1:0] head_state = state_pad[head_index*SLOT_W+:SLOT_W];
  wire [DESC_W-1:0] head_desc = desc_pad[head_index*DESC_W+:DESC_W];

  reg [1:0] state_reg;
  reg head_ready_reg;
  wire take = (state_reg == ST_IDLE) && head_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_ready_reg <= 1'b0;
    end else begin
      head_ready_reg <= order_valid && (head_state == `EKT_SLOT_DONE) && !take;
    end
  end

  // Descriptor copy
  reg [ENG_W-1:0] eng_reg;
  reg [SIDX_W-1:0] slot_reg;
  reg [`EKT_CODE_W-1:0] code_reg;
  reg [`EKT_SHORT_W-1:0] srow_reg;
  reg [`EKT_SHORT_W-1:0] scol_reg;
  reg [`EKT_PROF_W-1:0] pidx_reg;
  reg lenerr_reg;
  reg fail_reg;
  reg [`EKT_HALF_W-1:0] half_reg;
  reg export_reg;

  always @(posedge clk) begin
    if (take) begin
      eng_reg <= head_eng;
      slot_reg <= head_slot;
      code_reg <= head_desc[DS_PROFILE_LSB+PF_CODE_LSB+:`EKT_CODE_W];
      srow_reg <= head_desc[DS_PROFILE_LSB+PF_SROW_LSB+:`EKT_SHORT_W];
      scol_reg <= head_desc[DS_PROFILE_LSB+PF_SCOL_LSB+:`EKT_SHORT_W];
      pidx_reg <= head_desc[DS_PIDX_LSB+:`EKT_PROF_W];
      lenerr_reg <= head_desc[DS_LENERR_BIT];
      fail_reg <= head_desc[DS_FAIL_BIT];
      half_reg <= head_desc[DS_HALF_LSB+:`EKT_HALF_W];
    end
  end

  // EXPORT steers every enable below, so it is reset unlike the rest of the copy
  always @(posedge clk) begin
    if (!rst_n) begin
      export_reg <= 1'b0;
    end else if (take) begin
      export_reg <= head_desc[DS_PROFILE_LSB+PF_EXPORT_BIT];
    end
  end

  // Frame geometry, prepared in the cycle after the take. A 3D frame uses
  // the same fields per plane, with 26 information rows and columns.
  wire cube = (code_reg == `EKT_CODE_3D);
  wire [6:0] k_value = cube ? 7'd26 : (code_reg == `EKT_CODE_T3) ? 7'd106 :
      (code_reg == `EKT_CODE_T2) ? 7'd113 : 7'd120;
  wire [6:0] k_last = k_value - 1'b1;
  wire [6:0] row_length = k_value - {1'b0, scol_reg};
  reg [TILE_W-1:0] band_lo_reg;
  reg [TILE_W-1:0] band_hi_reg;
  reg [LOG2M-1:0] row_lo_reg;
  reg [LOG2M-1:0] row_hi_reg;

  always @(posedge clk) begin
    if (state_reg == ST_PREP) begin
      band_lo_reg <= {1'b0, srow_reg[`EKT_SHORT_W-1:LOG2M]};
      band_hi_reg <= k_last[6:LOG2M];
      row_lo_reg  <= srow_reg[LOG2M-1:0];
      row_hi_reg  <= k_last[LOG2M-1:0];
    end
  end

  // Reader
  reg read_active_reg;
  reg [TILE_W-1:0] read_band_reg;
  reg [TILE_W-1:0] read_word_reg;
  reg read_half_reg;
  reg [1:0] full_reg;
  reg [TILE_W-1:0] half_band_reg[0:1];
  reg [1:0] half_final_reg;

  // Band fields of the address read. A 3D address is {plane, band of the
  // plane, word of the band}, so both codes read the slot in address order.
  wire [ADDR_W-1:0] read_address = {read_band_reg, read_word_reg};
  wire [TILE3_W-1:0] cube_word = read_address[0+:TILE3_W];
  wire [TILE3_W-1:0] cube_band = read_address[TILE3_W+:TILE3_W];
  wire [PLANE_W-1:0] cube_plane = read_address[ADDR_W-1-:PLANE_W];
  wire [TILE_W-1:0] read_key = cube ? {{(TILE_W - TILE3_W) {1'b0}}, cube_band} : read_band_reg;
  wire [TILE_W-1:0] read_column = cube ? {{(TILE_W - TILE3_W) {1'b0}}, cube_word} : read_word_reg;
  wire read_band_first = cube ? (cube_word == {TILE3_W{1'b0}}) : (read_word_reg == {TILE_W{1'b0}});
  wire read_band_end = cube ? (cube_word == LAST_TILE3) : (read_word_reg == LAST_TILE);
  wire read_plane_info = !cube || (cube_plane <= LAST_INFO_PLANE);
  wire read_final = !cube || (cube_plane == LAST_INFO_PLANE);

  wire read_info = (read_key >= band_lo_reg) && (read_key <= band_hi_reg) && read_plane_info;
  wire read_blocked;
  wire half_release;
  wire release_half;
  wire read_issue = read_active_reg && (!read_info || !read_blocked);
  wire read_last_word = (read_word_reg == LAST_TILE);
  wire read_last = read_last_word && (read_band_reg == LAST_TILE);

  always @(posedge clk) begin
    if (!rst_n) begin
      read_active_reg <= 1'b0;
      read_band_reg <= {TILE_W{1'b0}};
      read_word_reg <= {TILE_W{1'b0}};
      read_half_reg <= 1'b0;
      half_band_reg[0] <= {TILE_W{1'b0}};
      half_band_reg[1] <= {TILE_W{1'b0}};
      half_final_reg <= 2'b00;
    end else begin
      if (state_reg == ST_PREP) begin
        read_active_reg <= 1'b1;
        read_band_reg   <= {TILE_W{1'b0}};
        read_word_reg   <= {TILE_W{1'b0}};
      end else if (read_issue) begin
        read_word_reg <= read_word_reg + 1'b1;
        if (read_info && read_band_first) begin
          half_band_reg[read_half_reg]  <= read_key;
          half_final_reg[read_half_reg] <= read_final;
        end
        if (read_last_word) begin
          read_band_reg <= read_band_reg + 1'b1;
        end
        if (read_info && read_band_end) begin
          read_half_reg <= !read_half_reg;
        end
        if (read_last) begin
          read_active_reg <= 1'b0;
        end
      end
    end
  end

  // At m = 16 a 3D band is two reads, fewer than the read latency and
  // capture, so the reader would come back to a half before its full flag is
  // set. There a half is claimed from its last read until its release.
  generate
    if (MPAR == 16) begin : g_claim
      reg [1:0] claim_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          claim_reg <= 2'b00;
        end else begin
          if (read_issue && read_info && read_band_end) begin
            claim_reg[read_half_reg] <= 1'b1;
          end
          if (half_release) begin
            claim_reg[release_half] <= 1'b0;
          end
        end
      end

      assign read_blocked = claim_reg[read_half_reg];
    end else begin : g_full
      assign read_blocked = full_reg[read_half_reg];
    end
  endgenerate

  // Read port and the tags that wait for the data
  localparam integer TAG_W = 4 + TILE_W;
  localparam integer TAG_INFO = 0;
  localparam integer TAG_HALF = 1;
  localparam integer TAG_BAND_END = 2;
  localparam integer TAG_FRAME_END = 3;
  localparam integer TAG_WORD_LSB = 4;
  localparam integer RD_LAT = `EKT_RAM_RD_LAT;

  reg port_valid_reg;
  reg free_reg;
  reg [ADDR_W-1:0] port_addr_reg;
  reg [RD_LAT:0] tag_valid_reg;
  reg [TAG_W-1:0] tag_reg[0:RD_LAT];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_valid_reg <= 1'b0;
      tag_valid_reg  <= {(RD_LAT + 1) {1'b0}};
    end else begin
      port_valid_reg <= read_issue;
      tag_valid_reg  <= {tag_valid_reg[RD_LAT-1:0], read_issue};
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      port_addr_reg <= {read_band_reg, read_word_reg};
    end
    tag_reg[0] <= {read_column, read_last, read_info && read_band_end, read_half_reg, read_info};
    for (stage = 1; stage <= RD_LAT; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
  end

  genvar ge;
  generate
    for (ge = 0; ge < NENG; ge = ge + 1) begin : g_engine
      localparam [ENG_W-1:0] ENGINE = ge;
      assign egr_take[ge]  = take && (head_eng == ENGINE);
      assign egr_rd_en[ge] = port_valid_reg && (eng_reg == ENGINE);
      assign egr_free[ge]  = free_reg && (eng_reg == ENGINE);
    end
  endgenerate

  assign egr_take_slot = head_slot;
  assign egr_rd_slot = slot_reg;
  assign egr_rd_addr = port_addr_reg;
  assign egr_free_slot = slot_reg;
  assign order_pop = take;

  // Read word of the frame's engine, its D bits and R signs
  reg [ENG_MAX*WORD_W-1:0] word_pad;
  reg [TILE_SAMPLES-1:0] read_d;
  reg [TILE_SAMPLES-1:0] read_sign;
  wire [WORD_W-1:0] read_word = word_pad[eng_reg*WORD_W+:WORD_W];
  integer n;

  always @(*) begin
    word_pad = {ENG_MAX{{WORD_W{1'b0}}}};
    word_pad[NENG*WORD_W-1:0] = egr_rd_data;
  end

  always @(*) begin
    for (n = 0; n < TILE_SAMPLES; n = n + 1) begin
      read_d[n] = read_word[n*SAMPLE_W+SMP_D_BIT];
      read_sign[n] = read_word[n*SAMPLE_W+SMP_R_LSB+R_W-1];
    end
  end

  wire data_valid = tag_valid_reg[RD_LAT];
  wire [TAG_W-1:0] data_tag = tag_reg[RD_LAT];
  reg capture_valid_reg;
  reg [TAG_W-1:0] capture_tag_reg;
  reg [TILE_SAMPLES-1:0] capture_d_reg;
  reg [TILE_SAMPLES-1:0] capture_diff_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_valid_reg <= 1'b0;
    end else begin
      capture_valid_reg <= data_valid;
    end
  end

  always @(posedge clk) begin
    if (data_valid) begin
      capture_tag_reg  <= data_tag;
      capture_diff_reg <= read_d ^ read_sign;
    end
    if (data_valid && !export_reg) begin
      capture_d_reg <= read_d;
    end
  end

  wire capture_info = capture_valid_reg && capture_tag_reg[TAG_INFO];
  wire capture_half = capture_tag_reg[TAG_HALF];
  wire [TILE_W-1:0] capture_word = capture_tag_reg[TAG_WORD_LSB+:TILE_W];
  wire capture_band_end = capture_valid_reg && capture_tag_reg[TAG_BAND_END];
  wire capture_frame_end = capture_valid_reg && capture_tag_reg[TAG_FRAME_END];

  // Band buffer of D bits, one row of 128 per register
  reg [`EKT_N-1:0] dbuf_reg[0:2*MPAR-1];

  always @(posedge clk) begin : dbuf_write
    integer r;
    if (capture_info && !export_reg) begin
      for (r = 0; r < MPAR; r = r + 1) begin
        dbuf_reg[{
          capture_half, r[LOG2M-1:0]
        }][capture_word*MPAR+:MPAR] <= capture_d_reg[r*MPAR+:MPAR];
      end
    end
  end

  // Slot free once its last word is back
  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= 1'b0;
    end else begin
      free_reg <= capture_frame_end;
    end
  end

  // Corrected bits: row counts, word sum, frame total
  reg [ROWCOUNT_W-1:0] row_count_next[0:MPAR-1];
  reg [ROWCOUNT_W-1:0] row_count_reg[0:MPAR-1];
  reg [2*LOG2M:0] word_count_next;
  reg [2*LOG2M:0] word_count_reg;
  reg row_count_valid_reg;
  reg row_count_end_reg;
  reg word_count_valid_reg;
  reg word_count_end_reg;
  reg [CORR_W-1:0] corr_reg;
  reg corr_done_reg;
  integer c;

  always @(*) begin : corrected_sum
    integer r;
    for (r = 0; r < MPAR; r = r + 1) begin
      row_count_next[r] = {ROWCOUNT_W{1'b0}};
      for (c = 0; c < MPAR; c = c + 1) begin
        row_count_next[r] = row_count_next[r] + {{(ROWCOUNT_W - 1) {1'b0}}, capture_diff_reg[r*MPAR+c]};
      end
    end
    word_count_next = {(2 * LOG2M + 1) {1'b0}};
    for (r = 0; r < MPAR; r = r + 1) begin
      word_count_next = word_count_next + {{(2 * LOG2M + 1 - ROWCOUNT_W) {1'b0}}, row_count_reg[r]};
    end
  end

  always @(posedge clk) begin : corrected_register
    integer r;
    for (r = 0; r < MPAR; r = r + 1) begin
      row_count_reg[r] <= row_count_next[r];
    end
    word_count_reg <= word_count_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      row_count_valid_reg <= 1'b0;
      row_count_end_reg <= 1'b0;
      word_count_valid_reg <= 1'b0;
      word_count_end_reg <= 1'b0;
      corr_reg <= {CORR_W{1'b0}};
      corr_done_reg <= 1'b0;
    end else begin
      row_count_valid_reg <= capture_valid_reg;
      row_count_end_reg <= capture_frame_end;
      word_count_valid_reg <= row_count_valid_reg;
      word_count_end_reg <= row_count_end_reg;
      if (state_reg == ST_PREP) begin
        corr_reg <= {CORR_W{1'b0}};
        corr_done_reg <= 1'b0;
      end else begin
        if (word_count_valid_reg) begin
          corr_reg <= corr_reg + {{(CORR_W - 2 * LOG2M - 1) {1'b0}}, word_count_reg};
        end
        if (word_count_end_reg) begin
          corr_done_reg <= 1'b1;
        end
      end
    end
  end

  // Status of the TLAST beat
  wire [`EKT_ST_W-1:0] status;
  assign status[`EKT_ST_HALF_LSB+:`EKT_HALF_W] = half_reg;
  assign status[`EKT_ST_CORR_LSB+:CORR_W] = corr_reg;
  assign status[`EKT_ST_FAIL_BIT] = fail_reg;
  assign status[`EKT_ST_LENERR_BIT] = lenerr_reg;
  assign status[`EKT_ST_PROF_LSB+:`EKT_PROF_W] = pidx_reg;
  assign status[`EKT_ST_W-1:`EKT_ST_PROF_LSB+`EKT_PROF_W] = {(`EKT_ST_W - `EKT_ST_PROF_LSB - `EKT_PROF_W) {1'b0}};

  // Extraction results. The narrow extractor is paced by the full flag and
  // the wide one by the count.
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_full;
  wire [COUNT_W-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire push;
  wire [FIFO_W-1:0] push_data;
  wire frame_out_done;
  wire extract_busy;

  // Views of the extractor that only the bound checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire extract_issue;
  wire extract_half;
  wire extract_fresh;
  wire [OUT_W-1:0] hard_acc;
  wire [SOFT_W-1:0] soft_acc;
  wire [6:0] acc_fill;
  wire acc_export;
  wire soft_row_load;
  /* verilator lint_on UNUSEDSIGNAL */

  // Band buffer halves, filled by the reader and released by the extractor
  always @(posedge clk) begin
    if (!rst_n) begin
      full_reg <= 2'b00;
    end else begin
      if (capture_band_end) begin
        full_reg[capture_half] <= 1'b1;
      end
      if (half_release) begin
        full_reg[release_half] <= 1'b0;
      end
    end
  end

  // First and last information rows of each half, and whether it ends the
  // frame
  reg [2*LOG2M-1:0] half_first_row;
  reg [2*LOG2M-1:0] half_last_row;
  reg [1:0] half_final_band;

  always @(*) begin : half_rows
    integer h;
    for (h = 0; h < 2; h = h + 1) begin
      half_first_row[h*LOG2M+:LOG2M] = (half_band_reg[h] == band_lo_reg) ? row_lo_reg : {LOG2M{1'b0}};
      half_last_row[h*LOG2M+:LOG2M] = (half_band_reg[h] == band_hi_reg) ? row_hi_reg : LAST_ROW;
      half_final_band[h] = (half_band_reg[h] == band_hi_reg) && (!cube || half_final_reg[h]);
    end
  end

  // Both band buffers as the extractors read them. The byte adders see
  // zeros during hard frames so that they do not toggle.
  wire [2*MPAR*`EKT_N-1:0] dbuf_rows;
  wire [WORD_W-1:0] soft_read_word = read_word & {WORD_W{export_reg}};
  wire soft_capture = data_valid && export_reg;
  wire soft_write = capture_info && export_reg;

  genvar gr;
  generate
    for (gr = 0; gr < 2 * MPAR; gr = gr + 1) begin : g_dbuf_row
      assign dbuf_rows[gr*`EKT_N+:`EKT_N] = dbuf_reg[gr];
    end
  endgenerate

  // Extraction. Below m = 16 one chunk of one row is packed a cycle.
  generate
    if (MPAR != 16) begin : g_narrow
      ekt_egress_chunk #(
          .MPAR(MPAR),
          .LLR_WIDTH(LLR_WIDTH)
      ) u_chunk (
          .clk(clk),
          .rst_n(rst_n),
          .prep(state_reg == ST_PREP),
          .run(state_reg == ST_RUN),
          .row_length(row_length),
          .shift(scol_reg),
          .export_frame(export_reg),
          .first_row(half_first_row),
          .last_row(half_last_row),
          .final_band(half_final_band),
          .full(full_reg),
          .corr_done(corr_done_reg),
          .status(status),
          .out_full(out_full),
          .rows(dbuf_rows),
          .soft_read_word(soft_read_word),
          .soft_capture(soft_capture),
          .soft_write(soft_write),
          .capture_half(capture_half),
          .capture_word(capture_word),
          .push(push),
          .push_data(push_data),
          .frame_done(frame_out_done),
          .release_valid(half_release),
          .release_half(release_half),
          .row_load(extract_issue),
          .cursor_half(extract_half),
          .cursor_fresh(extract_fresh),
          .hard_acc(hard_acc),
          .soft_acc(soft_acc),
          .acc_fill(acc_fill),
          .soft_row_load(soft_row_load)
      );

      assign extract_busy = 1'b0;
      assign acc_export   = export_reg;
    end else begin : g_wide
      ekt_egress_wide #(
          .MPAR(MPAR),
          .LLR_WIDTH(LLR_WIDTH),
          .QUEUE_DEPTH(FIFO_DEPTH)
      ) u_wide (
          .clk(clk),
          .rst_n(rst_n),
          .run(state_reg == ST_RUN),
          .prep(state_reg == ST_PREP),
          .k_value(k_value),
          .row_length(row_length),
          .shift(scol_reg),
          .export_frame(export_reg),
          .first_row(half_first_row),
          .last_row(half_last_row),
          .final_band(half_final_band),
          .full(full_reg),
          .corr_done(corr_done_reg),
          .status(status),
          .queue_count(out_count),
          .rows(dbuf_rows),
          .soft_read_word(soft_read_word),
          .soft_capture(soft_capture),
          .soft_write(soft_write),
          .capture_half(capture_half),
          .capture_word(capture_word),
          .issue(extract_issue),
          .cursor_half(extract_half),
          .cursor_fresh(extract_fresh),
          .release_valid(half_release),
          .release_half(release_half),
          .frame_done(frame_out_done),
          .push(push),
          .push_data(push_data),
          .acc(hard_acc),
          .acc_fill(acc_fill),
          .acc_export(acc_export),
          .soft_acc(soft_acc),
          .soft_row_load(soft_row_load),
          .busy(extract_busy)
      );
    end
  endgenerate

  // Frame sequencing
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (take) begin
            state_reg <= ST_PREP;
          end
        end
        ST_PREP: state_reg <= ST_RUN;
        default: begin
          if (frame_out_done) begin
            state_reg <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // Output queue of both streams
  wire out_empty;
  wire [FIFO_W-1:0] out_head;
  wire out_pop;

  ekt_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(push_data),
      .pop(out_pop),
      .head_data(out_head),
      .empty(out_empty),
      .full(out_full),
      .count(out_count)
  );

  // The queue storage is not reset, so the port bit and TLAST are used only
  // while the queue holds an entry. That keeps both TVALIDs and TLASTs known
  // from the first cycle after reset. TDATA and TUSER can be X until the
  // first beat, which AXI allows while TVALID is low.
  wire head_hard = !out_empty && !out_head[ENTRY_PORT_BIT];
  wire head_soft = !out_empty && out_head[ENTRY_PORT_BIT];
  wire head_last = !out_empty && out_head[ENTRY_LAST_BIT];
  wire [`EKT_ST_W-1:0] head_user = out_head[ENTRY_USER_LSB+:`EKT_ST_W];

  assign m_axis_tvalid = head_hard && rst_n;
  assign m_axis_tdata = out_head[OUT_W-1:0];
  assign m_axis_tlast = head_last && head_hard;
  assign m_axis_tuser = head_user;

  assign m_soft_axis_tvalid = head_soft && rst_n;
  assign m_soft_axis_tdata = out_head[SOFT_W-1:0];
  assign m_soft_axis_tlast = head_last && head_soft;
  assign m_soft_axis_tuser = head_user;

  assign out_pop = (m_axis_tvalid && m_axis_tready) || (m_soft_axis_tvalid && m_soft_axis_tready);

  assign frame_event = out_pop && head_last;
  assign frame_half = head_user[`EKT_ST_HALF_LSB+:`EKT_HALF_W];
  assign frame_fail = head_user[`EKT_ST_FAIL_BIT];
  assign frame_lenerr = head_user[`EKT_ST_LENERR_BIT];
  assign busy = (state_reg != ST_IDLE) || !out_empty || extract_busy;

endmodule
