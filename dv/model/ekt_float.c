/* Floating-point model of the Chase-Pyndiah decoder */
#include <math.h>
#include <stdint.h>
#include <string.h>

#include "ekt_model.h"

/* shortened positions are known zeros, so they take an R' no metric can reach */
#define KNOWN_ZERO 1.0e9

typedef struct {
    int shortening;
    int code;
    int length;
    double alpha;
    double beta;
    double rprime[EKT_N];
    int dold[EKT_N];
    int y[EKT_N];
    double w[EKT_N];
    int d[EKT_N];
    int codeword;
    int changed;
    double wsum;
    int bcount;
} float_word_t;

static uint32_t float_syndrome[EKT_N];
static int float_ready;

static void float_init(void)
{
    if (float_ready) {
        return;
    }
    ekt_gf_init();
    for (int j = 0; j < 127; j++) {
        float_syndrome[j] = (uint32_t)ekt_pos_syndrome(j, 1) | ((uint32_t)ekt_pos_syndrome(j, 3) << 7) |
                            ((uint32_t)ekt_pos_syndrome(j, 5) << 14);
    }
    float_syndrome[127] = 0;
    float_ready = 1;
}

static int float_syndromes_zero(int code, uint32_t syn)
{
    int t = ekt_code_t(code);
    uint32_t mask = t == 3 ? 0x1FFFFFu : t == 2 ? 0x3FFFu : 0x7Fu;
    return (syn & mask) == 0;
}

static uint32_t float_check(float_word_t *word, int *parity, double *minmag)
{
    uint32_t syn = 0;
    *parity = 0;
    *minmag = KNOWN_ZERO;
    for (int j = 0; j < word->length; j++) {
        word->y[j] = word->rprime[j] < 0.0;
        if (word->y[j]) {
            syn ^= word->length == EKT_N ? float_syndrome[j] : (uint32_t)ekt_line_syndrome(word->length, j, 1);
            *parity ^= 1;
        }
        if (fabs(word->rprime[j]) < *minmag) {
            *minmag = fabs(word->rprime[j]);
        }
    }
    return syn;
}

static void float_skip(float_word_t *word)
{
    for (int j = 0; j < word->length; j++) {
        word->d[j] = word->y[j];
        word->w[j] = word->y[j] ? -word->beta : word->beta;
    }
    word->wsum = 0.0;
    word->bcount = word->length - word->shortening;
    word->codeword = 1;
}

