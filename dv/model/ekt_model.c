/* Elkford-TPC bit-exact reference model */
#include "ekt_model.h"

#include <string.h>

#define GF_SIZE 128
#define GF_ORDER 127
#define GF_POLY 0x83

static int gf_exp_table[2 * GF_ORDER];
static int gf_log_table[GF_SIZE];
static int gf_ready;

/* syndromes of a one at position j, S1 | S3 << 7 | S5 << 14 */
static uint32_t pos_syndrome_table[EKT_N];

/* roots of u^2 + u = c and of v^3 + v = c */
static int quad_count[GF_SIZE];
static int quad_root[GF_SIZE];
static int cubic_count[GF_SIZE];
static int cubic_root[GF_SIZE][3];

/* generator polynomials without the leading term, bit i = coefficient of x^i */
static uint32_t generator_low[3];
static int generator_degree[3];

static const int pattern_masks[EKT_NPAT] = {
    0x00, 0x01, 0x02, 0x04, 0x08, 0x10, 0x03, 0x05, 0x09, 0x11, 0x06, 0x0A, 0x12, 0x0C, 0x14, 0x18,
};

static const int reset_alpha[EKT_NHALF] = {0, 4, 6, 8, 10, 12, 13, 14, 15, 15, 15, 15, 15, 15, 15, 15};
static const int reset_beta[EKT_NHALF] = {3, 5, 7, 9, 11, 13, 14, 15, 15, 15, 15, 15, 15, 15, 15, 15};

/* GF(2^7) */

int ekt_gf_mul(int a, int b)
{
    if (a == 0 || b == 0) {
        return 0;
    }
    return gf_exp_table[gf_log_table[a] + gf_log_table[b]];
}

int ekt_gf_inv(int a)
{
    if (a == 0) {
        return 0;
    }
    return gf_exp_table[(GF_ORDER - gf_log_table[a]) % GF_ORDER];
}

int ekt_gf_log(int a)
{
    return gf_log_table[a & (GF_SIZE - 1)];
}

int ekt_gf_exp(int e)
{
    e %= GF_ORDER;
    if (e < 0) {
        e += GF_ORDER;
    }
    return gf_exp_table[e];
}

static int gf_div(int a, int b)
{
    return ekt_gf_mul(a, ekt_gf_inv(b));
}

static int gf_sqrt(int a)
{
    if (a == 0) {
        return 0;
    }
    return gf_exp_table[(gf_log_table[a] * 64) % GF_ORDER];
}

static int locator_position(int x)
{
    return 126 - gf_log_table[x];
}

int ekt_pos_syndrome(int pos, int power)
{
    if (pos < 0 || pos > 126) {
        return 0;
    }
    return ekt_gf_exp(power * (126 - pos));
}

/* binary polynomial product, bit i = coefficient of x^i */
static uint32_t binary_poly_mul(uint32_t a, uint32_t b)
{
    uint32_t product = 0;
    for (int i = 0; i < 32; i++) {
        if ((b >> i) & 1u) {
            product ^= a << i;
        }
    }
    return product;
}

static uint32_t minimal_poly(int power)
{
    int coeff[8] = {1, 0, 0, 0, 0, 0, 0, 0};
    int degree = 0;
    int e = power % GF_ORDER;

    /* multiply (x + alpha^e) over the conjugates of alpha^power */
    do {
        int root = gf_exp_table[e];
        for (int i = degree + 1; i > 0; i--) {
            coeff[i] = coeff[i - 1] ^ ekt_gf_mul(coeff[i], root);
        }
        coeff[0] = ekt_gf_mul(coeff[0], root);
        degree++;
        e = (e * 2) % GF_ORDER;
    } while (e != power % GF_ORDER);

    uint32_t poly = 0;
    for (int i = 0; i <= degree; i++) {
        poly |= (uint32_t)(coeff[i] & 1) << i;
    }
    return poly;
}

