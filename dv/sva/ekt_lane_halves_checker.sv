// Select result halves and magnitude bank order of one lane
module ekt_lane_halves_checker #(
    parameter integer NBANK  = 3,
    parameter integer BANK_W = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire              gate_proc_en,
    input wire              handoff,
    input wire              write_sel,
    input wire              read_valid,
    input wire              read_last,
    input wire              read_sel,
    input wire              mag_wr_en,
    input wire              mag_wr_first,
    input wire [BANK_W-1:0] mag_wr_bank,
    input wire [BANK_W-1:0] next_bank,
    input wire              ctx_load,
    input wire [BANK_W-1:0] ctx_rd_bank
);

  // Select writes a band's result into write_sel at the handoff, and emit
  // reads read_sel from the band's first word to its last. Both selects
  // only toggle, so read_sel must stay the older of the held results.
  int  held;
  wire release_result = read_valid && read_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 0;
    end else begin
      held <= held + int'(handoff) - int'(release_result);
    end
  end

  // A handoff may meet the last read of the other band, because that read
  // sees the old contents at the same edge.
  a_result_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) handoff |-> held < 2 || release_result)
  else $error("lane: select result written over a result emit still reads");

  a_result_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> held > 0)
  else $error("lane: emit reads a select result that is not yet written");

  a_result_sel_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      held <= 2 && read_sel == (write_sel ^ (held == 1)));

  // The result registers run on the process clock
  a_result_write_gated :
  assert property (@(posedge clk) disable iff (!rst_n) handoff |-> gate_proc_en);

  // Back-to-back bands hand off in the cycle of the last read of the band
  // before, which the second half is there for
  c_handoff_meets_last :
  cover property (@(posedge clk) disable iff (!rst_n) handoff && release_result);

  // Every band's magnitudes and context are read back from the bank its
  // first word was written to
  logic [BANK_W-1:0] band_bank[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_bank.delete();
    end else begin
      if (ctx_load && band_bank.size() != 0) void'(band_bank.pop_front());
      if (mag_wr_en && mag_wr_first) band_bank.push_back(mag_wr_bank);
    end
  end

  a_bank_range :
  assert property (@(posedge clk) disable iff (!rst_n) next_bank < NBANK);

  a_bank_follows_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_load |-> band_bank.size() != 0 && ctx_rd_bank == band_bank[0])
  else
    $error(
        "lane: context read from bank %0d, band written to bank %0d",
        ctx_rd_bank,
        band_bank.size() != 0 ? band_bank[0] : '1
    );

  a_bank_bands_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) band_bank.size() <= NBANK);

endmodule

bind ekt_lane ekt_lane_halves_checker #(
    .NBANK (NBANK),
    .BANK_W(BANK_W)
) u_lane_halves_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .gate_proc_en(gate_proc_en),
    .handoff     (u_select.handoff_reg),
    .write_sel   (u_select.write_sel_reg),
    .read_valid  (u_emit.stage_valid_reg[0]),
    .read_last   (u_emit.word_last),
    .read_sel    (u_emit.read_sel_reg),
    .mag_wr_en   (u_receive.mag_wr_en),
    .mag_wr_first(u_receive.stage_first_reg[0]),
    .mag_wr_bank (u_receive.mag_wr_bank),
    .next_bank   (u_receive.next_bank_reg),
    .ctx_load    (u_select.ctx_load),
    .ctx_rd_bank (u_select.ctx_rd_bank)
);
