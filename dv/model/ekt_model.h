/* Elkford-TPC bit-exact reference model */
#ifndef EKT_MODEL_H
#define EKT_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define EKT_N 128
#define EKT_NPAT 16
#define EKT_NLEAST 5
#define EKT_NCOMP 3
#define EKT_NHALF 16
#define EKT_NPROF 8
#define EKT_SMAX 48
#define EKT_MAX_ERR 3
#define EKT_SAMPLES (EKT_N * EKT_N)

/* three-dimensional code: X and Y lines of 32 over GF(2^5), Z lines of 16 over GF(2^4) */
#define EKT_CODE_3D 3
#define EKT_N_XY 32
#define EKT_N_Z 16
#define EKT_K_XY 26
#define EKT_K_Z 11
#define EKT_SMAX_3D 12
#define EKT_LIMIT_3D 5
#define EKT_MAX_WORDS 1024

/* pass directions */
#define EKT_DIR_ROW 0
#define EKT_DIR_COL 1
#define EKT_DIR_X 2
#define EKT_DIR_Y 3
#define EKT_DIR_Z 4

/* status word on the output TUSER of the TLAST beat */
#define EKT_ST_HALF_LSB 0
#define EKT_ST_CORR_LSB 5
#define EKT_ST_FAIL_BIT 20
#define EKT_ST_LENERR_BIT 21
#define EKT_ST_PROF_LSB 22

/* soft output byte, 32 to a 256-bit beat */
#define EKT_SOFT_POS 32
#define EKT_SOFT_WORDS 8
#define EKT_SB_MAG_MASK 0x3F
#define EKT_SB_SIGN_BIT 6
#define EKT_SB_D_BIT 7

typedef struct {
    int code;
    int s_rows;
    int s_cols;
    int limit;
    int early_term;
    int threshold;
    int export_soft;
    int adapt;
    int alpha[EKT_NHALF + 1];
    int beta[EKT_NHALF + 1];
} ekt_profile_t;

/* One word as a lane sees it; length is 128, or 32 or 16 with code 3 */
typedef struct {
    int q;
    int code;
    int length;
    int shortening;
    int coef; /* A, 1/128 units */
    int beta;
    int rprime[EKT_N];
    int dold[EKT_N];

    int y[EKT_N];
    int s1, s3, s5;
    int parity;
    int minmag;
    int least[EKT_NLEAST];

    int cand_ok[EKT_NPAT];
    int cand_nerr[EKT_NPAT];
    int cand_err[EKT_NPAT][EKT_MAX_ERR];
    int cand_metric[EKT_NPAT];
    int decision;
    int ncomp;
    int comp[EKT_NCOMP];

    int w[EKT_N];
    int v[EKT_N];
    int d[EKT_N];
    int codeword;
    int changed;

    /* adaptive statistics over the unshortened positions */
    int wsum;
    int bcount;
} ekt_word_t;

/* One frame, matrix indexed [row][col]. A cube frame keeps sample (x, y, z)
   at flat index 1024 z + 32 y + x of the same arrays. */
typedef struct {
    int q;
    int profile_idx;
    ekt_profile_t prof;
    int8_t r[EKT_N][EKT_N];
    int8_t v[EKT_N][EKT_N];
    uint8_t d[EKT_N][EKT_N];

    int half;
    int failure;
    int corrected;
    int lenerr;
    int converged;
    int cw[EKT_NHALF + 1];
    int chg[EKT_NHALF + 1];
    int skipped[EKT_NHALF + 1];
    int decoded[EKT_NHALF + 1];

    /* adaptive coefficient: S_R, then N_B, S_C and A of every half-iteration */
    int64_t sr;
    int sr_given;
    int64_t nb[EKT_NHALF + 1];
    int64_t sc[EKT_NHALF + 1];
    int coef[EKT_NHALF + 1];

    /* by word index of the pass; W of decoded words only, at index x length + position */
    uint8_t word_skipped[EKT_NHALF + 1][EKT_MAX_WORDS];
    int16_t word_w[EKT_NHALF + 1][EKT_SAMPLES];
    uint8_t word_codeword[EKT_NHALF + 1][EKT_MAX_WORDS];
    uint8_t word_changed[EKT_NHALF + 1][EKT_MAX_WORDS];

    /* D after each pass, one bit per flat sample; pass 0 is the D that ingress writes */
    uint8_t pass_d[EKT_NHALF + 1][EKT_SAMPLES / 8];
} ekt_frame_t;

/* Words of one pass. Position j of word i is flat sample base + j x stride. */
typedef struct {
    int dir;
    int words;
    int length;
    int shortening;
} ekt_pass_t;

/* GF(2^7) on x^7 + x + 1 */
void ekt_gf_init(void);
int ekt_gf_mul(int a, int b);
int ekt_gf_inv(int a);
int ekt_gf_log(int a);
int ekt_gf_exp(int e);
int ekt_pos_syndrome(int pos, int power);

/* GF(2^5) on x^5 + x^2 + 1 and GF(2^4) on x^4 + x + 1, chosen by the word length 32 or 16 */
int ekt_small_mul(int length, int a, int b);
int ekt_small_inv(int length, int a);
int ekt_small_log(int length, int a);
int ekt_small_exp(int length, int e);

/* S1 of a one at position pos of a word of length 128, 32 or 16; power 3 and 5 only at 128 */
int ekt_line_syndrome(int length, int pos, int power);