void ekt_gf_init(void)
{
    if (gf_ready) {
        return;
    }

    int x = 1;
    for (int e = 0; e < GF_ORDER; e++) {
        gf_exp_table[e] = x;
        gf_exp_table[e + GF_ORDER] = x;
        gf_log_table[x] = e;
        x <<= 1;
        if (x & GF_SIZE) {
            x ^= GF_POLY;
        }
    }
    gf_log_table[0] = 0;

    for (int j = 0; j < EKT_N; j++) {
        pos_syndrome_table[j] = 0;
        if (j < 127) {
            pos_syndrome_table[j] = (uint32_t)ekt_pos_syndrome(j, 1) | ((uint32_t)ekt_pos_syndrome(j, 3) << 7) |
                                    ((uint32_t)ekt_pos_syndrome(j, 5) << 14);
        }
    }

    /* root tables */
    memset(quad_count, 0, sizeof(quad_count));
    memset(cubic_count, 0, sizeof(cubic_count));
    for (int u = 0; u < GF_SIZE; u++) {
        int c2 = ekt_gf_mul(u, u) ^ u;
        quad_root[c2] = u;
        quad_count[c2]++;
        int c3 = ekt_gf_mul(ekt_gf_mul(u, u), u) ^ u;
        if (cubic_count[c3] < 3) {
            cubic_root[c3][cubic_count[c3]] = u;
        }
        cubic_count[c3]++;
    }

    /* generators of t = 3, 2, 1 */
    uint32_t m1 = minimal_poly(1);
    uint32_t m3 = minimal_poly(3);
    uint32_t m5 = minimal_poly(5);
    uint32_t g[3];
    g[2] = m1;
    g[1] = binary_poly_mul(m1, m3);
    g[0] = binary_poly_mul(g[1], m5);
    for (int code = 0; code < 3; code++) {
        int degree = 31;
        while (degree > 0 && !((g[code] >> degree) & 1u)) {
            degree--;
        }
        generator_degree[code] = degree;
        generator_low[code] = g[code] & ((1u << degree) - 1u);
    }

    gf_ready = 1;
}

/* Code parameters */

int ekt_code_k(int code)
{
    return code == 0 ? 106 : code == 1 ? 113 : 120;
}

int ekt_code_t(int code)
{
    return code == 0 ? 3 : code == 1 ? 2 : 1;
}

int ekt_rmax(int q)
{
    return (1 << (q - 1)) - 1;
}

int ekt_vmax(int q)
{
    return (1 << q) - 1;
}

static int sat(int x, int limit)
{
    return x > limit ? limit : x < -limit ? -limit : x;
}

static int abs_int(int x)
{
    return x < 0 ? -x : x;
}

static int syndromes_zero(int code, int s1, int s3, int s5)
{
    int t = ekt_code_t(code);
    return s1 == 0 && (t < 2 || s3 == 0) && (t < 3 || s5 == 0);
}

/* Profiles */

void ekt_profile_reset(ekt_profile_t *prof, int q)
{
    memset(prof, 0, sizeof(*prof));
    prof->code = 0;
    prof->limit = 4;
    prof->early_term = 1;
    prof->threshold = ekt_vmax(q);
    for (int h = 1; h <= EKT_NHALF; h++) {
        prof->alpha[h] = reset_alpha[h - 1];
        prof->beta[h] = reset_beta[h - 1] << (q - 4);
    }
}

int ekt_profile_valid(const ekt_profile_t *prof, int q)
{
    if (prof->code < 0 || prof->code > 2) {
        return 0;
    }
    if (prof->s_rows < 0 || prof->s_rows > EKT_SMAX || prof->s_cols < 0 || prof->s_cols > EKT_SMAX) {
        return 0;
    }
    if (prof->limit < 1 || prof->limit > 8 || prof->threshold < 0 || prof->threshold > ekt_vmax(q)) {
        return 0;
    }
    for (int h = 1; h <= EKT_NHALF; h++) {
        if (prof->alpha[h] < 0 || prof->alpha[h] > 16 || prof->beta[h] < 0 || prof->beta[h] >= (2 << q)) {
            return 0;
        }
    }
    return 1;
}

/* Algebraic decoding */

int ekt_pattern_mask(int pattern)
{
    return pattern_masks[pattern & (EKT_NPAT - 1)];
}

static int quadratic_roots(int s1, int s2, int roots[2])
{
    if (s1 == 0 || s2 == 0) {
        return 0;
    }
    int c = gf_div(s2, ekt_gf_mul(s1, s1));
    if (quad_count[c] != 2) {
        return 0;
    }
    int u = quad_root[c];
    roots[0] = ekt_gf_mul(s1, u);
    roots[1] = ekt_gf_mul(s1, u ^ 1);
    return 2;
}

/* roots of z^3 + a z^2 + b z + c, with z = w + a and w = sqrt(p) v */
static int cubic_roots(int a, int b, int c, int roots[3])
{
    if (c == 0) {
        return 0;
    }
    int p = ekt_gf_mul(a, a) ^ b;
    int r = ekt_gf_mul(a, b) ^ c;
    if (p == 0) {
        return 0;
    }
    int sp = gf_sqrt(p);
    int k = gf_div(r, ekt_gf_mul(sp, p));
    if (cubic_count[k] != 3) {
        return 0;
    }
    for (int i = 0; i < 3; i++) {
        roots[i] = ekt_gf_mul(sp, cubic_root[k][i]) ^ a;
    }
    return 3;
}