static void float_decode(float_word_t *word, uint32_t syn)
{
    int least[EKT_NLEAST];
    double least_mag[EKT_NLEAST];
    int count = 0;
    int ok[EKT_NPAT];
    int nerr[EKT_NPAT];
    int err[EKT_NPAT][EKT_MAX_ERR];
    uint64_t cand[EKT_NPAT][2];
    double metric[EKT_NPAT];
    int order[EKT_NPAT];
    int ncand = 0;
    int length = word->length;

    word->wsum = 0.0;
    word->bcount = 0;

    /* five least reliable, lower position first on a tie */
    for (int j = word->shortening; j < length; j++) {
        double mag = fabs(word->rprime[j]);
        if (count == EKT_NLEAST && mag >= least_mag[EKT_NLEAST - 1]) {
            continue;
        }
        int i = count < EKT_NLEAST ? count++ : EKT_NLEAST - 1;
        while (i > 0 && least_mag[i - 1] > mag) {
            least_mag[i] = least_mag[i - 1];
            least[i] = least[i - 1];
            i--;
        }
        least_mag[i] = mag;
        least[i] = j;
    }

    ekt_alg_patterns_len(word->code, length, word->shortening, (int)(syn & 0x7F), (int)((syn >> 7) & 0x7F),
                         (int)((syn >> 14) & 0x7F), least, ok, nerr, err);

    uint64_t y_bits[2] = {0, 0};
    for (int j = 0; j < length; j++) {
        y_bits[j >> 6] |= (uint64_t)word->y[j] << (j & 63);
    }

    /* candidates */
    for (int n = 0; n < EKT_NPAT; n++) {
        if (!ok[n]) {
            continue;
        }
        uint64_t *c = cand[n];
        int mask = ekt_pattern_mask(n);
        c[0] = y_bits[0];
        c[1] = y_bits[1];
        for (int i = 0; i < EKT_NLEAST; i++) {
            if (((mask >> i) & 1) && least[i] < length - 1) {
                c[least[i] >> 6] ^= 1ull << (least[i] & 63);
            }
        }
        for (int i = 0; i < nerr[n]; i++) {
            c[err[n][i] >> 6] ^= 1ull << (err[n][i] & 63);
        }
        uint64_t last = 1ull << ((length - 1) & 63);
        int high = (length - 1) >> 6;
        c[high] &= ~last;
        if ((__builtin_popcountll(c[0]) + __builtin_popcountll(c[1])) & 1) {
            c[high] |= last;
        }

        double m = 0.0;
        for (int half = 0; half < 2; half++) {
            uint64_t diff = c[half] ^ y_bits[half];
            while (diff) {
                m += fabs(word->rprime[64 * half + __builtin_ctzll(diff)]);
                diff &= diff - 1;
            }
        }
        metric[n] = m;

        int i = ncand++;
        while (i > 0 && metric[order[i - 1]] > m) {
            order[i] = order[i - 1];
            i--;
        }
        order[i] = n;
    }

    /* decision and distinct competitors */
    int chosen[1 + EKT_NCOMP];
    int nchosen = 0;
    for (int i = 0; i < ncand && nchosen < 1 + EKT_NCOMP; i++) {
        int duplicate = 0;
        for (int k = 0; k < nchosen; k++) {
            if (cand[chosen[k]][0] == cand[order[i]][0] && cand[chosen[k]][1] == cand[order[i]][1]) {
                duplicate = 1;
                break;
            }
        }
        if (!duplicate) {
            chosen[nchosen++] = order[i];
        }
    }

    if (nchosen == 0) {
        for (int j = 0; j < length; j++) {
            word->d[j] = word->y[j];
            word->w[j] = 0.0;
        }
        word->codeword = 0;
        return;
    }

    /* soft output, later competitors first so that the first one to differ wins */
    const uint64_t *dec = cand[chosen[0]];
    uint64_t from_comp[2] = {0, 0};
    for (int j = 0; j < length; j++) {
        word->d[j] = (int)((dec[j >> 6] >> (j & 63)) & 1u);
        word->w[j] = word->d[j] ? -word->beta : word->beta;
    }
    for (int k = nchosen - 1; k >= 1; k--) {
        double gap = metric[chosen[k]] - metric[chosen[0]];
        for (int half = 0; half < 2; half++) {
            uint64_t diff = cand[chosen[k]][half] ^ dec[half];
            from_comp[half] |= diff;
            while (diff) {
                int j = 64 * half + __builtin_ctzll(diff);
                word->w[j] = (word->d[j] ? -gap : gap) - word->rprime[j];
                diff &= diff - 1;
            }
        }
    }

    for (int j = word->shortening; j < length; j++) {
        if ((from_comp[j >> 6] >> (j & 63)) & 1u) {
            word->wsum += fabs(word->w[j]);
        } else {
            word->bcount++;
        }
    }
    word->codeword = 1;
}

/* Real scale of W. E = 0 falls back to the table value, as in the fixed-point rule. */
static double float_scale(const ekt_profile_t *prof, int h, double sr, double sc, double nb)
{
    double base = prof->alpha[h >= EKT_NHALF ? EKT_NHALF : h + 1] / 16.0;
    double estimate = sc + nb * prof->beta[h];
    return estimate > 0.0 ? base * sr / estimate : base;
}

