// DPI-C imports of the reference model (dv/model)
`ifndef EKT_DPI_SVH
`define EKT_DPI_SVH

// Model profiles: the scoreboard mirrors each active copy here
import "DPI-C" function void ekt_dpi_profile(input int idx, input int code, input int s_rows, input int s_cols,
                                             input int iter_limit, input int early_term, input int skip_threshold);
import "DPI-C" function void ekt_dpi_profile_export(input int idx, input int soft_export);
import "DPI-C" function void ekt_dpi_profile_table(input int idx, input int h, input int alpha, input int beta);
import "DPI-C" function void ekt_dpi_profile_adapt(input int idx, input int adapt);
import "DPI-C" function void ekt_dpi_profile_reset(input int q);

// Frame decode from the input stream: 32 samples for every accepted beat
import "DPI-C" function void ekt_dpi_frame_begin(input int q, input int profile_idx);
import "DPI-C" function void ekt_dpi_frame_sample(input int sample_code);
import "DPI-C" function void ekt_dpi_frame_end();
import "DPI-C" function int ekt_dpi_out_beats();
import "DPI-C" function int ekt_dpi_out_data(input int beat);
import "DPI-C" function int ekt_dpi_out_user();

// Soft output of that frame: eight 32-bit words a beat, byte n of the beat in bits 8n+7:8n
import "DPI-C" function int ekt_dpi_frame_export();
import "DPI-C" function int ekt_dpi_soft_beats();
import "DPI-C" function int ekt_dpi_soft_data(input int beat, input int word);
import "DPI-C" function int ekt_dpi_soft_value(input int n);

// Frame decode from a loaded matrix, for the engine test
import "DPI-C" function void ekt_dpi_matrix_begin(input int q, input int profile_idx);
import "DPI-C" function void ekt_dpi_matrix_r(input int row, input int col, input int r_value);
import "DPI-C" function void ekt_dpi_matrix_sr(input int sr);
import "DPI-C" function void ekt_dpi_matrix_decode();
import "DPI-C" function int ekt_dpi_matrix_d(input int row, input int col);
import "DPI-C" function int ekt_dpi_matrix_v(input int row, input int col);
import "DPI-C" function int ekt_dpi_frame_half();
import "DPI-C" function int ekt_dpi_frame_failure();
import "DPI-C" function int ekt_dpi_frame_corrected();
import "DPI-C" function int ekt_dpi_frame_skipped(input int h);
import "DPI-C" function int ekt_dpi_frame_word_skipped(input int h, input int index);
import "DPI-C" function int ekt_dpi_frame_word_w(input int h, input int index, input int pos);

// Adaptive coefficient of the last frame: S_R, and N_B, S_C and A of half-iteration h
import "DPI-C" function int ekt_dpi_frame_sr();
import "DPI-C" function int ekt_dpi_frame_nb(input int h);
import "DPI-C" function int ekt_dpi_frame_sc(input int h);
import "DPI-C" function int ekt_dpi_frame_coef(input int h);

// One word, for the lane tests
import "DPI-C" function void ekt_dpi_word_rprime(input int pos, input int value);
import "DPI-C" function void ekt_dpi_word_dold(input int pos, input int bit_value);
import "DPI-C" function void ekt_dpi_word_decode(input int q, input int code, input int shortening,
                                                 input int beta, input int alpha);
import "DPI-C" function void ekt_dpi_word_decode_coef(input int q, input int code, input int shortening,
                                                      input int beta, input int coef);
import "DPI-C" function int ekt_dpi_word_least(input int i);
import "DPI-C" function int ekt_dpi_word_cand_ok(input int pattern);
import "DPI-C" function int ekt_dpi_word_cand_nerr(input int pattern);
import "DPI-C" function int ekt_dpi_word_cand_err(input int pattern, input int i);
import "DPI-C" function int ekt_dpi_word_cand_metric(input int pattern);
import "DPI-C" function int ekt_dpi_word_decision();
import "DPI-C" function int ekt_dpi_word_ncomp();
import "DPI-C" function int ekt_dpi_word_comp(input int i);
import "DPI-C" function int ekt_dpi_word_w(input int pos);
import "DPI-C" function int ekt_dpi_word_v(input int pos);
import "DPI-C" function int ekt_dpi_word_d(input int pos);
import "DPI-C" function int ekt_dpi_word_codeword();
import "DPI-C" function int ekt_dpi_word_changed();
import "DPI-C" function int ekt_dpi_word_wsum();
import "DPI-C" function int ekt_dpi_word_bcount();

// Algebraic decoding of one pattern set from given syndromes
import "DPI-C" function void ekt_dpi_alg(input int code, input int shortening, input int s1, input int s3, input int s5,
                                         input int p0, input int p1, input int p2, input int p3, input int p4);
import "DPI-C" function int ekt_dpi_alg_ok(input int pattern);
import "DPI-C" function int ekt_dpi_alg_nerr(input int pattern);
import "DPI-C" function int ekt_dpi_alg_err(input int pattern, input int i);

// GF(2^7) helpers and syndromes of a position
import "DPI-C" function int ekt_dpi_gf_mul(input int a, input int b);
import "DPI-C" function int ekt_dpi_gf_inv(input int a);
import "DPI-C" function int ekt_dpi_pos_syndrome(input int pos, input int power);

// Encoder
import "DPI-C" function void ekt_dpi_enc_begin(input int code, input int s_rows, input int s_cols);
import "DPI-C" function void ekt_dpi_enc_bit(input int bit_value);
import "DPI-C" function void ekt_dpi_enc_end();
import "DPI-C" function int ekt_dpi_enc_user();
import "DPI-C" function int ekt_dpi_enc_beats();
import "DPI-C" function int ekt_dpi_enc_data(input int beat);

`endif
