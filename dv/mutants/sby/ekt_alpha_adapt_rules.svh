// Row 61: engine rules and helper invariants, included into the generated miter

// Decisions of an engine come at least this many cycles apart. A pass
// lasts 16 bands or more of at least 16 cycles, so the engine gives 240
// or more. A result of the unit leaves at most 16 cycles after its
// decision.
localparam integer SPACING = 17;
localparam integer SINCE_W = 5;

// Contexts that hold a frame, and cycles since the last decision
reg [1:0] holding_reg;
reg [SINCE_W-1:0] since_reg;

always @(posedge clk) begin
  if (!rst_n) begin
    holding_reg <= 2'b00;
    since_reg   <= SPACING;
  end else begin
    if (dec_valid && dec_stop) holding_reg[dec_ctx] <= 1'b0;
    if (take) holding_reg[take_ctx] <= 1'b1;
    if (dec_valid) since_reg <= 1;
    else if (since_reg < SPACING) since_reg <= since_reg + 1'b1;
  end
end

// The sequencer takes a frame only into a context that holds none, and
// iteration control decides only for a context that holds one. A decision
// can still arrive in the first cycle of a reset, from the register that
// the reset has not yet cleared.
always @(*) begin
  if (started_reg) begin
    if (take) assume (!holding_reg[take_ctx]);
    if (dec_valid) assume (holding_reg[dec_ctx] && since_reg >= SPACING);
  end
end

// Helper invariants for the induction
wire [1:0] gold_active = gold.ctx_active_reg;
wire [1:0] gate_active = gate.u_unit.ctx_active_reg;
wire [1:0] wait_bits = gold.wait_reg;
wire [3:0] divide_count = gold.u_divide.count_reg;
wire pend_ctx = gold.pend_ctx_reg;
wire held_valid = gold.held_valid_reg;
wire in_flight = (wait_bits != 2'b00) || gold.snap_valid_reg || gold.product_valid_reg
    || gold.estimate_valid_reg || (divide_count != 4'd0) || gold.u_divide.done_reg
    || gold.table_valid_reg || held_valid;

always @(*) begin
  if (started_reg) begin
    assert (gold_active == holding_reg);
    assert ((gate_active & holding_reg) == holding_reg);

    // A result in flight is as old as its stage, and its context still
    // holds the frame that decided
    if (wait_bits[0] || gold.table_valid_reg) assert (since_reg == 1);
    if (wait_bits[1]) assert (since_reg == 2);
    if (gold.snap_valid_reg) assert (since_reg == 3);
    if (gold.product_valid_reg) assert (since_reg == 4);
    if (gold.estimate_valid_reg) assert (since_reg == 5);
    assert (divide_count <= 4'd9);
    if (divide_count != 4'd0) assert (since_reg == 15 - divide_count);
    if (gold.u_divide.done_reg) assert (since_reg == 15);
    if (held_valid) assert ((since_reg == 2 || since_reg == 6 || since_reg == 16)
          && gold.held_ctx_reg == pend_ctx);
    if (in_flight) assert (holding_reg[pend_ctx]);
  end
end
