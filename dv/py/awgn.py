#!/usr/bin/env python3
"""AWGN test frames for the decoder and the reference model.

Quantizer: a received BPSK amplitude y (+1 sent for bit 0, -1 for bit 1) is
scaled by SCALE R units per unit of amplitude, rounded half away from zero and
clipped to +-RMAX, so R = clip(round(SCALE * y), -RMAX, RMAX). The default is
SCALE = 2^(Q-2), which at Q = 5 puts the noiseless amplitude at R = 8 of
RMAX = 15 and clips at 1.875 times it. The floating-point model takes SCALE * y
unrounded and unclipped, so both models see the channel in the same units and
share the beta table.

Code 3 is the cube of extended BCH(32,26) in X and Y and extended BCH(16,11) in
Z. Its frames are sent plane by plane and row by row with x fastest, and s_rows
and s_cols shorten Y and X.
"""

import argparse
import os
import struct

# small products from many processes at once run far slower on a BLAS thread pool
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
import numpy as np  # noqa: E402

FILE_MAGIC = b"EKTFRM01"
CODE_K = {0: 106, 1: 113, 2: 120}
CODE_T = {0: 3, 1: 2, 2: 1}
CODE_3D = 3
CUBE_N = (32, 32, 16)
CUBE_K = (26, 26, 11)
# field polynomials of GF(2^5) and GF(2^4), also the generators of the cube's lines
LINE_POLY = {32: 0b100101, 16: 0b10011}


def default_scale(q):
    return 2.0 ** (q - 2)


# GF(2^7) on x^7 + x + 1, kept apart from the C model on purpose

def _field_tables():
    exp = [0] * 254
    log = [0] * 128
    x = 1
    for e in range(127):
        exp[e] = exp[e + 127] = x
        log[x] = e
        x <<= 1
        if x & 0x80:
            x ^= 0x83
    return exp, log


def _minimal_poly(power, exp, log):
    coeff = [1]
    e = power % 127
    while True:
        root = exp[e]
        shifted = [0] + coeff
        for i in range(len(coeff)):
            if coeff[i]:
                shifted[i] ^= exp[log[coeff[i]] + log[root]]
        coeff = shifted
        e = (e * 2) % 127
        if e == power % 127:
            break
    return [c & 1 for c in coeff]


def generator_poly(code):
    """Coefficients of g(x), lowest degree first."""
    exp, log = _field_tables()
    poly = [1]
    for power in (1, 3, 5)[:CODE_T[code]]:
        factor = _minimal_poly(power, exp, log)
        product = [0] * (len(poly) + len(factor) - 1)
        for i, a in enumerate(poly):
            for j, b in enumerate(factor):
                product[i + j] ^= a & b
        poly = product
    return poly


def generator_matrix(code):
    """Systematic k x 128 generator, position j holding the coefficient of x^(126-j)."""
    k = CODE_K[code]
    g = generator_poly(code)
    degree = len(g) - 1
    matrix = np.zeros((k, 128), dtype=np.int64)
    g_bits = sum(bit << power for power, bit in enumerate(g))
    for i in range(k):
        # remainder of x^(126-i) modulo g
        rem = 1 << (126 - i)
        for top in range(126 - i, degree - 1, -1):
            if (rem >> top) & 1:
                rem ^= g_bits << (top - degree)
        matrix[i, i] = 1
        for power in range(degree):
            matrix[i, 126 - power] = (rem >> power) & 1
        matrix[i, 127] = matrix[i, :127].sum() % 2
    return matrix


def line_generator_matrix(length):
    """Systematic generator of the extended BCH(length, length - 1 - m) line code."""
    g_bits = LINE_POLY[length]
    degree = g_bits.bit_length() - 1
    k = length - 1 - degree
    matrix = np.zeros((k, length), dtype=np.int64)
    for i in range(k):
        rem = 1 << (length - 2 - i)
        for top in range(length - 2 - i, degree - 1, -1):
            if (rem >> top) & 1:
                rem ^= g_bits << (top - degree)
        matrix[i, i] = 1
        for power in range(degree):
            matrix[i, length - 2 - power] = (rem >> power) & 1
        matrix[i, length - 1] = matrix[i, :length - 1].sum() % 2
    return matrix


def info_count(code, s_rows, s_cols):
    if code == CODE_3D:
        return (CUBE_K[1] - s_rows) * (CUBE_K[0] - s_cols) * CUBE_K[2]
    k = CODE_K[code]
    return (k - s_rows) * (k - s_cols)


