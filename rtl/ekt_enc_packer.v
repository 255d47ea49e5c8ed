`include "ekt_defs.vh"

// Output packer of the cube encoder. Each pair of coded rows is cut to its
// sent columns and packed into one queue entry. A bit buffer behind the queue
// takes an entry while it holds 64 bits or fewer after the cycle's beat, and
// sends 32 bits a beat, so rows of 20 to 32 bits leave with no gap and a beat
// can finish two rows. A frame's last beat is padded with zeros.
module ekt_enc_packer #(
    parameter integer QUEUE_DEPTH = 8
) (
    clk,
    rst_n,
    row_valid,
    row_pop,
    row_two,
    row0,
    row1,
    row_last,
    row_lenerr,
    row_scol,
    m_tvalid,
    m_tready,
    m_tdata,
    m_tlast,
    m_tuser
);

  `include "ekt_enc_code.vh"

  localparam integer BEAT_W = `EKT_OUT_W;
  localparam integer SHIFT_W = 4;
  localparam integer PAIR_W = 2 * LINE_W;
  localparam integer PAIR_BITS_W = 7;
  localparam integer ENTRY_W = PAIR_W + PAIR_BITS_W + 2;
  localparam integer BUFFER_W = 128;
  localparam integer FILL_W = 8;

  input wire clk;
  input wire rst_n;

  input wire row_valid;
  output wire row_pop;
  input wire row_two;
  input wire [LINE_W-1:0] row0;
  input wire [LINE_W-1:0] row1;
  input wire row_last;
  input wire row_lenerr;
  input wire [SHIFT_W-1:0] row_scol;

  output wire m_tvalid;
  input wire m_tready;
  output wire [BEAT_W-1:0] m_tdata;
  output wire m_tlast;
  output wire m_tuser;

  // Pair packing
  wire [5:0] sent = 6'd32 - {2'b00, row_scol};
  wire [LINE_W-1:0] sent0 = row0 >> row_scol;
  wire [LINE_W-1:0] sent1 = row1 >> row_scol;
  wire [PAIR_W-1:0] pair = {{LINE_W{1'b0}}, sent0} | ({{LINE_W{1'b0}}, row_two ? sent1 : {LINE_W{1'b0}}} << sent);
  wire [PAIR_BITS_W-1:0] pair_bits = row_two ? {sent, 1'b0} : {1'b0, sent};

  // Row queue
  wire queue_full;
  wire queue_empty;
  wire [ENTRY_W-1:0] queue_head;
  wire queue_pop;
  // The count is watched by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign row_pop = row_valid && !queue_full;

  ekt_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(row_pop),
      .push_data({row_last, row_lenerr, pair_bits, pair}),
      .pop(queue_pop),
      .head_data(queue_head),
      .empty(queue_empty),
      .full(queue_full),
      .count(queue_count)
  );

  wire [PAIR_W-1:0] head_pair = queue_head[PAIR_W-1:0];
  wire [PAIR_BITS_W-1:0] head_bits = queue_head[PAIR_W+:PAIR_BITS_W];
  wire head_lenerr = queue_head[PAIR_W+PAIR_BITS_W];
  wire head_last = queue_head[PAIR_W+PAIR_BITS_W+1];

  // Bit buffer
  // Bits at and above the fill level are always zero, so an entry is placed
  // with an OR and a last beat needs no mask.
  reg [BUFFER_W-1:0] buffer_reg;
  reg [FILL_W-1:0] fill_reg;
  reg end_reg;
  reg lenerr_reg;

  reg out_valid_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg out_last_reg;
  reg out_user_reg;

  wire out_free = !out_valid_reg || m_tready;
  wire has_beat = (fill_reg >= 8'd32) || (end_reg && (fill_reg != 8'd0));
  wire beat_last = end_reg && (fill_reg <= 8'd32);
  wire send = out_free && has_beat;

  // Both placements of the entry are formed from registers, and the output
  // handshake only picks one.
  wire [FILL_W-1:0] fill_less = fill_reg - 8'd32;
  wire [BUFFER_W-1:0] entry = {{(BUFFER_W - PAIR_W) {1'b0}}, head_pair};
  wire [BUFFER_W-1:0] entry_stay = entry << fill_reg;
  wire [BUFFER_W-1:0] entry_sent = beat_last ? entry : (entry << fill_less);
  wire [BUFFER_W-1:0] kept_stay = (fill_reg == 8'd0) ? {BUFFER_W{1'b0}} : buffer_reg;
  wire [BUFFER_W-1:0] kept_sent = beat_last ? {BUFFER_W{1'b0}} : (buffer_reg >> BEAT_W);
  wire [FILL_W-1:0] fill_sent = beat_last ? {FILL_W{1'b0}} : fill_less;
  wire room_stay = !end_reg && (fill_reg <= 8'd64);
  wire room_sent = beat_last || (!end_reg && (fill_reg <= 8'd96));

  wire take = !queue_empty && (send ? room_sent : room_stay);
  wire [FILL_W-1:0] fill_after = send ? fill_sent : fill_reg;
  wire [BUFFER_W-1:0] kept = send ? kept_sent : kept_stay;
  wire [BUFFER_W-1:0] placed = send ? entry_sent : entry_stay;

  assign queue_pop = take;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= {FILL_W{1'b0}};
      end_reg  <= 1'b0;
    end else begin
      fill_reg <= fill_after + (take ? {1'b0, head_bits} : {FILL_W{1'b0}});
      if (take) begin
        end_reg <= head_last;
      end else if (send && beat_last) begin
        end_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      buffer_reg <= kept | placed;
      lenerr_reg <= head_lenerr;
    end else if (send) begin
      buffer_reg <= kept_sent;
    end
  end

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_last_reg  <= 1'b0;
      out_user_reg  <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_reg <= send;
      end
      if (send) begin
        out_last_reg <= beat_last;
        out_user_reg <= beat_last && lenerr_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (send) begin
      out_data_reg <= buffer_reg[BEAT_W-1:0];
    end
  end

  assign m_tvalid = out_valid_reg && rst_n;
  assign m_tdata  = out_data_reg;
  assign m_tlast  = out_last_reg;
  assign m_tuser  = out_user_reg;

endmodule
