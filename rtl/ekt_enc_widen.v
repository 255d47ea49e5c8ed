// Gathers narrow beats of one frame into wide beats, the last one zero-padded
module ekt_enc_widen #(
    parameter integer IN_W  = 32,
    parameter integer OUT_W = 128
) (
    clk,
    rst_n,
    s_tvalid,
    s_tready,
    s_tdata,
    s_tlast,
    s_tuser,
    m_tvalid,
    m_tready,
    m_tdata,
    m_tlast,
    m_tuser
);

  localparam integer WORDS = OUT_W / IN_W;
  localparam integer COUNT_W = $clog2(WORDS);
  localparam integer LAST_INDEX = WORDS - 1;
  localparam [COUNT_W-1:0] LAST_WORD = LAST_INDEX[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire s_tvalid;
  output wire s_tready;
  input wire [IN_W-1:0] s_tdata;
  input wire s_tlast;
  input wire s_tuser;

  output wire m_tvalid;
  input wire m_tready;
  output wire [OUT_W-1:0] m_tdata;
  output wire m_tlast;
  output wire m_tuser;

  // Partial beat
  reg [COUNT_W-1:0] count_reg;
  reg [OUT_W-IN_W-1:0] part_reg;

  reg out_valid_reg;
  reg [OUT_W-1:0] out_data_reg;
  reg out_last_reg;
  reg out_user_reg;

  wire out_free = !out_valid_reg || m_tready;
  wire closes = (count_reg == LAST_WORD) || s_tlast;
  wire word_in = s_tvalid && s_tready;

  // Words past the last one of a frame are zero
  wire [OUT_W-1:0] closed;

  genvar gw;
  generate
    for (gw = 0; gw < WORDS; gw = gw + 1) begin : g_word
      if (gw < WORDS - 1) begin : g_held
        assign closed[gw*IN_W+:IN_W] = (gw < count_reg) ? part_reg[gw*IN_W+:IN_W] :
            (gw == count_reg) ? s_tdata : {IN_W{1'b0}};

        always @(posedge clk) begin
          if (word_in && !closes && (count_reg == gw)) begin
            part_reg[gw*IN_W+:IN_W] <= s_tdata;
          end
        end
      end else begin : g_top
        assign closed[gw*IN_W+:IN_W] = (gw == count_reg) ? s_tdata : {IN_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
    end else if (word_in) begin
      count_reg <= closes ? {COUNT_W{1'b0}} : count_reg + 1'b1;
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
        out_valid_reg <= word_in && closes;
      end
      if (word_in && closes) begin
        out_last_reg <= s_tlast;
        out_user_reg <= s_tuser;
      end
    end
  end

  always @(posedge clk) begin
    if (word_in && closes) begin
      out_data_reg <= closed;
    end
  end

  assign s_tready = rst_n && (!closes || out_free);

  assign m_tvalid = out_valid_reg && rst_n;
  assign m_tdata  = out_data_reg;
  assign m_tlast  = out_last_reg;
  assign m_tuser  = out_user_reg;

endmodule
