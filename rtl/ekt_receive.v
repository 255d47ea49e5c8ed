// We find the five least reliable unshortened positions of a band while its
// words stream in, m R' values a cycle with a mask of the valid ones. Each word
// is sorted by a rank network and merged into the running list of five, keyed
// on magnitude then position so that ties go to the lower position. The valid
// magnitudes also go into one of NBANK rotating banks, and the band's list and
// fields into that bank's context, where select looks them up while the
// following bands arrive. The band is handed to algebraic a fixed time after
// its first word, the time the longest band takes, whatever its length. A
// band of at most TILES words comes RCV_LATE cycles late, so we end it when
// TILES - 1 cycles have passed since its first word and its last word is in.
// At m = 16 the next band starts before the hand-over, so the running list
// and the band fields sit in one of two entries by band parity until then.
`include "ekt_defs.vh"

module ekt_receive (
    clk,
    rst_n,
    clk_gated,
    rcv_valid,
    rcv_first,
    rcv_last,
    rcv_mask,
    rcv_rp,
    rcv_info,
    gate_en,
    band_start,
    band_bank,
    band_comp,
    band_shortening,
    band_s1,
    band_s3,
    band_s5,
    band_least_pos,
    ctx_rd_bank,
    ctx_least_pos,
    ctx_least_mag,
    ctx_parity,
    ctx_comp,
    ctx_shortening,
    ctx_coef,
    ctx_adapt,
    ctx_beta,
    mag_rd_bank,
    mag_rd_pos,
    mag_rd_data,
    mag_rd_last_pos,
    mag_rd_last
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;
  parameter integer NBANK = 3;
  parameter integer BANK_W = 2;

  `include "ekt_params.vh"

  localparam integer POS_W = `EKT_POS_W;
  localparam integer NLEAST = `EKT_NLEAST;
  localparam integer KEY_W = 1 + MAG_W + POS_W;
  localparam integer SUB_W = POS_W - TILE_W;
  localparam integer NSORT = (MPAR < NLEAST) ? MPAR : NLEAST;
  localparam integer NPAIR = MPAR * (MPAR - 1) / 2;
  localparam integer RANK_W = SUB_W + 1;
  localparam integer STAGES = 3;
  localparam [KEY_W-1:0] KEY_NONE = {KEY_W{1'b1}};
  localparam [BANK_W-1:0] LAST_BANK = NBANK[BANK_W-1:0] - 1'b1;
  localparam integer HOLD = LANE_HOLD;
  localparam integer SPAN_LAST_VALUE = TILES - 1;
  localparam [READ_W-1:0] SPAN_LAST = SPAN_LAST_VALUE[READ_W-1:0];
  localparam integer NREAD = PPC * `EKT_NCOMP;

  input wire clk;
  input wire rst_n;
  input wire clk_gated;
  input wire rcv_valid;
  input wire rcv_first;
  input wire rcv_last;
  input wire [MPAR-1:0] rcv_mask;
  input wire [MPAR*RP_W-1:0] rcv_rp;
  input wire [BAND_INFO_W-1:0] rcv_info;
  output wire gate_en;
  output wire band_start;
  output wire [BANK_W-1:0] band_bank;
  output wire [`EKT_COMP_W-1:0] band_comp;
  output wire [`EKT_SHORT_W-1:0] band_shortening;
  output wire [`EKT_GF_W-1:0] band_s1;
  output wire [`EKT_GF_W-1:0] band_s3;
  output wire [`EKT_GF_W-1:0] band_s5;
  output wire [NLEAST*POS_W-1:0] band_least_pos;
  input wire [BANK_W-1:0] ctx_rd_bank;
  output wire [NLEAST*POS_W-1:0] ctx_least_pos;
  output wire [NLEAST*MAG_W-1:0] ctx_least_mag;
  output wire ctx_parity;
  output wire [`EKT_COMP_W-1:0] ctx_comp;
  output wire [`EKT_SHORT_W-1:0] ctx_shortening;
  output wire [`EKT_COEF_W-1:0] ctx_coef;
  output wire ctx_adapt;
  output wire [BETA_W-1:0] ctx_beta;
  input wire [BANK_W-1:0] mag_rd_bank;
  input wire [NREAD*POS_W-1:0] mag_rd_pos;
  output reg [NREAD*MAG_W-1:0] mag_rd_data;
  input wire [POS_W-1:0] mag_rd_last_pos;
  output wire [MAG_W-1:0] mag_rd_last;

  genvar gi;
  genvar gj;

  // Band flags, ungated. The band ends on the schedule of the longest band,
  // whatever its length. Each hold entry has its own span, because at m = 16
  // a band can start while the one before is still counting.
  reg [STAGES-1:0] stage_valid_reg;
  reg [STAGES-1:0] stage_first_reg;
  reg [STAGES-1:0] stage_end_reg;
  reg [STAGES-1:0] stage_entry_reg;
  reg [BANK_W-1:0] stage_bank_reg[0:STAGES-1];
  reg [BANK_W-1:0] bank_hold_reg[0:HOLD-1];
  reg [BANK_W-1:0] next_bank_reg;
  reg [TILE_W-1:0] word_reg;
  reg [READ_W-1:0] span_reg[0:HOLD-1];
  reg [HOLD-1:0] span_active_reg;
  reg [HOLD-1:0] span_last_reg;
  reg write_entry_reg;
  reg start_entry_reg;
  reg start_reg;
  reg [HOLD-1:0] span_end;
  wire band_end;
  wire [TILE_W-1:0] word_index;
  wire word_entry;

  // A band takes write_entry_reg with its first word, and the register moves
  // on to the next band's entry in the same edge.
  assign word_index = rcv_first ? {TILE_W{1'b0}} : word_reg;
  assign word_entry = (HOLD > 1) && (write_entry_reg ^ !rcv_first);

  always @(*) begin : span_ends
    integer e;
    for (e = 0; e < HOLD; e = e + 1) begin
      span_end[e] = span_active_reg[e] && (span_reg[e] == SPAN_LAST) &&
          (span_last_reg[e] || (rcv_valid && rcv_last && (word_entry == e[0])));
    end
  end

  assign band_end = |span_end;

  always @(posedge clk) begin : stage_control
    integer k;
    integer e;
    if (!rst_n) begin
      stage_valid_reg <= {STAGES{1'b0}};
      stage_first_reg <= {STAGES{1'b0}};
      stage_end_reg <= {STAGES{1'b0}};
      stage_entry_reg <= {STAGES{1'b0}};
      next_bank_reg <= {BANK_W{1'b0}};
      word_reg <= {TILE_W{1'b0}};
      span_active_reg <= {HOLD{1'b0}};
      span_last_reg <= {HOLD{1'b0}};
      write_entry_reg <= 1'b0;
      start_entry_reg <= 1'b0;
      start_reg <= 1'b0;
      for (e = 0; e < HOLD; e = e + 1) begin
        span_reg[e] <= {READ_W{1'b0}};
        bank_hold_reg[e] <= {BANK_W{1'b0}};
      end
      for (k = 0; k < STAGES; k = k + 1) begin
        stage_bank_reg[k] <= {BANK_W{1'b0}};
      end
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], rcv_valid};
      stage_first_reg <= {stage_first_reg[STAGES-2:0], rcv_valid & rcv_first};
      stage_end_reg <= {stage_end_reg[STAGES-2:0], band_end};
      stage_entry_reg <= {stage_entry_reg[STAGES-2:0], word_entry};
      start_reg <= stage_end_reg[STAGES-1];

      // Entries by band parity
      if (rcv_valid && rcv_first && HOLD > 1) begin
        write_entry_reg <= ~write_entry_reg;
      end
      if (start_reg && HOLD > 1) begin
        start_entry_reg <= ~start_entry_reg;
      end

      for (e = 0; e < HOLD; e = e + 1) begin
        if (rcv_valid && rcv_first && (e[0] == write_entry_reg)) begin
          span_reg[e] <= {{(READ_W - 1) {1'b0}}, 1'b1};
          span_active_reg[e] <= 1'b1;
          span_last_reg[e] <= rcv_last;
        end else if (span_active_reg[e]) begin
          if (span_reg[e] != SPAN_LAST) begin
            span_reg[e] <= span_reg[e] + 1'b1;
          end
          if (rcv_valid && rcv_last && (word_entry == e[0])) begin
            span_last_reg[e] <= 1'b1;
          end
          span_active_reg[e] <= !span_end[e];
        end
      end

      // Positions by the base rule: the base moves on by m after a cycle
      // whose last sample is valid
      if (rcv_valid) begin
        word_reg <= word_index + {{(TILE_W - 1) {1'b0}}, rcv_mask[MPAR-1]};
      end
      if (rcv_valid && rcv_first) begin
        stage_bank_reg[0] <= next_bank_reg;
        next_bank_reg <= (next_bank_reg == LAST_BANK) ? {BANK_W{1'b0}} : next_bank_reg + 1'b1;
      end
      for (k = 1; k < STAGES; k = k + 1) begin
        stage_bank_reg[k] <= stage_bank_reg[k-1];
      end
      if (stage_first_reg[STAGES-1]) begin
        bank_hold_reg[stage_entry_reg[STAGES-1]] <= stage_bank_reg[STAGES-1];
      end
    end
  end

  assign gate_en = rcv_valid | (|stage_valid_reg) | start_reg;

  // Band fields, the last stage held by entry
  reg [BAND_INFO_W-1:0] info_reg[0:STAGES-1];
  reg [BAND_INFO_W-1:0] info_hold_reg[0:HOLD-1];

  always @(posedge clk_gated) begin : info_shift
    integer k;
    if (rcv_valid && rcv_first) begin
      info_reg[0] <= rcv_info;
    end
    for (k = 1; k < STAGES; k = k + 1) begin
      if (stage_valid_reg[k-1] && stage_first_reg[k-1]) begin
        info_reg[k] <= info_reg[k-1];
      end
    end
    if (stage_valid_reg[STAGES-1] && stage_first_reg[STAGES-1]) begin
      info_hold_reg[stage_entry_reg[STAGES-1]] <= info_reg[STAGES-1];
    end
  end

  // Sort keys, formed from the input word itself to save a stage of the
  // lane span. Shortened and invalid samples sort after every other sample,
  // and an invalid one also carries the largest magnitude.
  wire [`EKT_SHORT_W-1:0] word_shortening;
  reg [MPAR*KEY_W-1:0] key_next;
  reg [RP_W-1:0] sample;
  reg [MAG_W-1:0] magnitude;
  reg [POS_W-1:0] position;

  assign word_shortening = rcv_first ? rcv_info[BI_SHORT_LSB+:`EKT_SHORT_W]
                                     : info_reg[0][BI_SHORT_LSB+:`EKT_SHORT_W];
  always @(*) begin : key_form
    integer i;
    for (i = 0; i < MPAR; i = i + 1) begin
      sample = rcv_rp[i*RP_W+:RP_W];
      magnitude = sample[RP_W-1] ? (~sample[MAG_W-1:0] + 1'b1) : sample[MAG_W-1:0];
      position = {word_index, i[SUB_W-1:0]};
      if (rcv_mask[i]) begin
        key_next[i*KEY_W+:KEY_W] = {position < {1'b0, word_shortening}, magnitude, position};
      end else begin
        key_next[i*KEY_W+:KEY_W] = {1'b1, {MAG_W{1'b1}}, position};
      end
    end
  end

  reg [MPAR*KEY_W-1:0] key_reg;
  reg [MPAR-1:0] mask_reg;

  always @(posedge clk_gated) begin
    if (rcv_valid) begin
      key_reg  <= key_next;
      mask_reg <= rcv_mask;
    end
  end

  // Magnitude banks, one entry a position, written for valid samples only
  reg [MAG_W-1:0] mag_mem[0:NBANK*`EKT_N-1];
  wire mag_wr_en;
  wire [BANK_W-1:0] mag_wr_bank;
  wire [TILE_W-1:0] mag_wr_word;

  assign mag_wr_en   = stage_valid_reg[0];
  assign mag_wr_bank = stage_bank_reg[0];
  assign mag_wr_word = key_reg[POS_W-1:SUB_W];

  always @(posedge clk_gated) begin : magnitude_write
    integer i;
    for (i = 0; i < MPAR; i = i + 1) begin
      if (mag_wr_en && mask_reg[i]) begin
        mag_mem[{mag_wr_bank, mag_wr_word, i[SUB_W-1:0]}] <= key_reg[i*KEY_W+POS_W+:MAG_W];
      end
    end
  end

  always @(*) begin : magnitude_read
    integer i;
    for (i = 0; i < NREAD; i = i + 1) begin
      mag_rd_data[i*MAG_W+:MAG_W] = mag_mem[{mag_rd_bank, mag_rd_pos[i*POS_W+:POS_W]}];
    end
  end

  assign mag_rd_last = mag_mem[{mag_rd_bank, mag_rd_last_pos}];

  // Pairwise compares
  wire [NPAIR-1:0] lower_next;
  reg [NPAIR-1:0] lower_reg;
  reg [MPAR*KEY_W-1:0] key_cmp_reg;

  generate
    for (gi = 0; gi < MPAR; gi = gi + 1) begin : g_cmp_row
      for (gj = gi + 1; gj < MPAR; gj = gj + 1) begin : g_cmp_col
        localparam integer PAIR = gi * MPAR - (gi * (gi + 1)) / 2 + gj - gi - 1;
        assign lower_next[PAIR] = key_reg[gi*KEY_W+:KEY_W] < key_reg[gj*KEY_W+:KEY_W];
      end
    end
  endgenerate

  always @(posedge clk_gated) begin
    if (stage_valid_reg[0]) begin
      lower_reg   <= lower_next;
      key_cmp_reg <= key_reg;
    end
  end

  // Rank and pick the smallest of the word
  wire [MPAR*MPAR-1:0] ahead;

  generate
    for (gi = 0; gi < MPAR; gi = gi + 1) begin : g_ahead_row
      for (gj = 0; gj < MPAR; gj = gj + 1) begin : g_ahead_col
        if (gj < gi) begin : g_lower
          localparam integer PAIR = gj * MPAR - (gj * (gj + 1)) / 2 + gi - gj - 1;
          assign ahead[gi*MPAR+gj] = lower_reg[PAIR];
        end else if (gj > gi) begin : g_upper
          localparam integer PAIR = gi * MPAR - (gi * (gi + 1)) / 2 + gj - gi - 1;
          assign ahead[gi*MPAR+gj] = ~lower_reg[PAIR];
        end else begin : g_self
          assign ahead[gi*MPAR+gj] = 1'b0;
        end
      end
    end
  endgenerate

  reg [MPAR*RANK_W-1:0] rank;
  reg [NSORT*KEY_W-1:0] sorted_next;
  reg [NSORT*KEY_W-1:0] sorted_reg;

  always @(*) begin : rank_sort
    integer i;
    integer j;
    integer k;
    for (i = 0; i < MPAR; i = i + 1) begin
      rank[i*RANK_W+:RANK_W] = {RANK_W{1'b0}};
      for (j = 0; j < MPAR; j = j + 1) begin
        rank[i*RANK_W+:RANK_W] = rank[i*RANK_W+:RANK_W] + {{(RANK_W - 1) {1'b0}}, ahead[i*MPAR+j]};
      end
    end
    for (k = 0; k < NSORT; k = k + 1) begin
      sorted_next[k*KEY_W+:KEY_W] = {KEY_W{1'b0}};
      for (i = 0; i < MPAR; i = i + 1) begin
        if (rank[i*RANK_W+:RANK_W] == k[RANK_W-1:0]) begin
          sorted_next[k*KEY_W+:KEY_W] = sorted_next[k*KEY_W+:KEY_W] | key_cmp_reg[i*KEY_W+:KEY_W];
        end
      end
    end
  end

  always @(posedge clk_gated) begin
    if (stage_valid_reg[1]) begin
      sorted_reg <= sorted_next;
    end
  end

  // Merge into the running five of the band's entry
  wire [NLEAST*KEY_W-1:0] sorted_padded;
  reg [KEY_W-1:0] list_reg[0:HOLD*NLEAST-1];
  reg [KEY_W-1:0] list_old[0:NLEAST-1];
  reg [KEY_W-1:0] list_new[0:NLEAST-1];
  reg [KEY_W-1:0] list_next[0:NLEAST-1];
  reg [NLEAST*NLEAST-1:0] new_ahead;
  reg pick;

  generate
    for (gi = 0; gi < NLEAST; gi = gi + 1) begin : g_pad
      if (gi < NSORT) begin : g_sorted
        assign sorted_padded[gi*KEY_W+:KEY_W] = sorted_reg[gi*KEY_W+:KEY_W];
      end else begin : g_none
        assign sorted_padded[gi*KEY_W+:KEY_W] = KEY_NONE;
      end
    end
  endgenerate

  always @(*) begin : list_merge
    integer i;
    integer j;
    integer k;
    for (i = 0; i < NLEAST; i = i + 1) begin
      list_old[i] = stage_first_reg[2] ? KEY_NONE : list_reg[stage_entry_reg[2]*NLEAST+i];
      list_new[i] = sorted_padded[i*KEY_W+:KEY_W];
    end
    for (i = 0; i < NLEAST; i = i + 1) begin
      for (j = 0; j < NLEAST; j = j + 1) begin
        new_ahead[i*NLEAST+j] = list_new[j] < list_old[i];
      end
    end

    // Both lists are sorted and the compares form thermometer codes. Each
    // output rank is picked by a pair of adjacent compare bits.
    for (k = 0; k < NLEAST; k = k + 1) begin
      list_next[k] = {KEY_W{1'b0}};
      for (i = 0; i <= k; i = i + 1) begin
        if (k == i) begin
          pick = ~new_ahead[i*NLEAST];
        end else begin
          pick = new_ahead[i*NLEAST+k-i-1] & ~new_ahead[i*NLEAST+k-i];
        end
        if (pick) begin
          list_next[k] = list_next[k] | list_old[i];
        end
      end
      for (j = 0; j <= k; j = j + 1) begin
        if (k == j) begin
          pick = new_ahead[j];
        end else begin
          pick = ~new_ahead[(k-j-1)*NLEAST+j] & new_ahead[(k-j)*NLEAST+j];
        end
        if (pick) begin
          list_next[k] = list_next[k] | list_new[j];
        end
      end
    end
  end

  always @(posedge clk_gated) begin : list_update
    integer k;
    if (stage_valid_reg[2]) begin
      for (k = 0; k < NLEAST; k = k + 1) begin
        list_reg[stage_entry_reg[2]*NLEAST+k] <= list_next[k];
      end
    end
  end

  // Band result to algebraic
  wire [ BAND_INFO_W-1:0] band_info;
  reg  [NLEAST*POS_W-1:0] least_pos;
  reg  [NLEAST*MAG_W-1:0] least_mag;

  assign band_info = info_hold_reg[start_entry_reg];

  always @(*) begin : least_out
    integer k;
    for (k = 0; k < NLEAST; k = k + 1) begin
      least_pos[k*POS_W+:POS_W] = list_reg[start_entry_reg*NLEAST+k][POS_W-1:0];
      least_mag[k*MAG_W+:MAG_W] = list_reg[start_entry_reg*NLEAST+k][POS_W+:MAG_W];
    end
  end

  assign band_start = start_reg;
  assign band_bank = bank_hold_reg[start_entry_reg];
  assign band_comp = band_info[BI_COMP_LSB+:`EKT_COMP_W];
  assign band_shortening = band_info[BI_SHORT_LSB+:`EKT_SHORT_W];
  assign band_s1 = band_info[BI_S1_LSB+:`EKT_GF_W];
  assign band_s3 = band_info[BI_S3_LSB+:`EKT_GF_W];
  assign band_s5 = band_info[BI_S5_LSB+:`EKT_GF_W];
  assign band_least_pos = least_pos;

  // Band context per bank
  reg [NLEAST*POS_W-1:0] ctx_pos_mem[0:NBANK-1];
  reg [NLEAST*MAG_W-1:0] ctx_mag_mem[0:NBANK-1];
  reg ctx_parity_mem[0:NBANK-1];
  reg [`EKT_COMP_W-1:0] ctx_comp_mem[0:NBANK-1];
  reg [`EKT_SHORT_W-1:0] ctx_shortening_mem[0:NBANK-1];
  reg [`EKT_COEF_W-1:0] ctx_coef_mem[0:NBANK-1];
  reg ctx_adapt_mem[0:NBANK-1];
  reg [BETA_W-1:0] ctx_beta_mem[0:NBANK-1];

  always @(posedge clk_gated) begin
    if (start_reg) begin
      ctx_pos_mem[band_bank] <= least_pos;
      ctx_mag_mem[band_bank] <= least_mag;
      ctx_parity_mem[band_bank] <= band_info[BI_PAR_BIT];
      ctx_comp_mem[band_bank] <= band_info[BI_COMP_LSB+:`EKT_COMP_W];
      ctx_shortening_mem[band_bank] <= band_info[BI_SHORT_LSB+:`EKT_SHORT_W];
      ctx_coef_mem[band_bank] <= band_info[BI_COEF_LSB+:`EKT_COEF_W];
      ctx_adapt_mem[band_bank] <= band_info[BI_ADAPT_BIT];
      ctx_beta_mem[band_bank] <= band_info[BI_BETA_LSB+:BETA_W];
    end
  end

  assign ctx_least_pos = ctx_pos_mem[ctx_rd_bank];
  assign ctx_least_mag = ctx_mag_mem[ctx_rd_bank];
  assign ctx_parity = ctx_parity_mem[ctx_rd_bank];
  assign ctx_comp = ctx_comp_mem[ctx_rd_bank];
  assign ctx_shortening = ctx_shortening_mem[ctx_rd_bank];
  assign ctx_coef = ctx_coef_mem[ctx_rd_bank];
  assign ctx_adapt = ctx_adapt_mem[ctx_rd_bank];
  assign ctx_beta = ctx_beta_mem[ctx_rd_bank];

endmodule