static void sort_small(int *values, int count)
{
    for (int i = 1; i < count; i++) {
        int value = values[i];
        int j = i - 1;
        while (j >= 0 && values[j] > value) {
            values[j + 1] = values[j];
            j--;
        }
        values[j + 1] = value;
    }
}

int ekt_alg_decode(int code, int shortening, int s1, int s3, int s5, int err[EKT_MAX_ERR], int *nerr)
{
    int t = ekt_code_t(code);
    int roots[3];
    int count = -1;

    *nerr = 0;
    if (t == 1) {
        count = 0;
        if (s1 != 0) {
            roots[0] = s1;
            count = 1;
        }
    } else if (t == 2) {
        int s1_cubed = ekt_gf_mul(ekt_gf_mul(s1, s1), s1);
        if (s1 == 0) {
            count = s3 == 0 ? 0 : -1;
        } else if (s1_cubed == s3) {
            roots[0] = s1;
            count = 1;
        } else {
            int s2 = gf_div(s1_cubed ^ s3, s1);
            count = quadratic_roots(s1, s2, roots);
            if (count == 0) {
                count = -1;
            }
        }
    } else {
        int s1_squared = ekt_gf_mul(s1, s1);
        int delta = ekt_gf_mul(s1_squared, s1) ^ s3;
        if (delta == 0) {
            if (s1 == 0 && s3 == 0 && s5 == 0) {
                count = 0;
            } else if (s1 != 0 && s5 == ekt_gf_mul(ekt_gf_mul(s1_squared, s1_squared), s1)) {
                roots[0] = s1;
                count = 1;
            }
        } else {
            int s2 = gf_div(ekt_gf_mul(s1_squared, s3) ^ s5, delta);
            int s3_sigma = delta ^ ekt_gf_mul(s1, s2);
            if (s3_sigma != 0) {
                count = cubic_roots(s1, s2, s3_sigma, roots);
            } else if (s2 != 0) {
                count = quadratic_roots(s1, s2, roots);
            } else {
                count = 0;
            }
            if (count == 0) {
                count = -1;
            }
        }
    }

    if (count < 0) {
        return 0;
    }
    for (int i = 0; i < count; i++) {
        err[i] = locator_position(roots[i]);
        if (err[i] < shortening) {
            return 0;
        }
    }
    sort_small(err, count);
    *nerr = count;
    return 1;
}

void ekt_alg_patterns(int code, int shortening, int s1, int s3, int s5, const int least[EKT_NLEAST],
                      int ok[EKT_NPAT], int nerr[EKT_NPAT], int err[EKT_NPAT][EKT_MAX_ERR])
{
    ekt_gf_init();
    for (int n = 0; n < EKT_NPAT; n++) {
        uint32_t syn = (uint32_t)s1 | ((uint32_t)s3 << 7) | ((uint32_t)s5 << 14);
        int mask = pattern_masks[n];
        for (int i = 0; i < EKT_NLEAST; i++) {
            if (((mask >> i) & 1) && least[i] >= 0 && least[i] < 127) {
                syn ^= pos_syndrome_table[least[i]];
            }
        }
        ok[n] = ekt_alg_decode(code, shortening, syn & 0x7F, (syn >> 7) & 0x7F, (syn >> 14) & 0x7F, err[n], &nerr[n]);
        if (!ok[n]) {
            nerr[n] = 0;
        }
    }
}

/* Word level */

typedef struct {
    uint64_t lo;
    uint64_t hi;
} bits128_t;

static void bits_flip(bits128_t *bits, int pos)
{
    if (pos < 64) {
        bits->lo ^= 1ull << pos;
    } else {
        bits->hi ^= 1ull << (pos - 64);
    }
}

static int bits_get(const bits128_t *bits, int pos)
{
    return pos < 64 ? (int)((bits->lo >> pos) & 1u) : (int)((bits->hi >> (pos - 64)) & 1u);
}

