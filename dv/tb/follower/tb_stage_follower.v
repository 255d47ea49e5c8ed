// Four-state check of the stage follower at read latencies 0 to 3, with bands of every span
`timescale 1ns / 1ps

module tb_stage_follower;

  localparam integer RING_W = 3;
  localparam integer RING = 1 << RING_W;
  localparam integer TIME_W = 7;
  localparam integer READ_W = 2;
  localparam integer WORDS = 1 << READ_W;
  localparam integer HIT = 3;
  localparam integer PAYLOAD_W = 5;
  localparam integer LATENCIES = 4;
  localparam integer HISTORY = 64;

  reg                            clk;
  reg                            rst_n;
  reg  [             TIME_W-1:0] now;
  reg  [             RING_W-1:0] ring_wr_ptr;
  reg  [             TIME_W-1:0] ring_time    [   0:RING-1];
  reg  [             READ_W-1:0] ring_span    [   0:RING-1];
  reg  [          PAYLOAD_W-1:0] ring_payload [   0:RING-1];

  // Expected strobes of a follower with no read latency, by cycle
  reg                            exp_active   [0:HISTORY-1];
  reg                            exp_first    [0:HISTORY-1];
  reg                            exp_last     [0:HISTORY-1];
  reg  [             READ_W-1:0] exp_word     [0:HISTORY-1];
  reg  [          PAYLOAD_W-1:0] exp_payload  [0:HISTORY-1];

  wire [          LATENCIES-1:0] hit;
  wire [   LATENCIES*RING_W-1:0] ptr;
  wire [          LATENCIES-1:0] active;
  wire [   LATENCIES*READ_W-1:0] word;
  wire [          LATENCIES-1:0] first;
  wire [          LATENCIES-1:0] last;
  wire [          LATENCIES-1:0] pipe_valid;
  wire [          LATENCIES-1:0] pipe_first;
  wire [          LATENCIES-1:0] pipe_last;
  wire [LATENCIES*PAYLOAD_W-1:0] pipe_payload;

  genvar latency;
  generate
    for (latency = 0; latency < LATENCIES; latency = latency + 1) begin : g_dut
      wire [RING_W-1:0] entry_ptr;
      assign entry_ptr = ptr[latency*RING_W+:RING_W];

      ekt_stage_follower #(
          .RING_W   (RING_W),
          .TIME_W   (TIME_W),
          .READ_W   (READ_W),
          .HIT      (HIT),
          .PIPE     (latency),
          .PAYLOAD_W(PAYLOAD_W)
      ) u_follower (
          .clk          (clk),
          .rst_n        (rst_n),
          .now          (now),
          .ring_wr_ptr  (ring_wr_ptr),
          .entry_time   (ring_time[entry_ptr]),
          .entry_span   (ring_span[entry_ptr]),
          .entry_payload(ring_payload[entry_ptr]),
          .hit          (hit[latency]),
          .ptr          (ptr[latency*RING_W+:RING_W]),
          .active       (active[latency]),
          .word         (word[latency*READ_W+:READ_W]),
          .first        (first[latency]),
          .last         (last[latency]),
          .pipe_valid   (pipe_valid[latency]),
          .pipe_first   (pipe_first[latency]),
          .pipe_last    (pipe_last[latency]),
          .pipe_payload (pipe_payload[latency*PAYLOAD_W+:PAYLOAD_W])
      );
    end
  endgenerate

  integer start_seed;
  integer seed;
  integer cycles;
  integer cycle;
  integer errors;
  integer bands;
  integer short_bands;
  integer span;
  integer resets;
  integer wait_left;
  integer index;
  integer step;
  integer slot;

  task fail;
    input [8*40-1:0] what;
    input integer which;
    input [31:0] expected;
    input [31:0] got;
    begin
      errors = errors + 1;
      if (errors <= 10) begin
        $display("ERROR seed %0d cycle %0d latency %0d %0s: expected %h, got %h", start_seed,
                 cycle, which, what, expected, got);
      end
    end
  endtask

  task clear_history;
    begin
      for (index = 0; index < HISTORY; index = index + 1) begin
        exp_active[index]  = 1'b0;
        exp_first[index]   = 1'b0;
        exp_last[index]    = 1'b0;
        exp_word[index]    = {READ_W{1'b0}};
        exp_payload[index] = {PAYLOAD_W{1'b0}};
      end
    end
  endtask

  // Outputs of every follower against the expected strobes
  task check_outputs;
    reg [PAYLOAD_W-1:0] got_payload;
    begin
      for (index = 0; index < LATENCIES; index = index + 1) begin
        slot = cycle % HISTORY;
        if (^{hit[index], ptr[index*RING_W+:RING_W], active[index], first[index], last[index]} === 1'bx) begin
          fail("control output X or Z", index, 0, {
               hit[index], active[index], first[index], last[index]});
        end
        if (active[index] !== exp_active[slot])
          fail("active", index, exp_active[slot], active[index]);
        if (first[index] !== exp_first[slot]) fail("first", index, exp_first[slot], first[index]);
        if (last[index] !== exp_last[slot]) fail("last", index, exp_last[slot], last[index]);
        if (exp_active[slot] && word[index*READ_W+:READ_W] !== exp_word[slot]) begin
          fail("word", index, exp_word[slot], word[index*READ_W+:READ_W]);
        end

        slot = (cycle - index + HISTORY) % HISTORY;
        got_payload = pipe_payload[index*PAYLOAD_W+:PAYLOAD_W];
        if (pipe_valid[index] !== exp_active[slot])
          fail("pipe_valid", index, exp_active[slot], pipe_valid[index]);
        if (pipe_first[index] !== exp_first[slot])
          fail("pipe_first", index, exp_first[slot], pipe_first[index]);
        if (pipe_last[index] !== exp_last[slot])
          fail("pipe_last", index, exp_last[slot], pipe_last[index]);
        if (exp_active[slot] && got_payload !== exp_payload[slot]) begin
          fail("pipe_payload", index, exp_payload[slot], got_payload);
        end
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", start_seed)) start_seed = 1;
    seed = start_seed;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    errors = 0;
    bands = 0;
    short_bands = 0;
    resets = 0;
    wait_left = 0;
    clear_history;
    for (index = 0; index < RING; index = index + 1) begin
      ring_time[index]    = {TIME_W{1'b0}};
      ring_span[index]    = {READ_W{1'b0}};
      ring_payload[index] = {PAYLOAD_W{1'b0}};
    end
    rst_n = 1'b0;
    now = {TIME_W{1'b0}};
    ring_wr_ptr = {RING_W{1'b0}};

    for (cycle = 0; cycle < cycles; cycle = cycle + 1) begin
      // Inputs change between clock edges
      @(negedge clk);
      if (cycle > 0) now = now + 1'b1;
      if (rst_n) check_outputs;

      // Reset for two cycles at the start and now and then, in any phase
      if (cycle < 2 || $unsigned($random(seed)) % 500 == 0) begin
        rst_n = 1'b0;
        ring_wr_ptr = {RING_W{1'b0}};
        wait_left = 0;
        clear_history;
        resets = resets + 1;
      end else begin
        rst_n = 1'b1;
      end

      // The ring owner starts a band of span + 1 words (the full WORDS half
      // of the time) once its previous band's words have been issued
      if (rst_n && wait_left == 0 && $unsigned($random(seed)) % 3 != 0) begin
        span = ($unsigned($random(seed)) % 2 == 0) ? WORDS - 1 : $unsigned($random(seed)) % WORDS;
        ring_time[ring_wr_ptr] = now;
        ring_span[ring_wr_ptr] = span;
        ring_payload[ring_wr_ptr] = $random(seed);
        for (step = 0; step <= span; step = step + 1) begin
          slot = (cycle + HIT + 1 + step) % HISTORY;
          exp_active[slot]  = 1'b1;
          exp_first[slot]   = (step == 0);
          exp_last[slot]    = (step == span);
          exp_word[slot]    = step;
          exp_payload[slot] = ring_payload[ring_wr_ptr];
        end
        ring_wr_ptr = ring_wr_ptr + 1'b1;
        bands = bands + 1;
        if (span < WORDS - 1) short_bands = short_bands + 1;
        wait_left = span + (($unsigned($random(seed)) % 4 == 0) ? $unsigned($random(seed)) % 9 : 0);
      end else if (wait_left > 0) begin
        wait_left = wait_left - 1;
      end

      // Entries of cycles that no follower looks at again
      slot = (cycle + HISTORY - LATENCIES) % HISTORY;
      exp_active[slot] = 1'b0;
      exp_first[slot] = 1'b0;
      exp_last[slot] = 1'b0;
    end

    $display("%0d cycles, %0d bands, %0d shorter than %0d words, %0d resets", cycles, bands,
             short_bands, WORDS, resets);
    if (errors == 0 && bands > cycles / 16 && short_bands > bands / 4) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
