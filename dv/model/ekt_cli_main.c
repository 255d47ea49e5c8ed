/* Command-line front end of the reference model, also the engine of make ber */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ekt_model.h"

#define FILE_MAGIC "EKTFRM01"

typedef struct {
    int q;
    int code;
    int s_rows;
    int s_cols;
    int frames;
    int info_bits;
    int coded_count;
    int reserved;
} file_header_t;

static void usage(void)
{
    fprintf(stderr,
            "usage: ekt_cli decode|ber FILE [options]\n"
            "       ekt_cli encode CODE S_ROWS S_COLS\n"
            "  decode      print each frame's status and output words (fixed-point model)\n"
            "  ber         print one line of errors and statistics a frame for both models\n"
            "  encode      read information bits as 0 and 1 characters in output order and\n"
            "              print the coded bits in input order (code 3: S_ROWS = s_y, S_COLS = s_x)\n"
            "options:\n"
            "  --iter L          iteration limit, 1 to 8, 1 to 5 for code 3 (default 4)\n"
            "  --et 0|1          early termination (default 1)\n"
            "  --thr N           skip threshold (default VMAX, no skipping)\n"
            "  --alpha a1,..     alpha[1] onwards, 1/16 units\n"
            "  --beta b1,..      beta[1] onwards, R' units\n"
            "  --adapt 0|1       adaptive coefficient, alpha in normalized units (default 0)\n"
            "  --ideal           also run the floating-point model in its ideal adaptive mode\n"
            "  --first N         first frame to decode (default 0)\n"
            "  --count N         frames to decode (default all)\n"
            "  --no-float        skip the floating-point model in ber mode\n"
            "  --words           print the output words in decode mode\n"
            "  --export          print the soft output beats instead, as eight words each\n"
            "  --mpar M          lanes of the duty prediction, 2, 4 or 8 (default 8)\n"
            "  --span S          gate span of a lone band of 128/M reads (default that of the RTL at M)\n");
    exit(2);
}

static void parse_table(const char *text, int *table)
{
    int h = 1;
    const char *cursor = text;
    while (*cursor && h <= EKT_NHALF) {
        char *end;
        long value = strtol(cursor, &end, 0);
        if (end == cursor) {
            fprintf(stderr, "bad table '%s'\n", text);
            exit(2);
        }
        table[h++] = (int)value;
        cursor = *end == ',' ? end + 1 : end;
    }

    /* a short table repeats its last entry */
    for (; h <= EKT_NHALF && h > 1; h++) {
        table[h] = table[h - 1];
    }
}

static int read_header(FILE *file, file_header_t *header)
{
    char magic[8];
    int32_t fields[8];
    if (fread(magic, 1, 8, file) != 8 || memcmp(magic, FILE_MAGIC, 8) != 0) {
        return 0;
    }
    if (fread(fields, sizeof(int32_t), 8, file) != 8) {
        return 0;
    }
    header->q = fields[0];
    header->code = fields[1];
    header->s_rows = fields[2];
    header->s_cols = fields[3];
    header->frames = fields[4];
    header->info_bits = fields[5];
    header->coded_count = fields[6];
    header->reserved = fields[7];
    return header->q >= 4 && header->q <= 6 && header->code >= 0 && header->code <= EKT_CODE_3D &&
           header->info_bits == ekt_info_count(header->code, header->s_rows, header->s_cols) &&
           header->coded_count == ekt_coded_count(header->code, header->s_rows, header->s_cols);
}

static int encode_main(int argc, char **argv)
{
    if (argc != 5) {
        usage();
    }
    int code = atoi(argv[2]);
    int s_rows = atoi(argv[3]);
    int s_cols = atoi(argv[4]);
    int smax = code == EKT_CODE_3D ? EKT_SMAX_3D : EKT_SMAX;
    if (code < 0 || code > EKT_CODE_3D || s_rows < 0 || s_rows > smax || s_cols < 0 || s_cols > smax) {
        usage();
    }

    static uint8_t info[EKT_SAMPLES];
    static uint8_t coded[EKT_SAMPLES];
    long total = ekt_info_count(code, s_rows, s_cols);
    long count = 0;
    int c;
    while (count < total && (c = getchar()) != EOF) {
        if (c == '0' || c == '1') {
            info[count++] = (uint8_t)(c - '0');
        }
    }
    if (count != total) {
        fprintf(stderr, "%ld information bits of %ld\n", count, total);
        return 1;
    }

    ekt_encode_frame(code, s_rows, s_cols, info, total, coded);
    long coded_count = ekt_coded_count(code, s_rows, s_cols);
    for (long n = 0; n < coded_count; n++) {
        putchar('0' + coded[n]);
    }
    putchar('\n');
    return 0;
}