void ekt_word_check(ekt_word_t *word)
{
    int vmax = ekt_vmax(word->q);
    uint32_t syn = 0;
    int parity = 0;
    int minmag = vmax;

    ekt_gf_init();
    for (int j = 0; j < EKT_N; j++) {
        if (j < word->shortening) {
            word->rprime[j] = vmax;
        }
        int rp = word->rprime[j];
        int mag = abs_int(rp);
        word->y[j] = rp < 0;
        if (word->y[j]) {
            syn ^= pos_syndrome_table[j];
            parity ^= 1;
        }
        if (mag < minmag) {
            minmag = mag;
        }
    }
    word->s1 = (int)(syn & 0x7F);
    word->s3 = (int)((syn >> 7) & 0x7F);
    word->s5 = (int)((syn >> 14) & 0x7F);
    word->parity = parity;
    word->minmag = minmag;
}

static void find_least(ekt_word_t *word)
{
    int mags[EKT_NLEAST];
    int count = 0;

    /* positions arrive in ascending order, so an equal magnitude never displaces */
    for (int j = word->shortening; j < EKT_N; j++) {
        int mag = abs_int(word->rprime[j]);
        if (count == EKT_NLEAST && mag >= mags[EKT_NLEAST - 1]) {
            continue;
        }
        int i = count < EKT_NLEAST ? count++ : EKT_NLEAST - 1;
        while (i > 0 && mags[i - 1] > mag) {
            mags[i] = mags[i - 1];
            word->least[i] = word->least[i - 1];
            i--;
        }
        mags[i] = mag;
        word->least[i] = j;
    }
    for (int i = count; i < EKT_NLEAST; i++) {
        word->least[i] = -1;
    }
}

static int soft_scale(int w, int coef, int vmax)
{
    int mag = (coef * abs_int(w) + 64) >> 7;
    if (mag > vmax) {
        mag = vmax;
    }
    return w < 0 ? -mag : mag;
}

static void word_finish(ekt_word_t *word)
{
    int vmax = ekt_vmax(word->q);
    word->changed = 0;
    for (int j = 0; j < EKT_N; j++) {
        word->v[j] = soft_scale(word->w[j], word->coef, vmax);
        if (j < word->shortening) {
            word->v[j] = 0;
            word->d[j] = 0;
        }
        if (word->d[j] != word->dold[j]) {
            word->changed = 1;
        }
    }
}

static void word_clear_patterns(ekt_word_t *word)
{
    memset(word->cand_ok, 0, sizeof(word->cand_ok));
    memset(word->cand_nerr, 0, sizeof(word->cand_nerr));
    memset(word->cand_err, 0, sizeof(word->cand_err));
    memset(word->cand_metric, 0, sizeof(word->cand_metric));
    word->decision = -1;
    word->ncomp = 0;
    for (int i = 0; i < EKT_NCOMP; i++) {
        word->comp[i] = -1;
    }
    word->wsum = 0;
    word->bcount = 0;
}

static void word_skip_checked(ekt_word_t *word)
{
    word_clear_patterns(word);
    for (int i = 0; i < EKT_NLEAST; i++) {
        word->least[i] = -1;
    }
    for (int j = 0; j < EKT_N; j++) {
        word->d[j] = word->y[j];
        word->w[j] = word->y[j] ? -word->beta : word->beta;
    }
    word->bcount = EKT_N - word->shortening;
    word->codeword = 1;
    word_finish(word);
}

void ekt_word_skip(ekt_word_t *word)
{
    ekt_word_check(word);
    word_skip_checked(word);
}

