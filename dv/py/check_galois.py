#!/usr/bin/env python3
"""Check the C model's fields, encoders and algebraic decoders against galois."""

import argparse
import ctypes
import glob
import os
import subprocess
import sys

import numpy as np

# galois decodes through numba, whose thread pool runs several times slower than one thread here
os.environ.setdefault("NUMBA_NUM_THREADS", "1")
import galois  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CODE_K = {0: 106, 1: 113, 2: 120}
CODE_T = {0: 3, 1: 2, 2: 1}
PATTERNS = [(), (0,), (1,), (2,), (3,), (4,), (0, 1), (0, 2), (0, 3), (0, 4),
            (1, 2), (1, 3), (1, 4), (2, 3), (2, 4), (3, 4)]

# cube lines: length n, k, the largest shortening and the field; galois's default
# fields GF(2^5) and GF(2^4) are built on x^5 + x^2 + 1 and x^4 + x + 1
CODE_3D = 3
LINES = {32: (26, 12, "x^5 + x^2 + 1"), 16: (11, 0, "x^4 + x + 1")}
CUBE_K = (26, 26, 11)


def build_library(build_dir):
    sources = sorted(p for p in glob.glob(os.path.join(ROOT, "dv", "model", "*.c"))
                     if not p.endswith("_main.c"))
    os.makedirs(build_dir, exist_ok=True)
    target = os.path.join(build_dir, "libekt_model.so")
    cmd = ["gcc", "-O2", "-Wall", "-Wextra", "-shared", "-fPIC", "-o", target] + sources
    result = subprocess.run(cmd, capture_output=True, text=True)
    if result.returncode != 0 or result.stderr.strip():
        sys.stderr.write(result.stderr)
        print("0 passed, 1 failed")
        sys.exit("model library did not build cleanly")
    return ctypes.CDLL(target)


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, what):
        if ok:
            self.passed += 1
            return
        self.failed += 1
        if self.failed <= 20:
            print("FAIL", what)


def field_checks(lib, field, tally):
    a = np.arange(128)
    products = field(a)[:, None] * field(a)[None, :]
    got = np.array([[lib.ekt_dpi_gf_mul(int(x), int(y)) for y in a] for x in a])
    tally.check(np.array_equal(got, np.asarray(products)), "gf_mul table")

    for x in range(128):
        expected = 0 if x == 0 else int(field(x) ** -1)
        got = lib.ekt_dpi_gf_inv(x)
        tally.check(got == expected, f"gf_inv({x}) expected {expected} got {got}")

    alpha = field.primitive_element
    for power in (1, 3, 5):
        for pos in range(127):
            expected = int(alpha ** (power * (126 - pos)))
            got = lib.ekt_dpi_pos_syndrome(pos, power)
            tally.check(got == expected, f"pos_syndrome({pos}, {power}) expected {expected} got {got}")


def galois_frame(bch, code, s_rows, s_cols, info):
    """Coded matrix from galois: information rows, then every column, then the
    parity rows again as rows, which must give the same checks on checks."""
    k = CODE_K[code]
    matrix = np.zeros((128, 128), dtype=int)
    matrix[s_rows:k, s_cols:k] = np.asarray(info).reshape(k - s_rows, k - s_cols)

    def encode(lines):
        words = np.asarray(bch.encode(galois.GF2(lines[:, :k])))
        return np.concatenate([words, words.sum(axis=1, keepdims=True) % 2], axis=1)

    matrix[:k] = encode(matrix[:k])
    by_columns = encode(matrix[:k].T.copy()).T
    by_rows = matrix.copy()
    by_rows[k:, :k] = by_columns[k:, :k]
    by_rows[k:] = encode(by_rows[k:])
    return by_columns, np.array_equal(by_columns, by_rows)


