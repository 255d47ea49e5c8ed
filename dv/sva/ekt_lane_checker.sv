// Lane band handshakes, schedule, word statistics, hold entries and magnitude bank rotation
`include "ekt_defs.vh"

module ekt_lane_checker #(
    parameter integer MPAR = 8,
    parameter integer LLR_WIDTH = 5,
    parameter integer NBANK = 3,
    parameter integer BANK_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire rcv_valid,
    input wire rcv_first,
    input wire rcv_last,
    input wire [MPAR-1:0] rcv_mask,
    input wire rcv_adapt,
    input wire [MPAR-1:0] emit_mask,
    input wire emit_valid,
    input wire out_valid,
    input wire out_first,
    input wire out_last,
    input wire out_stat_zero,
    input wire gate_rcv_en,
    input wire gate_proc_en,
    input wire gate_emit_en,
    input wire band_start,
    input wire cand_valid,
    input wire [`EKT_PAT_W-1:0] cand_pattern,
    input wire mag_wr_en,
    input wire [BANK_W-1:0] mag_wr_bank,
    input wire mag_wr_first,
    input wire [BANK_W-1:0] mag_rd_bank,
    input wire list_write,
    input wire hold_write,
    input wire hold_write_entry,
    input wire hold_read_entry,
    input wire span_write_entry,
    input wire [1:0] span_active
);

  `include "ekt_params.vh"

  localparam [`EKT_PAT_W-1:0] LAST_PATTERN = `EKT_NPAT - PPC;
  localparam [`EKT_PAT_W-1:0] PAT_STEP = PPC;
  localparam integer IDLE_CLOSE = ALG_LAT + 26;

  // Receive band shape. A band has up to BAND_READS words, and the lane treats
  // it as BAND_READS cycles long whatever its length, so idle time counts from
  // there.
  integer rcv_word;
  integer since_first;
  integer idle;
  wire band_window;

  assign band_window = since_first < BAND_READS;

  always @(posedge clk) begin
    if (!rst_n) begin
      rcv_word <= 0;
      since_first <= BAND_READS;
      idle <= 0;
    end else begin
      if (rcv_valid) begin
        rcv_word <= rcv_last ? 0 : (rcv_first ? 1 : rcv_word + 1);
      end
      if (rcv_valid && rcv_first) begin
        since_first <= 1;
      end else if (since_first < BAND_READS) begin
        since_first <= since_first + 1;
      end
      idle <= (rcv_valid || emit_valid || band_window) ? 0 : ((idle < IDLE_CLOSE) ? idle + 1 : idle);
    end
  end

  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rcv_first |-> rcv_valid);

  a_rcv_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_valid && !rcv_last |=> rcv_valid && !rcv_first);

  a_rcv_last_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_valid && !rcv_last |-> (rcv_first ? 0 : rcv_word) < BAND_READS - 1);

  a_rcv_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) rcv_valid && !rcv_first |-> rcv_word != 0);

  a_band_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_valid && rcv_first |-> since_first >= BAND_CYCLES);

  // Sample masks: every sample, or one sample of a Z line
  a_rcv_mask_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_valid |-> rcv_mask == {MPAR{1'b1}} || $onehot(
      rcv_mask
  ));

  a_emit_mask_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit_valid |-> emit_mask == {MPAR{1'b1}} || $onehot(
      emit_mask
  ));

  c_rcv_one_sample :
  cover property (@(posedge clk) disable iff (!rst_n) rcv_valid && rcv_first && $onehot(rcv_mask));

  // Emit stream and outputs on the fixed schedule. A band of whole words
  // (every band but a Z band) may be late by RCV_LATE, and its emit words
  // keep their place.
  localparam integer LATE_OFS = LANE_EMIT_OFS - RCV_LATE;

  reg [LANE_EMIT_OFS-1:0] rcv_line;
  reg [LATE_OFS-1:0] late_line;
  reg [LANE_EMIT_LAT-1:0] emit_line;
  wire rcv_late;

  assign rcv_late = (RCV_LATE > 0) && (rcv_mask == {MPAR{1'b1}});

  always @(posedge clk) begin
    if (!rst_n) begin
      rcv_line  <= {LANE_EMIT_OFS{1'b0}};
      late_line <= {LATE_OFS{1'b0}};
      emit_line <= {LANE_EMIT_LAT{1'b0}};
    end else begin
      rcv_line  <= {rcv_line[LANE_EMIT_OFS-2:0], rcv_valid && !rcv_late};
      late_line <= {late_line[LATE_OFS-2:0], rcv_valid && rcv_late};
      emit_line <= {emit_line[LANE_EMIT_LAT-2:0], emit_valid};
    end
  end

  a_emit_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_valid && rcv_first && !rcv_late |-> ##LANE_EMIT_OFS emit_valid);

  a_emit_offset_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_valid && rcv_first && rcv_late |-> ##LATE_OFS emit_valid);

  a_emit_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit_valid == (rcv_line[LANE_EMIT_OFS-1] || late_line[LATE_OFS-1]));

  a_out_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == emit_line[LANE_EMIT_LAT-1]);

  a_out_marks :
  assert property (@(posedge clk) disable iff (!rst_n) (out_first || out_last) |-> out_valid);

  // Word statistics only for adaptive bands, and only with a word
  logic band_adapt[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_adapt.delete();
    end else begin
      if (out_valid && out_last && band_adapt.size() != 0) void'(band_adapt.pop_front());
      if (rcv_valid && rcv_first) band_adapt.push_back(rcv_adapt);
    end
  end

  a_stat_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> out_stat_zero)
  else $error("lane: word statistics not zero without a word");

  a_stat_adapt_clear_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && band_adapt.size() != 0 && !band_adapt[0] |-> out_stat_zero)
  else $error("lane: word statistics not zero for a band with ADAPT clear");

  a_stat_band_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> band_adapt.size() != 0);

  c_stat_adaptive_word :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_valid && band_adapt.size() != 0 && band_adapt[0] && !out_stat_zero);

  // Algebraic results on time and in pattern order
  a_alg_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_start |-> ##ALG_LAT cand_valid && cand_pattern == {`EKT_PAT_W{1'b0}});

  a_alg_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid && cand_pattern != LAST_PATTERN |=>
      cand_valid && cand_pattern == $past(
      cand_pattern
  ) + PAT_STEP);

  // A bank is held from the first write of its band to the band's last
  // lookup, and the next band that rotates onto it must wait for that.
  reg [NBANK-1:0] bank_held;
  wire bank_claim;
  wire bank_release;
  wire bank_clash;

  assign bank_claim   = mag_wr_en && mag_wr_first;
  assign bank_release = cand_valid && (cand_pattern == LAST_PATTERN);
  assign bank_clash   = cand_valid && mag_wr_en && (mag_wr_bank == mag_rd_bank);

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_held <= {NBANK{1'b0}};
    end else begin
      if (bank_release) begin
        bank_held[mag_rd_bank] <= 1'b0;
      end
      if (bank_claim) begin
        bank_held[mag_wr_bank] <= 1'b1;
      end
    end
  end

  a_bank_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) bank_claim |-> !bank_held[mag_wr_bank]);

  a_bank_no_clash :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_clash);

  // A band's five least and fields wait in the entry of its parity from its
  // first merge to its start. The next band of that parity may write the
  // entry in the cycle of the start, which still reads the old contents.
  reg [1:0] entry_held;
  reg band_entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_held <= 2'b00;
      band_entry <= 1'b0;
    end else begin
      if (hold_write) begin
        band_entry <= hold_write_entry;
      end
      if (band_start) begin
        entry_held[hold_read_entry] <= 1'b0;
      end
      if (hold_write) begin
        entry_held[hold_write_entry] <= 1'b1;
      end
    end
  end

  a_hold_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_write |-> !entry_held[hold_write_entry] || (band_start && hold_read_entry == hold_write_entry))
  else $error("lane: hold entry %0d written before its band started", hold_write_entry);

  a_hold_band_entry :
  assert property (@(posedge clk) disable iff (!rst_n) list_write && !hold_write |-> hold_write_entry == band_entry)
  else $error("lane: a later word of a band merged into hold entry %0d", hold_write_entry);

  a_hold_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) band_start |-> entry_held[hold_read_entry])
  else $error("lane: band start reads hold entry %0d with no band in it", hold_read_entry);

  a_hold_span_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_valid && rcv_first |-> !span_active[span_write_entry]);

  a_hold_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      LANE_HOLD == 1 |-> !hold_write_entry && !hold_read_entry && !span_active[1]);

  // With the late replay every band leaves the hold before the next one
  // writes it, so the second entry of m = 16 is never taken
  a_hold_one_band :
  assert property (@(posedge clk) disable iff (!rst_n) entry_held != 2'b11)
  else $error("lane: both hold entries held at once");

  // Gates close once the lane holds no band
  a_gates_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle >= IDLE_CLOSE && !rcv_valid && !emit_valid |->
      !(gate_rcv_en || gate_proc_en || gate_emit_en));

  a_gate_rcv_open :
  assert property (@(posedge clk) disable iff (!rst_n) rcv_valid |-> gate_rcv_en);

  a_gate_emit_open :
  assert property (@(posedge clk) disable iff (!rst_n) emit_valid |-> gate_emit_en);

  // Gated flops must see clock edges while reset is asserted
  a_gates_open_in_reset :
  assert property (@(posedge clk) !rst_n |-> gate_rcv_en && gate_proc_en && gate_emit_en);