static void word_decode_checked(ekt_word_t *word)
{
    bits128_t y_bits = {0, 0};
    bits128_t cand[EKT_NPAT];
    int order[EKT_NPAT];
    int ncand = 0;

    word_clear_patterns(word);
    find_least(word);
    ekt_alg_patterns(word->code, word->shortening, word->s1, word->s3, word->s5, word->least, word->cand_ok,
                     word->cand_nerr, word->cand_err);

    for (int j = 0; j < EKT_N; j++) {
        if (word->y[j]) {
            bits_flip(&y_bits, j);
        }
    }

    /* candidates and metrics */
    for (int n = 0; n < EKT_NPAT; n++) {
        if (!word->cand_ok[n]) {
            continue;
        }
        bits128_t c = y_bits;
        int mask = pattern_masks[n];
        for (int i = 0; i < EKT_NLEAST; i++) {
            if (((mask >> i) & 1) && word->least[i] >= 0 && word->least[i] < 127) {
                bits_flip(&c, word->least[i]);
            }
        }
        for (int i = 0; i < word->cand_nerr[n]; i++) {
            bits_flip(&c, word->cand_err[n][i]);
        }
        int parity = __builtin_popcountll(c.lo) + __builtin_popcountll(c.hi & ~(1ull << 63));
        c.hi = (c.hi & ~(1ull << 63)) | ((uint64_t)(parity & 1) << 63);

        uint64_t diff_lo = c.lo ^ y_bits.lo;
        uint64_t diff_hi = c.hi ^ y_bits.hi;
        int metric = 0;
        while (diff_lo) {
            metric += abs_int(word->rprime[__builtin_ctzll(diff_lo)]);
            diff_lo &= diff_lo - 1;
        }
        while (diff_hi) {
            metric += abs_int(word->rprime[64 + __builtin_ctzll(diff_hi)]);
            diff_hi &= diff_hi - 1;
        }
        word->cand_metric[n] = metric;
        cand[n] = c;

        /* insert by metric, then pattern index */
        int i = ncand++;
        while (i > 0 && word->cand_metric[order[i - 1]] > metric) {
            order[i] = order[i - 1];
            i--;
        }
        order[i] = n;
    }

    /* decision and distinct competitors */
    int chosen[1 + EKT_NCOMP];
    int nchosen = 0;
    for (int i = 0; i < ncand && nchosen < 1 + EKT_NCOMP; i++) {
        int n = order[i];
        int duplicate = 0;
        for (int k = 0; k < nchosen; k++) {
            if (cand[chosen[k]].lo == cand[n].lo && cand[chosen[k]].hi == cand[n].hi) {
                duplicate = 1;
                break;
            }
        }
        if (!duplicate) {
            chosen[nchosen++] = n;
        }
    }

    if (nchosen == 0) {
        for (int j = 0; j < EKT_N; j++) {
            word->d[j] = word->y[j];
            word->w[j] = 0;
        }
        word->codeword = 0;
        word_finish(word);
        return;
    }

    word->decision = chosen[0];
    word->ncomp = nchosen - 1;
    for (int k = 1; k < nchosen; k++) {
        word->comp[k - 1] = chosen[k];
    }

    /* soft output, later competitors first so that the first one to differ wins */
    const bits128_t *dec = &cand[chosen[0]];
    int metric_d = word->cand_metric[chosen[0]];
    bits128_t from_comp = {0, 0};
    for (int j = 0; j < EKT_N; j++) {
        int d = bits_get(dec, j);
        word->d[j] = d;
        word->w[j] = d ? -word->beta : word->beta;
    }
    for (int k = nchosen - 1; k >= 1; k--) {
        int gap = word->cand_metric[chosen[k]] - metric_d;
        uint64_t diff[2] = {cand[chosen[k]].lo ^ dec->lo, cand[chosen[k]].hi ^ dec->hi};
        from_comp.lo |= diff[0];
        from_comp.hi |= diff[1];
        for (int half = 0; half < 2; half++) {
            while (diff[half]) {
                int j = 64 * half + __builtin_ctzll(diff[half]);
                word->w[j] = (word->d[j] ? -gap : gap) - word->rprime[j];
                diff[half] &= diff[half] - 1;
            }
        }
    }

    /* adaptive statistics */
    for (int j = word->shortening; j < EKT_N; j++) {
        if (bits_get(&from_comp, j)) {
            word->wsum += abs_int(word->w[j]);
        } else {
            word->bcount++;
        }
    }
    word->codeword = 1;
    word_finish(word);
}

void ekt_word_decode(ekt_word_t *word)
{
    ekt_word_check(word);
    word_decode_checked(word);
}

/* Frame level */

int ekt_sample_to_r(int sample_code, int q)
{
    int mag = sample_code & ((1 << (q - 1)) - 1);
    return ((sample_code >> (q - 1)) & 1) ? -mag : mag;
}

void ekt_frame_init(ekt_frame_t *frame, int q, const ekt_profile_t *prof, int profile_idx)
{
    int rmax = ekt_rmax(q);

    ekt_gf_init();
    memset(frame, 0, sizeof(*frame));
    frame->q = q;
    frame->prof = *prof;
    frame->profile_idx = profile_idx;
    for (int i = 0; i < EKT_N; i++) {
        for (int j = 0; j < EKT_N; j++) {
            if (i < prof->s_rows || j < prof->s_cols) {
                frame->r[i][j] = (int8_t)rmax;
            }
        }
    }
}

void ekt_frame_set_r(ekt_frame_t *frame, int row, int col, int r_value)
{
    if (row < frame->prof.s_rows || col < frame->prof.s_cols || row >= EKT_N || col >= EKT_N) {
        return;
    }
    int rmax = ekt_rmax(frame->q);
    frame->r[row][col] = (int8_t)sat(r_value, rmax);
    frame->v[row][col] = 0;
    frame->d[row][col] = r_value < 0;
}