def model_frame(lib, code, s_rows, s_cols, stream_bits):
    """Runs the encoder calls on the given input bits and returns the coded
    bits, the beat words and the length-error flag."""
    lib.ekt_dpi_enc_begin(code, s_rows, s_cols)
    for bit in stream_bits:
        lib.ekt_dpi_enc_bit(int(bit))
    lib.ekt_dpi_enc_end()
    beats = lib.ekt_dpi_enc_beats()
    words = [lib.ekt_dpi_enc_data(beat) & 0xFFFFFFFF for beat in range(beats + 2)]
    stream = [(word >> b) & 1 for word in words[:beats] for b in range(32)]
    return stream, beats, words[beats:], lib.ekt_dpi_enc_user()


def encoder_frame_case(lib, bch, code, s_rows, s_cols, rng, tally, length):
    """One frame through the encoder calls. length is 'exact', 'early',
    'single' or 'late'; the bits of every beat are given, as the testbench does."""
    k = CODE_K[code]
    info_count = (k - s_rows) * (k - s_cols)
    info_beats = (info_count + 31) // 32
    if length == "exact":
        beats = info_beats
    elif length == "single":
        beats = 1
    elif length == "early":
        beats = int(rng.integers(1, info_beats)) if info_beats > 1 else 1
    else:
        beats = info_beats + int(rng.integers(1, 6))
    stream_bits = rng.integers(0, 2, size=32 * beats)
    info = np.zeros(info_count, dtype=int)
    used = min(info_count, 32 * beats)
    info[:used] = stream_bits[:used]

    expected, corner_ok = galois_frame(bch, code, s_rows, s_cols, info)
    what = f"code {code} s=({s_rows},{s_cols}) {length} {beats} of {info_beats} beats"
    tally.check(corner_ok, f"galois rows and columns disagree on the checks on checks, {what}")

    count = (128 - s_rows) * (128 - s_cols)
    stream, got_beats, past_end, lenerr = model_frame(lib, code, s_rows, s_cols, stream_bits)
    tally.check(got_beats == (count + 31) // 32, f"enc_beats {got_beats}, {what}")
    tally.check(not any(stream[count:]) and not any(past_end), f"enc_data bits past the end, {what}")
    got = np.array(stream[:count]).reshape(128 - s_rows, 128 - s_cols)
    want = expected[s_rows:, s_cols:]
    if not np.array_equal(got, want):
        rows, cols = np.nonzero(got != want)
        tally.check(False, f"coded frame, {what}: {len(rows)} bits differ, first at row "
                           f"{rows[0] + s_rows} column {cols[0] + s_cols}")
    else:
        tally.passed += 1
    tally.check(lenerr == int(beats != info_beats), f"enc_user {lenerr}, {what}")


def encoder_checks(lib, bch, code, rng, tally, words, frames):
    k = CODE_K[code]
    buffer = (ctypes.c_uint8 * 128)()

    # single words
    messages = rng.integers(0, 2, size=(words, k))
    messages[0] = 0
    messages[1] = 1
    expected = np.asarray(bch.encode(galois.GF2(messages)))
    for message, codeword in zip(messages, expected):
        for j in range(128):
            buffer[j] = int(message[j]) if j < k else 0
        lib.ekt_encode_word(code, buffer)
        full = np.append(codeword, codeword.sum() % 2)
        got = np.array(buffer[:])
        tally.check(np.array_equal(got, full),
                    f"encode word code {code}: expected {''.join(map(str, full))} got {''.join(map(str, got))}")

    # whole frames: the shortening corners, then random values and lengths
    shortenings = [(0, 0), (48, 48), (0, 48), (48, 0)]
    shortenings += [(int(rng.integers(0, 49)), int(rng.integers(0, 49))) for _ in range(frames)]
    for s_rows, s_cols in shortenings:
        encoder_frame_case(lib, bch, code, s_rows, s_cols, rng, tally, "exact")
    for length in ("early", "single", "late"):
        for s_rows, s_cols in ((0, 0), (48, 48), (int(rng.integers(0, 49)), int(rng.integers(0, 49)))):
            encoder_frame_case(lib, bch, code, s_rows, s_cols, rng, tally, length)


def syndromes(field, words):
    alpha = field.primitive_element
    exponents = 126 - np.arange(127)
    result = []
    for power in (1, 3, 5):
        column = alpha ** (power * exponents)
        result.append(np.asarray(field(words[:, :127]) @ column).astype(int))
    return np.stack(result, axis=1)


def word_with_syndrome(field, code, target, rng, bch):
    """Random word of 127 bits whose syndromes used by the code equal target."""
    t = CODE_T[code]
    k = CODE_K[code]
    free = list(range(k, 127))
    unit = np.zeros((len(free), 127), dtype=int)
    for row, pos in enumerate(free):
        unit[row, pos] = 1
    syn = syndromes(field, unit)[:, :t]
    columns = np.array([[(value >> b) & 1 for value in line for b in range(7)] for line in syn])
    wanted = np.array([(value >> b) & 1 for value in target[:t] for b in range(7)])

    # solve wanted = x @ columns over GF(2)
    matrix = np.concatenate([columns.T, wanted[:, None]], axis=1) % 2
    rows, cols = matrix.shape[0], len(free)
    pivots = []
    r = 0
    for c in range(cols):
        hit = [i for i in range(r, rows) if matrix[i, c]]
        if not hit:
            continue
        matrix[[r, hit[0]]] = matrix[[hit[0], r]]
        for i in range(rows):
            if i != r and matrix[i, c]:
                matrix[i] ^= matrix[r]
        pivots.append(c)
        r += 1
    x = np.zeros(cols, dtype=int)
    for i, c in enumerate(pivots):
        x[c] = matrix[i, -1]
    word = (x @ unit) % 2

    message = rng.integers(0, 2, size=k)
    codeword = np.asarray(bch.encode(galois.GF2(message)))
    return (word + codeword) % 2


def algebraic_case(rng, code, shortening, word127, errors_hint):
    """Pick p0..p4 at unshortened positions, favouring the error positions."""
    hint = [p for p in errors_hint if p >= shortening]
    rng.shuffle(hint)
    chosen = hint[:int(rng.integers(0, min(len(hint), 5) + 1))]
    while len(chosen) < 5:
        pos = int(rng.integers(shortening, 128))
        if pos not in chosen:
            chosen.append(pos)
    rng.shuffle(chosen)
    return chosen


def run_algebraic(lib, bch, field, code, cases, tally):
    """cases: list of (shortening, y of 128 bits, [p0..p4], label)."""
    if not cases:
        return
    ys = np.array([case[1] for case in cases], dtype=np.int64)
    syn_y = syndromes(field, ys)

    tests = []
    for index, (shortening, y, least, _) in enumerate(cases):
        for flips in PATTERNS:
            z = y[:127].copy()
            for i in flips:
                if least[i] < 127:
                    z[least[i]] ^= 1
            tests.append(z)
    tests = np.array(tests, dtype=np.int64)
    decoded, nerrs = bch.decode(galois.GF2(tests), output="codeword", errors=True)
    decoded = np.asarray(decoded)
    nerrs = np.asarray(nerrs)

    for index, (shortening, y, least, label) in enumerate(cases):
        s1, s3, s5 = (int(v) for v in syn_y[index])
        lib.ekt_dpi_alg(code, shortening, s1, s3, s5, *least)
        for n in range(16):
            row = index * 16 + n
            if nerrs[row] < 0:
                expected_ok, expected_err = 0, []
            else:
                expected_err = [int(p) for p in np.nonzero(decoded[row] != tests[row])[0]]
                if len(expected_err) != nerrs[row]:
                    tally.check(False, f"galois itself: {nerrs[row]} errors reported, {len(expected_err)} found")
                expected_ok = int(all(p >= shortening for p in expected_err))
                if not expected_ok:
                    expected_err = []
            got_ok = lib.ekt_dpi_alg_ok(n)
            got_err = [lib.ekt_dpi_alg_err(n, i) for i in range(lib.ekt_dpi_alg_nerr(n))] if got_ok else []
            tally.check(got_ok == expected_ok and got_err == expected_err,
                        f"alg {label} code {code} s={shortening} S=({s1},{s3},{s5}) p={least} pattern {n}: "
                        f"expected ok={expected_ok} err={expected_err}, got ok={got_ok} err={got_err}")


def random_cases(bch, code, rng, count_per_weight):
    k = CODE_K[code]
    cases = []
    for weight in range(7):
        for _ in range(count_per_weight):
            shortening = 0 if rng.random() < 0.5 else int(rng.integers(1, 49))
            message = rng.integers(0, 2, size=k)
            message[:shortening] = 0
            codeword = np.asarray(bch.encode(galois.GF2(message)))
            y = np.append(codeword, codeword.sum() % 2).astype(np.int64)
            errors = [int(p) for p in rng.choice(np.arange(shortening, 128), size=weight, replace=False)]
            for p in errors:
                y[p] ^= 1
            least = algebraic_case(rng, code, shortening, y, errors)
            cases.append((shortening, y, least, f"random {weight} errors"))
    return cases


def singular_cases(field, bch, code, rng, count):
    cases = []
    t = CODE_T[code]

    # errors at 126, 125 and 119 give S1 = 0 with S3 nonzero
    y = np.zeros(128, dtype=int)
    y[[126, 125, 119]] = 1
    y[127] = 1
    cases.append((0, y, [0, 1, 2, 3, 4], "directed 126,125,119"))
    cases.append((0, y.copy(), [126, 3, 9, 125, 127], "directed 126,125,119 flipped"))

    targets = []
    for _ in range(count):
        s1 = int(rng.integers(1, 128))
        s3 = int(rng.integers(1, 128))
        s5 = int(rng.integers(1, 128))
        cube = int(field(s1) ** 3)
        fifth = int(field(s1) ** 5)
        if t == 3:
            targets.append(((0, 0, s5), "S1=S3=0, S5!=0"))
            targets.append(((s1, cube, s5 if s5 != fifth else s5 ^ 1), "S1^3=S3, S5!=S1^5"))
            targets.append(((s1, cube, fifth), "S1^3=S3, S5=S1^5"))
        if t == 2:
            targets.append(((0, s3, s5), "S1=0, S3!=0"))
            targets.append(((s1, cube, s5), "S1^3=S3"))

    for target, label in targets:
        shortening = 0 if rng.random() < 0.5 else int(rng.integers(1, 49))
        z = word_with_syndrome(field, code, target, rng, bch)
        least = algebraic_case(rng, code, shortening, z, [])
        flips = PATTERNS[int(rng.integers(0, 16))]
        y = np.append(z, 0)
        for i in flips:
            if least[i] < 127:
                y[least[i]] ^= 1
        y[127] = y[:127].sum() % 2
        cases.append((shortening, y, least, f"singular {label}"))
    return cases


def line_field_checks(lib, length, field, tally):
    order = length - 1
    a = np.arange(length)
    products = np.asarray(field(a)[:, None] * field(a)[None, :])
    got = np.array([[lib.ekt_dpi_gf_mul_len(length, int(x), int(y)) for y in a] for x in a])
    tally.check(np.array_equal(got, products), f"gf_mul_len({length}) table")
    for x in range(length):
        expected = 0 if x == 0 else int(field(x) ** -1)
        got = lib.ekt_dpi_gf_inv_len(length, x)
        tally.check(got == expected, f"gf_inv_len({length}, {x}) expected {expected} got {got}")
    alpha = field.primitive_element
    for pos in range(length):
        expected = int(alpha ** (order - 1 - pos)) if pos < order else 0
        got = lib.ekt_dpi_pos_syndrome_len(length, pos, 1)
        tally.check(got == expected, f"pos_syndrome_len({length}, {pos}) expected {expected} got {got}")


def extend(words):
    words = np.asarray(words)
    return np.concatenate([words, words.sum(axis=-1, keepdims=True) % 2], axis=-1)


def line_encoder_checks(lib, length, bch, rng, tally, words):
    k = LINES[length][0]
    buffer = (ctypes.c_uint8 * length)()
    messages = rng.integers(0, 2, size=(words, k))
    messages[0] = 0
    messages[1] = 1
    expected = extend(bch.encode(galois.GF2(messages)))
    for message, codeword in zip(messages, expected):
        for j in range(length):
            buffer[j] = int(message[j]) if j < k else 0
        lib.ekt_encode_line(length, buffer)
        got = np.array(buffer[:])
        tally.check(np.array_equal(got, codeword),
                    f"encode line {length}: expected {''.join(map(str, codeword))} got {''.join(map(str, got))}")


def line_syndromes(field, words):
    order = words.shape[1] - 1
    column = field.primitive_element ** (order - 1 - np.arange(order))
    return np.asarray(field(words[:, :order]) @ column).astype(int)


def run_line_algebraic(lib, length, bch, field, cases, tally):
    """cases: list of (shortening, y, [p0..p4], label); galois decodes every pattern."""
    order = length - 1
    ys = np.array([case[1] for case in cases], dtype=np.int64)
    syn_y = line_syndromes(field, ys)
    tests = []
    for shortening, y, least, _ in cases:
        for flips in PATTERNS:
            z = y[:order].copy()
            for i in flips:
                if least[i] < order:
                    z[least[i]] ^= 1
            tests.append(z)
    tests = np.array(tests, dtype=np.int64)
    decoded, nerrs = bch.decode(galois.GF2(tests), output="codeword", errors=True)
    decoded = np.asarray(decoded)
    nerrs = np.asarray(nerrs)

    for index, (shortening, y, least, label) in enumerate(cases):
        s1 = int(syn_y[index])
        lib.ekt_dpi_alg_len(CODE_3D, length, shortening, s1, 0, 0, *least)
        for n in range(16):
            row = index * 16 + n
            expected_err = [int(p) for p in np.nonzero(decoded[row] != tests[row])[0]]
            expected_ok = int(nerrs[row] >= 0 and all(p >= shortening for p in expected_err))
            if not expected_ok:
                expected_err = []
            got_ok = lib.ekt_dpi_alg_ok(n)
            got_err = [lib.ekt_dpi_alg_err(n, i) for i in range(lib.ekt_dpi_alg_nerr(n))] if got_ok else []
            tally.check(got_ok == expected_ok and got_err == expected_err,
                        f"alg {label} length {length} s={shortening} S1={s1} p={least} pattern {n}: "
                        f"expected ok={expected_ok} err={expected_err}, got ok={got_ok} err={got_err}")


def line_cases(length, bch, rng, count_per_weight):
    k, smax, _ = LINES[length]
    cases = []
    for weight in range(4):
        for _ in range(count_per_weight):
            shortening = 0 if smax == 0 or rng.random() < 0.5 else int(rng.integers(1, smax + 1))
            message = rng.integers(0, 2, size=k)
            message[:shortening] = 0
            y = extend(bch.encode(galois.GF2(message))).astype(np.int64)
            errors = [int(p) for p in rng.choice(np.arange(shortening, length), size=weight, replace=False)]
            for p in errors:
                y[p] ^= 1
            least = []
            hint = list(errors)
            rng.shuffle(hint)
            least = hint[:int(rng.integers(0, len(hint) + 1))]
            while len(least) < 5:
                pos = int(rng.integers(shortening, length))
                if pos not in least:
                    least.append(pos)
            rng.shuffle(least)
            cases.append((shortening, y, least, f"random {weight} errors"))
    return cases


def galois_cube(bch_xy, bch_z, s_rows, s_cols, info):
    """Coded cube [z, y, x] from galois in two orders (X, Y, Z and Z, Y, X), which must agree."""
    kx, ky, kz = CUBE_K
    message = np.zeros((kz, ky, kx), dtype=int)
    message[:, s_rows:, s_cols:] = np.asarray(info).reshape(kz, ky - s_rows, kx - s_cols)

    def encode(bch, lines):
        shape = lines.shape
        flat = lines.reshape(-1, shape[-1])
        return extend(bch.encode(galois.GF2(flat))).reshape(shape[:-1] + (-1,))

    by_x = encode(bch_xy, message)
    by_y = encode(bch_xy, by_x.transpose(0, 2, 1)).transpose(0, 2, 1)
    cube = encode(bch_z, by_y.transpose(1, 2, 0)).transpose(2, 0, 1)
    by_z = encode(bch_z, message.transpose(1, 2, 0)).transpose(2, 0, 1)
    by_zy = encode(bch_xy, by_z.transpose(0, 2, 1)).transpose(0, 2, 1)
    other = encode(bch_xy, by_zy)
    return cube, np.array_equal(cube, other)


def cube_encoder_case(lib, bch_xy, bch_z, s_rows, s_cols, rng, tally, length):
    count = (CUBE_K[1] - s_rows) * (CUBE_K[0] - s_cols) * CUBE_K[2]
    info_beats = (count + 31) // 32
    beats = {"exact": info_beats, "single": 1,
             "early": int(rng.integers(1, info_beats)),
             "late": info_beats + int(rng.integers(1, 6))}[length]
    stream_bits = rng.integers(0, 2, size=32 * beats)
    info = np.zeros(count, dtype=int)
    used = min(count, 32 * beats)
    info[:used] = stream_bits[:used]

    expected, orders_agree = galois_cube(bch_xy, bch_z, s_rows, s_cols, info)
    what = f"code 3 s=({s_rows},{s_cols}) {length} {beats} of {info_beats} beats"
    tally.check(orders_agree, f"galois X-first and Z-first cubes disagree, {what}")

    coded = (32 - s_rows) * (32 - s_cols) * 16
    stream, got_beats, past_end, lenerr = model_frame(lib, CODE_3D, s_rows, s_cols, stream_bits)
    tally.check(got_beats == (coded + 31) // 32, f"enc_beats {got_beats}, {what}")
    tally.check(not any(stream[coded:]) and not any(past_end), f"enc_data bits past the end, {what}")
    got = np.array(stream[:coded]).reshape(16, 32 - s_rows, 32 - s_cols)
    want = expected[:, s_rows:, s_cols:]
    if not np.array_equal(got, want):
        z, y, x = np.nonzero(got != want)
        tally.check(False, f"coded cube, {what}: {len(z)} bits differ, first at x {x[0] + s_cols} "
                           f"y {y[0] + s_rows} z {z[0]}")
    else:
        tally.passed += 1
    tally.check(lenerr == int(beats != info_beats), f"enc_user {lenerr}, {what}")


def cube_checks(lib, rng, tally, words):
    bch = {}
    for length, (k, _, poly) in LINES.items():
        field = galois.GF(length, irreducible_poly=poly)
        bch[length] = galois.BCH(length - 1, k, extension_field=field)
        line_field_checks(lib, length, field, tally)
        line_encoder_checks(lib, length, bch[length], rng, tally, 100)
        run_line_algebraic(lib, length, bch[length], field, line_cases(length, bch[length], rng, words), tally)
        print(f"line ({length},{k}): {tally.passed} passed, {tally.failed} failed so far", flush=True)

    shortenings = [(0, 0), (12, 12), (0, 12), (12, 0), (int(rng.integers(1, 12)), int(rng.integers(1, 12)))]
    for s_rows, s_cols in shortenings:
        cube_encoder_case(lib, bch[32], bch[16], s_rows, s_cols, rng, tally, "exact")
    for length in ("early", "single", "late"):
        cube_encoder_case(lib, bch[32], bch[16], int(rng.integers(0, 13)), int(rng.integers(0, 13)), rng, tally,
                          length)
    print(f"code 3 cube: {tally.passed} passed, {tally.failed} failed so far", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "model"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--words", type=int, default=120, help="random words per error count and code")
    args = parser.parse_args()

    lib = build_library(args.build_dir)
    rng = np.random.default_rng(args.seed)
    field = galois.GF(2 ** 7, irreducible_poly="x^7 + x + 1")
    tally = Tally()

    field_checks(lib, field, tally)
    for code in (0, 1, 2):
        bch = galois.BCH(127, CODE_K[code], extension_field=field)
        encoder_checks(lib, bch, code, rng, tally, words=200, frames=8)
        cases = random_cases(bch, code, rng, args.words) + singular_cases(field, bch, code, rng, args.words // 4)
        run_algebraic(lib, bch, field, code, cases, tally)
        print(f"code {code} (128,{CODE_K[code]}): {tally.passed} passed, {tally.failed} failed so far", flush=True)
    cube_checks(lib, rng, tally, args.words)

    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
