// Tile word fetch, transpose and R' of one engine
`include "ekt_defs.vh"

// We take the read data of the engine's slot port, put word i of the band
// (tile row i in a row pass, tile column i in a column pass) in lane order
// and form R' = sat(R + V) for every sample. Shortened positions get
// R' = +VMAX. The word leaves as {D, R', R} per sample, so the band-delay
// FIFO keeps what emit and write-back need in the width of a sample.
module ekt_rprime_stage (
    clk,
    rst_n,
    rd_en,
    read_first,
    read_last,
    read_word,
    read_row,
    read_short,
    rd_data,
    check_valid,
    check_first,
    check_last,
    check_data,
    check_rp
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer LINE_W = `EKT_POS_W;
  localparam integer SAMPLES = MPAR * MPAR;
  localparam integer RP_WORD_W = SAMPLES * RP_W;
  localparam integer RD_LAT = `EKT_RAM_RD_LAT;

  input wire clk;
  input wire rst_n;
  input wire rd_en;
  input wire read_first;
  input wire read_last;
  input wire [TILE_W-1:0] read_word;
  input wire read_row;
  input wire [SHORT_W-1:0] read_short;
  input wire [WORD_W-1:0] rd_data;
  output wire check_valid;
  output wire check_first;
  output wire check_last;
  output wire [WORD_W-1:0] check_data;
  output wire [RP_WORD_W-1:0] check_rp;

  // Request fields, delayed to the read data
  reg [ RD_LAT-1:0] read_valid_pipe;
  reg [ RD_LAT-1:0] read_first_pipe;
  reg [ RD_LAT-1:0] read_last_pipe;
  reg [ RD_LAT-1:0] read_row_pipe;
  reg [ TILE_W-1:0] read_word_pipe  [0:RD_LAT-1];
  reg [SHORT_W-1:0] read_short_pipe [0:RD_LAT-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_pipe <= {RD_LAT{1'b0}};
    end else begin
      read_valid_pipe <= {read_valid_pipe[RD_LAT-2:0], rd_en};
    end
  end

  always @(posedge clk) begin : read_shift
    integer stage;
    read_first_pipe    <= {read_first_pipe[RD_LAT-2:0], read_first};
    read_last_pipe     <= {read_last_pipe[RD_LAT-2:0], read_last};
    read_row_pipe      <= {read_row_pipe[RD_LAT-2:0], read_row};
    read_word_pipe[0]  <= read_word;
    read_short_pipe[0] <= read_short;
    for (stage = 1; stage < RD_LAT; stage = stage + 1) begin
      read_word_pipe[stage]  <= read_word_pipe[stage-1];
      read_short_pipe[stage] <= read_short_pipe[stage-1];
    end
  end

  // Transpose
  wire [ WORD_W-1:0] lane_word;
  reg                fetch_valid_reg;
  reg                fetch_first_reg;
  reg                fetch_last_reg;
  reg  [ TILE_W-1:0] fetch_word_reg;
  reg  [SHORT_W-1:0] fetch_short_reg;
  reg  [ WORD_W-1:0] fetch_data_reg;

  genvar lane;
  genvar k;
  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_transpose
      for (k = 0; k < MPAR; k = k + 1) begin : g_sample
        assign lane_word[(lane*MPAR+k)*SAMPLE_W+:SAMPLE_W] = read_row_pipe[RD_LAT-1]
            ? rd_data[(lane*MPAR+k)*SAMPLE_W+:SAMPLE_W]
            : rd_data[(k*MPAR+lane)*SAMPLE_W+:SAMPLE_W];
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
      fetch_word_reg  <= read_word_pipe[RD_LAT-1];
      fetch_short_reg <= read_short_pipe[RD_LAT-1];
      fetch_data_reg  <= lane_word;
    end
  end

  // R'
  wire [WORD_W-1:0] rp_word;
  reg               check_valid_reg;
  reg               check_first_reg;
  reg               check_last_reg;
  reg  [WORD_W-1:0] check_data_reg;

  generate
    for (k = 0; k < MPAR; k = k + 1) begin : g_position
      localparam integer SAMPLE = k;
      wire [LINE_W-1:0] position;
      wire              shortened;

      assign position  = {fetch_word_reg, SAMPLE[LINE_W-TILE_W-1:0]};
      assign shortened = ({1'b0, position} < {2'b00, fetch_short_reg});

      for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_lane
        localparam integer S = lane * MPAR + k;
        wire [SAMPLE_W-1:0] sample;
        wire signed [V_W:0] sum;
        wire [RP_W-1:0] rp;

        assign sample = fetch_data_reg[S*SAMPLE_W+:SAMPLE_W];
        assign sum = $signed(
            {{2{sample[SMP_R_LSB+R_W-1]}}, sample[SMP_R_LSB+:R_W]}
        ) + $signed(
            {sample[SMP_V_LSB+V_W-1], sample[SMP_V_LSB+:V_W]}
        );
        assign rp = shortened ? VMAX[RP_W-1:0] : (sum > $signed(
            VMAX[V_W:0]
        )) ? VMAX[RP_W-1:0] : (sum < -$signed(
            VMAX[V_W:0]
        )) ? -VMAX[RP_W-1:0] : sum[RP_W-1:0];
        assign rp_word[S*SAMPLE_W+:SAMPLE_W] = {sample[SMP_D_BIT], rp, sample[SMP_R_LSB+:R_W]};
        assign check_rp[S*RP_W+:RP_W] = check_data_reg[S*SAMPLE_W+R_W+:RP_W];
      end
    end
  endgenerate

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
      check_data_reg  <= rp_word;
    end
  end

  assign check_valid = check_valid_reg;
  assign check_first = check_first_reg;
  assign check_last  = check_last_reg;
  assign check_data  = check_data_reg;

endmodule