void ekt_frame_load_samples(ekt_frame_t *frame, const int *samples, long count)
{
    int width = EKT_N - frame->prof.s_cols;
    long expected = (long)(EKT_N - frame->prof.s_rows) * width;
    long expected_beats = (expected + 31) / 32;
    long beats = (count + 31) / 32;
    long used = count < expected ? count : expected;

    int64_t sr = 0;
    for (long n = 0; n < used; n++) {
        int row = frame->prof.s_rows + (int)(n / width);
        int col = frame->prof.s_cols + (int)(n % width);
        int r_value = ekt_sample_to_r(samples[n], frame->q);
        ekt_frame_set_r(frame, row, col, r_value);
        sr += abs_int(r_value);
    }
    ekt_frame_set_sr(frame, sr);
    frame->lenerr = beats != expected_beats;
}

void ekt_frame_set_sr(ekt_frame_t *frame, int64_t sr)
{
    frame->sr = sr;
    frame->sr_given = 1;
}

/* Effective coefficient A in 1/128 units */
int ekt_coef_table(const ekt_profile_t *prof, int h)
{
    return 8 * prof->alpha[h >= EKT_NHALF ? EKT_NHALF : h + 1];
}

int ekt_coef_adaptive(const ekt_profile_t *prof, int h, int64_t sr, int64_t sc_prev, int64_t nb_prev)
{
    int64_t base = ekt_coef_table(prof, h);
    if (h < 2) {
        return (int)base;
    }
    int64_t estimate = sc_prev + nb_prev * prof->beta[h];
    if (estimate == 0) {
        return (int)base;
    }
    int64_t coef = base * sr / estimate;
    return coef > 255 ? 255 : (int)coef;
}

static int64_t frame_sum_r(const ekt_frame_t *frame)
{
    int64_t sum = 0;
    for (int i = frame->prof.s_rows; i < EKT_N; i++) {
        for (int j = frame->prof.s_cols; j < EKT_N; j++) {
            sum += abs_int(frame->r[i][j]);
        }
    }
    return sum;
}

void ekt_frame_decode(ekt_frame_t *frame)
{
    const ekt_profile_t *prof = &frame->prof;
    int vmax = ekt_vmax(frame->q);
    int h;
    ekt_word_t word;

    ekt_gf_init();
    memset(frame->cw, 0, sizeof(frame->cw));
    memset(frame->chg, 0, sizeof(frame->chg));
    memset(frame->skipped, 0, sizeof(frame->skipped));
    memset(frame->decoded, 0, sizeof(frame->decoded));
    memset(frame->word_skipped, 0, sizeof(frame->word_skipped));
    memset(frame->nb, 0, sizeof(frame->nb));
    memset(frame->sc, 0, sizeof(frame->sc));
    memset(frame->coef, 0, sizeof(frame->coef));
    frame->converged = 0;
    if (!frame->sr_given) {
        frame->sr = frame_sum_r(frame);
    }

    word.q = frame->q;
    word.code = prof->code;
    for (h = 1; h <= 2 * prof->limit; h++) {
        int rows = h & 1;
        int shortening = rows ? prof->s_cols : prof->s_rows;
        int whole = rows ? prof->s_rows : prof->s_cols;
        int all_codewords = 1;
        int any_changed = 0;

        if (prof->adapt && h >= 2) {
            frame->coef[h] = ekt_coef_adaptive(prof, h, frame->sr, frame->sc[h - 1], frame->nb[h - 1]);
        } else {
            frame->coef[h] = ekt_coef_table(prof, h);
        }
        word.shortening = shortening;
        word.coef = frame->coef[h];
        word.beta = prof->beta[h];

        for (int index = 0; index < EKT_N; index++) {
            /* wholly shortened words hold zeros and are always skipped */
            if (index < whole) {
                for (int j = 0; j < EKT_N; j++) {
                    uint8_t *d = rows ? &frame->d[index][j] : &frame->d[j][index];
                    int8_t *v = rows ? &frame->v[index][j] : &frame->v[j][index];
                    if (*d) {
                        any_changed = 1;
                    }
                    *d = 0;
                    *v = 0;
                }
                frame->skipped[h]++;
                frame->word_skipped[h][index] = 1;
                continue;
            }

            for (int j = 0; j < EKT_N; j++) {
                int r = rows ? frame->r[index][j] : frame->r[j][index];
                int v = rows ? frame->v[index][j] : frame->v[j][index];
                word.rprime[j] = sat(r + v, vmax);
                word.dold[j] = rows ? frame->d[index][j] : frame->d[j][index];
            }

            ekt_word_check(&word);
            if (syndromes_zero(prof->code, word.s1, word.s3, word.s5) && !word.parity &&
                word.minmag > prof->threshold) {
                word_skip_checked(&word);
                frame->skipped[h]++;
                frame->word_skipped[h][index] = 1;
            } else {
                word_decode_checked(&word);
                frame->decoded[h]++;
                for (int j = 0; j < EKT_N; j++) {
                    frame->word_w[h][index][j] = (int16_t)word.w[j];
                }
            }

            for (int j = 0; j < EKT_N; j++) {
                if (rows) {
                    frame->d[index][j] = (uint8_t)word.d[j];
                    frame->v[index][j] = (int8_t)word.v[j];
                } else {
                    frame->d[j][index] = (uint8_t)word.d[j];
                    frame->v[j][index] = (int8_t)word.v[j];
                }
            }
            frame->nb[h] += word.bcount;
            frame->sc[h] += word.wsum;
            all_codewords &= word.codeword;
            any_changed |= word.changed;
        }

        frame->cw[h] = all_codewords;
        frame->chg[h] = any_changed;
        if (h >= 2 && frame->cw[h - 1] && frame->cw[h] && !frame->chg[h - 1] && !frame->chg[h]) {
            frame->converged = 1;
            if (prof->early_term) {
                break;
            }
        }
    }
    if (h > 2 * prof->limit) {
        h = 2 * prof->limit;
    }

    frame->half = h;
    frame->failure = !(frame->cw[h - 1] && frame->cw[h] && !frame->chg[h]);
    frame->corrected = 0;
    for (int i = 0; i < EKT_N; i++) {
        for (int j = 0; j < EKT_N; j++) {
            frame->corrected += frame->d[i][j] != (frame->r[i][j] < 0);
        }
    }
}

