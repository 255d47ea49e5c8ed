// Four-state check of the R' stage against a model of its fetch, transpose, Z sample pick and saturation
`timescale 1ns / 1ps
`include "ekt_defs.vh"

module tb_rprime_stage;

  parameter integer MPAR = 2;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer PASS_W = `EKT_PASS_W;
  localparam integer COMP_W = `EKT_COMP_W;
  localparam integer LANE_W = $clog2(MPAR);
  localparam integer RD_LAT = `EKT_RAM_RD_LAT;
  localparam integer SAMPLES = MPAR * MPAR;
  localparam integer RP_WORD_W = SAMPLES * RP_W;
  localparam integer HISTORY = 16;
  // Input to output: RD_LAT to the read data, then the fetch and R' registers
  localparam integer LATENCY = RD_LAT + 2;

  reg                  clk;
  reg                  rst_n;
  reg                  rd_en;
  reg                  read_first;
  reg                  read_last;
  reg  [   READ_W-1:0] read_word;
  reg  [   PASS_W-1:0] read_pass;
  reg  [   COMP_W-1:0] read_comp;
  reg  [   LANE_W-1:0] read_tile_row;
  reg  [  SHORT_W-1:0] read_short;
  reg  [   WORD_W-1:0] rd_data;

  wire                 check_valid;
  wire                 check_first;
  wire                 check_last;
  wire [     MPAR-1:0] check_mask;
  wire [   COMP_W-1:0] check_comp;
  wire [   WORD_W-1:0] check_data;
  wire [RP_WORD_W-1:0] check_rp;

  ekt_rprime_stage #(
      .MPAR     (MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_rprime (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_en        (rd_en),
      .read_first   (read_first),
      .read_last    (read_last),
      .read_word    (read_word),
      .read_pass    (read_pass),
      .read_comp    (read_comp),
      .read_tile_row(read_tile_row),
      .read_short   (read_short),
      .rd_data      (rd_data),
      .check_valid  (check_valid),
      .check_first  (check_first),
      .check_last   (check_last),
      .check_mask   (check_mask),
      .check_comp   (check_comp),
      .check_data   (check_data),
      .check_rp     (check_rp)
  );

  // Requests by cycle, and expected outputs by cycle
  reg                     req_valid       [0:HISTORY-1];
  reg                     req_first       [0:HISTORY-1];
  reg                     req_last        [0:HISTORY-1];
  reg     [   READ_W-1:0] req_word        [0:HISTORY-1];
  reg     [   PASS_W-1:0] req_pass        [0:HISTORY-1];
  reg     [   LANE_W-1:0] req_tile_row    [0:HISTORY-1];
  reg     [  SHORT_W-1:0] req_short       [0:HISTORY-1];
  reg                     exp_valid       [0:HISTORY-1];
  reg                     exp_first       [0:HISTORY-1];
  reg                     exp_last        [0:HISTORY-1];
  reg     [   WORD_W-1:0] exp_data        [0:HISTORY-1];
  reg     [RP_WORD_W-1:0] exp_rp          [0:HISTORY-1];
  reg     [     MPAR-1:0] exp_mask        [0:HISTORY-1];
  reg     [   COMP_W-1:0] req_comp        [0:HISTORY-1];
  reg     [   COMP_W-1:0] exp_comp        [0:HISTORY-1];

  integer                 start_seed;
  integer                 seed;
  integer                 cycles;
  integer                 cycle;
  integer                 errors;
  integer                 words;
  integer                 shortened_words;
  integer                 z_words;
  integer                 resets;
  integer                 index;
  integer                 slot;

  task fail;
    input [8*24-1:0] what;
    input [WORD_W-1:0] expected;
    input [WORD_W-1:0] got;
    begin
      errors = errors + 1;
      if (errors <= 10) begin
        $display("ERROR seed %0d cycle %0d %0s: expected %h, got %h", start_seed, cycle, what,
                 expected, got);
      end
    end
  endtask

  // Word i of the band in lane order, transposed in a column pass
  function [WORD_W-1:0] lane_order;
    input [WORD_W-1:0] data;
    input [PASS_W-1:0] pass;
    integer lane;
    integer k;
    integer source;
    begin
      for (lane = 0; lane < MPAR; lane = lane + 1) begin
        for (k = 0; k < MPAR; k = k + 1) begin
          source = (pass == `EKT_PASS_COL) ? k * MPAR + lane : lane * MPAR + k;
          lane_order[(lane*MPAR+k)*SAMPLE_W+:SAMPLE_W] = data[source*SAMPLE_W+:SAMPLE_W];
        end
      end
    end
  endfunction

  // R' = sat(R + V) of lane i slot k, +VMAX where shortened. A Z band's
  // lane i reads sample (r, i).
  function [RP_WORD_W-1:0] model_rp;
    input [WORD_W-1:0] data;
    input [PASS_W-1:0] pass;
    input [LANE_W-1:0] tile_row;
    input [READ_W-1:0] word;
    input [SHORT_W-1:0] short;
    integer lane;
    integer k;
    integer source;
    integer r_value;
    integer v_value;
    integer sum;
    reg [SAMPLE_W-1:0] sample;
    begin
      for (lane = 0; lane < MPAR; lane = lane + 1) begin
        for (k = 0; k < MPAR; k = k + 1) begin
          if (pass == `EKT_PASS_Z) source = tile_row * MPAR + lane;
          else if (pass == `EKT_PASS_COL) source = k * MPAR + lane;
          else source = lane * MPAR + k;
          sample = data[source*SAMPLE_W+:SAMPLE_W];
          r_value = $signed(sample[SMP_R_LSB+:R_W]);
          v_value = $signed(sample[SMP_V_LSB+:V_W]);
          sum = r_value + v_value;
          if (word * MPAR + k < short || sum > VMAX) begin
            model_rp[(lane*MPAR+k)*RP_W+:RP_W] = VMAX;
          end else if (sum < -VMAX) begin
            model_rp[(lane*MPAR+k)*RP_W+:RP_W] = -VMAX;
          end else begin
            model_rp[(lane*MPAR+k)*RP_W+:RP_W] = sum;
          end
        end
      end
    end
  endfunction

  // Only the slots of the mask carry samples
  function [RP_WORD_W-1:0] masked;
    input [RP_WORD_W-1:0] rp;
    input [MPAR-1:0] mask;
    integer lane;
    integer k;
    begin
      for (lane = 0; lane < MPAR; lane = lane + 1) begin
        for (k = 0; k < MPAR; k = k + 1) begin
          masked[(lane*MPAR+k)*RP_W+:RP_W] = mask[k] ? rp[(lane*MPAR+k)*RP_W+:RP_W] : {RP_W{1'b0}};
        end
      end
    end
  endfunction

  task check_outputs;
    begin
      slot = cycle % HISTORY;
      if (check_valid !== exp_valid[slot]) fail("check_valid", exp_valid[slot], check_valid);
      if (exp_valid[slot]) begin
        if (check_first !== exp_first[slot]) fail("check_first", exp_first[slot], check_first);
        if (check_last !== exp_last[slot]) fail("check_last", exp_last[slot], check_last);
        if (check_data !== exp_data[slot]) fail("check_data", exp_data[slot], check_data);
        if (check_mask !== exp_mask[slot]) fail("check_mask", exp_mask[slot], check_mask);
        if (check_comp !== exp_comp[slot]) fail("check_comp", exp_comp[slot], check_comp);
        if (^check_rp === 1'bx) fail("check_rp X or Z", 0, check_rp);
        if (masked(check_rp, exp_mask[slot]) !== masked(exp_rp[slot], exp_mask[slot]))
          fail("check_rp", masked(exp_rp[slot], exp_mask[slot]), masked(check_rp, exp_mask[slot]));
      end
    end
  endtask

  task random_word;
    output [WORD_W-1:0] data;
    integer part;
    begin
      for (part = 0; part < WORD_W; part = part + 32) begin
        data[part+:32] = $random(seed);
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", start_seed)) start_seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    seed = start_seed;
    errors = 0;
    words = 0;
    shortened_words = 0;
    z_words = 0;
    resets = 0;
    for (index = 0; index < HISTORY; index = index + 1) begin
      req_valid[index] = 1'b0;
      exp_valid[index] = 1'b0;
    end
    rst_n = 1'b0;
    rd_en = 1'b0;

    for (cycle = 0; cycle < cycles; cycle = cycle + 1) begin
      // Inputs change between clock edges
      @(negedge clk);
      if (rst_n) check_outputs;

      // Reset for two cycles at the start and now and then, which drops every
      // word in flight
      if (cycle < 2 || $unsigned($random(seed)) % 700 == 0) begin
        rst_n  = 1'b0;
        resets = resets + 1;
        for (index = 1; index <= RD_LAT; index = index + 1) begin
          req_valid[(cycle-index+HISTORY)%HISTORY] = 1'b0;
        end
        exp_valid[(cycle+1)%HISTORY] = 1'b0;
      end else begin
        rst_n = 1'b1;
      end

      // Requests in runs, as a band walks its words
      slot = cycle % HISTORY;
      rd_en = ($unsigned($random(seed)) % 8 != 0);
      read_first = $random(seed);
      read_last = $random(seed);
      read_word = $random(seed);
      read_pass = $unsigned($random(seed)) % 3;
      if (read_pass != `EKT_PASS_Z) read_word = read_word % TILES;
      read_comp = $unsigned($random(seed)) % 5;
      read_tile_row = $random(seed);
      read_short = ($unsigned($random(seed)) % 4 == 0) ? {SHORT_W{1'b0}} : $random(seed);
      // Only a Z read counts past TILES (at m = 16), and Z lines are never shortened
      if (read_word >= TILES) read_short = {SHORT_W{1'b0}};
      req_valid[slot] = rd_en && rst_n;
      req_first[slot] = read_first;
      req_last[slot] = read_last;
      req_word[slot] = read_word;
      req_pass[slot] = read_pass;
      req_comp[slot] = read_comp;
      req_tile_row[slot] = read_tile_row;
      req_short[slot] = read_short;

      // Read data of the request RD_LAT cycles back, and the output it makes
      random_word(rd_data);
      index = (cycle - RD_LAT + HISTORY) % HISTORY;
      slot = (cycle + LATENCY - RD_LAT) % HISTORY;
      exp_valid[slot] = req_valid[index];
      exp_first[slot] = req_first[index];
      exp_last[slot] = req_last[index];
      exp_data[slot] = lane_order(rd_data, req_pass[index]);
      exp_rp[slot] = model_rp(rd_data, req_pass[index], req_tile_row[index], req_word[index],
                              req_short[index]);
      exp_comp[slot] = req_comp[index];
      exp_mask[slot] = (req_pass[index] == `EKT_PASS_Z) ?
          {{(MPAR - 1) {1'b0}}, 1'b1} << (req_word[index] % MPAR) : {MPAR{1'b1}};
      if (req_valid[index]) begin
        words = words + 1;
        if (req_pass[index] == `EKT_PASS_Z) z_words = z_words + 1;
        if (req_word[index] * MPAR < req_short[index]) shortened_words = shortened_words + 1;
      end
      req_valid[index] = 1'b0;
    end

    $display("%0d cycles, %0d words, %0d with shortened positions, %0d of Z bands, %0d resets",
             cycles, words, shortened_words, z_words, resets);
    if (errors == 0 && words > cycles / 2 && shortened_words > cycles / 100 && z_words > words / 4)
    begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
