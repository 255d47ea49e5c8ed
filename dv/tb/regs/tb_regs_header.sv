// Register header for software against the interface chapter and the RTL
`include "ekt_defs.vh"
`include "ekt_dpi.svh"

module tb_regs_header #(
    parameter integer NENG = 1,
    parameter integer MPAR = 2,
    parameter integer LLR_WIDTH = 5
);

  import "DPI-C" function int ekt_dpi_regs_macro(
    input string name,
    input int a,
    input int b,
    output int found
  );

  localparam integer Q = LLR_WIDTH;
  localparam integer IN_SAMPLES = `EKT_IN_SAMPLES_M(MPAR);
  localparam integer OUT_W = `EKT_OUT_W_M(MPAR);
  localparam integer SOFT_W = `EKT_SOFT_POS_M(MPAR) * `EKT_SOFT_BYTE_W;
  // The model packs its output in words of 32 bits or positions
  localparam integer MODEL_WORD_W = 32;
  localparam integer VMAX = (1 << Q) - 1;
  localparam integer BETA_MAX = (1 << (Q + 1)) - 1;

  int errors = 0;
  int comparisons = 0;
  string source_name = "";

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_axis_tvalid = 1'b0;
  wire s_axis_tready;
  logic [IN_SAMPLES*Q-1:0] s_axis_tdata = '0;
  logic s_axis_tlast = 1'b0;
  logic [2:0] s_axis_tuser = '0;
  wire m_axis_tvalid;
  logic m_axis_tready = 1'b1;
  wire [OUT_W-1:0] m_axis_tdata;
  wire m_axis_tlast;
  wire [31:0] m_axis_tuser;
  wire m_soft_axis_tvalid;
  logic m_soft_axis_tready = 1'b1;
  wire [SOFT_W-1:0] m_soft_axis_tdata;
  wire m_soft_axis_tlast;
  wire [31:0] m_soft_axis_tuser;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  wire irq;
  wire s_enc_axis_tready;
  wire m_enc_axis_tvalid;
  wire [31:0] m_enc_axis_tdata;
  wire m_enc_axis_tlast;
  wire m_enc_axis_tuser;

  always #5 clk = ~clk;

  ekt_top #(
      .NENG(NENG),
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .test_en(1'b0),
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
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(3'b000),
      .s_apb_pready(pready),
      .s_apb_prdata(prdata),
      .s_apb_pslverr(pslverr),
      .irq(irq),
      .s_enc_axis_tvalid(1'b0),
      .s_enc_axis_tready(s_enc_axis_tready),
      .s_enc_axis_tdata(32'h0),
      .s_enc_axis_tlast(1'b0),
      .s_enc_axis_tuser(3'b000),
      .m_enc_axis_tvalid(m_enc_axis_tvalid),
      .m_enc_axis_tready(1'b1),
      .m_enc_axis_tdata(m_enc_axis_tdata),
      .m_enc_axis_tlast(m_enc_axis_tlast),
      .m_enc_axis_tuser(m_enc_axis_tuser)
  );

  // Header macros by name, and the names looked up so far
  bit looked_up[string];

  function automatic int h(string name, int a = 0, int b = 0);
    int found;
    int value = ekt_dpi_regs_macro(name, a, b, found);
    if (found == 0) begin
      $display("mismatch: the header has no macro %s", name);
      errors++;
    end
    looked_up[name] = 1;
    return value;
  endfunction

  function automatic void compare(string what, logic [31:0] got, logic [31:0] expected);
    comparisons++;
    if (got !== expected) begin
      $display("mismatch %s%s: got 0x%08x, expected 0x%08x", what, source_name, got, expected);
      errors++;
    end
  endfunction

  function automatic int mask(int width);
    return (width >= 32) ? -1 : (1 << width) - 1;
  endfunction

  // Macro arguments shown in messages
  function automatic string args(string name, int a, int b = -1);
    return (b < 0) ? $sformatf("%s(%0d)", name, a) : $sformatf("%s(%0d, %0d)", name, a, b);
  endfunction

  // Addresses, bits and field constants against the RTL's own defines
  task automatic rtl_map();
    source_name = " against ekt_defs.vh";
    compare("EKT_REG_ID", h("EKT_REG_ID"), `EKT_REG_ID);
    compare("EKT_REG_CONFIG", h("EKT_REG_CONFIG"), `EKT_REG_CONFIG);
    compare("EKT_REG_ENGINE_EN", h("EKT_REG_ENGINE_EN"), `EKT_REG_ENGINE_EN);
    compare("EKT_REG_COMMIT", h("EKT_REG_COMMIT"), `EKT_REG_COMMIT);
    compare("EKT_REG_IRQ_STATUS", h("EKT_REG_IRQ_STATUS"), `EKT_REG_IRQ_STATUS);
    compare("EKT_REG_IRQ_ENABLE", h("EKT_REG_IRQ_ENABLE"), `EKT_REG_IRQ_ENABLE);
    compare("EKT_REG_STATUS", h("EKT_REG_STATUS"), `EKT_REG_STATUS);
    compare("EKT_REG_COUNT_CLEAR", h("EKT_REG_COUNT_CLEAR"), `EKT_REG_COUNT_CLEAR);
    compare("EKT_REG_FRAMES", h("EKT_REG_FRAMES"), `EKT_REG_FRAMES);
    compare("EKT_REG_FAILURES", h("EKT_REG_FAILURES"), `EKT_REG_FAILURES);
    compare("EKT_REG_LENERRS", h("EKT_REG_LENERRS"), `EKT_REG_LENERRS);
    compare("EKT_REG_SKIP_ROWS", h("EKT_REG_SKIP_ROWS"), `EKT_REG_SKIP_ROWS);
    compare("EKT_REG_SKIP_COLS", h("EKT_REG_SKIP_COLS"), `EKT_REG_SKIP_COLS);
    compare("EKT_REG_SKIP_Z", h("EKT_REG_SKIP_Z"), `EKT_REG_SKIP_Z);
    compare("EKT_REG_HIST_COUNT", h("EKT_REG_HIST_COUNT"), `EKT_NHALF);
    for (int n = 0; n < `EKT_NHALF; n++)
      compare(args("EKT_REG_HIST", n), h("EKT_REG_HIST", n), `EKT_REG_HIST_BASE + 4 * n);
    compare("EKT_PROF_COUNT", h("EKT_PROF_COUNT"), `EKT_NPROF);
    for (int p = 0; p < `EKT_NPROF; p++) begin
      int base = `EKT_REG_PROF_BASE + p * `EKT_REG_PROF_STRIDE;
      compare(args("EKT_PROF_BASE", p), h("EKT_PROF_BASE", p), base);
      compare(args("EKT_REG_PROF_CTRL", p), h("EKT_REG_PROF_CTRL", p), base + `EKT_PROF_CTRL);
      compare(args("EKT_REG_PROF_SHORT", p), h("EKT_REG_PROF_SHORT", p), base + `EKT_PROF_SHORTEN);
      for (int i = 0; i < 4; i++) begin
        compare(args("EKT_REG_PROF_ALPHA", p, i), h("EKT_REG_PROF_ALPHA", p, i),
                base + `EKT_PROF_ALPHA0 + 4 * i);
        compare(args("EKT_REG_PROF_BETA", p, i), h("EKT_REG_PROF_BETA", p, i),
                base + `EKT_PROF_BETA0 + 4 * i);
      end
    end
    compare("EKT_REG_ID_VALUE", h("EKT_REG_ID_VALUE"), `EKT_ID_VALUE);
    compare("EKT_IRQ_FRAME", h("EKT_IRQ_FRAME"), 1 << `EKT_IRQ_FRAME);
    compare("EKT_IRQ_FAIL", h("EKT_IRQ_FAIL"), 1 << `EKT_IRQ_FAIL);
    compare("EKT_IRQ_LENERR", h("EKT_IRQ_LENERR"), 1 << `EKT_IRQ_LENERR);

    // Field constants of the RTL
    compare("EKT_PROF_CTRL_CODE_W", h("EKT_PROF_CTRL_CODE_W"), `EKT_CODE_W);
    compare("EKT_PROF_CODE_128_106", h("EKT_PROF_CODE_128_106"), `EKT_CODE_T3);
    compare("EKT_PROF_CODE_128_113", h("EKT_PROF_CODE_128_113"), `EKT_CODE_T2);
    compare("EKT_PROF_CODE_128_120", h("EKT_PROF_CODE_128_120"), `EKT_CODE_T1);
    compare("EKT_PROF_CODE_3D", h("EKT_PROF_CODE_3D"), `EKT_CODE_3D);
    compare("EKT_PROF_3D_SHORT_MAX", h("EKT_PROF_3D_SHORT_MAX"), `EKT_SMAX3);
    compare("EKT_PROF_3D_LIMIT_MAX", h("EKT_PROF_3D_LIMIT_MAX"), `EKT_LIMIT3_MAX);
    compare("EKT_PROF_CTRL_LIMIT_W", h("EKT_PROF_CTRL_LIMIT_W"), `EKT_LIMIT_W);
    compare("EKT_PROF_SHORT_SROW_W", h("EKT_PROF_SHORT_SROW_W"), `EKT_SHORT_W);
    compare("EKT_PROF_SHORT_SCOL_W", h("EKT_PROF_SHORT_SCOL_W"), `EKT_SHORT_W);
    compare("EKT_PROF_SHORT_MAX", h("EKT_PROF_SHORT_MAX"), `EKT_SMAX);
    compare("EKT_PROF_ALPHA_W", h("EKT_PROF_ALPHA_W"), `EKT_ALPHA_W);
    compare("EKT_PROF_ALPHA_MAX", h("EKT_PROF_ALPHA_MAX"), `EKT_ALPHA_MAX);
    compare("EKT_FRAME_ST_HALF_LSB", h("EKT_FRAME_ST_HALF_LSB"), `EKT_ST_HALF_LSB);
    compare("EKT_FRAME_ST_HALF_W", h("EKT_FRAME_ST_HALF_W"), `EKT_HALF_W);
    compare("EKT_FRAME_ST_CORR_LSB", h("EKT_FRAME_ST_CORR_LSB"), `EKT_ST_CORR_LSB);
    compare("EKT_FRAME_ST_CORR_W", h("EKT_FRAME_ST_CORR_W"), `EKT_ST_CORR_W);
    compare("EKT_FRAME_ST_FAIL", h("EKT_FRAME_ST_FAIL"), 1 << `EKT_ST_FAIL_BIT);
    compare("EKT_FRAME_ST_LENERR", h("EKT_FRAME_ST_LENERR"), 1 << `EKT_ST_LENERR_BIT);
    compare("EKT_FRAME_ST_PROF_LSB", h("EKT_FRAME_ST_PROF_LSB"), `EKT_ST_PROF_LSB);
    compare("EKT_FRAME_ST_PROF_W", h("EKT_FRAME_ST_PROF_W"), `EKT_PROF_W);
    compare("EKT_SOFT_BEAT_POSITIONS", h("EKT_SOFT_BEAT_POSITIONS"), `EKT_SOFT_POS_M(8));
    compare("EKT_SOFT_BEAT_POSITIONS_M16", h("EKT_SOFT_BEAT_POSITIONS_M16"), `EKT_SOFT_POS_M(16));
    compare("EKT_SOFT_BYTE_W", h("EKT_SOFT_BYTE_W"), `EKT_SOFT_BYTE_W);
    compare("EKT_SOFT_MAG_LSB", h("EKT_SOFT_MAG_LSB"), `EKT_SB_MAG_LSB);
    compare("EKT_SOFT_MAG_W", h("EKT_SOFT_MAG_W"), `EKT_SB_MAG_W);
    compare("EKT_SOFT_SIGN_LSB", h("EKT_SOFT_SIGN_LSB"), `EKT_SB_SIGN_BIT);
    compare("EKT_SOFT_D_LSB", h("EKT_SOFT_D_LSB"), `EKT_SB_D_BIT);
    source_name = "";

    // Soft stream width of the top level
    compare("m_soft_axis_tdata width of ekt_top against the soft beat macros",
            $bits(dut.m_soft_axis_tdata), soft_beat_positions() * h("EKT_SOFT_BYTE_W"));
  endtask

  function automatic int soft_beat_positions();
    return (MPAR == 16) ? h("EKT_SOFT_BEAT_POSITIONS_M16") : h("EKT_SOFT_BEAT_POSITIONS");
  endfunction

  // Reset words of the interface chapter
  function automatic int chapter_ctrl_reset(int q);
    return (3 << 8) | (1 << 16) | (((1 << q) - 1) << 24);
  endfunction

  function automatic int chapter_alpha(int half);
    int table_value[8] = '{0, 4, 6, 8, 10, 12, 13, 14};
    return (half <= 8) ? table_value[half-1] : 15;
  endfunction

  function automatic int chapter_beta(int half, int q);
    int table_value[8] = '{3, 5, 7, 9, 11, 13, 14, 15};
    return table_value[(half<=8)?half-1 : 7] << (q - 4);
  endfunction

  function automatic int chapter_table_word(bit beta, int i, int q);
    int word = 0;
    for (int n = 0; n < 4; n++)
      word |= (beta ? chapter_beta(4 * i + n + 1, q) : chapter_alpha(4 * i + n + 1)) << (8 * n);
    return word;
  endfunction

  task automatic chapter_field(string prefix, int lsb, int width);
    compare({prefix, "_LSB"}, h({prefix, "_LSB"}), lsb);
    compare({prefix, "_W"}, h({prefix, "_W"}), width);
  endtask

  // Fields and reset values as the interface chapter gives them
  task automatic chapter();
    source_name = " against the interface chapter";
    chapter_field("EKT_CONFIG_NENG", 0, 4);
    chapter_field("EKT_CONFIG_MPAR", 4, 4);
    chapter_field("EKT_CONFIG_LLR_WIDTH", 8, 4);
    chapter_field("EKT_CONFIG_MPAR_HIGH", 12, 1);
    compare("EKT_ENGINE_EN_LSB", h("EKT_ENGINE_EN_LSB"), 0);
    for (int p = 0; p < 8; p++) compare(args("EKT_COMMIT_PROF", p), h("EKT_COMMIT_PROF", p), 1 << p);
    compare("EKT_IRQ_FRAME", h("EKT_IRQ_FRAME"), 1 << 0);
    compare("EKT_IRQ_FAIL", h("EKT_IRQ_FAIL"), 1 << 1);
    compare("EKT_IRQ_LENERR", h("EKT_IRQ_LENERR"), 1 << 2);
    compare("EKT_STATUS_ENGINE_BUSY_LSB", h("EKT_STATUS_ENGINE_BUSY_LSB"), 0);
    compare("EKT_STATUS_INGRESS_BUSY", h("EKT_STATUS_INGRESS_BUSY"), 1 << 8);
    compare("EKT_STATUS_EGRESS_BUSY", h("EKT_STATUS_EGRESS_BUSY"), 1 << 9);
    compare("EKT_COUNT_CLEAR_ALL", h("EKT_COUNT_CLEAR_ALL"), 1 << 0);

    chapter_field("EKT_PROF_CTRL_CODE", 0, 2);
    chapter_field("EKT_PROF_CTRL_LIMIT", 8, 3);
    chapter_field("EKT_PROF_CTRL_ET", 16, 1);
    chapter_field("EKT_PROF_CTRL_EXPORT", 17, 1);
    chapter_field("EKT_PROF_CTRL_ADAPT", 18, 1);
    chapter_field("EKT_PROF_CTRL_THR", 24, 6);
    compare("EKT_PROF_CODE_128_106", h("EKT_PROF_CODE_128_106"), 0);
    compare("EKT_PROF_CODE_128_113", h("EKT_PROF_CODE_128_113"), 1);
    compare("EKT_PROF_CODE_128_120", h("EKT_PROF_CODE_128_120"), 2);
    compare("EKT_PROF_CODE_3D", h("EKT_PROF_CODE_3D"), 3);
    compare("EKT_PROF_3D_SHORT_MAX", h("EKT_PROF_3D_SHORT_MAX"), 12);
    compare("EKT_PROF_3D_LIMIT_MAX", h("EKT_PROF_3D_LIMIT_MAX"), 5);
    chapter_field("EKT_PROF_SHORT_SROW", 0, 6);
    chapter_field("EKT_PROF_SHORT_SCOL", 16, 6);
    compare("EKT_PROF_SHORT_MAX", h("EKT_PROF_SHORT_MAX"), 48);
    for (int j = 0; j < 4; j++)
      compare(args("EKT_PROF_TABLE_LSB", j), h("EKT_PROF_TABLE_LSB", j), 8 * j);
    compare("EKT_PROF_ALPHA_W", h("EKT_PROF_ALPHA_W"), 5);
    compare("EKT_PROF_ALPHA_MAX", h("EKT_PROF_ALPHA_MAX"), 16);
    compare("EKT_PROF_BETA_W", h("EKT_PROF_BETA_W"), 7);

    chapter_field("EKT_FRAME_ST_HALF", 0, 5);
    chapter_field("EKT_FRAME_ST_CORR", 5, 15);
    compare("EKT_FRAME_ST_FAIL", h("EKT_FRAME_ST_FAIL"), 1 << 20);
    compare("EKT_FRAME_ST_LENERR", h("EKT_FRAME_ST_LENERR"), 1 << 21);
    chapter_field("EKT_FRAME_ST_PROF", 22, 3);

    compare("EKT_SOFT_BEAT_POSITIONS", h("EKT_SOFT_BEAT_POSITIONS"), 32);
    compare("EKT_SOFT_BEAT_POSITIONS_M16", h("EKT_SOFT_BEAT_POSITIONS_M16"), 64);
    compare("EKT_SOFT_BYTE_W", h("EKT_SOFT_BYTE_W"), 8);
    chapter_field("EKT_SOFT_MAG", 0, 6);
    chapter_field("EKT_SOFT_SIGN", 6, 1);
    chapter_field("EKT_SOFT_D", 7, 1);

    // Reset values, at every sample width the block allows
    compare("EKT_REG_ID_VALUE", h("EKT_REG_ID_VALUE"), 32'h454B_5401);
    compare("EKT_REG_IRQ_ENABLE_RESET", h("EKT_REG_IRQ_ENABLE_RESET"), 0);
    compare("EKT_REG_PROF_SHORT_RESET", h("EKT_REG_PROF_SHORT_RESET"), 0);
    compare("EKT_PROF_CTRL_LIMIT_RESET", h("EKT_PROF_CTRL_LIMIT_RESET"), 3);
    compare("EKT_PROF_CTRL_ET_RESET", h("EKT_PROF_CTRL_ET_RESET"), 1);
    compare("EKT_PROF_CTRL_EXPORT_RESET", h("EKT_PROF_CTRL_EXPORT_RESET"), 0);
    compare("EKT_PROF_CTRL_ADAPT_RESET", h("EKT_PROF_CTRL_ADAPT_RESET"), 0);
    for (int q = 4; q <= 6; q++) begin
      compare(args("EKT_PROF_CTRL_RESET", q), h("EKT_PROF_CTRL_RESET", q), chapter_ctrl_reset(q));
      for (int i = 0; i < 4; i++)
        compare(args("EKT_PROF_BETA_RESET", i, q), h("EKT_PROF_BETA_RESET", i, q),
                chapter_table_word(1, i, q));
    end
    for (int i = 0; i < 4; i++)
      compare(args("EKT_PROF_ALPHA_RESET", i), h("EKT_PROF_ALPHA_RESET", i),
              chapter_table_word(0, i, 5));
    source_name = "";
  endtask

  // APB transfer, PSLVERR checked against the expectation
  task automatic apb(bit write, int addr, int wdata, bit expect_error, output int rdata);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= 12'(addr);
    pwdata <= wdata;
    pstrb <= write ? 4'hF : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    rdata = prdata;
    if (!pready) begin
      $display("mismatch: PREADY low in the access phase at 0x%03x", addr);
      errors++;
    end
    if (pslverr !== expect_error) begin
      $display("mismatch: %s 0x%03x = 0x%08x, PSLVERR %0d, expected %0d", write ? "write" : "read",
               addr, wdata, pslverr, expect_error);
      errors++;
    end
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write_reg(int addr, int data, bit expect_error = 0);
    int unused;
    apb(1, addr, data, expect_error, unused);
  endtask

  task automatic read_reg(int addr, output int data, input bit expect_error = 0);
    apb(0, addr, 0, expect_error, data);
  endtask

  task automatic expect_reg(string what, int addr, int expected);
    int value;
    read_reg(addr, value);
    compare(what, value, expected);
  endtask

  // Reset values read at the ports, each against its header macro
  task automatic reset_values();
    int value;
    expect_reg("ID against EKT_REG_ID_VALUE", h("EKT_REG_ID"), h("EKT_REG_ID_VALUE"));
    read_reg(h("EKT_REG_CONFIG"), value);
    compare("CONFIG", value, (NENG << h("EKT_CONFIG_NENG_LSB")) |
            ((MPAR & mask(h("EKT_CONFIG_MPAR_W"))) << h("EKT_CONFIG_MPAR_LSB")) |
            ((MPAR >> h("EKT_CONFIG_MPAR_W")) << h("EKT_CONFIG_MPAR_HIGH_LSB")) |
            (LLR_WIDTH << h("EKT_CONFIG_LLR_WIDTH_LSB")));
    compare("CONFIG NENG field", (value >> h("EKT_CONFIG_NENG_LSB")) & mask(h("EKT_CONFIG_NENG_W")),
            NENG);
    compare("CONFIG MPAR and MPAR_HIGH fields",
            (((value >> h("EKT_CONFIG_MPAR_HIGH_LSB")) & mask(h("EKT_CONFIG_MPAR_HIGH_W")))
             << h("EKT_CONFIG_MPAR_W")) |
            ((value >> h("EKT_CONFIG_MPAR_LSB")) & mask(h("EKT_CONFIG_MPAR_W"))), MPAR);
    compare("CONFIG LLR_WIDTH field",
            (value >> h("EKT_CONFIG_LLR_WIDTH_LSB")) & mask(h("EKT_CONFIG_LLR_WIDTH_W")), LLR_WIDTH);
    expect_reg("ENGINE_EN after reset", h("EKT_REG_ENGINE_EN"),
               mask(NENG) << h("EKT_ENGINE_EN_LSB"));
    expect_reg("IRQ_ENABLE against EKT_REG_IRQ_ENABLE_RESET", h("EKT_REG_IRQ_ENABLE"),
               h("EKT_REG_IRQ_ENABLE_RESET"));
    for (int p = 0; p < 8; p++) begin
      read_reg(h("EKT_REG_PROF_CTRL", p), value);
      compare($sformatf("PROF[%0d].CTRL against EKT_PROF_CTRL_RESET(%0d)", p, Q), value,
              h("EKT_PROF_CTRL_RESET", Q));
      compare($sformatf("PROF[%0d].CTRL CODE field after reset", p),
              (value >> h("EKT_PROF_CTRL_CODE_LSB")) & mask(h("EKT_PROF_CTRL_CODE_W")),
              h("EKT_PROF_CODE_128_106"));
      compare($sformatf("PROF[%0d].CTRL LIMIT field after reset", p),
              (value >> h("EKT_PROF_CTRL_LIMIT_LSB")) & mask(h("EKT_PROF_CTRL_LIMIT_W")),
              h("EKT_PROF_CTRL_LIMIT_RESET"));
      compare($sformatf("PROF[%0d].CTRL ET field after reset", p),
              (value >> h("EKT_PROF_CTRL_ET_LSB")) & mask(h("EKT_PROF_CTRL_ET_W")),
              h("EKT_PROF_CTRL_ET_RESET"));
      compare($sformatf("PROF[%0d].CTRL EXPORT field after reset", p),
              (value >> h("EKT_PROF_CTRL_EXPORT_LSB")) & mask(h("EKT_PROF_CTRL_EXPORT_W")),
              h("EKT_PROF_CTRL_EXPORT_RESET"));
      compare($sformatf("PROF[%0d].CTRL ADAPT field after reset", p),
              (value >> h("EKT_PROF_CTRL_ADAPT_LSB")) & mask(h("EKT_PROF_CTRL_ADAPT_W")),
              h("EKT_PROF_CTRL_ADAPT_RESET"));
      compare($sformatf("PROF[%0d].CTRL THR field after reset", p),
              (value >> h("EKT_PROF_CTRL_THR_LSB")) & mask(h("EKT_PROF_CTRL_THR_W")), VMAX);
      expect_reg($sformatf("PROF[%0d].SHORT against EKT_REG_PROF_SHORT_RESET", p),
                 h("EKT_REG_PROF_SHORT", p), h("EKT_REG_PROF_SHORT_RESET"));
      for (int i = 0; i < 4; i++) begin
        expect_reg($sformatf("PROF[%0d].ALPHA %0d against EKT_PROF_ALPHA_RESET(%0d)", p, i, i),
                   h("EKT_REG_PROF_ALPHA", p, i), h("EKT_PROF_ALPHA_RESET", i));
        expect_reg($sformatf("PROF[%0d].BETA %0d against EKT_PROF_BETA_RESET(%0d, %0d)", p, i, i,
                             Q), h("EKT_REG_PROF_BETA", p, i), h("EKT_PROF_BETA_RESET", i, Q));
      end
    end
  endtask

  // Access types and the ends of the register arrays
  task automatic addresses_at_ports();
    string read_only[$] = '{"EKT_REG_ID", "EKT_REG_CONFIG", "EKT_REG_STATUS", "EKT_REG_FRAMES",
                           "EKT_REG_FAILURES", "EKT_REG_LENERRS", "EKT_REG_SKIP_ROWS",
                           "EKT_REG_SKIP_COLS", "EKT_REG_SKIP_Z"};
    int value;

    foreach (read_only[n]) write_reg(h(read_only[n]), -1, 1);
    for (int n = 0; n < h("EKT_REG_HIST_COUNT"); n++) write_reg(h("EKT_REG_HIST", n), -1, 1);
    expect_reg("ID after a rejected write", h("EKT_REG_ID"), h("EKT_REG_ID_VALUE"));
    expect_reg("COMMIT read", h("EKT_REG_COMMIT"), 0);
    expect_reg("COUNT_CLEAR read", h("EKT_REG_COUNT_CLEAR"), 0);

    write_reg(h("EKT_REG_ENGINE_EN"), -1);
    expect_reg("ENGINE_EN after a write of all ones", h("EKT_REG_ENGINE_EN"),
               mask(NENG) << h("EKT_ENGINE_EN_LSB"));
    write_reg(h("EKT_REG_IRQ_ENABLE"), -1);
    expect_reg("IRQ_ENABLE after a write of all ones", h("EKT_REG_IRQ_ENABLE"),
               h("EKT_IRQ_FRAME") | h("EKT_IRQ_FAIL") | h("EKT_IRQ_LENERR"));
    write_reg(h("EKT_REG_IRQ_ENABLE"), 0);

    read_reg(h("EKT_REG_HIST", h("EKT_REG_HIST_COUNT")), value, 1);
    read_reg(h("EKT_PROF_BASE", h("EKT_PROF_COUNT")), value, 1);
    read_reg(h("EKT_REG_PROF_BETA", 0, 4), value, 1);
  endtask

  // One profile register and its fields as the header places them, with the
  // largest value the interface chapter allows in each
  typedef struct {
    string name;
    int lsb;
    int width;
    int max;
  } field_t;

  // Every bit alone, then each field at its largest value and one above.
  // A bit outside the fields must read back zero, a bit inside must read
  // back or, where it alone exceeds the field's range, be rejected.
  task automatic walk_register(string name, int addr, field_t fields[$]);
    int value;
    for (int b = 0; b < 32; b++) begin
      int owner = -1;
      bit reject = 0;
      foreach (fields[f]) if (b >= fields[f].lsb && b < fields[f].lsb + fields[f].width) owner = f;
      if (owner >= 0) reject = (1 << (b - fields[owner].lsb)) > fields[owner].max;
      write_reg(addr, 0);
      write_reg(addr, 1 << b, reject);
      read_reg(addr, value);
      compare($sformatf("%s bit %0d alone (%s) read back", name, b,
                        (owner < 0) ? "no field" : fields[owner].name), value,
              (owner < 0 || reject) ? 0 : 1 << b);
    end
    foreach (fields[f]) begin
      write_reg(addr, 0);
      write_reg(addr, fields[f].max << fields[f].lsb);
      read_reg(addr, value);
      compare($sformatf("%s %s at its largest value read back", name, fields[f].name), value,
              fields[f].max << fields[f].lsb);
      if (fields[f].max < mask(fields[f].width)) begin
        write_reg(addr, (fields[f].max + 1) << fields[f].lsb, 1);
        read_reg(addr, value);
        compare($sformatf("%s %s one above its range read back", name, fields[f].name), value,
                fields[f].max << fields[f].lsb);
      end
    end
  endtask

  function automatic field_t field(string name, string prefix, int max);
    field_t result;
    result.name = name;
    result.lsb = h({prefix, "_LSB"});
    result.width = h({prefix, "_W"});
    result.max = max;
    return result;
  endfunction

  function automatic field_t table_field(string name, int j, bit beta);
    field_t result;
    result.name = $sformatf("%s %0d", name, j);
    result.lsb = h("EKT_PROF_TABLE_LSB", j);
    result.width = beta ? h("EKT_PROF_BETA_W") : h("EKT_PROF_ALPHA_W");
    result.max = beta ? BETA_MAX : h("EKT_PROF_ALPHA_MAX");
    return result;
  endfunction

  task automatic profile_fields(int p);
    field_t fields[$];
    int code_max = h("EKT_PROF_CODE_128_106");
    if (h("EKT_PROF_CODE_128_113") > code_max) code_max = h("EKT_PROF_CODE_128_113");
    if (h("EKT_PROF_CODE_128_120") > code_max) code_max = h("EKT_PROF_CODE_128_120");
    if (h("EKT_PROF_CODE_3D") > code_max) code_max = h("EKT_PROF_CODE_3D");
    fields.push_back(field("CODE", "EKT_PROF_CTRL_CODE", code_max));
    fields.push_back(field("LIMIT", "EKT_PROF_CTRL_LIMIT", mask(h("EKT_PROF_CTRL_LIMIT_W"))));
    fields.push_back(field("ET", "EKT_PROF_CTRL_ET", 1));
    fields.push_back(field("EXPORT", "EKT_PROF_CTRL_EXPORT", 1));
    fields.push_back(field("ADAPT", "EKT_PROF_CTRL_ADAPT", 1));
    fields.push_back(field("THR", "EKT_PROF_CTRL_THR", VMAX));
    walk_register($sformatf("PROF[%0d].CTRL", p), h("EKT_REG_PROF_CTRL", p), fields);
    fields.delete();
    fields.push_back(field("SROW", "EKT_PROF_SHORT_SROW", h("EKT_PROF_SHORT_MAX")));
    fields.push_back(field("SCOL", "EKT_PROF_SHORT_SCOL", h("EKT_PROF_SHORT_MAX")));
    walk_register($sformatf("PROF[%0d].SHORT", p), h("EKT_REG_PROF_SHORT", p), fields);
    for (int i = 0; i < 4; i++) begin
      fields.delete();
      for (int j = 0; j < 4; j++) fields.push_back(table_field("alpha", j, 0));
      walk_register($sformatf("PROF[%0d].ALPHA %0d", p, i), h("EKT_REG_PROF_ALPHA", p, i), fields);
      fields.delete();
      for (int j = 0; j < 4; j++) fields.push_back(table_field("beta", j, 1));
      walk_register($sformatf("PROF[%0d].BETA %0d", p, i), h("EKT_REG_PROF_BETA", p, i), fields);
    end
  endtask

  // The 3D limits at the header's fields: SHORT first makes a profile 3D,
  // CTRL first over a long shortening is refused, and either register one
  // step past a 3D limit is refused with nothing changed
  task automatic cube_rules(int p);
    int ctrl_addr = h("EKT_REG_PROF_CTRL", p);
    int short_addr = h("EKT_REG_PROF_SHORT", p);
    int s_max = h("EKT_PROF_3D_SHORT_MAX");
    int l_max = h("EKT_PROF_3D_LIMIT_MAX");
    int reset_ctrl = h("EKT_PROF_CTRL_RESET", Q);
    int cube = (h("EKT_PROF_CODE_3D") << h("EKT_PROF_CTRL_CODE_LSB")) |
        (reset_ctrl & ~(mask(h("EKT_PROF_CTRL_CODE_W")) << h("EKT_PROF_CTRL_CODE_LSB")) &
         ~(mask(h("EKT_PROF_CTRL_LIMIT_W")) << h("EKT_PROF_CTRL_LIMIT_LSB")));
    int cube_largest = cube | ((l_max - 1) << h("EKT_PROF_CTRL_LIMIT_LSB"));
    int cube_over = cube | (l_max << h("EKT_PROF_CTRL_LIMIT_LSB"));
    int short_largest = (s_max << h("EKT_PROF_SHORT_SROW_LSB")) | (s_max << h("EKT_PROF_SHORT_SCOL_LSB"));
    int short_long = (40 << h("EKT_PROF_SHORT_SROW_LSB")) | (40 << h("EKT_PROF_SHORT_SCOL_LSB"));

    write_reg(short_addr, short_long);
    write_reg(ctrl_addr, cube_largest, 1);
    expect_reg($sformatf("PROF[%0d].CTRL after code 3 over s = 40", p), ctrl_addr, reset_ctrl);
    write_reg(short_addr, short_largest);
    write_reg(ctrl_addr, cube_over, 1);
    expect_reg($sformatf("PROF[%0d].CTRL after code 3 one above EKT_PROF_3D_LIMIT_MAX", p), ctrl_addr,
               reset_ctrl);
    write_reg(ctrl_addr, cube_largest);
    expect_reg($sformatf("PROF[%0d].CTRL at code 3 and EKT_PROF_3D_LIMIT_MAX", p), ctrl_addr, cube_largest);
    write_reg(short_addr, (s_max + 1) << h("EKT_PROF_SHORT_SROW_LSB"), 1);
    write_reg(short_addr, (s_max + 1) << h("EKT_PROF_SHORT_SCOL_LSB"), 1);
    expect_reg($sformatf("PROF[%0d].SHORT after SROW and SCOL one above EKT_PROF_3D_SHORT_MAX", p),
               short_addr, short_largest);

    // Back to the reset values, CTRL first
    write_reg(ctrl_addr, reset_ctrl);
    write_reg(short_addr, h("EKT_REG_PROF_SHORT_RESET"));
    expect_reg($sformatf("PROF[%0d].CTRL restored", p), ctrl_addr, reset_ctrl);
    expect_reg($sformatf("PROF[%0d].SHORT restored", p), short_addr, h("EKT_REG_PROF_SHORT_RESET"));
  endtask

  // Output beats and the status of each TLAST beat
  logic [OUT_W-1:0] out_data[$];
  int out_user[$];
  int out_frame_beats[$];
  int out_beat_count = 0;

  always @(negedge clk) begin
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      out_data.push_back(m_axis_tdata);
      out_beat_count++;
      if (m_axis_tlast) begin
        out_user.push_back(m_axis_tuser);
        out_frame_beats.push_back(out_beat_count);
        out_beat_count = 0;
      end
    end
  end

  // Soft output beats, and the status of each TLAST beat
  logic [SOFT_W-1:0] soft_data[$];
  int soft_user[$];
  int soft_frame_beats[$];
  int soft_beat_count = 0;
  int soft_user_not_zero = 0;

  always @(negedge clk) begin
    if (rst_n && m_soft_axis_tvalid && m_soft_axis_tready) begin
      soft_data.push_back(m_soft_axis_tdata);
      soft_beat_count++;
      if (m_soft_axis_tlast) begin
        soft_user.push_back(m_soft_axis_tuser);
        soft_frame_beats.push_back(soft_beat_count);
        soft_beat_count = 0;
      end else if (m_soft_axis_tuser != 0) begin
        soft_user_not_zero++;
      end
    end
  end

  task automatic send_beats(logic [IN_SAMPLES*Q-1:0] beats[$], int first, int last, int p);
    for (int b = first; b <= last; b++) begin
      @(posedge clk);
      s_axis_tvalid <= 1'b1;
      s_axis_tdata <= beats[b];
      s_axis_tlast <= (b == beats.size() - 1);
      s_axis_tuser <= 3'(p);
      @(negedge clk);
      while (!s_axis_tready) @(negedge clk);
    end
    @(posedge clk);
    s_axis_tvalid <= 1'b0;
    s_axis_tlast <= 1'b0;
  endtask

  // Samples of a frame, packed IN_SAMPLES to a beat, and the same samples in
  // the model
  task automatic build_frame(int p, int s_rows, int s_cols, int beats_sent, bit random_data,
                             int flips, output logic [IN_SAMPLES*Q-1:0] beats[$]);
    int samples = (128 - s_rows) * (128 - s_cols);
    int expected_beats = (samples + IN_SAMPLES - 1) / IN_SAMPLES;
    int rmax = (1 << (Q - 1)) - 1;
    int flipped[$];
    for (int k = 0; k < flips; k++) flipped.push_back(k * (128 - s_cols + 1) + 3);
    ekt_dpi_frame_begin(Q, p);
    for (int b = 0; b < beats_sent; b++) begin
      logic [IN_SAMPLES*Q-1:0] beat = '0;
      for (int n = 0; n < IN_SAMPLES; n++) begin
        int index = IN_SAMPLES * b + n;
        int code;
        if (random_data) begin
          code = $urandom_range(mask(Q), 0);
        end else begin
          code = rmax;
          foreach (flipped[k]) if (flipped[k] == index) code |= 1 << (Q - 1);
        end
        if (index >= samples) code = 0;
        beat[n*Q+:Q] = Q'(code);
        ekt_dpi_frame_sample(code);
      end
      beats.push_back(beat);
    end
    ekt_dpi_frame_end();
    if (beats_sent > expected_beats) $fatal(1, "frame longer than its profile allows");
  endtask

  int status_seen[string];
  int halves[$];
  int failures = 0;
  int skip_rows = 0;
  int skip_cols = 0;

  // A decoded frame against the model, and its status word against the
  // header's fields
  // Beat b of the output stream from the model's words
  function automatic logic [OUT_W-1:0] model_beat(int b);
    int words = ekt_dpi_out_beats();
    logic [OUT_W-1:0] beat = '0;
    for (int i = 0; i < OUT_W / MODEL_WORD_W; i++) begin
      int word = b * (OUT_W / MODEL_WORD_W) + i;
      if (word < words) beat[i*MODEL_WORD_W+:MODEL_WORD_W] = ekt_dpi_out_data(word);
    end
    return beat;
  endfunction

  task automatic check_frame(int p, bit lenerr);
    int user = out_user[$];
    int beats = out_frame_beats[$];
    int ratio = OUT_W / MODEL_WORD_W;
    int expected_beats = (ekt_dpi_out_beats() + ratio - 1) / ratio;
    int wrong_beats = 0;
    if (beats != expected_beats || user != ekt_dpi_out_user()) begin
      $display("mismatch: frame of profile %0d has %0d beats and status 0x%08x, model %0d and 0x%08x",
               p, beats, user, expected_beats, ekt_dpi_out_user());
      errors++;
    end
    for (int b = 0; b < beats && b < expected_beats; b++) begin
      logic [OUT_W-1:0] got = out_data[out_data.size()-beats+b];
      if (got != model_beat(b)) begin
        if (wrong_beats == 0)
          $display("mismatch: frame of profile %0d beat %0d: got 0x%0x, expected 0x%0x", p, b,
                   got, model_beat(b));
        wrong_beats++;
      end
    end
    if (wrong_beats != 0) begin
      $display("mismatch: frame of profile %0d has %0d wrong beats", p, wrong_beats);
      errors++;
    end
    check_status(p, lenerr, user);
  endtask

  task automatic check_status(int p, bit lenerr, int user);
    int half = ekt_dpi_frame_half();
    int corrected = ekt_dpi_frame_corrected();
    int failure = ekt_dpi_frame_failure();
    int composed;
    composed = ((half & mask(h("EKT_FRAME_ST_HALF_W"))) << h("EKT_FRAME_ST_HALF_LSB")) |
        ((corrected & mask(h("EKT_FRAME_ST_CORR_W"))) << h("EKT_FRAME_ST_CORR_LSB")) |
        (failure ? h("EKT_FRAME_ST_FAIL") : 0) | (lenerr ? h("EKT_FRAME_ST_LENERR") : 0) |
        ((p & mask(h("EKT_FRAME_ST_PROF_W"))) << h("EKT_FRAME_ST_PROF_LSB"));
    compare($sformatf("status word of profile %0d (HALF %0d, CORR %0d, FAIL %0d, LENERR %0d)", p,
                      half, corrected, failure, lenerr), user, composed);
    halves.push_back(half);
    failures += failure;
    for (int pass = 1; pass <= 16; pass++) begin
      if (pass % 2 == 1) skip_rows += ekt_dpi_frame_skipped(pass);
      else skip_cols += ekt_dpi_frame_skipped(pass);
    end
    if (half != 0) status_seen["HALF"] = 1;
    if (corrected != 0) status_seen["CORR"] = 1;
    status_seen[failure ? "FAIL set" : "FAIL clear"] = 1;
    status_seen[lenerr ? "LENERR set" : "LENERR clear"] = 1;
    for (int k = 0; k < 3; k++) if (p[k]) status_seen[$sformatf("PROF bit %0d", k)] = 1;
  endtask

  task automatic wait_frames(int count);
    int cycles = 0;
    while (out_user.size() < count) begin
      @(posedge clk);
      if (++cycles > 500000) $fatal(1, "frame %0d not delivered", count - 1);
    end
  endtask

  task automatic wait_soft_frames(int count);
    int cycles = 0;
    while (soft_user.size() < count) begin
      @(posedge clk);
      if (++cycles > 500000) $fatal(1, "exported frame %0d not delivered", count - 1);
    end
  endtask

  // Soft byte of an information position, with D and R'_out from the model
  // placed at the header's fields
  int soft_seen[string];

  function automatic int model_decision(int position);
    return (ekt_dpi_out_data(position / MODEL_WORD_W) >> (position % MODEL_WORD_W)) & 1;
  endfunction

  function automatic int soft_byte(int position);
    int value = ekt_dpi_soft_value(position);
    int decision = model_decision(position);
    int sign = (value < 0) ? 1 : 0;
    int magnitude = (value < 0) ? -value : value;
    soft_seen[decision ? "D set" : "D clear"] = 1;
    soft_seen[sign ? "SIGN set" : "SIGN clear"] = 1;
    if (sign != decision) soft_seen["SIGN unlike D"] = 1;
    if (magnitude == 0) soft_seen["MAG zero"] = 1;
    if (magnitude == VMAX) soft_seen["MAG at VMAX"] = 1;
    return ((magnitude & mask(h("EKT_SOFT_MAG_W"))) << h("EKT_SOFT_MAG_LSB")) |
        ((sign & mask(h("EKT_SOFT_SIGN_W"))) << h("EKT_SOFT_SIGN_LSB")) |
        ((decision & mask(h("EKT_SOFT_D_W"))) << h("EKT_SOFT_D_LSB"));
  endfunction

  // An exported frame, cut into beats at the header's positions per beat and
  // compared byte by byte, then its status word
  task automatic check_soft_frame(int p, int k, int s_rows, int s_cols, bit lenerr);
    int user = soft_user[$];
    int beats = soft_frame_beats[$];
    int positions = (k - s_rows) * (k - s_cols);
    int per_beat = soft_beat_positions();
    int byte_w = h("EKT_SOFT_BYTE_W");
    int expected_beats = (positions + per_beat - 1) / per_beat;
    int model_beats = (positions + MODEL_WORD_W - 1) / MODEL_WORD_W;
    int wrong_bytes = 0;

    compare($sformatf("EXPORT of the model's copy of profile %0d", p), ekt_dpi_frame_export(), 1);
    compare($sformatf("soft beats of the model's frame of profile %0d", p), ekt_dpi_soft_beats(),
            model_beats);
    if (beats != expected_beats) begin
      $display("mismatch: exported frame of profile %0d has %0d beats, expected %0d", p, beats,
               expected_beats);
      errors++;
    end

    for (int b = 0; b < beats && b < expected_beats; b++) begin
      logic [SOFT_W-1:0] got = soft_data[soft_data.size()-beats+b];
      for (int n = 0; n < per_beat; n++) begin
        int position = per_beat * b + n;
        int got_byte = int'((got >> (byte_w * n)) & SOFT_W'(mask(byte_w)));
        int expected = (position < positions) ? soft_byte(position) : 0;
        comparisons++;
        if (got_byte == expected) continue;
        if (wrong_bytes == 0) begin
          $write("mismatch: exported frame of profile %0d beat %0d byte %0d: ", p, b, n);
          if (position < positions)
            $display("got 0x%02x, expected 0x%02x (D %0d, R'_out %0d)", got_byte, expected,
                     model_decision(position), ekt_dpi_soft_value(position));
          else $display("got 0x%02x past the end", got_byte);
        end
        wrong_bytes++;
      end
    end
    if (wrong_bytes != 0) begin
      $display("mismatch: exported frame of profile %0d has %0d wrong bytes", p, wrong_bytes);
      errors++;
    end
    if (positions % per_beat != 0) soft_seen["bytes past the end"] = 1;
    check_status(p, lenerr, user);
  endtask

  // A profile programmed through the header's fields, and the same in the
  // model. The tables keep their reset values unless largest_tables is set,
  // which gives alpha and beta their largest values at every half-iteration.
  task automatic program_profile(int p, int code_macro, int model_code, int s_rows, int s_cols,
                                 int limit, bit early_term, bit export_frames,
                                 bit largest_tables = 0);
    int alpha_word = 0;
    int beta_word = 0;
    int ctrl = (code_macro << h("EKT_PROF_CTRL_CODE_LSB")) |
        ((limit - 1) << h("EKT_PROF_CTRL_LIMIT_LSB")) |
        (int'(early_term) << h("EKT_PROF_CTRL_ET_LSB")) |
        (int'(export_frames) << h("EKT_PROF_CTRL_EXPORT_LSB")) |
        (VMAX << h("EKT_PROF_CTRL_THR_LSB"));
    write_reg(h("EKT_REG_PROF_CTRL", p), ctrl);
    expect_reg($sformatf("PROF[%0d].CTRL read back", p), h("EKT_REG_PROF_CTRL", p), ctrl);
    write_reg(h("EKT_REG_PROF_SHORT", p), (s_rows << h("EKT_PROF_SHORT_SROW_LSB")) |
              (s_cols << h("EKT_PROF_SHORT_SCOL_LSB")));
    for (int j = 0; j < 4; j++) begin
      alpha_word |= h("EKT_PROF_ALPHA_MAX") << h("EKT_PROF_TABLE_LSB", j);
      beta_word |= BETA_MAX << h("EKT_PROF_TABLE_LSB", j);
    end
    for (int i = 0; i < 4; i++) begin
      write_reg(h("EKT_REG_PROF_ALPHA", p, i), largest_tables ? alpha_word :
                h("EKT_PROF_ALPHA_RESET", i));
      write_reg(h("EKT_REG_PROF_BETA", p, i), largest_tables ? beta_word :
                h("EKT_PROF_BETA_RESET", i, Q));
    end
    ekt_dpi_profile(p, model_code, s_rows, s_cols, limit, early_term, VMAX);
    ekt_dpi_profile_export(p, export_frames);
    if (largest_tables)
      for (int half = 1; half <= 16; half++)
        ekt_dpi_profile_table(p, half, h("EKT_PROF_ALPHA_MAX"), BETA_MAX);
  endtask

  // Two hard frames whose status words between them set and clear every
  // field, then two exported frames whose bytes between them set and clear
  // every soft byte field, with STATUS read while each side holds a frame
  task automatic frames();
    logic [IN_SAMPLES*Q-1:0] beats[$];
    int value;
    int hard_beats;
    int cycles;
    bit seen_engine = 0;
    int all_causes = h("EKT_IRQ_FRAME") | h("EKT_IRQ_FAIL") | h("EKT_IRQ_LENERR");
    string counters[$] = '{"EKT_REG_FRAMES", "EKT_REG_FAILURES", "EKT_REG_LENERRS",
                          "EKT_REG_SKIP_ROWS", "EKT_REG_SKIP_COLS", "EKT_REG_SKIP_Z"};

    ekt_dpi_profile_reset(Q);
    program_profile(5, h("EKT_PROF_CODE_128_120"), 2, 48, 48, 1, 1, 0);
    program_profile(2, h("EKT_PROF_CODE_128_113"), 1, 40, 44, 2, 0, 0);
    write_reg(h("EKT_REG_COMMIT"), h("EKT_COMMIT_PROF", 5) | h("EKT_COMMIT_PROF", 2));
    write_reg(h("EKT_REG_ENGINE_EN"), 1 << h("EKT_ENGINE_EN_LSB"));
    write_reg(h("EKT_REG_IRQ_ENABLE"), all_causes);

    // Clean frame with three wrong samples, paused inside its input
    build_frame(5, 48, 48, 6400 / IN_SAMPLES, 0, 3, beats);
    send_beats(beats, 0, 3, 5);
    expect_reg("STATUS inside an input frame against EKT_STATUS_INGRESS_BUSY", h("EKT_REG_STATUS"),
               h("EKT_STATUS_INGRESS_BUSY"));
    m_axis_tready <= 1'b0;
    send_beats(beats, 4, beats.size() - 1, 5);

    // Engine 0 decoding, then egress holding the frame
    while (!m_axis_tvalid) begin
      int allowed = (1 << h("EKT_STATUS_ENGINE_BUSY_LSB")) | h("EKT_STATUS_EGRESS_BUSY");
      read_reg(h("EKT_REG_STATUS"), value);
      if (value == (1 << h("EKT_STATUS_ENGINE_BUSY_LSB"))) seen_engine = 1;
      if ((value & ~allowed) != 0) begin
        $display("mismatch: STATUS 0x%08x while the frame decodes, allowed bits 0x%08x", value,
                 allowed);
        errors++;
      end
    end
    if (!seen_engine) begin
      $display("mismatch: STATUS never showed engine 0 at EKT_STATUS_ENGINE_BUSY_LSB");
      errors++;
    end
    expect_reg("STATUS with an output beat held against EKT_STATUS_EGRESS_BUSY",
               h("EKT_REG_STATUS"), h("EKT_STATUS_EGRESS_BUSY"));
    m_axis_tready <= 1'b1;
    wait_frames(1);
    check_frame(5, 0);
    expect_reg("IRQ_STATUS after the first frame", h("EKT_REG_IRQ_STATUS"),
               h("EKT_IRQ_FRAME") | (ekt_dpi_frame_failure() ? h("EKT_IRQ_FAIL") : 0));
    if (irq !== 1'b1) begin
      $display("mismatch: irq low with EKT_IRQ_FRAME set and enabled");
      errors++;
    end
    write_reg(h("EKT_REG_IRQ_STATUS"), all_causes);
    expect_reg("IRQ_STATUS after a write of every cause", h("EKT_REG_IRQ_STATUS"), 0);
    if (irq !== 1'b0) begin
      $display("mismatch: irq high with IRQ_STATUS cleared");
      errors++;
    end

    // Random samples, cut short
    build_frame(2, 40, 44, 3200 / IN_SAMPLES, 1, 0, beats);
    send_beats(beats, 0, beats.size() - 1, 2);
    wait_frames(2);
    check_frame(2, 1);
    expect_reg("IRQ_STATUS after the second frame", h("EKT_REG_IRQ_STATUS"),
               h("EKT_IRQ_FRAME") | h("EKT_IRQ_LENERR") |
               (ekt_dpi_frame_failure() ? h("EKT_IRQ_FAIL") : 0));
    if (soft_data.size() != 0) begin
      $display("mismatch: frames of profiles with EXPORT clear sent %0d beats on m_soft_axis",
               soft_data.size());
      errors++;
    end

    // EXPORT set and committed, and the frame held at the soft port
    write_reg(h("EKT_REG_IRQ_STATUS"), all_causes);
    program_profile(6, h("EKT_PROF_CODE_128_106"), 0, 40, 36, 2, 1, 1);
    write_reg(h("EKT_REG_COMMIT"), h("EKT_COMMIT_PROF", 6));
    hard_beats = out_data.size();
    build_frame(6, 40, 36, ((128 - 40) * (128 - 36) + IN_SAMPLES - 1) / IN_SAMPLES, 1, 0, beats);
    m_soft_axis_tready <= 1'b0;
    send_beats(beats, 0, beats.size() - 1, 6);
    cycles = 0;
    while (!m_soft_axis_tvalid) begin
      @(posedge clk);
      if (++cycles > 500000) $fatal(1, "the exported frame never reached m_soft_axis");
    end
    repeat (20) @(posedge clk);
    expect_reg("STATUS with a soft output beat held against EKT_STATUS_EGRESS_BUSY",
               h("EKT_REG_STATUS"), h("EKT_STATUS_EGRESS_BUSY"));
    m_soft_axis_tready <= 1'b1;
    wait_soft_frames(1);
    check_soft_frame(6, 106, 40, 36, 0);
    expect_reg("IRQ_STATUS after the exported frame", h("EKT_REG_IRQ_STATUS"),
               h("EKT_IRQ_FRAME") | (ekt_dpi_frame_failure() ? h("EKT_IRQ_FAIL") : 0));

    // Clean exported frame with three wrong samples. The largest alpha and
    // beta drive R'_out into saturation, so MAG reaches VMAX.
    write_reg(h("EKT_REG_IRQ_STATUS"), all_causes);
    program_profile(7, h("EKT_PROF_CODE_128_113"), 1, 20, 30, 2, 1, 1, 1);
    write_reg(h("EKT_REG_COMMIT"), h("EKT_COMMIT_PROF", 7));
    build_frame(7, 20, 30, ((128 - 20) * (128 - 30) + IN_SAMPLES - 1) / IN_SAMPLES, 0, 3, beats);
    send_beats(beats, 0, beats.size() - 1, 7);
    wait_soft_frames(2);
    check_soft_frame(7, 113, 20, 30, 0);
    if (out_data.size() != hard_beats) begin
      $display("mismatch: the exported frames sent %0d beats on m_axis",
               out_data.size() - hard_beats);
      errors++;
    end
    if (soft_user_not_zero != 0) begin
      $display("mismatch: %0d soft beats before TLAST had TUSER nonzero", soft_user_not_zero);
      errors++;
    end

    foreach (status_seen[name]) $display("status word: %s seen", name);
    if (status_seen.num() != 9) begin
      $display("mismatch: the frames left some status fields unexercised");
      errors++;
    end
    foreach (soft_seen[name]) $display("soft byte: %s seen", name);
    if (soft_seen.num() != 8) begin
      $display("mismatch: the exported frames left some soft byte values unexercised");
      errors++;
    end

    // Counters by the header's addresses, then a clear
    expect_reg("FRAMES", h("EKT_REG_FRAMES"), 4);
    expect_reg("FAILURES", h("EKT_REG_FAILURES"), failures);
    expect_reg("LENERRS", h("EKT_REG_LENERRS"), 1);
    expect_reg("SKIP_ROWS", h("EKT_REG_SKIP_ROWS"), skip_rows);
    expect_reg("SKIP_COLS", h("EKT_REG_SKIP_COLS"), skip_cols);
    expect_reg("SKIP_Z after square frames only", h("EKT_REG_SKIP_Z"), 0);
    for (int n = 0; n < 16; n++) begin
      int count = 0;
      foreach (halves[i]) if (halves[i] == n + 1) count++;
      expect_reg($sformatf("HIST[%0d] at EKT_REG_HIST(%0d)", n, n), h("EKT_REG_HIST", n), count);
    end
    write_reg(h("EKT_REG_COUNT_CLEAR"), h("EKT_COUNT_CLEAR_ALL"));
    foreach (counters[n])
      expect_reg({counters[n], " after EKT_COUNT_CLEAR_ALL"}, h(counters[n]), 0);
    for (int n = 0; n < 16; n++)
      expect_reg($sformatf("HIST[%0d] after EKT_COUNT_CLEAR_ALL", n), h("EKT_REG_HIST", n), 0);
  endtask

  // The header is read again here, so that a macro added to it fails this
  // test until a check looks it up. The include guard is the one exception.
  task automatic every_macro_looked_up();
    string source = `__FILE__;
    string path;
    string line;
    string name;
    string value;
    string guard = "";
    int file;
    int macros = 0;

    path = "include/ekt_regs.h";
    for (int n = source.len() - 1; n >= 0; n--) begin
      if (source[n] == "/") begin
        path = {source.substr(0, n), "../../../include/ekt_regs.h"};
        break;
      end
    end
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(line, file) > 0) begin
      bit is_guard;
      if ($sscanf(line, " #ifndef %s", name) == 1) begin
        guard = name;
        continue;
      end
      if ($sscanf(line, " #define %s", name) != 1) begin
        guard = "";
        continue;
      end
      for (int n = 0; n < name.len(); n++) begin
        if (name[n] == "(") begin
          name = name.substr(0, n - 1);
          break;
        end
      end
      macros++;
      is_guard = (name == guard) && ($sscanf(line, " #define %s %s", name, value) < 2);
      guard = "";
      if (!is_guard && !looked_up.exists(name)) begin
        $display("mismatch: macro %s of %s is checked by no step of this test", name, path);
        errors++;
      end
    end
    $fclose(file);
    if (macros < looked_up.num()) $fatal(1, "%s holds %0d macros, fewer than were looked up", path,
                                         macros);
    $display("%0d macros of %s, %0d looked up", macros, path, looked_up.num());
  endtask

  initial begin
    chapter();
    rtl_map();
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    reset_values();
    addresses_at_ports();
    profile_fields(3);
    cube_rules(1);
    frames();
    every_macro_looked_up();
    $display("%0d comparisons, %0d mismatches", comparisons, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d register header mismatches", errors);
    $finish;
  end

endmodule
