// Skip release time, skip value magnitude and skip statistics of iteration control
`include "ekt_defs.vh"

module ekt_iteration_control_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    skip_valid,
    check_any,
    check_valid,
    check_first,
    skip_lane,
    check_comp,
    check_whole,
    check_short,
    check_coef,
    check_adapt,
    check_beta,
    check_ctx,
    check_seq,
    skip_mag,
    skip_stat_valid,
    skip_stat_ctx,
    skip_stat_seq,
    skip_stat_count
);

  `include "ekt_params.vh"

  localparam integer SHORT_W = `EKT_SHORT_W;
  localparam integer COEF_W = `EKT_COEF_W;
  localparam integer SEQ_W = `EKT_SEQ_W;

  input wire clk;
  input wire rst_n;
  input wire skip_valid;
  input wire check_any;
  input wire check_valid;
  input wire check_first;
  input wire [MPAR-1:0] skip_lane;
  input wire [`EKT_COMP_W-1:0] check_comp;
  input wire [MPAR-1:0] check_whole;
  input wire [SHORT_W-1:0] check_short;
  input wire [COEF_W-1:0] check_coef;
  input wire check_adapt;
  input wire [BETA_W-1:0] check_beta;
  input wire check_ctx;
  input wire [SEQ_W-1:0] check_seq;
  input wire [V_W-1:0] skip_mag;
  input wire skip_stat_valid;
  input wire skip_stat_ctx;
  input wire [SEQ_W-1:0] skip_stat_seq;
  input wire [NB_W-1:0] skip_stat_count;

  // Magnitude scaled by A / 128, rounded half up and saturated at VMAX
  function automatic int coef_scale(input int coef, input int magnitude, output bit saturated);
    int product;
    product   = (coef * magnitude + 64) >> 7;
    saturated = product > VMAX;
    return saturated ? VMAX : product;
  endfunction

  int   scaled;
  int   count;
  bit   saturated;
  logic saturated_skip;

  always_comb begin
    int open_words;
    int length;
    scaled = coef_scale(int'(check_coef), int'(check_beta), saturated);
    open_words = 0;
    for (int lane = 0; lane < MPAR; lane++) begin
      if (skip_lane[lane] && !check_whole[lane]) open_words++;
    end
    length = (check_comp == `EKT_COMP_Z) ? `EKT_NZ : (check_comp == `EKT_COMP_X) ? `EKT_N3 : `EKT_N;
    count = check_adapt ? open_words * (length - int'(check_short)) : 0;
    saturated_skip = saturated && ((skip_lane & ~check_whole) != '0);
  end

  // Every skip decision leaves at the time a band of BAND_READS words has
  // its word-check result, whatever the band's length, with a result of its
  // own. Results wait for their release in one entry, or in two where bands
  // start more often than every BAND_READS cycles (m = 16).
  localparam int RELEASE_DELAY = BAND_READS - 1 + WCHK_LAT;
  localparam int HOLD_ENTRIES = (BAND_READS > BAND_CYCLES) ? 2 : 1;

  function automatic int band_reads(logic [`EKT_COMP_W-1:0] comp);
    return (comp == `EKT_COMP_Z) ? `EKT_NZ : (comp == `EKT_COMP_X) ? TILES3 : TILES;
  endfunction

  longint cycle;
  longint first_time[$];
  logic release_expected;
  int results_held;

  assign release_expected = (first_time.size() != 0) && (cycle - first_time[0] == RELEASE_DELAY);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      first_time.delete();
      results_held <= 0;
    end else begin
      cycle <= cycle + 1;
      if (release_expected) void'(first_time.pop_front());
      if (check_valid && check_first) first_time.push_back(cycle);
      results_held <= results_held + int'(check_any) - int'(skip_valid);
    end
  end

  a_skip_release :
  assert property (@(posedge clk) disable iff (!rst_n) skip_valid == release_expected)
  else $error("iteration control: skip decision off the release time of the band's first word");

  a_skip_result :
  assert property (@(posedge clk) disable iff (!rst_n) skip_valid |-> check_any || results_held != 0)
  else $error("iteration control: skip decision with no word-check result");

  // No held result is overwritten before its release
  a_result_once :
  assert property (@(posedge clk) disable iff (!rst_n) check_any |-> results_held < HOLD_ENTRIES)
  else
    $error(
        "iteration control: word-check result arrives with %0d results held in %0d entries",
        results_held,
        HOLD_ENTRIES
    );

  // A band of BAND_READS words has its result exactly at the release
  a_longest_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_valid && band_reads(check_comp) == BAND_READS |-> check_any);

  generate
    if (HOLD_ENTRIES == 2) begin : g_two_entries
      c_two_results_held :
      cover property (@(posedge clk) disable iff (!rst_n)
          check_any && results_held == 1 && !skip_valid);
    end
  endgenerate

  c_result_held :
  cover property (@(posedge clk) disable iff (!rst_n) skip_valid && !check_any);

  // The magnitude of V = beta pm(y) scaled by A, as for a decoded word, in
  // the cycle after the mask
  int scaled_reg;

  always_ff @(posedge clk) begin
    if (skip_valid) scaled_reg <= scaled;
  end

  a_skip_mag_saturated :
  assert property (@(posedge clk) disable iff (!rst_n) skip_valid |=> int'(skip_mag) == scaled_reg)
  else $error("iteration control: skip magnitude %0d, expected %0d", skip_mag, scaled_reg);

  // Each band reports its beta positions two cycles after its mask, with its tag
  a_skip_stat :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_valid |-> ##2 skip_stat_valid && int'(skip_stat_count) == $past(
      count, 2
  ) && skip_stat_ctx == $past(
      check_ctx, 2
  ) && skip_stat_seq == $past(
      check_seq, 2
  ))
  else $error("iteration control: skip statistics %0d, expected %0d", skip_stat_count, $past(count, 2));

  a_skip_stat_valid :
  assert property (@(posedge clk) disable iff (!rst_n) skip_stat_valid |-> $past(skip_valid, 2));

  c_skip_v_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) skip_valid && saturated_skip);

  c_skip_counted :
  cover property (@(posedge clk) disable iff (!rst_n) skip_valid && count != 0);

endmodule

bind ekt_iteration_control ekt_iteration_control_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_iteration_control_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .skip_valid     (release_now),
    .check_any      (check_any),
    .check_valid    (check_valid),
    .check_first    (check_first),
    .skip_lane      (skip_lane),
    .check_comp     (check_comp),
    .check_whole    (check_whole),
    .check_short    (check_short),
    .check_coef     (check_coef),
    .check_adapt    (check_adapt),
    .check_beta     (check_beta),
    .check_ctx      (check_ctx),
    .check_seq      (check_seq),
    .skip_mag       (skip_mag),
    .skip_stat_valid(skip_stat_valid),
    .skip_stat_ctx  (skip_stat_ctx),
    .skip_stat_seq  (skip_stat_seq),
    .skip_stat_count(skip_stat_count)
);
