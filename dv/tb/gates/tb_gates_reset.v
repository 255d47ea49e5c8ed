// Reset from X of the gate-level netlist in Icarus
`timescale 1ns / 1ps

module tb_gates_reset;

  localparam integer LLR_WIDTH = `EKT_NETLIST_LLR_WIDTH;
  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 300;
  localparam integer NAME_W = 8 * 24;

  reg clk;
  reg rst_n;
  reg test_en;
  reg s_axis_tvalid;
  reg [32*LLR_WIDTH-1:0] s_axis_tdata;
  reg s_axis_tlast;
  reg [2:0] s_axis_tuser;
  reg m_axis_tready;
  reg m_soft_axis_tready;
  reg s_apb_psel;
  reg s_apb_penable;
  reg s_apb_pwrite;
  reg [11:0] s_apb_paddr;
  reg [31:0] s_apb_pwdata;
  reg [3:0] s_apb_pstrb;
  reg [2:0] s_apb_pprot;
  reg s_enc_axis_tvalid;
  reg [31:0] s_enc_axis_tdata;
  reg s_enc_axis_tlast;
  reg [2:0] s_enc_axis_tuser;
  reg m_enc_axis_tready;

  wire s_axis_tready;
  wire m_axis_tvalid;
  wire [31:0] m_axis_tdata;
  wire m_axis_tlast;
  wire [31:0] m_axis_tuser;
  wire m_soft_axis_tvalid;
  wire [255:0] m_soft_axis_tdata;
  wire m_soft_axis_tlast;
  wire [31:0] m_soft_axis_tuser;
  wire s_apb_pready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pslverr;
  wire irq;
  wire s_enc_axis_tready;
  wire m_enc_axis_tvalid;
  wire [31:0] m_enc_axis_tdata;
  wire m_enc_axis_tlast;
  wire m_enc_axis_tuser;

  ekt_top_netlist dut (
      .clk(clk),
      .rst_n(rst_n),
      .test_en(test_en),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .m_soft_axis_tvalid(m_soft_axis_tvalid),
      .m_soft_axis_tready(m_soft_axis_tready),
      .m_soft_axis_tdata(m_soft_axis_tdata),
      .m_soft_axis_tlast(m_soft_axis_tlast),
      .m_soft_axis_tuser(m_soft_axis_tuser),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .s_enc_axis_tvalid(s_enc_axis_tvalid),
      .s_enc_axis_tready(s_enc_axis_tready),
      .s_enc_axis_tdata(s_enc_axis_tdata),
      .s_enc_axis_tlast(s_enc_axis_tlast),
      .s_enc_axis_tuser(s_enc_axis_tuser),
      .m_enc_axis_tvalid(m_enc_axis_tvalid),
      .m_enc_axis_tready(m_enc_axis_tready),
      .m_enc_axis_tdata(m_enc_axis_tdata),
      .m_enc_axis_tlast(m_enc_axis_tlast),
      .m_enc_axis_tuser(m_enc_axis_tuser)
  );

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  integer errors;
  integer checks;
  integer apb_done;
  integer cycle;
  reg checking;
  reg in_reset;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // One line per control output
  task check_all;
    begin
      check_known("s_axis_tready", s_axis_tready, 1'b1);
      check_known("m_axis_tvalid", m_axis_tvalid, 1'b1);
      check_known("m_axis_tlast", m_axis_tlast, 1'b0);
      check_known("m_soft_axis_tvalid", m_soft_axis_tvalid, 1'b1);
      check_known("m_soft_axis_tlast", m_soft_axis_tlast, 1'b0);
      check_known("s_apb_pready", s_apb_pready, 1'b1);
      check_known("s_apb_pslverr", s_apb_pslverr, 1'b0);
      check_known("irq", irq, 1'b0);
      check_known("s_enc_axis_tready", s_enc_axis_tready, 1'b1);
      check_known("m_enc_axis_tvalid", m_enc_axis_tvalid, 1'b1);
      check_known("m_enc_axis_tlast", m_enc_axis_tlast, 1'b0);
      check_known("m_enc_axis_tuser", m_enc_axis_tuser, 1'b0);
    end
  endtask

  // Every output must be 0 or 1, and a handshake output low in reset
  task check_known;
    input [NAME_W-1:0] name;
    input value;
    input low_in_reset;
    begin
      checks = checks + 1;
      if (value !== 1'b0 && value !== 1'b1) begin
        errors = errors + 1;
        if (errors <= 20) $display("ERROR: %0s is %b in cycle %0d", name, value, cycle);
      end else if (in_reset && low_in_reset && value !== 1'b0) begin
        errors = errors + 1;
        if (errors <= 20) $display("ERROR: %0s is high in reset cycle %0d", name, cycle);
      end
      if (!checking) $display("checked output: %0s", name);
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    apb_done = 0;
    checking = 1'b0;
    in_reset = 1'b1;

    // Inputs idle, every register of the netlist still X
    rst_n = 1'b0;
    test_en = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = {32 * LLR_WIDTH{1'b0}};
    s_axis_tlast = 1'b0;
    s_axis_tuser = 3'd0;
    m_axis_tready = 1'b1;
    m_soft_axis_tready = 1'b1;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = 12'd0;
    s_apb_pwdata = 32'd0;
    s_apb_pstrb = 4'd0;
    s_apb_pprot = 3'd0;
    s_enc_axis_tvalid = 1'b0;
    s_enc_axis_tdata = 32'd0;
    s_enc_axis_tlast = 1'b0;
    s_enc_axis_tuser = 3'd0;
    m_enc_axis_tready = 1'b1;

    // The first edge loads the reset values, so checks begin after it
    @(posedge clk);
    #0.2 check_all;
    checking = 1'b1;
    repeat (RESET_CYCLES - 1) begin
      @(posedge clk);
      #0.2 check_all;
    end

    // An APB read in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    s_apb_psel = 1'b1;
    @(negedge clk);
    s_apb_penable = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(posedge clk);
      #0.2 check_all;
      @(negedge clk);
      if (s_apb_penable && s_apb_pready === 1'b1) begin
        apb_done = apb_done + 1;
        s_apb_psel = 1'b0;
        s_apb_penable = 1'b0;
      end
    end

    if (apb_done != 1) begin
      errors = errors + 1;
      $display("ERROR: the APB read after reset completed %0d times", apb_done);
    end
    $display("%0d checks over %0d cycles, %0d errors", checks, RESET_CYCLES + CHECK_CYCLES, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