def coded_count(code, s_rows, s_cols):
    if code == CODE_3D:
        return (CUBE_N[1] - s_rows) * (CUBE_N[0] - s_cols) * CUBE_N[2]
    return (128 - s_rows) * (128 - s_cols)


def encode_cubes(info, s_rows, s_cols):
    """Cube frames: X-lines, then Y-lines, then Z-lines, the cube indexed [z, y, x]."""
    frames = info.shape[0]
    gx = line_generator_matrix(32).astype(np.float32)
    gz = line_generator_matrix(16).astype(np.float32)
    message = np.zeros((frames, CUBE_K[2], CUBE_K[1], CUBE_K[0]), dtype=np.float32)
    message[:, :, s_rows:, s_cols:] = info.reshape(frames, CUBE_K[2], CUBE_K[1] - s_rows, CUBE_K[0] - s_cols)
    cube = np.fmod(message @ gx, 2.0)
    cube = np.fmod(np.einsum("fzyx,yv->fzvx", cube, gx), 2.0)
    cube = np.fmod(np.einsum("fzyx,zw->fwyx", cube, gz), 2.0)
    return cube[:, :, s_rows:, s_cols:].reshape(frames, -1).astype(np.uint8)


def encode_frames(info, code, s_rows, s_cols):
    """Information bits in output order to coded bits in input order."""
    if code == CODE_3D:
        return encode_cubes(info, s_rows, s_cols)
    k = CODE_K[code]
    frames = info.shape[0]
    # float32 products are exact here (sums of at most 128 ones) and much faster than integer ones
    generator = generator_matrix(code).astype(np.float32)
    message = np.zeros((frames, k, k), dtype=np.float32)
    message[:, s_rows:, s_cols:] = info.reshape(frames, k - s_rows, k - s_cols)
    rows = np.fmod(message @ generator, 2.0)
    matrix = np.fmod(generator.T[None] @ rows, 2.0)
    return matrix[:, s_rows:, s_cols:].reshape(frames, -1).astype(np.uint8)


def code_rate(code, s_rows, s_cols):
    return info_count(code, s_rows, s_cols) / coded_count(code, s_rows, s_cols)


def channel(coded, ebn0_db, rate, rng):
    sigma = np.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))
    return (1.0 - 2.0 * coded) + sigma * rng.standard_normal(coded.shape)


def quantize(received, q, scale):
    """Q-bit sign-magnitude sample codes and the matching unquantized values."""
    rmax = (1 << (q - 1)) - 1
    soft = received * scale
    magnitude = np.minimum(np.floor(np.abs(soft) + 0.5), rmax).astype(np.uint8)
    sign = (soft < 0).astype(np.uint8)
    return (sign << (q - 1)) | magnitude, soft.astype(np.float32)


def make_frames(frames, ebn0_db, code=0, s_rows=0, s_cols=0, q=5, scale=None, seed=1):
    rng = np.random.default_rng(seed)
    info = rng.integers(0, 2, size=(frames, info_count(code, s_rows, s_cols)), dtype=np.uint8)
    coded = encode_frames(info, code, s_rows, s_cols)
    received = channel(coded, ebn0_db, code_rate(code, s_rows, s_cols), rng)
    codes, soft = quantize(received, q, default_scale(q) if scale is None else scale)
    return info, codes, soft


def write_frame_file(path, q, code, s_rows, s_cols, info, codes, soft):
    frames = info.shape[0]
    with open(path, "wb") as handle:
        handle.write(FILE_MAGIC)
        handle.write(struct.pack("<8i", q, code, s_rows, s_cols, frames, info.shape[1], codes.shape[1], 0))
        for n in range(frames):
            handle.write(info[n].tobytes())
            handle.write(codes[n].tobytes())
            handle.write(soft[n].astype("<f4").tobytes())


def main():
    parser = argparse.ArgumentParser(description="Write AWGN frames for the model command line.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--frames", type=int, default=16)
    parser.add_argument("--ebn0", type=float, default=3.0)
    parser.add_argument("--code", type=int, choices=(0, 1, 2, 3), default=0)
    parser.add_argument("--srows", type=int, default=0)
    parser.add_argument("--scols", type=int, default=0)
    parser.add_argument("--q", type=int, choices=(4, 5, 6), default=5)
    parser.add_argument("--scale", type=float, default=None)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    info, codes, soft = make_frames(args.frames, args.ebn0, args.code, args.srows, args.scols, args.q,
                                    args.scale, args.seed)
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    write_frame_file(args.out, args.q, args.code, args.srows, args.scols, info, codes, soft)


if __name__ == "__main__":
    main()
