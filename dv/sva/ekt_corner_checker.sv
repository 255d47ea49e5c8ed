// Cover points for early finishes held behind older frames and for forced-open gates
`include "ekt_defs.vh"

module ekt_corner_checker #(
    parameter integer NENG = 4,
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5
) (
    clk,
    rst_n,
    test_en,
    m_axis_tvalid,
    m_axis_tready,
    slot_state,
    slot_desc,
    engine_busy,
    lane_gate_en
);

  `include "ekt_params.vh"

  localparam integer NSLOTS = 3 * NENG;
  localparam integer SLOT_W = `EKT_SLOT_W;
  localparam integer SEQ_W = `EKT_SEQ_W;

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire m_axis_tvalid;
  input wire m_axis_tready;
  input wire [NSLOTS*SLOT_W-1:0] slot_state;
  input wire [NSLOTS*DESC_W-1:0] slot_desc;
  input wire [NENG-1:0] engine_busy;
  input wire [NENG*3*MPAR-1:0] lane_gate_en;

  // A frame is DONE while an older one is still being loaded or decoded.
  // Age comes from the sequence numbers, as egress uses it.
  reg younger_done;
  reg [SEQ_W-1:0] distance;
  reg [SLOT_W-1:0] older_state;
  integer older;
  integer younger;

  always @(*) begin
    younger_done = 1'b0;
    distance = {SEQ_W{1'b0}};
    older_state = `EKT_SLOT_FREE;
    for (older = 0; older < NSLOTS; older = older + 1) begin
      for (younger = 0; younger < NSLOTS; younger = younger + 1) begin
        older_state = slot_state[older*SLOT_W+:SLOT_W];
        distance = slot_desc[younger*DESC_W+DS_SEQ_LSB+:SEQ_W] -
            slot_desc[older*DESC_W+DS_SEQ_LSB+:SEQ_W];
        if (slot_state[younger*SLOT_W+:SLOT_W] == `EKT_SLOT_DONE &&
            (older_state == `EKT_SLOT_LOADING || older_state == `EKT_SLOT_READY ||
             older_state == `EKT_SLOT_DECODING) &&
            distance != {SEQ_W{1'b0}} && !distance[SEQ_W-1]) begin
          younger_done = 1'b1;
        end
      end
    end
  end

  // Early finish held while the output is stalled
  c_younger_done_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      younger_done && m_axis_tvalid && !m_axis_tready);

  // A gate whose own enable is low runs because test_en holds it open
  c_gate_forced_open :
  cover property (@(posedge clk) disable iff (!rst_n)
      test_en && (engine_busy != {NENG{1'b0}}) && !(&lane_gate_en));

endmodule

bind ekt_top ekt_corner_checker #(
    .NENG(NENG),
    .MPAR(MPAR),
    .LLR_WIDTH(LLR_WIDTH)
) u_corner_checker (
    .clk(clk),
    .rst_n(rst_n),
    .test_en(test_en),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .slot_state(slot_state),
    .slot_desc(slot_desc),
    .engine_busy(engine_busy),
    .lane_gate_en(lane_gate_en)
);
