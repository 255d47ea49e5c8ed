`include "ekt_defs.vh"

// Output bit buffer of the encoder for beats of 128 coded bits. Coded rows of
// 80 to 128 bits are appended to a 256-bit buffer, one a cycle, from the row
// queue or after a frame's last information row from the column snapshot, and
// the low 128 bits leave as a beat whenever the buffer holds them or the
// frame's last bits. A beat can therefore hold bits of three rows.
module ekt_enc_output_wide #(
    parameter integer BEAT_W = 128
) (
    clk,
    rst_n,
    queue_empty,
    queue_row,
    queue_width,
    queue_last,
    queue_pop,
    parity_row,
    parity_width,
    parity_final,
    parity_lenerr,
    parity_pop,
    m_enc_axis_tvalid,
    m_enc_axis_tready,
    m_enc_axis_tdata,
    m_enc_axis_tlast,
    m_enc_axis_tuser
);

  `include "ekt_enc_code.vh"

  localparam integer BUFFER_W = 2 * BEAT_W;
  localparam integer FILL_W = $clog2(BUFFER_W);
  localparam integer SHIFT_W = FILL_W - 1;
  localparam [FILL_W-1:0] BEAT_BITS = BEAT_W[FILL_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire queue_empty;
  input wire [ROW_W-1:0] queue_row;
  input wire [WIDTH_W-1:0] queue_width;
  input wire queue_last;
  output wire queue_pop;

  input wire [ROW_W-1:0] parity_row;
  input wire [WIDTH_W-1:0] parity_width;
  input wire parity_final;
  input wire parity_lenerr;
  output wire parity_pop;

  output wire m_enc_axis_tvalid;
  input wire m_enc_axis_tready;
  output wire [BEAT_W-1:0] m_enc_axis_tdata;
  output wire m_enc_axis_tlast;
  output wire m_enc_axis_tuser;

  // Next row
  reg source_parity_reg;

  wire head_valid = source_parity_reg || !queue_empty;
  wire [ROW_W-1:0] head_row = source_parity_reg ? parity_row : queue_row;
  wire [WIDTH_W-1:0] head_width = source_parity_reg ? parity_width : queue_width;
  wire head_last = source_parity_reg && parity_final;

  // Bit buffer
  // Bits at and above the fill level are always zero, so a row is placed
  // with an OR and the last beat needs no mask. The fill level stays below
  // 256 because a row is taken only while fewer than 128 bits will remain.
  reg [BUFFER_W-1:0] buffer_reg;
  reg [FILL_W-1:0] fill_reg;
  reg end_reg;
  reg lenerr_reg;

  reg out_valid_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg out_last_reg;
  reg out_user_reg;

  wire full_beat = fill_reg[FILL_W-1];
  wire out_free = !out_valid_reg || m_enc_axis_tready;
  wire has_beat = full_beat || (end_reg && (fill_reg != {FILL_W{1'b0}}));
  wire beat_last = end_reg && (fill_reg <= BEAT_BITS);
  wire send = out_free && has_beat;

  // A row goes in at the fill level less any beat leaving in the same cycle,
  // which is the low 7 bits of the fill level either way. The shift therefore
  // comes from registers, and the output handshake only picks the result.
  wire [SHIFT_W-1:0] fill_low = fill_reg[SHIFT_W-1:0];
  wire [BUFFER_W-1:0] entry = {{(BUFFER_W - ROW_W) {1'b0}}, head_row};
  wire [BUFFER_W-1:0] entry_shifted = entry << fill_low;
  wire [BUFFER_W-1:0] kept_stay = (fill_reg == {FILL_W{1'b0}}) ? {BUFFER_W{1'b0}} : buffer_reg;
  wire [BUFFER_W-1:0] kept_sent = beat_last ? {BUFFER_W{1'b0}} : (buffer_reg >> BEAT_W);
  wire [FILL_W-1:0] fill_sent = beat_last ? {FILL_W{1'b0}} : {1'b0, fill_low};
  wire room_stay = !end_reg && !full_beat;
  wire room_sent = beat_last || !end_reg;

  wire take = head_valid && (send ? room_sent : room_stay);
  wire [FILL_W-1:0] fill_after = send ? fill_sent : fill_reg;
  wire [BUFFER_W-1:0] kept = send ? kept_sent : kept_stay;
  wire [BUFFER_W-1:0] placed = (send && beat_last) ? entry : entry_shifted;

  always @(posedge clk) begin
    if (!rst_n) begin
      source_parity_reg <= 1'b0;
      fill_reg <= {FILL_W{1'b0}};
      end_reg <= 1'b0;
    end else begin
      if (queue_pop && queue_last) begin
        source_parity_reg <= 1'b1;
      end else if (parity_pop && parity_final) begin
        source_parity_reg <= 1'b0;
      end

      fill_reg <= fill_after + (take ? head_width : {FILL_W{1'b0}});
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
    end else if (send) begin
      buffer_reg <= kept_sent;
    end
  end

  always @(posedge clk) begin
    if (take && head_last) begin
      lenerr_reg <= parity_lenerr;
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

  assign queue_pop = take && !source_parity_reg;
  assign parity_pop = take && source_parity_reg;

  assign m_enc_axis_tvalid = out_valid_reg && rst_n;
  assign m_enc_axis_tdata = out_data_reg;
  assign m_enc_axis_tlast = out_last_reg;
  assign m_enc_axis_tuser = out_user_reg;

endmodule
