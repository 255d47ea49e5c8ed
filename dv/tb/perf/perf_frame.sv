// Input frames: random samples, or AWGN frames read from a frame file

`include "ekt_defs.vh"
`include "ekt_dpi.svh"
`include "ekt_stream_widths.svh"

class perf_frame;
  int number;
  int profile_idx;
  int samples;
  logic [`EKT_TB_IN_DATA_W-1:0] beat_data[$];
  // Sent information bits, when the frame came from a file
  byte info[];

  function int beats();
    return beat_data.size();
  endfunction

  // Packs sample codes a beat at a time, sample n at bits [nQ+Q-1:nQ]
  function void pack(int q, byte codes[]);
    int total = codes.size();
    int width = ekt_stream_widths::in_samples;
    samples = total;
    beat_data.delete();
    for (int base = 0; base < total; base += width) begin
      logic [`EKT_TB_IN_DATA_W-1:0] word = '0;
      for (int n = 0; n < width && base + n < total; n++)
        word |= `EKT_TB_IN_DATA_W'(codes[base+n] & ((1 << q) - 1)) << (n * q);
      beat_data.push_back(word);
    end
  endfunction

  // Full-size frame of uniformly random sample codes
  function void fill_random(int q);
    byte codes[] = new[128 * 128];
    foreach (codes[i]) codes[i] = byte'($urandom_range((1 << q) - 1, 0));
    pack(q, codes);
  endfunction
endclass

// Reader of the frame files written by dv/py/awgn.py: an 8-byte magic, eight
// little-endian 32-bit words (q, code, s_rows, s_cols, frames, information
// bits, samples, 0), then per frame the information bits, the sample codes
// and the unquantized samples as 32-bit floats, one byte per bit or code.
class perf_frame_file;
  string path;
  int fd;
  int q;
  int code;
  int s_rows;
  int s_cols;
  int frames;
  int info_bits;
  int samples;

  function new(string path);
    this.path = path;
  endfunction

  function int next_byte();
    int value = $fgetc(fd);
    if (value < 0) $fatal(1, "frame file %s ends early", path);
    return value;
  endfunction

  function int next_word();
    int value = 0;
    for (int i = 0; i < 4; i++) value |= next_byte() << (8 * i);
    return value;
  endfunction

  function void open();
    string magic = "EKTFRM01";
    fd = $fopen(path, "rb");
    if (fd == 0) $fatal(1, "cannot open frame file %s", path);
    for (int i = 0; i < 8; i++)
      if (next_byte() != int'(magic[i])) $fatal(1, "%s is not a frame file", path);
    q = next_word();
    code = next_word();
    s_rows = next_word();
    s_cols = next_word();
    frames = next_word();
    info_bits = next_word();
    samples = next_word();
    void'(next_word());
  endfunction

  function perf_frame read(int number, int profile_idx);
    perf_frame frame = new();
    byte codes[] = new[samples];
    frame.number = number;
    frame.profile_idx = profile_idx;
    frame.info = new[info_bits];
    foreach (frame.info[i]) frame.info[i] = byte'(next_byte());
    foreach (codes[i]) codes[i] = byte'(next_byte());
    if ($fseek(fd, 4 * samples, 1) != 0) $fatal(1, "frame file %s ends early", path);
    frame.pack(q, codes);
    return frame;
  endfunction

  function void close();
    $fclose(fd);
  endfunction
endclass
