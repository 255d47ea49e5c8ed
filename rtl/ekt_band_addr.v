// Tile word address of one read of a band, square or three-dimensional
`include "ekt_defs.vh"

// The sequencer and write-back both turn a band's index and the read count
// within the band into the slot address, so the two always agree. A square
// band reads tile row I or tile column J of the 128 x 128 matrix. The cube
// sits as 512 rows (32z + y) by 32 columns, so an X band reads the tile row
// of one plane, a Y band the tile column of one plane (index {z, J}) and a Z
// band tile (I, J) of planes 0 to 15 (index {r, J, I}, read count z).
module ekt_band_addr (
    pass,
    cube,
    index,
    word,
    addr
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer PASS_W = `EKT_PASS_W;
  localparam integer PLANE_W = 4;
  localparam integer ROWT_W = ADDR_W - TILE3_W;

  input wire [PASS_W-1:0] pass;
  input wire cube;
  // The tile row r of a Z band selects samples, not an address
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BAND_W-1:0] index;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [READ_W-1:0] word;
  output reg [ADDR_W-1:0] addr;

  always @(*) begin
    if (!cube) begin
      addr = (pass == `EKT_PASS_ROW) ? {index[TILE_W-1:0], word[TILE_W-1:0]}
          : {word[TILE_W-1:0], index[TILE_W-1:0]};
    end else begin
      case (pass)
        `EKT_PASS_ROW: addr = {index[ROWT_W-1:0], word[TILE3_W-1:0]};
        `EKT_PASS_COL: begin
          addr = {index[TILE3_W+:PLANE_W], word[TILE3_W-1:0], index[TILE3_W-1:0]};
        end
        default: addr = {word[PLANE_W-1:0], index[2*TILE3_W-1:0]};
      endcase
    end
  end

endmodule
