/* Elkford-TPC bit-exact reference model */
#include "ekt_model.h"

#include <stdio.h>
#include <stdlib.h>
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

/* GF(2^5) and GF(2^4), with S1 of a one at each position of a line */
typedef struct {
    int size;
    int order;
    int poly;
    int exp[2 * (EKT_N_XY - 1)];
    int log[EKT_N_XY];
    int syndrome[EKT_N_XY];
} small_field_t;

static small_field_t field_xy;
static small_field_t field_z;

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

/* GF(2^5) and GF(2^4) */

static void small_field_init(small_field_t *field, int size, int poly)
{
    int x = 1;

    field->size = size;
    field->order = size - 1;
    field->poly = poly;
    for (int e = 0; e < field->order; e++) {
        field->exp[e] = x;
        field->exp[e + field->order] = x;
        field->log[x] = e;
        x <<= 1;
        if (x & size) {
            x ^= poly;
        }
    }
    field->log[0] = 0;

    /* a line is as long as the field, its last position the parity */
    for (int j = 0; j < size; j++) {
        field->syndrome[j] = j < size - 1 ? field->exp[size - 2 - j] : 0;
    }
}

static const small_field_t *small_field(int length)
{
    return length == EKT_N_Z ? &field_z : &field_xy;
}

int ekt_small_mul(int length, int a, int b)
{
    const small_field_t *field = small_field(length);
    a &= field->order;
    b &= field->order;
    if (a == 0 || b == 0) {
        return 0;
    }
    return field->exp[field->log[a] + field->log[b]];
}

int ekt_small_inv(int length, int a)
{
    const small_field_t *field = small_field(length);
    a &= field->order;
    if (a == 0) {
        return 0;
    }
    return field->exp[(field->order - field->log[a]) % field->order];
}

int ekt_small_log(int length, int a)
{
    const small_field_t *field = small_field(length);
    return field->log[a & field->order];
}

int ekt_small_exp(int length, int e)
{
    const small_field_t *field = small_field(length);
    e %= field->order;
    if (e < 0) {
        e += field->order;
    }
    return field->exp[e];
}

int ekt_line_syndrome(int length, int pos, int power)
{
    if (length != EKT_N_XY && length != EKT_N_Z) {
        return ekt_pos_syndrome(pos, power);
    }
    if (power != 1 || pos < 0 || pos >= length) {
        return 0;
    }
    return small_field(length)->syndrome[pos];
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

    small_field_init(&field_xy, EKT_N_XY, 0x25);
    small_field_init(&field_z, EKT_N_Z, 0x13);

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
    return code == 0 ? 106 : code == 1 ? 113 : code == 2 ? 120 : EKT_K_XY;
}

int ekt_code_t(int code)
{
    return code == 0 ? 3 : code == 1 ? 2 : 1;
}

