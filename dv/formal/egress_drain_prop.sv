// Egress drain time and egress's own slot requests, with the head's TREADY held high
`include "ekt_defs.vh"

module egress_drain_prop #(
    parameter integer NENG = 2,
    parameter integer MPAR = 2,
    parameter integer LLR_WIDTH = 4
) (
    clk,
    rst_n,
    order_valid,
    order_data,
    slot_state,
    slot_desc,
    egr_rd_data,
    m_axis_tready,
    m_soft_axis_tready
);

  `include "ekt_params.vh"

  input wire clk;
  input wire rst_n;
  input wire order_valid;
  input wire [3:0] order_data;
  input wire [NENG*3*`EKT_SLOT_W-1:0] slot_state;
  input wire [NENG*3*DESC_W-1:0] slot_desc;
  input wire [NENG*WORD_W-1:0] egr_rd_data;
  input wire m_axis_tready;
  input wire m_soft_axis_tready;

  localparam integer SIDX_W = `EKT_SLOT_IDX_W;
  localparam integer STATE_W = `EKT_SLOT_W;
  localparam [STATE_W-1:0] DONE = `EKT_SLOT_DONE;

  // The read of every word bounds the drain at small tiles, for square and
  // 3D frames alike, and the 480 row chunks of an unshortened (128,120)
  // frame at m = 8.
  localparam integer DRAIN_LIMIT = (TILES * TILES + 10 > TILES + 489) ? TILES * TILES + 10
      : TILES + 489;
  localparam integer TIMER_W = 14;

  // Reset in the first cycle, free afterwards
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  // Order FIFO head, as the frame order proof shows it: a legal slot that
  // stays at the head until egress pops it and, once DONE, stays DONE
  wire [1:0] head_eng = order_data[SIDX_W+:2];
  wire [SIDX_W-1:0] head_slot = order_data[SIDX_W-1:0];
  wire [3:0] head_index = head_eng * 3 + head_slot;
  wire [STATE_W-1:0] head_state = slot_state[head_index*STATE_W+:STATE_W];
  wire [DESC_W-1:0] head_desc = slot_desc[head_index*DESC_W+:DESC_W];
  wire [PROFILE_W-1:0] head_profile = head_desc[DS_PROFILE_LSB+:PROFILE_W];
  wire head_done = order_valid && head_state == DONE;
  wire order_pop;
  reg held_reg;
  reg [3:0] held_data_reg;
  reg held_done_reg;

  always @(posedge clk) begin
    held_reg <= rst_n && order_valid && !order_pop;
    held_data_reg <= order_data;
    held_done_reg <= head_done;
  end

  always @(*) begin
    if (order_valid) begin
      assume (head_eng < NENG && head_slot < 3);
      assume (head_profile[PF_SROW_LSB+:`EKT_SHORT_W] <= `EKT_SMAX);
      assume (head_profile[PF_SCOL_LSB+:`EKT_SHORT_W] <= `EKT_SMAX);
      if (head_profile[PF_CODE_LSB+:`EKT_CODE_W] == `EKT_CODE_3D) begin
        assume (head_profile[PF_SROW_LSB+:`EKT_SHORT_W] <= `EKT_SMAX3);
        assume (head_profile[PF_SCOL_LSB+:`EKT_SHORT_W] <= `EKT_SMAX3);
        assume (head_profile[PF_LIMIT_LSB+:`EKT_LIMIT_W] < `EKT_LIMIT3_MAX);
      end
    end
    if (rst_n && held_reg) begin
      assume (order_valid && order_data == held_data_reg);
      if (held_done_reg) assume (head_state == DONE);
    end
  end

  wire [NENG-1:0] egr_take;
  wire [SIDX_W-1:0] egr_take_slot;
  wire [NENG-1:0] egr_rd_en;
  wire [SIDX_W-1:0] egr_rd_slot;
  wire [ADDR_W-1:0] egr_rd_addr;
  wire [NENG-1:0] egr_free;
  wire [SIDX_W-1:0] egr_free_slot;
  wire m_axis_tvalid;
  wire [31:0] m_axis_tdata;
  wire m_axis_tlast;
  wire [31:0] m_axis_tuser;
  wire m_soft_axis_tvalid;
  wire [`EKT_SOFT_W-1:0] m_soft_axis_tdata;
  wire m_soft_axis_tlast;
  wire [31:0] m_soft_axis_tuser;
  wire frame_event;
  wire [`EKT_HALF_W-1:0] frame_half;
  wire frame_fail;
  wire frame_lenerr;
  wire egress_busy;

  ekt_egress #(
      .NENG(NENG),
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .order_valid(order_valid),
      .order_data(order_data),
      .order_pop(order_pop),
      .slot_state(slot_state),
      .slot_desc(slot_desc),
      .egr_rd_data(egr_rd_data),
      .egr_take(egr_take),
      .egr_take_slot(egr_take_slot),
      .egr_rd_en(egr_rd_en),
      .egr_rd_slot(egr_rd_slot),
      .egr_rd_addr(egr_rd_addr),
      .egr_free(egr_free),
      .egr_free_slot(egr_free_slot),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .m_soft_axis_tvalid(m_soft_axis_tvalid),
      .m_soft_axis_tready(m_soft_axis_tready),
      .m_soft_axis_tdata(m_soft_axis_tdata),
      .m_soft_axis_tlast(m_soft_axis_tlast),
      .m_soft_axis_tuser(m_soft_axis_tuser),
      .frame_event(frame_event),
      .frame_half(frame_half),
      .frame_fail(frame_fail),
      .frame_lenerr(frame_lenerr),
      .busy(egress_busy)
  );

  // Frame taken and not yet sent, its stream, and the cycles since its take
  wire take = order_pop;
  wire hard_last = m_axis_tvalid && m_axis_tready && m_axis_tlast;
  wire soft_last = m_soft_axis_tvalid && m_soft_axis_tready && m_soft_axis_tlast;
  wire last_out = hard_last || soft_last;
  reg pending_reg;
  reg pending_export_reg;
  reg [TIMER_W-1:0] since_take_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      since_take_reg <= {TIMER_W{1'b0}};
    end else begin
      pending_reg <= take || (pending_reg && !last_out);
      if (take) since_take_reg <= 1;
      else if (pending_reg && since_take_reg != {TIMER_W{1'b1}})
        since_take_reg <= since_take_reg + 1'b1;
    end
    if (take) pending_export_reg <= head_desc[DS_PROFILE_LSB+PF_EXPORT_BIT];
  end

  // The TREADY of the pending frame's own stream is held high, the other is free
  always @(*) begin
    if (pending_reg && !pending_export_reg) assume (m_axis_tready);
    if (pending_reg && pending_export_reg) assume (m_soft_axis_tready);
  end

  // A DONE head waiting as the TLAST beat leaves
  reg head_after_last_reg;

  always @(posedge clk) head_after_last_reg <= rst_n && last_out && !order_pop && head_done;

  // Slot being drained, from take to free
  reg draining_reg;
  reg [NENG-1:0] drain_eng_reg;
  reg [SIDX_W-1:0] drain_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      draining_reg <= 1'b0;
    end else begin
      if (egr_free != {NENG{1'b0}}) draining_reg <= 1'b0;
      if (take) draining_reg <= 1'b1;
    end
    if (take) begin
      drain_eng_reg  <= egr_take;
      drain_slot_reg <= egr_take_slot;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // The TLAST beat leaves within DRAIN_LIMIT cycles of the take
      if (pending_reg) assert (since_take_reg <= DRAIN_LIMIT);
      if (last_out) assert (pending_reg);
      if (hard_last) assert (!pending_export_reg);
      if (soft_last) assert (pending_export_reg);
      assert (!(m_axis_tvalid && m_soft_axis_tvalid));

      // and a DONE head is then taken within one cycle
      if (head_after_last_reg) assert (order_pop);

      // Egress reads and frees only the slot it took, and frees it once
      if (egr_rd_en != {NENG{1'b0}})
        assert (draining_reg && egr_rd_en == drain_eng_reg && egr_rd_slot == drain_slot_reg);
      if (egr_free != {NENG{1'b0}})
        assert (draining_reg && egr_free == drain_eng_reg && egr_free_slot == drain_slot_reg);
      if (take)
        assert (!draining_reg && egr_take == (1 << head_eng) && egr_take_slot == head_slot);
        else assert (egr_take == {NENG{1'b0}});
    end
  end

  // Helper invariants for the induction. At these tile sizes the reader
  // never waits for the band buffer, so it issues one word a cycle from the
  // second cycle after the take, and its position and the tags of its read
  // pipeline follow from the cycle count. The extraction side is pinned only
  // once a band is QUIET words in (QUIET_CUBE for the shorter band of a 3D
  // frame), by which time the band before it has been cut into chunks. The
  // induction depth spans the cycles between.
  //
  // A 3D band at m = 4 is eight words, and the next band ends while its rows
  // are still cut, so a 3D frame is also pinned at words 2 and 3 of every
  // band. Then the band two back has been cut and the end of the band just
  // read is still in the read pipeline, so the extractor is empty and points
  // at the half of the band just read if that band holds information rows.
  localparam integer ENTRY_LAST_BIT = `EKT_SOFT_W;
  localparam integer ENTRY_PORT_BIT = `EKT_SOFT_W + 1 + `EKT_ST_W;
  localparam integer LOG2M = $clog2(MPAR);
  localparam [1:0] IDLE = 2'd0;
  localparam [1:0] PREP = 2'd1;
  localparam [1:0] RUN = 2'd2;
  localparam integer QUIET = (MPAR == 2) ? 16 : 24;
  localparam integer QUIET_CUBE = 12;
  localparam integer CUBE_CALM_FIRST = 2;
  localparam integer CUBE_CALM_LAST = 3;
  localparam [TILE_W-1:0] LAST_TILE = {TILE_W{1'b1}};
  localparam [TILE3_W-1:0] LAST_TILE3 = {TILE3_W{1'b1}};
  localparam integer PLANE_W = ADDR_W - 2 * TILE3_W;
  localparam integer ORDER_W = ADDR_W - TILE3_W;
  localparam [PLANE_W-1:0] LAST_PLANE = 10;
  localparam integer TAG_W = 4 + TILE_W;

  wire [1:0] state = u_egress.state_reg;
  wire read_active = u_egress.read_active_reg;
  wire [TILE_W-1:0] read_band = u_egress.read_band_reg;
  wire [TILE_W-1:0] read_word = u_egress.read_word_reg;
  wire read_half = u_egress.read_half_reg;
  wire [TILE_W-1:0] band_lo = u_egress.band_lo_reg;
  wire [TILE_W-1:0] band_hi = u_egress.band_hi_reg;
  wire [1:0] full = u_egress.full_reg;
  wire [2:0] tag_valid = u_egress.tag_valid_reg;
  wire [TAG_W-1:0] tag_0 = u_egress.tag_reg[0];
  wire [TAG_W-1:0] tag_1 = u_egress.tag_reg[1];
  wire [TAG_W-1:0] tag_2 = u_egress.tag_reg[2];
  wire capture_valid = u_egress.capture_valid_reg;
  wire [TAG_W-1:0] capture_tag = u_egress.capture_tag_reg;
  wire row_valid = u_egress.g_narrow.u_chunk.row_valid_reg;
  wire chunk_valid = u_egress.g_narrow.u_chunk.chunk_valid_reg;
  wire chunk_waits = chunk_valid && u_egress.g_narrow.u_chunk.chunk_frame_end_reg
      && u_egress.g_narrow.u_chunk.chunk_reg == u_egress.g_narrow.u_chunk.chunk_last_reg && !row_valid && !u_egress.g_narrow.u_chunk.flush_reg
      && full == 2'b00 && u_egress.g_narrow.u_chunk.x_fresh_reg && u_egress.g_narrow.u_chunk.x_half_reg == read_half;
  wire extract_idle = !row_valid && !chunk_valid && !u_egress.g_narrow.u_chunk.flush_reg && full == 2'b00
      && u_egress.g_narrow.u_chunk.x_fresh_reg && u_egress.g_narrow.u_chunk.x_half_reg == read_half;
  wire [2:0] fifo_count = u_egress.u_out_fifo.count_reg;
  wire [1:0] fifo_read = u_egress.u_out_fifo.rd_ptr_reg;
  wire [1:0] fifo_write = u_egress.u_out_fifo.wr_ptr_reg;
  wire fifo_last = u_egress.u_out_fifo.mem_reg[fifo_read][ENTRY_LAST_BIT];
  wire fifo_port = u_egress.u_out_fifo.mem_reg[fifo_read][ENTRY_PORT_BIT];

  // Frame geometry as egress prepares it
  wire cube = u_egress.code_reg == `EKT_CODE_3D;
  wire [6:0] k_value = cube ? 7'd26 : (u_egress.code_reg == `EKT_CODE_T3) ? 7'd106
      : (u_egress.code_reg == `EKT_CODE_T2) ? 7'd113 : 7'd120;
  wire [6:0] k_last = k_value - 1'b1;
  wire [5:0] srow = u_egress.srow_reg;
  wire [5:0] scol = u_egress.scol_reg;

  // Band fields of a word address. A 3D address is {plane, band of the
  // plane, word of the band}, and a band's place in read order is its
  // address without the word.
  function automatic [ORDER_W-1:0] band_order;
    input [ADDR_W-1:0] address;
    begin
      band_order = cube ? address[ADDR_W-1:TILE3_W]
          : {{(ORDER_W - TILE_W) {1'b0}}, address[ADDR_W-1:TILE_W]};
    end
  endfunction

  function automatic [TILE_W-1:0] band_key;
    input [ADDR_W-1:0] address;
    begin
      band_key = cube ? {{(TILE_W - TILE3_W) {1'b0}}, address[TILE3_W+:TILE3_W]}
          : address[ADDR_W-1:TILE_W];
    end
  endfunction

  function automatic [TILE_W-1:0] band_column;
    input [ADDR_W-1:0] address;
    begin
      band_column = cube ? {{(TILE_W - TILE3_W) {1'b0}}, address[TILE3_W-1:0]}
          : address[TILE_W-1:0];
    end
  endfunction

  function automatic final_plane;
    input [ADDR_W-1:0] address;
    begin
      final_plane = !cube || address[ADDR_W-1-:PLANE_W] == LAST_PLANE;
    end
  endfunction

  function automatic info_word;
    input [ADDR_W-1:0] address;
    begin
      info_word = band_key(address) >= band_lo && band_key(address) <= band_hi &&
          (!cube || address[ADDR_W-1-:PLANE_W] <= LAST_PLANE);
    end
  endfunction

  function automatic band_end_word;
    input [ADDR_W-1:0] address;
    begin
      band_end_word = cube ? address[TILE3_W-1:0] == LAST_TILE3 : address[TILE_W-1:0] == LAST_TILE;
    end
  endfunction

  wire [ADDR_W-1:0] read_address = {read_band, read_word};
  wire [ORDER_W-1:0] last_order = cube ? {LAST_PLANE, band_hi[TILE3_W-1:0]}
      : {{(ORDER_W - TILE_W) {1'b0}}, band_hi};

  // A read tag against the word read at a position
  function automatic tag_matches;
    input [TAG_W-1:0] tag;
    input integer position;
    reg [ADDR_W-1:0] address;
    reg info;
    begin
      address = position[ADDR_W-1:0];
      info = info_word(address);
      tag_matches = tag[4+:TILE_W] == band_column(address) && tag[0] == info &&
          tag[2] == (info && band_end_word(address)) && tag[3] == (position == NWORDS - 1) &&
          (!info || band_order(address) != band_order(read_address) || !read_active ||
           tag[1] == read_half);
    end
  endfunction

  wire [TIMER_W-1:0] s = since_take_reg;
  wire reading = s >= 2 && s <= NWORDS + 1;

  // 3D band just read and the extractor waiting for it
  wire [TILE_W-1:0] read_column = band_column(read_address);
  wire cube_calm = cube && reading && read_column >= CUBE_CALM_FIRST
      && read_column <= CUBE_CALM_LAST;
  wire [ADDR_W-1:0] previous_address = read_address - TILES3;
  wire previous_info = band_order(read_address) != 0 && info_word(previous_address);
  wire extract_calm = !row_valid && !chunk_valid && !u_egress.g_narrow.u_chunk.flush_reg && full == 2'b00
      && u_egress.g_narrow.u_chunk.x_fresh_reg && u_egress.g_narrow.u_chunk.x_half_reg == (read_half ^ previous_info);

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_egress.head_ready_reg) assert (held_reg && held_done_reg);
      if (pending_reg) assert (u_egress.eng_reg < NENG);
      if (pending_reg) assert (u_egress.export_reg == pending_export_reg);
      if (fifo_count == 1) assert (fifo_port == pending_export_reg);
      assert (fifo_count <= 1 && fifo_read == (fifo_count == 1 ? fifo_write - 1'b1 : fifo_write));

      if (!pending_reg) begin
        assert (state == IDLE && fifo_count == 0 && !draining_reg);
      end
      if (state == IDLE && pending_reg) begin
        assert (fifo_count == 1 && fifo_last && (s == NWORDS + 9 || s == NWORDS + 10));
      end
      if (state == IDLE || state == PREP) begin
        assert (!read_active && tag_valid == 3'b000 && !capture_valid && !u_egress.port_valid_reg);
        assert (!u_egress.free_reg && !u_egress.row_count_end_reg && !u_egress.word_count_end_reg);
        assert (extract_idle && u_egress.g_narrow.u_chunk.acc_count_reg == 5'd0);
      end
      if (state == PREP) assert (pending_reg && s == 1 && fifo_count == 0 && draining_reg);
      assert (state != 2'd3);

      if (state == RUN) begin
        assert (pending_reg && s >= 2 && s <= NWORDS + 9);
        if (fifo_count == 1) assert (!fifo_last);
        assert (srow <= `EKT_SMAX && scol <= `EKT_SMAX);
        if (cube) assert (srow <= `EKT_SMAX3 && scol <= `EKT_SMAX3);
        assert (band_lo == srow[5:LOG2M] && band_hi == k_last[6:LOG2M]);
        assert (u_egress.row_lo_reg == srow[LOG2M-1:0]);
        assert (u_egress.row_hi_reg == k_last[LOG2M-1:0]);
        assert (u_egress.g_narrow.u_chunk.chunk_last_reg == (k_value - scol - 1'b1) / 32);
        assert (u_egress.g_narrow.u_chunk.tail_length_reg == (k_value - scol - 1'b1) % 32 + 1'b1);
        assert (draining_reg == (s <= NWORDS + 6));
        if (draining_reg)
          assert (drain_eng_reg == (1 << u_egress.eng_reg) && drain_slot_reg == u_egress.slot_reg);

        // Reader and read pipeline, by the cycle count
        assert (read_active == reading);
        if (reading) assert (read_address == s - 2);
        assert (u_egress.port_valid_reg == tag_valid[0]);
        assert (tag_valid[0] == (s >= 3 && s <= NWORDS + 2));
        assert (tag_valid[1] == (s >= 4 && s <= NWORDS + 3));
        assert (tag_valid[2] == (s >= 5 && s <= NWORDS + 4));
        assert (capture_valid == (s >= 6 && s <= NWORDS + 5));
        if (tag_valid[0]) assert (tag_matches(tag_0, s - 3));
        if (tag_valid[1]) assert (tag_matches(tag_1, s - 4));
        if (tag_valid[2]) assert (tag_matches(tag_2, s - 5));
        if (capture_valid) assert (tag_matches(capture_tag, s - 6));
        if (reading && info_word(read_address) && band_column(read_address) != 0) begin
          assert (u_egress.half_band_reg[read_half] == band_key(read_address));
          assert (u_egress.half_final_reg[read_half] == final_plane(read_address));
        end
        assert (u_egress.free_reg == (s == NWORDS + 6));
        assert (u_egress.row_count_end_reg == (s == NWORDS + 6));
        assert (u_egress.word_count_end_reg == (s == NWORDS + 7));
        assert (u_egress.corr_done_reg == (s >= NWORDS + 8));

        // Band buffer and chunks once a band is QUIET words in
        if (reading && band_column(read_address) >= (cube ? QUIET_CUBE : QUIET)) begin
          if (band_order(read_address) <= last_order)
            assert (extract_idle);
            else assert (chunk_waits);
        end
        // 3D band extraction between band ends
        if (cube_calm) begin
          if (band_order(read_address) > last_order + 1) begin
            assert (chunk_waits);
          end else begin
            assert (extract_calm);
            if (previous_info) begin
              assert (u_egress.half_band_reg[!read_half] == band_key(previous_address));
              assert (u_egress.half_final_reg[!read_half] == final_plane(previous_address));
            end
          end
        end
        if (s > NWORDS + 1 && s <= NWORDS + 8) assert (chunk_waits);
        if (s == NWORDS + 9)
          assert (u_egress.g_narrow.u_chunk.flush_reg && !chunk_valid && !row_valid);
      end
    end
  end

endmodule
