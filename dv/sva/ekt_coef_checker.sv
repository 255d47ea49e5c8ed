// Effective coefficient updates of ekt_alpha_adapt, checked and handed to the top-level scoreboard
`include "ekt_defs.vh"

module ekt_coef_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    slot_desc,
    take,
    take_ctx,
    take_slot,
    dec_valid,
    dec_ctx,
    dec_stop,
    dec_half,
    coef,
    coef_update,
    coef_update_ctx,
    coef_update_seq,
    coef_update_half,
    coef_update_value
);

  `include "ekt_params.vh"

  localparam integer NSLOT = `EKT_NSLOT;
  localparam integer SEQ_W = `EKT_SEQ_W;
  localparam integer HALF_W = `EKT_HALF_W;
  localparam integer COEF_W = `EKT_COEF_W;
  localparam integer ALPHA_W = `EKT_ALPHA_W;

  // A context may take its next frame this soon after a stop
  localparam integer QUICK_TAKE = 8;

  input wire clk;
  input wire rst_n;
  input wire [NSLOT*DESC_W-1:0] slot_desc;
  input wire take;
  input wire take_ctx;
  input wire [`EKT_SLOT_IDX_W-1:0] take_slot;
  input wire dec_valid;
  input wire dec_ctx;
  input wire dec_stop;
  input wire [HALF_W-1:0] dec_half;
  input wire [2*COEF_W-1:0] coef;
  input wire coef_update;
  input wire coef_update_ctx;
  input wire [SEQ_W-1:0] coef_update_seq;
  input wire [HALF_W-1:0] coef_update_half;
  input wire [COEF_W-1:0] coef_update_value;

  string unit;
  string keys [2];

  initial begin
    unit = $sformatf("%m");
    keys[0] = {unit, ".0"};
    keys[1] = {unit, ".1"};
  end

  // Frame taken by each context
  logic [1:0] active_reg;
  logic [1:0] adapt_reg;
  logic [SEQ_W-1:0] seq_reg[2];
  logic [`EKT_SLOT_IDX_W-1:0] slot_reg[2];
  logic [HALF_W-1:0] count_reg[2];
  logic [1:0] continued_reg;
  logic [1:0] stopped_reg;
  logic [COEF_W-1:0] value_reg[2];
  logic [1:0] value_known_reg;
  int stop_age_reg[2];

  // The same as seen in this cycle, a take of this cycle included
  logic [1:0] taken_now;
  logic [1:0] active_now;
  logic [SEQ_W-1:0] seq_now[2];
  logic [`EKT_SLOT_IDX_W-1:0] slot_now[2];
  logic [HALF_W-1:0] count_now[2];
  logic [1:0] continued_now;
  logic [1:0] stopped_now;

  logic [SEQ_W-1:0] take_seq;
  logic take_adapt;

  assign take_seq   = slot_desc[take_slot*DESC_W+DS_SEQ_LSB+:SEQ_W];
  assign take_adapt = slot_desc[take_slot*DESC_W+DS_PROFILE_LSB+PF_ADAPT_BIT];

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      taken_now[c] = take && (take_ctx == c[0]);
      active_now[c] = active_reg[c] || taken_now[c];
      seq_now[c] = taken_now[c] ? take_seq : seq_reg[c];
      slot_now[c] = taken_now[c] ? take_slot : slot_reg[c];
      count_now[c] = taken_now[c] ? '0 : count_reg[c];
      continued_now[c] = !taken_now[c] && (continued_reg[c] ||
                                           dec_valid && dec_ctx == c[0] && !dec_stop);
      stopped_now[c] = !taken_now[c] && stopped_reg[c];
    end
  end

  // 8 x alpha[a] of the context's frame, with a = h + 1 and 16 at h = 16
  function automatic int table_coef(logic [`EKT_SLOT_IDX_W-1:0] slot, int half);
    int a = (half >= 16) ? 16 : half + 1;
    return 8 * int'(slot_desc[slot*DESC_W+DS_PROFILE_LSB+PF_ALPHA_LSB+(a-1)*ALPHA_W+:ALPHA_W]);
  endfunction

  logic update_ctx;
  logic update_adapt;
  int   update_table;

  assign update_ctx   = coef_update_ctx;
  assign update_adapt = taken_now[update_ctx] ? take_adapt : adapt_reg[update_ctx];
  assign update_table = table_coef(slot_now[update_ctx], int'(coef_update_half));

  // The other context holds no frame that is still decoding
  logic other_idle;

  assign other_idle = !active_now[!update_ctx] || stopped_now[!update_ctx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= '0;
      adapt_reg <= '0;
      continued_reg <= '0;
      stopped_reg <= '0;
      value_known_reg <= '0;
      for (int c = 0; c < 2; c++) begin
        seq_reg[c] <= '0;
        slot_reg[c] <= '0;
        count_reg[c] <= '0;
        value_reg[c] <= '0;
        stop_age_reg[c] <= QUICK_TAKE + 1;
      end
    end else begin
      for (int c = 0; c < 2; c++) begin
        active_reg[c] <= active_now[c];
        seq_reg[c] <= seq_now[c];
        slot_reg[c] <= slot_now[c];
        count_reg[c] <= count_now[c];
        continued_reg[c] <= continued_now[c];
        stopped_reg[c] <= stopped_now[c];
        if (stop_age_reg[c] <= QUICK_TAKE) stop_age_reg[c] <= stop_age_reg[c] + 1;
        if (taken_now[c]) adapt_reg[c] <= take_adapt;
        if (dec_valid && dec_ctx == c[0] && dec_stop) begin
          stopped_reg[c]  <= 1'b1;
          stop_age_reg[c] <= 0;
        end
        if (coef_update && coef_update_ctx == c[0]) begin
          count_reg[c] <= count_now[c] + 1'b1;
          continued_reg[c] <= 1'b0;
          value_reg[c] <= coef_update_value;
          value_known_reg[c] <= 1'b1;
        end
      end
    end
  end

  // Hand-over to the scoreboard
  always @(posedge clk) begin
    if (rst_n && ekt_coef_pkg::collect) begin
      if (coef_update) begin
        ekt_coef_pkg::ekt_coef_update_t record;
        record.unit  = unit;
        record.ctx   = int'(coef_update_ctx);
        record.seq   = int'(coef_update_seq);
        record.half  = int'(coef_update_half);
        record.value = int'(coef_update_value);
        ekt_coef_pkg::updates.push_back(record);
      end
      if (coef_update && coef_update_half != 1 && update_adapt && other_idle)
        ekt_coef_pkg::covers.push_back("adapt_update_context_alone");
      for (int c = 0; c < 2; c++) begin
        if (taken_now[c] && !take_adapt && adapt_reg[c] && stopped_reg[c] &&
            stop_age_reg[c] <= QUICK_TAKE)
          ekt_coef_pkg::covers.push_back("adapt_stop_then_table_take");
        ekt_coef_pkg::dividing[keys[c]] = continued_reg[c] && adapt_reg[c] && !stopped_reg[c];
      end
    end
  end

  // An update belongs to the frame that its context took last, counts up
  // from 1 at the take, and follows a continue decision from h = 2 on
  a_update_active :
  assert property (@(posedge clk) disable iff (!rst_n) coef_update |-> active_now[coef_update_ctx])
  else $error("coef_update of context %0d with no frame taken", coef_update_ctx);

  a_update_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_update |-> coef_update_seq == seq_now[coef_update_ctx])
  else
    $error(
        "coef_update of context %0d names frame %0d, but the context took frame %0d",
        coef_update_ctx,
        coef_update_seq,
        seq_now[coef_update_ctx]
    );

  a_update_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_update |-> coef_update_half == count_now[coef_update_ctx] + 1'b1)
  else
    $error(
        "coef_update of frame %0d for half-iteration %0d after %0d updates",
        coef_update_seq,
        coef_update_half,
        count_now[coef_update_ctx]
    );

  a_update_after_continue :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_update && coef_update_half != 1 |-> continued_now[coef_update_ctx] &&
      !stopped_now[coef_update_ctx])
  else
    $error(
        "coef_update of frame %0d for half-iteration %0d with no continue decision",
        coef_update_seq,
        coef_update_half
    );

  // h = 1 always, and every h of a table frame, takes 8 x alpha[a]
  a_update_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_update && (coef_update_half == 1 || !update_adapt) |->
      int'(coef_update_value) == update_table)
  else
    $error(
        "coef_update of frame %0d, half-iteration %0d, ADAPT %0d: A %0d, 8 x alpha gives %0d",
        coef_update_seq,
        coef_update_half,
        update_adapt,
        coef_update_value,
        update_table
    );

  // A decision of half-iteration h comes after exactly h updates
  a_decision_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> active_reg[dec_ctx] && count_reg[dec_ctx] == dec_half)
  else
    $error(
        "decision of context %0d after half-iteration %0d with %0d coef updates",
        dec_ctx,
        dec_half,
        count_reg[dec_ctx]
    );

  // A context's coefficient moves only with its updates
  for (genvar c = 0; c < 2; c++) begin : g_held
    a_coef_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        value_known_reg[c] && !(coef_update && coef_update_ctx == c) |->
        coef[c*COEF_W+:COEF_W] == value_reg[c])
    else
      $error(
          "coef of context %0d is %0d without an update, last update %0d",
          c,
          coef[c*COEF_W+:COEF_W],
          value_reg[c]
      );
  end

  c_adapt_update :
  cover property (@(posedge clk) disable iff (!rst_n)
      coef_update && coef_update_half != 1 && update_adapt);

  c_coef_clamp :
  cover property (@(posedge clk) disable iff (!rst_n)
      coef_update && update_adapt && coef_update_value == `EKT_COEF_MAX);

  c_stop_then_table_take :
  cover property (@(posedge clk) disable iff (!rst_n)
      take && !take_adapt && adapt_reg[take_ctx] && stopped_reg[take_ctx] &&
      stop_age_reg[take_ctx] <= QUICK_TAKE);

endmodule

bind ekt_alpha_adapt ekt_coef_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_coef_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .slot_desc        (slot_desc),
    .take             (take),
    .take_ctx         (take_ctx),
    .take_slot        (take_slot),
    .dec_valid        (dec_valid),
    .dec_ctx          (dec_ctx),
    .dec_stop         (dec_stop),
    .dec_half         (dec_half),
    .coef             (coef),
    .coef_update      (coef_update),
    .coef_update_ctx  (coef_update_ctx),
    .coef_update_seq  (coef_update_seq),
    .coef_update_half (coef_update_half),
    .coef_update_value(coef_update_value)
);
