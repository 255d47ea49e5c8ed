// We take MPAR samples of R' a cycle and accumulate S1, S3, S5, the parity of
// the hard decisions and the smallest |R'| over the words of a band. Only the
// samples set in in_mask count, and the component picks the field of the
// syndrome terms (GF(2^7), or GF(2^5) and GF(2^4) with S1 alone for the
// three-dimensional lines). Three register stages (syndrome terms, partial
// minimum, accumulate) keep each stage to one small table and an XOR or
// compare tree, and a new band can start in the cycle after the previous
// in_last.
`include "ekt_defs.vh"

module ekt_word_check (
    clk,
    rst_n,
    in_valid,
    in_first,
    in_last,
    in_comp,
    in_mask,
    in_rp,
    out_valid,
    out_s1,
    out_s3,
    out_s5,
    out_parity,
    out_minmag
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer SAMPLE_BITS = $clog2(MPAR);
  localparam integer SYN_W = 3 * `EKT_GF_W;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_first;
  input wire in_last;
  input wire [`EKT_COMP_W-1:0] in_comp;
  input wire [MPAR-1:0] in_mask;
  input wire [MPAR*RP_W-1:0] in_rp;
  output wire out_valid;
  output wire [`EKT_GF_W-1:0] out_s1;
  output wire [`EKT_GF_W-1:0] out_s3;
  output wire [`EKT_GF_W-1:0] out_s5;
  output wire out_parity;
  output wire [MAG_W-1:0] out_minmag;

  // Word position within the band. The base moves on by m after a cycle
  // whose last sample is valid, so a Z line's one sample a cycle gets
  // position z.
  reg  [TILE_W-1:0] word_count_reg;
  wire [TILE_W-1:0] word_index;

  assign word_index = in_first ? {TILE_W{1'b0}} : word_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_count_reg <= {TILE_W{1'b0}};
    end else if (in_valid) begin
      word_count_reg <= word_index + {{(TILE_W - 1) {1'b0}}, in_mask[MPAR-1]};
    end
  end

  // Position tables, one set per sample
  wire [MPAR*SYN_W-1:0] pow_bus;
  wire [MPAR*`EKT_GF3_W-1:0] term_x_bus;
  wire [MPAR*`EKT_GFZ_W-1:0] term_z_bus;

  genvar k;
  generate
    for (k = 0; k < MPAR; k = k + 1) begin : g_sample
      localparam integer SAMPLE = k;
      wire [`EKT_POS_W-1:0] position;

      assign position = {word_index, SAMPLE[SAMPLE_BITS-1:0]};

      ekt_gf_position_rom u_position_rom (
          .position(position),
          .pow_bits(pow_bus[k*SYN_W+:SYN_W])
      );

      ekt_gf5_position_rom u_position_x_rom (
          .position(position[`EKT_GF3_W-1:0]),
          .s1_term (term_x_bus[k*`EKT_GF3_W+:`EKT_GF3_W])
      );

      ekt_gf4_position_rom u_position_z_rom (
          .position(position[`EKT_GFZ_W-1:0]),
          .s1_term (term_z_bus[k*`EKT_GFZ_W+:`EKT_GFZ_W])
      );
    end
  endgenerate

  // Stage 1: syndrome terms of the word
  wire                comp_x;
  wire                comp_z;
  reg     [SYN_W-1:0] term;
  reg     [SYN_W-1:0] term_next;
  reg                 parity_next;
  reg                 one;
  integer             i;

  assign comp_x = in_comp == `EKT_COMP_X;
  assign comp_z = in_comp == `EKT_COMP_Z;

  always @(*) begin
    term_next   = {SYN_W{1'b0}};
    parity_next = 1'b0;
    for (i = 0; i < MPAR; i = i + 1) begin
      one = in_mask[i] & in_rp[i*RP_W+RP_W-1];
      if (comp_x) begin
        term = {{(SYN_W - `EKT_GF3_W) {1'b0}}, term_x_bus[i*`EKT_GF3_W+:`EKT_GF3_W]};
      end else if (comp_z) begin
        term = {{(SYN_W - `EKT_GFZ_W) {1'b0}}, term_z_bus[i*`EKT_GFZ_W+:`EKT_GFZ_W]};
      end else begin
        term = pow_bus[i*SYN_W+:SYN_W];
      end
      if (one) begin
        term_next = term_next ^ term;
      end
      parity_next = parity_next ^ one;
    end
  end

  reg                 valid1_reg;
  reg                 first1_reg;
  reg                 last1_reg;
  reg [    SYN_W-1:0] term1_reg;
  reg                 parity1_reg;
  reg [MPAR*RP_W-1:0] rp1_reg;
  reg [     MPAR-1:0] mask1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    first1_reg  <= in_first;
    last1_reg   <= in_last;
    term1_reg   <= term_next;
    parity1_reg <= parity_next;
    rp1_reg     <= in_rp;
    mask1_reg   <= in_mask;
  end

  // Stage 2: magnitudes reduced to two halves, invalid samples at the top
  reg     [MAG_W-1:0] level  [0:MPAR-1];
  reg     [ RP_W-1:0] sample;
  integer             width;
  integer             j;

  always @(*) begin
    for (j = 0; j < MPAR; j = j + 1) begin
      sample   = rp1_reg[j*RP_W+:RP_W];
      level[j] = sample[RP_W-1] ? ~sample[MAG_W-1:0] + 1'b1 : sample[MAG_W-1:0];
      if (!mask1_reg[j]) begin
        level[j] = {MAG_W{1'b1}};
      end
    end
    for (width = MPAR >> 1; width >= 2; width = width >> 1) begin
      for (j = 0; j < width; j = j + 1) begin
        level[j] = (level[2*j+1] < level[2*j]) ? level[2*j+1] : level[2*j];
      end
    end
  end

  reg             valid2_reg;
  reg             first2_reg;
  reg             last2_reg;
  reg [SYN_W-1:0] term2_reg;
  reg             parity2_reg;
  reg [MAG_W-1:0] min_low2_reg;
  reg [MAG_W-1:0] min_high2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid2_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
    end
  end

  always @(posedge clk) begin
    first2_reg    <= first1_reg;
    last2_reg     <= last1_reg;
    term2_reg     <= term1_reg;
    parity2_reg   <= parity1_reg;
    min_low2_reg  <= level[0];
    min_high2_reg <= level[1];
  end

  // Stage 3: band accumulators
  wire [MAG_W-1:0] word_min;
  reg              done_reg;
  reg  [SYN_W-1:0] syn_acc_reg;
  reg              parity_acc_reg;
  reg  [MAG_W-1:0] min_acc_reg;

  assign word_min = (min_high2_reg < min_low2_reg) ? min_high2_reg : min_low2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= valid2_reg && last2_reg;
    end
  end

  always @(posedge clk) begin
    if (valid2_reg) begin
      if (first2_reg) begin
        syn_acc_reg    <= term2_reg;
        parity_acc_reg <= parity2_reg;
        min_acc_reg    <= word_min;
      end else begin
        syn_acc_reg    <= syn_acc_reg ^ term2_reg;
        parity_acc_reg <= parity_acc_reg ^ parity2_reg;
        if (word_min < min_acc_reg) begin
          min_acc_reg <= word_min;
        end
      end
    end
  end

  assign out_valid  = done_reg;
  assign out_s1     = syn_acc_reg[0+:`EKT_GF_W];
  assign out_s3     = syn_acc_reg[`EKT_GF_W+:`EKT_GF_W];
  assign out_s5     = syn_acc_reg[2*`EKT_GF_W+:`EKT_GF_W];
  assign out_parity = parity_acc_reg;
  assign out_minmag = min_acc_reg;

endmodule
