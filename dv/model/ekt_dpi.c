/* DPI-C entry points of the reference model */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "ekt_model.h"

/* the simulator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define MAX_SAMPLES EKT_SAMPLES

static ekt_profile_t profiles[EKT_NPROF];
static int profiles_ready;

static ekt_frame_t frame;
static int frame_samples[MAX_SAMPLES];
static long frame_count;

static ekt_word_t word;

static int alg_ok[EKT_NPAT];
static int alg_nerr[EKT_NPAT];
static int alg_err[EKT_NPAT][EKT_MAX_ERR];

static int enc_code;
static int enc_s_rows;
static int enc_s_cols;
static uint8_t enc_info[EKT_SAMPLES];
static long enc_count;
static uint8_t enc_coded[EKT_SAMPLES];

static int clamp(int value, int low, int high)
{
    return value < low ? low : value > high ? high : value;
}

/* the cube's limits, which the registers enforce with PSLVERR */
static int shortening_limit(int code)
{
    return code == EKT_CODE_3D ? EKT_SMAX_3D : EKT_SMAX;
}

static int limit_limit(int code)
{
    return code == EKT_CODE_3D ? EKT_LIMIT_3D : 8;
}

static void profiles_init(int q)
{
    for (int p = 0; p < EKT_NPROF; p++) {
        ekt_profile_reset(&profiles[p], q);
    }
    profiles_ready = 1;
}

/* Profiles */

void ekt_dpi_profile_reset(int q)
{
    ekt_gf_init();
    profiles_init(q);
}

void ekt_dpi_profile(int idx, int code, int s_rows, int s_cols, int iter_limit, int early_term, int skip_threshold)
{
    if (!profiles_ready) {
        profiles_init(5);
    }
    ekt_profile_t *prof = &profiles[idx & (EKT_NPROF - 1)];
    prof->code = clamp(code, 0, EKT_CODE_3D);
    prof->s_rows = clamp(s_rows, 0, shortening_limit(prof->code));
    prof->s_cols = clamp(s_cols, 0, shortening_limit(prof->code));
    prof->limit = clamp(iter_limit, 1, limit_limit(prof->code));
    prof->early_term = early_term != 0;
    prof->threshold = skip_threshold;
}

void ekt_dpi_profile_export(int idx, int soft_export)
{
    if (!profiles_ready) {
        profiles_init(5);
    }
    profiles[idx & (EKT_NPROF - 1)].export_soft = soft_export != 0;
}

void ekt_dpi_profile_adapt(int idx, int adapt)
{
    if (!profiles_ready) {
        profiles_init(5);
    }
    profiles[idx & (EKT_NPROF - 1)].adapt = adapt != 0;
}

void ekt_dpi_profile_table(int idx, int h, int alpha, int beta)
{
    if (!profiles_ready) {
        profiles_init(5);
    }
    if (h < 1 || h > EKT_NHALF) {
        return;
    }
    profiles[idx & (EKT_NPROF - 1)].alpha[h] = alpha;
    profiles[idx & (EKT_NPROF - 1)].beta[h] = beta;
}

/* Frame from the input stream */

void ekt_dpi_frame_begin(int q, int profile_idx)
{
    if (!profiles_ready) {
        profiles_init(q);
    }
    ekt_frame_init(&frame, q, &profiles[profile_idx & (EKT_NPROF - 1)], profile_idx & (EKT_NPROF - 1));
    frame_count = 0;
}

void ekt_dpi_frame_sample(int sample_code)
{
    if (frame_count < MAX_SAMPLES) {
        frame_samples[frame_count] = sample_code;
    }
    frame_count++;
}

void ekt_dpi_frame_end(void)
{
    ekt_frame_load_samples(&frame, frame_samples, frame_count);
    ekt_frame_decode(&frame);
}

int ekt_dpi_out_beats(void)
{
    return ekt_frame_out_beats(&frame);
}

int ekt_dpi_out_data(int beat)
{
    return (int)ekt_frame_out_word(&frame, beat);
}

int ekt_dpi_out_user(void)
{
    return ekt_frame_status(&frame);
}

/* Soft output of the same frame, whatever its export flag */
int ekt_dpi_frame_export(void)
{
    return frame.prof.export_soft;
}

int ekt_dpi_soft_beats(void)
{
    return ekt_frame_soft_beats(&frame);
}

int ekt_dpi_soft_data(int beat, int word)
{
    return (int)ekt_frame_soft_word(&frame, beat, word);
}

