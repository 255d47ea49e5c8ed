// Stream source, stream sink and APB writer of the performance testbench
//
// The source and sink drive with nonblocking assignments just after the
// rising edge and learn at the falling edge whether a transfer will happen.

class perf_source;
  virtual tb_top_if vif;
  perf_frame queue[$];
  perf_frame current;
  int beat;
  bit fired;

  function new(virtual tb_top_if vif);
    this.vif = vif;
  endfunction

  function bit idle();
    return (current == null) && (queue.size() == 0);
  endfunction

  function void sample();
    fired = vif.rst_n && vif.s_axis_tvalid && vif.s_axis_tready;
  endfunction

  // Frames follow each other with no idle cycle, so TVALID stays high while
  // anything is queued
  function void drive();
    if (fired && current != null) begin
      beat++;
      if (beat == current.beats()) current = null;
    end
    fired = 0;

    if (current == null && queue.size() != 0) begin
      current = queue.pop_front();
      beat = 0;
    end

    if (current == null) begin
      vif.s_axis_tvalid <= 1'b0;
      vif.s_axis_tlast  <= 1'b0;
      return;
    end
    vif.s_axis_tvalid <= 1'b1;
    vif.s_axis_tdata  <= current.beat_data[beat];
    vif.s_axis_tlast  <= (beat == current.beats() - 1);
    vif.s_axis_tuser  <= 3'(current.profile_idx);
  endfunction
endclass

// Both output streams are always ready
class perf_sink;
  virtual tb_top_if vif;

  function new(virtual tb_top_if vif);
    this.vif = vif;
  endfunction

  function void drive();
    vif.m_axis_tready <= 1'b1;
    vif.m_soft_axis_tready <= 1'b1;
  endfunction
endclass

class perf_apb;
  virtual tb_top_if vif;

  function new(virtual tb_top_if vif);
    this.vif = vif;
  endfunction

  function void drive_idle();
    vif.s_apb_psel    <= 1'b0;
    vif.s_apb_penable <= 1'b0;
    vif.s_apb_pwrite  <= 1'b0;
    vif.s_apb_paddr   <= '0;
    vif.s_apb_pwdata  <= '0;
    vif.s_apb_pstrb   <= '0;
    vif.s_apb_pprot   <= '0;
  endfunction

  task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata);
    @(posedge vif.clk);
    vif.s_apb_psel    <= 1'b1;
    vif.s_apb_penable <= 1'b0;
    vif.s_apb_pwrite  <= write;
    vif.s_apb_paddr   <= addr;
    vif.s_apb_pwdata  <= wdata;
    vif.s_apb_pstrb   <= write ? 4'hf : 4'h0;
    @(posedge vif.clk);
    vif.s_apb_penable <= 1'b1;
    do @(negedge vif.clk); while (!vif.s_apb_pready);
    rdata = vif.s_apb_prdata;
    if (vif.s_apb_pslverr)
      $fatal(1, "APB %s 0x%03h = 0x%08h: unexpected PSLVERR", write ? "write" : "read", addr, wdata);
    @(posedge vif.clk);
    drive_idle();
  endtask

  task write(bit [11:0] addr, bit [31:0] wdata);
    bit [31:0] unused;
    transfer(1'b1, addr, wdata, unused);
  endtask

  task read(bit [11:0] addr, output bit [31:0] rdata);
    transfer(1'b0, addr, '0, rdata);
  endtask
endclass
