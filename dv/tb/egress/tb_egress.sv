// Egress unit testbench: frame store and order FIFO models, packing reference and drain times
`include "ekt_defs.vh"

module tb_egress #(
    parameter integer NENG = 2,
    parameter integer MPAR = 16,
    parameter integer LLR_WIDTH = 5
);
  `include "ekt_params.vh"

  localparam int NSLOT = NENG * 3;
  localparam int ENG_W = `EKT_ENG_W;
  localparam int SIDX_W = `EKT_SLOT_IDX_W;
  localparam int RD_LAT = `EKT_RAM_RD_LAT;
  localparam int BYTE_W = `EKT_SOFT_BYTE_W;
  localparam int SMAX = `EKT_SMAX;
  localparam int SMAX3 = `EKT_SMAX3;
  localparam int T = 128 / MPAR;

  // Drain bound G of a square frame, and the 3D frame's bound
  localparam int EXTRACT_LIMIT = (MPAR == 16) ? T + 9 + 225 : T + 489;
  localparam int DRAIN_LIMIT = (T * T + 10 > EXTRACT_LIMIT) ? T * T + 10 : EXTRACT_LIMIT;
  localparam int CUBE_TURN_LIMIT = (MPAR == 16) ? T + 9 + 234 : 438;
  localparam int CUBE_LIMIT = (T * T + 10 > CUBE_TURN_LIMIT) ? T * T + 10 : CUBE_TURN_LIMIT;
  localparam int FRAME_LIMIT = (DRAIN_LIMIT > CUBE_LIMIT) ? DRAIN_LIMIT : CUBE_LIMIT;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic   rst_n;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic order_valid;
  logic [ENG_W+SIDX_W-1:0] order_data;
  wire order_pop;
  logic [NSLOT*`EKT_SLOT_W-1:0] slot_state;
  logic [NSLOT*DESC_W-1:0] slot_desc;
  logic [NENG*WORD_W-1:0] egr_rd_data;
  wire [NENG-1:0] egr_take;
  wire [SIDX_W-1:0] egr_take_slot;
  wire [NENG-1:0] egr_rd_en;
  wire [SIDX_W-1:0] egr_rd_slot;
  wire [ADDR_W-1:0] egr_rd_addr;
  wire [NENG-1:0] egr_free;
  wire [SIDX_W-1:0] egr_free_slot;
  wire m_axis_tvalid;
  logic m_axis_tready;
  wire [OUT_W-1:0] m_axis_tdata;
  wire m_axis_tlast;
  wire [`EKT_ST_W-1:0] m_axis_tuser;
  wire m_soft_axis_tvalid;
  logic m_soft_axis_tready;
  wire [SOFT_W-1:0] m_soft_axis_tdata;
  wire m_soft_axis_tlast;
  wire [`EKT_ST_W-1:0] m_soft_axis_tuser;
  wire frame_event;
  wire [`EKT_HALF_W-1:0] frame_half;
  wire frame_fail;
  wire frame_lenerr;
  wire busy;

  ekt_egress #(
      .NENG(NENG),
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .order_valid(order_valid),
      .order_data(order_data),
      .order_pop(order_pop),
      .slot_state(slot_state),
      .slot_desc(slot_desc),
      .egr_rd_data(egr_rd_data),
      .egr_take(egr_take),
      .egr_take_slot(egr_take_slot),
      .egr_rd_en(egr_rd_en),
      .egr_rd_slot(egr_rd_slot),
      .egr_rd_addr(egr_rd_addr),
      .egr_free(egr_free),
      .egr_free_slot(egr_free_slot),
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
      .frame_event(frame_event),
      .frame_half(frame_half),
      .frame_fail(frame_fail),
      .frame_lenerr(frame_lenerr),
      .busy(busy)
  );

  // Run options
  string mode = "random";
  string ready_mode = "random";
  int frames = 40;
  int ready_percent = 70;
  int max_delay = 600;
  int cube_percent = 17;
  longint watchdog_cycles;
  int errors = 0;
  bit verbose = 0;

  // A frame as the testbench sees it
  typedef struct {
    int id;
    int slot;
    int code;
    int srow;
    int scol;
    bit export_frame;
    int pidx;
    int half;
    bit fail;
    bit lenerr;
  } frame_t;

  typedef struct {
    int id;
    bit port;
    bit last;
    logic [SOFT_W-1:0] data;
    logic [31:0] user;
  } beat_t;

  // Frame store model
  logic [WORD_W-1:0] mem[NSLOT][NWORDS];
  logic [`EKT_SLOT_W-1:0] state[NSLOT];
  logic [DESC_W-1:0] desc[NSLOT];
  longint done_at[NSLOT];
  int slot_frame[NSLOT];

  always_comb begin
    for (int s = 0; s < NSLOT; s++) begin
      slot_state[s*`EKT_SLOT_W+:`EKT_SLOT_W] = state[s];
      slot_desc[s*DESC_W+:DESC_W] = desc[s];
    end
  end

  // Read port, RD_LAT cycles from enable to data
  logic [SIDX_W-1:0] rd_slot_pipe[RD_LAT];
  logic [ADDR_W-1:0] rd_addr_pipe[RD_LAT];

  always @(posedge clk) begin
    rd_slot_pipe[0] <= egr_rd_slot;
    rd_addr_pipe[0] <= egr_rd_addr;
    for (int k = 1; k < RD_LAT; k++) begin
      rd_slot_pipe[k] <= rd_slot_pipe[k-1];
      rd_addr_pipe[k] <= rd_addr_pipe[k-1];
    end
    for (int e = 0; e < NENG; e++) begin
      egr_rd_data[e*WORD_W+:WORD_W] <= (rd_slot_pipe[RD_LAT-2] < 3) ?
          mem[e*3+int'(rd_slot_pipe[RD_LAT-2])][rd_addr_pipe[RD_LAT-2]] : '0;
    end
  end

  // Order FIFO model
  int order_q[$];


  // Expected beats, and take cycles of frames not yet left
  beat_t expected[$];
  frame_t in_flight[$];
  longint take_cycle[$];
  int created = 0;
  int taken = 0;
  int left = 0;
  int lost = 0;
  int resets = 0;
  int worst_square = 0;
  int worst_cube = 0;
  int unshortened_drain[2][3];
  longint last_tlast = -1;
  int worst_interval[2][3];

  function automatic int k_of(int code);
    return code == 0 ? 106 : code == 1 ? 113 : code == 2 ? 120 : 26;
  endfunction

  // Random words, and the reference beats from the packing rules of the
  // output streams: rows s_r to k-1, columns s_c to k-1, row by row, packed
  // from bit or byte 0 with no gap, and the tail of the last beat zero
  function automatic void load_frame(ref frame_t f);
    logic [WORD_W-1:0] word;
    int k;
    int positions;
    int per_beat;
    int corr;
    int p;
    beat_t beat;
    logic [31:0] status;

    for (int w = 0; w < NWORDS; w++) begin
      for (int b = 0; b < WORD_W; b += 32) word[b+:32] = $urandom;
      mem[f.slot][w] = word;
    end

    corr = 0;
    for (int w = 0; w < NWORDS; w++) begin
      for (int n = 0; n < MPAR * MPAR; n++) begin
        corr += int'(mem[f.slot][w][n*SAMPLE_W+SMP_D_BIT] ^ mem[f.slot][w][n*SAMPLE_W+SMP_R_LSB+R_W-1]);
      end
    end
    status = '0;
    status[`EKT_ST_HALF_LSB+:`EKT_HALF_W] = f.half[`EKT_HALF_W-1:0];
    status[`EKT_ST_CORR_LSB+:`EKT_ST_CORR_W] = corr[`EKT_ST_CORR_W-1:0];
    status[`EKT_ST_FAIL_BIT] = f.fail;
    status[`EKT_ST_LENERR_BIT] = f.lenerr;
    status[`EKT_ST_PROF_LSB+:`EKT_PROF_W] = f.pidx[`EKT_PROF_W-1:0];

    k = k_of(f.code);
    per_beat = f.export_frame ? SOFT_POS : OUT_W;
    positions = (k - f.srow) * (k - f.scol) * (f.code == 3 ? 11 : 1);
    beat.id = f.id;
    beat.port = f.export_frame;
    beat.data = '0;
    p = 0;
    for (int z = 0; z < (f.code == 3 ? 11 : 1); z++) begin
      for (int r = f.srow; r < k; r++) begin
        for (int c = f.scol; c < k; c++) begin
          int slot_row;
          int address;
          int index;
          logic [SAMPLE_W-1:0] sample;
          logic signed [R_W-1:0] r_value;
          logic signed [V_W-1:0] v_value;
          int sum;
          int magnitude;
          logic [BYTE_W-1:0] soft_byte;
          if (f.code == 3) begin
            slot_row = 32 * z + r;
            address  = (slot_row / MPAR) * (32 / MPAR) + c / MPAR;
          end else begin
            slot_row = r;
            address  = (r / MPAR) * (128 / MPAR) + c / MPAR;
          end
          index  = (slot_row % MPAR) * MPAR + c % MPAR;
          sample = mem[f.slot][address][index*SAMPLE_W+:SAMPLE_W];
          if (f.export_frame) begin
            r_value = sample[SMP_R_LSB+:R_W];
            v_value = sample[SMP_V_LSB+:V_W];
            sum = int'(r_value) + int'(v_value);
            magnitude = sum < 0 ? -sum : sum;
            if (magnitude > VMAX) magnitude = VMAX;
            soft_byte = '0;
            soft_byte[`EKT_SB_MAG_LSB+:`EKT_SB_MAG_W] = magnitude[`EKT_SB_MAG_W-1:0];
            soft_byte[`EKT_SB_SIGN_BIT] = sum < 0;
            soft_byte[`EKT_SB_D_BIT] = sample[SMP_D_BIT];
            beat.data[(p%per_beat)*BYTE_W+:BYTE_W] = soft_byte;
          end else begin
            beat.data[p%per_beat] = sample[SMP_D_BIT];
          end
          p++;
          if (p % per_beat == 0 || p == positions) begin
            beat.last = (p == positions);
            beat.user = beat.last ? status : '0;
            expected.push_back(beat);
            beat.data = '0;
          end
        end
      end
    end
  endfunction

  function automatic logic [DESC_W-1:0] make_desc(frame_t f);
    logic [DESC_W-1:0] d;
    d = '0;
    d[DS_PROFILE_LSB+PF_CODE_LSB+:`EKT_CODE_W] = f.code[`EKT_CODE_W-1:0];
    d[DS_PROFILE_LSB+PF_SROW_LSB+:`EKT_SHORT_W] = f.srow[`EKT_SHORT_W-1:0];
    d[DS_PROFILE_LSB+PF_SCOL_LSB+:`EKT_SHORT_W] = f.scol[`EKT_SHORT_W-1:0];
    d[DS_PROFILE_LSB+PF_EXPORT_BIT] = f.export_frame;
    d[DS_PIDX_LSB+:`EKT_PROF_W] = f.pidx[`EKT_PROF_W-1:0];
    d[DS_SEQ_LSB+:`EKT_SEQ_W] = f.id[`EKT_SEQ_W-1:0];
    d[DS_LENERR_BIT] = f.lenerr;
    d[DS_HALF_LSB+:`EKT_HALF_W] = f.half[`EKT_HALF_W-1:0];
    d[DS_FAIL_BIT] = f.fail;
    return d;
  endfunction

  function automatic int random_shortening(int limit);
    case ($urandom_range(
        5, 0
    ))
      0: return 0;
      1: return limit;
      2: return $urandom_range(limit, limit - 6);
      default: return $urandom_range(limit, 0);
    endcase
  endfunction

  // Directed list: every code unshortened, hard then exported, then the
  // extremes of shortening and 3D frames
  frame_t directed_list[$];

  function automatic void build_directed();
    frame_t f;
    f = '{default: 0};
    for (int x = 0; x < 2; x++) begin
      for (int code = 0; code < 3; code++) begin
        f.code = code;
        f.export_frame = x[0];
        directed_list.push_back(f);
      end
    end
    for (int x = 0; x < 2; x++) begin
      for (int code = 0; code < 3; code++) begin
        f.code = code;
        f.export_frame = x[0];
        f.srow = SMAX;
        f.scol = SMAX;
        directed_list.push_back(f);
        f.srow = 0;
        f.scol = SMAX;
        directed_list.push_back(f);
        f.srow = 15;
        f.scol = 42;
        directed_list.push_back(f);
        f.srow = 0;
        f.scol = 0;
      end
      f.code = 3;
      directed_list.push_back(f);
      f.srow = SMAX3;
      f.scol = SMAX3;
      directed_list.push_back(f);
      f.srow = 0;
      f.scol = 0;
    end
  endfunction

  function automatic frame_t next_profile();
    frame_t f;
    if (mode == "directed") begin
      f = directed_list[created%directed_list.size()];
    end else if (mode == "square_sweep") begin
      f = '{default: 0};
      f.code = created / ((SMAX + 1) * (SMAX + 1));
      f.srow = (created / (SMAX + 1)) % (SMAX + 1);
      f.scol = created % (SMAX + 1);
      f.export_frame = $urandom_range(1, 0);
    end else if (mode == "cube_sweep") begin
      f = '{default: 0};
      f.code = 3;
      f.srow = (created / (SMAX3 + 1)) % (SMAX3 + 1);
      f.scol = created % (SMAX3 + 1);
      f.export_frame = $urandom_range(1, 0);
    end else begin
      f = '{default: 0};
      f.code = ($urandom_range(99, 0) < cube_percent) ? 3 : $urandom_range(2, 0);
      f.srow = random_shortening(f.code == 3 ? SMAX3 : SMAX);
      f.scol = random_shortening(f.code == 3 ? SMAX3 : SMAX);
      f.export_frame = $urandom_range(1, 0);
    end
    f.pidx   = $urandom_range(7, 0);
    f.half   = $urandom_range(16, 1);
    f.fail   = $urandom_range(3, 0) == 0;
    f.lenerr = $urandom_range(7, 0) == 0;
    return f;
  endfunction

  // Frame store and order FIFO. A free slot gets the next frame, which
  // becomes DONE after a random delay, so frames finish out of their
  // acceptance order. Take, reads and free are checked against the states.
  always @(posedge clk) begin
    if (!rst_n) begin
      // A reset loses every frame in flight and empties the slots
      lost += in_flight.size();
      in_flight.delete();
      expected.delete();
      take_cycle.delete();
      order_q.delete();
      for (int s = 0; s < NSLOT; s++) state[s] <= `EKT_SLOT_FREE;
      order_valid <= 1'b0;
      order_data  <= '0;
    end else begin
      for (int e = 0; e < NENG; e++) begin
        int s;
        s = e * 3 + int'(egr_take_slot);
        if (egr_take[e]) begin
          if (order_q.size() == 0 || order_q[0] != s || state[s] != `EKT_SLOT_DONE) begin
            $display("tb error: take of engine %0d slot %0d is not the DONE head", e,
                     egr_take_slot);
            errors++;
          end
          state[s] <= `EKT_SLOT_DRAINING;
          take_cycle.push_back(cycle);
          if (verbose) $display("tb: cycle %0d take of frame %0d", cycle, taken);
          taken++;
        end
        s = e * 3 + int'(egr_rd_slot);
        if (egr_rd_en[e] && state[s] != `EKT_SLOT_DRAINING) begin
          $display("tb error: read of engine %0d slot %0d, which is not DRAINING", e, egr_rd_slot);
          errors++;
        end
        s = e * 3 + int'(egr_free_slot);
        if (egr_free[e]) begin
          if (state[s] != `EKT_SLOT_DRAINING) begin
            $display("tb error: free of engine %0d slot %0d, which is not DRAINING", e,
                     egr_free_slot);
            errors++;
          end
          state[s] <= `EKT_SLOT_FREE;
        end
      end
      if (order_pop) void'(order_q.pop_front());
      for (int s = 0; s < NSLOT; s++) begin
        if (state[s] == `EKT_SLOT_DECODING && cycle >= done_at[s]) state[s] <= `EKT_SLOT_DONE;
      end
      if (created < frames && $urandom_range(3, 0) != 0) begin
        int free_slots[$];
        free_slots.delete();
        for (int s = 0; s < NSLOT; s++) if (state[s] == `EKT_SLOT_FREE) free_slots.push_back(s);
        if (free_slots.size() != 0) begin
          frame_t f;
          int s;
          s = free_slots[$urandom_range(free_slots.size()-1, 0)];
          f = next_profile();
          f.id = created;
          f.slot = s;
          load_frame(f);
          desc[s] <= make_desc(f);
          state[s] <= `EKT_SLOT_DECODING;
          done_at[s] <= cycle + (max_delay == 0 ? 0 : $urandom_range(max_delay, 0));
          slot_frame[s] <= f.id;
          order_q.push_back(s);
          in_flight.push_back(f);
          if (verbose)
            $display(
                "tb: cycle %0d frame %0d in slot %0d: code %0d s_r %0d s_c %0d export %0d",
                cycle,
                f.id,
                s,
                f.code,
                f.srow,
                f.scol,
                f.export_frame
            );
          created++;
        end
      end
      order_valid <= order_q.size() != 0;
      if (order_q.size() != 0) begin
        order_data[SIDX_W+:ENG_W] <= ENG_W'(order_q[0] / 3);
        order_data[SIDX_W-1:0] <= SIDX_W'(order_q[0] % 3);
      end
    end
  end

  // Output backpressure
  always @(posedge clk) begin
    if (ready_mode == "always") begin
      m_axis_tready <= 1'b1;
      m_soft_axis_tready <= 1'b1;
    end else begin
      m_axis_tready <= $urandom_range(99, 0) < ready_percent;
      m_soft_axis_tready <= $urandom_range(99, 0) < ready_percent;
    end
  end

  // Beat checks
  always @(posedge clk) begin
    if (rst_n) begin
      bit hard_accept;
      bit soft_accept;
      hard_accept = m_axis_tvalid && m_axis_tready;
      soft_accept = m_soft_axis_tvalid && m_soft_axis_tready;
      if (hard_accept || soft_accept) begin
        beat_t want;
        bit last;
        logic [SOFT_W-1:0] data;
        logic [31:0] user;
        last = hard_accept ? m_axis_tlast : m_soft_axis_tlast;
        data = hard_accept ? {{(SOFT_W - OUT_W) {1'b0}}, m_axis_tdata} : m_soft_axis_tdata;
        user = hard_accept ? m_axis_tuser : m_soft_axis_tuser;
        if (expected.size() == 0) begin
          $display("tb error: beat with no frame expected");
          errors++;
        end else begin
          want = expected.pop_front();
          if (want.port != soft_accept || want.last != last || want.data !== data || want.user !== user) begin
            if (errors < 10)
              $display(
                  "tb error: frame %0d beat on %s last %0d user %08h data %h, expected %s last %0d user %08h data %h",
                  want.id,
                  soft_accept ? "soft" : "hard",
                  last,
                  user,
                  data,
                  want.port ? "soft" : "hard",
                  want.last,
                  want.user,
                  want.data
              );
            errors++;
          end
          if (last) frame_left();
        end
      end
    end
  end

  task automatic frame_left();
    frame_t f;
    longint drain;
    int kind;
    f = in_flight.pop_front();
    drain = cycle - take_cycle.pop_front();
    kind = f.export_frame ? 1 : 0;
    if (verbose)
      $display(
          "tb: frame %0d code %0d s_r %0d s_c %0d export %0d: take to TLAST %0d",
          f.id,
          f.code,
          f.srow,
          f.scol,
          f.export_frame,
          drain
      );
    if (f.code == 3) begin
      if (drain > worst_cube) worst_cube = int'(drain);
    end else begin
      if (drain > worst_square) worst_square = int'(drain);
      if (f.srow == 0 && f.scol == 0 && drain > unshortened_drain[kind][f.code])
        unshortened_drain[kind][f.code] = int'(drain);
    end
    if (ready_mode == "always" && drain > (f.code == 3 ? CUBE_LIMIT : DRAIN_LIMIT)) begin
      $display(
          "tb error: frame %0d (code %0d, s_r %0d, s_c %0d, export %0d) left %0d cycles after its take",
          f.id, f.code, f.srow, f.scol, f.export_frame, drain);
      errors++;
    end
    if (last_tlast >= 0 && f.code != 3 && f.srow == 0 && f.scol == 0 &&
        int'(cycle - last_tlast) > worst_interval[kind][f.code])
      worst_interval[kind][f.code] = int'(cycle - last_tlast);
    last_tlast = cycle;
    left++;
  endtask

  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      $display("tb error: watchdog at cycle %0d, %0d of %0d frames left", cycle, left, frames);
      $finish;
    end
  end

  initial begin
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("ready=%s", ready_mode));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("ready_percent=%d", ready_percent));
    void'($value$plusargs("max_delay=%d", max_delay));
    void'($value$plusargs("cube_percent=%d", cube_percent));
    void'($value$plusargs("resets=%d", resets));
    verbose = $test$plusargs("verbose");
    build_directed();
    if (mode == "directed") frames = directed_list.size();
    if (mode == "cube_sweep") frames = (SMAX3 + 1) * (SMAX3 + 1);
    if (mode == "square_sweep") frames = 3 * (SMAX + 1) * (SMAX + 1);
    // Each frame gets its drain bound on top of the margin, because at m = 4
    // and 2 the reads of every word alone outlast the margin.
    watchdog_cycles = 200_000 +
        longint'(frames) * (FRAME_LIMIT + (ready_mode == "always" ? 1_000 : 8_000));
    for (int s = 0; s < NSLOT; s++) begin
      state[s] = `EKT_SLOT_FREE;
      desc[s] = '0;
      done_at[s] = 0;
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    // Resets in mid-traffic, each of one to four cycles
    for (int i = 0; i < resets; i++) begin
      repeat ($urandom_range(3000, 200)) @(posedge clk);
      if (left + lost == frames) break;
      rst_n <= 1'b0;
      repeat ($urandom_range(4, 1)) @(posedge clk);
      rst_n <= 1'b1;
    end
    wait (left + lost == frames);
    repeat (20) @(posedge clk);
    if (busy) begin
      $display("tb error: egress still busy after the last frame");
      errors++;
    end
    if (expected.size() != 0) begin
      $display("tb error: %0d beats never sent", expected.size());
      errors++;
    end
    $display("tb: MPAR %0d, %0d frames (%0d lost at resets), ready %s, drain bound %0d (3D %0d)",
             MPAR, frames, lost, ready_mode, DRAIN_LIMIT, CUBE_LIMIT);
    $display("tb: worst take to TLAST %0d cycles for square frames, %0d for 3D frames",
             worst_square, worst_cube);
    for (int x = 0; x < 2; x++) begin
      $display("tb: unshortened %s take to TLAST: (128,106) %0d, (128,113) %0d, (128,120) %0d",
               x ? "exported" : "hard", unshortened_drain[x][0], unshortened_drain[x][1],
               unshortened_drain[x][2]);
      $display(
          "tb: unshortened %s worst TLAST interval: (128,106) %0d, (128,113) %0d, (128,120) %0d",
          x ? "exported" : "hard", worst_interval[x][0], worst_interval[x][1],
          worst_interval[x][2]);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
