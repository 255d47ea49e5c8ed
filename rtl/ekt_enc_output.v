`include "ekt_defs.vh"

// Output gearbox of the encoder. The current coded row is sent 32 bits a
// beat from its offset, and a beat that crosses the row's end takes its upper
// bits from the next row, so rows are packed with no gap. Rows come from the
// row queue, and after a frame's last information row from the column
// snapshot, until the frame's overall parity row has left.
module ekt_enc_output (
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

  localparam integer BEAT_W = `EKT_OUT_W;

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

  // Current row
  reg cur_valid_reg;
  reg [ROW_W-1:0] cur_row_reg;
  reg [COUNT_W-1:0] cur_offset_reg;
  reg [WIDTH_W-1:0] cur_left_reg;
  reg cur_last_reg;
  reg cur_lenerr_reg;

  reg out_valid_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg out_last_reg;
  reg out_user_reg;

  wire out_free = !out_valid_reg || m_enc_axis_tready;
  wire cur_long = (cur_left_reg > 8'd32);
  wire cur_ends = !cur_long && ((cur_left_reg == 8'd32) || cur_last_reg);
  wire cur_joins = !cur_long && !cur_ends;
  wire send = cur_valid_reg && out_free && (!cur_joins || head_valid);
  wire take_head = head_valid && (!cur_valid_reg || (send && !cur_long));

  wire [ROW_W+BEAT_W-1:0] cur_padded = {{BEAT_W{1'b0}}, cur_row_reg};
  wire [BEAT_W-1:0] cur_bits = cur_padded[{1'b0, cur_offset_reg}+:BEAT_W];
  wire [BEAT_W-1:0] head_bits = head_row[BEAT_W-1:0] << cur_left_reg[4:0];
  wire [BEAT_W-1:0] beat = cur_bits | (cur_joins ? head_bits : {BEAT_W{1'b0}});
  wire [COUNT_W-1:0] joined = 7'd32 - cur_left_reg[COUNT_W-1:0];
  wire beat_last = cur_last_reg && !cur_long;

  always @(posedge clk) begin
    if (!rst_n) begin
      source_parity_reg <= 1'b0;
      cur_valid_reg <= 1'b0;
      cur_offset_reg <= {COUNT_W{1'b0}};
      cur_left_reg <= {WIDTH_W{1'b0}};
      cur_last_reg <= 1'b0;
    end else begin
      if (queue_pop && queue_last) begin
        source_parity_reg <= 1'b1;
      end else if (parity_pop && parity_final) begin
        source_parity_reg <= 1'b0;
      end

      if (take_head) begin
        cur_valid_reg <= 1'b1;
        cur_last_reg  <= head_last;
        if (cur_valid_reg && cur_joins) begin
          cur_offset_reg <= joined;
          cur_left_reg   <= head_width - {1'b0, joined};
        end else begin
          cur_offset_reg <= {COUNT_W{1'b0}};
          cur_left_reg   <= head_width;
        end
      end else if (send) begin
        if (cur_long) begin
          cur_offset_reg <= cur_offset_reg + 7'd32;
          cur_left_reg   <= cur_left_reg - 8'd32;
        end else begin
          cur_valid_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take_head) begin
      cur_row_reg <= head_row;
      cur_lenerr_reg <= parity_lenerr;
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
        out_user_reg <= beat_last && cur_lenerr_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (send) begin
      out_data_reg <= beat;
    end
  end

  assign queue_pop = take_head && !source_parity_reg;
  assign parity_pop = take_head && source_parity_reg;

  assign m_enc_axis_tvalid = out_valid_reg && rst_n;
  assign m_enc_axis_tdata = out_data_reg;
  assign m_enc_axis_tlast = out_last_reg;
  assign m_enc_axis_tuser = out_user_reg;

endmodule
