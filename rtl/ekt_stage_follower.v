// Follows the band ring for one engine stage
`include "ekt_defs.vh"

// A stage fires HIT cycles after a band's start time, walks the band's
// words 0 to span one a cycle, and delays its word strobes by PIPE cycles to
// meet the data of a RAM read. The ring entry at ptr must be loaded by the
// owner of the ring in the cycle of hit. A payload taken from the entry at
// the hit travels with the band's first word, so it changes once a band.
module ekt_stage_follower (
    clk,
    rst_n,
    now,
    ring_wr_ptr,
    entry_time,
    entry_span,
    entry_payload,
    hit,
    ptr,
    active,
    word,
    first,
    last,
    pipe_valid,
    pipe_first,
    pipe_last,
    pipe_payload
);

  parameter integer RING_W = 3;
  parameter integer TIME_W = 7;
  parameter integer READ_W = 4;
  parameter integer HIT = 1;
  parameter integer PIPE = 2;
  parameter integer PAYLOAD_W = 1;

  localparam [TIME_W-1:0] HIT_TIME = HIT[TIME_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [TIME_W-1:0] now;
  input wire [RING_W-1:0] ring_wr_ptr;
  input wire [TIME_W-1:0] entry_time;
  input wire [READ_W-1:0] entry_span;
  input wire [PAYLOAD_W-1:0] entry_payload;
  output wire hit;
  output wire [RING_W-1:0] ptr;
  output wire active;
  output wire [READ_W-1:0] word;
  output wire first;
  output wire last;
  output wire pipe_valid;
  output wire pipe_first;
  output wire pipe_last;
  output wire [PAYLOAD_W-1:0] pipe_payload;

  reg [RING_W-1:0] ptr_reg;
  reg              active_reg;
  reg [READ_W-1:0] word_reg;
  reg [READ_W-1:0] span_reg;

  assign hit = (ptr_reg != ring_wr_ptr) && ((now - entry_time) == HIT_TIME);

  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_reg    <= {RING_W{1'b0}};
      active_reg <= 1'b0;
      word_reg   <= {READ_W{1'b0}};
    end else if (hit) begin
      ptr_reg    <= ptr_reg + 1'b1;
      active_reg <= 1'b1;
      word_reg   <= {READ_W{1'b0}};
    end else if (active_reg) begin
      active_reg <= (word_reg != span_reg);
      word_reg   <= word_reg + 1'b1;
    end
  end

  assign ptr    = ptr_reg;
  assign active = active_reg;
  assign word   = word_reg;
  assign first  = active_reg && (word_reg == {READ_W{1'b0}});
  assign last   = active_reg && (word_reg == span_reg);

  // Band span and payload
  reg [PAYLOAD_W-1:0] payload_reg;

  always @(posedge clk) begin
    if (hit) begin
      span_reg    <= entry_span;
      payload_reg <= entry_payload;
    end
  end

  // Word strobes for the data of a read issued with active
  generate
    if (PIPE > 0) begin : g_pipe
      reg [PIPE-1:0] valid_pipe_reg;
      reg [PIPE-1:0] first_pipe_reg;
      reg [PIPE-1:0] last_pipe_reg;

      always @(posedge clk) begin : strobe_shift
        integer stage;
        if (!rst_n) begin
          valid_pipe_reg <= {PIPE{1'b0}};
          first_pipe_reg <= {PIPE{1'b0}};
          last_pipe_reg  <= {PIPE{1'b0}};
        end else begin
          valid_pipe_reg[0] <= active_reg;
          first_pipe_reg[0] <= first;
          last_pipe_reg[0]  <= last;
          for (stage = 1; stage < PIPE; stage = stage + 1) begin
            valid_pipe_reg[stage] <= valid_pipe_reg[stage-1];
            first_pipe_reg[stage] <= first_pipe_reg[stage-1];
            last_pipe_reg[stage]  <= last_pipe_reg[stage-1];
          end
        end
      end

      // Each payload stage loads as the first word passes it
      reg [PAYLOAD_W-1:0] payload_pipe_reg[0:PIPE-1];

      always @(posedge clk) begin
        if (first) begin
          payload_pipe_reg[0] <= payload_reg;
        end
      end

      genvar k;
      for (k = 1; k < PIPE; k = k + 1) begin : g_payload
        always @(posedge clk) begin
          if (first_pipe_reg[k-1]) begin
            payload_pipe_reg[k] <= payload_pipe_reg[k-1];
          end
        end
      end

      assign pipe_valid   = valid_pipe_reg[PIPE-1];
      assign pipe_first   = first_pipe_reg[PIPE-1];
      assign pipe_last    = last_pipe_reg[PIPE-1];
      assign pipe_payload = payload_pipe_reg[PIPE-1];
    end else begin : g_direct
      assign pipe_valid   = active_reg;
      assign pipe_first   = first;
      assign pipe_last    = last;
      assign pipe_payload = payload_reg;
    end
  endgenerate

endmodule