/* code parameters; k and t of code 3 are those of its X and Y component */
int ekt_code_k(int code);
int ekt_code_t(int code);
int ekt_line_k(int code, int length);
int ekt_rmax(int q);
int ekt_vmax(int q);

/* profiles */
void ekt_profile_reset(ekt_profile_t *prof, int q);
int ekt_profile_valid(const ekt_profile_t *prof, int q);

/* algebraic decoding of one pattern; returns 1 for a candidate */
int ekt_alg_decode(int code, int shortening, int s1, int s3, int s5, int err[EKT_MAX_ERR], int *nerr);

int ekt_alg_decode_len(int code, int length, int shortening, int s1, int s3, int s5, int err[EKT_MAX_ERR],
                       int *nerr);

/* all 16 patterns from the syndromes of y and p0..p4 */
void ekt_alg_patterns(int code, int shortening, int s1, int s3, int s5, const int least[EKT_NLEAST],
                      int ok[EKT_NPAT], int nerr[EKT_NPAT], int err[EKT_NPAT][EKT_MAX_ERR]);
void ekt_alg_patterns_len(int code, int length, int shortening, int s1, int s3, int s5, const int least[EKT_NLEAST],
                          int ok[EKT_NPAT], int nerr[EKT_NPAT], int err[EKT_NPAT][EKT_MAX_ERR]);

/* flip set of pattern n as a bit mask over p0..p4 */
int ekt_pattern_mask(int pattern);

/* word level: fills the word from rprime, dold and the parameters */
void ekt_word_check(ekt_word_t *word);
void ekt_word_decode(ekt_word_t *word);
void ekt_word_skip(ekt_word_t *word);

/* passes and lines; a cube line index is 32 z + y (X), 32 z + x (Y) or 32 y + x (Z) */
int ekt_passes(const ekt_profile_t *prof);
void ekt_pass(const ekt_profile_t *prof, int h, ekt_pass_t *pass);
int ekt_word_whole(const ekt_profile_t *prof, const ekt_pass_t *pass, int index);
int ekt_word_base(const ekt_pass_t *pass, int index);
int ekt_word_stride(const ekt_pass_t *pass);
int ekt_flat_shortened(const ekt_profile_t *prof, int flat);
int ekt_cube_index(int x, int y, int z);

/* frame level */
void ekt_frame_init(ekt_frame_t *frame, int q, const ekt_profile_t *prof, int profile_idx);
void ekt_frame_set_r(ekt_frame_t *frame, int row, int col, int r_value);
void ekt_frame_set_cube_r(ekt_frame_t *frame, int x, int y, int z, int r_value);
void ekt_frame_load_samples(ekt_frame_t *frame, const int *samples, long count);
void ekt_frame_set_sr(ekt_frame_t *frame, int64_t sr);
void ekt_frame_decode(ekt_frame_t *frame);
int ekt_frame_pass_d(const ekt_frame_t *frame, int h, int flat);
int ekt_coef_table(const ekt_profile_t *prof, int h);
int ekt_coef_adaptive(const ekt_profile_t *prof, int h, int64_t sr, int64_t sc_prev, int64_t nb_prev);
int ekt_frame_status(const ekt_frame_t *frame);
int ekt_frame_info_bits(const ekt_frame_t *frame);
int ekt_frame_info_bit(const ekt_frame_t *frame, int n);
int ekt_info_flat(const ekt_profile_t *prof, int n);
int ekt_frame_out_beats(const ekt_frame_t *frame);
uint32_t ekt_frame_out_word(const ekt_frame_t *frame, int beat);
int ekt_frame_soft_value(const ekt_frame_t *frame, int n);
int ekt_frame_soft_byte(const ekt_frame_t *frame, int n);
int ekt_frame_soft_beats(const ekt_frame_t *frame);
uint32_t ekt_frame_soft_word(const ekt_frame_t *frame, int beat, int word);
int ekt_sample_to_r(int sample_code, int q);

/* clock-enabled lane-cycles of a decoded frame with decoded words steered onto the lowest lanes */
int ekt_lane_span(int mpar, int alg_lat);
long ekt_frame_lane_cycles(const ekt_frame_t *frame, int mpar, int span);
long ekt_frame_reference_cycles(const ekt_profile_t *prof, int mpar);

/* encoder: info bits in output order, coded bits in input order */
int ekt_info_count(int code, int s_rows, int s_cols);
int ekt_coded_count(int code, int s_rows, int s_cols);
int ekt_coded_flat(int code, int s_rows, int s_cols, int n);
void ekt_encode_word(int code, uint8_t word[EKT_N]);
void ekt_encode_line(int length, uint8_t *word);
void ekt_encode_frame(int code, int s_rows, int s_cols, const uint8_t *info, long info_count, uint8_t *coded);

/* floating-point model: the profile's rule, or the ideal adaptive one */
#define EKT_FLOAT_PROFILE 0
#define EKT_FLOAT_IDEAL 1

typedef struct {
    int half;
    int failure;
    int skipped[EKT_NHALF + 1];
    double sr;
    double nb[EKT_NHALF + 1];
    double sc[EKT_NHALF + 1];
    double coef[EKT_NHALF + 1];
} ekt_float_result_t;

/* r_in and d_out by flat sample index, as in the frame */
void ekt_float_decode(const ekt_profile_t *prof, int mode, const double *r_in, uint8_t d_out[EKT_N][EKT_N],
                      ekt_float_result_t *result);

#ifdef __cplusplus
}
#endif

#endif