int main(int argc, char **argv)
{
    ekt_profile_t prof;
    file_header_t header;
    int alpha_set = 0;
    int beta_set = 0;
    int alpha_table[EKT_NHALF + 1];
    int beta_table[EKT_NHALF + 1];
    int limit = 4;
    int early_term = 1;
    int threshold = -1;
    long first = 0;
    long count = -1;
    int use_float = 1;
    int use_ideal = 0;
    int adapt = 0;
    int print_words = 0;
    int export_soft = 0;
    int mpar = 8;
    int span = -1;

    if (argc >= 2 && strcmp(argv[1], "encode") == 0) {
        return encode_main(argc, argv);
    }
    if (argc < 3) {
        usage();
    }
    const char *mode = argv[1];
    const char *path = argv[2];
    if (strcmp(mode, "decode") != 0 && strcmp(mode, "ber") != 0) {
        usage();
    }

    for (int i = 3; i < argc; i++) {
        const char *option = argv[i];
        const char *value = i + 1 < argc ? argv[i + 1] : NULL;
        if (strcmp(option, "--no-float") == 0) {
            use_float = 0;
        } else if (strcmp(option, "--ideal") == 0) {
            use_ideal = 1;
        } else if (strcmp(option, "--words") == 0) {
            print_words = 1;
        } else if (strcmp(option, "--export") == 0) {
            export_soft = 1;
        } else if (value == NULL) {
            usage();
        } else if (strcmp(option, "--iter") == 0) {
            limit = atoi(value);
            i++;
        } else if (strcmp(option, "--et") == 0) {
            early_term = atoi(value);
            i++;
        } else if (strcmp(option, "--adapt") == 0) {
            adapt = atoi(value);
            i++;
        } else if (strcmp(option, "--thr") == 0) {
            threshold = atoi(value);
            i++;
        } else if (strcmp(option, "--alpha") == 0) {
            parse_table(value, alpha_table);
            alpha_set = 1;
            i++;
        } else if (strcmp(option, "--beta") == 0) {
            parse_table(value, beta_table);
            beta_set = 1;
            i++;
        } else if (strcmp(option, "--first") == 0) {
            first = atol(value);
            i++;
        } else if (strcmp(option, "--mpar") == 0) {
            mpar = atoi(value);
            i++;
        } else if (strcmp(option, "--span") == 0) {
            span = atoi(value);
            i++;
        } else if (strcmp(option, "--count") == 0) {
            count = atol(value);
            i++;
        } else {
            usage();
        }
    }

    if (mpar != 2 && mpar != 4 && mpar != 8) {
        usage();
    }
    if (span < 0) {
        span = ekt_lane_span(mpar, 4);
    }

    FILE *file = fopen(path, "rb");
    if (file == NULL) {
        perror(path);
        return 1;
    }
    if (!read_header(file, &header)) {
        fprintf(stderr, "%s: not a frame file\n", path);
        return 1;
    }

    /* profile from the file, the reset values and the options */
    ekt_gf_init();
    ekt_profile_reset(&prof, header.q);
    prof.code = header.code;
    prof.s_rows = header.s_rows;
    prof.s_cols = header.s_cols;
    prof.limit = limit;
    prof.early_term = early_term != 0;
    prof.export_soft = export_soft;
    prof.adapt = adapt != 0;
    if (threshold >= 0) {
        prof.threshold = threshold;
    }
    for (int h = 1; h <= EKT_NHALF; h++) {
        if (alpha_set) {
            prof.alpha[h] = alpha_table[h];
        }
        if (beta_set) {
            prof.beta[h] = beta_table[h];
        }
    }
    if (!ekt_profile_valid(&prof, header.q)) {
        fprintf(stderr, "invalid profile for Q=%d\n", header.q);
        return 2;
    }

    long info_bits = header.info_bits;
    long coded = header.coded_count;
    long record = info_bits + coded + coded * (long)sizeof(float);
    uint8_t *info = (uint8_t *)malloc((size_t)info_bits);
    uint8_t *codes = (uint8_t *)malloc((size_t)coded);
    float *soft = (float *)malloc((size_t)coded * sizeof(float));
    int *samples = (int *)malloc((size_t)coded * sizeof(int));
    double *r_float = (double *)malloc(EKT_SAMPLES * sizeof(double));
    static ekt_frame_t frame;
    static uint8_t d_float[EKT_N][EKT_N];
    const uint8_t *d_flat = &d_float[0][0];
    if (!info || !codes || !soft || !samples || !r_float) {
        fprintf(stderr, "out of memory\n");
        return 1;
    }

    long last = count < 0 ? header.frames : first + count;
    if (last > header.frames) {
        last = header.frames;
    }
    if (first > 0 && fseek(file, first * record, SEEK_CUR) != 0) {
        perror(path);
        return 1;
    }

    for (long n = first; n < last; n++) {
        if (fread(info, 1, (size_t)info_bits, file) != (size_t)info_bits ||
            fread(codes, 1, (size_t)coded, file) != (size_t)coded ||
            fread(soft, sizeof(float), (size_t)coded, file) != (size_t)coded) {
            fprintf(stderr, "%s: frame %ld is truncated\n", path, n);
            return 1;
        }

        /* fixed point, through the input stream rules */
        for (long i = 0; i < coded; i++) {
            samples[i] = codes[i];
        }
        ekt_frame_init(&frame, header.q, &prof, 0);
        ekt_frame_load_samples(&frame, samples, coded);
        ekt_frame_decode(&frame);
        long fixed_errors = 0;
        for (long i = 0; i < info_bits; i++) {
            fixed_errors += ekt_frame_info_bit(&frame, (int)i) != info[i];
        }

        if (strcmp(mode, "decode") == 0) {
            printf("frame %ld: half %d fail %d corrected %d lenerr %d status 0x%08x bit errors %ld\n", n,
                   frame.half, frame.failure, frame.corrected, frame.lenerr, (unsigned)ekt_frame_status(&frame),
                   fixed_errors);
            if (print_words && prof.export_soft) {
                for (int beat = 0; beat < ekt_frame_soft_beats(&frame); beat++) {
                    for (int word = EKT_SOFT_WORDS - 1; word >= 0; word--) {
                        printf("%08x", (unsigned)ekt_frame_soft_word(&frame, beat, word));
                    }
                    printf("\n");
                }
            } else if (print_words) {
                for (int beat = 0; beat < ekt_frame_out_beats(&frame); beat++) {
                    printf("%08x%c", (unsigned)ekt_frame_out_word(&frame, beat), (beat % 8 == 7) ? '\n' : ' ');
                }
                printf("\n");
            }
            continue;
        }

        /* floating point on the unquantized values */
        for (int flat = 0; flat < EKT_SAMPLES; flat++) {
            r_float[flat] = 0.0;
        }
        for (long i = 0; i < coded; i++) {
            r_float[ekt_coded_flat(header.code, header.s_rows, header.s_cols, (int)i)] = soft[i];
        }
        long float_errors = -1;
        ekt_float_result_t float_result;
        memset(&float_result, 0, sizeof(float_result));
        if (use_float) {
            ekt_float_decode(&prof, EKT_FLOAT_PROFILE, r_float, d_float, &float_result);
            float_errors = 0;
            for (long b = 0; b < info_bits; b++) {
                float_errors += d_flat[ekt_info_flat(&prof, (int)b)] != info[b];
            }
        }
        long ideal_errors = -1;
        ekt_float_result_t ideal_result;
        memset(&ideal_result, 0, sizeof(ideal_result));
        if (use_ideal) {
            ekt_float_decode(&prof, EKT_FLOAT_IDEAL, r_float, d_float, &ideal_result);
            ideal_errors = 0;
            for (long b = 0; b < info_bits; b++) {
                ideal_errors += d_flat[ekt_info_flat(&prof, (int)b)] != info[b];
            }
        }

        printf("%ld %ld %d %d %ld %d %d", n, fixed_errors, frame.half, frame.failure, float_errors, float_result.half,
               float_result.failure);
        for (int h = 1; h <= EKT_NHALF; h++) {
            printf(" %d", h <= frame.half ? frame.skipped[h] : -1);
        }
        printf(" %ld %ld", ekt_frame_lane_cycles(&frame, mpar, span), ekt_frame_reference_cycles(&prof, mpar) * mpar);
        printf(" %ld %d %d\n", ideal_errors, ideal_result.half, ideal_result.failure);
    }

    fclose(file);
    free(info);
    free(codes);
    free(soft);
    free(samples);
    free(r_float);
    return 0;
}
