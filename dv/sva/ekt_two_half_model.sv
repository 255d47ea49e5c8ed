// Reference of a double buffer whose halves are filled and emptied in turn
module ekt_two_half_model (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fill_done,
    input  wire        empty_done,
    output int         filled,
    output logic       oldest,
    output wire        fill_half,
    output wire  [1:0] full
);

  assign fill_half = oldest ^ (filled == 1);
  assign full = (filled == 0) ? 2'b00 : (filled == 1) ? (2'b01 << oldest) : 2'b11;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled <= 0;
      oldest <= 1'b0;
    end else begin
      filled <= filled + int'(fill_done) - int'(empty_done);
      if (empty_done) begin
        oldest <= !oldest;
      end
    end
  end

endmodule
