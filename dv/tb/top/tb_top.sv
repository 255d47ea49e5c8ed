// Top-level testbench of ekt_top

module tb_top #(
    parameter integer NENG = 1,
    parameter integer MPAR = 2,
    parameter integer LLR_WIDTH = 5
);
  localparam integer IN_DATA_W = `EKT_IN_SAMPLES_M(MPAR) * LLR_WIDTH;
  localparam integer OUT_W = `EKT_OUT_W_M(MPAR);
  localparam integer SOFT_W = `EKT_SOFT_POS_M(MPAR) * `EKT_SOFT_BYTE_W;
  localparam integer ENC_IN_W = `EKT_ENC_IN_W_M(MPAR);
  localparam integer ENC_OUT_W = `EKT_ENC_OUT_W_M(MPAR);

  logic clk;
  wire [OUT_W-1:0] m_axis_tdata;
  wire [SOFT_W-1:0] m_soft_axis_tdata;
  wire [ENC_OUT_W-1:0] m_enc_axis_tdata;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  tb_top_if bus (.clk(clk));

  assign bus.m_axis_tdata = `EKT_TB_OUT_W'(m_axis_tdata);
  assign bus.m_soft_axis_tdata = `EKT_TB_SOFT_W'(m_soft_axis_tdata);
  assign bus.m_enc_axis_tdata = `EKT_TB_ENC_OUT_W'(m_enc_axis_tdata);

  ekt_top #(
      .NENG(NENG),
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .test_en(bus.test_en),
      .s_axis_tvalid(bus.s_axis_tvalid),
      .s_axis_tready(bus.s_axis_tready),
      .s_axis_tdata(bus.s_axis_tdata[IN_DATA_W-1:0]),
      .s_axis_tlast(bus.s_axis_tlast),
      .s_axis_tuser(bus.s_axis_tuser),
      .m_axis_tvalid(bus.m_axis_tvalid),
      .m_axis_tready(bus.m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(bus.m_axis_tlast),
      .m_axis_tuser(bus.m_axis_tuser),
      .m_soft_axis_tvalid(bus.m_soft_axis_tvalid),
      .m_soft_axis_tready(bus.m_soft_axis_tready),
      .m_soft_axis_tdata(m_soft_axis_tdata),
      .m_soft_axis_tlast(bus.m_soft_axis_tlast),
      .m_soft_axis_tuser(bus.m_soft_axis_tuser),
      .s_apb_psel(bus.s_apb_psel),
      .s_apb_penable(bus.s_apb_penable),
      .s_apb_pwrite(bus.s_apb_pwrite),
      .s_apb_paddr(bus.s_apb_paddr),
      .s_apb_pwdata(bus.s_apb_pwdata),
      .s_apb_pstrb(bus.s_apb_pstrb),
      .s_apb_pprot(bus.s_apb_pprot),
      .s_apb_pready(bus.s_apb_pready),
      .s_apb_prdata(bus.s_apb_prdata),
      .s_apb_pslverr(bus.s_apb_pslverr),
      .irq(bus.irq),
      .s_enc_axis_tvalid(bus.s_enc_axis_tvalid),
      .s_enc_axis_tready(bus.s_enc_axis_tready),
      .s_enc_axis_tdata(bus.s_enc_axis_tdata[ENC_IN_W-1:0]),
      .s_enc_axis_tlast(bus.s_enc_axis_tlast),
      .s_enc_axis_tuser(bus.s_enc_axis_tuser),
      .m_enc_axis_tvalid(bus.m_enc_axis_tvalid),
      .m_enc_axis_tready(bus.m_enc_axis_tready),
      .m_enc_axis_tdata(m_enc_axis_tdata),
      .m_enc_axis_tlast(bus.m_enc_axis_tlast),
      .m_enc_axis_tuser(bus.m_enc_axis_tuser)
  );

  tb_top_handshakes handshakes (
      .clk(clk),
      .rst_n(bus.rst_n),
      .s_axis_tvalid(bus.s_axis_tvalid),
      .s_axis_tready(bus.s_axis_tready),
      .s_axis_tdata(bus.s_axis_tdata),
      .s_axis_tlast(bus.s_axis_tlast),
      .s_axis_tuser(bus.s_axis_tuser),
      .m_axis_tvalid(bus.m_axis_tvalid),
      .m_axis_tready(bus.m_axis_tready),
      .m_axis_tdata(bus.m_axis_tdata),
      .m_axis_tlast(bus.m_axis_tlast),
      .m_axis_tuser(bus.m_axis_tuser),
      .m_soft_axis_tvalid(bus.m_soft_axis_tvalid),
      .m_soft_axis_tready(bus.m_soft_axis_tready),
      .m_soft_axis_tdata(bus.m_soft_axis_tdata),
      .m_soft_axis_tlast(bus.m_soft_axis_tlast),
      .m_soft_axis_tuser(bus.m_soft_axis_tuser),
      .s_apb_psel(bus.s_apb_psel),
      .s_apb_penable(bus.s_apb_penable),
      .s_apb_pwrite(bus.s_apb_pwrite),
      .s_apb_paddr(bus.s_apb_paddr),
      .s_apb_pwdata(bus.s_apb_pwdata),
      .s_apb_pstrb(bus.s_apb_pstrb),
      .s_apb_pready(bus.s_apb_pready)
  );

  tb_top_enc_handshakes enc_handshakes (
      .clk(clk),
      .rst_n(bus.rst_n),
      .s_enc_axis_tvalid(bus.s_enc_axis_tvalid),
      .s_enc_axis_tready(bus.s_enc_axis_tready),
      .s_enc_axis_tdata(bus.s_enc_axis_tdata),
      .s_enc_axis_tlast(bus.s_enc_axis_tlast),
      .s_enc_axis_tuser(bus.s_enc_axis_tuser),
      .m_enc_axis_tvalid(bus.m_enc_axis_tvalid),
      .m_enc_axis_tready(bus.m_enc_axis_tready),
      .m_enc_axis_tdata(bus.m_enc_axis_tdata),
      .m_enc_axis_tlast(bus.m_enc_axis_tlast),
      .m_enc_axis_tuser(bus.m_enc_axis_tuser)
  );

  initial begin
    int seed;
    string test_name;
    tb_top_env env;
    tb_top_test test;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME given");

    ekt_stream_widths::set(MPAR);
    ekt_dpi_profile_reset(LLR_WIDTH);
    env = new(bus, LLR_WIDTH, NENG, MPAR, seed);
    env.init();
    test = tb_top_select_test(env, test_name);
    if (test == null) test = tb_top_select_enc_test(env, test_name);
    if (test == null) test = tb_top_select_flight_test(env, test_name);
    if (test == null) test = tb_top_select_status_test(env, test_name);
    if (test == null) test = tb_top_select_exit_test(env, test_name);
    if (test == null) test = tb_top_select_apb_reset_test(env, test_name);
    if (test == null) test = tb_top_select_soft_test(env, test_name);
    if (test == null) test = tb_top_select_adapt_test(env, test_name);
    if (test == null) test = tb_top_select_cube_test(env, test_name);
    if (test == null) test = tb_top_select_enc_rate_test(env, test_name);
    if (test == null) $fatal(1, "unknown test %s", test_name);

    fork
      env.run();
    join_none
    test.run_test();
    $finish;
  end
endmodule
