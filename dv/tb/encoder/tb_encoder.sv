// Encoder unit testbench
`include "ekt_defs.vh"

// A tests.list line can set these two depths only through a define
`ifndef ENC_TB_ORDER_DEPTH
`define ENC_TB_ORDER_DEPTH 8
`endif
`ifndef ENC_TB_CUBE_QUEUE_DEPTH
`define ENC_TB_CUBE_QUEUE_DEPTH 8
`endif

module tb_encoder #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5,
    parameter integer QUEUE_DEPTH = (MPAR == 16) ? 16 : 4,
    parameter integer CUBE_QUEUE_DEPTH = `ENC_TB_CUBE_QUEUE_DEPTH,
    parameter integer ORDER_DEPTH = `ENC_TB_ORDER_DEPTH
);
  `include "ekt_params.vh"
  import enc_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  enc_if bus (.clk(clk));

  localparam integer MAX_OUT_W = `EKT_ENC_OUT_W_M(16);

  wire [ENC_OUT_W-1:0] m_tdata;

  assign bus.m_tdata = MAX_OUT_W'(m_tdata);

  // Profiles, with the fields the encoder must ignore set at random
  logic [`EKT_NPROF*PROFILE_W-1:0] filler;
  logic [`EKT_NPROF*PROFILE_W-1:0] profiles;

  always_comb begin
    profiles = filler;
    for (int p = 0; p < `EKT_NPROF; p++) begin
      profiles[p*PROFILE_W+PF_CODE_LSB+:`EKT_CODE_W] = bus.code[p];
      profiles[p*PROFILE_W+PF_SROW_LSB+:`EKT_SHORT_W] = bus.srow[p];
      profiles[p*PROFILE_W+PF_SCOL_LSB+:`EKT_SHORT_W] = bus.scol[p];
    end
  end

  ekt_encoder #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .CUBE_QUEUE_DEPTH(CUBE_QUEUE_DEPTH),
      .ORDER_DEPTH(ORDER_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .s_enc_axis_tvalid(bus.s_tvalid),
      .s_enc_axis_tready(bus.s_tready),
      .s_enc_axis_tdata(bus.s_tdata[ENC_IN_W-1:0]),
      .s_enc_axis_tlast(bus.s_tlast),
      .s_enc_axis_tuser(bus.s_tuser),
      .m_enc_axis_tvalid(bus.m_tvalid),
      .m_enc_axis_tready(bus.m_tready),
      .m_enc_axis_tdata(m_tdata),
      .m_enc_axis_tlast(bus.m_tlast),
      .m_enc_axis_tuser(bus.m_tuser),
      .profiles(profiles)
  );

  enc_settings cfg;
  enc_source source;
  enc_sink sink;
  enc_scoreboard scoreboard;

  localparam int CUBE_RATE_SCOL[3] = '{0, 1, 12};
  localparam int CUBE_RATE_SROW[2] = '{0, 12};

  // Wide rate test: runs of back-to-back frames of one profile, and two
  // frames at every square shortening
  localparam int WIDE_LARGEST_RUN = 8;
  localparam int WIDE_CUBE_RUN = 4;
  localparam int WIDE_SWEEP_RUN = 2;
  localparam int WIDE_SLACK = 4;

  // Frames of enc_order_bound: code, s_r, s_c, and the cycles the output is
  // held before the frame's first beat and before its last beat
  localparam int ORDER_PLAN[18][5] = '{
      '{0, 48, 48, 400, 400},
      '{3, 12, 12, 0, 300},
      '{3, 12, 12, 0, 300},
      '{1, 48, 48, 50, 300},
      '{2, 48, 48, 0, 1},
      '{3, 0, 0, 0, 2},
      '{0, 0, 0, 3, 600},
      '{3, 12, 0, 0, 40},
      '{2, 48, 48, 0, 0},
      '{3, 0, 12, 200, 5},
      '{1, 0, 48, 0, 300},
      '{0, 48, 48, 0, 300},
      '{3, 12, 12, 0, 0},
      '{3, 12, 12, 0, 300},
      '{2, 0, 0, 0, 0},
      '{0, 48, 48, 100, 300},
      '{3, 12, 12, 0, 2000},
      '{0, 48, 48, 0, 0}
  };

  int seed = 1;
  string test_name = "enc_rand";
  longint watchdog_cycles = 1_000_000;

  // Watchdog
  always @(posedge clk) begin
    if (bus.cycle > watchdog_cycles) $fatal(1, "watchdog: %0d cycles without finishing, seed %0d", bus.cycle, seed);
  end

  // Last rows held back by a busy snapshot, which only a deep queue allows
  int snapshot_waits = 0;

  always @(posedge clk) begin
    if (bus.rst_n && dut.coded_valid_reg && dut.coded_last_reg && dut.snap_busy) snapshot_waits++;
  end

  // Order queue at its bound with the output stalled and an input beat held
  // back, sampled with the scoreboard. We read the bound from the order
  // checker rather than derive it again here.
  int order_most = 0;
  int order_bound_stalls = 0;

  function automatic void sample_order();
    int held = int'(dut.order_count);
    if (!bus.rst_n) return;
    if (held > order_most) order_most = held;
    if (held == dut.u_order_checker.ORDER_BOUND && bus.m_tvalid && !bus.m_tready && bus.s_tvalid && !bus.s_tready)
      order_bound_stalls++;
  endfunction

  // Interval figures of a wide build, from runs of frames of one code and
  // shortening. A run's first frame follows another profile, which has no
  // stated interval, so every interval is taken inside a run.
  int wide_largest_runs = 0;
  int wide_cube_runs = 0;
  int wide_sweep_runs = 0;

  function automatic int wide_limit(int code, int srow, int scol);
    if (code == 3) return (coded_bits(3, srow, scol) + 31) / 32 + WIDE_SLACK;
    if (srow == 0 && scol == 0) return info_beats(code, 0, 0) + WIDE_SLACK;
    return 0;
  endfunction

  function automatic int wide_rate_report();
    int failed = 0;
    int start = 0;
    int worst_by[string];
    while (start < scoreboard.exits.size()) begin
      enc_exit head = scoreboard.exits[start];
      int stop = start;
      int limit = wide_limit(head.code, head.srow, head.scol);
      longint worst = 0;
      longint sum = 0;
      int counted = 0;
      while (stop + 1 < scoreboard.exits.size() && scoreboard.exits[stop+1].code == head.code &&
             scoreboard.exits[stop+1].srow == head.srow && scoreboard.exits[stop+1].scol == head.scol)
        stop++;
      for (int n = start + 1; n <= stop; n++) begin
        longint interval = scoreboard.exits[n].cycle - scoreboard.exits[n-1].cycle;
        if (scoreboard.exits[n].exempt) continue;
        if (limit != 0 && interval > limit) begin
          $display("code %0d, s_r %0d, s_c %0d: frame %0d of its run leaves %0d cycles after the one before, limit %0d",
                   head.code, head.srow, head.scol, n - start, interval, limit);
          failed++;
        end
        if (interval > worst) worst = interval;
        sum += interval;
        counted++;
      end

      if (counted != 0 && head.code != 3 && (head.srow != 0 || head.scol != 0)) begin
        worst_by[$sformatf("%0d/%0d/%0d", head.code, head.srow, head.scol)] = int'(worst);
        wide_sweep_runs++;
      end else if (counted != 0) begin
        string shape = (head.code == 3) ? $sformatf("code 3, s_y %2d, s_x %2d", head.srow, head.scol) :
                                          $sformatf("code %0d, s_r %2d, s_c %2d", head.code, head.srow, head.scol);
        $display("%s: %0d input and %0d output beats, %0d intervals, mean %0.1f, worst %0d cycles%s", shape,
                 info_beats(head.code, head.srow, head.scol), coded_beats(head.code, head.srow, head.scol), counted,
                 real'(sum) / real'(counted), worst, (limit != 0) ? $sformatf(" (limit %0d)", limit) : "");
        if (head.code == 3) wide_cube_runs++;
        else if (counted + 1 >= WIDE_LARGEST_RUN) wide_largest_runs |= 1 << head.code;
      end
      start = stop + 1;
    end

    // Shortened square frames, one line per code and s_r with the worst
    // interval at each s_c
    for (int code = 0; code < 3; code++) begin
      for (int srow = 0; srow <= 48; srow++) begin
        string line = $sformatf("code %0d, s_r %2d, s_c 0 to 48:", code, srow);
        bit any = 0;
        for (int scol = 0; scol <= 48; scol++) begin
          string key = $sformatf("%0d/%0d/%0d", code, srow, scol);
          line = {line, worst_by.exists(key) ? $sformatf(" %0d", worst_by[key]) : " -"};
          any |= worst_by.exists(key);
        end
        if (any) $display("%s", line);
      end
    end
    return failed;
  endfunction

  function automatic void randomize_profile(int p, bit unshortened, int code = -1);
    if (code < 0) code = ($urandom_range(99, 0) < cfg.cube_pct) ? 3 : $urandom_range(2, 0);
    bus.code[p] <= 2'(code);
    if (cfg.split_shapes) begin
      bus.code[p] <= 2'd0;
      bus.srow[p] <= 6'(random_shortening(0));
      bus.scol[p] <= 6'($urandom_range(48, 43));
    end else if (cfg.cube_shapes && code == 3) begin
      bus.srow[p] <= 6'(CUBE_RATE_SROW[$urandom_range(1, 0)]);
      bus.scol[p] <= 6'(CUBE_RATE_SCOL[$urandom_range(2, 0)]);
    end else begin
      bus.srow[p] <= unshortened ? 6'd0 : 6'(random_shortening(code));
      bus.scol[p] <= unshortened ? 6'd0 : 6'(random_shortening(code));
    end
  endfunction

  function automatic void configure();
    case (test_name)
      "enc_rand": begin
        cfg.frames = 300;
        cfg.gap_pct = 20;
        cfg.max_gap = 3;
        cfg.ready_pct = 70;
        cfg.stall_pct = 2;
        cfg.max_stall = 40;
        cfg.early_pct = 8;
        cfg.late_pct = 8;
        cfg.change_pct = 2;
        cfg.first_change_pct = 25;
      end
      "enc_rand_backpressure": begin
        cfg.frames = 150;
        cfg.gap_pct = 40;
        cfg.max_gap = 10;
        cfg.ready_pct = 30;
        cfg.stall_pct = 2;
        cfg.max_stall = 60;
        cfg.early_pct = 5;
        cfg.late_pct = 5;
        cfg.change_pct = 1;
        cfg.first_change_pct = 25;
      end
      // Run with a queue longer than a small frame, so that a last row can
      // meet the previous frame's parity rows still in the snapshot
      "enc_deep_queue": begin
        cfg.frames = 200;
        cfg.gap_pct = 5;
        cfg.max_gap = 2;
        cfg.ready_pct = 90;
        cfg.stall_pct = 2;
        cfg.max_stall = 60;
        cfg.early_pct = 5;
        cfg.late_pct = 5;
        cfg.change_pct = 2;
        cfg.first_change_pct = 25;
      end
      "enc_rate": begin
        cfg.frames = 160;
        cfg.lead_gap_pct = 30;
        cfg.max_lead_gap = 700;
        cfg.rate = 1;
      end
      // Every code and column shortening after a small frame, with the first
      // beat 0 to 50 cycles late, so the new frame meets the output in every
      // state from busy to drained
      "enc_rate_sweep": begin
        cfg.rate = 1;
        cfg.frames = 0;
        for (int code = 0; code < 3; code++) begin
          for (int scol = 0; scol <= 48; scol++) begin
            for (int lead = 0; lead <= 50; lead++) begin
              source.add_plan(0, 2, 48, 48, 0);
              source.add_plan(1, code, 48, scol, lead);
              cfg.frames += 2;
            end
          end
        end
      end
      "enc_reset": begin
        cfg.frames = 300;
        cfg.gap_pct = 10;
        cfg.max_gap = 3;
        cfg.ready_pct = 80;
        cfg.early_pct = 5;
        cfg.late_pct = 5;
        cfg.change_pct = 2;
        cfg.first_change_pct = 25;
        cfg.reset_interval = 3000;
      end
      // Cube frames only, every one against the model and the line check
      "enc_cube": begin
        cfg.frames = 120;
        cfg.gap_pct = 20;
        cfg.max_gap = 3;
        cfg.ready_pct = 70;
        cfg.stall_pct = 2;
        cfg.max_stall = 40;
        cfg.change_pct = 2;
        cfg.first_change_pct = 25;
        cfg.cube_pct = 100;
        cfg.need_square = 0;
        cfg.need_cube = 1;
      end
      "enc_cube_lenerr": begin
        cfg.frames = 120;
        cfg.gap_pct = 10;
        cfg.max_gap = 3;
        cfg.ready_pct = 80;
        cfg.early_pct = 25;
        cfg.late_pct = 25;
        cfg.cube_pct = 100;
        cfg.need_square = 0;
        cfg.need_cube = 1;
      end
      // Back-to-back cube frames at each shortening, output always ready
      "enc_cube_rate": begin
        cfg.rate = 1;
        cfg.frames = 0;
        cfg.need_square = 0;
        cfg.need_cube = 1;
        foreach (CUBE_RATE_SCOL[c]) begin
          foreach (CUBE_RATE_SROW[r]) begin
            for (int n = 0; n < 6; n++) begin
              source.add_plan(cfg.frames % 2, 3, CUBE_RATE_SROW[r], CUBE_RATE_SCOL[c], 0);
              cfg.frames++;
            end
          end
        end
      end
      // Every cube shortening, three frames each
      "enc_cube_rate_all": begin
        cfg.rate = 1;
        cfg.frames = 0;
        cfg.need_square = 0;
        cfg.need_cube = 1;
        for (int scol = 0; scol <= 12; scol++) begin
          for (int srow = 0; srow <= 12; srow++) begin
            for (int n = 0; n < 3; n++) begin
              source.add_plan(cfg.frames % 2, 3, srow, scol, 0);
              cfg.frames++;
            end
          end
        end
      end
      // Square and cube frames in one stream under backpressure
      "enc_mixed": begin
        cfg.frames = 200;
        cfg.gap_pct = 30;
        cfg.max_gap = 6;
        cfg.ready_pct = 50;
        cfg.stall_pct = 2;
        cfg.max_stall = 60;
        cfg.early_pct = 20;
        cfg.late_pct = 5;
        cfg.change_pct = 2;
        cfg.first_change_pct = 25;
        cfg.cube_pct = 40;
        cfg.need_cube = 1;
      end
      // Square and cube frames back to back, output always ready
      "enc_mixed_rate": begin
        cfg.frames = 200;
        cfg.rate = 1;
        cfg.cube_pct = 25;
        cfg.need_cube = 1;
      end
      // Short and long frames of every kind pair, with the output stalled
      // before chosen beats. A hold before a last beat keeps the leaving
      // frame in the order queue while the next one comes in as far as it
      // can. Each hold gets 0 to 3 cycles more from the seed.
      "enc_order_bound": begin
        cfg.frames = 0;
        cfg.need_cube = 1;
        cfg.scripted_sink = 1;
        foreach (ORDER_PLAN[i]) begin
          source.add_plan(i % `EKT_NPROF, ORDER_PLAN[i][0], ORDER_PLAN[i][1], ORDER_PLAN[i][2], 0);
          sink.first_hold.push_back(ORDER_PLAN[i][3] + $urandom_range(3, 0));
          sink.last_hold.push_back(ORDER_PLAN[i][4] + $urandom_range(3, 0));
          cfg.frames++;
        end
      end
      "enc_rate_m16": begin
        cfg.rate = 1;
        cfg.frames = 0;
        cfg.need_cube = 1;
        for (int code = 0; code < 3; code++) begin
          for (int n = 0; n < WIDE_LARGEST_RUN; n++) begin
            source.add_plan(cfg.frames % 2, code, 0, 0, 0);
            cfg.frames++;
          end
        end
        foreach (CUBE_RATE_SCOL[c]) begin
          foreach (CUBE_RATE_SROW[r]) begin
            for (int n = 0; n < WIDE_CUBE_RUN; n++) begin
              source.add_plan(cfg.frames % 2, 3, CUBE_RATE_SROW[r], CUBE_RATE_SCOL[c], 0);
              cfg.frames++;
            end
          end
        end
        for (int code = 0; code < 3; code++) begin
          for (int srow = 0; srow <= 48; srow++) begin
            for (int scol = 0; scol <= 48; scol++) begin
              if (srow == 0 && scol == 0) continue;
              for (int n = 0; n < WIDE_SWEEP_RUN; n++) begin
                source.add_plan(cfg.frames % 2, code, srow, scol, 0);
                cfg.frames++;
              end
            end
          end
        end
      end
      // Cube frames at s_x 0, 1 and 12 and s_y 0 and 12 under backpressure,
      // with early and late TLAST
      "enc_cube_shapes": begin
        cfg.frames = 48;
        cfg.gap_pct = 20;
        cfg.max_gap = 3;
        cfg.ready_pct = 60;
        cfg.stall_pct = 2;
        cfg.max_stall = 40;
        cfg.early_pct = 12;
        cfg.late_pct = 12;
        cfg.change_pct = 2;
        cfg.first_change_pct = 25;
        cfg.cube_pct = 100;
        cfg.cube_shapes = 1;
        cfg.need_square = 0;
        cfg.need_cube = 1;
      end
      // Rows of 58 to 63 bits, so that beats end two rows, with early TLAST
      // and resets on such beats and random resets, under backpressure
      "enc_split": begin
        cfg.frames = 60;
        cfg.gap_pct = 15;
        cfg.max_gap = 3;
        cfg.ready_pct = 70;
        cfg.stall_pct = 2;
        cfg.max_stall = 30;
        cfg.early_pct = 15;
        cfg.late_pct = 8;
        cfg.change_pct = 2;
        cfg.first_change_pct = 25;
        cfg.split_shapes = 1;
        cfg.split_reset_pct = 3;
        cfg.need_square = 0;
        cfg.reset_interval = 4000;
      end
      "enc_cube_reset": begin
        cfg.frames = 120;
        cfg.gap_pct = 10;
        cfg.max_gap = 3;
        cfg.ready_pct = 80;
        cfg.early_pct = 12;
        cfg.late_pct = 5;
        cfg.change_pct = 2;
        cfg.first_change_pct = 25;
        cfg.reset_interval = 1500;
        cfg.cube_pct = 60;
        cfg.need_cube = 1;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    void'($value$plusargs("frames=%d", cfg.frames));
  endfunction

  // Cover points each test must hit, or it fails
  function automatic int missed_covers();
    int missed = 0;
    if (cfg.reset_interval == 0 && scoreboard.frames_checked != cfg.frames) begin
      $display("checked %0d frames of %0d", scoreboard.frames_checked, cfg.frames);
      missed++;
    end
    if (cfg.need_square && (scoreboard.per_code[0] == 0 || scoreboard.per_code[1] == 0 || scoreboard.per_code[2] == 0)) begin
      $display("not every square code was sent");
      missed++;
    end
    if (cfg.need_cube && scoreboard.per_code[3] == 0) begin
      $display("no cube frame was sent");
      missed++;
    end
    if (cfg.need_cube && cfg.reset_interval == 0 && scoreboard.cube_lines_checked != scoreboard.per_code[3]) begin
      $display("the lines of %0d cube frames were checked, of %0d", scoreboard.cube_lines_checked,
               scoreboard.per_code[3]);
      missed++;
    end
    if (test_name == "enc_cube_rate" && scoreboard.frames_by.size() != $size(CUBE_RATE_SCOL) * $size(CUBE_RATE_SROW)) begin
      $display("figures for %0d shortenings", scoreboard.frames_by.size());
      missed++;
    end
    if (test_name == "enc_cube_rate_all" && scoreboard.frames_by.size() != 13 * 13) begin
      $display("figures for %0d shortenings", scoreboard.frames_by.size());
      missed++;
    end
    if (test_name == "enc_rate_m16" && (wide_largest_runs != 7 || wide_cube_runs != $size(CUBE_RATE_SCOL) * $size(CUBE_RATE_SROW) ||
                                       wide_sweep_runs != 3 * (49 * 49 - 1))) begin
      $display("interval figures for codes %b unshortened, %0d cube and %0d square shortenings", wide_largest_runs,
               wide_cube_runs, wide_sweep_runs);
      missed++;
    end
    if (cfg.cube_shapes && cfg.reset_interval == 0 &&
        scoreboard.cube_shapes.size() != $size(CUBE_RATE_SCOL) * $size(CUBE_RATE_SROW)) begin
      $display("cube frames checked at %0d of the %0d shortenings", scoreboard.cube_shapes.size(),
               $size(CUBE_RATE_SCOL) * $size(CUBE_RATE_SROW));
      missed++;
    end
    if (cfg.need_square && cfg.reset_interval == 0 &&
        scoreboard.square_lines_checked != scoreboard.per_code[0] + scoreboard.per_code[1] + scoreboard.per_code[2]) begin
      $display("the lines of %0d square frames were checked, of %0d", scoreboard.square_lines_checked,
               scoreboard.per_code[0] + scoreboard.per_code[1] + scoreboard.per_code[2]);
      missed++;
    end
    if (cfg.rate && test_name != "enc_rate_sweep" && scoreboard.worst_max_interval == 0) begin
      $display("no two largest frames back to back");
      missed++;
    end
    if (!cfg.rate && (scoreboard.max_row_short == 0 || scoreboard.max_col_short == 0)) begin
      $display("maximum shortening not sent");
      missed++;
    end
    if (cfg.early_pct != 0 && (scoreboard.early == 0 || scoreboard.early_single == 0)) begin
      $display("no early TLAST, or none on the first beat");
      missed++;
    end
    if (cfg.late_pct != 0 && scoreboard.late == 0) begin
      $display("no late TLAST");
      missed++;
    end
    if (cfg.first_change_pct != 0 && scoreboard.first_beat_changes == 0) begin
      $display("no profile change in the cycle of a first beat");
      missed++;
    end
    if (test_name == "enc_order_bound" && (order_most != dut.u_order_checker.ORDER_BOUND || order_bound_stalls == 0)) begin
      $display("order queue at most %0d frames, %0d stalled cycles at the bound", order_most, order_bound_stalls);
      missed++;
    end
    if (test_name == "enc_deep_queue" && snapshot_waits == 0) begin
      $display("no last row waited for the snapshot");
      missed++;
    end
    if (cfg.reset_interval != 0 && (scoreboard.resets == 0 || scoreboard.first_after_reset == 0)) begin
      $display("no reset, or no beat in the first cycle after one");
      missed++;
    end
    if (cfg.split_shapes && (scoreboard.split_beats == 0 || scoreboard.split_last_beats == 0 ||
                             scoreboard.split_resets == 0)) begin
      $display("%0d beats that end two rows, %0d of them last beats, %0d resets right after one",
               scoreboard.split_beats, scoreboard.split_last_beats, scoreboard.split_resets);
      missed++;
    end
    if (cfg.reset_interval != 0 && scoreboard.mid_frame_resets == 0) begin
      $display("no reset with a frame in flight");
      missed++;
    end
    return missed;
  endfunction

  initial begin
    longint next_reset;
    int reset_left;
    bit rst_next;
    bit was_reset;
    bit change_named;
    int wide_failures = 0;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    set_widths(ENC_IN_W, ENC_OUT_W);
    cfg = new();
    source = new(bus, cfg);
    sink = new(bus, cfg);
    scoreboard = new(bus, cfg);
    configure();
    source.frames_left = cfg.frames;
    watchdog_cycles = 10_000 + 8_000 * longint'(cfg.frames);

    for (int w = 0; w < $bits(filler); w += 32) filler[w+:32] = $urandom;
    // Every code from the start; in the rate test, half the profiles unshortened
    for (int p = 0; p < `EKT_NPROF; p++) begin
      randomize_profile(p, cfg.rate && p < 4, (cfg.cube_pct == 100) ? 3 : (cfg.cube_pct != 0) ? p % 4 : p % 3);
    end

    bus.rst_n <= 1'b0;
    bus.m_tready <= 1'b0;
    repeat (8) begin
      @(posedge clk);
      source.drive(0);
    end

    next_reset = (cfg.reset_interval != 0) ? bus.cycle + $urandom_range(cfg.reset_interval, 100) : -1;
    reset_left = 0;
    was_reset = 1;
    change_named = 0;

    forever begin
      @(posedge clk);
      if (reset_left > 0) reset_left--;
      if (scoreboard.split_fired && $urandom_range(99, 0) < cfg.split_reset_pct) begin
        next_reset = bus.cycle;
        scoreboard.split_resets++;
      end
      if (next_reset >= 0 && bus.cycle >= next_reset) begin
        reset_left = $urandom_range(8, 4);
        if (scoreboard.busy()) scoreboard.mid_frame_resets++;
        next_reset = bus.cycle + $urandom_range(2 * cfg.reset_interval, cfg.reset_interval / 4);
        scoreboard.resets++;
      end
      rst_next = (reset_left == 0);
      bus.rst_n <= rst_next;
      source.drive(rst_next);
      if (cfg.scripted_sink)
        sink.drive_scripted(scoreboard.frames_checked, scoreboard.out_beats(), scoreboard.head_beats());
      else sink.drive();

      // Profile commits, one of them at the cycle a first beat is taken
      if (change_named) begin
        randomize_profile(source.profile, 0);
      end else if ($urandom_range(99, 0) < cfg.change_pct) begin
        randomize_profile($urandom_range(7, 0), 0);
      end

      @(negedge clk);
      source.sample();
      change_named = source.fired_first && ($urandom_range(99, 0) < cfg.first_change_pct);
      scoreboard.sample(was_reset && bus.rst_n, change_named, source.lead_delayed);
      sample_order();
      was_reset = !bus.rst_n;

      if (source.idle() && scoreboard.idle() && reset_left == 0) break;
    end

    // Nothing more may come out
    repeat (50) begin
      @(negedge clk);
      if (bus.m_tvalid) scoreboard.fail("output beat with no frame in flight");
    end

    $display("seed %0d, %s: %s", seed, test_name, scoreboard.summary());
    $display("queue depth %0d, %0d cycles of a last row waiting for the snapshot", QUEUE_DEPTH, snapshot_waits);
    $display("order queue depth %0d, at most %0d frames held, %0d cycles at %0d with input and output stalled",
             ORDER_DEPTH, order_most, order_bound_stalls, dut.u_order_checker.ORDER_BOUND);
    if (cfg.split_shapes)
      $display("%0d beats that end two rows, %0d of them last beats, %0d resets right after one",
               scoreboard.split_beats, scoreboard.split_last_beats, scoreboard.split_resets);
    if (cfg.rate && ENC_OUT_W != MODEL_WORD_W) begin
      $display("%0d-bit input and %0d-bit output beats, worst interval between unshortened square frames %0d cycles",
               ENC_IN_W, ENC_OUT_W, scoreboard.worst_max_interval);
      wide_failures = wide_rate_report();
    end else if (cfg.rate) begin
      $display("worst idle cycles between frames %0d, worst interval between largest frames %0d cycles",
               scoreboard.worst_idle, scoreboard.worst_max_interval);
      $display("%0d frames started after a pause, shortest latency from first input beat to first output beat %0d cycles",
               scoreboard.delayed_starts, scoreboard.least_latency);
      foreach (scoreboard.interval_by[key]) begin
        $display("%s: %0d frames, worst interval %0d cycles, worst idle cycles before the frame %0d", key,
                 scoreboard.frames_by[key], scoreboard.interval_by[key], scoreboard.idle_by[key]);
      end
    end
    if (scoreboard.errors == 0 && wide_failures == 0 && missed_covers() == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
