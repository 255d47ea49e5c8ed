// Stopping rule and converged frames against the D bits in the frame store, square and 3D
`include "ekt_defs.vh"

module ekt_convergence_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    slot_desc,
    eng_take,
    eng_take_slot,
    eng_rd_en,
    eng_rd_slot,
    eng_rd_addr,
    eng_rd_data,
    eng_wr_en,
    eng_wr_slot,
    eng_wr_addr,
    eng_wr_data,
    dec_valid,
    dec_slot,
    dec_stop,
    dec_half,
    dec_fail
);

  `include "ekt_params.vh"

  localparam integer N = `EKT_N;
  localparam integer NSLOT = `EKT_NSLOT;
  localparam integer SAMPLES = MPAR * MPAR;
  localparam integer RD_LAT = `EKT_RAM_RD_LAT;
  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer HALF_W = `EKT_HALF_W;

  input wire clk;
  input wire rst_n;
  input wire [NSLOT*DESC_W-1:0] slot_desc;
  input wire eng_take;
  input wire [1:0] eng_take_slot;
  input wire eng_rd_en;
  input wire [1:0] eng_rd_slot;
  input wire [ADDR_W-1:0] eng_rd_addr;
  input wire [WORD_W-1:0] eng_rd_data;
  input wire eng_wr_en;
  input wire [1:0] eng_wr_slot;
  input wire [ADDR_W-1:0] eng_wr_addr;
  input wire [WORD_W-1:0] eng_wr_data;
  input wire dec_valid;
  input wire [1:0] dec_slot;
  input wire dec_stop;
  input wire [HALF_W-1:0] dec_half;
  input wire dec_fail;

  // S1, S3 and S5 terms of each position as {S5, S3, S1}, with alpha^7 = alpha + 1
  logic [6:0] gf_power[127];
  logic [20:0] syndrome_term[N-1];

  initial begin
    gf_power[0] = 7'd1;
    for (int e = 1; e < 127; e++) begin
      gf_power[e] = {gf_power[e-1][5:0], 1'b0} ^ {5'b0, gf_power[e-1][6], gf_power[e-1][6]};
    end
    for (int j = 0; j < N - 1; j++) begin
      syndrome_term[j] = {gf_power[(5*(126-j))%127], gf_power[(3*(126-j))%127], gf_power[126-j]};
    end
  end

  // S1 term of each position of an X or Y line (GF(2^5), alpha^5 = alpha^2 + 1)
  // and of a Z line (GF(2^4), alpha^4 = alpha + 1)
  logic [4:0] term_xy[31];
  logic [3:0] term_z [15];

  initial begin
    logic [4:0] power5;
    logic [3:0] power4;
    power5 = 5'd1;
    for (int e = 0; e < 31; e++) begin
      term_xy[30-e] = power5;
      power5 = {power5[3:0], 1'b0} ^ (power5[4] ? 5'b00101 : 5'b00000);
    end
    power4 = 4'd1;
    for (int e = 0; e < 15; e++) begin
      term_z[14-e] = power4;
      power4 = {power4[2:0], 1'b0} ^ (power4[3] ? 4'b0011 : 4'b0000);
    end
  end

  // D of every cube position, as the engine wrote it: plane z, row y, bit x
  logic [`EKT_N3-1:0] d_cube[NSLOT][`EKT_NZ][`EKT_N3];

  // A t = 1 line of the 3D code: zero where shortened, S1 = 0 and even parity
  function automatic logic line_ok(input logic [`EKT_N3-1:0] line, input int length,
                                   input int shortening, input logic whole);
    logic [4:0] syndrome;
    syndrome = '0;
    if (whole) return line == '0;
    for (int j = 0; j < length; j++) begin
      if (line[j] && j < shortening) return 1'b0;
      if (line[j] && j < length - 1)
        syndrome = syndrome ^ ((length == `EKT_NZ) ? {1'b0, term_z[j]} : term_xy[j]);
    end
    return (syndrome == '0) && !(^line);
  endfunction

  // Pass 0 checks the X lines, 1 the Y lines and 2 the Z lines
  function automatic logic cube_pass_ok(input int slot, input int pass, input int short_x,
                                        input int short_y);
    logic [`EKT_N3-1:0] line;
    for (int a = 0; a < `EKT_N3; a++) begin
      for (int b = 0; b < ((pass == 2) ? `EKT_N3 : `EKT_NZ); b++) begin
        line = '0;
        if (pass == 0) begin
          line = d_cube[slot][b][a];
          if (!line_ok(line, `EKT_N3, short_x, a < short_y)) return 1'b0;
        end else if (pass == 1) begin
          for (int y = 0; y < `EKT_N3; y++) line[y] = d_cube[slot][b][y][a];
          if (!line_ok(line, `EKT_N3, short_y, a < short_x)) return 1'b0;
        end else begin
          for (int z = 0; z < `EKT_NZ; z++) line[z] = d_cube[slot][z][b][a];
          if (!line_ok(line, `EKT_NZ, 0, a < short_x || b < short_y)) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // D of every matrix position, by rows and by columns, as the engine wrote it
  logic [N-1:0] d_row[NSLOT][N];
  logic [N-1:0] d_col[NSLOT][N];
  logic [SAMPLES-1:0] d_read[NSLOT][NWORDS];

  function automatic logic [SAMPLES-1:0] d_bits(input logic [WORD_W-1:0] word);
    logic [SAMPLES-1:0] bits;
    for (int t = 0; t < SAMPLES; t++) bits[t] = word[t*SAMPLE_W+SMP_D_BIT];
    return bits;
  endfunction

  // A word of the frame's shortened code: zero where shortened, zero
  // syndromes of the code and even parity
  function automatic logic word_ok(input logic [N-1:0] word, input logic [1:0] code,
                                   input int shortening, input logic whole);
    logic [20:0] syndromes;
    logic shortened_clear;
    shortened_clear = 1'b1;
    syndromes = '0;
    for (int j = 0; j < N - 1; j++) begin
      if (word[j]) syndromes = syndromes ^ syndrome_term[j];
      if (word[j] && j < shortening) shortened_clear = 1'b0;
    end
    if (whole) return word == '0;
    return shortened_clear && !(^word) && (syndromes[6:0] == 0)
        && ((code == `EKT_CODE_T1) || (syndromes[13:7] == 0))
        && ((code != `EKT_CODE_T3) || (syndromes[20:14] == 0));
  endfunction

  function automatic logic pass_ok(input int slot, input logic rows, input logic [1:0] code,
                                   input int short_rows, input int short_cols);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < N; i++) begin
      if (rows) ok = ok && word_ok(d_row[slot][i], code, short_cols, i < short_rows);
      else ok = ok && word_ok(d_col[slot][i], code, short_rows, i < short_cols);
    end
    return ok;
  endfunction

  // Read data, RD_LAT cycles after the request
  logic [RD_LAT-1:0] rd_valid_pipe;
  logic [1:0] rd_slot_pipe[RD_LAT];
  logic [ADDR_W-1:0] rd_addr_pipe[RD_LAT];

  // Codeword and changed flags per slot, and the result of each decision
  logic [NSLOT-1:0] changed_acc;
  logic [NSLOT-1:0] changed_prev;
  logic [NSLOT-1:0] codeword_prev;
  logic [NSLOT-1:0] changed_prev2;
  logic [NSLOT-1:0] codeword_prev2;
  logic result_valid;
  logic [1:0] result_slot;
  logic [HALF_W-1:0] result_half;
  logic result_stop;
  logic result_fail;
  logic result_early;
  logic result_et;
  logic result_converged;
  logic result_fail_rule;
  logic result_product;
  logic result_cube;

  always_ff @(posedge clk) begin
    logic [NSLOT-1:0] changed_next;
    changed_next = changed_acc;

    if (!rst_n) begin
      rd_valid_pipe <= '0;
      changed_acc <= '0;
      changed_prev <= '1;
      codeword_prev <= '0;
      changed_prev2 <= '1;
      codeword_prev2 <= '0;
      result_valid <= 1'b0;
    end else begin
      rd_valid_pipe <= {rd_valid_pipe[RD_LAT-2:0], eng_rd_en};
      result_valid  <= dec_valid;

      if (eng_take) changed_next[eng_take_slot] = 1'b0;

      if (dec_valid) begin
        logic [DESC_W-1:0] desc;
        logic [1:0] code;
        int short_rows;
        int short_cols;
        int limit;
        logic codeword_now;
        logic changed_now;
        logic cube;

        desc = slot_desc[dec_slot*DESC_W+:DESC_W];
        code = desc[DS_PROFILE_LSB+PF_CODE_LSB+:2];
        short_rows = int'(desc[DS_PROFILE_LSB+PF_SROW_LSB+:SHORT_W]);
        short_cols = int'(desc[DS_PROFILE_LSB+PF_SCOL_LSB+:SHORT_W]);
        limit = int'(desc[DS_PROFILE_LSB+PF_LIMIT_LSB+:`EKT_LIMIT_W]) + 1;
        cube = (code == `EKT_CODE_3D);
        codeword_now = cube ?
            cube_pass_ok(dec_slot, (int'(dec_half) + 2) % 3, short_cols, short_rows) :
            pass_ok(dec_slot, dec_half[0], code, short_rows, short_cols);
        changed_now = changed_acc[dec_slot];

        result_slot <= dec_slot;
        result_cube <= cube;
        result_half <= dec_half;
        result_stop <= dec_stop;
        result_fail <= dec_fail;
        result_early <= int'(dec_half) != (cube ? 3 : 2) * limit;
        result_et <= desc[DS_PROFILE_LSB+PF_ET_BIT];
        if (cube) begin
          // Three passes, X, Y and Z, make one iteration of a 3D frame
          result_converged <= (dec_half >= 3) && codeword_prev2[dec_slot] && codeword_prev[dec_slot]
              && codeword_now && !changed_prev2[dec_slot] && !changed_prev[dec_slot] && !changed_now;
          result_fail_rule <= !(codeword_prev2[dec_slot] && codeword_prev[dec_slot] && codeword_now
              && !changed_prev[dec_slot] && !changed_now);
          result_product <= !(dec_stop && !dec_fail) || (cube_pass_ok(
              dec_slot, 0, short_cols, short_rows
          ) && cube_pass_ok(
              dec_slot, 1, short_cols, short_rows
          ) && cube_pass_ok(
              dec_slot, 2, short_cols, short_rows
          ));
        end else begin
          result_converged <= (dec_half >= 2) && codeword_prev[dec_slot] && codeword_now
              && !changed_prev[dec_slot] && !changed_now;
          result_fail_rule <= !(codeword_prev[dec_slot] && codeword_now && !changed_now);
          result_product <= !(dec_stop && !dec_fail) || (pass_ok(
              dec_slot, 1'b1, code, short_rows, short_cols
          ) && pass_ok(
              dec_slot, 1'b0, code, short_rows, short_cols
          ));
        end
        codeword_prev2[dec_slot] <= codeword_prev[dec_slot];
        changed_prev2[dec_slot]  <= changed_prev[dec_slot];
        codeword_prev[dec_slot]  <= codeword_now;
        changed_prev[dec_slot]   <= changed_now;
        changed_next[dec_slot] = 1'b0;
      end

      if (eng_wr_en && d_bits(eng_wr_data) != d_read[eng_wr_slot][eng_wr_addr]) begin
        changed_next[eng_wr_slot] = 1'b1;
      end
      changed_acc <= changed_next;
    end
  end

  always_ff @(posedge clk) begin
    rd_slot_pipe[0] <= eng_rd_slot;
    rd_addr_pipe[0] <= eng_rd_addr;
    for (int stage = 1; stage < RD_LAT; stage++) begin
      rd_slot_pipe[stage] <= rd_slot_pipe[stage-1];
      rd_addr_pipe[stage] <= rd_addr_pipe[stage-1];
    end

    if (rd_valid_pipe[RD_LAT-1]) begin
      d_read[rd_slot_pipe[RD_LAT-1]][rd_addr_pipe[RD_LAT-1]] <= d_bits(eng_rd_data);
    end

    // Tile word {tile row, tile column}, sample r * MPAR + c. The cube sits
    // as 512 rows (32z + y) by 32 columns in the same tile words.
    if (eng_wr_en && slot_desc[eng_wr_slot*DESC_W+DS_PROFILE_LSB+PF_CODE_LSB+:2] == `EKT_CODE_3D)
    begin
      int tile_row;
      int tile_col;
      logic [SAMPLES-1:0] bits;
      tile_row = int'(eng_wr_addr) / TILES3;
      tile_col = int'(eng_wr_addr) % TILES3;
      bits = d_bits(eng_wr_data);
      for (int r = 0; r < MPAR; r++) begin
        int row;
        row = tile_row * MPAR + r;
        for (int c = 0; c < MPAR; c++) begin
          d_cube[eng_wr_slot][row/`EKT_N3][row%`EKT_N3][tile_col*MPAR+c] <= bits[r*MPAR+c];
        end
      end
    end else if (eng_wr_en) begin
      int tile_row;
      int tile_col;
      logic [SAMPLES-1:0] bits;
      logic [N-1:0] word;
      tile_row = int'(eng_wr_addr) / TILES;
      tile_col = int'(eng_wr_addr) % TILES;
      bits = d_bits(eng_wr_data);
      for (int r = 0; r < MPAR; r++) begin
        word = d_row[eng_wr_slot][tile_row*MPAR+r];
        for (int c = 0; c < MPAR; c++) word[tile_col*MPAR+c] = bits[r*MPAR+c];
        d_row[eng_wr_slot][tile_row*MPAR+r] <= word;
      end
      for (int c = 0; c < MPAR; c++) begin
        word = d_col[eng_wr_slot][tile_col*MPAR+c];
        for (int r = 0; r < MPAR; r++) word[tile_row*MPAR+r] = bits[r*MPAR+c];
        d_col[eng_wr_slot][tile_col*MPAR+c] <= word;
      end
    end
  end

  // An early stop needs a full iteration (two square passes or three 3D
  // passes) of codewords with no D changed
  a_stop_converged :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_stop && result_early |-> result_et && result_converged)
  else
    $error(
        "convergence: slot %0d stopped at half-iteration %0d without converging",
        result_slot,
        result_half
    );

  a_converged_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_et && result_converged |-> result_stop)
  else
    $error(
        "convergence: slot %0d converged at half-iteration %0d and did not stop",
        result_slot,
        result_half
    );

  a_fail_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_stop |-> result_fail == result_fail_rule)
  else
    $error(
        "convergence: slot %0d stopped at half-iteration %0d with failure %0d",
        result_slot,
        result_half,
        result_fail
    );

  // A frame reported without failure has every row and column, or every X,
  // Y and Z line, a codeword
  a_converged_codewords :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_stop && !result_fail |-> result_product)
  else
    $error(
        "convergence: slot %0d stopped at half-iteration %0d without failure, D not a product codeword",
        result_slot,
        result_half
    );

  c_cube_converged :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_cube && result_stop && result_early && !result_fail);

  c_cube_limit_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_cube && result_stop && !result_early && result_fail);

  c_converged_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_stop && result_converged && !result_fail);

endmodule

bind ekt_engine ekt_convergence_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_convergence_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot_desc    (slot_desc),
    .eng_take     (eng_take),
    .eng_take_slot(eng_take_slot),
    .eng_rd_en    (eng_rd_en),
    .eng_rd_slot  (eng_rd_slot),
    .eng_rd_addr  (eng_rd_addr),
    .eng_rd_data  (eng_rd_data),
    .eng_wr_en    (eng_wr_en),
    .eng_wr_slot  (eng_wr_slot),
    .eng_wr_addr  (eng_wr_addr),
    .eng_wr_data  (eng_wr_data),
    .dec_valid    (dec_valid),
    .dec_slot     (u_sequencer.ctx_slot_reg[dec_ctx]),
    .dec_stop     (dec_stop),
    .dec_half     (dec_half),
    .dec_fail     (dec_fail)
);
