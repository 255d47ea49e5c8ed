// Stream source, stream sink and APB master of the top-level testbench
//
// Every agent drives with nonblocking assignments just after the rising edge
// and learns at the falling edge whether a transfer will happen, so the
// testbench never races the design's own flops.

class tb_top_source;
  virtual tb_top_if vif;
  int q;
  tb_top_frame queue[$];
  tb_top_frame current;
  int beat;
  int gap;
  int gap_pct;
  int max_gap;
  bit fired;

  function new(virtual tb_top_if vif, int q);
    this.vif = vif;
    this.q = q;
    gap_pct = 0;
    max_gap = 1;
  endfunction

  function bit idle();
    return (current == null) && (queue.size() == 0);
  endfunction

  function void flush();
    queue.delete();
    current = null;
    fired = 0;
  endfunction

  function void sample();
    fired = vif.rst_n && vif.s_axis_tvalid && vif.s_axis_tready;
  endfunction

  // Random data of the widest sample format, drawn from the top word down
  function void drive_idle();
    logic [`EKT_TB_IN_DATA_W-1:0] noise = '0;
    for (int w = ekt_stream_widths::in_samples * 6 / 32 - 1; w >= 0; w--) noise[32*w+:32] = $urandom;
    vif.s_axis_tvalid <= 1'b0;
    vif.s_axis_tdata  <= noise;
    vif.s_axis_tlast  <= 1'($urandom_range(1, 0));
    vif.s_axis_tuser  <= 3'($urandom_range(7, 0));
  endfunction

  function void drive(bit rst_next);
    if (fired && current != null) begin
      beat++;
      if (beat == current.beats()) current = null;
      else if (beat == current.pause_beat + 1) gap = current.pause_cycles;
      else if ($urandom_range(99, 0) < gap_pct) gap = $urandom_range(max_gap, 1);
    end
    fired = 0;

    if (!rst_next) begin
      drive_idle();
      return;
    end

    if (current == null && queue.size() != 0) begin
      current = queue.pop_front();
      beat = 0;
      gap = current.lead_gap;
      if (gap == 0 && !current.start_at_once && $urandom_range(99, 0) < gap_pct)
        gap = $urandom_range(max_gap, 1);
    end

    if (current == null || gap > 0) begin
      if (gap > 0) gap--;
      drive_idle();
      return;
    end

    vif.s_axis_tvalid <= 1'b1;
    vif.s_axis_tdata  <= current.data[beat];
    vif.s_axis_tlast  <= (beat == current.beats() - 1);
    vif.s_axis_tuser  <= current.user[beat];
  endfunction
endclass

typedef enum int {
  SINK_RANDOM,
  SINK_HOLD,
  SINK_STEP_TO_LAST
} tb_top_sink_mode_e;

// One sink class serves both output streams, each with its own knobs
class tb_top_sink;
  virtual tb_top_if vif;
  bit soft_port;
  tb_top_sink_mode_e mode;
  int ready_pct;
  int stall_per_10k;
  int max_stall;
  int stall_left;
  bit script[$];
  bit last_pending;
  bit step_pulse;

  function new(virtual tb_top_if vif, bit soft_port = 0);
    this.vif = vif;
    this.soft_port = soft_port;
    mode = SINK_RANDOM;
    ready_pct = 100;
    stall_per_10k = 0;
    max_stall = 1;
  endfunction

  function bit valid();
    return soft_port ? vif.m_soft_axis_tvalid : vif.m_axis_tvalid;
  endfunction

  function bit ready();
    return soft_port ? vif.m_soft_axis_tready : vif.m_axis_tready;
  endfunction

  function bit last();
    return soft_port ? vif.m_soft_axis_tlast : vif.m_axis_tlast;
  endfunction

  // Seen at the falling edge, ahead of the next rising edge
  function void sample();
    bit waiting = vif.rst_n && valid() && !ready();
    last_pending = waiting && last();
    step_pulse = waiting && !last();
  endfunction

  function void drive(bit rst_next);
    bit take;

    if (script.size() != 0) begin
      take = script.pop_front();
    end else if (mode == SINK_HOLD) begin
      take = 0;
    end else if (mode == SINK_STEP_TO_LAST) begin
      take = step_pulse;
    end else if (stall_left > 0) begin
      stall_left--;
      take = 0;
    end else if ($urandom_range(9999, 0) < stall_per_10k) begin
      stall_left = $urandom_range(max_stall, 1);
      take = 0;
    end else begin
      take = ($urandom_range(99, 0) < ready_pct);
    end
    step_pulse = 0;
    if (soft_port) vif.m_soft_axis_tready <= take;
    else vif.m_axis_tready <= take;
  endfunction
endclass

class tb_top_apb_req;
  bit write;
  bit [11:0] addr;
  bit [31:0] wdata;
  bit [3:0] strb;
  bit [31:0] rdata;
  bit slverr;
  bit done;
  bit aborted;
  bit check_data;

  function new(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, bit check_data);
    this.write = write;
    this.addr = addr;
    this.wdata = wdata;
    this.strb = strb;
    this.check_data = check_data;
  endfunction

  function string image();
    return write ? $sformatf("write 0x%03h = 0x%08h strb %b", addr, wdata, strb) :
        $sformatf("read 0x%03h", addr);
  endfunction
endclass

class tb_top_apb;
  virtual tb_top_if vif;
  tb_top_apb_req queue[$];
  tb_top_apb_req current;
  int phase;
  bit completed;

  // With this set, a reset neither drops the transfer in progress nor stops
  // a queued one from starting, so the setup or access phase is held through
  // it. Off by default, where a reset drops the transfer.
  bit hold_in_reset;

  function new(virtual tb_top_if vif);
    this.vif = vif;
  endfunction

  function bit idle();
    return (current == null) && (queue.size() == 0);
  endfunction

  // Returns the request that completes at the next rising edge, if any
  function tb_top_apb_req sample();
    completed = 0;
    if (phase == 2 && vif.rst_n && vif.s_apb_psel && vif.s_apb_penable && vif.s_apb_pready) begin
      current.rdata = vif.s_apb_prdata;
      current.slverr = vif.s_apb_pslverr;
      completed = 1;
      return current;
    end
    return null;
  endfunction

  function void drive_idle();
    vif.s_apb_psel    <= 1'b0;
    vif.s_apb_penable <= 1'b0;
    vif.s_apb_pwrite  <= 1'($urandom_range(1, 0));
    vif.s_apb_paddr   <= 12'($urandom);
    vif.s_apb_pwdata  <= $urandom;
    vif.s_apb_pstrb   <= 4'($urandom);
    vif.s_apb_pprot   <= 3'($urandom);
  endfunction

  function void drive(bit rst_next);
    if (completed) begin
      current.done = 1;
      current = null;
      phase = 0;
      completed = 0;
    end

    if (!rst_next && !hold_in_reset) begin
      if (current != null) begin
        current.aborted = 1;
        current.done = 1;
        current = null;
      end
      phase = 0;
      drive_idle();
      return;
    end

    if (phase == 1) begin
      vif.s_apb_penable <= 1'b1;
      phase = 2;
      return;
    end
    if (phase == 2) return;

    if (queue.size() == 0) begin
      drive_idle();
      return;
    end

    current = queue.pop_front();
    phase = 1;
    vif.s_apb_psel    <= 1'b1;
    vif.s_apb_penable <= 1'b0;
    vif.s_apb_pwrite  <= current.write;
    vif.s_apb_paddr   <= current.addr;
    vif.s_apb_pwdata  <= current.wdata;
    vif.s_apb_pstrb   <= current.write ? current.strb : 4'b0;
    vif.s_apb_pprot   <= 3'($urandom);
  endfunction
endclass
