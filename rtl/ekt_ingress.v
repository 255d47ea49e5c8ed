`include "ekt_defs.vh"

// Input side of the decoder. At the first beat of a frame we pick the engine
// and slot, snapshot the named profile, and queue the frame for the band
// buffer writer. Every beat then goes through the gearbox into the band
// buffer, and its sample magnitudes into the frame's S_R. Counting beats
// against the expected length finds early and late TLAST, and a slot is
// handed to its engine only after its TLAST and its last word.
module ekt_ingress #(
    parameter integer NENG = 4,
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tlast,
    s_axis_tuser,
    profiles,
    engine_en,
    slot_state,
    ing_claim,
    ing_claim_slot,
    ing_claim_profile,
    ing_claim_pidx,
    ing_claim_seq,
    ing_wr_en,
    ing_wr_slot,
    ing_wr_addr,
    ing_wr_data,
    ing_ready,
    ing_ready_slot,
    ing_ready_lenerr,
    ing_ready_sr,
    order_push,
    order_data,
    busy
);

  `include "ekt_params.vh"

  localparam integer ENG_W = `EKT_ENG_W;

  input wire clk;
  input wire rst_n;

  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [IN_DATA_W-1:0] s_axis_tdata;
  input wire s_axis_tlast;
  input wire [`EKT_PROF_W-1:0] s_axis_tuser;

  input wire [`EKT_NPROF*PROFILE_W-1:0] profiles;
  input wire [NENG-1:0] engine_en;
  input wire [NENG*3*`EKT_SLOT_W-1:0] slot_state;

  output wire [NENG-1:0] ing_claim;
  output wire [`EKT_SLOT_IDX_W-1:0] ing_claim_slot;
  output wire [PROFILE_W-1:0] ing_claim_profile;
  output wire [`EKT_PROF_W-1:0] ing_claim_pidx;
  output wire [`EKT_SEQ_W-1:0] ing_claim_seq;

  output wire [NENG-1:0] ing_wr_en;
  output wire [`EKT_SLOT_IDX_W-1:0] ing_wr_slot;
  output wire [ADDR_W-1:0] ing_wr_addr;
  output wire [WORD_W-1:0] ing_wr_data;

  output wire [NENG-1:0] ing_ready;
  output wire [`EKT_SLOT_IDX_W-1:0] ing_ready_slot;
  output wire ing_ready_lenerr;
  output wire [SR_W-1:0] ing_ready_sr;

  output wire order_push;
  output wire [ENG_W+`EKT_SLOT_IDX_W-1:0] order_data;

  output wire busy;

  localparam integer SLOT_W = `EKT_SLOT_W;
  localparam integer SIDX_W = `EKT_SLOT_IDX_W;
  localparam integer LOG2M = $clog2(MPAR);

  // Engine choice, recomputed every cycle from the registered slot states
  reg [ENG_W-1:0] rr_reg;
  reg alloc_valid_reg;
  reg [ENG_W-1:0] alloc_eng_reg;
  reg [SIDX_W-1:0] alloc_slot_reg;

  // Per-engine views padded to four engines
  localparam integer ENG_MAX = 4;
  reg [ENG_MAX-1:0] enabled;
  reg [1:0] held[0:ENG_MAX-1];
  reg [ENG_MAX-1:0] has_free;
  reg [SIDX_W-1:0] free_slot[0:ENG_MAX-1];
  reg choice_valid;
  reg [ENG_W-1:0] choice_eng;
  reg [1:0] choice_held;
  reg [ENG_W-1:0] candidate;
  reg [ENG_W:0] rotated;
  integer e;
  integer s;
  integer k;

  always @(*) begin
    enabled = {ENG_MAX{1'b0}};
    enabled[NENG-1:0] = engine_en;
    for (e = 0; e < ENG_MAX; e = e + 1) begin
      held[e] = 2'd0;
      has_free[e] = 1'b0;
      free_slot[e] = 2'd0;
    end
    for (e = 0; e < NENG; e = e + 1) begin
      for (s = `EKT_NSLOT - 1; s >= 0; s = s - 1) begin
        if (slot_state[(e*3+s)*SLOT_W+:SLOT_W] == `EKT_SLOT_FREE) begin
          has_free[e]  = 1'b1;
          free_slot[e] = s[SIDX_W-1:0];
        end else begin
          held[e] = held[e] + 1'b1;
        end
      end
    end
    choice_valid = 1'b0;
    choice_eng   = {ENG_W{1'b0}};
    choice_held  = 2'd3;
    for (k = 0; k < NENG; k = k + 1) begin
      rotated = {1'b0, rr_reg} + k[ENG_W:0];
      if (rotated >= NENG[ENG_W:0]) begin
        rotated = rotated - NENG[ENG_W:0];
      end
      candidate = rotated[ENG_W-1:0];
      if (enabled[candidate] && has_free[candidate] && (!choice_valid || held[candidate] < choice_held)) begin
        choice_valid = 1'b1;
        choice_eng   = candidate;
        choice_held  = held[candidate];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      // Right after reset every slot is free and every engine enabled.
      alloc_valid_reg <= 1'b1;
      alloc_eng_reg   <= {ENG_W{1'b0}};
      alloc_slot_reg  <= {SIDX_W{1'b0}};
    end else begin
      alloc_valid_reg <= choice_valid;
      alloc_eng_reg   <= choice_eng;
      alloc_slot_reg  <= free_slot[choice_eng];
    end
  end

  // Frame records shared with the band buffer writer
  reg [1:0] rec_valid_reg;
  reg [ENG_W-1:0] rec_eng_reg[0:1];
  reg [SIDX_W-1:0] rec_slot_reg[0:1];
  reg [`EKT_SHORT_W-1:0] rec_srow_reg[0:1];
  reg [`EKT_SHORT_W-1:0] rec_scol_reg[0:1];
  reg [1:0] rec_cube_reg;
  reg [1:0] rec_lenerr_reg;
  reg [1:0] rec_tlast_reg;
  reg rec_push_ptr_reg;
  reg rec_in_ptr_reg;
  reg rec_pop_ptr_reg;

  // Input side
  reg in_frame_reg;
  reg drop_reg;
  reg [`EKT_SEQ_W-1:0] seq_reg;

  wire gear_room;
  wire gear_busy;
  wire [PROFILE_W-1:0] named_profile = profiles[s_axis_tuser*PROFILE_W+:PROFILE_W];
  wire [`EKT_SHORT_W-1:0] named_srow = named_profile[PF_SROW_LSB+:`EKT_SHORT_W];
  wire [`EKT_SHORT_W-1:0] named_scol = named_profile[PF_SCOL_LSB+:`EKT_SHORT_W];
  wire named_cube = (named_profile[PF_CODE_LSB+:`EKT_CODE_W] == `EKT_CODE_3D);

  wire first_ok = !gear_busy && !rec_valid_reg[rec_push_ptr_reg] && alloc_valid_reg &&
      enabled[alloc_eng_reg];
  wire ready_now = !in_frame_reg ? first_ok : (drop_reg || gear_room);
  wire accept = s_axis_tvalid && ready_now && rst_n;
  wire accept_first = accept && !in_frame_reg;
  wire accept_data = accept && in_frame_reg && !drop_reg;
  wire accept_drop = accept && in_frame_reg && drop_reg;

  // Beat E of the frame, and the samples of it that count
  localparam integer BEAT_COUNT_W = $clog2(IN_SAMPLES + 1);
  wire beat_is_last;
  wire [BEAT_COUNT_W-1:0] last_samples;

  generate
    if (MPAR == 16) begin : g_length_wide
      // The frame's length is multiplied out once, a cycle after its first
      // beat, and its second beat can arrive in that cycle. The compare is
      // held off then, because the product is not written yet and the
      // register may still hold its power-up value.
      reg [7:0] beats_reg;
      reg length_load_reg;
      reg [7:0] rowlen_reg;
      reg [9:0] lines_reg;
      reg [13:0] last_index_reg;

      // N is at most 2^14, whose low bits less one give N - 1 all the same.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [17:0] samples = rowlen_reg * lines_reg;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (!rst_n) begin
          beats_reg <= 8'd0;
          length_load_reg <= 1'b0;
        end else begin
          length_load_reg <= accept_first;
          if (accept_first) begin
            beats_reg <= 8'd1;
          end else if (accept_data) begin
            beats_reg <= beats_reg + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (accept_first) begin
          if (named_cube) begin
            rowlen_reg <= 8'd32 - {2'b00, named_scol};
            lines_reg  <= {6'd32 - named_srow, 4'b0000};
          end else begin
            rowlen_reg <= 8'd128 - {2'b00, named_scol};
            lines_reg  <= 10'd128 - {4'b0000, named_srow};
          end
        end
        if (length_load_reg) begin
          last_index_reg <= samples[13:0] - 1'b1;
        end
      end

      // last_index_reg holds N - 1, so beat E is beat (N - 1) / 128 counted
      // from zero, and it holds (N - 1) mod 128 + 1 samples of the frame.
      assign beat_is_last = !length_load_reg && (beats_reg == {1'b0, last_index_reg[13:7]});
      assign last_samples = {1'b0, last_index_reg[6:0]} + 1'b1;
    end else begin : g_length
      reg in_cube_reg;
      reg [`EKT_SHORT_W-1:0] in_scol_reg;
      reg [7:0] rowlen_reg;
      reg [7:0] col_left_reg;
      reg [8:0] rows_left_reg;

      // Rows a beat finishes. A square row is longer than a beat, but a beat
      // can finish two 3D rows, when the current row ends within s_x samples.
      wire ends_row = (col_left_reg <= 8'd32);
      wire ends_two_rows = in_cube_reg && (col_left_reg <= {2'b00, in_scol_reg});
      assign beat_is_last = ends_row && (rows_left_reg == 9'd1 ||
          (ends_two_rows && rows_left_reg == 9'd2));
      assign last_samples = (ends_two_rows && rows_left_reg == 9'd2) ?
          col_left_reg[5:0] + rowlen_reg[5:0] : col_left_reg[5:0];

      always @(posedge clk) begin
        if (!rst_n) begin
          in_cube_reg <= 1'b0;
          in_scol_reg <= {`EKT_SHORT_W{1'b0}};
          rowlen_reg <= 8'd0;
          col_left_reg <= 8'd0;
          rows_left_reg <= 9'd0;
        end else begin
          if (accept_first) begin
            in_cube_reg <= named_cube;
            in_scol_reg <= named_scol;
            if (named_cube) begin
              // The first beat ends row 0.
              rowlen_reg <= 8'd32 - {2'b00, named_scol};
              col_left_reg <= 8'd32 - {1'b0, named_scol, 1'b0};
              rows_left_reg <= {5'd31 - named_srow[4:0], 4'b1111};
            end else begin
              rowlen_reg <= 8'd128 - {2'b00, named_scol};
              col_left_reg <= 8'd96 - {2'b00, named_scol};
              rows_left_reg <= 9'd128 - {3'b000, named_srow};
            end
          end
          if (accept_data) begin
            if (ends_two_rows) begin
              col_left_reg  <= col_left_reg + {rowlen_reg[6:0], 1'b0} - 8'd32;
              rows_left_reg <= rows_left_reg - 9'd2;
            end else if (ends_row) begin
              col_left_reg  <= col_left_reg + rowlen_reg - 8'd32;
              rows_left_reg <= rows_left_reg - 1'b1;
            end else begin
              col_left_reg <= col_left_reg - 8'd32;
            end
          end
        end
      end
    end
  endgenerate

  wire early_end = accept_data && s_axis_tlast && !beat_is_last;
  wire late_end = accept_data && !s_axis_tlast && beat_is_last;
  wire input_end = (accept_first && s_axis_tlast) || (accept_data && (s_axis_tlast || beat_is_last));
  wire beat_valid = accept_first || accept_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_frame_reg <= 1'b0;
      drop_reg <= 1'b0;
      seq_reg <= {`EKT_SEQ_W{1'b0}};
      rr_reg <= {ENG_W{1'b0}};
    end else begin
      if (accept_first) begin
        in_frame_reg <= !s_axis_tlast;
        drop_reg <= 1'b0;
        seq_reg <= seq_reg + 1'b1;
        rr_reg <= (alloc_eng_reg == NENG[ENG_W-1:0] - 1'b1) ? {ENG_W{1'b0}} : alloc_eng_reg + 1'b1;
      end
      if (accept_data) begin
        if (s_axis_tlast) begin
          in_frame_reg <= 1'b0;
        end else if (beat_is_last) begin
          drop_reg <= 1'b1;
        end
      end
      if (accept_drop && s_axis_tlast) begin
        in_frame_reg <= 1'b0;
        drop_reg <= 1'b0;
      end
    end
  end

  // Record queue
  wire writer_done;
  integer idx;
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg <= 2'b00;
      rec_lenerr_reg <= 2'b00;
      rec_tlast_reg <= 2'b00;
      rec_push_ptr_reg <= 1'b0;
      rec_in_ptr_reg <= 1'b0;
      rec_pop_ptr_reg <= 1'b0;
      for (idx = 0; idx < 2; idx = idx + 1) begin
        rec_eng_reg[idx]  <= {ENG_W{1'b0}};
        rec_slot_reg[idx] <= {SIDX_W{1'b0}};
        rec_srow_reg[idx] <= {`EKT_SHORT_W{1'b0}};
        rec_scol_reg[idx] <= {`EKT_SHORT_W{1'b0}};
      end
      rec_cube_reg <= 2'b00;
    end else begin
      if (writer_done) begin
        rec_valid_reg[rec_pop_ptr_reg] <= 1'b0;
        rec_pop_ptr_reg <= !rec_pop_ptr_reg;
      end
      if (accept_first) begin
        rec_valid_reg[rec_push_ptr_reg] <= 1'b1;
        rec_eng_reg[rec_push_ptr_reg] <= alloc_eng_reg;
        rec_slot_reg[rec_push_ptr_reg] <= alloc_slot_reg;
        rec_srow_reg[rec_push_ptr_reg] <= named_srow;
        rec_scol_reg[rec_push_ptr_reg] <= named_scol;
        rec_cube_reg[rec_push_ptr_reg] <= named_cube;
        rec_lenerr_reg[rec_push_ptr_reg] <= s_axis_tlast;
        rec_tlast_reg[rec_push_ptr_reg] <= s_axis_tlast;
        rec_in_ptr_reg <= rec_push_ptr_reg;
        rec_push_ptr_reg <= !rec_push_ptr_reg;
      end
      if (early_end || late_end) begin
        rec_lenerr_reg[rec_in_ptr_reg] <= 1'b1;
      end
      if ((accept_data || accept_drop) && s_axis_tlast) begin
        rec_tlast_reg[rec_in_ptr_reg] <= 1'b1;
      end
    end
  end

  // S_R adder tree
  //
  // Every beat that goes to the gearbox is summed, but only the samples up to
  // the expected length count, so the tail of the last expected beat is masked
  // and dropped beats never enter. Each beat carries its record index through
  // the tree, because the next frame's first beat can follow at once.
  localparam integer MAG_BITS = Q - 1;
  localparam integer QUAD_W = MAG_BITS + 2;
  localparam integer NQUAD = IN_SAMPLES / 4;
  localparam integer PART_W = (MPAR == 16) ? MAG_BITS + 4 : QUAD_W;
  localparam integer HALF_SUM_W = PART_W + 2;

  wire [BEAT_COUNT_W-1:0] beat_samples = (accept_data && beat_is_last) ?
      last_samples : IN_SAMPLES[BEAT_COUNT_W-1:0];

  reg sr_valid1_reg;
  reg sr_first1_reg;
  reg sr_last1_reg;
  reg sr_rec1_reg;
  reg [IN_SAMPLES*MAG_BITS-1:0] sr_mag_reg;

  always @(posedge clk) begin : sr_stage1
    integer n;
    if (beat_valid) begin
      for (n = 0; n < IN_SAMPLES; n = n + 1) begin
        sr_mag_reg[n*MAG_BITS+:MAG_BITS] <= (n[BEAT_COUNT_W-1:0] < beat_samples) ?
            s_axis_tdata[n*Q+:MAG_BITS] : {MAG_BITS{1'b0}};
      end
    end
  end

  // Sums of four magnitudes
  reg [NQUAD*QUAD_W-1:0] quad_next;
  always @(*) begin : sr_quads
    integer n;
    for (n = 0; n < NQUAD; n = n + 1) begin
      quad_next[n*QUAD_W+:QUAD_W] =
          ({2'b00, sr_mag_reg[(4*n)*MAG_BITS+:MAG_BITS]} + {2'b00, sr_mag_reg[(4*n+1)*MAG_BITS+:MAG_BITS]}) +
          ({2'b00, sr_mag_reg[(4*n+2)*MAG_BITS+:MAG_BITS]} + {2'b00, sr_mag_reg[(4*n+3)*MAG_BITS+:MAG_BITS]});
    end
  end

  reg sr_valid2_reg;
  reg sr_first2_reg;
  reg sr_last2_reg;
  reg sr_rec2_reg;
  reg [NQUAD*QUAD_W-1:0] sr_quad_reg;

  always @(posedge clk) begin
    if (sr_valid1_reg) begin
      sr_quad_reg <= quad_next;
    end
  end

  // Eight parts of a beat, the quads themselves below m = 16, and sums of
  // sixteen magnitudes in a stage of their own at m = 16
  wire part_valid;
  wire part_first;
  wire part_last;
  wire part_rec;
  wire [8*PART_W-1:0] parts;

  generate
    if (MPAR == 16) begin : g_sum_wide
      reg valid_reg;
      reg first_reg;
      reg last_reg;
      reg rec_reg;
      reg [8*PART_W-1:0] sum_reg;
      reg [8*PART_W-1:0] sum_next;

      always @(*) begin : sr_sixteens
        integer n;
        for (n = 0; n < 8; n = n + 1) begin
          sum_next[n*PART_W+:PART_W] =
              ({2'b00, sr_quad_reg[(4*n)*QUAD_W+:QUAD_W]} + {2'b00, sr_quad_reg[(4*n+1)*QUAD_W+:QUAD_W]}) +
              ({2'b00, sr_quad_reg[(4*n+2)*QUAD_W+:QUAD_W]} + {2'b00, sr_quad_reg[(4*n+3)*QUAD_W+:QUAD_W]});
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
          first_reg <= 1'b0;
          last_reg  <= 1'b0;
          rec_reg   <= 1'b0;
        end else begin
          valid_reg <= sr_valid2_reg;
          first_reg <= sr_first2_reg;
          last_reg  <= sr_last2_reg;
          rec_reg   <= sr_rec2_reg;
        end
      end

      always @(posedge clk) begin
        if (sr_valid2_reg) begin
          sum_reg <= sum_next;
        end
      end

      assign part_valid = valid_reg;
      assign part_first = first_reg;
      assign part_last = last_reg;
      assign part_rec = rec_reg;
      assign parts = sum_reg;
    end else begin : g_sum
      assign part_valid = sr_valid2_reg;
      assign part_first = sr_first2_reg;
      assign part_last = sr_last2_reg;
      assign part_rec = sr_rec2_reg;
      assign parts = sr_quad_reg;
    end
  endgenerate

  // Two halves of a beat
  reg [2*HALF_SUM_W-1:0] half_next;
  always @(*) begin : sr_halves
    integer n;
    for (n = 0; n < 2; n = n + 1) begin
      half_next[n*HALF_SUM_W+:HALF_SUM_W] =
          ({2'b00, parts[(4*n)*PART_W+:PART_W]} + {2'b00, parts[(4*n+1)*PART_W+:PART_W]}) +
          ({2'b00, parts[(4*n+2)*PART_W+:PART_W]} + {2'b00, parts[(4*n+3)*PART_W+:PART_W]});
    end
  end

  reg sr_valid3_reg;
  reg sr_first3_reg;
  reg sr_last3_reg;
  reg sr_rec3_reg;
  reg [2*HALF_SUM_W-1:0] sr_half_reg;

  always @(posedge clk) begin
    if (part_valid) begin
      sr_half_reg <= half_next;
    end
  end

  // Frame accumulator
  reg [SR_W-1:0] sr_acc_reg;
  reg [SR_W-1:0] rec_sr_reg[0:1];

  wire [SR_W-1:0] sr_base = sr_first3_reg ? {SR_W{1'b0}} : sr_acc_reg;
  wire [SR_W-1:0] sr_total = sr_base + {{(SR_W - HALF_SUM_W) {1'b0}}, sr_half_reg[0+:HALF_SUM_W]} +
      {{(SR_W - HALF_SUM_W) {1'b0}}, sr_half_reg[HALF_SUM_W+:HALF_SUM_W]};

  always @(posedge clk) begin
    if (sr_valid3_reg) begin
      sr_acc_reg <= sr_total;
      if (sr_last3_reg) begin
        rec_sr_reg[sr_rec3_reg] <= sr_total;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sr_valid1_reg <= 1'b0;
      sr_first1_reg <= 1'b0;
      sr_last1_reg  <= 1'b0;
      sr_rec1_reg   <= 1'b0;
      sr_valid2_reg <= 1'b0;
      sr_first2_reg <= 1'b0;
      sr_last2_reg  <= 1'b0;
      sr_rec2_reg   <= 1'b0;
      sr_valid3_reg <= 1'b0;
      sr_first3_reg <= 1'b0;
      sr_last3_reg  <= 1'b0;
      sr_rec3_reg   <= 1'b0;
    end else begin
      sr_valid1_reg <= beat_valid;
      sr_first1_reg <= accept_first;
      sr_last1_reg  <= input_end;
      sr_rec1_reg   <= accept_first ? rec_push_ptr_reg : rec_in_ptr_reg;
      sr_valid2_reg <= sr_valid1_reg;
      sr_first2_reg <= sr_first1_reg;
      sr_last2_reg  <= sr_last1_reg;
      sr_rec2_reg   <= sr_rec1_reg;
      sr_valid3_reg <= part_valid;
      sr_first3_reg <= part_first;
      sr_last3_reg  <= part_last;
      sr_rec3_reg   <= part_rec;
    end
  end

  // Claim and order FIFO push, one cycle after the first beat
  reg claim_valid_reg;
  reg [ENG_W-1:0] claim_eng_reg;
  reg [SIDX_W-1:0] claim_slot_reg;
  reg [PROFILE_W-1:0] claim_profile_reg;
  reg [`EKT_PROF_W-1:0] claim_pidx_reg;
  reg [`EKT_SEQ_W-1:0] claim_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      claim_valid_reg <= 1'b0;
    end else begin
      claim_valid_reg <= accept_first;
    end
  end

  always @(posedge clk) begin
    if (accept_first) begin
      claim_eng_reg <= alloc_eng_reg;
      claim_slot_reg <= alloc_slot_reg;
      claim_profile_reg <= named_profile;
      claim_pidx_reg <= s_axis_tuser;
      claim_seq_reg <= seq_reg;
    end
  end

  assign ing_claim_slot = claim_slot_reg;
  assign ing_claim_profile = claim_profile_reg;
  assign ing_claim_pidx = claim_pidx_reg;
  assign ing_claim_seq = claim_seq_reg;
  assign order_push = claim_valid_reg;
  assign order_data = {claim_eng_reg, claim_slot_reg};

  // Gearbox and band buffer. Below m = 16 the gearbox cuts 32-column
  // segments and 3D row pairs from a ring of beats, and at m = 16 it writes
  // up to three row segments of a beat, or of a quarter beat of a 3D frame,
  // in one cycle.
  localparam integer WIDE_SEGS = 3;

  wire [1:0] half_full;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] half_open;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] seg_valid;
  wire seg_half;
  wire [LOG2M-1:0] seg_row;
  wire [1:0] seg_index;
  wire [`EKT_IN_SAMPLES*Q-1:0] seg_data;
  wire [`EKT_IN_SAMPLES*Q-1:0] seg_data_odd;
  wire seg_band_done;
  wire [WIDE_SEGS-1:0] wide_valid;
  wire [WIDE_SEGS*5-1:0] wide_slot;
  wire [WIDE_SEGS*`EKT_N-1:0] wide_mask;
  wire [WIDE_SEGS*`EKT_N*Q-1:0] wide_data;

  generate
    if (MPAR == 16) begin : g_wide
      ekt_wide_gearbox #(
          .MPAR(MPAR),
          .LLR_WIDTH(LLR_WIDTH)
      ) u_wide_gearbox (
          .clk(clk),
          .rst_n(rst_n),
          .start(accept_first),
          .start_srow(named_srow),
          .start_scol(named_scol),
          .start_cube(named_cube),
          .beat_valid(beat_valid),
          .beat_data(s_axis_tdata),
          .input_end(input_end),
          .room(gear_room),
          .busy(gear_busy),
          .half_full(half_full),
          .seg_valid(wide_valid),
          .seg_slot(wide_slot),
          .seg_mask(wide_mask),
          .seg_data(wide_data),
          .seg_band_done(seg_band_done),
          .seg_half(seg_half)
      );

      assign seg_valid = 2'b00;
      assign seg_row = {LOG2M{1'b0}};
      assign seg_index = 2'd0;
      assign seg_data = {(`EKT_IN_SAMPLES * Q) {1'b0}};
      assign seg_data_odd = {(`EKT_IN_SAMPLES * Q) {1'b0}};
    end else begin : g_narrow
      ekt_gearbox #(
          .MPAR(MPAR),
          .LLR_WIDTH(LLR_WIDTH)
      ) u_gearbox (
          .clk(clk),
          .rst_n(rst_n),
          .start(accept_first),
          .start_srow(named_srow),
          .start_scol(named_scol),
          .start_cube(named_cube),
          .beat_valid(beat_valid),
          .beat_data(s_axis_tdata),
          .input_end(input_end),
          .room(gear_room),
          .busy(gear_busy),
          .half_full(half_full),
          .half_open(half_open),
          .seg_valid(seg_valid),
          .seg_half(seg_half),
          .seg_row(seg_row),
          .seg_index(seg_index),
          .seg_data(seg_data),
          .seg_data_odd(seg_data_odd),
          .seg_band_done(seg_band_done)
      );

      assign wide_valid = {WIDE_SEGS{1'b0}};
      assign wide_slot  = {(WIDE_SEGS * 5) {1'b0}};
      assign wide_mask  = {(WIDE_SEGS * `EKT_N) {1'b0}};
      assign wide_data  = {(WIDE_SEGS * `EKT_N * Q) {1'b0}};
    end
  endgenerate

  wire wr_valid;
  wire [ADDR_W-1:0] wr_addr;
  wire [WORD_W-1:0] wr_data;

  ekt_band_buffer #(
      .MPAR(MPAR),
      .LLR_WIDTH(LLR_WIDTH)
  ) u_band_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .seg_valid(seg_valid),
      .seg_half(seg_half),
      .seg_row(seg_row),
      .seg_index(seg_index),
      .seg_data(seg_data),
      .seg_data_odd(seg_data_odd),
      .seg_band_done(seg_band_done),
      .wide_valid(wide_valid),
      .wide_slot(wide_slot),
      .wide_mask(wide_mask),
      .wide_data(wide_data),
      .half_full(half_full),
      .half_open(half_open),
      .frame_valid(rec_valid_reg[rec_pop_ptr_reg]),
      .frame_srow(rec_srow_reg[rec_pop_ptr_reg]),
      .frame_scol(rec_scol_reg[rec_pop_ptr_reg]),
      .frame_cube(rec_cube_reg[rec_pop_ptr_reg]),
      .frame_tlast(rec_tlast_reg[rec_pop_ptr_reg]),
      .frame_done(writer_done),
      .wr_valid(wr_valid),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // Slot write and ready, steered to the frame's engine
  reg [ENG_W-1:0] wr_eng_reg;
  reg [SIDX_W-1:0] wr_slot_reg;
  reg [ENG_W-1:0] wr_eng_next_reg;
  reg [SIDX_W-1:0] wr_slot_next_reg;
  reg ready_valid_reg;
  reg [ENG_W-1:0] ready_eng_reg;
  reg [SIDX_W-1:0] ready_slot_reg;
  reg ready_lenerr_reg;
  reg [SR_W-1:0] ready_sr_reg;

  // The writer output is two stages behind its issue, and the record it
  // belongs to is still at the head of the queue until the frame is ready.
  always @(posedge clk) begin
    wr_eng_next_reg <= rec_eng_reg[rec_pop_ptr_reg];
    wr_slot_next_reg <= rec_slot_reg[rec_pop_ptr_reg];
    wr_eng_reg <= wr_eng_next_reg;
    wr_slot_reg <= wr_slot_next_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_valid_reg <= 1'b0;
    end else begin
      ready_valid_reg <= writer_done;
    end
  end

  always @(posedge clk) begin
    if (writer_done) begin
      ready_eng_reg <= rec_eng_reg[rec_pop_ptr_reg];
      ready_slot_reg <= rec_slot_reg[rec_pop_ptr_reg];
      ready_lenerr_reg <= rec_lenerr_reg[rec_pop_ptr_reg];
      ready_sr_reg <= rec_sr_reg[rec_pop_ptr_reg];
    end
  end

  genvar ge;
  generate
    for (ge = 0; ge < NENG; ge = ge + 1) begin : g_engine
      localparam [ENG_W-1:0] ENGINE = ge;
      assign ing_claim[ge] = claim_valid_reg && (claim_eng_reg == ENGINE);
      assign ing_wr_en[ge] = wr_valid && (wr_eng_reg == ENGINE);
      assign ing_ready[ge] = ready_valid_reg && (ready_eng_reg == ENGINE);
    end
  endgenerate

  assign ing_wr_slot = wr_slot_reg;
  assign ing_wr_addr = wr_addr;
  assign ing_wr_data = wr_data;
  assign ing_ready_slot = ready_slot_reg;
  assign ing_ready_lenerr = ready_lenerr_reg;
  assign ing_ready_sr = ready_sr_reg;

  assign s_axis_tready = ready_now && rst_n;
  assign busy = in_frame_reg;

endmodule
