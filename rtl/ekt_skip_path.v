// Write-back values of skipped words
`include "ekt_defs.vh"

module ekt_skip_path (
    clk,
    rst_n,
    word_valid,
    word_first,
    skip_mask,
    whole_mask,
    short_mask,
    skip_mag,
    word_y,
    word_dold,
    skip_v,
    skip_d,
    skip_changed
);

  parameter integer MPAR = 8;
  parameter integer LLR_WIDTH = 5;

  `include "ekt_params.vh"

  localparam integer SAMPLES = MPAR * MPAR;

  input wire clk;
  input wire rst_n;
  input wire word_valid;
  input wire word_first;
  input wire [MPAR-1:0] skip_mask;
  input wire [MPAR-1:0] whole_mask;
  input wire [MPAR-1:0] short_mask;
  input wire [V_W-1:0] skip_mag;
  input wire [SAMPLES-1:0] word_y;
  input wire [SAMPLES-1:0] word_dold;
  output wire [SAMPLES*V_W-1:0] skip_v;
  output wire [SAMPLES-1:0] skip_d;
  output wire [MPAR-1:0] skip_changed;

  wire [ V_W-1:0] negative_mag;
  reg  [MPAR-1:0] changed_acc_reg;
  wire [MPAR-1:0] changed_word;

  assign negative_mag = -skip_mag;

  genvar lane;
  genvar k;
  generate
    for (lane = 0; lane < MPAR; lane = lane + 1) begin : g_lane
      wire [MPAR-1:0] lane_d;

      for (k = 0; k < MPAR; k = k + 1) begin : g_sample
        localparam integer S = lane * MPAR + k;
        wire zero;

        // Shortened positions stay at V = 0, D = 0
        assign zero = whole_mask[lane] || short_mask[k];
        assign lane_d[k] = !zero && word_y[S];
        assign skip_d[S] = lane_d[k];
        assign skip_v[S*V_W+:V_W] = zero ? {V_W{1'b0}} : (word_y[S] ? negative_mag : skip_mag);
      end

      assign changed_word[lane] = |(lane_d ^ word_dold[lane*MPAR+:MPAR]);
    end
  endgenerate

  // Changed flag over the band, including the current word
  always @(posedge clk) begin
    if (!rst_n) begin
      changed_acc_reg <= {MPAR{1'b0}};
    end else if (word_valid) begin
      changed_acc_reg <= skip_changed;
    end
  end

  assign skip_changed = (word_first ? {MPAR{1'b0}} : changed_acc_reg) | (changed_word & skip_mask);

endmodule
