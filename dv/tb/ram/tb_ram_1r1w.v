// RAM wrapper against a reference array in the tilings of the shipped builds
`timescale 1ns / 1ps
`include "ekt_defs.vh"

module tb_ram_1r1w;

  localparam integer RD_LAT = `EKT_RAM_RD_LAT;
  localparam integer SHAPES = 5;
  localparam integer FIELD_W = 16;
  localparam integer MIN_READS = 1000;

  // Depth and width of each RAM under test, shape 0 first. With
  // EKT_ASAP7_MACROS these are a slot at MPAR = 16 (one row of 48
  // fakeregfile_64x64 on a gated read clock), the receive delay at MPAR = 4
  // (two fakeregfile_64x64), a slot at MPAR = 8 (two rows of 12
  // fakeregfile_128x64), the receive delay at MPAR = 16 (a 32-word array in
  // 128-word macros) and a slot at MPAR = 2 (32 rows of one padded macro).
  localparam [SHAPES*FIELD_W-1:0] DEPTHS = {16'd4096, 16'd32, 16'd256, 16'd64, 16'd64};
  localparam [SHAPES*FIELD_W-1:0] WIDTHS = {16'd48, 16'd1536, 16'd768, 16'd96, 16'd3072};

  reg     clk;
  reg     rst_n;
  integer start_seed;
  integer cycles;
  integer cycle;
  integer errors;
  integer shape_errors[0:SHAPES-1];
  integer shape_reads [0:SHAPES-1];
  integer shape_checks[0:SHAPES-1];
  integer index;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  genvar shape;
  generate
    for (shape = 0; shape < SHAPES; shape = shape + 1) begin : g_shape
      localparam integer DEPTH = DEPTHS[shape*FIELD_W+:FIELD_W];
      localparam integer WIDTH = WIDTHS[shape*FIELD_W+:FIELD_W];
      localparam integer ADDR_W = $clog2(DEPTH);
      localparam integer CHUNKS = (WIDTH + 31) / 32;

      reg                     wr_en;
      reg     [   ADDR_W-1:0] wr_addr;
      reg     [    WIDTH-1:0] wr_data;
      reg                     rd_en;
      reg     [   ADDR_W-1:0] rd_addr;
      wire    [    WIDTH-1:0] rd_data;

      reg     [    WIDTH-1:0] reference      [ 0:DEPTH-1];
      reg                     pending        [0:RD_LAT-2];
      reg     [    WIDTH-1:0] pending_data   [0:RD_LAT-2];
      reg                     expected_known;
      reg     [    WIDTH-1:0] expected;
      reg     [CHUNKS*32-1:0] random_word;
      reg     [   ADDR_W-1:0] next_write;
      reg     [   ADDR_W-1:0] next_read;
      reg                     next_write_en;
      integer                 seed;
      integer                 filled;
      integer                 read_percent;
      integer                 stage;
      integer                 chunk;

      ekt_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );

      // Reference array and expected read data, which is loaded at the
      // last of the RD_LAT edges that a read takes
      always @(posedge clk) begin
        if (!rst_n) begin
          for (stage = 0; stage < RD_LAT - 1; stage = stage + 1) begin
            pending[stage] <= 1'b0;
          end
          expected_known <= 1'b0;
          shape_reads[shape] = 0;
        end else begin
          pending[0] <= rd_en;
          pending_data[0] <= reference[rd_addr];
          for (stage = 1; stage < RD_LAT - 1; stage = stage + 1) begin
            pending[stage] <= pending[stage-1];
            pending_data[stage] <= pending_data[stage-1];
          end
          if (pending[RD_LAT-2]) begin
            expected_known <= 1'b1;
            expected <= pending_data[RD_LAT-2];
          end
          if (wr_en) begin
            reference[wr_addr] <= wr_data;
          end
          if (rd_en) begin
            shape_reads[shape] = shape_reads[shape] + 1;
          end
        end
      end

      // Stimulus, changed at the clock edge as a register would change it.
      // Every word is written once before the first read. Reads then come
      // in runs of 256 cycles at 100, 50 and 10 percent, and never hit the
      // word written in the same cycle, whose read data is undefined.
      always @(posedge clk) begin
        if (!rst_n) begin
          seed   = start_seed * SHAPES + shape;
          filled = 0;
          wr_en   <= 1'b0;
          wr_addr <= {ADDR_W{1'b0}};
          rd_en   <= 1'b0;
          rd_addr <= {ADDR_W{1'b0}};
        end else begin
          for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
            random_word[chunk*32+:32] = $random(seed);
          end
          next_write = $random(seed);
          next_read  = $random(seed);
          if (filled < DEPTH) begin
            wr_en   <= 1'b1;
            wr_addr <= filled[ADDR_W-1:0];
            wr_data <= random_word[WIDTH-1:0];
            rd_en   <= 1'b0;
            filled = filled + 1;
          end else begin
            case ((cycle / 256) % 3)
              0: read_percent = 100;
              1: read_percent = 50;
              default: read_percent = 10;
            endcase
            next_write_en = ($unsigned($random(seed)) % 2 == 0);
            if (next_write_en && next_read == next_write) begin
              next_read = next_read + 1'b1;
            end
            wr_en   <= next_write_en;
            wr_addr <= next_write;
            wr_data <= random_word[WIDTH-1:0];
            rd_en   <= ($unsigned($random(seed)) % 100 < read_percent);
            rd_addr <= next_read;
          end
        end
      end

      // Read data, checked between clock edges
      always @(negedge clk) begin
        if (!rst_n) begin
          shape_checks[shape] = 0;
          shape_errors[shape] = 0;
        end else if (expected_known) begin
          shape_checks[shape] = shape_checks[shape] + 1;
          if (rd_data !== expected) begin
            shape_errors[shape] = shape_errors[shape] + 1;
            if (shape_errors[shape] <= 5) begin
              $display("ERROR seed %0d cycle %0d shape %0d (%0d x %0d): read data differs",
                       start_seed, cycle, shape, DEPTH, WIDTH);
            end
          end
        end
      end
    end
  endgenerate

  // Reads done by the first and last macro of the 48-macro row, which must
  // match the reads asked for
`ifdef EKT_ASAP7_MACROS
  integer first_macro_reads;
  integer last_macro_reads;

  initial begin
    first_macro_reads = 0;
    last_macro_reads  = 0;
  end

  always @(posedge g_shape[0].u_ram.g_macro.g_row[0].g_col[0].g_short.u_macro.rclk) begin
    if (rst_n && g_shape[0].u_ram.g_macro.g_row[0].g_col[0].g_short.u_macro.ren_in) begin
      first_macro_reads = first_macro_reads + 1;
    end
  end

  always @(posedge g_shape[0].u_ram.g_macro.g_row[0].g_col[47].g_short.u_macro.rclk) begin
    if (rst_n && g_shape[0].u_ram.g_macro.g_row[0].g_col[47].g_short.u_macro.ren_in) begin
      last_macro_reads = last_macro_reads + 1;
    end
  end
`endif

  initial begin
    if (!$value$plusargs("seed=%d", start_seed)) start_seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 12000;
    rst_n = 1'b0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (cycles) @(negedge clk);

    errors = 0;
    for (index = 0; index < SHAPES; index = index + 1) begin
      $display("shape %0d: %0d reads, %0d checks, %0d errors", index, shape_reads[index],
               shape_checks[index], shape_errors[index]);
      errors = errors + shape_errors[index];
      if (shape_reads[index] < MIN_READS) begin
        $display("ERROR shape %0d: fewer than %0d reads", index, MIN_READS);
        errors = errors + 1;
      end
    end
`ifdef EKT_ASAP7_MACROS
    $display("shape 0 macro reads: %0d in the first column, %0d in the last", first_macro_reads,
             last_macro_reads);
    if (first_macro_reads != shape_reads[0] || last_macro_reads != shape_reads[0]) begin
      $display("ERROR shape 0: macro reads differ from the reads asked for");
      errors = errors + 1;
    end
`endif
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
