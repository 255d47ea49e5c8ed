`include "ekt_defs.vh"

// Encoder of the three-dimensional code. Information beats collect in a bit
// buffer, from which up to two rows of one plane leave a cycle, placed at
// their columns. The rows get their X checks and step the plane's Y check
// registers, and after a plane's last information row its six Y parity rows
// are sent from those registers. The plane stage behind adds the Z parity
// planes and the packer sends the rows 32 bits a beat.
module ekt_enc_cube #(
    parameter integer IN_W = 32,
    parameter integer QUEUE_DEPTH = 8
) (
    clk,
    rst_n,
    s_tvalid,
    s_tready,
    s_tdata,
    s_tlast,
    first_scol,
    first_srow,
    in_busy,
    m_tvalid,
    m_tready,
    m_tdata,
    m_tlast,
    m_tuser
);

  `include "ekt_enc_code.vh"

  localparam integer BEAT_W = `EKT_OUT_W;
  localparam integer ROOM = 64;
  localparam integer BUFFER_W = ROOM + IN_W;
  localparam integer FILL_W = $clog2(BUFFER_W + 1);
  localparam integer BEATS_W = 8;
  localparam integer BEAT_SHIFT = $clog2(IN_W);
  localparam integer SHIFT_W = 4;
  localparam [FILL_W-1:0] ROOM_BITS = ROOM[FILL_W-1:0];
  localparam [FILL_W-1:0] IN_BITS = IN_W[FILL_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire s_tvalid;
  output wire s_tready;
  input wire [IN_W-1:0] s_tdata;
  input wire s_tlast;
  input wire [SHIFT_W-1:0] first_scol;
  input wire [SHIFT_W-1:0] first_srow;
  output wire in_busy;

  output wire m_tvalid;
  input wire m_tready;
  output wire [BEAT_W-1:0] m_tdata;
  output wire m_tlast;
  output wire m_tuser;

  // Input states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DATA = 2'd1;
  localparam [1:0] ST_FILL = 2'd2;
  localparam [1:0] ST_DROP = 2'd3;

  localparam integer LAST_ROW = LINE_K - 1;
  localparam integer LAST_PLANE = PLANES_K - 1;
  localparam [4:0] LAST_INFO_ROW = LAST_ROW[4:0];
  localparam [3:0] LAST_INFO_PLANE = LAST_PLANE[3:0];

  // Frame in the bit buffer
  reg [1:0] in_state_reg;
  reg busy_reg;
  reg [SHIFT_W-1:0] scol_reg;
  reg [SHIFT_W-1:0] srow_reg;
  reg [4:0] width_reg;
  reg [5:0] width2_reg;
  reg [4:0] rows_reg;
  reg [1:0] setup_reg;
  reg [9:0] area_reg;
  reg [BEATS_W-1:0] last_beat_reg;
  reg [BEATS_W-1:0] beats_reg;
  reg lenerr_reg;
  reg [FILL_W-1:0] fill_reg;
  reg [BUFFER_W-1:0] buffer_reg;
  reg [4:0] y_reg;
  reg [3:0] plane_reg;

  // Input handshake
  // A beat is taken while the buffer holds 64 bits or fewer, whatever leaves
  // it in the same cycle, so that TREADY comes from registers only.
  wire room = (fill_reg <= ROOM_BITS);
  wire in_ready = rst_n && ((in_state_reg == ST_DROP) || ((in_state_reg == ST_IDLE) && !busy_reg) ||
                            ((in_state_reg == ST_DATA) && room));
  wire accept = s_tvalid && in_ready;
  wire accept_first = accept && (in_state_reg == ST_IDLE);
  wire accept_data = accept && (in_state_reg == ST_DATA);
  wire accept_drop = accept && (in_state_reg == ST_DROP);
  wire fill_beat = (in_state_reg == ST_FILL) && room;
  wire beat_in = accept_first || accept_data || fill_beat;
  wire frame_ends = (beats_reg == last_beat_reg);

  // Row extraction
  reg a_valid_reg;
  wire b_take;
  wire a_free = !a_valid_reg || b_take;
  wire [FILL_W-1:0] one_bits = {{(FILL_W - 5) {1'b0}}, width_reg};
  wire [FILL_W-1:0] two_bits = {{(FILL_W - 6) {1'b0}}, width2_reg};
  wire has_one = busy_reg && (fill_reg >= one_bits);
  wire has_two = (fill_reg >= two_bits) && (y_reg != LAST_INFO_ROW);
  // A frame's first extraction waits for two rows, so that the packer never
  // starts a frame from a single row of 31 bits and idles a cycle.
  wire frame_first = (plane_reg == 4'd0) && (y_reg == {1'b0, srow_reg});
  wire extract = has_one && a_free && (has_two || !frame_first);
  wire pair_ends_plane = has_two ? (y_reg == LAST_INFO_ROW - 1'b1) : (y_reg == LAST_INFO_ROW);
  wire pair_ends_frame = pair_ends_plane && (plane_reg == LAST_INFO_PLANE);

  wire [LINE_K-1:0] width_mask = ~({LINE_K{1'b1}} << width_reg);
  wire [BUFFER_W-1:0] after_one = buffer_reg >> width_reg;
  wire [BUFFER_W-1:0] after_two = buffer_reg >> width2_reg;
  wire [LINE_K-1:0] first_bits = buffer_reg[LINE_K-1:0] & width_mask;
  wire [LINE_K-1:0] second_bits = after_one[LINE_K-1:0] & width_mask;

  wire [FILL_W-1:0] fill_less_one = fill_reg - one_bits;
  wire [FILL_W-1:0] fill_less_two = fill_reg - two_bits;
  wire [FILL_W-1:0] fill_after = !extract ? fill_reg : has_two ? fill_less_two : fill_less_one;
  wire [BUFFER_W-1:0] kept = accept_first ? {BUFFER_W{1'b0}} : !extract ? buffer_reg : has_two ? after_two : after_one;
  wire [BUFFER_W-1:0] beat_bits = {
    {(BUFFER_W - IN_W) {1'b0}}, (accept_first || accept_data) ? s_tdata : {IN_W{1'b0}}
  };

  // Information bits less one; the bits from BEAT_SHIFT up give the last
  // beat's index.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] volume = {area_reg, 3'b000} + {2'b00, area_reg, 1'b0} + {3'b000, area_reg} - 13'd1;
  wire [12:0] last_index = volume >> BEAT_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      in_state_reg <= ST_IDLE;
      busy_reg <= 1'b0;
      setup_reg <= 2'b00;
      last_beat_reg <= {BEATS_W{1'b1}};
      beats_reg <= {BEATS_W{1'b0}};
      lenerr_reg <= 1'b0;
      fill_reg <= {FILL_W{1'b0}};
      y_reg <= 5'd0;
      plane_reg <= 4'd0;
    end else begin
      setup_reg <= {setup_reg[0], accept_first};
      if (setup_reg[1]) begin
        last_beat_reg <= last_index[BEATS_W-1:0];
      end

      if (accept_first) begin
        busy_reg <= 1'b1;
        beats_reg <= {{(BEATS_W - 1) {1'b0}}, 1'b1};
        lenerr_reg <= s_tlast;
        y_reg <= {1'b0, first_srow};
        plane_reg <= 4'd0;
        in_state_reg <= s_tlast ? ST_FILL : ST_DATA;
      end

      // Zero beats follow an early TLAST, and beats after the last expected
      // one are dropped up to the TLAST
      if (accept_data || fill_beat) begin
        beats_reg <= beats_reg + 1'b1;
      end
      if (accept_data) begin
        if (frame_ends) begin
          in_state_reg <= s_tlast ? ST_IDLE : ST_DROP;
          lenerr_reg   <= lenerr_reg || !s_tlast;
        end else if (s_tlast) begin
          in_state_reg <= ST_FILL;
          lenerr_reg   <= 1'b1;
        end
      end
      if (fill_beat && frame_ends) begin
        in_state_reg <= ST_IDLE;
      end
      if (accept_drop && s_tlast) begin
        in_state_reg <= ST_IDLE;
      end

      if (extract) begin
        if (pair_ends_plane) begin
          y_reg <= {1'b0, srow_reg};
          plane_reg <= plane_reg + 1'b1;
        end else begin
          y_reg <= y_reg + (has_two ? 5'd2 : 5'd1);
        end
      end

      // The frame's last row leaves the rest of its last beat behind
      if (extract && pair_ends_frame) begin
        busy_reg <= 1'b0;
        fill_reg <= {FILL_W{1'b0}};
      end else begin
        fill_reg <= fill_after + (beat_in ? IN_BITS : {FILL_W{1'b0}});
      end
    end
  end

  always @(posedge clk) begin
    if (accept_first) begin
      scol_reg   <= first_scol;
      srow_reg   <= first_srow;
      width_reg  <= LINE_K[4:0] - {1'b0, first_scol};
      width2_reg <= {LINE_K[4:0] - {1'b0, first_scol}, 1'b0};
      rows_reg   <= LINE_K[4:0] - {1'b0, first_srow};
    end
    if (setup_reg[0]) begin
      area_reg <= width_reg * rows_reg;
    end
    if (beat_in || extract) begin
      buffer_reg <= kept | (beat_bits << fill_after);
    end
  end

  // Extracted rows at their columns
  reg a_two_reg;
  reg [LINE_K-1:0] a_row0_reg;
  reg [LINE_K-1:0] a_row1_reg;
  reg [4:0] a_y_reg;
  reg [3:0] a_plane_reg;
  reg a_plane_first_reg;
  reg a_plane_end_reg;
  reg a_frame_end_reg;
  reg [SHIFT_W-1:0] a_scol_reg;
  reg [SHIFT_W-1:0] a_srow_reg;
  reg a_lenerr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else if (a_free) begin
      a_valid_reg <= extract;
    end
  end

  always @(posedge clk) begin
    if (extract) begin
      a_two_reg <= has_two;
      a_row0_reg <= first_bits << scol_reg;
      a_row1_reg <= second_bits << scol_reg;
      a_y_reg <= y_reg;
      a_plane_reg <= plane_reg;
      a_plane_first_reg <= (y_reg == {1'b0, srow_reg});
      a_plane_end_reg <= pair_ends_plane;
      a_frame_end_reg <= pair_ends_frame;
      a_scol_reg <= scol_reg;
      a_srow_reg <= srow_reg;
      a_lenerr_reg <= lenerr_reg;
    end
  end

  // X checks
  wire [LINE_CHECKS-1:0] checks0;
  wire [LINE_CHECKS-1:0] checks1;
  localparam [LINE_K-1:0] OVERALL = line_mask(1'b1, 3'd0);
  wire [LINE_W-1:0] coded0;
  wire [LINE_W-1:0] coded1;

  genvar gc;
  generate
    for (gc = 0; gc < LINE_CHECKS; gc = gc + 1) begin : g_x_check
      localparam [LINE_K-1:0] MASK = line_mask(1'b0, gc[2:0]);
      assign checks0[gc] = ^(a_row0_reg & MASK);
      assign checks1[gc] = ^(a_row1_reg & MASK);
    end
  endgenerate

  // Checks go to columns 26 to 30, highest degree first, and the parity to 31
  assign coded0 = {
    ^(a_row0_reg & OVERALL), checks0[0], checks0[1], checks0[2], checks0[3], checks0[4], a_row0_reg
  };
  assign coded1 = {
    ^(a_row1_reg & OVERALL), checks1[0], checks1[1], checks1[2], checks1[3], checks1[4], a_row1_reg
  };

  // Y check registers and parity rows
  // Three pairs of Y parity rows follow a plane's last information row, sent
  // while the next plane's rows wait, so the registers need no snapshot.
  reg b_valid_reg;
  reg [1:0] y_pairs_reg;
  reg frame_ending_reg;
  reg [LINE_W*LINE_CHECKS-1:0] y_check_reg;
  reg [LINE_W-1:0] y_parity_reg;

  wire c_take;
  wire b_free = !b_valid_reg || c_take;
  wire y_send = (y_pairs_reg != 2'd0) && b_free;
  assign b_take = a_valid_reg && (y_pairs_reg == 2'd0) && b_free;

  wire [LINE_W*LINE_CHECKS-1:0] y_check_next;
  wire [LINE_W-1:0] y_parity_next;
  wire [LINE_W-1:0] y_row_high;
  wire [LINE_W-1:0] y_row_low;

  genvar gx;
  generate
    for (gx = 0; gx < LINE_W; gx = gx + 1) begin : g_column
      wire [LINE_CHECKS-1:0] check = y_check_reg[gx*LINE_CHECKS+:LINE_CHECKS];
      wire [LINE_CHECKS-1:0] base = a_plane_first_reg ? {LINE_CHECKS{1'b0}} : check;
      wire feed0 = coded0[gx] ^ base[LINE_CHECKS-1];
      wire [LINE_CHECKS-1:0] step0 = {base[LINE_CHECKS-2:0], 1'b0} ^ (feed0 ? LINE_FEEDBACK : {LINE_CHECKS{1'b0}});
      wire feed1 = coded1[gx] ^ step0[LINE_CHECKS-1];
      wire [LINE_CHECKS-1:0] step1 = {step0[LINE_CHECKS-2:0], 1'b0} ^ (feed1 ? LINE_FEEDBACK : {LINE_CHECKS{1'b0}});
      wire parity = y_parity_reg[gx] ^ (^check);

      assign y_check_next[gx*LINE_CHECKS+:LINE_CHECKS] = a_two_reg ? step1 : step0;
      assign y_parity_next[gx] = (!a_plane_first_reg && y_parity_reg[gx]) ^ coded0[gx] ^ (a_two_reg && coded1[gx]);
      assign y_row_high[gx] = (y_pairs_reg == 2'd3) ? check[4] : (y_pairs_reg == 2'd2) ? check[2] : check[0];
      assign y_row_low[gx] = (y_pairs_reg == 2'd3) ? check[3] : (y_pairs_reg == 2'd2) ? check[1] : parity;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      y_pairs_reg <= 2'd0;
    end else if (b_take && a_plane_end_reg) begin
      y_pairs_reg <= 2'd3;
    end else if (y_send) begin
      y_pairs_reg <= y_pairs_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (b_take) begin
      y_check_reg  <= y_check_next;
      y_parity_reg <= y_parity_next;
    end
  end

  // Coded pairs
  reg b_two_reg;
  reg [LINE_W-1:0] b_row0_reg;
  reg [LINE_W-1:0] b_row1_reg;
  reg [4:0] b_y_reg;
  reg [3:0] b_plane_reg;
  reg b_frame_end_reg;
  reg [SHIFT_W-1:0] b_scol_reg;
  reg [SHIFT_W-1:0] b_srow_reg;
  reg b_lenerr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else if (b_free) begin
      b_valid_reg <= b_take || y_send;
    end
  end

  always @(posedge clk) begin
    if (b_take) begin
      b_two_reg <= a_two_reg;
      b_row0_reg <= coded0;
      b_row1_reg <= coded1;
      b_y_reg <= a_y_reg;
      b_plane_reg <= a_plane_reg;
      b_frame_end_reg <= 1'b0;
      b_scol_reg <= a_scol_reg;
      b_srow_reg <= a_srow_reg;
      b_lenerr_reg <= a_lenerr_reg;
      frame_ending_reg <= a_frame_end_reg;
    end else if (y_send) begin
      b_two_reg <= 1'b1;
      b_row0_reg <= y_row_high;
      b_row1_reg <= y_row_low;
      b_y_reg <= (y_pairs_reg == 2'd3) ? 5'd26 : (y_pairs_reg == 2'd2) ? 5'd28 : 5'd30;
      b_frame_end_reg <= frame_ending_reg && (y_pairs_reg == 2'd1);
    end
  end

  // Z parity planes
  wire c_valid;
  wire c_two;
  wire [LINE_W-1:0] c_row0;
  wire [LINE_W-1:0] c_row1;
  wire c_last;
  wire c_lenerr;
  wire [SHIFT_W-1:0] c_scol;
  wire c_pop;

  ekt_enc_planes u_planes (
      .clk(clk),
      .rst_n(rst_n),
      .row_valid(b_valid_reg),
      .row_take(c_take),
      .row_two(b_two_reg),
      .row0(b_row0_reg),
      .row1(b_row1_reg),
      .row_y(b_y_reg),
      .row_plane(b_plane_reg),
      .row_frame_end(b_frame_end_reg),
      .row_scol(b_scol_reg),
      .row_srow(b_srow_reg),
      .row_lenerr(b_lenerr_reg),
      .out_valid(c_valid),
      .out_pop(c_pop),
      .out_two(c_two),
      .out_row0(c_row0),
      .out_row1(c_row1),
      .out_last(c_last),
      .out_lenerr(c_lenerr),
      .out_scol(c_scol)
  );

  // Row queue and output
  ekt_enc_packer #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_packer (
      .clk(clk),
      .rst_n(rst_n),
      .row_valid(c_valid),
      .row_pop(c_pop),
      .row_two(c_two),
      .row0(c_row0),
      .row1(c_row1),
      .row_last(c_last),
      .row_lenerr(c_lenerr),
      .row_scol(c_scol),
      .m_tvalid(m_tvalid),
      .m_tready(m_tready),
      .m_tdata(m_tdata),
      .m_tlast(m_tlast),
      .m_tuser(m_tuser)
  );

  assign s_tready = in_ready;
  assign in_busy  = (in_state_reg != ST_IDLE);

endmodule
