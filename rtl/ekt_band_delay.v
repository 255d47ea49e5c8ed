// Fixed-latency word FIFO on a 1R1W RAM
`include "ekt_defs.vh"

// Words are pushed and popped in order, each pop EKT_RAM_RD_LAT cycles ahead
// of its data. The owner pops on a fixed schedule, so there is no full or
// empty flag, and DEPTH must exceed the words in flight.
module ekt_band_delay (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    pop_data
);

  parameter integer DEPTH = 64;
  parameter integer WIDTH = 64;

  localparam integer PTR_W = $clog2(DEPTH);

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire [WIDTH-1:0] pop_data;

  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (pop) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
    end
  end

  ekt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push),
      .wr_addr(write_ptr_reg),
      .wr_data(push_data),
      .rd_en  (pop),
      .rd_addr(read_ptr_reg),
      .rd_data(pop_data)
  );

endmodule
