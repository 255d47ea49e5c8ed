// Arithmetic shared by the bound checkers
package ekt_check_pkg;

  // Magnitude scaled by alpha / 16, rounded half up and saturated at vmax
  function automatic int alpha_scale(input int alpha, input int magnitude, input int vmax,
                                     output bit saturated);
    int product;
    product   = (alpha * magnitude + 8) >> 4;
    saturated = product > vmax;
    return saturated ? vmax : product;
  endfunction

endpackage
