// Word decode of the reference model for lines of length 32 and 16
package lane_cube_dpi_pkg;
  import "DPI-C" function void ekt_dpi_word_decode_len(input int q, input int code, input int length, input int shortening,
                                                       input int beta, input int coef);
endpackage
