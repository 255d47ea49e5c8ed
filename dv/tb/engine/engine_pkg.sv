// Engine testbench classes
package engine_pkg;
  `include "ekt_defs.vh"
  `include "ekt_dpi.svh"

  // Cube frames of the reference model
  import "DPI-C" function void ekt_dpi_cube_r(input int x, input int y, input int z, input int r_value);
  import "DPI-C" function int ekt_dpi_cube_d(input int x, input int y, input int z);
  import "DPI-C" function int ekt_dpi_cube_v(input int x, input int y, input int z);

  int seed;
  string test_name;

  // Standard normal sample from twelve uniforms
  function automatic real gauss();
    real sum = 0.0;
    for (int i = 0; i < 12; i++) sum += real'($urandom) / 4294967296.0;
    return sum - 6.0;
  endfunction

  `include "engine_frame.sv"
  `include "engine_env.sv"
endpackage
