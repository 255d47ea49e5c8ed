// Register header for software against the RTL register map
`include "ekt_defs.vh"

module tb_regs_header;

  import "DPI-C" function int ekt_dpi_regs_header(input int which, input int index);

  int errors = 0;

  task automatic check(input string name, input int which, input int index, input int expected);
    int got;
    got = ekt_dpi_regs_header(which, index);
    if (got !== expected) begin
      $display("mismatch %s[%0d]: header 0x%03x, RTL map 0x%03x", name, index, got, expected);
      errors++;
    end
  endtask

  initial begin
    check("ID", 0, 0, `EKT_REG_ID);
    check("CONFIG", 1, 0, `EKT_REG_CONFIG);
    check("ENGINE_EN", 2, 0, `EKT_REG_ENGINE_EN);
    check("COMMIT", 3, 0, `EKT_REG_COMMIT);
    check("IRQ_STATUS", 4, 0, `EKT_REG_IRQ_STATUS);
    check("IRQ_ENABLE", 5, 0, `EKT_REG_IRQ_ENABLE);
    check("STATUS", 6, 0, `EKT_REG_STATUS);
    check("COUNT_CLEAR", 7, 0, `EKT_REG_COUNT_CLEAR);
    check("FRAMES", 8, 0, `EKT_REG_FRAMES);
    check("FAILURES", 9, 0, `EKT_REG_FAILURES);
    check("LENERRS", 10, 0, `EKT_REG_LENERRS);
    check("SKIP_ROWS", 11, 0, `EKT_REG_SKIP_ROWS);
    check("SKIP_COLS", 12, 0, `EKT_REG_SKIP_COLS);
    for (int n = 0; n < 16; n++) check("HIST", 13, n, `EKT_REG_HIST_BASE + 4 * n);
    for (int p = 0; p < `EKT_NPROF; p++) begin
      check("PROF_CTRL", 14, p, `EKT_REG_PROF_BASE + p * `EKT_REG_PROF_STRIDE + `EKT_PROF_CTRL);
      check("PROF_SHORT", 15, p, `EKT_REG_PROF_BASE + p * `EKT_REG_PROF_STRIDE + `EKT_PROF_SHORTEN);
      check("PROF_ALPHA", 16, p, `EKT_REG_PROF_BASE + p * `EKT_REG_PROF_STRIDE + `EKT_PROF_ALPHA0);
      check("PROF_BETA", 17, p, `EKT_REG_PROF_BASE + p * `EKT_REG_PROF_STRIDE + `EKT_PROF_BETA0);
    end
    check("ID_VALUE", 18, 0, `EKT_ID_VALUE);
    check("IRQ_FRAME", 19, 0, 1 << `EKT_IRQ_FRAME);
    check("IRQ_FAIL", 20, 0, 1 << `EKT_IRQ_FAIL);
    check("IRQ_LENERR", 21, 0, 1 << `EKT_IRQ_LENERR);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d register header mismatches", errors);
    $finish;
  end

endmodule
