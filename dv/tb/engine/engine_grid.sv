// Grid frames of the three-pass failure rule

`include "ekt_cube_grid.svh"

typedef class engine_grid_frame;

class engine_grid extends ekt_cube_grid;
  function new(int s_rows, int s_cols);
    super.new(s_rows, s_cols);
  endfunction

  // The model's D after every pass must hold the grid exactly where grid_set
  // says and zeros elsewhere, at HALF 3 and the given FAIL
  function void check_model(engine_grid_frame f, bit grid_set[4], int failed);
    if (f.exp_half != 3 || f.exp_fail != failed)
      $fatal(1, "seed %0d: model gives half %0d fail %0d for the %s, expected 3 and %0d", seed,
             f.exp_half, f.exp_fail, f.describe(), failed);
    for (int h = 0; h <= 3; h++) begin
      int wrong = 0;
      for (int flat = 0; flat < 16384; flat++)
        if (f.pass_d[h][flat] != (on_grid(flat % 32, (flat / 32) % 32, flat / 1024) && grid_set[h]))
          wrong++;
      if (wrong != 0)
        $fatal(1, "seed %0d: the model's D after pass %0d of the %s is wrong at %0d samples", seed,
               h, f.describe(), wrong);
    end
  endfunction
endclass

// A cube frame that keeps the model's D after every pass, indexed
// 1024 z + 32 y + x, for the write-back check
class engine_pass_frame extends engine_frame;
  bit pass_d[16][16384];

  function new(engine_profile prof, string kind);
    super.new(prof, kind);
  endfunction

  function void keep_passes();
    if (!prof.cube()) $fatal(1, "the pass check takes cube frames only, not the %s", describe());
    for (int h = 0; h <= exp_half; h++)
      for (int flat = 0; flat < 16384; flat++) pass_d[h][flat] = ekt_cube_grid::model_d(h, flat);
  endfunction

  // Word writes of the frame's passes, m for each word in a Z pass
  function int writes(int mpar, int words);
    int total = 0;
    for (int h = 1; h <= exp_half; h++) total += ((h % 3 == 0) ? mpar : 1) * words;
    return total;
  endfunction
endclass

// Strong zeros with the grid received as a weak one (R = -1)
class engine_grid_frame extends engine_pass_frame;
  function new(engine_profile prof, string kind, engine_grid grid);
    super.new(prof, kind);
    for (int row = 0; row < 128; row++)
      for (int col = 0; col < 128; col++) if (!shortened(row, col)) r[row][col] = prof.rmax();
    foreach (grid.ys[i])
      foreach (grid.zs[j])
        r[flat_row(grid.x0, grid.ys[i], grid.zs[j])][flat_col(grid.x0, grid.ys[i], grid.zs[j])] = -1;

    predict();
    keep_passes();
  endfunction
endclass
