// Simulation model of the ASAP7 fakeregfile_64x64 macro
module fakeregfile_64x64 (
    rclk,
    wclk,
    rdata_out,
    ren_in,
    raddr_in,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  localparam integer DEPTH = 64;
  localparam integer WIDTH = 64;
  localparam integer ADDR_W = 6;

  input wire rclk;
  input wire wclk;
  output reg [WIDTH-1:0] rdata_out;
  input wire ren_in;
  input wire [ADDR_W-1:0] raddr_in;
  input wire wen_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire [WIDTH-1:0] wdata_in;
  input wire [WIDTH-1:0] wmask_in;

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  // Only the bits whose mask is set are written
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule
