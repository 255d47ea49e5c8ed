`include "ekt_defs.vh"

// Z parity of the cube encoder. Every row of planes 0 to 10 steps the Z check
// registers of its 32 lines as it passes, and after the frame's last row of
// plane 10 the five parity planes are read from them, two rows a cycle, while
// the next frame's rows wait. The registers sit in two banks by the parity of
// y, so the two rows of a pair always use different banks.
module ekt_enc_planes (
    clk,
    rst_n,
    row_valid,
    row_take,
    row_two,
    row0,
    row1,
    row_y,
    row_plane,
    row_frame_end,
    row_scol,
    row_srow,
    row_lenerr,
    out_valid,
    out_pop,
    out_two,
    out_row0,
    out_row1,
    out_last,
    out_lenerr,
    out_scol
);

  `include "ekt_enc_code.vh"

  localparam integer SHIFT_W = 4;
  localparam integer ENTRIES = LINE_W / 2;
  localparam integer ENTRY_W = 4;
  localparam integer LINE_STATE_W = Z_CHECKS + 1;
  localparam integer BANK_W = ENTRIES * LINE_W * LINE_STATE_W;

  input wire clk;
  input wire rst_n;

  input wire row_valid;
  output wire row_take;
  input wire row_two;
  input wire [LINE_W-1:0] row0;
  input wire [LINE_W-1:0] row1;
  input wire [4:0] row_y;
  input wire [3:0] row_plane;
  input wire row_frame_end;
  input wire [SHIFT_W-1:0] row_scol;
  input wire [SHIFT_W-1:0] row_srow;
  input wire row_lenerr;

  output wire out_valid;
  input wire out_pop;
  output wire out_two;
  output wire [LINE_W-1:0] out_row0;
  output wire [LINE_W-1:0] out_row1;
  output wire out_last;
  output wire out_lenerr;
  output wire [SHIFT_W-1:0] out_scol;

  localparam integer PARITY_PLANES = PLANES - PLANES_K;
  localparam [2:0] LAST_PARITY_PLANE = PARITY_PLANES[2:0] - 3'd1;

  // Parity plane sequence
  reg out_valid_reg;
  reg parity_busy_reg;
  reg [2:0] parity_plane_reg;
  reg [4:0] parity_y_reg;
  reg [SHIFT_W-1:0] parity_scol_reg;
  reg [SHIFT_W-1:0] parity_srow_reg;
  reg parity_lenerr_reg;

  wire out_free = !out_valid_reg || out_pop;
  wire parity_send = parity_busy_reg && out_free;
  wire parity_two = (parity_y_reg != 5'd31);
  wire parity_ends_plane = !parity_two || (parity_y_reg == 5'd30);
  wire parity_ends_frame = parity_ends_plane && (parity_plane_reg == LAST_PARITY_PLANE);
  assign row_take = row_valid && !parity_busy_reg && out_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      parity_busy_reg <= 1'b0;
      parity_plane_reg <= 3'd0;
      parity_y_reg <= 5'd0;
    end else begin
      if (row_take && row_frame_end) begin
        parity_busy_reg <= 1'b1;
        parity_plane_reg <= 3'd0;
        parity_y_reg <= {1'b0, row_srow};
      end
      if (parity_send) begin
        if (parity_ends_frame) begin
          parity_busy_reg <= 1'b0;
        end
        if (parity_ends_plane) begin
          parity_plane_reg <= parity_plane_reg + 1'b1;
          parity_y_reg <= {1'b0, parity_srow_reg};
        end else begin
          parity_y_reg <= parity_y_reg + 5'd2;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (row_take && row_frame_end) begin
      parity_scol_reg   <= row_scol;
      parity_srow_reg   <= row_srow;
      parity_lenerr_reg <= row_lenerr;
    end
  end

  // Bank ports
  // A pair is rows y and y + 1 of one plane, so it has one row of each bank.
  wire odd_first = row_y[0];
  wire [LINE_W-1:0] write_data[0:1];
  wire write_enable[0:1];
  wire [ENTRY_W-1:0] write_entry[0:1];

  assign write_data[0]   = odd_first ? row1 : row0;
  assign write_data[1]   = odd_first ? row0 : row1;
  assign write_enable[0] = row_take && (!odd_first || row_two);
  assign write_enable[1] = row_take && (odd_first || row_two);
  assign write_entry[0]  = row_y[4:1] + {3'b000, odd_first};
  assign write_entry[1]  = row_y[4:1];

  wire parity_odd_first = parity_y_reg[0];
  wire [ENTRY_W-1:0] read_entry[0:1];
  wire [LINE_W-1:0] read_row[0:1];

  assign read_entry[0] = parity_y_reg[4:1] + {3'b000, parity_odd_first};
  assign read_entry[1] = parity_y_reg[4:1];

  // Line registers: Z checks in bits 3 to 0 and the running parity in bit 4
  // Plane 0 steps from a zero state, so the registers need no clear between
  // frames.
  wire start = (row_plane == 4'd0);

  genvar gb;
  genvar ge;
  genvar gx;
  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_bank
      wire [BANK_W-1:0] bank_state;
      wire [LINE_W*LINE_STATE_W-1:0] entry_state = bank_state[read_entry[gb]*LINE_W*LINE_STATE_W+:LINE_W*LINE_STATE_W];

      for (ge = 0; ge < ENTRIES; ge = ge + 1) begin : g_entry
        wire hit = write_enable[gb] && (write_entry[gb] == ge[ENTRY_W-1:0]);

        for (gx = 0; gx < LINE_W; gx = gx + 1) begin : g_line
          localparam integer LSB = (ge * LINE_W + gx) * LINE_STATE_W;
          reg [LINE_STATE_W-1:0] state_reg;
          wire [LINE_STATE_W-1:0] base = start ? {LINE_STATE_W{1'b0}} : state_reg;
          wire bit_in = write_data[gb][gx];
          wire feed = bit_in ^ base[Z_CHECKS-1];
          wire [Z_CHECKS-1:0] step = {base[Z_CHECKS-2:0], 1'b0} ^ (feed ? Z_FEEDBACK : {Z_CHECKS{1'b0}});

          always @(posedge clk) begin
            if (hit) begin
              state_reg <= {base[Z_CHECKS] ^ bit_in, step};
            end
          end

          assign bank_state[LSB+:LINE_STATE_W] = state_reg;
        end
      end

      // Row of a parity plane: check bit 3 - p of every line, then the overall parity
      for (gx = 0; gx < LINE_W; gx = gx + 1) begin : g_read
        wire [LINE_STATE_W-1:0] state = entry_state[gx*LINE_STATE_W+:LINE_STATE_W];
        assign read_row[gb][gx] = (parity_plane_reg == LAST_PARITY_PLANE) ? ^state :
            state[{1'b0, ~parity_plane_reg[1:0]}];
      end
    end
  endgenerate

  // Rows to the packer
  reg out_two_reg;
  reg [LINE_W-1:0] out_row0_reg;
  reg [LINE_W-1:0] out_row1_reg;
  reg out_last_reg;
  reg out_lenerr_reg;
  reg [SHIFT_W-1:0] out_scol_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= row_take || parity_send;
    end
  end

  always @(posedge clk) begin
    if (row_take) begin
      out_two_reg <= row_two;
      out_row0_reg <= row0;
      out_row1_reg <= row1;
      out_last_reg <= 1'b0;
      out_lenerr_reg <= row_lenerr;
      out_scol_reg <= row_scol;
    end else if (parity_send) begin
      out_two_reg <= parity_two;
      out_row0_reg <= parity_odd_first ? read_row[1] : read_row[0];
      out_row1_reg <= parity_odd_first ? read_row[0] : read_row[1];
      out_last_reg <= parity_ends_frame;
      out_lenerr_reg <= parity_lenerr_reg;
      out_scol_reg <= parity_scol_reg;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_two = out_two_reg;
  assign out_row0 = out_row0_reg;
  assign out_row1 = out_row1_reg;
  assign out_last = out_last_reg;
  assign out_lenerr = out_lenerr_reg;
  assign out_scol = out_scol_reg;

endmodule
