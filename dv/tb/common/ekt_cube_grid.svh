// Grid of the three-pass failure rule, for the engine and top-level testbenches
`ifndef EKT_CUBE_GRID_SVH
`define EKT_CUBE_GRID_SVH

import "DPI-C" function int ekt_dpi_frame_pass_d(input int h, input int flat);

// Sixteen samples at column x0, rows ys and planes zs of an all-zero cube.
// The rows are the support of a weight-4 Y codeword and the planes that of a
// weight-4 Z codeword, so the grid is a codeword of both directions.
class ekt_cube_grid;
  int x0;
  int ys [4];
  int zs [4];

  function new(int s_rows, int s_cols);
    x0 = $urandom_range(25, s_cols);
    weight_four(32, s_rows + $urandom_range(4, 0), 26, ys);
    weight_four(16, $urandom_range(2, 0), 11, zs);
  endfunction

  // The model's D of a flat sample after pass h, which it must have
  static function bit model_d(int h, int flat);
    int d = ekt_dpi_frame_pass_d(h, flat);
    if (d < 0) $fatal(1, "the model has no D after pass %0d at sample %0d", h, flat);
    return d[0];
  endfunction

  // alpha^e in GF(2^5) on x^5 + x^2 + 1 (length 32) or GF(2^4) on x^4 + x + 1
  static function int small_power(int length, int e);
    int width = (length == 32) ? 5 : 4;
    int poly = (length == 32) ? 'h25 : 'h13;
    int value = 1;
    for (int n = 0; n < e; n++) begin
      value <<= 1;
      if (value >> width) value ^= poly;
    end
    return value;
  endfunction

  // First weight-4 codeword with every position from low up to limit - 1
  static function void weight_four(int length, int low, int limit, output int support[4]);
    for (int a = low; a < limit; a++)
    for (int b = a + 1; b < limit; b++)
    for (int c = b + 1; c < limit; c++)
    for (int d = c + 1; d < limit; d++) begin
      int sum = small_power(
          length, length - 2 - a
      ) ^ small_power(
          length, length - 2 - b
      ) ^ small_power(
          length, length - 2 - c
      ) ^ small_power(
          length, length - 2 - d
      );
      if (sum == 0) begin
        support = '{a, b, c, d};
        return;
      end
    end
    $fatal(1, "no weight-4 codeword of length %0d in positions %0d to %0d", length, low, limit - 1);
  endfunction

  function bit on_grid(int x, int y, int z);
    bit in_rows = 0;
    bit in_planes = 0;
    foreach (ys[i]) if (ys[i] == y) in_rows = 1;
    foreach (zs[i]) if (zs[i] == z) in_planes = 1;
    return x == x0 && in_rows && in_planes;
  endfunction
endclass

`endif
