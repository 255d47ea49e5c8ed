// One-read one-write RAM with a two-cycle read
`include "ekt_defs.vh"

// Read data appears EKT_RAM_RD_LAT cycles after rd_en and holds until the next
// read. Simulation uses a plain array. With EKT_ASAP7_MACROS defined, arrays
// over 4,096 bits are tiled from register file macros (one read cycle in the
// macro, one in our output register), and smaller ones stay in flops. A
// 64-word array, such as a frame store slot at MPAR = 16, fills the
// fakeregfile_64x64 exactly. Every other depth keeps fakeregfile_128x64, so
// the 32-word receive delay of MPAR = 8 stays as it was laid out. A row of
// more than eight 64-word macros is read on a clock gated by rd_en, and its
// read enables are tied high.
module ekt_ram_1r1w (
    clk,
    rst_n,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  parameter integer DEPTH = 256;
  parameter integer WIDTH = 64;
  parameter integer ADDR_W = $clog2(DEPTH);

`ifdef EKT_ASAP7_MACROS
  localparam integer FLOP_LIMIT = 4096;
  localparam integer SHORT_DEPTH = 64;
  localparam SHORT_MACRO = (DEPTH == SHORT_DEPTH);
  localparam integer MACRO_DEPTH = SHORT_MACRO ? SHORT_DEPTH : 128;
  localparam integer MACRO_WIDTH = 64;
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam USE_MACROS = (DEPTH * WIDTH > FLOP_LIMIT);
  localparam integer ENABLE_FANOUT = 8;
  localparam GATED_READ = SHORT_MACRO && (WIDTH > ENABLE_FANOUT * MACRO_WIDTH);
`else
  localparam USE_MACROS = 1'b0;
`endif

  input wire clk;
  input wire rst_n;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

  reg             read_pending_reg;
  reg [WIDTH-1:0] data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending_reg <= 1'b0;
    end else begin
      read_pending_reg <= rd_en;
    end
  end

  assign rd_data = data_reg;

  generate
    if (USE_MACROS) begin : g_macro
`ifdef EKT_ASAP7_MACROS
      localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer PAD_W = COLS * MACRO_WIDTH;

      wire [       PAD_W-1:0] write_padded;
      wire [  ROWS*PAD_W-1:0] read_rows;
      wire [MACRO_ADDR_W-1:0] write_line;
      wire [MACRO_ADDR_W-1:0] read_line;
      wire [       ROW_W-1:0] write_row;
      wire [       ROW_W-1:0] read_row;
      reg  [       ROW_W-1:0] read_row_reg;

      assign write_padded = {{(PAD_W - WIDTH) {1'b0}}, wr_data};

      // Address split into macro row and line
      if (ROWS > 1) begin : g_rows
        assign write_line = wr_addr[MACRO_ADDR_W-1:0];
        assign read_line  = rd_addr[MACRO_ADDR_W-1:0];
        assign write_row  = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign read_row   = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W < MACRO_ADDR_W) begin : g_one_row
        assign write_line = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign read_line  = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign write_row  = 1'b0;
        assign read_row   = 1'b0;
      end else begin : g_full_row
        assign write_line = wr_addr;
        assign read_line  = rd_addr;
        assign write_row  = 1'b0;
        assign read_row   = 1'b0;
      end

      always @(posedge clk) begin
        if (rd_en) begin
          read_row_reg <= read_row;
        end
      end

      // One gate cannot drive the read enables of 48 macros within the
      // cycle, so rd_en gates their read clock instead, which clock tree
      // synthesis buffers. Scan leaves this gate alone because the macros
      // are not in a scan chain.
      wire read_clk;

      if (GATED_READ) begin : g_read_gate
        ekt_clock_gate u_read_gate (
            .clk      (clk),
            .enable   (rd_en),
            .test_en  (1'b0),
            .clk_gated(read_clk)
        );
      end else begin : g_read_clock
        assign read_clk = clk;
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (SHORT_MACRO) begin : g_short
            fakeregfile_64x64 u_macro (
                .rclk     (read_clk),
                .wclk     (clk),
                .rdata_out(read_rows[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
                .ren_in   (GATED_READ || (rd_en && (read_row == row))),
                .raddr_in (read_line),
                .wen_in   (wr_en && (write_row == row)),
                .waddr_in (write_line),
                .wdata_in (write_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_tall
            fakeregfile_128x64 u_macro (
                .rclk     (read_clk),
                .wclk     (clk),
                .rdata_out(read_rows[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
                .ren_in   (rd_en && (read_row == row)),
                .raddr_in (read_line),
                .wen_in   (wr_en && (write_row == row)),
                .waddr_in (write_line),
                .wdata_in (write_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end

      always @(posedge clk) begin
        if (read_pending_reg) begin
          data_reg <= read_rows[read_row_reg*PAD_W+:WIDTH];
        end
      end
`endif
    end else begin : g_flops
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] stage_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          memory[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          stage_reg <= memory[rd_addr];
        end
      end

      always @(posedge clk) begin
        if (read_pending_reg) begin
          data_reg <= stage_reg;
        end
      end
    end
  endgenerate

endmodule
