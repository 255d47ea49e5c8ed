// Ingress unit testbench: random frames into ekt_ingress, with a slot model
// behind it. The bound ingress checker compares every tile word with the
// accepted beats.
`include "ekt_defs.vh"

module tb_ingress #(
    parameter integer NENG = 2,
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
);

  `include "ekt_params.vh"

  localparam integer ENG_W = `EKT_ENG_W;
  localparam integer SLOT_W = `EKT_SLOT_W;
  localparam integer SIDX_W = `EKT_SLOT_IDX_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic s_axis_tvalid;
  wire s_axis_tready;
  logic [IN_DATA_W-1:0] s_axis_tdata;
  logic s_axis_tlast;
  logic [`EKT_PROF_W-1:0] s_axis_tuser;
  logic [`EKT_NPROF*PROFILE_W-1:0] profiles;
  logic [NENG-1:0] engine_en;
  logic [NENG*3*SLOT_W-1:0] slot_state;
  wire [NENG-1:0] ing_claim;
  wire [SIDX_W-1:0] ing_claim_slot;
  wire [PROFILE_W-1:0] ing_claim_profile;
  wire [`EKT_PROF_W-1:0] ing_claim_pidx;
  wire [`EKT_SEQ_W-1:0] ing_claim_seq;
  wire [NENG-1:0] ing_wr_en;
  wire [SIDX_W-1:0] ing_wr_slot;
  wire [ADDR_W-1:0] ing_wr_addr;
  wire [WORD_W-1:0] ing_wr_data;
  wire [NENG-1:0] ing_ready;
  wire [SIDX_W-1:0] ing_ready_slot;
  wire ing_ready_lenerr;
  wire [SR_W-1:0] ing_ready_sr;
  wire order_push;
  wire [ENG_W+SIDX_W-1:0] order_data;
  wire busy;

  ekt_ingress #(
      .NENG(NENG),
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .profiles(profiles),
      .engine_en(engine_en),
      .slot_state(slot_state),
      .ing_claim(ing_claim),
      .ing_claim_slot(ing_claim_slot),
      .ing_claim_profile(ing_claim_profile),
      .ing_claim_pidx(ing_claim_pidx),
      .ing_claim_seq(ing_claim_seq),
      .ing_wr_en(ing_wr_en),
      .ing_wr_slot(ing_wr_slot),
      .ing_wr_addr(ing_wr_addr),
      .ing_wr_data(ing_wr_data),
      .ing_ready(ing_ready),
      .ing_ready_slot(ing_ready_slot),
      .ing_ready_lenerr(ing_ready_lenerr),
      .ing_ready_sr(ing_ready_sr),
      .order_push(order_push),
      .order_data(order_data),
      .busy(busy)
  );

  // Knobs
  int frames = 40;
  int cube_pct = 30;
  int lenerr_pct = 15;
  int gap_pct = 20;
  int resets = 0;
  int hold_max = 200;
  int shorten_pct = 100;
  bit expect_full_rate;
  int stalls = 0;
  int paced_left = 0;
  int power_up_last_index = -1;
  int errors = 0;
  bit verbose;

  // Slot model: FREE, LOADING after a claim, READY after ingress hands the
  // slot over, and FREE again some cycles later as an engine and egress would
  // leave it.
  logic [SLOT_W-1:0] state[NENG][3];
  int release_in[NENG][3];
  int words[NENG][3];
  int frames_ready = 0;
  int frames_claimed = 0;
  int lenerr_seen = 0;
  int lenerr_sent = 0;
  longint cycle = 0;

  always_comb begin
    for (int e = 0; e < NENG; e++)
    for (int s = 0; s < 3; s++) slot_state[(e*3+s)*SLOT_W+:SLOT_W] = state[e][s];
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      frames_ready   <= 0;
      frames_claimed <= 0;
      for (int e = 0; e < NENG; e++)
      for (int s = 0; s < 3; s++) begin
        state[e][s] <= `EKT_SLOT_FREE;
        release_in[e][s] <= 0;
        words[e][s] <= 0;
      end
    end else begin
      for (int e = 0; e < NENG; e++) begin
        for (int s = 0; s < 3; s++) begin
          if (state[e][s] == `EKT_SLOT_READY) begin
            if (release_in[e][s] == 0) state[e][s] <= `EKT_SLOT_FREE;
            else release_in[e][s] <= release_in[e][s] - 1;
          end
        end
        if (ing_claim[e]) begin
          if (state[e][ing_claim_slot] != `EKT_SLOT_FREE) begin
            $error("tb: claim of slot %0d of engine %0d, which is not free", ing_claim_slot, e);
            errors++;
          end
          if (!engine_en[e]) begin
            $error("tb: claim in disabled engine %0d", e);
            errors++;
          end
          if (!order_push || order_data != {ENG_W'(e), ing_claim_slot}) begin
            $error("tb: claim of engine %0d slot %0d without its order push", e, ing_claim_slot);
            errors++;
          end
          state[e][ing_claim_slot] <= `EKT_SLOT_LOADING;
          words[e][ing_claim_slot] <= 0;
          frames_claimed++;
          if (verbose) $display("tb: %0t claim engine %0d slot %0d", $time, e, ing_claim_slot);
        end
        if (ing_wr_en[e]) begin
          if (state[e][ing_wr_slot] != `EKT_SLOT_LOADING) begin
            $error("tb: word written to slot %0d of engine %0d, which is not loading", ing_wr_slot,
                   e);
            errors++;
          end
          words[e][ing_wr_slot] <= words[e][ing_wr_slot] + 1;
        end
        if (ing_ready[e]) begin
          if (state[e][ing_ready_slot] != `EKT_SLOT_LOADING || words[e][ing_ready_slot] != NWORDS) begin
            $error("tb: slot %0d of engine %0d made ready in state %0d after %0d words",
                   ing_ready_slot, e, state[e][ing_ready_slot], words[e][ing_ready_slot]);
            errors++;
          end
          state[e][ing_ready_slot] <= `EKT_SLOT_READY;
          release_in[e][ing_ready_slot] <= $urandom_range(hold_max, 0);
          frames_ready++;
          if (verbose)
            $display(
                "tb: %0t ready engine %0d slot %0d lenerr %0d",
                $time,
                e,
                ing_ready_slot,
                ing_ready_lenerr
            );
          if (ing_ready_lenerr) lenerr_seen++;
        end
      end
      if (order_push && ing_claim == '0) begin
        $error("tb: order push without a claim");
        errors++;
      end
    end
  end

  // Profiles: each frame rewrites the profile it names before its first beat
  function automatic logic [PROFILE_W-1:0] make_profile(input logic [1:0] code, input int srow,
                                                        input int scol);
    logic [PROFILE_W-1:0] value;
    for (int b = 0; b < PROFILE_W; b += 32) value[b+:32] = $urandom;
    value[PF_CODE_LSB+:`EKT_CODE_W]  = code;
    value[PF_SROW_LSB+:`EKT_SHORT_W] = 6'(srow);
    value[PF_SCOL_LSB+:`EKT_SHORT_W] = 6'(scol);
    return value;
  endfunction

  // Stream driver
  int beats_in;
  longint first_cycle;
  longint busy_cycles;

  task automatic idle_stream();
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
  endtask

  task automatic random_data();
    for (int b = 0; b < IN_DATA_W; b += 32) s_axis_tdata[b+:32] = $urandom;
  endtask

  // Sends one beat and holds it until it is taken. The stream is driven at
  // the falling edge and TREADY is sampled at the rising edge.
  clocking cb @(posedge clk);
    input s_axis_tready;
    input s_axis_tvalid;
    input rst_n;
  endclocking

  task automatic send_beat(input logic last, input int prof, input int gap);
    bit taken;
    for (int g = 0; g < gap; g++) begin
      s_axis_tvalid = 1'b0;
      @(negedge clk);
    end
    random_data();
    s_axis_tvalid = 1'b1;
    s_axis_tlast  = last;
    s_axis_tuser  = 3'(prof);
    do begin
      @(cb);
      taken = cb.s_axis_tready;
    end while (!taken);
    @(negedge clk);
    beats_in++;
    s_axis_tvalid = 1'b0;
  endtask

  // Sends one frame. A reset in the middle ends it early.
  int reset_at_beat;
  bit reset_done;

  task automatic send_frame(input int index);
    int prof;
    bit cube;
    logic [1:0] code;
    int srow;
    int scol;
    int samples;
    int expected;
    int sent;
    int mode;
    bit shorten;
    cube = ($urandom_range(99, 0) < cube_pct);
    shorten = ($urandom_range(99, 0) < shorten_pct);
    code = cube ? 2'd3 : 2'($urandom_range(2, 0));
    if (cube) begin
      srow = !shorten ? 0 : ($urandom_range(3, 0) == 0) ? 12 : $urandom_range(12, 0);
      scol = !shorten ? 0 : ($urandom_range(3, 0) == 0) ? 12 : $urandom_range(12, 0);
      samples = (32 - srow) * (32 - scol) * 16;
    end else begin
      srow = !shorten ? 0 : ($urandom_range(3, 0) == 0) ? 48 : $urandom_range(48, 0);
      scol = !shorten ? 0 : ($urandom_range(3, 0) == 0) ? 48 : $urandom_range(48, 0);
      samples = (128 - srow) * (128 - scol);
    end
    expected = (samples + IN_SAMPLES - 1) / IN_SAMPLES;
    mode = ($urandom_range(99, 0) < lenerr_pct) ? $urandom_range(2, 1) : 0;
    if (mode != 0) lenerr_sent++;
    sent = (mode == 1) ?
        $urandom_range(expected - 1, 1) : (mode == 2) ? expected + $urandom_range(4, 1) : expected;
    prof = $urandom_range(7, 0);
    if (verbose)
      $display(
          "tb: %0t frame %0d %s srow %0d scol %0d, %0d of %0d beats",
          $time,
          index,
          cube ? "3D" : "square",
          srow,
          scol,
          sent,
          expected
      );
    profiles[prof*PROFILE_W+:PROFILE_W] = make_profile(code, srow, scol);
    for (int b = 0; b < sent; b++) begin
      if (resets > 0 && !reset_done && index == frames / 2 && b == reset_at_beat) begin
        do_reset();
        return;
      end
      send_beat(b == sent - 1, prof, ($urandom_range(99, 0) < gap_pct) ? $urandom_range(3, 1) : 0);
      // At m = 16 a 3D beat before beat E is followed by three cycles with
      // TREADY low, and beat E by one for each further quarter of it that
      // holds samples of the frame. Beats dropped after beat E are not paced.
      if (MPAR == 16 && cube && b < expected - 1) paced_left = 3;
      if (MPAR == 16 && cube && b == expected - 1 && sent == expected)
        paced_left = (samples - b * IN_SAMPLES + 31) / 32 - 1;
    end
  endtask

  // Reset in mid-frame, with a first beat offered in the first cycle after it.
  // The interface asks for at least four reset cycles, and a reset ends the
  // pause owed after a 3D beat.
  task automatic do_reset();
    int length;
    length = $urandom_range(8, 4);
    s_axis_tvalid = 1'b0;
    paced_left = 0;
    rst_n = 1'b0;
    for (int c = 0; c < length; c++) @(negedge clk);
    reset_done = 1'b1;
    leave_reset_with_frame();
  endtask

  // Releases reset with the first beat of an unshortened frame on TUSER 0
  // already offered, and sends the rest of that frame back to back
  task automatic leave_reset_with_frame();
    random_data();
    s_axis_tvalid = 1'b1;
    s_axis_tlast = 1'b0;
    s_axis_tuser = 3'd0;
    profiles[0+:PROFILE_W] = make_profile(2'd0, 0, 0);
    rst_n = 1'b1;
    @(cb);
    if (!cb.s_axis_tready) begin
      $error("tb: first beat not taken in the first cycle after reset");
      errors++;
    end
    @(negedge clk);
    beats_in = 1;
    // The rest of that frame, unshortened
    for (int b = 1; b < 16384 / IN_SAMPLES; b++) send_beat(b == 16384 / IN_SAMPLES - 1, 0, 0);
  endtask

  // Input stalls, and the pause after each 3D beat at m = 16
  initial begin
    forever begin
      @(cb);
      if (cb.rst_n && cb.s_axis_tvalid && !cb.s_axis_tready) stalls++;
      if (paced_left > 0) begin
        if (cb.s_axis_tready) begin
          $error("tb: TREADY high %0d cycles after a 3D beat", 4 - paced_left);
          errors++;
        end
        paced_left--;
      end
    end
  end

  // Power-up value of the frame length register at m = 16, which has no
  // reset. It is written again on every falling edge in reset, and must
  // still be there in the cycle when the first frame's second beat arrives.
  if (MPAR == 16) begin : g_power_up
    initial begin
      int value;
      if ($value$plusargs("power_up_last_index=%d", value)) begin
        dut.g_length_wide.last_index_reg = 14'(value);
        forever begin
          @(negedge clk);
          if (!rst_n) begin
            dut.g_length_wide.last_index_reg = 14'(value);
          end else if (dut.g_length_wide.length_load_reg) begin
            if (dut.g_length_wide.last_index_reg != 14'(value)) begin
              $error("tb: power-up length value lost before the first frame's second beat");
              errors++;
            end
            break;
          end
        end
      end
    end
  end

  initial begin
    int wait_cycles;
    int first_frame;
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("cube_pct=%d", cube_pct));
    void'($value$plusargs("lenerr_pct=%d", lenerr_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("hold_max=%d", hold_max));
    void'($value$plusargs("shorten_pct=%d", shorten_pct));
    void'($value$plusargs("power_up_last_index=%d", power_up_last_index));
    expect_full_rate = $test$plusargs("expect_full_rate");
    reset_done = 1'b0;
    verbose = $test$plusargs("verbose");
    reset_at_beat = $urandom_range(40, 2);
    beats_in = 0;
    engine_en = '1;
    for (int p = 0; p < `EKT_NPROF; p++)
    profiles[p*PROFILE_W+:PROFILE_W] = make_profile(2'd0, 0, 0);
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    idle_stream();
    repeat (4) @(negedge clk);
    first_cycle = cycle;
    first_frame = 0;
    if (power_up_last_index >= 0) begin
      leave_reset_with_frame();
      first_frame = 1;
    end else begin
      rst_n = 1'b1;
    end
    for (int f = first_frame; f < frames; f++) send_frame(f);
    busy_cycles = cycle - first_cycle;
    idle_stream();
    wait_cycles = 0;
    while (frames_ready != frames_claimed && wait_cycles < 20000) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (frames_ready != frames_claimed) begin
      $error("tb: %0d frames claimed, %0d made ready", frames_claimed, frames_ready);
      errors++;
    end
    repeat (10) @(posedge clk);
    $display(
        "tb: %0d frames made ready (%0d with a length error), %0d beats in %0d cycles, %0d cycles with TVALID and no TREADY",
        frames_ready, lenerr_seen, beats_in, busy_cycles, stalls);
    if (power_up_last_index >= 0 && lenerr_seen != lenerr_sent) begin
      $error("tb: %0d frames sent with a length error, %0d reported", lenerr_sent, lenerr_seen);
      errors++;
    end
    if (expect_full_rate && stalls != 0) begin
      $error("tb: input stalled for %0d cycles, one beat a cycle expected", stalls);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