void ekt_float_decode(const ekt_profile_t *prof, int mode, const double *r_in, uint8_t d_out[EKT_N][EKT_N],
                      ekt_float_result_t *result)
{
    static double v[EKT_SAMPLES];
    static double w[EKT_SAMPLES];
    static uint8_t d[EKT_SAMPLES];
    int cw[EKT_NHALF + 1];
    int chg[EKT_NHALF + 1];
    int passes = ekt_passes(prof);
    int window = prof->code == EKT_CODE_3D ? 3 : 2;
    ekt_pass_t pass;
    float_word_t word;
    int h;

    float_init();
    memset(result, 0, sizeof(*result));
    for (int flat = 0; flat < EKT_SAMPLES; flat++) {
        int shortened = ekt_flat_shortened(prof, flat);
        v[flat] = 0.0;
        w[flat] = 0.0;
        d[flat] = (uint8_t)(!shortened && r_in[flat] < 0.0);
        if (!shortened) {
            result->sr += fabs(r_in[flat]);
        }
    }

    word.code = prof->code;
    for (h = 1; h <= passes; h++) {
        int all_codewords = 1;
        int any_changed = 0;

        ekt_pass(prof, h, &pass);
        int stride = ekt_word_stride(&pass);
        word.length = pass.length;
        word.shortening = pass.shortening;
        word.beta = prof->beta[h];
        if (mode == EKT_FLOAT_PROFILE && prof->adapt && h >= 2) {
            word.alpha = float_scale(prof, h, result->sr, result->sc[h - 1], result->nb[h - 1]);
        } else {
            word.alpha = prof->alpha[h == EKT_NHALF ? EKT_NHALF : h + 1] / 16.0;
        }

        for (int index = 0; index < pass.words; index++) {
            if (ekt_word_whole(prof, &pass, index)) {
                result->skipped[h]++;
                continue;
            }
            int base = ekt_word_base(&pass, index);
            for (int j = 0; j < pass.length; j++) {
                int flat = base + j * stride;
                word.rprime[j] = j < word.shortening ? KNOWN_ZERO : r_in[flat] + v[flat];
                word.dold[j] = d[flat];
            }

            int parity;
            double minmag;
            uint32_t syn = float_check(&word, &parity, &minmag);
            if (float_syndromes_zero(prof->code, syn) && !parity && minmag > prof->threshold) {
                float_skip(&word);
                result->skipped[h]++;
            } else {
                float_decode(&word, syn);
            }

            word.changed = 0;
            for (int j = 0; j < pass.length; j++) {
                int flat = base + j * stride;
                double value = word.w[j];
                int bit = word.d[j];
                if (j < word.shortening) {
                    value = 0.0;
                    bit = 0;
                }
                if (bit != word.dold[j]) {
                    word.changed = 1;
                }
                w[flat] = value;
                d[flat] = (uint8_t)bit;
            }
            result->nb[h] += word.bcount;
            result->sc[h] += word.wsum;
            all_codewords &= word.codeword;
            any_changed |= word.changed;
        }

        /* The ideal mode scales by this pass's own sums, which needs every W first.
           Words of one pass read only their own positions, so writing V afterwards
           changes nothing else. */
        if (mode == EKT_FLOAT_IDEAL) {
            word.alpha = float_scale(prof, h, result->sr, result->sc[h], result->nb[h]);
        }
        result->coef[h] = word.alpha;
        for (int index = 0; index < pass.words; index++) {
            if (ekt_word_whole(prof, &pass, index)) {
                continue;
            }
            int base = ekt_word_base(&pass, index);
            for (int j = 0; j < pass.length; j++) {
                v[base + j * stride] = word.alpha * w[base + j * stride];
            }
        }

        cw[h] = all_codewords;
        chg[h] = any_changed;
        if (h >= window && prof->early_term) {
            int quiet = 1;
            for (int i = 0; i < window; i++) {
                quiet &= cw[h - i] && !chg[h - i];
            }
            if (quiet) {
                break;
            }
        }
    }
    if (h > passes) {
        h = passes;
    }

    result->half = h;
    result->failure = 0;
    for (int i = 0; i < window; i++) {
        if (h - i < 1 || !cw[h - i] || (i < window - 1 && chg[h - i])) {
            result->failure = 1;
        }
    }
    memcpy(d_out, d, sizeof(d));
}
