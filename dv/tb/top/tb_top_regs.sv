// Register model of the CSR: predicts PSLVERR and read data, and mirrors
// every committed profile into the C model

class tb_top_regs;
  int q;
  int neng;
  int mpar;
  tb_top_profile staging[8];
  tb_top_profile active[8];
  bit [31:0] engine_en;
  bit [2:0] irq_status;
  bit [2:0] irq_enable;
  longint frames;
  longint failures;
  longint lenerrs;
  longint hist[16];
  longint skip_rows;
  longint skip_cols;
  longint skip_z;
  bit skip_known;

  // Effects of the write that completes in this cycle, applied at its end
  bit [7:0] commit_mask;
  bit count_clear;
  bit [2:0] w1c_mask;

  function new(int q, int neng, int mpar);
    this.q = q;
    this.neng = neng;
    this.mpar = mpar;
    for (int p = 0; p < 8; p++) begin
      staging[p] = new(q);
      active[p]  = new(q);
    end
    reset();
  endfunction

  function void reset();
    for (int p = 0; p < 8; p++) begin
      staging[p].set_reset();
      active[p].set_reset();
    end
    engine_en = (1 << neng) - 1;
    irq_status = 0;
    irq_enable = 0;
    clear_counters();
    skip_known = 1;
    commit_mask = 0;
    count_clear = 0;
    w1c_mask = 0;
  endfunction

  function void clear_counters();
    frames = 0;
    failures = 0;
    lenerrs = 0;
    skip_rows = 0;
    skip_cols = 0;
    skip_z = 0;
    for (int n = 0; n < 16; n++) hist[n] = 0;
  endfunction

  function bit irq_expected();
    return |(irq_status & irq_enable);
  endfunction

  // Address decode
  function bit is_profile(bit [11:0] addr, output int p, output int offset);
    p = 0;
    offset = 0;
    if (addr < `EKT_REG_PROF_BASE || addr >= `EKT_REG_PROF_BASE + 8 * `EKT_REG_PROF_STRIDE) return 0;
    p = (addr - `EKT_REG_PROF_BASE) / `EKT_REG_PROF_STRIDE;
    offset = (addr - `EKT_REG_PROF_BASE) % `EKT_REG_PROF_STRIDE;
    return offset <= `EKT_PROF_BETA0 + 12;
  endfunction

  function bit mapped(bit [11:0] addr);
    int p;
    int offset;
    if (addr <= `EKT_REG_SKIP_Z) return 1;
    if (addr >= `EKT_REG_HIST_BASE && addr < `EKT_REG_HIST_BASE + 64) return 1;
    return is_profile(addr, p, offset);
  endfunction

  function bit writable(bit [11:0] addr);
    int p;
    int offset;
    if (is_profile(addr, p, offset)) return 1;
    return addr == `EKT_REG_ENGINE_EN || addr == `EKT_REG_COMMIT || addr == `EKT_REG_IRQ_STATUS ||
        addr == `EKT_REG_IRQ_ENABLE || addr == `EKT_REG_COUNT_CLEAR;
  endfunction

  // Profile field ranges. A cube profile (code 3) allows L up to 5 and
  // shortening up to 12, and a write of CTRL or SHORTEN is checked against
  // the other register's staged value.
  function bit profile_value_ok(int p, int offset, bit [31:0] data);
    tb_top_profile staged = staging[p];
    if (offset == `EKT_PROF_CTRL) begin
      if (int'(data[29:24]) > (1 << q) - 1) return 0;
      if (data[1:0] != `EKT_CODE_3D) return 1;
      return int'(data[10:8]) + 1 <= 5 && staged.s_rows <= 12 && staged.s_cols <= 12;
    end
    if (offset == `EKT_PROF_SHORTEN) begin
      int limit = staged.cube() ? 12 : 48;
      return int'(data[5:0]) <= limit && int'(data[21:16]) <= limit;
    end
    if (offset < `EKT_PROF_BETA0) begin
      for (int n = 0; n < 4; n++) if (data[8*n+:5] > 16) return 0;
      return 1;
    end
    for (int n = 0; n < 4; n++) if (int'(data[8*n+:7]) > (1 << (q + 1)) - 1) return 0;
    return 1;
  endfunction

  function bit expect_error(tb_top_apb_req req);
    bit [11:0] addr = {req.addr[11:2], 2'b00};
    int p;
    int offset;
    if (!mapped(addr)) return 1;
    if (!req.write) return 0;
    if (!writable(addr) || req.strb != 4'hf) return 1;
    if (is_profile(addr, p, offset)) return !profile_value_ok(p, offset, req.wdata);
    return 0;
  endfunction

  function bit [31:0] profile_word(int p, int offset);
    tb_top_profile prof = staging[p];
    if (offset == `EKT_PROF_CTRL) return prof.ctrl_word();
    if (offset == `EKT_PROF_SHORTEN) return prof.short_word();
    if (offset < `EKT_PROF_BETA0) return prof.alpha_word((offset - `EKT_PROF_ALPHA0) / 4);
    return prof.beta_word((offset - `EKT_PROF_BETA0) / 4);
  endfunction

  function bit [31:0] saturate(longint value);
    return (value > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : value[31:0];
  endfunction

  // Read data as held during this cycle; known is 0 where it cannot be predicted
  // MPAR 16 sets bit 12, the high bit of the field in bits 7:4
  function bit [31:0] config_word();
    return ((mpar >> 4) << 12) | (q << 8) | ((mpar & 15) << 4) | neng;
  endfunction

  function bit [31:0] read_value(bit [11:0] raw_addr, bit quiet, output bit known);
    bit [11:0] addr = {raw_addr[11:2], 2'b00};
    int p;
    int offset;
    known = 1;
    if (!mapped(addr)) return 0;
    if (is_profile(addr, p, offset)) return profile_word(p, offset);
    if (addr >= `EKT_REG_HIST_BASE) return saturate(hist[(addr-`EKT_REG_HIST_BASE)/4]);
    case (addr)
      `EKT_REG_ID:          return `EKT_ID_VALUE;
      `EKT_REG_CONFIG:      return config_word();
      `EKT_REG_ENGINE_EN:   return engine_en & ((1 << neng) - 1);
      `EKT_REG_IRQ_STATUS:  return irq_status;
      `EKT_REG_IRQ_ENABLE:  return irq_enable;
      `EKT_REG_STATUS: begin
        known = quiet;
        return 0;
      end
      `EKT_REG_FRAMES:      return saturate(frames);
      `EKT_REG_FAILURES:    return saturate(failures);
      `EKT_REG_LENERRS:     return saturate(lenerrs);
      `EKT_REG_SKIP_ROWS: begin
        known = quiet && skip_known;
        return saturate(skip_rows);
      end
      `EKT_REG_SKIP_COLS: begin
        known = quiet && skip_known;
        return saturate(skip_cols);
      end
      `EKT_REG_SKIP_Z: begin
        known = quiet && skip_known;
        return saturate(skip_z);
      end
      default:              return 0;
    endcase
  endfunction

  // Register effects of a completed, error-free write
  function void write(tb_top_apb_req req);
    bit [11:0] addr = {req.addr[11:2], 2'b00};
    int p;
    int offset;
    if (is_profile(addr, p, offset)) begin
      tb_top_profile prof = staging[p];
      bit [31:0] data = req.wdata;
      case (offset)
        `EKT_PROF_CTRL: begin
          prof.code = data[1:0];
          prof.limit = data[10:8] + 1;
          prof.early_term = data[16];
          prof.soft_export = data[17];
          prof.adapt = data[18];
          prof.threshold = data[29:24];
        end
        `EKT_PROF_SHORTEN: begin
          prof.s_rows = data[5:0];
          prof.s_cols = data[21:16];
        end
        default: begin
          for (int n = 0; n < 4; n++) begin
            if (offset < `EKT_PROF_BETA0)
              prof.alpha[(offset-`EKT_PROF_ALPHA0)+n+1] = data[8*n+:5];
            else prof.beta[(offset-`EKT_PROF_BETA0)+n+1] = data[8*n+:7];
          end
        end
      endcase
      return;
    end
    case (addr)
      `EKT_REG_ENGINE_EN:   engine_en = req.wdata & ((1 << neng) - 1);
      `EKT_REG_COMMIT:      commit_mask = req.wdata[7:0];
      `EKT_REG_IRQ_STATUS:  w1c_mask = req.wdata[2:0];
      `EKT_REG_IRQ_ENABLE:  irq_enable = req.wdata[2:0];
      `EKT_REG_COUNT_CLEAR: count_clear = req.wdata[0];
      default: ;
    endcase
  endfunction

  // End of cycle: commit, clear and W1C meet the frame events of the same edge
  function void end_cycle(int frames_done, int fails_done, int lenerrs_done, int half_counts[16],
                          bit [2:0] causes);
    if (count_clear) begin
      clear_counters();
    end else begin
      frames += frames_done;
      failures += fails_done;
      lenerrs += lenerrs_done;
      for (int n = 0; n < 16; n++) hist[n] += half_counts[n];
    end
    irq_status = (irq_status & ~w1c_mask) | causes;
    for (int p = 0; p < 8; p++) begin
      if (commit_mask[p]) begin
        active[p].copy_from(staging[p]);
        active[p].to_model(p);
      end
    end
    commit_mask = 0;
    count_clear = 0;
    w1c_mask = 0;
  endfunction
endclass