endmodule

bind ekt_lane ekt_lane_checker #(
    .MPAR     (MPAR),
    .LLR_WIDTH(LLR_WIDTH),
    .NBANK    (NBANK),
    .BANK_W   (BANK_W)
) u_lane_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .rcv_valid       (rcv_valid),
    .rcv_first       (rcv_first),
    .rcv_last        (rcv_last),
    .rcv_mask        (rcv_mask),
    .rcv_adapt       (rcv_info[BI_ADAPT_BIT]),
    .emit_mask       (emit_mask),
    .emit_valid      (emit_valid),
    .out_valid       (out_valid),
    .out_first       (out_first),
    .out_last        (out_last),
    .out_stat_zero   (out_wsum == '0 && out_bcount == '0),
    .gate_rcv_en     (gate_rcv_en),
    .gate_proc_en    (gate_proc_en),
    .gate_emit_en    (gate_emit_en),
    .band_start      (band_start),
    .cand_valid      (cand_valid),
    .cand_pattern    (cand_pattern),
    .mag_wr_en       (u_receive.mag_wr_en),
    .mag_wr_bank     (u_receive.mag_wr_bank),
    .mag_wr_first    (u_receive.stage_first_reg[0]),
    .mag_rd_bank     (mag_rd_bank),
    .list_write      (u_receive.stage_valid_reg[2]),
    .hold_write      (u_receive.stage_first_reg[2]),
    .hold_write_entry(u_receive.stage_entry_reg[2]),
    .hold_read_entry (u_receive.start_entry_reg),
    .span_write_entry(u_receive.write_entry_reg),
    .span_active     (2'(u_receive.span_active_reg))
);
