// Tile word fetch, transpose and R' of one engine
`include "ekt_defs.vh"

// We take the read data of the engine's slot port and put it in lane order
// (tile row i in a row pass, tile column i in a column pass, the tile as read
// in a Z pass), with tile row r of a Z read registered beside it. R' and the
// valid mask come from ekt_rprime_word, which the emit feed uses as well. The
// word leaves unchanged beside R', so the band-delay FIFO holds R, V and D
// exactly as they were read.
module ekt_rprime_stage (
    clk,
    rst_n,
    rd_en,
    read_first,
    read_last,
    read_word,
    read_pass,
    read_comp,
    read_tile_row,
    read_short,
    rd_data,
    check_valid,
    check_first,
    check_last,
    check_mask,
    check_comp,
    check_data,
    check_rp
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer PASS_W = `EKT_PASS_W;
  localparam integer COMP_W = `EKT_COMP_W;
  localparam integer LANE_W = $clog2(MPAR);
  localparam integer SAMPLES = MPAR * MPAR;
  localparam integer RP_WORD_W = SAMPLES * RP_W;
  localparam integer ROW_W = MPAR * SAMPLE_W;
  localparam integer RD_LAT = `EKT_RAM_RD_LAT;

  input wire clk;
  input wire rst_n;
  input wire rd_en;
  input wire read_first;
  input wire read_last;
  input wire [READ_W-1:0] read_word;
  input wire [PASS_W-1:0] read_pass;
  input wire [COMP_W-1:0] read_comp;
  input wire [LANE_W-1:0] read_tile_row;
  input wire [SHORT_W-1:0] read_short;
  input wire [WORD_W-1:0] rd_data;
  output wire check_valid;
  output wire check_first;
  output wire check_last;
  output wire [MPAR-1:0] check_mask;
  output wire [COMP_W-1:0] check_comp;
  output wire [WORD_W-1:0] check_data;
  output wire [RP_WORD_W-1:0] check_rp;

  // Request fields, delayed to the read data
  reg [ RD_LAT-1:0] read_valid_pipe;
  reg [ RD_LAT-1:0] read_first_pipe;
  reg [ RD_LAT-1:0] read_last_pipe;
  reg [ PASS_W-1:0] read_pass_pipe    [0:RD_LAT-1];
  reg [ COMP_W-1:0] read_comp_pipe    [0:RD_LAT-1];
  reg [ LANE_W-1:0] read_tile_row_pipe[0:RD_LAT-1];
  reg [ READ_W-1:0] read_word_pipe    [0:RD_LAT-1];
  reg [SHORT_W-1:0] read_short_pipe   [0:RD_LAT-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_pipe <= {RD_LAT{1'b0}};
    end else begin
      read_valid_pipe <= {read_valid_pipe[RD_LAT-2:0], rd_en};
    end
  end

  always @(posedge clk) begin : read_shift
    integer stage;
    read_first_pipe       <= {read_first_pipe[RD_LAT-2:0], read_first};
    read_last_pipe        <= {read_last_pipe[RD_LAT-2:0], read_last};
    read_pass_pipe[0]     <= read_pass;
    read_comp_pipe[0]     <= read_comp;
    read_tile_row_pipe[0] <= read_tile_row;
    read_word_pipe[0]     <= read_word;
    read_short_pipe[0]    <= read_short;
    for (stage = 1; stage < RD_LAT; stage = stage + 1) begin
      read_pass_pipe[stage]     <= read_pass_pipe[stage-1];
      read_comp_pipe[stage]     <= read_comp_pipe[stage-1];
      read_tile_row_pipe[stage] <= read_tile_row_pipe[stage-1];
      read_word_pipe[stage]     <= read_word_pipe[stage-1];
      read_short_pipe[stage]    <= read_short_pipe[stage-1];
    end
  end

  // Transpose, and tile row r of a Z band
  wire [ PASS_W-1:0] data_pass;
  wire [ LANE_W-1:0] data_tile_row;
  wire [ READ_W-1:0] data_word;
  wire [ WORD_W-1:0] lane_word;
  wire [  ROW_W-1:0] tile_row;
  reg                fetch_valid_reg;
  reg                fetch_first_reg;
  reg                fetch_last_reg;
  reg                fetch_z_reg;
  reg  [ READ_W-1:0] fetch_word_reg;
  reg  [SHORT_W-1:0] fetch_short_reg;
  reg  [ COMP_W-1:0] fetch_comp_reg;
  reg  [ WORD_W-1:0] fetch_data_reg;
  reg  [  ROW_W-1:0] fetch_row_reg;

  assign data_pass = read_pass_pipe[RD_LAT-1];
  assign data_tile_row = read_tile_row_pipe[RD_LAT-1];
  assign data_word = read_word_pipe[RD_LAT-1];
  assign tile_row = rd_data[data_tile_row*ROW_W+:ROW_W];

  genvar lane;
  genvar k;
  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_transpose
      for (k = 0; k < MPAR; k = k + 1) begin : g_sample
        assign lane_word[(lane*MPAR+k)*SAMPLE_W+:SAMPLE_W] = (data_pass == `EKT_PASS_COL)
            ? rd_data[(k*MPAR+lane)*SAMPLE_W+:SAMPLE_W]
            : rd_data[(lane*MPAR+k)*SAMPLE_W+:SAMPLE_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_reg <= 1'b0;
    end else begin
      fetch_valid_reg <= read_valid_pipe[RD_LAT-1];
    end
  end

  always @(posedge clk) begin
    if (read_valid_pipe[RD_LAT-1]) begin
      fetch_first_reg <= read_first_pipe[RD_LAT-1];
      fetch_last_reg  <= read_last_pipe[RD_LAT-1];
      fetch_z_reg     <= (data_pass == `EKT_PASS_Z);
      fetch_word_reg  <= data_word;
      fetch_short_reg <= read_short_pipe[RD_LAT-1];
      fetch_comp_reg  <= read_comp_pipe[RD_LAT-1];
      fetch_data_reg  <= lane_word;
      fetch_row_reg   <= tile_row;
    end
  end

  // R' and the valid mask
  wire [RP_WORD_W-1:0] rp_word;
  wire [     MPAR-1:0] rp_mask;
  // The word checks take R' alone, the emit feed uses the rest
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  SAMPLES-1:0] rp_word_sign;
  wire [  SAMPLES-1:0] rp_line_d;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                  check_valid_reg;
  reg                  check_first_reg;
  reg                  check_last_reg;
  reg  [     MPAR-1:0] check_mask_reg;
  reg  [   COMP_W-1:0] check_comp_reg;
  reg  [   WORD_W-1:0] check_data_reg;
  reg  [RP_WORD_W-1:0] check_rp_reg;

  ekt_rprime_word #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_rprime_word (
      .word      (fetch_data_reg),
      .count     (fetch_word_reg),
      .shortening(fetch_short_reg),
      .z         (fetch_z_reg),
      .z_row     (fetch_row_reg),
      .rp        (rp_word),
      .mask      (rp_mask),
      .word_sign (rp_word_sign),
      .line_d    (rp_line_d)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg <= 1'b0;
    end else begin
      check_valid_reg <= fetch_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (fetch_valid_reg) begin
      check_first_reg <= fetch_first_reg;
      check_last_reg  <= fetch_last_reg;
      check_mask_reg  <= rp_mask;
      check_comp_reg  <= fetch_comp_reg;
      check_data_reg  <= fetch_data_reg;
      check_rp_reg    <= rp_word;
    end
  end

  assign check_valid = check_valid_reg;
  assign check_first = check_first_reg;
  assign check_last  = check_last_reg;
  assign check_mask  = check_mask_reg;
  assign check_comp  = check_comp_reg;
  assign check_data  = check_data_reg;
  assign check_rp    = check_rp_reg;

endmodule
