// Data stream widths of the build under test
`ifndef EKT_STREAM_WIDTHS_SVH
`define EKT_STREAM_WIDTHS_SVH

`include "ekt_defs.vh"
`include "ekt_dpi.svh"

// Widest data buses of any MPAR and LLR_WIDTH, as held by the testbench
`define EKT_TB_IN_DATA_W (128 * 6)
`define EKT_TB_OUT_W 64
`define EKT_TB_SOFT_W 512
`define EKT_TB_ENC_IN_W 64
`define EKT_TB_ENC_OUT_W 128

// The model packs hard and soft output in 32-bit words and 32-byte beats, so
// a wide beat gathers out_w / 32 words or soft_pos / 32 model beats.
class ekt_stream_widths;
  localparam integer MODEL_WORD_W = 32;
  localparam integer MODEL_SOFT_POS = 32;
  localparam integer MODEL_SOFT_WORDS = MODEL_SOFT_POS * `EKT_SOFT_BYTE_W / MODEL_WORD_W;

  static int in_samples = 32;
  static int out_w = 32;
  static int soft_pos = 32;
  static int enc_in_w = 32;
  static int enc_out_w = 32;

  static function void set(int mpar);
    in_samples = `EKT_IN_SAMPLES_M(mpar);
    out_w = `EKT_OUT_W_M(mpar);
    soft_pos = `EKT_SOFT_POS_M(mpar);
    enc_in_w = `EKT_ENC_IN_W_M(mpar);
    enc_out_w = `EKT_ENC_OUT_W_M(mpar);
  endfunction

  static function int enc_in_beats(int bits);
    return (bits + enc_in_w - 1) / enc_in_w;
  endfunction

  static function int in_beats(int samples);
    return (samples + in_samples - 1) / in_samples;
  endfunction

  static function int out_beats(int bits);
    return (bits + out_w - 1) / out_w;
  endfunction

  static function int soft_beats(int positions);
    return (positions + soft_pos - 1) / soft_pos;
  endfunction

  // Beats of the model's last frame on this build's streams
  static function int model_out_beats();
    return out_beats(MODEL_WORD_W * ekt_dpi_out_beats());
  endfunction

  static function int model_soft_beats();
    return soft_beats(MODEL_SOFT_POS * ekt_dpi_soft_beats());
  endfunction

  // Hard beat b from the model's words
  static function bit [`EKT_TB_OUT_W-1:0] model_out_beat(int beat);
    bit [`EKT_TB_OUT_W-1:0] data = '0;
    int words = out_w / MODEL_WORD_W;
    for (int w = 0; w < words; w++)
      data[MODEL_WORD_W*w+:MODEL_WORD_W] = ekt_dpi_out_data(beat * words + w);
    return data;
  endfunction

  // Soft beat b from the model's beats, each MODEL_SOFT_WORDS words
  static function logic [`EKT_TB_SOFT_W-1:0] model_soft_beat(int beat);
    logic [`EKT_TB_SOFT_W-1:0] data = '0;
    int parts = soft_pos / MODEL_SOFT_POS;
    for (int part = 0; part < parts; part++)
      for (int w = 0; w < MODEL_SOFT_WORDS; w++)
        data[MODEL_WORD_W*(MODEL_SOFT_WORDS*part+w)+:MODEL_WORD_W] =
            ekt_dpi_soft_data(beat * parts + part, w);
    return data;
  endfunction
endclass

`endif