int ekt_dpi_soft_value(int n)
{
    if (n < 0 || n >= ekt_frame_info_bits(&frame)) {
        return 0;
    }
    return ekt_frame_soft_value(&frame, n);
}

/* Frame from a loaded matrix or cube */

void ekt_dpi_matrix_begin(int q, int profile_idx)
{
    if (!profiles_ready) {
        profiles_init(q);
    }
    ekt_frame_init(&frame, q, &profiles[profile_idx & (EKT_NPROF - 1)], profile_idx & (EKT_NPROF - 1));
}

void ekt_dpi_matrix_r(int row, int col, int r_value)
{
    ekt_frame_set_r(&frame, row, col, r_value);
}

void ekt_dpi_matrix_sr(int sr)
{
    ekt_frame_set_sr(&frame, sr);
}

void ekt_dpi_matrix_decode(void)
{
    ekt_frame_decode(&frame);
}

void ekt_dpi_cube_r(int x, int y, int z, int r_value)
{
    ekt_frame_set_cube_r(&frame, x, y, z, r_value);
}

int ekt_dpi_cube_d(int x, int y, int z)
{
    return (&frame.d[0][0])[ekt_cube_index(x & 31, y & 31, z & 15)];
}

int ekt_dpi_cube_v(int x, int y, int z)
{
    return (&frame.v[0][0])[ekt_cube_index(x & 31, y & 31, z & 15)];
}

int ekt_dpi_cube_r_value(int x, int y, int z)
{
    return (&frame.r[0][0])[ekt_cube_index(x & 31, y & 31, z & 15)];
}

int ekt_dpi_matrix_d(int row, int col)
{
    return frame.d[row & (EKT_N - 1)][col & (EKT_N - 1)];
}

int ekt_dpi_matrix_v(int row, int col)
{
    return frame.v[row & (EKT_N - 1)][col & (EKT_N - 1)];
}

int ekt_dpi_frame_half(void)
{
    return frame.half;
}

int ekt_dpi_frame_failure(void)
{
    return frame.failure;
}

int ekt_dpi_frame_corrected(void)
{
    return frame.corrected;
}

int ekt_dpi_frame_skipped(int h)
{
    if (h < 1 || h > EKT_NHALF) {
        return 0;
    }
    return frame.skipped[h];
}

/* Adaptive coefficient of the last frame */
int ekt_dpi_frame_coef(int h)
{
    if (h < 1 || h > frame.half) {
        return 0;
    }
    return frame.coef[h];
}

int ekt_dpi_frame_sr(void)
{
    return (int)frame.sr;
}

int ekt_dpi_frame_nb(int h)
{
    if (h < 1 || h > frame.half) {
        return 0;
    }
    return (int)frame.nb[h];
}

int ekt_dpi_frame_sc(int h)
{
    if (h < 1 || h > frame.half) {
        return 0;
    }
    return (int)frame.sc[h];
}

/* Word index of a pass: row or column, 32 z + y (X), 32 z + x (Y) or 32 y + x (Z), -1 outside */
int ekt_dpi_frame_word_skipped(int h, int index)
{
    ekt_pass_t pass;
    if (h < 1 || h > EKT_NHALF) {
        return 1;
    }
    ekt_pass(&frame.prof, h, &pass);
    if (index < 0 || index >= pass.words) {
        return -1;
    }
    return frame.word_skipped[h][index];
}

int ekt_dpi_frame_word_w(int h, int index, int pos)
{
    ekt_pass_t pass;
    if (h < 1 || h > EKT_NHALF) {
        return 0;
    }
    ekt_pass(&frame.prof, h, &pass);
    if (index < 0 || index >= pass.words) {
        return -1;
    }
    return frame.word_w[h][index * pass.length + (pos & (pass.length - 1))];
}

/* Passes and words of the last frame that ran, h from 1 to frame_half; -1 outside */
int ekt_dpi_frame_pass_codeword(int h)
{
    if (h < 1 || h > frame.half) {
        return -1;
    }
    return frame.cw[h];
}

int ekt_dpi_frame_pass_changed(int h)
{
    if (h < 1 || h > frame.half) {
        return -1;
    }
    return frame.chg[h];
}

int ekt_dpi_frame_word_codeword(int h, int index)
{
    ekt_pass_t pass;
    if (h < 1 || h > frame.half) {
        return -1;
    }
    ekt_pass(&frame.prof, h, &pass);
    if (index < 0 || index >= pass.words) {
        return -1;
    }
    return frame.word_codeword[h][index];
}

