// Stream handshake rules at the encoder ports of ekt_top
`include "ekt_stream_widths.svh"

module tb_top_enc_handshakes (
    input logic        clk,
    input logic        rst_n,
    input logic        s_enc_axis_tvalid,
    input logic        s_enc_axis_tready,
    input logic [`EKT_TB_ENC_IN_W-1:0] s_enc_axis_tdata,
    input logic        s_enc_axis_tlast,
    input logic [ 2:0] s_enc_axis_tuser,
    input logic        m_enc_axis_tvalid,
    input logic        m_enc_axis_tready,
    input logic [`EKT_TB_ENC_OUT_W-1:0] m_enc_axis_tdata,
    input logic        m_enc_axis_tlast,
    input logic        m_enc_axis_tuser
);
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  end

  a_enc_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_enc_axis_tready && !m_enc_axis_tvalid)
  else
    $fatal(
        1,
        "seed %0d: s_enc_axis TREADY %0d or m_enc_axis TVALID %0d high in reset",
        seed,
        s_enc_axis_tready,
        m_enc_axis_tvalid
    );

  // Coded output
  a_enc_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_enc_axis_tvalid && !m_enc_axis_tready |=> m_enc_axis_tvalid && $stable(
      m_enc_axis_tdata
  ) && $stable(
      m_enc_axis_tlast
  ) && $stable(
      m_enc_axis_tuser
  ))
  else $fatal(1, "seed %0d: m_enc_axis beat changed or withdrawn under backpressure", seed);

  a_enc_out_user_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_enc_axis_tvalid && !m_enc_axis_tlast |-> !m_enc_axis_tuser)
  else $fatal(1, "seed %0d: m_enc_axis TUSER set on a beat without TLAST", seed);

  // Information input, as driven by the testbench
  a_enc_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_enc_axis_tvalid && !s_enc_axis_tready |=> s_enc_axis_tvalid && $stable(
      s_enc_axis_tdata
  ) && $stable(
      s_enc_axis_tlast
  ) && $stable(
      s_enc_axis_tuser
  ))
  else $fatal(1, "seed %0d: s_enc_axis beat changed or withdrawn under backpressure", seed);
endmodule
