// Clock-enable, skip and read-activity counters, and the idle-gate check

class perf_counters;
  virtual tb_top_if vif;
  virtual perf_probe_if probe;
  int neng;
  int mpar;
  int seed;
  longint cycles;
  longint lane_on[4];
  longint rcv_on[4];
  longint proc_on[4];
  longint emit_on[4];
  longint decoder_on[4];
  longint skip_rows[4];
  longint skip_cols[4];
  longint skip_z[4];
  longint rd_cycles[4];
  longint busy_cycles[4];
  int idle_cycles[4];
  // Most cycles an engine has been idle with a gate still open
  int close_max[4];
  // Stretches of cycles in which a lane has any gate open
  int run_length[4][16];
  longint runs[4];
  int shortest_run[4];
  longint idle_checked;

  function new(virtual tb_top_if vif, virtual perf_probe_if probe, int neng, int mpar, int seed);
    this.vif = vif;
    this.probe = probe;
    this.neng = neng;
    this.mpar = mpar;
    this.seed = seed;
    clear();
  endfunction

  function void clear();
    cycles = 0;
    for (int e = 0; e < 4; e++) begin
      lane_on[e] = 0;
      rcv_on[e] = 0;
      proc_on[e] = 0;
      emit_on[e] = 0;
      decoder_on[e] = 0;
      skip_rows[e] = 0;
      skip_cols[e] = 0;
      skip_z[e] = 0;
      rd_cycles[e] = 0;
      busy_cycles[e] = 0;
      runs[e] = 0;
      shortest_run[e] = 0;
      close_max[e] = 0;
      for (int lane = 0; lane < 16; lane++) run_length[e][lane] = 0;
    end
  endfunction

  // Every gate is forced open in reset, so counting starts after it
  function void sample(longint cycle);
    if (!vif.rst_n) begin
      for (int e = 0; e < 4; e++) idle_cycles[e] = 0;
      return;
    end
    cycles++;
    for (int e = 0; e < neng; e++) begin
      bit [47:0] gates = 48'(probe.lane_gate_en >> (e * 3 * mpar)) & ((48'd1 << (3 * mpar)) - 1);
      for (int lane = 0; lane < mpar; lane++) begin
        bit [2:0] lane_gates = gates[3*lane+:3];
        lane_on[e] += (lane_gates != 0);
        rcv_on[e] += lane_gates[0];
        proc_on[e] += lane_gates[1];
        emit_on[e] += lane_gates[2];
        decoder_on[e] += (lane_gates[2:1] != 0);
        if (lane_gates != 0) begin
          run_length[e][lane]++;
        end else if (run_length[e][lane] != 0) begin
          runs[e]++;
          if (shortest_run[e] == 0 || run_length[e][lane] < shortest_run[e])
            shortest_run[e] = run_length[e][lane];
          run_length[e][lane] = 0;
        end
      end
      skip_rows[e] += probe.skip_row_inc[5*e+:5];
      skip_cols[e] += probe.skip_col_inc[5*e+:5];
      skip_z[e] += probe.skip_z_inc[5*e+:5];
      rd_cycles[e] += probe.engine_rd_en[e];
      busy_cycles[e] += probe.engine_busy[e];

      // Gates of an engine with no frame must close within 16 cycles
      if (probe.engine_busy[e]) idle_cycles[e] = 0;
      else idle_cycles[e]++;
      if (idle_cycles[e] > close_max[e] && gates != 0) close_max[e] = idle_cycles[e];
      if (idle_cycles[e] > 16) begin
        idle_checked++;
        if (gates != 0)
          $fatal(1, "seed %0d cycle %0d: engine %0d idle for %0d cycles with gate enables %b", seed,
                 cycle, e, idle_cycles[e], gates);
      end
    end
  endfunction
endclass
