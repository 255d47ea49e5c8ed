// Environment of the top-level testbench

class tb_top_env;
  virtual tb_top_if vif;
  int q;
  int neng;
  int mpar;
  int seed;
  tb_top_source source;
  tb_top_sink sink;
  tb_top_sink soft_sink;
  tb_top_apb apb;
  tb_top_scoreboard sb;
  tb_top_enc_env enc;
  longint cycle;
  longint max_cycles;
  int reset_left;
  bit test_en;

  function new(virtual tb_top_if vif, int q, int neng, int mpar, int seed);
    this.vif = vif;
    this.q = q;
    this.neng = neng;
    this.mpar = mpar;
    this.seed = seed;
    source = new(vif, q);
    sink = new(vif);
    soft_sink = new(vif, 1);
    apb = new(vif);
    sb = new(vif, q, neng, mpar, seed);
    enc = new(vif, seed, sb);
    max_cycles = 1000000;
  endfunction

  // Reset is low from time zero until the first request ends
  function void init();
    vif.rst_n = 1'b0;
    vif.test_en = 1'b0;
    vif.s_axis_tvalid = 1'b0;
    vif.s_axis_tdata = '0;
    vif.s_axis_tlast = 1'b0;
    vif.s_axis_tuser = '0;
    vif.m_axis_tready = 1'b0;
    vif.m_soft_axis_tready = 1'b0;
    vif.s_apb_psel = 1'b0;
    vif.s_apb_penable = 1'b0;
    vif.s_apb_pwrite = 1'b0;
    vif.s_apb_paddr = '0;
    vif.s_apb_pwdata = '0;
    vif.s_apb_pstrb = '0;
    vif.s_apb_pprot = '0;
    enc.init(vif);
    reset_left = 1 << 30;
  endfunction

  task run();
    tb_top_apb_req done;
    forever begin
      @(negedge vif.clk);
      done = apb.sample();
      source.sample();
      sink.sample();
      soft_sink.sample();
      sb.cycle = cycle;
      enc.source.sample();
      enc.sb.check_cycle(done, sb.regs, cycle);
      sb.check_cycle(done, source.current);

      @(posedge vif.clk);
      cycle++;
      if (cycle > max_cycles) begin
        $display("FAILED seed %0d: watchdog, %0d cycles (%0d frames accepted, %0d delivered)",
                 seed, cycle, sb.accepted, sb.delivered);
        $fatal(1, "cycle watchdog");
      end
      drive();
    end
  endtask

  function void drive();
    bit rst_next = (reset_left == 0);
    if (reset_left > 0) reset_left--;
    vif.rst_n <= rst_next;
    vif.test_en <= test_en;
    source.drive(rst_next);
    sink.drive(rst_next);
    soft_sink.drive(rst_next);
    apb.drive(rst_next);
    enc.source.drive(rst_next);
    enc.sink.drive(rst_next);
  endfunction

  // Starts a reset of the given length at the next rising edge; the source is
  // emptied so that frames queued from now on start after the reset
  function void reset_start(int cycles);
    reset_left = cycles;
    source.flush();
    enc.source.flush();
  endfunction

  task wait_reset_done();
    while (reset_left != 0 || vif.rst_n !== 1'b1) @(posedge vif.clk);
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge vif.clk);
  endtask

  task wait_source_idle();
    while (!source.idle()) @(posedge vif.clk);
  endtask

  // Waits until every accepted frame has been delivered
  task wait_drained(longint timeout, string what);
    longint start = cycle;
    while (!(source.idle() && sb.quiet() && apb.idle() && enc.idle())) begin
      @(posedge vif.clk);
      if (cycle - start > timeout) begin
        $display("FAILED seed %0d: %s not drained after %0d cycles (%0d accepted, %0d delivered)",
                 seed, what, timeout, sb.accepted, sb.delivered);
        $fatal(1, "drain time-out");
      end
    end
  endtask
endclass