int ekt_dpi_frame_word_changed(int h, int index)
{
    ekt_pass_t pass;
    if (h < 1 || h > frame.half) {
        return -1;
    }
    ekt_pass(&frame.prof, h, &pass);
    if (index < 0 || index >= pass.words) {
        return -1;
    }
    return frame.word_changed[h][index];
}

/* D after pass h (0 before the first) of flat sample 128 row + col, or 1024 z + 32 y + x */
int ekt_dpi_frame_pass_d(int h, int flat)
{
    return ekt_frame_pass_d(&frame, h, flat);
}

int ekt_dpi_frame_words(int h)
{
    ekt_pass_t pass;
    ekt_pass(&frame.prof, h, &pass);
    return pass.words;
}

/* 0 rows, 1 columns, 2 X, 3 Y, 4 Z */
int ekt_dpi_frame_direction(int h)
{
    ekt_pass_t pass;
    ekt_pass(&frame.prof, h, &pass);
    return pass.dir;
}

/* One word */

void ekt_dpi_word_rprime(int pos, int value)
{
    word.rprime[pos & (EKT_N - 1)] = value;
}

void ekt_dpi_word_dold(int pos, int bit_value)
{
    word.dold[pos & (EKT_N - 1)] = bit_value & 1;
}

/* length 128 for codes 0 to 2; 32 (X, Y) or 16 (Z) for code 3 */
void ekt_dpi_word_decode_len(int q, int code, int length, int shortening, int beta, int coef)
{
    word.q = q;
    word.code = clamp(code, 0, EKT_CODE_3D);
    word.length = word.code != EKT_CODE_3D ? EKT_N : length == EKT_N_Z ? EKT_N_Z : EKT_N_XY;
    word.shortening = clamp(shortening, 0, word.length == EKT_N_Z ? 0 : shortening_limit(word.code));
    word.beta = beta;
    word.coef = clamp(coef, 0, 255);
    ekt_word_decode(&word);
}

void ekt_dpi_word_decode_coef(int q, int code, int shortening, int beta, int coef)
{
    ekt_dpi_word_decode_len(q, clamp(code, 0, 2), EKT_N, shortening, beta, coef);
}

void ekt_dpi_word_decode(int q, int code, int shortening, int beta, int alpha)
{
    ekt_dpi_word_decode_coef(q, code, shortening, beta, 8 * alpha);
}

int ekt_dpi_word_syndrome(int power)
{
    return power == 1 ? word.s1 : power == 3 ? word.s3 : power == 5 ? word.s5 : 0;
}

int ekt_dpi_word_parity(void)
{
    return word.parity;
}

int ekt_dpi_word_minmag(void)
{
    return word.minmag;
}

int ekt_dpi_word_least(int i)
{
    return (i >= 0 && i < EKT_NLEAST) ? word.least[i] : -1;
}

int ekt_dpi_word_cand_ok(int pattern)
{
    return word.cand_ok[pattern & (EKT_NPAT - 1)];
}

int ekt_dpi_word_cand_nerr(int pattern)
{
    return word.cand_nerr[pattern & (EKT_NPAT - 1)];
}

int ekt_dpi_word_cand_err(int pattern, int i)
{
    int n = pattern & (EKT_NPAT - 1);
    return (i >= 0 && i < word.cand_nerr[n]) ? word.cand_err[n][i] : -1;
}

int ekt_dpi_word_cand_metric(int pattern)
{
    return word.cand_metric[pattern & (EKT_NPAT - 1)];
}

int ekt_dpi_word_decision(void)
{
    return word.decision;
}

int ekt_dpi_word_ncomp(void)
{
    return word.ncomp;
}

int ekt_dpi_word_comp(int i)
{
    return (i >= 0 && i < word.ncomp) ? word.comp[i] : -1;
}

int ekt_dpi_word_w(int pos)
{
    return word.w[pos & (EKT_N - 1)];
}

int ekt_dpi_word_v(int pos)
{
    return word.v[pos & (EKT_N - 1)];
}

int ekt_dpi_word_d(int pos)
{
    return word.d[pos & (EKT_N - 1)];
}

int ekt_dpi_word_codeword(void)
{
    return word.codeword;
}

int ekt_dpi_word_changed(void)
{
    return word.changed;
}

int ekt_dpi_word_wsum(void)
{
    return word.wsum;
}

int ekt_dpi_word_bcount(void)
{
    return word.bcount;
}

/* Algebraic decoding */

void ekt_dpi_alg(int code, int shortening, int s1, int s3, int s5, int p0, int p1, int p2, int p3, int p4)
{
    int least[EKT_NLEAST] = {p0, p1, p2, p3, p4};
    ekt_alg_patterns(clamp(code, 0, 2), shortening, s1 & 0x7F, s3 & 0x7F, s5 & 0x7F, least, alg_ok, alg_nerr,
                     alg_err);
}