int ekt_line_k(int code, int length)
{
    return length == EKT_N_XY ? EKT_K_XY : length == EKT_N_Z ? EKT_K_Z : ekt_code_k(code);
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
    if (prof->code < 0 || prof->code > EKT_CODE_3D) {
        return 0;
    }
    if (prof->code == EKT_CODE_3D &&
        (prof->s_rows > EKT_SMAX_3D || prof->s_cols > EKT_SMAX_3D || prof->limit > EKT_LIMIT_3D)) {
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

/* t = 1 in GF(2^5) or GF(2^4): S1 names the error position directly */
int ekt_alg_decode_len(int code, int length, int shortening, int s1, int s3, int s5, int err[EKT_MAX_ERR],
                       int *nerr)
{
    if (length != EKT_N_XY && length != EKT_N_Z) {
        return ekt_alg_decode(code, shortening, s1, s3, s5, err, nerr);
    }
    *nerr = 0;
    s1 &= length - 1;
    if (s1 == 0) {
        return 1;
    }
    err[0] = length - 2 - small_field(length)->log[s1];
    if (err[0] < shortening) {
        return 0;
    }
    *nerr = 1;
    return 1;
}

void ekt_alg_patterns_len(int code, int length, int shortening, int s1, int s3, int s5,
                          const int least[EKT_NLEAST], int ok[EKT_NPAT], int nerr[EKT_NPAT],
                          int err[EKT_NPAT][EKT_MAX_ERR])
{
    ekt_gf_init();
    if (length != EKT_N_XY && length != EKT_N_Z) {
        ekt_alg_patterns(code, shortening, s1, s3, s5, least, ok, nerr, err);
        return;
    }
    const small_field_t *field = small_field(length);
    for (int n = 0; n < EKT_NPAT; n++) {
        int syn = s1 & field->order;
        int mask = pattern_masks[n];
        for (int i = 0; i < EKT_NLEAST; i++) {
            if (((mask >> i) & 1) && least[i] >= 0 && least[i] < length - 1) {
                syn ^= field->syndrome[least[i]];
            }
        }
        ok[n] = ekt_alg_decode_len(code, length, shortening, syn, 0, 0, err[n], &nerr[n]);
        if (!ok[n]) {
            nerr[n] = 0;
        }
    }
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

/* sets the last position of a length-n word for even parity */
static void bits_even(bits128_t *bits, int n)
{
    int parity = (__builtin_popcountll(bits->lo) + __builtin_popcountll(bits->hi) - bits_get(bits, n - 1)) & 1;
    if (bits_get(bits, n - 1) != parity) {
        bits_flip(bits, n - 1);
    }
}

/* a word that does not name a cube line length is a square word */
static int word_length(const ekt_word_t *word)
{
    return word->length == EKT_N_XY || word->length == EKT_N_Z ? word->length : EKT_N;
}

void ekt_word_check(ekt_word_t *word)
{
    int vmax = ekt_vmax(word->q);
    int n = word_length(word);
    const int *small_syndrome = n == EKT_N ? NULL : small_field(n)->syndrome;
    uint32_t syn = 0;
    int parity = 0;
    int minmag = vmax;

    ekt_gf_init();
    for (int j = 0; j < EKT_N; j++) {
        if (j >= n) {
            word->y[j] = 0;
            continue;
        }
        if (j < word->shortening) {
            word->rprime[j] = vmax;
        }
        int rp = word->rprime[j];
        int mag = abs_int(rp);
        word->y[j] = rp < 0;
        if (word->y[j]) {
            syn ^= small_syndrome ? (uint32_t)small_syndrome[j] : pos_syndrome_table[j];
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
    int n = word_length(word);

    /* positions arrive in ascending order, so an equal magnitude never displaces */
    for (int j = word->shortening; j < n; j++) {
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
    int n = word_length(word);
    word->changed = 0;
    for (int j = 0; j < EKT_N; j++) {
        if (j >= n) {
            word->w[j] = 0;
            word->v[j] = 0;
            word->d[j] = 0;
            continue;
        }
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
    int n = word_length(word);

    word_clear_patterns(word);
    for (int i = 0; i < EKT_NLEAST; i++) {
        word->least[i] = -1;
    }
    for (int j = 0; j < n; j++) {
        word->d[j] = word->y[j];
        word->w[j] = word->y[j] ? -word->beta : word->beta;
    }
    word->bcount = n - word->shortening;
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
    int n_len = word_length(word);

    word_clear_patterns(word);
    find_least(word);
    ekt_alg_patterns_len(word->code, n_len, word->shortening, word->s1, word->s3, word->s5, word->least,
                         word->cand_ok, word->cand_nerr, word->cand_err);

    for (int j = 0; j < n_len; j++) {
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
            if (((mask >> i) & 1) && word->least[i] >= 0 && word->least[i] < n_len - 1) {
                bits_flip(&c, word->least[i]);
            }
        }
        for (int i = 0; i < word->cand_nerr[n]; i++) {
            bits_flip(&c, word->cand_err[n][i]);
        }
        bits_even(&c, n_len);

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
        for (int j = 0; j < n_len; j++) {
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
    for (int j = 0; j < n_len; j++) {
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
    for (int j = word->shortening; j < n_len; j++) {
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

int ekt_cube_index(int x, int y, int z)
{
    return (EKT_N_XY * z + y) * EKT_N_XY + x;
}

int ekt_passes(const ekt_profile_t *prof)
{
    return (prof->code == EKT_CODE_3D ? 3 : 2) * prof->limit;
}

/* rows on odd half-iterations; X, Y and Z in turn in the cube */
void ekt_pass(const ekt_profile_t *prof, int h, ekt_pass_t *pass)
{
    if (prof->code != EKT_CODE_3D) {
        pass->dir = (h & 1) ? EKT_DIR_ROW : EKT_DIR_COL;
        pass->words = EKT_N;
        pass->length = EKT_N;
        pass->shortening = (h & 1) ? prof->s_cols : prof->s_rows;
        return;
    }
    switch (h % 3) {
    case 1:
        pass->dir = EKT_DIR_X;
        pass->words = EKT_N_XY * EKT_N_Z;
        pass->length = EKT_N_XY;
        pass->shortening = prof->s_cols;
        break;
    case 2:
        pass->dir = EKT_DIR_Y;
        pass->words = EKT_N_XY * EKT_N_Z;
        pass->length = EKT_N_XY;
        pass->shortening = prof->s_rows;
        break;
    default:
        pass->dir = EKT_DIR_Z;
        pass->words = EKT_N_XY * EKT_N_XY;
        pass->length = EKT_N_Z;
        pass->shortening = 0;
        break;
    }
}

int ekt_word_whole(const ekt_profile_t *prof, const ekt_pass_t *pass, int index)
{
    switch (pass->dir) {
    case EKT_DIR_ROW:
        return index < prof->s_rows;
    case EKT_DIR_COL:
        return index < prof->s_cols;
    case EKT_DIR_X:
        return (index & 31) < prof->s_rows;
    case EKT_DIR_Y:
        return (index & 31) < prof->s_cols;
    default:
        return (index & 31) < prof->s_cols || (index >> 5) < prof->s_rows;
    }
}

int ekt_word_base(const ekt_pass_t *pass, int index)
{
    switch (pass->dir) {
    case EKT_DIR_ROW:
        return index * EKT_N;
    case EKT_DIR_X:
        return index * EKT_N_XY;
    case EKT_DIR_Y:
        return (index >> 5) * EKT_N_XY * EKT_N_XY + (index & 31);
    default:
        return index;
    }
}

int ekt_word_stride(const ekt_pass_t *pass)
{
    switch (pass->dir) {
    case EKT_DIR_ROW:
    case EKT_DIR_X:
        return 1;
    case EKT_DIR_COL:
        return EKT_N;
    case EKT_DIR_Y:
        return EKT_N_XY;
    default:
        return EKT_N_XY * EKT_N_XY;
    }
}

int ekt_flat_shortened(const ekt_profile_t *prof, int flat)
{
    if (prof->code == EKT_CODE_3D) {
        return (flat & 31) < prof->s_cols || ((flat >> 5) & 31) < prof->s_rows;
    }
    return (flat >> 7) < prof->s_rows || (flat & (EKT_N - 1)) < prof->s_cols;
}

void ekt_frame_init(ekt_frame_t *frame, int q, const ekt_profile_t *prof, int profile_idx)
{
    int rmax = ekt_rmax(q);

    ekt_gf_init();
    memset(frame, 0, sizeof(*frame));
    frame->q = q;
    frame->prof = *prof;
    frame->profile_idx = profile_idx;
    int8_t *r = &frame->r[0][0];
    for (int flat = 0; flat < EKT_SAMPLES; flat++) {
        if (ekt_flat_shortened(prof, flat)) {
            r[flat] = (int8_t)rmax;
        }
    }
}

static void frame_set_flat(ekt_frame_t *frame, int flat, int r_value)
{
    if (flat < 0 || flat >= EKT_SAMPLES || ekt_flat_shortened(&frame->prof, flat)) {
        return;
    }
    int rmax = ekt_rmax(frame->q);
    (&frame->r[0][0])[flat] = (int8_t)sat(r_value, rmax);
    (&frame->v[0][0])[flat] = 0;
    (&frame->d[0][0])[flat] = r_value < 0;
}

void ekt_frame_set_r(ekt_frame_t *frame, int row, int col, int r_value)
{
    if (row < 0 || col < 0 || row >= EKT_N || col >= EKT_N) {
        return;
    }
    frame_set_flat(frame, row * EKT_N + col, r_value);
}

void ekt_frame_set_cube_r(ekt_frame_t *frame, int x, int y, int z, int r_value)
{
    if (x < 0 || y < 0 || z < 0 || x >= EKT_N_XY || y >= EKT_N_XY || z >= EKT_N_Z) {
        return;
    }
    frame_set_flat(frame, ekt_cube_index(x, y, z), r_value);
}

void ekt_frame_load_samples(ekt_frame_t *frame, const int *samples, long count)
{
    const ekt_profile_t *prof = &frame->prof;
    long expected = ekt_coded_count(prof->code, prof->s_rows, prof->s_cols);
    long expected_beats = (expected + 31) / 32;
    long beats = (count + 31) / 32;
    long used = count < expected ? count : expected;

    int64_t sr = 0;
    for (long n = 0; n < used; n++) {
        int r_value = ekt_sample_to_r(samples[n], frame->q);
        frame_set_flat(frame, ekt_coded_flat(prof->code, prof->s_rows, prof->s_cols, (int)n), r_value);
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
    const int8_t *r = &frame->r[0][0];
    int64_t sum = 0;
    for (int flat = 0; flat < EKT_SAMPLES; flat++) {
        if (!ekt_flat_shortened(&frame->prof, flat)) {
            sum += abs_int(r[flat]);
        }
    }
    return sum;
}

/* The square code stops after one row and one column pass without a change,
   the cube after one X, Y and Z pass, so every direction's lines are codewords. */
static int frame_window(const ekt_profile_t *prof)
{
    return prof->code == EKT_CODE_3D ? 3 : 2;
}

static void frame_keep_d(ekt_frame_t *frame, int h)
{
    const uint8_t *d = &frame->d[0][0];
    uint8_t *kept = frame->pass_d[h];

    memset(kept, 0, sizeof(frame->pass_d[h]));
    for (int flat = 0; flat < EKT_SAMPLES; flat++) {
        if (d[flat]) {
            kept[flat >> 3] |= (uint8_t)(1u << (flat & 7));
        }
    }
}

int ekt_frame_pass_d(const ekt_frame_t *frame, int h, int flat)
{
    if (h < 0 || h > frame->half || flat < 0 || flat >= EKT_SAMPLES) {
        return -1;
    }
    return (frame->pass_d[h][flat >> 3] >> (flat & 7)) & 1;
}

void ekt_frame_decode(ekt_frame_t *frame)
{
    const ekt_profile_t *prof = &frame->prof;
    int vmax = ekt_vmax(frame->q);
    int passes = ekt_passes(prof);
    int window = frame_window(prof);
    int8_t *r = &frame->r[0][0];
    int8_t *v = &frame->v[0][0];
    uint8_t *d = &frame->d[0][0];
    int h;
    ekt_pass_t pass;
    ekt_word_t word;

    ekt_gf_init();
    memset(frame->cw, 0, sizeof(frame->cw));
    memset(frame->chg, 0, sizeof(frame->chg));
    memset(frame->skipped, 0, sizeof(frame->skipped));
    memset(frame->decoded, 0, sizeof(frame->decoded));
    memset(frame->word_skipped, 0, sizeof(frame->word_skipped));
    memset(frame->word_codeword, 0, sizeof(frame->word_codeword));
    memset(frame->word_changed, 0, sizeof(frame->word_changed));
    memset(frame->pass_d, 0, sizeof(frame->pass_d));
    memset(frame->nb, 0, sizeof(frame->nb));
    memset(frame->sc, 0, sizeof(frame->sc));
    memset(frame->coef, 0, sizeof(frame->coef));
    frame->converged = 0;
    if (!frame->sr_given) {
        frame->sr = frame_sum_r(frame);
    }

    frame_keep_d(frame, 0);

    word.q = frame->q;
    word.code = prof->code;
    for (h = 1; h <= passes; h++) {
        int all_codewords = 1;
        int any_changed = 0;

        ekt_pass(prof, h, &pass);
        int stride = ekt_word_stride(&pass);
        if (prof->adapt && h >= 2) {
            frame->coef[h] = ekt_coef_adaptive(prof, h, frame->sr, frame->sc[h - 1], frame->nb[h - 1]);
        } else {
            frame->coef[h] = ekt_coef_table(prof, h);
        }
        word.length = pass.length;
        word.shortening = pass.shortening;
        word.coef = frame->coef[h];
        word.beta = prof->beta[h];

        for (int index = 0; index < pass.words; index++) {
            int base = ekt_word_base(&pass, index);

            /* wholly shortened words hold zeros and are always skipped */
            if (ekt_word_whole(prof, &pass, index)) {
                for (int j = 0; j < pass.length; j++) {
                    int flat = base + j * stride;
                    if (d[flat]) {
                        any_changed = 1;
                        frame->word_changed[h][index] = 1;
                    }
                    d[flat] = 0;
                    v[flat] = 0;
                }
                frame->skipped[h]++;
                frame->word_skipped[h][index] = 1;
                frame->word_codeword[h][index] = 1;
                continue;
            }

            for (int j = 0; j < pass.length; j++) {
                int flat = base + j * stride;
                word.rprime[j] = sat(r[flat] + v[flat], vmax);
                word.dold[j] = d[flat];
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
                for (int j = 0; j < pass.length; j++) {
                    frame->word_w[h][index * pass.length + j] = (int16_t)word.w[j];
                }
            }

            for (int j = 0; j < pass.length; j++) {
                int flat = base + j * stride;
                d[flat] = (uint8_t)word.d[j];
                v[flat] = (int8_t)word.v[j];
            }
            frame->nb[h] += word.bcount;
            frame->sc[h] += word.wsum;
            frame->word_codeword[h][index] = (uint8_t)word.codeword;
            frame->word_changed[h][index] = (uint8_t)word.changed;
            all_codewords &= word.codeword;
            any_changed |= word.changed;
        }

        frame->cw[h] = all_codewords;
        frame->chg[h] = any_changed;
        frame_keep_d(frame, h);
        if (h >= window) {
            int quiet = 1;
            for (int i = 0; i < window; i++) {
                quiet &= frame->cw[h - i] && !frame->chg[h - i];
            }
            if (quiet) {
                frame->converged = 1;
                if (prof->early_term) {
                    break;
                }
            }
        }
    }
    if (h > passes) {
        h = passes;
    }

    /* Clear only when the whole window decoded to codewords and its last passes
       kept D. In the cube two passes are not enough, because a Y pass can move a
       grid of bits that is a Y codeword by a Z codeword, which leaves every Y-line
       and Z-line a codeword and 16 X-lines with odd parity. */
    frame->half = h;
    frame->failure = 0;
    for (int i = 0; i < window; i++) {
        if (h - i < 1 || !frame->cw[h - i] || (i < window - 1 && frame->chg[h - i])) {
            frame->failure = 1;
        }
    }
    frame->corrected = 0;
    for (int flat = 0; flat < EKT_SAMPLES; flat++) {
        frame->corrected += d[flat] != (r[flat] < 0);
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
    if (code == EKT_CODE_3D) {
        return (EKT_K_XY - s_rows) * (EKT_K_XY - s_cols) * EKT_K_Z;
    }
    int k = ekt_code_k(code);
    return (k - s_rows) * (k - s_cols);
}

int ekt_coded_count(int code, int s_rows, int s_cols)
{
    if (code == EKT_CODE_3D) {
        return (EKT_N_XY - s_rows) * (EKT_N_XY - s_cols) * EKT_N_Z;
    }
    return (EKT_N - s_rows) * (EKT_N - s_cols);
}

/* flat index of sample n of a region of planes, each a rows x width rectangle at (s_rows, s_cols) */
static int region_flat(int code, int s_rows, int s_cols, int rows, int width, int n)
{
    if (code == EKT_CODE_3D) {
        int plane = n / (rows * width);
        int rest = n % (rows * width);
        return ekt_cube_index(s_cols + rest % width, s_rows + rest / width, plane);
    }
    return (s_rows + n / width) * EKT_N + s_cols + n % width;
}

int ekt_coded_flat(int code, int s_rows, int s_cols, int n)
{
    int size = code == EKT_CODE_3D ? EKT_N_XY : EKT_N;
    return region_flat(code, s_rows, s_cols, size - s_rows, size - s_cols, n);
}

int ekt_info_flat(const ekt_profile_t *prof, int n)
{
    int k = ekt_code_k(prof->code);
    return region_flat(prof->code, prof->s_rows, prof->s_cols, k - prof->s_rows, k - prof->s_cols, n);
}

int ekt_frame_info_bits(const ekt_frame_t *frame)
{
    return ekt_info_count(frame->prof.code, frame->prof.s_rows, frame->prof.s_cols);
}

int ekt_frame_info_bit(const ekt_frame_t *frame, int n)
{
    return (&frame->d[0][0])[ekt_info_flat(&frame->prof, n)];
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
   last pass, so R'_out is the R' that the next one would have read. */
int ekt_frame_soft_value(const ekt_frame_t *frame, int n)
{
    int flat = ekt_info_flat(&frame->prof, n);
    return sat((&frame->r[0][0])[flat] + (&frame->v[0][0])[flat], ekt_vmax(frame->q));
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

/* The generator of a cube line is the field polynomial, the minimal polynomial of alpha. */
void ekt_encode_line(int length, uint8_t *word)
{
    ekt_gf_init();
    const small_field_t *field = small_field(length);
    int degree = length == EKT_N_Z ? 4 : 5;
    int k = length - 1 - degree;
    uint32_t low = (uint32_t)field->poly & (uint32_t)field->order;
    uint32_t rem = 0;
    int parity = 0;

    for (int j = 0; j < k; j++) {
        uint32_t feedback = (uint32_t)(word[j] & 1) ^ ((rem >> (degree - 1)) & 1u);
        rem = (rem << 1) & (uint32_t)field->order;
        if (feedback) {
            rem ^= low;
        }
        parity ^= word[j] & 1;
    }
    for (int j = k; j < length - 1; j++) {
        word[j] = (uint8_t)((rem >> (length - 2 - j)) & 1u);
        parity ^= word[j];
    }
    word[length - 1] = (uint8_t)parity;
}

/* X-lines of the information planes, then Y-lines of those planes, then every Z-line */
static void encode_cube(uint8_t *cube)
{
    uint8_t line[EKT_N_XY];
    static const int dirs[3] = {EKT_DIR_X, EKT_DIR_Y, EKT_DIR_Z};

    for (int i = 0; i < 3; i++) {
        ekt_pass_t pass = {dirs[i], i == 2 ? EKT_N_XY * EKT_N_XY : EKT_N_XY * EKT_N_Z, i == 2 ? EKT_N_Z : EKT_N_XY,
                           0};
        int stride = ekt_word_stride(&pass);
        for (int index = 0; index < pass.words; index++) {
            int first = index & 31;
            int second = index >> 5;
            if ((i == 0 && (first >= EKT_K_XY || second >= EKT_K_Z)) || (i == 1 && second >= EKT_K_Z)) {
                continue;
            }
            int base = ekt_word_base(&pass, index);
            for (int j = 0; j < pass.length; j++) {
                line[j] = cube[base + j * stride];
            }
            ekt_encode_line(pass.length, line);
            for (int j = 0; j < pass.length; j++) {
                cube[base + j * stride] = line[j];
            }
        }
    }
}

void ekt_encode_frame(int code, int s_rows, int s_cols, const uint8_t *info, long info_count, uint8_t *coded)
{
    static uint8_t matrix[EKT_N][EKT_N];
    uint8_t *flat = &matrix[0][0];
    uint8_t column[EKT_N];
    ekt_profile_t prof;
    int k = ekt_code_k(code);
    long total = ekt_info_count(code, s_rows, s_cols);

    memset(&prof, 0, sizeof(prof));
    prof.code = code;
    prof.s_rows = s_rows;
    prof.s_cols = s_cols;
    memset(matrix, 0, sizeof(matrix));
    for (long n = 0; n < total && n < info_count; n++) {
        flat[ekt_info_flat(&prof, (int)n)] = info[n] & 1;
    }

    if (code == EKT_CODE_3D) {
        encode_cube(flat);
    } else {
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
    }

    long count = ekt_coded_count(code, s_rows, s_cols);
    for (long n = 0; n < count; n++) {
        coded[n] = flat[ekt_coded_flat(code, s_rows, s_cols, (int)n)];
    }
}

/* Lane clock-enable prediction. Bands start every max(128/m, 16) cycles, and
 * the decoded words of a band go to lanes 0, 1, ... in order of their place in
 * the band. The frame's passes follow each other with no gap, as they do when
 * the other context's passes fill the gaps between them.
 *
 * A lane that takes a square band of 128/m reads keeps a gate open for span
 * cycles from the band's first receive word. Process and emit start at the same
 * offsets in every band, so a band of fewer reads (the cube's X and Y bands,
 * and its Z bands below m = 8) has its receive gate open for its reads and 3
 * cycles more, and the other gates from 128/m + 3 cycles after its start until
 * span less the missing reads. */
int ekt_lane_span(int mpar, int alg_lat)
{
    return 2 * (EKT_N / mpar) + alg_lat + 25;
}

static int band_cycles(int mpar)
{
    int tiles = EKT_N / mpar;
    return tiles > 16 ? tiles : 16;
}

static int band_reads(const ekt_pass_t *pass, int mpar)
{
    return pass->dir == EKT_DIR_Z ? EKT_N_Z : pass->length / mpar;
}

/* The RTL issues Z bands with tile row r outermost and tile column I innermost */
static int band_first_word(const ekt_pass_t *pass, int mpar, int band)
{
    if (pass->dir != EKT_DIR_Z) {
        return band * mpar;
    }
    int tiles = EKT_N_XY / mpar;
    int tile_x = band % tiles;
    int tile_y = (band / tiles) % tiles;
    int row = band / (tiles * tiles);
    return EKT_N_XY * (mpar * tile_y + row) + mpar * tile_x;
}

/* Cycles that [start, end) adds to a lane, the intervals taken in order of start */
static long lane_open(long *open_until, long start, long end)
{
    long from = start > *open_until ? start : *open_until;
    if (end <= from) {
        return 0;
    }
    *open_until = end;
    return end - from;
}

/* Bands start at least 128/m cycles apart and their late gates open 128/m + 3
 * cycles after their start, so at most one earlier band is still pending when
 * a band is queued. An overflow aborts rather than drop an interval. */
#define LATE_SLOTS 8

long ekt_frame_lane_cycles(const ekt_frame_t *frame, int mpar, int span)
{
    int tiles = EKT_N / mpar;
    long total = 0;
    ekt_pass_t pass;

    for (int lane = 0; lane < mpar; lane++) {
        long open_until = -1;
        long pass_start = 0;
        long late_start[LATE_SLOTS];
        long late_end[LATE_SLOTS];
        int late_head = 0;
        int late_count = 0;

        for (int h = 1; h <= frame->half; h++) {
            ekt_pass(&frame->prof, h, &pass);
            int bands = pass.words / mpar;
            int reads = band_reads(&pass, mpar);
            for (int band = 0; band < bands; band++) {
                int first = band_first_word(&pass, mpar, band);
                int decoded = 0;
                for (int i = 0; i < mpar; i++) {
                    decoded += !frame->word_skipped[h][first + i];
                }
                if (lane >= decoded) {
                    continue;
                }

                /* the process and emit gates of earlier bands that open first */
                long start = pass_start + (long)band * band_cycles(mpar);
                while (late_count > 0 && late_start[late_head] <= start) {
                    total += lane_open(&open_until, late_start[late_head], late_end[late_head]);
                    late_head = (late_head + 1) % LATE_SLOTS;
                    late_count--;
                }

                total += lane_open(&open_until, start, start + reads + 3);
                if (late_count == LATE_SLOTS) {
                    fprintf(stderr, "ekt_frame_lane_cycles: more than %d late gates pending at pass %d band %d\n",
                            LATE_SLOTS, h, band);
                    abort();
                }
                int tail = (late_head + late_count) % LATE_SLOTS;
                late_start[tail] = start + tiles + 3;
                late_end[tail] = start + span - (tiles - reads);
                late_count++;
            }
            pass_start += (long)bands * band_cycles(mpar);
        }

        while (late_count > 0) {
            total += lane_open(&open_until, late_start[late_head], late_end[late_head]);
            late_head = (late_head + 1) % LATE_SLOTS;
            late_count--;
        }
    }
    return total;
}

long ekt_frame_reference_cycles(const ekt_profile_t *prof, int mpar)
{
    long total = 0;
    ekt_pass_t pass;
    for (int h = 1; h <= ekt_passes(prof); h++) {
        ekt_pass(prof, h, &pass);
        total += (long)(pass.words / mpar) * band_cycles(mpar);
    }
    return total;
}