int ekt_frame_status(const ekt_frame_t *frame)
{
    return (frame->half << EKT_ST_HALF_LSB) | (frame->corrected << EKT_ST_CORR_LSB) |
           (frame->failure << EKT_ST_FAIL_BIT) | (frame->lenerr << EKT_ST_LENERR_BIT) |
           ((frame->profile_idx & 7) << EKT_ST_PROF_LSB);
}

int ekt_info_count(int code, int s_rows, int s_cols)
{
    int k = ekt_code_k(code);
    return (k - s_rows) * (k - s_cols);
}

int ekt_coded_count(int s_rows, int s_cols)
{
    return (EKT_N - s_rows) * (EKT_N - s_cols);
}

int ekt_frame_info_bits(const ekt_frame_t *frame)
{
    return ekt_info_count(frame->prof.code, frame->prof.s_rows, frame->prof.s_cols);
}

int ekt_frame_info_bit(const ekt_frame_t *frame, int n)
{
    int width = ekt_code_k(frame->prof.code) - frame->prof.s_cols;
    return frame->d[frame->prof.s_rows + n / width][frame->prof.s_cols + n % width];
}

int ekt_frame_out_beats(const ekt_frame_t *frame)
{
    return (ekt_frame_info_bits(frame) + 31) / 32;
}

uint32_t ekt_frame_out_word(const ekt_frame_t *frame, int beat)
{
    int total = ekt_frame_info_bits(frame);
    uint32_t data = 0;
    for (int b = 0; b < 32; b++) {
        int n = beat * 32 + b;
        if (n >= 0 && n < total && ekt_frame_info_bit(frame, n)) {
            data |= 1u << b;
        }
    }
    return data;
}

/* Soft output of an exported frame. R and V are what the frame holds after its
   last half-iteration, so R'_out is the R' that the next one would have read. */
int ekt_frame_soft_value(const ekt_frame_t *frame, int n)
{
    int width = ekt_code_k(frame->prof.code) - frame->prof.s_cols;
    int row = frame->prof.s_rows + n / width;
    int col = frame->prof.s_cols + n % width;
    return sat(frame->r[row][col] + frame->v[row][col], ekt_vmax(frame->q));
}

int ekt_frame_soft_byte(const ekt_frame_t *frame, int n)
{
    int value = ekt_frame_soft_value(frame, n);
    return (ekt_frame_info_bit(frame, n) << EKT_SB_D_BIT) | ((value < 0) << EKT_SB_SIGN_BIT) |
           (abs_int(value) & EKT_SB_MAG_MASK);
}

int ekt_frame_soft_beats(const ekt_frame_t *frame)
{
    return (ekt_frame_info_bits(frame) + EKT_SOFT_POS - 1) / EKT_SOFT_POS;
}

