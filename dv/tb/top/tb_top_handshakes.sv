// Stream and APB handshake rules at the ports of ekt_top

module tb_top_handshakes (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic [`EKT_TB_IN_DATA_W-1:0] s_axis_tdata,
    input logic         s_axis_tlast,
    input logic [  2:0] s_axis_tuser,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [`EKT_TB_OUT_W-1:0] m_axis_tdata,
    input logic         m_axis_tlast,
    input logic [ 31:0] m_axis_tuser,
    input logic         m_soft_axis_tvalid,
    input logic         m_soft_axis_tready,
    input logic [`EKT_TB_SOFT_W-1:0] m_soft_axis_tdata,
    input logic         m_soft_axis_tlast,
    input logic [ 31:0] m_soft_axis_tuser,
    input logic         s_apb_psel,
    input logic         s_apb_penable,
    input logic         s_apb_pwrite,
    input logic [ 11:0] s_apb_paddr,
    input logic [ 31:0] s_apb_pwdata,
    input logic [  3:0] s_apb_pstrb,
    input logic         s_apb_pready
);
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  end

  // Nothing is accepted or offered while in reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !s_axis_tready && !m_axis_tvalid && !m_soft_axis_tvalid && !s_apb_pready)
  else
    $fatal(
        1,
        "seed %0d: TREADY %0d, m_axis TVALID %0d, m_soft_axis TVALID %0d or PREADY %0d high in reset",
        seed,
        s_axis_tready,
        m_axis_tvalid,
        m_soft_axis_tvalid,
        s_apb_pready
    );

  // Output stream
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $fatal(1, "seed %0d: m_axis beat changed or withdrawn under backpressure", seed);

  a_out_user_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tlast |-> m_axis_tuser == 32'd0)
  else $fatal(1, "seed %0d: m_axis TUSER 0x%08h on a beat without TLAST", seed, m_axis_tuser);

  // Soft output stream
  a_soft_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_soft_axis_tvalid && !m_soft_axis_tready |=> m_soft_axis_tvalid && $stable(
      m_soft_axis_tdata
  ) && $stable(
      m_soft_axis_tlast
  ) && $stable(
      m_soft_axis_tuser
  ))
  else $fatal(1, "seed %0d: m_soft_axis beat changed or withdrawn under backpressure", seed);

  a_soft_user_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_soft_axis_tvalid && !m_soft_axis_tlast |-> m_soft_axis_tuser == 32'd0)
  else
    $fatal(
        1, "seed %0d: m_soft_axis TUSER 0x%08h on a beat without TLAST", seed, m_soft_axis_tuser
    );

  // Only the head beat of the shared queue is offered
  a_one_output :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_axis_tvalid && m_soft_axis_tvalid))
  else $fatal(1, "seed %0d: m_axis and m_soft_axis TVALID high in the same cycle", seed);

  // Input stream, as driven by the testbench
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ))
  else $fatal(1, "seed %0d: s_axis beat changed or withdrawn under backpressure", seed);

  // APB: setup then access, no wait states from the slave
  a_apb_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable)
  else $fatal(1, "seed %0d: APB setup phase not followed by an access phase", seed);

  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !s_apb_pready |=> s_apb_psel && s_apb_penable &&
      $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ))
  else $fatal(1, "seed %0d: APB request changed before PREADY", seed);

  a_apb_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable |-> s_apb_pready)
  else $fatal(1, "seed %0d: PREADY low in an access phase", seed);
endmodule