void ekt_dpi_alg_len(int code, int length, int shortening, int s1, int s3, int s5, int p0, int p1, int p2, int p3,
                     int p4)
{
    int least[EKT_NLEAST] = {p0, p1, p2, p3, p4};
    ekt_alg_patterns_len(clamp(code, 0, EKT_CODE_3D), code == EKT_CODE_3D ? length : EKT_N, shortening, s1 & 0x7F,
                         s3 & 0x7F, s5 & 0x7F, least, alg_ok, alg_nerr, alg_err);
}

int ekt_dpi_alg_ok(int pattern)
{
    return alg_ok[pattern & (EKT_NPAT - 1)];
}

int ekt_dpi_alg_nerr(int pattern)
{
    return alg_nerr[pattern & (EKT_NPAT - 1)];
}

int ekt_dpi_alg_err(int pattern, int i)
{
    int n = pattern & (EKT_NPAT - 1);
    return (i >= 0 && i < alg_nerr[n]) ? alg_err[n][i] : -1;
}

/* GF(2^7) */

int ekt_dpi_gf_mul(int a, int b)
{
    ekt_gf_init();
    return ekt_gf_mul(a & 0x7F, b & 0x7F);
}

int ekt_dpi_gf_inv(int a)
{
    ekt_gf_init();
    return ekt_gf_inv(a & 0x7F);
}

int ekt_dpi_pos_syndrome(int pos, int power)
{
    ekt_gf_init();
    return ekt_pos_syndrome(pos, power);
}

/* GF(2^5) or GF(2^4), by the line length 32 or 16 */
int ekt_dpi_gf_mul_len(int length, int a, int b)
{
    ekt_gf_init();
    return length == EKT_N ? ekt_gf_mul(a & 0x7F, b & 0x7F) : ekt_small_mul(length, a, b);
}

int ekt_dpi_gf_inv_len(int length, int a)
{
    ekt_gf_init();
    return length == EKT_N ? ekt_gf_inv(a & 0x7F) : ekt_small_inv(length, a);
}

int ekt_dpi_pos_syndrome_len(int length, int pos, int power)
{
    ekt_gf_init();
    return ekt_line_syndrome(length, pos, power);
}

/* Encoder; code 3 takes s_rows = s_y and s_cols = s_x */

void ekt_dpi_enc_begin(int code, int s_rows, int s_cols)
{
    enc_code = clamp(code, 0, EKT_CODE_3D);
    enc_s_rows = clamp(s_rows, 0, shortening_limit(enc_code));
    enc_s_cols = clamp(s_cols, 0, shortening_limit(enc_code));
    enc_count = 0;
    memset(enc_info, 0, sizeof(enc_info));
}

void ekt_dpi_enc_bit(int bit_value)
{
    if (enc_count < (long)sizeof(enc_info)) {
        enc_info[enc_count] = (uint8_t)(bit_value & 1);
    }
    enc_count++;
}

void ekt_dpi_enc_end(void)
{
    long total = ekt_info_count(enc_code, enc_s_rows, enc_s_cols);
    ekt_encode_frame(enc_code, enc_s_rows, enc_s_cols, enc_info, enc_count < total ? enc_count : total, enc_coded);
}

/* The beat count is the bits received over 32, rounded up, as in frame_end */
int ekt_dpi_enc_user(void)
{
    long expected = (ekt_info_count(enc_code, enc_s_rows, enc_s_cols) + 31) / 32;
    return (enc_count + 31) / 32 != expected;
}

int ekt_dpi_enc_beats(void)
{
    return (ekt_coded_count(enc_code, enc_s_rows, enc_s_cols) + 31) / 32;
}

int ekt_dpi_enc_data(int beat)
{
    int total = ekt_coded_count(enc_code, enc_s_rows, enc_s_cols);
    uint32_t data = 0;
    for (int b = 0; b < 32; b++) {
        int n = beat * 32 + b;
        if (n >= 0 && n < total && enc_coded[n]) {
            data |= 1u << b;
        }
    }
    return (int)data;
}

/* Coded bit n of the last encoded frame, in input order */
int ekt_dpi_enc_coded(int n)
{
    if (n < 0 || n >= ekt_coded_count(enc_code, enc_s_rows, enc_s_cols)) {
        return 0;
    }
    return enc_coded[n];
}

#ifdef __cplusplus
}
#endif
