`include "ekt_defs.vh"

// Product-code encoder. Each input beat is placed at its own columns of the
// information row being assembled, and a finished row gets its BCH checks and
// overall parity from constant masks over the information columns, all in
// one cycle, so rows of any length go through at one beat a cycle. Coded rows
// then update the column check registers and wait in a row queue for the
// output gearbox, which sends the frame's parity rows from the column
// snapshot after its last information row. Frames of the three-dimensional
// code take a path of their own, and a queue of frame kinds puts the two
// paths' frames back in acceptance order at the output. At MPAR = 16 the
// beats are 64 bits in and 128 out, and a beat that ends two short rows is
// passed on in two cycles.
module ekt_encoder #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5,
    parameter integer QUEUE_DEPTH = (MPAR == 16) ? 16 : 4,
    parameter integer CUBE_QUEUE_DEPTH = 8,
    parameter integer ORDER_DEPTH = 8
) (
    clk,
    rst_n,
    s_enc_axis_tvalid,
    s_enc_axis_tready,
    s_enc_axis_tdata,
    s_enc_axis_tlast,
    s_enc_axis_tuser,
    m_enc_axis_tvalid,
    m_enc_axis_tready,
    m_enc_axis_tdata,
    m_enc_axis_tlast,
    m_enc_axis_tuser,
    profiles
);

  `include "ekt_params.vh"
  `include "ekt_enc_code.vh"

  localparam integer BEAT_W = ENC_IN_W;
  localparam integer CODED_W = ENC_OUT_W;
  localparam integer BITS_W = $clog2(BEAT_W + 1);
  localparam [COUNT_W-1:0] BEAT_BITS = BEAT_W[COUNT_W-1:0];

  // Shortest information row. A beat can end a frame's first row only when it
  // holds a whole row, and can end two rows only when it is longer still.
  localparam integer MIN_WIDTH = K_T3 - `EKT_SMAX;
  localparam FIRST_ENDS = (BEAT_W >= MIN_WIDTH);
  localparam TWO_ROWS = (BEAT_W > MIN_WIDTH);

  input wire clk;
  input wire rst_n;

  input wire s_enc_axis_tvalid;
  output wire s_enc_axis_tready;
  input wire [BEAT_W-1:0] s_enc_axis_tdata;
  input wire s_enc_axis_tlast;
  input wire [`EKT_PROF_W-1:0] s_enc_axis_tuser;

  output wire m_enc_axis_tvalid;
  input wire m_enc_axis_tready;
  output wire [CODED_W-1:0] m_enc_axis_tdata;
  output wire m_enc_axis_tlast;
  output wire m_enc_axis_tuser;

  input wire [`EKT_NPROF*PROFILE_W-1:0] profiles;

  localparam integer QUEUE_W = ROW_W + WIDTH_W + 1;

  // Input states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DATA = 2'd1;
  localparam [1:0] ST_FILL = 2'd2;
  localparam [1:0] ST_DROP = 2'd3;

  // Profile named on the first beat
  wire [`EKT_CODE_W-1:0] named_code = profiles[s_enc_axis_tuser*PROFILE_W+PF_CODE_LSB+:`EKT_CODE_W];
  wire [`EKT_SHORT_W-1:0] named_srow = profiles[s_enc_axis_tuser*PROFILE_W+PF_SROW_LSB+:`EKT_SHORT_W];
  wire [`EKT_SHORT_W-1:0] named_scol = profiles[s_enc_axis_tuser*PROFILE_W+PF_SCOL_LSB+:`EKT_SHORT_W];
  wire [COUNT_W-1:0] named_k = code_k(named_code);
  wire [COUNT_W-1:0] named_width = named_k - {1'b0, named_scol};
  wire [COUNT_W-1:0] named_rows = named_k - {1'b0, named_srow};

  // Input control
  reg [1:0] in_state_reg;
  reg [`EKT_CODE_W-1:0] frame_code_reg;
  reg [`EKT_SHORT_W-1:0] frame_scol_reg;
  reg [COUNT_W-1:0] frame_width_reg;
  reg [COUNT_W:0] split_from_reg;
  reg [COUNT_W-1:0] offset_reg;
  reg [COUNT_W-1:0] rows_left_reg;
  reg row_zero_reg;

  wire advance;

  wire [COUNT_W-1:0] row_left = frame_width_reg - offset_reg;
  wire row_ends = (row_left <= BEAT_BITS);
  wire [BITS_W-1:0] row_bits = row_ends ? row_left[BITS_W-1:0] : BEAT_W[BITS_W-1:0];
  wire frame_ends = row_ends && (rows_left_reg == 7'd1);

  // The next row also ends inside the beat once the offset reaches
  // 2 (k - s_c) - BEAT_W
  wire two_rows = TWO_ROWS && row_ends && !frame_ends && ({1'b0, offset_reg} >= split_from_reg);
  wire beat_ends_frame = frame_ends || (two_rows && (rows_left_reg == 7'd2));

  // Bits of the beat past the end of the current row, when it ends here
  wire [COUNT_W-1:0] spill_bits = BEAT_BITS - row_left;

  // First beat
  wire first_ends = FIRST_ENDS && (named_width <= BEAT_BITS);
  wire [BITS_W-1:0] first_bits = first_ends ? named_width[BITS_W-1:0] : BEAT_W[BITS_W-1:0];
  wire [COUNT_W:0] named_split_from = {named_width, 1'b0} - BEAT_W[COUNT_W:0];

  // Input steering
  // A first beat goes to the path of its code, and later beats to the path
  // that took the first. A first beat is taken only when both paths and the
  // order queue could take it, so TREADY does not depend on TUSER.
  wire cube_busy;
  wire cube_ready;
  wire order_full;
  wire in_ready;
  wire cube_named = (named_code == `EKT_CODE_3D);
  wire square_idle = (in_state_reg == ST_IDLE);
  wire first_open = !order_full && in_ready && cube_ready;
  wire to_cube = cube_busy || (square_idle && cube_named && first_open);
  wire to_square = !cube_busy && (!square_idle || (!cube_named && first_open));
  wire square_valid = s_enc_axis_tvalid && to_square;
  wire cube_valid = s_enc_axis_tvalid && to_cube;
  wire cube_first = cube_valid && cube_ready && !cube_busy;

  // Rest of a beat that ended two rows, sent on as a beat of its own
  reg split_reg;
  reg [BEAT_W-1:0] rest_data_reg;
  reg rest_last_reg;
  reg rest_lenerr_reg;

  wire takes_beat = ((in_state_reg == ST_IDLE) || (in_state_reg == ST_DATA)) && !split_reg;
  assign in_ready = rst_n && ((in_state_reg == ST_DROP) || (takes_beat && advance));
  wire accept = square_valid && in_ready;
  wire accept_first = accept && (in_state_reg == ST_IDLE);
  wire accept_data = accept && (in_state_reg == ST_DATA);
  wire accept_drop = accept && (in_state_reg == ST_DROP);
  wire fill_beat = (in_state_reg == ST_FILL) && !split_reg && advance;
  wire next_beat = accept_data || fill_beat;
  wire rest_beat = split_reg && advance;
  wire emit_beat = accept_first || next_beat || rest_beat;
  wire [BEAT_W-1:0] beat_in = fill_beat ? {BEAT_W{1'b0}} : s_enc_axis_tdata;
  wire beat_lenerr = fill_beat || !s_enc_axis_tlast;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_state_reg <= ST_IDLE;
      frame_code_reg <= `EKT_CODE_T3;
      frame_scol_reg <= {`EKT_SHORT_W{1'b0}};
      frame_width_reg <= {COUNT_W{1'b0}};
      offset_reg <= {COUNT_W{1'b0}};
      rows_left_reg <= {COUNT_W{1'b0}};
      row_zero_reg <= 1'b0;
      split_reg <= 1'b0;
    end else begin
      if (accept_first) begin
        frame_code_reg <= named_code;
        frame_scol_reg <= named_scol;
        frame_width_reg <= named_width;
        offset_reg <= first_ends ? BEAT_BITS - named_width : BEAT_BITS;
        rows_left_reg <= first_ends ? named_rows - 1'b1 : named_rows;
        row_zero_reg <= !first_ends;
        in_state_reg <= s_enc_axis_tlast ? ST_FILL : ST_DATA;
      end

      if (next_beat) begin
        if (two_rows) begin
          offset_reg <= spill_bits - frame_width_reg;
          rows_left_reg <= rows_left_reg - 7'd2;
          row_zero_reg <= 1'b0;
        end else if (row_ends) begin
          offset_reg <= spill_bits;
          rows_left_reg <= rows_left_reg - 1'b1;
          row_zero_reg <= 1'b0;
        end else begin
          offset_reg <= offset_reg + BEAT_BITS;
        end
      end

      if (next_beat && two_rows) begin
        split_reg <= 1'b1;
      end else if (rest_beat) begin
        split_reg <= 1'b0;
      end

      // Zero beats follow an early TLAST, and beats after beat E_i are dropped
      // up to the TLAST
      if (accept_data) begin
        if (beat_ends_frame) begin
          in_state_reg <= s_enc_axis_tlast ? ST_IDLE : ST_DROP;
        end else if (s_enc_axis_tlast) begin
          in_state_reg <= ST_FILL;
        end
      end
      if (fill_beat && beat_ends_frame) begin
        in_state_reg <= ST_IDLE;
      end
      if (accept_drop && s_enc_axis_tlast) begin
        in_state_reg <= ST_IDLE;
      end
    end
  end

  always @(posedge clk) begin
    if (accept_first) begin
      split_from_reg <= named_split_from;
    end
  end

  always @(posedge clk) begin
    if (next_beat && two_rows) begin
      rest_data_reg   <= beat_in >> row_bits;
      rest_last_reg   <= (rows_left_reg == 7'd2);
      rest_lenerr_reg <= beat_lenerr;
    end
  end

  // Beat stage
  reg beat_valid_reg;
  reg [BEAT_W-1:0] beat_data_reg;
  reg beat_start_reg;
  reg beat_end_reg;
  reg [BITS_W-1:0] beat_bits_reg;
  reg [COUNT_W-1:0] beat_place_reg;
  reg beat_row_zero_reg;
  reg beat_last_reg;
  reg beat_lenerr_reg;
  reg [`EKT_CODE_W-1:0] beat_code_reg;
  reg [`EKT_SHORT_W-1:0] beat_scol_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else if (advance) begin
      beat_valid_reg <= emit_beat;
    end
  end

  // The rest of a split beat starts its row at column s_c and ends it, so it
  // never uses the row register, which holds junk from the first part.
  always @(posedge clk) begin
    if (emit_beat) begin
      if (accept_first) begin
        beat_data_reg <= s_enc_axis_tdata;
        beat_start_reg <= 1'b1;
        beat_end_reg <= first_ends;
        beat_bits_reg <= first_bits;
        beat_place_reg <= {1'b0, named_scol};
        beat_row_zero_reg <= 1'b1;
        beat_last_reg <= 1'b0;
        beat_lenerr_reg <= 1'b0;
        beat_code_reg <= named_code;
        beat_scol_reg <= named_scol;
      end else if (split_reg) begin
        beat_data_reg <= rest_data_reg;
        beat_start_reg <= 1'b1;
        beat_end_reg <= 1'b1;
        beat_bits_reg <= frame_width_reg[BITS_W-1:0];
        beat_place_reg <= {1'b0, frame_scol_reg};
        beat_row_zero_reg <= 1'b0;
        beat_last_reg <= rest_last_reg;
        beat_lenerr_reg <= rest_lenerr_reg;
        beat_code_reg <= frame_code_reg;
        beat_scol_reg <= frame_scol_reg;
      end else begin
        beat_data_reg <= beat_in;
        beat_start_reg <= (offset_reg == {COUNT_W{1'b0}});
        beat_end_reg <= row_ends;
        beat_bits_reg <= row_bits;
        beat_place_reg <= {1'b0, frame_scol_reg} + offset_reg;
        beat_row_zero_reg <= row_zero_reg;
        beat_last_reg <= frame_ends;
        beat_lenerr_reg <= beat_lenerr;
        beat_code_reg <= frame_code_reg;
        beat_scol_reg <= frame_scol_reg;
      end
    end
  end

  // Row assembly at absolute columns
  // Bits of the beat below beat_bits belong to the current row and go to
  // columns from beat_place up. The rest start the next row at column s_c.
  wire [BEAT_W-1:0] low_mask = ~({BEAT_W{1'b1}} << beat_bits_reg);
  wire [BEAT_W-1:0] spill = (beat_data_reg & ~low_mask) >> beat_bits_reg;
  wire [ROW_W-1:0] part_this = {{(ROW_W - BEAT_W) {1'b0}}, beat_data_reg & low_mask} << beat_place_reg;
  wire [ROW_W-1:0] part_next = {{(ROW_W - BEAT_W) {1'b0}}, spill} << beat_scol_reg;

  reg [ROW_W-1:0] row_reg;
  wire [ROW_W-1:0] row_filled = (beat_start_reg ? {ROW_W{1'b0}} : row_reg) | part_this;

  always @(posedge clk) begin
    if (advance && beat_valid_reg) begin
      row_reg <= beat_end_reg ? part_next : row_filled;
    end
  end

  // Information row stage
  reg info_valid_reg;
  reg [ROW_W-1:0] info_row_reg;
  reg info_row_zero_reg;
  reg info_last_reg;
  reg info_lenerr_reg;
  reg [`EKT_CODE_W-1:0] info_code_reg;
  reg [`EKT_SHORT_W-1:0] info_scol_reg;

  wire row_done = beat_valid_reg && beat_end_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      info_valid_reg <= 1'b0;
    end else if (advance) begin
      info_valid_reg <= row_done;
    end
  end

  always @(posedge clk) begin
    if (advance && row_done) begin
      info_row_reg <= row_filled;
      info_row_zero_reg <= beat_row_zero_reg;
      info_last_reg <= beat_last_reg;
      info_lenerr_reg <= beat_lenerr_reg;
      info_code_reg <= beat_code_reg;
      info_scol_reg <= beat_scol_reg;
    end
  end

  // Row checks
  localparam [ROW_W-1:0] OVERALL_T3 = overall_mask(`EKT_CODE_T3);
  localparam [ROW_W-1:0] OVERALL_T2 = overall_mask(`EKT_CODE_T2);
  localparam [ROW_W-1:0] OVERALL_T1 = overall_mask(`EKT_CODE_T1);

  wire [CHECK_T3-1:0] checks_t3;
  wire [CHECK_T2-1:0] checks_t2;
  wire [CHECK_T1-1:0] checks_t1;
  wire parity_t3 = ^(info_row_reg & OVERALL_T3);
  wire parity_t2 = ^(info_row_reg & OVERALL_T2);
  wire parity_t1 = ^(info_row_reg & OVERALL_T1);

  genvar gc;
  generate
    for (gc = 0; gc < CHECK_T3; gc = gc + 1) begin : g_check_t3
      localparam [ROW_W-1:0] MASK = check_mask(`EKT_CODE_T3, gc);
      assign checks_t3[gc] = ^(info_row_reg & MASK);
    end
    for (gc = 0; gc < CHECK_T2; gc = gc + 1) begin : g_check_t2
      localparam [ROW_W-1:0] MASK = check_mask(`EKT_CODE_T2, gc);
      assign checks_t2[gc] = ^(info_row_reg & MASK);
    end
    for (gc = 0; gc < CHECK_T1; gc = gc + 1) begin : g_check_t1
      localparam [ROW_W-1:0] MASK = check_mask(`EKT_CODE_T1, gc);
      assign checks_t1[gc] = ^(info_row_reg & MASK);
    end
  endgenerate

  // Checks go to columns k to 126, highest degree first, and the parity to
  // column 127. Information columns are zero from k up.
  reg [ROW_W-1:0] coded_abs;
  integer m;

  always @(*) begin
    coded_abs = info_row_reg;
    case (info_code_reg)
      `EKT_CODE_T2: begin
        for (m = 0; m < CHECK_T2; m = m + 1) begin
          coded_abs[K_T2+m] = checks_t2[CHECK_T2-1-m];
        end
        coded_abs[ROW_W-1] = parity_t2;
      end
      `EKT_CODE_T1: begin
        for (m = 0; m < CHECK_T1; m = m + 1) begin
          coded_abs[K_T1+m] = checks_t1[CHECK_T1-1-m];
        end
        coded_abs[ROW_W-1] = parity_t1;
      end
      default: begin
        for (m = 0; m < CHECK_T3; m = m + 1) begin
          coded_abs[K_T3+m] = checks_t3[CHECK_T3-1-m];
        end
        coded_abs[ROW_W-1] = parity_t3;
      end
    endcase
  end

  // Coded row stage, shifted so that bit 0 is column s_c
  reg coded_valid_reg;
  reg [ROW_W-1:0] coded_row_reg;
  reg coded_row_zero_reg;
  reg coded_last_reg;
  reg coded_lenerr_reg;
  reg [`EKT_CODE_W-1:0] coded_code_reg;
  reg [WIDTH_W-1:0] coded_width_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      coded_valid_reg <= 1'b0;
    end else if (advance) begin
      coded_valid_reg <= info_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && info_valid_reg) begin
      coded_row_reg <= coded_abs >> info_scol_reg;
      coded_row_zero_reg <= info_row_zero_reg;
      coded_last_reg <= info_last_reg;
      coded_lenerr_reg <= info_lenerr_reg;
      coded_code_reg <= info_code_reg;
      coded_width_reg <= 8'd128 - {2'b00, info_scol_reg};
    end
  end

  // Row queue and column registers
  wire queue_full;
  wire queue_empty;
  wire [QUEUE_W-1:0] queue_head;
  wire queue_pop;
  wire snap_busy;
  // The count is watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A frame's last row waits here while the snapshot still holds the previous
  // frame's parity rows. The default queue of 4 or 16 rows never makes it
  // wait, so the wait costs no throughput. A frame has at least 57 rows before
  // its last, so some have left through the gearbox, which takes them only
  // after those parity rows.
  wire snap_wait = coded_last_reg && snap_busy;
  wire row_accept = coded_valid_reg && !queue_full && !snap_wait;
  assign advance = !coded_valid_reg || row_accept;

  ekt_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_row_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(row_accept),
      .push_data({coded_last_reg, coded_width_reg, coded_row_reg}),
      .pop(queue_pop),
      .head_data(queue_head),
      .empty(queue_empty),
      .full(queue_full),
      .count(queue_count)
  );

  wire parity_pop;
  wire [ROW_W-1:0] parity_row;
  wire [WIDTH_W-1:0] parity_width;
  wire parity_final;
  wire parity_lenerr;

  ekt_enc_columns u_columns (
      .clk(clk),
      .rst_n(rst_n),
      .row_valid(row_accept),
      .row_data(coded_row_reg),
      .row_zero(coded_row_zero_reg),
      .row_last(coded_last_reg),
      .row_lenerr(coded_lenerr_reg),
      .row_code(coded_code_reg),
      .row_width(coded_width_reg),
      .snap_busy(snap_busy),
      .parity_pop(parity_pop),
      .parity_row(parity_row),
      .parity_width(parity_width),
      .parity_final(parity_final),
      .parity_lenerr(parity_lenerr)
  );

  // Output gearbox
  wire square_out_valid;
  wire square_out_ready;
  wire [CODED_W-1:0] square_out_data;
  wire square_out_last;
  wire square_out_user;

  generate
    if (CODED_W > `EKT_OUT_W) begin : g_output
      ekt_enc_output_wide #(
          .BEAT_W(CODED_W)
      ) u_output (
          .clk(clk),
          .rst_n(rst_n),
          .queue_empty(queue_empty),
          .queue_row(queue_head[ROW_W-1:0]),
          .queue_width(queue_head[ROW_W+:WIDTH_W]),
          .queue_last(queue_head[ROW_W+WIDTH_W]),
          .queue_pop(queue_pop),
          .parity_row(parity_row),
          .parity_width(parity_width),
          .parity_final(parity_final),
          .parity_lenerr(parity_lenerr),
          .parity_pop(parity_pop),
          .m_enc_axis_tvalid(square_out_valid),
          .m_enc_axis_tready(square_out_ready),
          .m_enc_axis_tdata(square_out_data),
          .m_enc_axis_tlast(square_out_last),
          .m_enc_axis_tuser(square_out_user)
      );
    end else begin : g_output
      ekt_enc_output u_output (
          .clk(clk),
          .rst_n(rst_n),
          .queue_empty(queue_empty),
          .queue_row(queue_head[ROW_W-1:0]),
          .queue_width(queue_head[ROW_W+:WIDTH_W]),
          .queue_last(queue_head[ROW_W+WIDTH_W]),
          .queue_pop(queue_pop),
          .parity_row(parity_row),
          .parity_width(parity_width),
          .parity_final(parity_final),
          .parity_lenerr(parity_lenerr),
          .parity_pop(parity_pop),
          .m_enc_axis_tvalid(square_out_valid),
          .m_enc_axis_tready(square_out_ready),
          .m_enc_axis_tdata(square_out_data),
          .m_enc_axis_tlast(square_out_last),
          .m_enc_axis_tuser(square_out_user)
      );
    end
  endgenerate

  // Three-dimensional code
  wire cube_out_valid;
  wire cube_out_ready;
  wire [CODED_W-1:0] cube_out_data;
  wire cube_out_last;
  wire cube_out_user;

  wire cube_pack_valid;
  wire cube_pack_ready;
  wire [`EKT_OUT_W-1:0] cube_pack_data;
  wire cube_pack_last;
  wire cube_pack_user;

  ekt_enc_cube #(
      .IN_W(BEAT_W),
      .QUEUE_DEPTH(CUBE_QUEUE_DEPTH)
  ) u_cube (
      .clk(clk),
      .rst_n(rst_n),
      .s_tvalid(cube_valid),
      .s_tready(cube_ready),
      .s_tdata(s_enc_axis_tdata),
      .s_tlast(s_enc_axis_tlast),
      .first_scol(named_scol[3:0]),
      .first_srow(named_srow[3:0]),
      .in_busy(cube_busy),
      .m_tvalid(cube_pack_valid),
      .m_tready(cube_pack_ready),
      .m_tdata(cube_pack_data),
      .m_tlast(cube_pack_last),
      .m_tuser(cube_pack_user)
  );

  generate
    if (CODED_W > `EKT_OUT_W) begin : g_cube_widen
      ekt_enc_widen #(
          .IN_W (`EKT_OUT_W),
          .OUT_W(CODED_W)
      ) u_widen (
          .clk(clk),
          .rst_n(rst_n),
          .s_tvalid(cube_pack_valid),
          .s_tready(cube_pack_ready),
          .s_tdata(cube_pack_data),
          .s_tlast(cube_pack_last),
          .s_tuser(cube_pack_user),
          .m_tvalid(cube_out_valid),
          .m_tready(cube_out_ready),
          .m_tdata(cube_out_data),
          .m_tlast(cube_out_last),
          .m_tuser(cube_out_user)
      );
    end else begin : g_cube_direct
      assign cube_out_valid  = cube_pack_valid;
      assign cube_pack_ready = cube_out_ready;
      assign cube_out_data   = cube_pack_data;
      assign cube_out_last   = cube_pack_last;
      assign cube_out_user   = cube_pack_user;
    end
  endgenerate

  // Frame order
  wire order_empty;
  wire order_cube;
  wire order_push = accept_first || cube_first;
  wire order_pop = m_enc_axis_tvalid && m_enc_axis_tready && m_enc_axis_tlast;
  // The count is watched by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ekt_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .push(order_push),
      .push_data(cube_first),
      .pop(order_pop),
      .head_data(order_cube),
      .empty(order_empty),
      .full(order_full),
      .count(order_count)
  );

  assign square_out_ready = m_enc_axis_tready && !order_empty && !order_cube;
  assign cube_out_ready = m_enc_axis_tready && !order_empty && order_cube;

  assign m_enc_axis_tvalid = !order_empty && (order_cube ? cube_out_valid : square_out_valid);
  assign m_enc_axis_tdata = order_cube ? cube_out_data : square_out_data;
  assign m_enc_axis_tlast = order_cube ? cube_out_last : square_out_last;
  assign m_enc_axis_tuser = order_cube ? cube_out_user : square_out_user;

  assign s_enc_axis_tready = cube_busy ? cube_ready : !square_idle ? in_ready : first_open;

endmodule
