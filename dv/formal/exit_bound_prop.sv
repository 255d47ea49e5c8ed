// Exit bound of one engine: sequencer and iteration control over an
// abstract lane pipeline whose write-back and decision times are fixed, with
// square and 3D frames in either context
`include "ekt_defs.vh"

module exit_bound_prop #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire claim,
    input wire [1:0] claim_slot,
    input wire [255:0] claim_profile_free,
    input wire [`EKT_SEQ_W-1:0] claim_seq,
    input wire ready,
    input wire [1:0] ready_slot,
    input wire egr_take,
    input wire [1:0] egr_take_slot,
    input wire egr_free,
    input wire [1:0] egr_free_slot,
    input wire [MPAR-1:0] flag_skip,
    input wire [MPAR-1:0] flag_codeword,
    input wire [MPAR-1:0] flag_changed
);

  `include "ekt_params.vh"

  localparam integer NSLOT = `EKT_NSLOT;
  localparam integer STATE_W = `EKT_SLOT_W;
  localparam integer HALF_W = `EKT_HALF_W;
  localparam integer LIMIT_W = `EKT_LIMIT_W;

  // A pass issues its bands one every BAND_CYCLES, or Z_CYCLES in a Z pass,
  // and a band's last word is written back MERGE_OFS + span + 1 cycles after
  // the band starts, where span is its last read count. Iteration control
  // decides one cycle later. A Z pass reads tile (I, J) again TILES3^2 bands
  // later, after the band before has written it.
  localparam integer MERGE_OFS = (`EKT_RAM_RD_LAT + 2) + BAND_READS + WCHK_LAT + 6 + LANE_EMIT_OFS
      + LANE_EMIT_LAT;
  localparam integer Z_REVISIT = TILES3 * TILES3;
  localparam integer Z_GAP = (MERGE_OFS + 1 + Z_REVISIT) / Z_REVISIT;
  localparam integer Z_CYCLES = (Z_GAP > BAND_CYCLES && Z_GAP > `EKT_NZ) ? Z_GAP
      : (BAND_CYCLES > `EKT_NZ) ? BAND_CYCLES : `EKT_NZ;
  localparam integer BAND_WAIT_W = $clog2(Z_CYCLES);
  localparam integer TIMER_W = 8;
  localparam integer PASS_W = `EKT_PASS_W;
  localparam [PASS_W-1:0] ROW = `EKT_PASS_ROW;
  localparam [PASS_W-1:0] COL = `EKT_PASS_COL;
  localparam [PASS_W-1:0] ZPASS = `EKT_PASS_Z;

  // Bands, last band index and span of a pass, and the longest pass of a frame
  function automatic integer bands_of;
    input cube;
    input [PASS_W-1:0] pass;
    begin
      bands_of = !cube ? TILES : (pass == ZPASS) ? BANDS_Z : BANDS_XY;
    end
  endfunction

  function automatic integer span_of;
    input cube;
    input [PASS_W-1:0] pass;
    begin
      span_of = !cube ? TILES - 1 : (pass == ZPASS) ? `EKT_NZ - 1 : TILES3 - 1;
    end
  endfunction

  function automatic integer longest_of;
    input cube;
    begin
      longest_of = cube ? BANDS_Z : TILES;
    end
  endfunction

  function automatic integer cycles_of;
    input cube;
    input [PASS_W-1:0] pass;
    begin
      cycles_of = (cube && pass == ZPASS) ? Z_CYCLES : BAND_CYCLES;
    end
  endfunction

  // A ready context waits at most through the other context's pass and one
  // band more. A pass then lasts its own bands and the write-back.
  function automatic integer wait_limit_of;
    input other_cube;
    begin
      wait_limit_of = (longest_of(other_cube) + 1) * cycles_of(other_cube, ZPASS) - 1;
    end
  endfunction

  function automatic integer period_of;
    input other_cube;
    input cube;
    input [PASS_W-1:0] pass;
    begin
      period_of = wait_limit_of(other_cube) + (bands_of(cube, pass) - 1) * cycles_of(cube, pass)
          + MERGE_OFS
          + span_of(cube, pass) + 1 + 3;
    end
  endfunction

  // Pass kind of pass h
  function automatic [PASS_W-1:0] pass_of;
    input cube;
    input [`EKT_HALF_W-1:0] half;
    begin
      if (!cube) pass_of = half[0] ? ROW : COL;
      else pass_of = (half % 3 == 1) ? ROW : (half % 3 == 2) ? COL : ZPASS;
    end
  endfunction

  localparam [STATE_W-1:0] READY = `EKT_SLOT_READY;
  localparam [STATE_W-1:0] DECODING = `EKT_SLOT_DECODING;

  // Reset in the first cycle, free afterwards
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  wire [NSLOT*STATE_W-1:0] slot_state;
  wire [NSLOT*DESC_W-1:0] slot_desc;
  wire [PROFILE_W-1:0] claim_profile = claim_profile_free[PROFILE_W-1:0];

  // A 3D profile has at most five iterations, as the registers enforce
  always @(*) begin
    if (claim_profile[PF_CODE_LSB+:`EKT_CODE_W] == `EKT_CODE_3D)
      assume (claim_profile[PF_LIMIT_LSB+:`EKT_LIMIT_W] < `EKT_LIMIT3_MAX);
  end

  // Engine side of the frame store, driven by the sequencer
  wire eng_take;
  wire [1:0] eng_take_slot;
  wire eng_rd_en;
  wire [1:0] eng_rd_slot;
  wire [ADDR_W-1:0] eng_rd_addr;
  wire eng_done;
  wire [1:0] eng_done_slot;
  wire [HALF_W-1:0] eng_done_half;
  wire eng_done_fail;

  ekt_frame_store #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_frame_store (
      .clk(clk),
      .rst_n(rst_n),
      .ing_claim(claim),
      .ing_claim_slot(claim_slot),
      .ing_claim_profile(claim_profile),
      .ing_claim_pidx(3'd0),
      .ing_claim_seq(claim_seq),
      .ing_wr_en(1'b0),
      .ing_wr_slot(2'd0),
      .ing_wr_addr({ADDR_W{1'b0}}),
      .ing_wr_data({WORD_W{1'b0}}),
      .ing_ready(ready),
      .ing_ready_slot(ready_slot),
      .ing_ready_lenerr(1'b0),
      .ing_ready_sr({SR_W{1'b0}}),
      .eng_take(eng_take),
      .eng_take_slot(eng_take_slot),
      .eng_rd_en(1'b0),
      .eng_rd_slot(eng_rd_slot),
      .eng_rd_addr(eng_rd_addr),
      .eng_rd_data(),
      .eng_wr_en(1'b0),
      .eng_wr_slot(2'd0),
      .eng_wr_addr({ADDR_W{1'b0}}),
      .eng_wr_data({WORD_W{1'b0}}),
      .eng_done(eng_done),
      .eng_done_slot(eng_done_slot),
      .eng_done_half(eng_done_half),
      .eng_done_fail(eng_done_fail),
      .egr_take(egr_take),
      .egr_take_slot(egr_take_slot),
      .egr_rd_en(1'b0),
      .egr_rd_slot(2'd0),
      .egr_rd_addr({ADDR_W{1'b0}}),
      .egr_rd_data(),
      .egr_free(egr_free),
      .egr_free_slot(egr_free_slot),
      .slot_state(slot_state),
      .slot_desc(slot_desc)
  );

  // Sequencer
  wire band_start;
  wire band_ctx;
  wire [1:0] band_slot;
  wire [HALF_W-1:0] band_half;
  wire [PASS_W-1:0] band_pass;
  wire band_cube;
  wire [READ_W-1:0] band_span;
  wire [1:0] ctx_cube;
  wire band_last;
  wire [LIMIT_W-1:0] band_limit;
  wire band_et;
  wire dec_valid;
  wire dec_ctx;
  wire dec_stop;
  wire [HALF_W-1:0] dec_half;
  wire dec_fail;
  wire sequencer_busy;

  ekt_sequencer #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH),
      .WRITE_LAT(MERGE_OFS + 1)
  ) u_sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .slot_state(slot_state),
      .slot_desc(slot_desc),
      .eng_take(eng_take),
      .eng_take_ctx(),
      .eng_take_slot(eng_take_slot),
      .eng_rd_en(eng_rd_en),
      .eng_rd_slot(eng_rd_slot),
      .eng_rd_addr(eng_rd_addr),
      .eng_done(eng_done),
      .eng_done_slot(eng_done_slot),
      .eng_done_half(eng_done_half),
      .eng_done_fail(eng_done_fail),
      .busy(sequencer_busy),
      .ctx_cube(ctx_cube),
      .band_start(band_start),
      .band_ctx(band_ctx),
      .band_slot(band_slot),
      .band_half(band_half),
      .band_pass(band_pass),
      .band_cube(band_cube),
      .band_index(),
      .band_last(band_last),
      .band_span(band_span),
      .band_comp(),
      .band_short(),
      .band_whole(),
      .band_thr(),
      .band_beta(),
      .band_seq(),
      .band_adapt(),
      .band_limit(band_limit),
      .band_et(band_et),
      .read_first(),
      .read_last(),
      .read_word(),
      .dec_valid(dec_valid),
      .dec_ctx(dec_ctx),
      .dec_stop(dec_stop),
      .dec_half(dec_half),
      .dec_fail(dec_fail)
  );

  // Abstract lanes: the last band of a pass reports its flags exactly
  // MERGE_OFS + span + 1 cycles after it starts, with its codeword and
  // changed flags free. Earlier bands are left out, so every flag value of
  // a pass can still occur.
  reg pending_reg;
  reg [TIMER_W-1:0] timer_reg;
  reg flag_ctx_reg;
  reg [HALF_W-1:0] flag_half_reg;
  reg [LIMIT_W-1:0] flag_limit_reg;
  reg flag_et_reg;
  reg [READ_W-1:0] flag_span_reg;
  wire flag_valid = pending_reg && (timer_reg == {TIMER_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      timer_reg   <= {TIMER_W{1'b0}};
    end else if (band_start && band_last) begin
      pending_reg <= 1'b1;
      timer_reg   <= MERGE_OFS + band_span;
    end else if (pending_reg) begin
      pending_reg <= !flag_valid;
      timer_reg   <= timer_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (band_start && band_last) begin
      flag_ctx_reg <= band_ctx;
      flag_half_reg <= band_half;
      flag_limit_reg <= band_limit;
      flag_et_reg <= band_et;
      flag_span_reg <= band_span;
    end
  end

  ekt_iteration_control #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_iteration_control (
      .clk(clk),
      .rst_n(rst_n),
      .check_valid(1'b0),
      .check_first(1'b0),
      .check_last(1'b0),
      .check_rp({MPAR * MPAR * RP_W{1'b0}}),
      .check_mask({MPAR{1'b1}}),
      .check_band_comp(3'd0),
      .check_comp(3'd0),
      .check_thr({THR_W{1'b0}}),
      .check_pass(ROW),
      .check_whole({MPAR{1'b0}}),
      .check_coef(8'd0),
      .check_adapt(1'b0),
      .check_beta({BETA_W{1'b0}}),
      .check_short(6'd0),
      .check_ctx(1'b0),
      .check_seq(8'd0),
      .skip_valid(),
      .skip_mask(),
      .skip_mag(),
      .skip_stat_valid(),
      .skip_stat_ctx(),
      .skip_stat_seq(),
      .skip_stat_count(),
      .word_s1(),
      .word_s3(),
      .word_s5(),
      .word_parity(),
      .skip_row_inc(),
      .skip_col_inc(),
      .skip_z_inc(),
      .ctx_cube(ctx_cube),
      .flag_valid(flag_valid),
      .flag_ctx(flag_ctx_reg),
      .flag_half(flag_half_reg),
      .flag_last(1'b1),
      .flag_limit(flag_limit_reg),
      .flag_et(flag_et_reg),
      .flag_skip(flag_skip),
      .flag_codeword(flag_codeword),
      .flag_changed(flag_changed),
      .dec_valid(dec_valid),
      .dec_ctx(dec_ctx),
      .dec_stop(dec_stop),
      .dec_half(dec_half),
      .dec_fail(dec_fail)
  );

  // Context view
  wire [1:0] ctx_active = u_sequencer.ctx_active_reg;
  wire [1:0] ctx_ready = u_sequencer.ctx_ready_reg;
  wire start_now = u_sequencer.start_now;
  wire start_ctx = u_sequencer.start_ctx;
  wire [BAND_W-1:0] band_index = u_sequencer.band_index_reg;
  wire [PASS_W-1:0] ctx_pass_0 = u_sequencer.ctx_pass_reg[0];
  wire [PASS_W-1:0] ctx_pass_1 = u_sequencer.ctx_pass_reg[1];
  wire [HALF_W-1:0] ctx_half_0 = u_sequencer.ctx_half_reg[0];
  wire [HALF_W-1:0] ctx_half_1 = u_sequencer.ctx_half_reg[1];
  wire [1:0] ctx_slot_0 = u_sequencer.ctx_slot_reg[0];
  wire [1:0] ctx_slot_1 = u_sequencer.ctx_slot_reg[1];

  function automatic [LIMIT_W-1:0] limit_of;
    input [1:0] slot;
    begin
      limit_of = (slot == 2'd1) ? slot_desc[DESC_W+DS_PROFILE_LSB+PF_LIMIT_LSB+:LIMIT_W]
          : (slot == 2'd2) ? slot_desc[2*DESC_W+DS_PROFILE_LSB+PF_LIMIT_LSB+:LIMIT_W]
          : slot_desc[DS_PROFILE_LSB+PF_LIMIT_LSB+:LIMIT_W];
    end
  endfunction

  function automatic cube_of;
    input [1:0] slot;
    begin
      cube_of = ((slot == 2'd1) ? slot_desc[DESC_W+DS_PROFILE_LSB+PF_CODE_LSB+:`EKT_CODE_W]
          : (slot == 2'd2) ? slot_desc[2*DESC_W+DS_PROFILE_LSB+PF_CODE_LSB+:`EKT_CODE_W]
          : slot_desc[DS_PROFILE_LSB+PF_CODE_LSB+:`EKT_CODE_W]) == `EKT_CODE_3D;
    end
  endfunction

  // Last pass of a frame, 2L or 3L
  function automatic [HALF_W-1:0] half_limit_of;
    input [LIMIT_W-1:0] limit;
    input cube;
    begin
      half_limit_of = ({2'b00, limit} + 5'd1) * (cube ? 5'd3 : 5'd2);
    end
  endfunction

  function automatic [STATE_W-1:0] state_of;
    input [1:0] slot;
    begin
      state_of = (slot == 2'd1) ? slot_state[STATE_W+:STATE_W]
          : (slot == 2'd2) ? slot_state[2*STATE_W+:STATE_W]
          : (slot == 2'd0) ? slot_state[0+:STATE_W] : 3'd7;
    end
  endfunction

  // Band cadence: cycles since the last band start
  localparam integer GAP_W = 6;
  reg [GAP_W-1:0] gap_reg;
  reg band_seen_reg;
  reg last_was_final_reg;
  reg last_ctx_reg;
  reg [HALF_W-1:0] last_half_reg;
  reg [BAND_W-1:0] last_index_reg;
  reg [PASS_W-1:0] last_pass_reg;
  reg last_cube_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_reg <= {GAP_W{1'b0}};
      band_seen_reg <= 1'b0;
      last_was_final_reg <= 1'b1;
    end else if (band_start) begin
      gap_reg <= 1;
      band_seen_reg <= 1'b1;
      last_was_final_reg <= band_last;
    end else if (gap_reg != {GAP_W{1'b1}}) begin
      gap_reg <= gap_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (band_start) begin
      last_ctx_reg   <= band_ctx;
      last_half_reg  <= band_half;
      last_index_reg <= band_index;
      last_pass_reg  <= band_pass;
      last_cube_reg  <= band_cube;
    end
  end

  // Period of the band in its slot, and of the band before it
  wire [GAP_W-1:0] band_cycles = cycles_of(band_cube, band_pass);
  wire [GAP_W-1:0] last_cycles = cycles_of(last_cube_reg, last_pass_reg);

  // Cycles since the last band of a pass started
  localparam integer SINCE_W = 13;
  reg [SINCE_W-1:0] since_final_reg;

  always @(posedge clk) begin
    if (!rst_n) since_final_reg <= {SINCE_W{1'b1}};
    else if (band_start && band_last) since_final_reg <= 1;
    else if (since_final_reg != {SINCE_W{1'b1}}) since_final_reg <= since_final_reg + 1'b1;
  end

  // Bands of the other context started while a context waits to issue
  localparam integer WAITED_W = BAND_W + 1;
  reg [WAITED_W-1:0] waited_reg[0:1];
  integer c;

  always @(posedge clk) begin
    for (c = 0; c < 2; c = c + 1) begin
      if (!rst_n || !ctx_ready[c] || (start_now && start_ctx == c)) waited_reg[c] <= {WAITED_W{1'b0}};
      else if (start_now) waited_reg[c] <= waited_reg[c] + 1'b1;
    end
  end

  // A 3D frame in the other context since this context's take or last
  // decision, including the present cycle
  reg [1:0] other_cube_reg;
  wire [1:0] other_cube_now = {ctx_active[0] && ctx_cube[0], ctx_active[1] && ctx_cube[1]};
  wire [1:0] other_cube = other_cube_reg | other_cube_now;
  wire take_now = u_sequencer.take_now;
  wire take_ctx = u_sequencer.take_ctx;

  always @(posedge clk) begin
    for (c = 0; c < 2; c = c + 1) begin
      if (!rst_n) other_cube_reg[c] <= 1'b0;
      else if ((take_now && take_ctx == c) || (dec_valid && dec_ctx == c))
        other_cube_reg[c] <= other_cube_now[c];
      else other_cube_reg[c] <= other_cube[c];
    end
  end

  // Cycles a ready context waits for its next pass
  localparam integer WAIT_W = 13;
  reg [WAIT_W-1:0] wait_reg[0:1];

  always @(posedge clk) begin
    for (c = 0; c < 2; c = c + 1) begin
      if (!rst_n || !ctx_ready[c] || (start_now && start_ctx == c)) wait_reg[c] <= {WAIT_W{1'b0}};
      else wait_reg[c] <= wait_reg[c] + 1'b1;
    end
  end

  // Cycles since each context took its frame, and the sum of the periods of
  // its passes decided so far. A pass lasts at most period_of cycles from
  // the context being ready to its next readiness.
  localparam integer ELAPSED_W = 17;
  localparam integer PERIOD_MAX = (BANDS_Z + 1) * Z_CYCLES - 1 + (BANDS_Z - 1) * Z_CYCLES
      + MERGE_OFS + BAND_READS + 3;
  reg [ELAPSED_W-1:0] elapsed_reg[0:1];
  reg [ELAPSED_W-1:0] budget_reg[0:1];
  wire [PASS_W-1:0] dec_pass = dec_ctx ? ctx_pass_1 : ctx_pass_0;
  wire dec_cube = ctx_cube[dec_ctx];
  wire [ELAPSED_W-1:0] dec_period = period_of(other_cube[dec_ctx], dec_cube, dec_pass);

  always @(posedge clk) begin
    for (c = 0; c < 2; c = c + 1) begin
      if (!rst_n) elapsed_reg[c] <= {ELAPSED_W{1'b0}};
      else if (take_now && take_ctx == c) elapsed_reg[c] <= 1;
      else if (ctx_active[c]) elapsed_reg[c] <= elapsed_reg[c] + 1'b1;
      if (!rst_n || (take_now && take_ctx == c)) budget_reg[c] <= {ELAPSED_W{1'b0}};
      else if (dec_valid && dec_ctx == c) budget_reg[c] <= budget_reg[c] + dec_period;
    end
  end

  // Previous decision
  reg stop_last_reg;
  reg [1:0] stop_slot_last_reg;
  reg [HALF_W-1:0] stop_half_last_reg;

  always @(posedge clk) begin
    stop_last_reg <= rst_n && dec_valid && dec_stop;
    stop_slot_last_reg <= dec_ctx ? ctx_slot_1 : ctx_slot_0;
    stop_half_last_reg <= dec_half;
  end

  wire [LIMIT_W-1:0] dec_limit = limit_of(dec_ctx ? ctx_slot_1 : ctx_slot_0);
  wire [HALF_W-1:0] dec_half_limit = half_limit_of(dec_limit, dec_cube);
  wire any_ready_slot = (state_of(
      2'd0
  ) == READY) || (state_of(
      2'd1
  ) == READY) || (state_of(
      2'd2
  ) == READY);

  always @(posedge clk) begin
    if (rst_n) begin
      // Bands start exactly their period apart within a pass, and never closer
      if (band_start && band_seen_reg) assert (gap_reg >= last_cycles);
      if (band_seen_reg && !last_was_final_reg) assert (band_start == (gap_reg == last_cycles));

      // A pass is the bands of one context and pass kind, in order
      if (band_start && band_seen_reg && !last_was_final_reg) begin
        assert (band_ctx == last_ctx_reg && band_half == last_half_reg);
        assert (band_pass == last_pass_reg && band_cube == last_cube_reg);
        assert (band_index == last_index_reg + 1'b1);
      end
      if (band_start && last_was_final_reg) assert (band_index == {BAND_W{1'b0}});
      if (band_start) begin
        assert (band_last == (band_index == bands_of(band_cube, band_pass) - 1));
        assert (band_span == span_of(band_cube, band_pass));
        assert (band_pass == pass_of(band_cube, band_half));
      end

      // A ready context waits through at most the other context's longest
      // pass and one band more
      assert (waited_reg[0] <= longest_of(other_cube[0]));
      assert (waited_reg[1] <= longest_of(other_cube[1]));

      assert (wait_reg[0] <= wait_limit_of(other_cube[0]));
      assert (wait_reg[1] <= wait_limit_of(other_cube[1]));

      // A frame decides to stop within the periods of its passes
      if (dec_valid && dec_stop) assert (elapsed_reg[dec_ctx] <= budget_reg[dec_ctx] + dec_period);

      // A READY slot is taken in the cycle a context is free
      if (any_ready_slot && ctx_active != 2'b11) assert (eng_take);

      // No frame runs past its limit, and the limit stops it
      if (dec_valid) begin
        assert (dec_half != {HALF_W{1'b0}} && dec_half <= dec_half_limit);
        if (dec_half == dec_half_limit) assert (dec_stop);
      end

      // A stop marks the slot DONE through eng_done in the next cycle
      assert (eng_done == stop_last_reg);
      if (stop_last_reg)
        assert (eng_done_slot == stop_slot_last_reg && eng_done_half == stop_half_last_reg);

      // One decision in flight at a time, as the abstract lanes assume
      assert (!(band_start && band_last && pending_reg));
    end
  end

  // Helper invariants for the induction
  function automatic [HALF_W-1:0] ctx_half_of;
    input integer index;
    begin
      ctx_half_of = (index == 1) ? u_sequencer.ctx_half_reg[1] : u_sequencer.ctx_half_reg[0];
    end
  endfunction

  wire issuing = u_sequencer.issuing_reg;
  wire [BAND_W-1:0] next_band = u_sequencer.next_band_reg;
  wire [BAND_WAIT_W-1:0] band_wait = u_sequencer.band_wait_reg;
  wire seq_last_ctx = u_sequencer.last_ctx_reg;
  wire done_pending = u_sequencer.done_reg;
  wire [1:0] done_slot = u_sequencer.done_slot_reg;
  wire [HALF_W-1:0] band_ctx_half = band_ctx ? ctx_half_1 : ctx_half_0;
  wire [HALF_W-1:0] flag_ctx_half = flag_ctx_reg ? ctx_half_1 : ctx_half_0;
  wire [HALF_W-1:0] dec_ctx_half = dec_ctx ? ctx_half_1 : ctx_half_0;
  wire [1:0] flag_slot = flag_ctx_reg ? ctx_slot_1 : ctx_slot_0;
  wire [LIMIT_W-1:0] limit_0 = limit_of(ctx_slot_0);
  wire [LIMIT_W-1:0] limit_1 = limit_of(ctx_slot_1);
  wire [HALF_W-1:0] half_limit_0 = half_limit_of(limit_0, ctx_cube[0]);
  wire [HALF_W-1:0] half_limit_1 = half_limit_of(limit_1, ctx_cube[1]);
  wire [SINCE_W-1:0] band_floor = ({{(SINCE_W - BAND_W) {1'b0}}, band_index} + 1'b1) * band_cycles
      + {{(SINCE_W - GAP_W) {1'b0}}, gap_reg};
  wire [PASS_W-1:0] band_ctx_pass = band_ctx ? ctx_pass_1 : ctx_pass_0;
  wire [PASS_W-1:0] flag_ctx_pass = flag_ctx_reg ? ctx_pass_1 : ctx_pass_0;

  function automatic [PASS_W-1:0] ctx_pass_of;
    input integer index;
    begin
      ctx_pass_of = (index == 1) ? u_sequencer.ctx_pass_reg[1] : u_sequencer.ctx_pass_reg[0];
    end
  endfunction

  function automatic [ELAPSED_W-1:0] own_issue_of;
    input integer index;
    begin
      own_issue_of = (bands_of(ctx_cube[index], ctx_pass_of(index)) - 1)
          * cycles_of(ctx_cube[index], ctx_pass_of(index));
    end
  endfunction
  wire dec_valid_reg = u_iteration_control.dec_valid_reg;
  wire dec_ctx_reg = u_iteration_control.dec_ctx_reg;
  wire [HALF_W-1:0] dec_half_reg = u_iteration_control.dec_half_reg;

  always @(posedge clk) begin
    if (rst_n) begin
      // Sequencer against the band record
      if (!band_seen_reg && !band_start) begin
        assert (!issuing && band_wait == {BAND_WAIT_W{1'b0}});
        assert (!pending_reg && !dec_valid_reg && since_final_reg == {SINCE_W{1'b1}});
      end
      if (band_seen_reg) begin
        assert (issuing == !band_last);
        assert (band_last == (band_index == bands_of(band_cube, band_pass) - 1));
        assert (band_index <= bands_of(band_cube, band_pass) - 1);
        assert (band_span == span_of(band_cube, band_pass));
        assert (seq_last_ctx == band_ctx);
        if (band_start)
          assert (band_wait == band_cycles - 1);
          else begin
            assert (band_wait == ((gap_reg < band_cycles) ? band_cycles - 1 - gap_reg : 0));
            assert (last_was_final_reg == band_last && last_index_reg == band_index);
            assert (last_ctx_reg == band_ctx && last_half_reg == band_half);
            assert (last_pass_reg == band_pass && last_cube_reg == band_cube);
            assert (gap_reg <= band_cycles || !issuing);
          end
      end
      if (issuing) begin
        assert (next_band == band_index + 1'b1);
        assert (u_sequencer.issue_ctx_reg == band_ctx);
        assert (!ctx_ready[band_ctx] && ctx_active[band_ctx]);
        assert (band_half == band_ctx_half);
        assert (band_pass == band_ctx_pass && band_cube == ctx_cube[band_ctx]);
      end

      // Time since the last final band
      if (band_seen_reg && !band_start && !band_last) assert (since_final_reg >= band_floor);
      if (band_seen_reg && !band_start && band_last) begin
        if (gap_reg == {GAP_W{1'b1}})
          assert (since_final_reg >= gap_reg);
          else assert (since_final_reg == gap_reg);
      end
      if (pending_reg) assert (timer_reg + since_final_reg == MERGE_OFS + flag_span_reg + 1);
      if (band_seen_reg) begin
        assert (pending_reg == (since_final_reg <= MERGE_OFS + flag_span_reg + 1));
        assert (dec_valid_reg == (since_final_reg == MERGE_OFS + flag_span_reg + 2));
      end
      assert (since_final_reg != {SINCE_W{1'b0}});

      // Contexts and their slots
      if (ctx_ready[0]) assert (ctx_active[0]);
      if (ctx_ready[1]) assert (ctx_active[1]);
      if (ctx_active[0]) begin
        assert (state_of(ctx_slot_0) == DECODING && ctx_half_0 != 0 && ctx_half_0 <= half_limit_0);
        assert (ctx_cube[0] == cube_of(ctx_slot_0) && ctx_pass_0 == pass_of(ctx_cube[0], ctx_half_0));
        assert (!ctx_cube[0] || limit_0 < `EKT_LIMIT3_MAX);
        assert (budget_reg[0] <= (ctx_half_0 - 1) * PERIOD_MAX);
      end
      if (ctx_active[1]) begin
        assert (state_of(ctx_slot_1) == DECODING && ctx_half_1 != 0 && ctx_half_1 <= half_limit_1);
        assert (ctx_cube[1] == cube_of(ctx_slot_1) && ctx_pass_1 == pass_of(ctx_cube[1], ctx_half_1));
        assert (!ctx_cube[1] || limit_1 < `EKT_LIMIT3_MAX);
        assert (budget_reg[1] <= (ctx_half_1 - 1) * PERIOD_MAX);
      end
      if (ctx_active == 2'b11) assert (ctx_slot_0 != ctx_slot_1);
      if (state_of(2'd0) != `EKT_SLOT_FREE) assert (!cube_of(2'd0) || limit_of(2'd0) < `EKT_LIMIT3_MAX);
      if (state_of(2'd1) != `EKT_SLOT_FREE) assert (!cube_of(2'd1) || limit_of(2'd1) < `EKT_LIMIT3_MAX);
      if (state_of(2'd2) != `EKT_SLOT_FREE) assert (!cube_of(2'd2) || limit_of(2'd2) < `EKT_LIMIT3_MAX);
      if (done_pending) begin
        assert (state_of(done_slot) == DECODING);
        assert (!(ctx_active[0] && ctx_slot_0 == done_slot) && !(ctx_active[1] && ctx_slot_1 == done_slot));
      end

      // Every active context is issuing, waiting to issue, or waiting for its decision
      for (c = 0; c < 2; c = c + 1) begin
        if (ctx_active[c] && !ctx_ready[c] && !(issuing && band_ctx == c)) begin
          assert ((band_start && band_last && band_ctx == c) || (pending_reg && flag_ctx_reg == c)
                  || (dec_valid_reg && dec_ctx_reg == c));
        end
      end
      if (band_start && band_last) begin
        assert (!pending_reg && !dec_valid_reg && band_half == band_ctx_half);
        assert (band_pass == band_ctx_pass && band_cube == ctx_cube[band_ctx]);
      end
      if (pending_reg) begin
        assert (ctx_active[flag_ctx_reg] && !ctx_ready[flag_ctx_reg] && !dec_valid_reg);
        assert (!(issuing && band_ctx == flag_ctx_reg));
        assert (flag_half_reg == flag_ctx_half && flag_limit_reg == limit_of(flag_slot));
        assert (flag_span_reg == span_of(ctx_cube[flag_ctx_reg], flag_ctx_pass));
      end
      if (dec_valid_reg) begin
        assert (ctx_active[dec_ctx_reg] && !ctx_ready[dec_ctx_reg]);
        assert (!(issuing && band_ctx == dec_ctx_reg));
        assert (dec_half_reg == dec_ctx_half);
      end

      // Frame time by phase of the context
      for (c = 0; c < 2; c = c + 1) begin
        if (ctx_active[c]) begin
          if (ctx_ready[c]) begin
            assert (elapsed_reg[c] <= 1 + budget_reg[c] + wait_reg[c]);
          end
          if (band_ctx == c && (issuing || band_start)) begin
            assert (elapsed_reg[c] <= 1 + budget_reg[c] + wait_limit_of(other_cube[c]) +
                    band_index * band_cycles + 1 + (band_start ? 0 : gap_reg));
          end
          if ((pending_reg && flag_ctx_reg == c) || (dec_valid_reg && dec_ctx_reg == c)) begin
            assert (elapsed_reg[c] <= 1 + budget_reg[c] + wait_limit_of(other_cube[c]) +
                    own_issue_of(c) + 1 + since_final_reg);
          end
        end
      end

      // Bands waited by a ready context
      for (c = 0; c < 2; c = c + 1) begin
        if (ctx_ready[c]) begin
          if (issuing) assert (waited_reg[c] <= band_index + 1'b1);
          if (waited_reg[c] != {WAITED_W{1'b0}}) begin
            assert (band_ctx != c && waited_reg[c] <= band_index + 1'b1);
            assert (!band_cube || other_cube[c]);
          end
          assert (wait_reg[c] + band_wait <= (waited_reg[c] + 1'b1) * band_cycles - 1);
          if (!band_seen_reg || (!issuing && seq_last_ctx == c)) assert (waited_reg[c] == {WAITED_W{1'b0}});
        end
      end
    end
  end

endmodule
