`include "ekt_defs.vh"

// Column checks of the encoder. Every coded row steps the check register of
// each of the 128 columns by one bit, and the frame's last information row
// also loads the stepped registers into a snapshot. The parity rows are read
// from the snapshot one row per pop, highest degree first, while the column
// registers already take the next frame.
module ekt_enc_columns (
    clk,
    rst_n,
    row_valid,
    row_data,
    row_zero,
    row_last,
    row_lenerr,
    row_code,
    row_width,
    snap_busy,
    parity_pop,
    parity_row,
    parity_width,
    parity_final,
    parity_lenerr
);

  `include "ekt_enc_code.vh"

  localparam integer LEFT_W = 5;

  input wire clk;
  input wire rst_n;

  input wire row_valid;
  input wire [ROW_W-1:0] row_data;
  input wire row_zero;
  input wire row_last;
  input wire row_lenerr;
  input wire [`EKT_CODE_W-1:0] row_code;
  input wire [WIDTH_W-1:0] row_width;

  output wire snap_busy;
  input wire parity_pop;
  output wire [ROW_W-1:0] parity_row;
  output wire [WIDTH_W-1:0] parity_width;
  output wire parity_final;
  output wire parity_lenerr;

  // Code of the row
  reg [CHECK_MAX-1:0] feedback;
  reg [LEFT_W-1:0] parity_rows;

  always @(*) begin
    case (row_code)
      `EKT_CODE_T2: begin
        feedback = FEEDBACK_T2;
        parity_rows = CHECK_T2[LEFT_W-1:0] + 1'b1;
      end
      `EKT_CODE_T1: begin
        feedback = FEEDBACK_T1;
        parity_rows = CHECK_T1[LEFT_W-1:0] + 1'b1;
      end
      default: begin
        feedback = FEEDBACK_T3;
        parity_rows = CHECK_T3[LEFT_W-1:0] + 1'b1;
      end
    endcase
  end

  // Snapshot occupancy
  reg [LEFT_W-1:0] left_reg;
  reg [WIDTH_W-1:0] snap_width_reg;
  reg snap_lenerr_reg;

  wire snap_load = row_valid && row_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      left_reg <= {LEFT_W{1'b0}};
    end else if (snap_load) begin
      left_reg <= parity_rows;
    end else if (parity_pop) begin
      left_reg <= left_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (snap_load) begin
      snap_width_reg  <= row_width;
      snap_lenerr_reg <= row_lenerr;
    end
  end

  // Column registers and snapshot
  // Row 0 of a frame steps from a zero state, so the registers need no clear
  // between frames.
  localparam integer COLUMNS_W = ROW_W * CHECK_MAX;

  reg [COLUMNS_W-1:0] check_reg;
  reg [ROW_W-1:0] parity_reg;
  reg [COLUMNS_W-1:0] snap_check_reg;
  reg [ROW_W-1:0] snap_parity_reg;

  wire [COLUMNS_W-1:0] check_next;
  wire [ROW_W-1:0] parity_next;
  wire [ROW_W-1:0] snap_parity_next;
  wire [COLUMNS_W-1:0] snap_shifted;

  genvar gj;
  generate
    for (gj = 0; gj < ROW_W; gj = gj + 1) begin : g_column
      wire [CHECK_MAX-1:0] check = check_reg[gj*CHECK_MAX+:CHECK_MAX];
      wire [CHECK_MAX-1:0] snap_check = snap_check_reg[gj*CHECK_MAX+:CHECK_MAX];
      wire [CHECK_MAX-1:0] check_base = row_zero ? {CHECK_MAX{1'b0}} : check;
      wire parity_base = !row_zero && parity_reg[gj];
      wire feed = row_data[gj] ^ check_base[CHECK_MAX-1];
      wire [CHECK_MAX-1:0] stepped = {check_base[CHECK_MAX-2:0], 1'b0} ^ (feed ? feedback : {CHECK_MAX{1'b0}});

      assign check_next[gj*CHECK_MAX+:CHECK_MAX] = stepped;
      assign parity_next[gj] = parity_base ^ row_data[gj];
      assign snap_parity_next[gj] = parity_next[gj] ^ (^stepped);
      assign snap_shifted[gj*CHECK_MAX+:CHECK_MAX] = {snap_check[CHECK_MAX-2:0], 1'b0};
      assign parity_row[gj] = parity_final ? snap_parity_reg[gj] : snap_check[CHECK_MAX-1];
    end
  endgenerate

  always @(posedge clk) begin
    if (row_valid) begin
      check_reg  <= check_next;
      parity_reg <= parity_next;
    end
  end

  always @(posedge clk) begin
    if (snap_load) begin
      snap_check_reg  <= check_next;
      snap_parity_reg <= snap_parity_next;
    end else if (parity_pop && !parity_final) begin
      snap_check_reg <= snap_shifted;
    end
  end

  assign snap_busy = (left_reg != {LEFT_W{1'b0}});
  assign parity_final = (left_reg == {{(LEFT_W - 1) {1'b0}}, 1'b1});
  assign parity_width = snap_width_reg;
  assign parity_lenerr = snap_lenerr_reg;

endmodule