/* word w of a beat holds bytes 4w to 4w+3, byte 4w in its low bits */
uint32_t ekt_frame_soft_word(const ekt_frame_t *frame, int beat, int word)
{
    int total = ekt_frame_info_bits(frame);
    uint32_t data = 0;
    for (int i = 0; i < 4; i++) {
        int n = beat * EKT_SOFT_POS + 4 * word + i;
        if (n >= 0 && n < total && word >= 0 && word < EKT_SOFT_WORDS) {
            data |= (uint32_t)ekt_frame_soft_byte(frame, n) << (8 * i);
        }
    }
    return data;
}

/* Encoder */

void ekt_encode_word(int code, uint8_t word[EKT_N])
{
    int k = ekt_code_k(code);
    int degree;
    uint32_t low;
    uint32_t rem = 0;

    ekt_gf_init();
    degree = generator_degree[code];
    low = generator_low[code];
    for (int j = 0; j < k; j++) {
        uint32_t feedback = (uint32_t)(word[j] & 1) ^ ((rem >> (degree - 1)) & 1u);
        rem = (rem << 1) & ((1u << degree) - 1u);
        if (feedback) {
            rem ^= low;
        }
    }

    int parity = 0;
    for (int j = 0; j < k; j++) {
        parity ^= word[j] & 1;
    }
    for (int j = k; j < 127; j++) {
        word[j] = (uint8_t)((rem >> (126 - j)) & 1u);
        parity ^= word[j];
    }
    word[127] = (uint8_t)parity;
}

void ekt_encode_frame(int code, int s_rows, int s_cols, const uint8_t *info, long info_count, uint8_t *coded)
{
    static uint8_t matrix[EKT_N][EKT_N];
    uint8_t column[EKT_N];
    int k = ekt_code_k(code);
    int width = k - s_cols;
    long total = (long)(k - s_rows) * width;

    memset(matrix, 0, sizeof(matrix));
    for (long n = 0; n < total && n < info_count; n++) {
        matrix[s_rows + n / width][s_cols + n % width] = info[n] & 1;
    }

    /* information rows */
    for (int i = 0; i < k; i++) {
        ekt_encode_word(code, matrix[i]);
    }

    /* checks of the information columns */
    for (int j = 0; j < k; j++) {
        for (int i = 0; i < k; i++) {
            column[i] = matrix[i][j];
        }
        ekt_encode_word(code, column);
        for (int i = k; i < EKT_N; i++) {
            matrix[i][j] = column[i];
        }
    }

    /* The checks on checks come from the parity rows, encoded as rows. The RTL
       takes them from its column registers, so the two paths check each other. */
    for (int i = k; i < EKT_N; i++) {
        ekt_encode_word(code, matrix[i]);
    }

    long n = 0;
    for (int i = s_rows; i < EKT_N; i++) {
        for (int j = s_cols; j < EKT_N; j++) {
            coded[n++] = matrix[i][j];
        }
    }
}

/* Lane clock-enable prediction. Word i of a band is tile row or column i, and
 * the decoded words of a band go to lanes 0, 1, ... in order of i. A lane that
 * takes a band keeps a gate open from the band's first receive word to its last
 * emit output, span cycles, and bands start every max(128/m, 16) cycles. The
 * frame's half-iterations follow each other with no gap, as they do when the
 * other context's half-iterations fill the gaps between them. */
int ekt_lane_span(int mpar, int alg_lat)
{
    return 2 * (EKT_N / mpar) + alg_lat + 25;
}

long ekt_frame_lane_cycles(const ekt_frame_t *frame, int mpar, int span)
{
    int tiles = EKT_N / mpar;
    int band_cycles = tiles > 16 ? tiles : 16;
    long total = 0;

    for (int lane = 0; lane < mpar; lane++) {
        long open_until = -1;
        for (int h = 1; h <= frame->half; h++) {
            for (int band = 0; band < tiles; band++) {
                int decoded = 0;
                for (int i = 0; i < mpar; i++) {
                    decoded += !frame->word_skipped[h][band * mpar + i];
                }
                if (lane >= decoded) {
                    continue;
                }
                long start = ((long)(h - 1) * tiles + band) * band_cycles;
                long end = start + span;
                total += end - (start > open_until ? start : open_until);
                open_until = end;
            }
        }
    }
    return total;
}

long ekt_frame_reference_cycles(int limit, int mpar)
{
    int tiles = EKT_N / mpar;
    int band_cycles = tiles > 16 ? tiles : 16;
    return 2L * limit * tiles * band_cycles;
}
