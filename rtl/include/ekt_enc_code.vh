// Component codes as the encoder sees them; included inside a module body
/* verilator lint_off UNUSEDPARAM */
// Each encoder module takes only the constants it needs from this set.
localparam integer ROW_W = `EKT_N;
localparam integer COUNT_W = 7;
localparam integer WIDTH_W = 8;
localparam integer CHECK_MAX = 21;
localparam integer CHECK_T3 = 21;
localparam integer CHECK_T2 = 14;
localparam integer CHECK_T1 = 7;
localparam integer K_T3 = 106;
localparam integer K_T2 = 113;
localparam integer K_T1 = 120;

// Generators over GF(2^7) on x^7 + x + 1: m1 m3 m5, m1 m3 and m1
localparam [CHECK_MAX:0] GEN_T3 = 22'h29301B;
localparam [CHECK_MAX:0] GEN_T2 = 22'h00547D;
localparam [CHECK_MAX:0] GEN_T1 = 22'h000083;

// Column feedback, left-aligned in CHECK_MAX bits
localparam [CHECK_MAX-1:0] FEEDBACK_T3 = GEN_T3[CHECK_MAX-1:0];
localparam [CHECK_MAX-1:0] FEEDBACK_T2 = {GEN_T2[CHECK_T2-1:0], {(CHECK_MAX - CHECK_T2) {1'b0}}};
localparam [CHECK_MAX-1:0] FEEDBACK_T1 = {GEN_T1[CHECK_T1-1:0], {(CHECK_MAX - CHECK_T1) {1'b0}}};
/* verilator lint_on UNUSEDPARAM */

function [COUNT_W-1:0] code_k;
  input [`EKT_CODE_W-1:0] code;
  begin
    case (code)
      `EKT_CODE_T2: code_k = K_T2[COUNT_W-1:0];
      `EKT_CODE_T1: code_k = K_T1[COUNT_W-1:0];
      default: code_k = K_T3[COUNT_W-1:0];
    endcase
  end
endfunction

function [4:0] code_checks;
  input [`EKT_CODE_W-1:0] code;
  begin
    case (code)
      `EKT_CODE_T2: code_checks = CHECK_T2[4:0];
      `EKT_CODE_T1: code_checks = CHECK_T1[4:0];
      default: code_checks = CHECK_T3[4:0];
    endcase
  end
endfunction

function [CHECK_MAX:0] code_generator;
  input [`EKT_CODE_W-1:0] code;
  begin
    case (code)
      `EKT_CODE_T2: code_generator = GEN_T2;
      `EKT_CODE_T1: code_generator = GEN_T1;
      default: code_generator = GEN_T3;
    endcase
  end
endfunction

// Information columns whose x^(126-j) mod g has check bit bit_index set
function [ROW_W-1:0] check_mask;
  input [`EKT_CODE_W-1:0] code;
  input [4:0] bit_index;
  reg [CHECK_MAX:0] power;
  reg [4:0] degree;
  integer column;
  begin
    degree = code_checks(code);
    power = {{CHECK_MAX{1'b0}}, 1'b1};
    check_mask = {ROW_W{1'b0}};
    for (column = ROW_W - 2; column >= 0; column = column - 1) begin
      if (column < code_k(code)) begin
        check_mask[column] = power[bit_index];
      end
      power = power << 1;
      if (power[degree]) begin
        power = power ^ code_generator(code);
      end
    end
  end
endfunction

// Information columns that flip the overall parity: the bit itself and its
// check bits
function [ROW_W-1:0] overall_mask;
  input [`EKT_CODE_W-1:0] code;
  reg [CHECK_MAX:0] power;
  reg [4:0] degree;
  integer column;
  begin
    degree = code_checks(code);
    power = {{CHECK_MAX{1'b0}}, 1'b1};
    overall_mask = {ROW_W{1'b0}};
    for (column = ROW_W - 2; column >= 0; column = column - 1) begin
      if (column < code_k(code)) begin
        overall_mask[column] = !(^power);
      end
      power = power << 1;
      if (power[degree]) begin
        power = power ^ code_generator(code);
      end
    end
  end
endfunction

// Cube lines: X and Y over GF(2^5) on x^5 + x^2 + 1, Z over GF(2^4) on x^4 + x + 1
/* verilator lint_off UNUSEDPARAM */
localparam integer LINE_W = `EKT_N3;
localparam integer LINE_K = 26;
localparam integer LINE_CHECKS = `EKT_GF3_W;
localparam integer PLANES = `EKT_NZ;
localparam integer PLANES_K = 11;
localparam integer Z_CHECKS = `EKT_GFZ_W;
localparam [LINE_CHECKS:0] LINE_GEN = 6'b100101;
localparam [LINE_CHECKS-1:0] LINE_FEEDBACK = LINE_GEN[LINE_CHECKS-1:0];
localparam [Z_CHECKS-1:0] Z_FEEDBACK = 4'b0011;
/* verilator lint_on UNUSEDPARAM */

// Information columns of an X-line whose x^(30-j) mod g has check bit bit_index
// set, or, with overall set, that flip the line's overall parity
function [LINE_K-1:0] line_mask;
  input overall;
  input [2:0] bit_index;
  reg [LINE_CHECKS:0] power;
  integer column;
  begin
    power = {{LINE_CHECKS{1'b0}}, 1'b1};
    line_mask = {LINE_K{1'b0}};
    for (column = LINE_W - 2; column >= 0; column = column - 1) begin
      if (column < LINE_K) begin
        line_mask[column] = overall ? !(^power) : power[bit_index];
      end
      power = power << 1;
      if (power[LINE_CHECKS]) begin
        power = power ^ LINE_GEN;
      end
    end
  end
endfunction
