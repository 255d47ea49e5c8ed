// We decode the 16 test patterns of a word, one a cycle, from its syndromes
// and its five least reliable positions. Each pattern flips its positions in
// the syndromes, Peterson's method gives the locator with one GF inversion,
// and the roots of a quadratic or cubic locator come from solution tables
// indexed by log c instead of a Chien search. Pattern 0 is issued from the
// inputs in the start cycle, and every result comes out of four register
// stages. At m = 16 two copies of the pipeline take patterns 2k and 2k+1 in
// the same cycle, issued from the captured inputs from the cycle after the
// start. The lines of the three-dimensional code (t = 1 over GF(2^5) or
// GF(2^4)) take the square code's t = 1 path, with their S1 terms at the
// start and their own log table for the one root.
`include "ekt_defs.vh"

module ekt_algebraic (
    clk,
    rst_n,
    start,
    comp,
    shortening,
    syn_s1,
    syn_s3,
    syn_s5,
    least_pos,
    cand_valid,
    cand_pattern,
    cand_ok,
    cand_nerr,
    cand_err
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer GF_W = `EKT_GF_W;
  localparam integer POS_W = `EKT_POS_W;
  localparam integer SYN_W = 3 * GF_W;
  localparam integer STAGES = 4;
  localparam integer COMP_W = `EKT_COMP_W;
  localparam integer FIELD_W = `EKT_PAT_W + COMP_W + `EKT_SHORT_W;
  localparam integer FD_SHORT_LSB = 0;
  localparam integer FD_COMP_LSB = `EKT_SHORT_W;
  localparam integer FD_PAT_LSB = `EKT_SHORT_W + COMP_W;
  localparam integer GFX_W = `EKT_GF3_W;
  localparam integer GFZ_W = `EKT_GFZ_W;
  localparam integer LAST_X = `EKT_N3 - 2;
  localparam integer LAST_Z = `EKT_NZ - 2;
  localparam integer NERR_W = `EKT_NCOMP * POS_W;
  localparam integer LAST_PATTERN = `EKT_NPAT - PPC;
  localparam [`EKT_PAT_W-1:0] PAT_STEP = PPC[`EKT_PAT_W-1:0];
  localparam [`EKT_PAT_W-1:0] FIRST_COUNT = (PPC == 1) ? 1 : 0;
  localparam [`EKT_PAT_W-1:0] LAST_COUNT = LAST_PATTERN[`EKT_PAT_W-1:0];

  // Syndrome flags
  localparam integer FLAGS_W = 5;
  localparam integer FL_S1_ZERO = 0;
  localparam integer FL_S3_ZERO = 1;
  localparam integer FL_S5_ZERO = 2;
  localparam integer FL_S5_MATCH = 3;
  localparam integer FL_DELTA_ZERO = 4;

  // Locator kinds
  localparam integer MODE_W = 3;
  localparam [MODE_W-1:0] MODE_FAIL = 3'd0;
  localparam [MODE_W-1:0] MODE_NONE = 3'd1;
  localparam [MODE_W-1:0] MODE_SINGLE = 3'd2;
  localparam [MODE_W-1:0] MODE_QUAD = 3'd3;
  localparam [MODE_W-1:0] MODE_CUBIC = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [COMP_W-1:0] comp;
  input wire [`EKT_SHORT_W-1:0] shortening;
  input wire [GF_W-1:0] syn_s1;
  input wire [GF_W-1:0] syn_s3;
  input wire [GF_W-1:0] syn_s5;
  input wire [`EKT_NLEAST*POS_W-1:0] least_pos;
  output wire cand_valid;
  output wire [`EKT_PAT_W-1:0] cand_pattern;
  output wire [PPC-1:0] cand_ok;
  output wire [PPC*2-1:0] cand_nerr;
  output wire [PPC*NERR_W-1:0] cand_err;

  function [GF_W-1:0] gf_square;
    input [GF_W-1:0] value;
    begin
      gf_square = {
        value[3] ^ value[6],
        value[6],
        value[2] ^ value[5],
        value[5],
        value[1] ^ value[4],
        value[4],
        value[0]
      };
    end
  endfunction

  function [GF_W-1:0] gf_sqrt;
    input [GF_W-1:0] value;
    begin
      gf_sqrt = {
        value[5],
        value[3],
        value[1],
        value[5] ^ value[6],
        value[3] ^ value[4],
        value[1] ^ value[2],
        value[0]
      };
    end
  endfunction

  // Pattern sequencer
  reg                         active_reg;
  reg [       `EKT_PAT_W-1:0] count_reg;
  reg [           COMP_W-1:0] cap_comp_reg;
  reg [     `EKT_SHORT_W-1:0] cap_short_reg;
  reg [            SYN_W-1:0] cap_syn_reg;
  reg [`EKT_NLEAST*SYN_W-1:0] cap_term_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      count_reg  <= {`EKT_PAT_W{1'b0}};
    end else if (start) begin
      active_reg <= 1'b1;
      count_reg  <= FIRST_COUNT;
    end else if (active_reg) begin
      count_reg <= count_reg + PAT_STEP;
      if (count_reg == LAST_COUNT) begin
        active_reg <= 1'b0;
      end
    end
  end

  // We look up the syndrome terms of the five positions once, at the start,
  // to keep the position ROM out of the per-pattern path.
  wire [`EKT_NLEAST*SYN_W-1:0] least_term;

  genvar p;
  generate
    for (p = 0; p < `EKT_NLEAST; p = p + 1) begin : g_least
      wire [SYN_W-1:0] term_square;
      wire [GFX_W-1:0] term_x;
      wire [GFZ_W-1:0] term_z;

      ekt_gf_position_rom u_position_rom (
          .position(least_pos[p*POS_W+:POS_W]),
          .pow_bits(term_square)
      );

      ekt_gf5_position_rom u_position_x_rom (
          .position(least_pos[p*POS_W+:GFX_W]),
          .s1_term (term_x)
      );

      ekt_gf4_position_rom u_position_z_rom (
          .position(least_pos[p*POS_W+:GFZ_W]),
          .s1_term (term_z)
      );

      assign least_term[p*SYN_W+:SYN_W] =
          (comp == `EKT_COMP_X) ? {{(SYN_W - GFX_W) {1'b0}}, term_x} :
          (comp == `EKT_COMP_Z) ? {{(SYN_W - GFZ_W) {1'b0}}, term_z} : term_square;
    end
  endgenerate

  always @(posedge clk) begin
    if (start) begin
      cap_comp_reg  <= comp;
      cap_short_reg <= shortening;
      cap_syn_reg   <= {syn_s5, syn_s3, syn_s1};
      cap_term_reg  <= least_term;
    end
  end

  // Pattern 0 flips nothing, so a lone pipeline issues it straight from the
  // inputs
  wire                    issue_direct;
  wire                    issue_valid;
  wire [  `EKT_PAT_W-1:0] issue_pattern;
  wire [      COMP_W-1:0] issue_comp;
  wire [`EKT_SHORT_W-1:0] issue_short;

  assign issue_direct  = (PPC == 1) && start;
  assign issue_valid   = issue_direct || active_reg;
  assign issue_pattern = issue_direct ? {`EKT_PAT_W{1'b0}} : count_reg;
  assign issue_comp    = issue_direct ? comp : cap_comp_reg;
  assign issue_short   = issue_direct ? shortening : cap_short_reg;

  // Pattern fields down the pipeline
  reg     [   STAGES:1] stage_valid_reg;
  reg     [FIELD_W-1:0] field_reg       [1:STAGES];
  integer               stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {STAGES{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-1:1], issue_valid};
    end
  end

  always @(posedge clk) begin
    field_reg[1] <= {issue_pattern, issue_comp, issue_short};
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      field_reg[stage] <= field_reg[stage-1];
    end
  end

  // Per-pattern pipelines, one for each pattern of a cycle
  genvar r;
  genvar g;
  generate
    for (g = 0; g < PPC; g = g + 1) begin : g_pattern
      wire [`EKT_PAT_W-1:0] pattern;

      assign pattern = count_reg + g[`EKT_PAT_W-1:0];

      // Flipped positions into the syndromes
      reg [`EKT_NLEAST-1:0] flip_first;
      reg [`EKT_NLEAST-1:0] flip_second;

      always @(*) begin
        case (pattern)
          4'd1: {flip_second, flip_first} = {5'b00000, 5'b00001};
          4'd2: {flip_second, flip_first} = {5'b00000, 5'b00010};
          4'd3: {flip_second, flip_first} = {5'b00000, 5'b00100};
          4'd4: {flip_second, flip_first} = {5'b00000, 5'b01000};
          4'd5: {flip_second, flip_first} = {5'b00000, 5'b10000};
          4'd6: {flip_second, flip_first} = {5'b00010, 5'b00001};
          4'd7: {flip_second, flip_first} = {5'b00100, 5'b00001};
          4'd8: {flip_second, flip_first} = {5'b01000, 5'b00001};
          4'd9: {flip_second, flip_first} = {5'b10000, 5'b00001};
          4'd10: {flip_second, flip_first} = {5'b00100, 5'b00010};
          4'd11: {flip_second, flip_first} = {5'b01000, 5'b00010};
          4'd12: {flip_second, flip_first} = {5'b10000, 5'b00010};
          4'd13: {flip_second, flip_first} = {5'b01000, 5'b00100};
          4'd14: {flip_second, flip_first} = {5'b10000, 5'b00100};
          4'd15: {flip_second, flip_first} = {5'b10000, 5'b01000};
          default: {flip_second, flip_first} = {5'b00000, 5'b00000};
        endcase
      end

      reg     [SYN_W-1:0] first_term;
      reg     [SYN_W-1:0] second_term;
      wire    [SYN_W-1:0] pattern_syn;
      integer             n;

      always @(*) begin
        first_term  = {SYN_W{1'b0}};
        second_term = {SYN_W{1'b0}};
        for (n = 0; n < `EKT_NLEAST; n = n + 1) begin
          if (flip_first[n]) begin
            first_term = first_term | cap_term_reg[n*SYN_W+:SYN_W];
          end
          if (flip_second[n]) begin
            second_term = second_term | cap_term_reg[n*SYN_W+:SYN_W];
          end
        end
      end

      assign pattern_syn = issue_direct ? {syn_s5, syn_s3, syn_s1} : cap_syn_reg ^ first_term ^ second_term;

      // S1^3 + S3, S1^2 S3 + S5 and S1^5
      wire [GF_W-1:0] z_s1;
      wire [GF_W-1:0] z_s3;
      wire [GF_W-1:0] z_s5;
      wire [GF_W-1:0] s1_pow2;
      wire [GF_W-1:0] s1_pow3;
      wire [GF_W-1:0] s1_pow5;
      wire [GF_W-1:0] s1sq_s3;

      assign z_s1    = pattern_syn[0+:GF_W];
      assign z_s3    = pattern_syn[GF_W+:GF_W];
      assign z_s5    = pattern_syn[2*GF_W+:GF_W];
      assign s1_pow2 = gf_square(z_s1);

      ekt_gf_mul u_mul_cube (
          .a      (s1_pow2),
          .b      (z_s1),
          .product(s1_pow3)
      );

      ekt_gf_mul u_mul_s1sq_s3 (
          .a      (s1_pow2),
          .b      (z_s3),
          .product(s1sq_s3)
      );

      ekt_gf_mul u_mul_pow5 (
          .a      (gf_square(s1_pow2)),
          .b      (z_s1),
          .product(s1_pow5)
      );

      // The inverse of S1 for t = 2 and of Delta for t = 3 is split by the
      // register inside ekt_gf_inv, so its first half closes this stage.
      wire [   GF_W-1:0] delta;
      wire [   GF_W-1:0] inverse;
      reg  [   GF_W-1:0] sigma1_1_reg;
      reg  [   GF_W-1:0] delta1_reg;
      reg  [   GF_W-1:0] numer1_reg;
      reg  [FLAGS_W-1:0] flags1_reg;

      assign delta = s1_pow3 ^ z_s3;

      ekt_gf_inv u_inv (
          .clk        (clk),
          .in_value   ((issue_comp == `EKT_COMP_T2) ? z_s1 : delta),
          .out_inverse(inverse)
      );

      always @(posedge clk) begin
        sigma1_1_reg <= z_s1;
        delta1_reg <= delta;
        numer1_reg <= s1sq_s3 ^ z_s5;
        flags1_reg[FL_S1_ZERO] <= z_s1 == {GF_W{1'b0}};
        flags1_reg[FL_S3_ZERO] <= z_s3 == {GF_W{1'b0}};
        flags1_reg[FL_S5_ZERO] <= z_s5 == {GF_W{1'b0}};
        flags1_reg[FL_S5_MATCH] <= s1_pow5 == z_s5;
        flags1_reg[FL_DELTA_ZERO] <= s1_pow3 == z_s3;
      end

      // sigma2 and sigma3
      wire [ COMP_W-1:0] comp1;
      wire [   GF_W-1:0] sigma2;
      wire [   GF_W-1:0] s1_sigma2;
      reg  [   GF_W-1:0] sigma1_2_reg;
      reg  [   GF_W-1:0] sigma2_2_reg;
      reg  [   GF_W-1:0] sigma3_2_reg;
      reg  [FLAGS_W-1:0] flags2_reg;

      assign comp1 = field_reg[1][FD_COMP_LSB+:COMP_W];

      ekt_gf_mul u_mul_sigma2 (
          .a      ((comp1 == `EKT_COMP_T2) ? delta1_reg : numer1_reg),
          .b      (inverse),
          .product(sigma2)
      );

      ekt_gf_mul u_mul_sigma3 (
          .a      (sigma1_1_reg),
          .b      (sigma2),
          .product(s1_sigma2)
      );

      always @(posedge clk) begin
        sigma1_2_reg <= sigma1_1_reg;
        sigma2_2_reg <= sigma2;
        sigma3_2_reg <= delta1_reg ^ s1_sigma2;
        flags2_reg   <= flags1_reg;
      end

      // Locator kind and normalization
      wire [COMP_W-1:0] comp2;
      reg  [MODE_W-1:0] mode_next;
      wire              s1_zero;
      wire              s3_zero;
      wire              s5_zero;
      wire              s5_match;
      wire              delta_zero;

      assign comp2      = field_reg[2][FD_COMP_LSB+:COMP_W];
      assign s1_zero    = flags2_reg[FL_S1_ZERO];
      assign s3_zero    = flags2_reg[FL_S3_ZERO];
      assign s5_zero    = flags2_reg[FL_S5_ZERO];
      assign s5_match   = flags2_reg[FL_S5_MATCH];
      assign delta_zero = flags2_reg[FL_DELTA_ZERO];

      always @(*) begin
        mode_next = MODE_FAIL;
        case (comp2)
          `EKT_COMP_T1, `EKT_COMP_X, `EKT_COMP_Z: begin
            mode_next = s1_zero ? MODE_NONE : MODE_SINGLE;
          end
          `EKT_COMP_T2: begin
            if (s1_zero) begin
              mode_next = s3_zero ? MODE_NONE : MODE_FAIL;
            end else begin
              mode_next = delta_zero ? MODE_SINGLE : MODE_QUAD;
            end
          end
          `EKT_COMP_T3: begin
            if (delta_zero) begin
              if (s1_zero && s3_zero && s5_zero) begin
                mode_next = MODE_NONE;
              end else if (!s1_zero && s5_match) begin
                mode_next = MODE_SINGLE;
              end
            end else if (sigma3_2_reg != {GF_W{1'b0}}) begin
              mode_next = MODE_CUBIC;
            end else if (sigma2_2_reg != {GF_W{1'b0}}) begin
              mode_next = MODE_QUAD;
            end
          end
          default: begin
            mode_next = MODE_FAIL;
          end
        endcase
      end

      // Cubic: z = sqrt(p) v + sigma1 gives v^3 + v + q / p^(3/2) with
      // p = sigma1^2 + sigma2 and q = sigma1 sigma2 + sigma3.
      // Quadratic: z = sigma1 u gives u^2 + u + sigma2 / sigma1^2.
      wire [GF_W-1:0] s1sq;
      wire [GF_W-1:0] cubic_p;
      wire [GF_W-1:0] cubic_root_p;
      wire [GF_W-1:0] cubic_p32;
      wire [GF_W-1:0] s1_s2;
      wire            is_cubic;
      wire [GF_W-1:0] divisor;
      wire [GF_W-1:0] dividend;

      assign s1sq         = gf_square(sigma1_2_reg);
      assign cubic_p      = s1sq ^ sigma2_2_reg;
      assign cubic_root_p = gf_sqrt(cubic_p);
      assign is_cubic     = mode_next == MODE_CUBIC;

      ekt_gf_mul u_mul_p32 (
          .a      (cubic_p),
          .b      (cubic_root_p),
          .product(cubic_p32)
      );

      ekt_gf_mul u_mul_q (
          .a      (sigma1_2_reg),
          .b      (sigma2_2_reg),
          .product(s1_s2)
      );

      assign divisor  = is_cubic ? cubic_p32 : s1sq;
      assign dividend = is_cubic ? s1_s2 ^ sigma3_2_reg : sigma2_2_reg;

      // Position of the one root of a small field, n - 2 - log S1
      wire [GFX_W-1:0] log_x;
      wire [GFZ_W-1:0] log_z;
      reg              small3_reg;
      reg  [POS_W-1:0] small_pos3_reg;

      ekt_gf5_log_rom u_log_x (
          .element  (sigma1_2_reg[GFX_W-1:0]),
          .log_value(log_x)
      );

      ekt_gf4_log_rom u_log_z (
          .element  (sigma1_2_reg[GFZ_W-1:0]),
          .log_value(log_z)
      );

      always @(posedge clk) begin
        small3_reg <= (comp2 == `EKT_COMP_X) || (comp2 == `EKT_COMP_Z);
        if (comp2 == `EKT_COMP_Z) begin
          small_pos3_reg <= LAST_Z[POS_W-1:0] - {{(POS_W - GFZ_W) {1'b0}}, log_z};
        end else begin
          small_pos3_reg <= LAST_X[POS_W-1:0] - {{(POS_W - GFX_W) {1'b0}}, log_x};
        end
      end

      // log c modulo 127
      wire [  GF_W-1:0] log_divisor;
      wire [  GF_W-1:0] log_dividend;
      wire [    GF_W:0] log_diff;
      reg  [MODE_W-1:0] mode3_reg;
      reg  [  GF_W-1:0] log_c3_reg;
      reg               degenerate3_reg;
      reg  [  GF_W-1:0] scale3_reg;
      reg  [  GF_W-1:0] shift3_reg;

      ekt_gf_log_rom u_log_divisor (
          .element  (divisor),
          .log_value(log_divisor)
      );

      ekt_gf_log_rom u_log_dividend (
          .element  (dividend),
          .log_value(log_dividend)
      );

      assign log_diff = {1'b0, log_dividend} - {1'b0, log_divisor};

      always @(posedge clk) begin
        mode3_reg       <= mode_next;
        log_c3_reg      <= log_diff[GF_W] ? log_diff[GF_W-1:0] - 1'b1 : log_diff[GF_W-1:0];
        // A cubic with p = 0 has one root and with q = 0 a double root, so both fail here
        degenerate3_reg <= (divisor == {GF_W{1'b0}}) || (dividend == {GF_W{1'b0}});
        scale3_reg      <= is_cubic ? cubic_root_p : sigma1_2_reg;
        shift3_reg      <= is_cubic ? sigma1_2_reg : {GF_W{1'b0}};
      end

      // Normalized roots from the solution tables
      wire [3*GF_W:0] cubic_entry;
      wire [GF_W:0] quad_entry;
      reg [3*GF_W-1:0] roots;
      reg found;
      reg [1:0] nerr;

      ekt_gf_cubic_rom u_cubic_rom (
          .log_c(log_c3_reg),
          .entry(cubic_entry)
      );

      ekt_gf_quadratic_rom u_quad_rom (
          .log_c(log_c3_reg),
          .entry(quad_entry)
      );

      always @(*) begin
        roots = {3 * GF_W{1'b0}};
        found = 1'b0;
        nerr  = 2'd0;
        case (mode3_reg)
          MODE_NONE: begin
            found = 1'b1;
          end
          MODE_SINGLE: begin
            roots[0+:GF_W] = {{(GF_W - 1) {1'b0}}, 1'b1};
            found = 1'b1;
            nerr = 2'd1;
          end
          MODE_QUAD: begin
            roots[0+:GF_W] = quad_entry[GF_W-1:0];
            roots[GF_W+:GF_W] = quad_entry[GF_W-1:0] ^ {{(GF_W - 1) {1'b0}}, 1'b1};
            found = quad_entry[GF_W] && !degenerate3_reg;
            nerr = 2'd2;
          end
          MODE_CUBIC: begin
            roots = cubic_entry[3*GF_W-1:0];
            found = cubic_entry[3*GF_W] && !degenerate3_reg;
            nerr  = 2'd3;
          end
          default: begin
            found = 1'b0;
          end
        endcase
      end

      // Locators, then positions
      wire [ 3*GF_W-1:0] locators;
      wire [3*POS_W-1:0] rom_positions;
      wire [3*POS_W-1:0] positions;

      for (r = 0; r < `EKT_NCOMP; r = r + 1) begin : g_root
        wire [GF_W-1:0] scaled;

        ekt_gf_mul u_mul_scale (
            .a      (scale3_reg),
            .b      (roots[r*GF_W+:GF_W]),
            .product(scaled)
        );

        assign locators[r*GF_W+:GF_W] = scaled ^ shift3_reg;

        ekt_gf_locator_rom u_locator_rom (
            .locator (locators[r*GF_W+:GF_W]),
            .position(rom_positions[r*POS_W+:POS_W])
        );
      end

      assign positions = small3_reg ? {rom_positions[POS_W+:2*POS_W], small_pos3_reg} : rom_positions;

      // Shortened roots and the result
      wire [`EKT_SHORT_W-1:0] short3;
      reg [`EKT_NCOMP-1:0] located;
      reg [`EKT_NCOMP-1:0] in_shortened;
      integer e;

      assign short3 = field_reg[3][FD_SHORT_LSB+:`EKT_SHORT_W];

      always @(*) begin
        for (e = 0; e < `EKT_NCOMP; e = e + 1) begin
          located[e] = e < nerr;
          in_shortened[e] = located[e] && (positions[e*POS_W+:POS_W] < {1'b0, short3});
        end
      end

      reg                   ok4_reg;
      reg     [        1:0] nerr4_reg;
      reg     [3*POS_W-1:0] err4_reg;
      wire                  ok_next;
      integer               f;

      assign ok_next = found && (in_shortened == {`EKT_NCOMP{1'b0}});

      always @(posedge clk) begin
        ok4_reg   <= ok_next;
        nerr4_reg <= ok_next ? nerr : 2'd0;
        for (f = 0; f < `EKT_NCOMP; f = f + 1) begin
          err4_reg[f*POS_W+:POS_W] <= (ok_next && located[f]) ? positions[f*POS_W+:POS_W] : {POS_W{1'b0}};
        end
      end

      assign cand_ok[g] = ok4_reg;
      assign cand_nerr[2*g+:2] = nerr4_reg;
      assign cand_err[g*NERR_W+:NERR_W] = err4_reg;
    end
  endgenerate

  assign cand_valid   = stage_valid_reg[STAGES];
  assign cand_pattern = field_reg[STAGES][FD_PAT_LSB+:`EKT_PAT_W];

endmodule
