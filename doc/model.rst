Reference model
===============

The reference model is a bit-exact C implementation of the decoding
algorithm chapter, written from the specification alone. The testbenches call
it over DPI-C, and ``make ber`` runs it beside a floating-point model of the
same algorithm on shared AWGN frames. Everything lives in ``dv/model`` and
``dv/py``.

Organization
------------

=======================  ==========================================================
file                     contents
=======================  ==========================================================
ekt_model.h, .c          GF(2^7), GF(2^5) and GF(2^4), the algebraic decoder,
                         one word, one frame, the input stream rules, the output
                         packing and the encoders
ekt_float.c              the floating-point model, with its adaptive and ideal modes
ekt_dpi.c                the functions imported by ``ekt_dpi.svh``
ekt_regs_dpi.c           the register header's values by macro name, for ``regs_header``
ekt_cli_main.c           command-line program, also the engine of ``ber.py``
awgn.py                  AWGN frames with NumPy, and the frame file writer
ber.py                   BER, FER and iterations of both models, sweeps, skip rates
check_galois.py          field, encoder and algebraic decoder against galois
=======================  ==========================================================

A word is checked by ``ekt_word_check`` (R', y, syndromes, parity, smallest
magnitude) and then decoded or skipped. ``ekt_word_decode`` and
``ekt_word_skip`` run the check first themselves. The frame decoder loops
over half-iterations and words, gathering each row or column from the matrix
and writing D and V back in place. Because every word of a
half-iteration reads only its own positions, the order of words does not
matter. Roots of the locator come from two small tables (solutions of
u^2 + u = c and v^3 + v = c), which gives exactly the roots a search would.

The simulator builds every ``dv/model/*.c`` except ``*_main.c`` into each
testbench. Verilator compiles these files as C++, so the header and the DPI
file carry ``extern "C"`` guards and the code is kept valid in both
languages.

Adaptive coefficient
--------------------

Every half-iteration h writes V with its effective coefficient A(h), in 1/128
units, following "Write-back" and "Effective coefficient" in the decoding
algorithm chapter. The frame decoder sets A(h) before the first word of h. With
ADAPT clear it is 8 x alpha[a], and the model then gives exactly the bits of the
older alpha rule, because ``(8 alpha |W| + 64) >> 7`` equals
``(alpha |W| + 8) >> 4``.
With ADAPT set, A(1) is 8 x alpha[2] and A(h) for h of 2 or more comes from
S_R and the sums of h-1, all in 64-bit integers.

S_R of a stream frame is summed in ``ekt_frame_load_samples`` from the samples
it places, which are exactly the accepted ones. Erasures add nothing and
samples past the expected count are never placed. A matrix frame takes the sum
of ``|R|`` over its unshortened positions when it is decoded, unless
``matrix_sr`` has given a value. The two agree for any frame that the stream
could have sent, because an erasure holds R = 0.

Each word reports its own share of the sums. A decoded word marks the positions
where some competitor differs from the decision, adds their ``|W|`` to its
``wsum`` and counts its other unshortened positions in ``bcount``. A skipped
word counts its 128 - s unshortened positions, and a word with no candidate
reports zero for both. The frame decoder adds these into S_C(h) and N_B(h) and
never visits a wholly shortened word, so those add nothing. The sums are kept
whatever ADAPT is, so a frame with ADAPT clear still reports them. The lanes
hold their statistics outputs at zero for such bands, so a testbench should
compare them only when ADAPT is set.

For the example of the algorithm chapter (S_R = 131,072, N_B(1) = 10,000,
S_C(1) = 60,000, beta[2] = 8, alpha[3] = 5), ``ekt_coef_adaptive`` gives
A(2) = 37. With the published schedule a code-0 frame at 3.3 dB typically runs
A = 24, 32, 37, 39, 41, 39, 36 over half-iterations 1 to 7. The estimate E(h)
is dominated by N_B x beta[h] from the second half-iteration on, so A settles
near 8 x alpha x (mean ``|R|``) / beta.

Three-dimensional code
----------------------

A cube frame lives in the same arrays as a square one. Sample (x, y, z) is
kept at flat index 1024z + 32y + x of R, V and D, so the frame structure and
the corrected-bit count over all 16,384 samples do not change. The decoder
loops over passes instead of half-iterations. ``ekt_pass`` gives the
direction, the number of words, the word length and the shortening of pass
h, and word i of a pass reads the flat samples ``ekt_word_base`` +
j x ``ekt_word_stride`` for positions j = 0 to n-1:

=========  =====  ======  ==============  ==================  ==========
pass       words  length  word i          base                stride
=========  =====  ======  ==============  ==================  ==========
rows       128    128     row i           128i                1
columns    128    128     column i        i                   128
X          512    32      32z + y         32i                 1
Y          512    32      32z + x         1024z + x           32
Z          1,024  16      32y + x         i                   1,024
=========  =====  ======  ==============  ==================  ==========

The square code runs through the same loop with its row and column
geometry, and the stopping and failure rules take a window of two passes for
the square code and three for the cube. Every square result of the model was
compared before and after this change, over frames of every code with
shortening, export, the adaptive mode, early termination off and skipping,
and the command-line output was identical.

The frame also keeps D after every pass, one bit a sample, where pass 0 is
the D that ingress writes, and the codeword and changed flags of every word
of every pass. They are recorded beside the decode and change no other
result. Every result of 400 random frames (all four codes, with shortening,
export, the adaptive mode, early termination on and off, skipping and length
errors) was hashed before and after the change, and the hashes were
identical. ``check_galois.py`` passed its 59,939 checks afterwards.

A word carries its length, 128, 32 or 16. The check, the least reliable
search, the candidates and the write-back stop at position n-1, the parity
bit is position n-1, and the small fields give S1 only (S3 and S5 read 0). A
word whose length field is anything but 32 or 16 is a square word, so callers
that never set it keep their results.

``ekt_encode_line`` encodes a line of 32 or 16 by the field polynomial, and
``ekt_encode_frame`` with code 3 encodes the X-lines of the information
planes (y below 26, z below 11), then every Y-line of those planes, then every
Z-line. The checks below compare this with galois in both line orders.
``ekt_cli encode CODE S_ROWS S_COLS`` reads the information bits as 0 and 1
characters in output order and prints the coded bits in input order, for
either kind of code. ``awgn.py`` builds its own cube encoder from generator
matrices of the two line codes.

The floating-point model uses the same pass geometry and windows. The duty
prediction counts a cube band of fewer reads than a square band (an X or Y
band, and a Z band below m = 8) by the RTL's lane gates, and issues Z bands in
the RTL's order, tile row r first. The performance chapter compares it with
the testbench.

DPI functions
-------------

Each call is named ``ekt_dpi_`` followed by the name in the table. The
stream and matrix calls share one frame, so the frame queries answer for
whichever of them ran last. The word, algebraic and encoder calls each keep
their own state, so they can be interleaved with a frame freely.

============================  ================================================
call                          behaviour
============================  ================================================
profile_reset(q)              all eight profiles take the reset values of the
                              interface chapter for sample width q
profile(idx, ...)             code, shortening, L (1 to 8), early termination
                              and skip threshold of one profile; code 3 takes
                              s_y and s_x as the row and column shortening
                              and clamps them to 12 and L to 5
profile_table(idx, h, a, b)   alpha[h] and beta[h], h from 1 to 16
profile_export(idx, e)        EXPORT of one profile
profile_adapt(idx, a)         ADAPT of one profile
frame_begin(q, idx)           snapshot of profile idx for a stream frame
frame_sample(code)            one Q-bit sample, 32 for every accepted beat
frame_end()                   length rules of the input stream, then decode
out_beats, out_data,          output words of the frame (bit n of beat b is
out_user                      information bit 32b + n) and the TUSER status
frame_export                  EXPORT of the frame's profile snapshot
soft_beats, soft_data(b, w)   soft output of the same frame, word w (0 to 7)
                              of beat b holding the bytes of positions
                              32b + 4w to 32b + 4w + 3, lowest first
soft_value(n)                 R'_out of information position n
matrix_begin(q, idx)          empty matrix; shortened positions are filled
matrix_r(row, col, R)         R of a transmitted position, two's complement
matrix_sr(sr)                 S_R of the matrix frame after matrix_begin, used
                              in place of the sum of ``|R|``
matrix_decode()               decode the matrix
matrix_d, matrix_v            final D and V, including the V of the last pass
cube_r(x, y, z, R)            R of a transmitted cube sample after matrix_begin
cube_d, cube_v,               final D and V, and R, of cube sample (x, y, z)
cube_r_value(x, y, z)
frame_half, _failure,         status fields of the last frame, from either
_corrected, _skipped(h)       entry; skipped counts wholly shortened words
frame_word_skipped(h, i),     skip decision and W of word i of pass h of the
frame_word_w(h, i, j)         last frame, for the engine's lane check; cube
                              word i is 32z + y (X), 32z + x (Y) or 32y + x (Z),
                              and -1 for i outside 0 to frame_words(h) - 1
                              (a legal W too, so the skip call is asked first)
frame_words(h),               words of pass h (128, 512 or 1024) and its
frame_direction(h)            direction: 0 rows, 1 columns, 2 X, 3 Y, 4 Z
frame_pass_codeword(h),       cw(h) and chg(h) of pass h of the last frame,
frame_pass_changed(h)         for h from 1 to frame_half, and -1 outside
frame_word_codeword(h, i),    whether word i of pass h decoded to a codeword
frame_word_changed(h, i)      and whether it changed a D bit; a wholly
                              shortened word counts as a codeword; -1 for h
                              outside 1 to frame_half or i outside 0 to
                              frame_words(h) - 1
frame_pass_d(h, n)            D of flat sample n (128 row + col, or
                              1024z + 32y + x) after pass h of the last
                              decoded frame, where h = 0 gives the D before
                              the first pass; -1 for h outside 0 to
                              frame_half
frame_sr()                    S_R of the last frame
frame_nb(h), frame_sc(h),     N_B(h), S_C(h) and A(h) of the last frame, for h
frame_coef(h)                 from 1 to frame_half, and 0 outside
word_rprime, word_dold        R' and old D of one word
word_decode(q, code, s,       decode as a lane does, with beta[h] and the alpha
beta, alpha)                  of the V it writes, and no skip decision
word_decode_coef(q, code, s,  the same with V scaled by A (0 to 255), for
beta, coef)                   adaptive bands
word_decode_len(q, code, n,   the same for a word of length n, 32 or 16 with
s, beta, coef)                code 3 (128 otherwise); a Z word has s = 0
word_syndrome(i),             S1, S3 or S5 (i = 1, 3, 5), parity and smallest
word_parity, word_minmag      ``|R'|`` of the last word
word_wsum, word_bcount        the decoded word's share of S_C and N_B, 0 for a
                              word with no candidate
alg(code, s, S1, S3, S5,      the 16 patterns from the syndromes of y
p0..p4)
alg_len(code, n, s, S1, S3,   the same for a cube line of length n (code 3),
S5, p0..p4)                   where only S1 is read
gf_mul, gf_inv,               field helpers; gf_inv(0) is 0 and a position
pos_syndrome                  outside 0 to 126 has syndrome 0
gf_mul_len(n, a, b),          the same in GF(2^5) (n = 32) or GF(2^4) (n = 16),
gf_inv_len(n, a),             where the parity position n-1 and powers other
pos_syndrome_len(n, j, i)     than 1 give 0
enc_begin, enc_bit,           encoder; missing information bits are zeros and
enc_end, enc_beats,           extra ones are dropped; code 3 takes s_y and s_x
enc_data, enc_user            as the row and column shortening
enc_coded(n)                  coded bit n of the last encoded frame, in input
                              order
============================  ================================================

The word queries use -1 where a value does not exist: ``word_least`` past
the last position, ``word_decision`` with no candidate, ``word_comp`` past
``word_ncomp``, and ``word_cand_err`` and ``alg_err`` past the number of
errors. Error positions are in ascending order. A failed pattern reports
``cand_ok`` 0, no errors and metric 0. In ``word_decode`` the R' of a
shortened position is forced to +VMAX whatever was given, and W is reported
before the forcing of V and D to zero there, so a shortened position shows
W = beta[h].

Every frame has both outputs, whatever its EXPORT flag, and the scoreboard
picks the one that the frame's profile copy selects. The soft byte of
information position n is {D, SIGN, MAG} with R'_out = sat_VMAX(R + V),
taken from the R and V that the matrix holds after the frame's last
half-iteration h. That V was written with alpha[h+1] (alpha[16] at h = 16)
for decoded, skipped and failed words alike, so no extra step is needed. A
failed word wrote V = 0 and exports R. A wholly shortened word also wrote
V = 0, but its positions are never information positions. Bytes of the last
beat past the end are zero. For example, the unshortened (128,106) code gives
352 soft beats, and only the low 4 bytes of the last one carry positions.

A frame from the stream counts beats as the samples received divided by 32,
rounded up. Positions after the last sample of an early TLAST are erasures,
and samples past the expected count are dropped. The length-error flag is set
whenever the beat count differs from E.

Encoder
-------

The encoder and the decoder agree on the matrix layout: the information bits
in the order of the decoder's output, and the coded bits in the order of its
input samples. ``ekt_encode_word`` divides the information positions 0 to k-1
by the generator polynomial, highest degree first, writes the remainder into
positions k to 126 and sets position 127 for even parity.
``ekt_encode_frame`` places the information bits, encodes rows 0 to k-1, then
columns 0 to k-1, and then encodes rows k to 127 as rows to get the checks on
checks. The RTL takes those from its column registers instead, so a fault in
either path shows as a mismatch at the corner.

The encoder calls take the information bits of every accepted beat, 32 a
beat, including the bits past the end of the last beat. ``enc_end`` uses the
first (k - s_r)(k - s_c) of them and fills missing ones with zeros.
``enc_user`` is the length-error flag on the coded frame's TLAST beat. It is
set when the beat count, the bits received divided by 32 and rounded up,
differs from the expected count, as for a decoder frame. ``enc_data`` returns
zero bits past the end of the coded frame and zero words for beats past
``enc_beats``.

Quantizer
---------

``awgn.py`` sends bit 0 as +1 and bit 1 as -1, adds white Gaussian noise of
variance 1 / (2 R Eb/N0), where R is the code rate of the shortened product
code, and quantizes each received value y as

  R = clip(round(SCALE * y), -RMAX, +RMAX),  SCALE = 2^(Q-2)

with rounding half away from zero. At Q = 5 a noiseless sample is R = 8, and
the quantizer clips at 1.875 times the signal amplitude. The sample code is
sign-magnitude with the sign of y, so a small negative y gives a negative
zero. The floating-point model takes SCALE * y without rounding or clipping,
so both models see the same units and use the same alpha and beta tables.

Encoding in ``awgn.py`` uses its own NumPy generator matrix, built from the
minimal polynomials without the C model, and the two encoders are compared by
the checks below.

Floating-point model
--------------------

The floating-point model runs every step of the algorithm in double
precision. R' is R + V without saturation, V is alpha[a]/16 times W without
rounding, and a shortened position takes an R' of 10^9. The least reliable
positions, the patterns, the decision, the competitors, the skip rule and the
stopping rule are as in the fixed-point model, and it shares the algebraic
decoder with it.

With ADAPT set the scale of W becomes a real number, taken from the same sums
as in the fixed-point model but over the unquantized values. S_R is the sum of
``|R|`` over the unshortened positions, and for h of 2 or more

  A(h) = alpha[a]/16 x S_R / (S_C(h-1) + N_B(h-1) x beta[h])

with no floor and no clamp. A(1), and A(h) whenever the denominator is zero,
is alpha[a]/16.

The ideal mode (``EKT_FLOAT_IDEAL``) shows what the one-pass lag of that
estimate costs. It scales every half-iteration, the first one included, by its
own sums:

  A_ideal(h) = alpha[a]/16 x S_R / (S_C(h) + N_B(h) x beta[h])

The hardware cannot do this, because every W of a half-iteration must be known
before its first V is written. The model can, because it keeps the pass's W in
a separate matrix and writes V once the pass is complete. Words of one pass read
only their own positions, so this changes nothing else. The ideal mode uses
the adaptive rule whatever the profile's ADAPT bit says.

Running BER
-----------

A single run prints BER, FER, frames flagged as failed and the average
iterations of both models, then the fixed-point model's skip rate for every
half-iteration and the predicted lane duty::

  python3 dv/py/ber.py --ebn0 3.4 --frames 20000

The profile starts from the reset values, and the options ``--code``,
``--srows``, ``--scols``, ``--iter``, ``--et``, ``--thr``, ``--alpha`` and
``--beta`` change it (tables are comma lists from h = 1, the last entry
repeating). ``--scale`` overrides the quantizer scale and ``--q`` the sample
width. ``--code 3`` selects the cube, with ``--srows`` and ``--scols`` as s_y
and s_x (0 to 12), the cube's own table of the results below and iterations
counted as three passes. The frames are generated and decoded in chunks of 100 by ``--jobs``
processes (4 by default). Each chunk is seeded from the seed, the Eb/N0 and
the chunk number, so a result does not depend on the number of processes.

``--adapt`` sets ADAPT. ``--schedule published`` replaces the alpha table with
the schedule of "Near-Optimum Decoding of Product Codes: Block Turbo Codes"
(Pyndiah), 0, 0.2, 0.3, 0.5, 0.7, 0.9 and then 1, which in 1/16 units rounded
is 0, 3, 5, 8, 11, 14, 16, 16 and so on. The beta table stays the reset one.
``--ideal`` adds the ideal floating-point mode as a third model, and it is on
by default with ``--adapt`` (``--no-ideal`` turns it off). The make variables
``CODE``, ``ADAPT=1``, ``SCHEDULE`` and ``IDEAL`` pass the same options, for
example::

  make ber SWEEP=1 FRAMES=3000 CODE=1 ADAPT=1 SCHEDULE=published

``--sweep`` runs a range of Eb/N0 (``--start``, ``--stop``, ``--step``),
interpolates log10(BER) of each model to find where it crosses 1e-5, and
checks the distance between the fixed-point and floating-point models against
the 0.3 dB target. Both run in the same mode, so in an adaptive sweep the
target applies to the two adaptive models, and the ideal point is printed
beside them without a target. A point with no errors is
taken as half an error, so a crossing next to it is an upper bound. With
``--power`` the sweep then moves 0.5 dB above the floating-point crossing and
prints the skip rates and the lane duty for several skip thresholds
(``--thresholds``). ``--power-point`` does the same at a given Eb/N0.

The predicted lane duty follows the lanes' own assignment. The model records
every word's skip decision, and in each band the n decoded words use lanes 0
to n-1. A lane that takes a band is counted as enabled for the lone-band span
from the band's start (61 cycles at m = 8, the figure of the design chapter),
bands start every max(128/m, 16) cycles, and a frame's half-iterations follow
each other without a gap, as they do when the other context's half-iterations
fill the gaps between them. Overlapping spans of one lane count once. A
band of n reads, fewer than 128/m, keeps its receive gate open for n + 3
cycles from its start, and its process and emit gates from 128/m + 3 cycles
after its start to the span less 128/m - n. At m = 8 a lone X or Y band
therefore counts 37 lane-cycles in two stretches. The duty is the enabled
lane-cycles of all frames over m times the band slots of max(128/m, 16)
cycles of the reference run, 2L x (128/m) slots a square frame and the
bands of every X, Y and Z pass of its 3L passes a cube frame (16,384
cycles a cube frame at m = 8). ``--mpar`` sets m (8 by
default).

The command-line program can also be used on its own. ``ekt_cli decode FILE``
prints each frame's status word and bit errors (``--words`` adds the output
words, and with ``--export`` the soft beats instead, one line of 64 hex digits
a beat with byte 0 last), and ``ekt_cli ber FILE`` prints one line a frame: frame number,
fixed-point bit errors, half-iterations and failure, the same three for the
floating-point model, the words skipped in half-iterations 1 to 16 (-1 past
the last one run), the predicted enabled lane-cycles and lane-cycles of
the fixed reference run, and the bit errors, half-iterations and failure of
the ideal mode (-1, 0 and 0 without ``--ideal``). ``--adapt 1`` sets ADAPT.
``awgn.py --out FILE`` writes such a file.

Measured results
----------------

These figures come from sweeps at Q = 5 with the reset profile, seed 1 and
Eb/N0 from 3.30 to 3.75 dB in steps of 0.05 dB. Each row is
``make ber SWEEP=1 FRAMES=3000 BER_ARGS="--start 3.3 --stop 3.75 --step 0.05 --scale S"``
with its scale S, and the last row takes ``FRAMES=2000`` and adds
``--thr 0`` to ``BER_ARGS``. Near 1e-5 a single failed frame
moves the BER of a point by about 1e-5, so the crossings are good to about
0.05 dB. The coarser default sweep, ``make ber SWEEP=1 FRAMES=3000`` (3.0 to
3.8 dB in steps of 0.1 dB), gives 3.41 dB and 3.49 dB.

=======================  ===========  ===========  ==========
quantizer scale, skip    float 1e-5   fixed 1e-5   distance
=======================  ===========  ===========  ==========
5, THR = VMAX            3.49 dB      3.58 dB      0.09 dB
6, THR = VMAX            3.44 dB      3.55 dB      0.11 dB
7, THR = VMAX            3.41 dB      3.50 dB      0.10 dB
8, THR = VMAX            3.40 dB      3.43 dB      0.02 dB
8, THR = 0               3.40 dB      3.43 dB      0.03 dB
=======================  ===========  ===========  ==========

We took the scale of 8 as the default because it gives the best fixed-point
point. Larger scales were not tried.

At 3.90 dB, 0.5 dB above the floating-point point, 256 frames with the reset
tables give these skip rates and predicted lane duties (``make ber
BER_ARGS="--power-point 3.9 --power-frames 256 --thresholds 31,8,6,4,2,0"``).
Every threshold decodes all frames without error, and the frames run 2.55
iterations on average. A threshold of 6 or more skips almost nothing before
half-iteration 5, because nearly every word holds some position whose R' is
still small.

=========  ======  ======  ======  ======  ======  ===========
THR        h = 2   h = 3   h = 4   h = 5   h = 6   lane duty
=========  ======  ======  ======  ======  ======  ===========
31         0.000   0.000   0.000   0.000   0.000   0.661
8          0.000   0.000   0.000   0.356   0.986   0.621
6          0.000   0.000   0.046   0.767   0.998   0.567
4          0.000   0.011   0.389   0.945   0.999   0.507
2          0.010   0.192   0.789   0.990   1.000   0.434
0          0.065   0.517   0.945   0.998   1.000   0.367
=========  ======  ======  ======  ======  ======  ===========

Only THR = 0 meets the 40% duty target with the reset tables. The duties
above follow the lane steering and the 61-cycle lone-band span of the design
chapter. Skipping a word whose y is already a codeword never changes its
decision, because pattern 0 then gives y itself with metric 0, so the
threshold only trades the competitors' soft output for beta. The sweep with
THR = 0 in the first table shows no measurable loss.

Adaptive coefficient results
----------------------------

The table compares, for each code without shortening, the reset table with
ADAPT clear against the adaptive mode with the published schedule. Every
figure is a 1e-5 point at Q = 5, seed 1, 3,000 frames a point and steps of
0.05 dB. The table rows are
``make ber SWEEP=1 FRAMES=3000 CODE=C BER_ARGS="--start S --stop T --step 0.05"``
and the adaptive rows add ``ADAPT=1 SCHEDULE=published``, with S to T of
3.1 to 3.8 dB at code 0, 3.2 to 3.9 dB at code 1 and 3.9 to 4.7 dB at code 2.
The distance is the one the sweep prints, taken before rounding.

=====  ===========  ===========  ===========  ===========  ===========  ==========
code   table        table        adaptive     adaptive     ideal        adaptive
       float        fixed        float        fixed        float        distance
=====  ===========  ===========  ===========  ===========  ===========  ==========
0      3.40 dB      3.43 dB      3.27 dB      3.31 dB      3.28 dB      0.03 dB
1      3.52 dB      3.56 dB      3.42 dB      3.45 dB      3.41 dB      0.03 dB
2      4.16 dB      4.19 dB      4.24 dB      4.28 dB      4.24 dB      0.04 dB
=====  ===========  ===========  ===========  ===========  ===========  ==========

At code 0 the fixed-point adaptive point is 0.03 dB from the floating-point
adaptive one, well inside the 0.3 dB target. The same adaptive sweep with
``--seed 2`` added to ``BER_ARGS`` (3.1 to 3.5 dB) gives 3.27 dB floating
point, 3.30 dB fixed point and 3.27 dB ideal. The code-0 table row repeats the
scale-8 row above, because each point draws the same frames.

The published schedule in adaptive mode gains about 0.1 dB over the reset
table at codes 0 and 1 and loses about 0.1 dB at code 2. The ideal mode is
within 0.01 dB of the lagged estimate at every code, so the one-pass lag of
E(h) costs nothing that 3,000 frames a point can resolve. In the frames we
inspected, N_B covers about 90% of the unshortened positions from the first
half-iteration on, and that part of E(h) already uses beta[h].

Three-dimensional code results
------------------------------

``make ber CODE=3`` uses the cube's own alpha and beta table, listed below at
Q = 5 (ber.py scales beta with Q as the reset table is scaled), and sweeps
2.2 to 2.9 dB by default. We chose it from a short sweep at 2.45 dB with
L = 4, early termination on and 3,000 frames a table, fixed point only (the
``--alpha`` and ``--beta`` options of ber.py, with ``--no-float``). The reset
tables ramp alpha and beta too fast for the cube, whose words are short and
whose passes each see only the previous pass's extrinsic.

=====================================  ===========================  ========  ========
alpha[1..]                             beta[1..] at Q = 5           BER       FER
=====================================  ===========================  ========  ========
0,4,6,8,10,12,13,14,15 (reset)         6,10,...,28,30 (reset)       8.4e-03   3.0e-01
0,8                                    reset                        1.4e-05   7.3e-03
0,7,7,8,8,8,9,9,9,10                   reset                        1.1e-05   5.7e-03
0,6,6,7,7,8,8,9,9,10                   6,9,12,15,18,21,24,27,30     6.7e-06   4.7e-03
0,7,7,8,8,8,9,9,9,10                   6,9,12,15,18,21,24,27,30     2.7e-06   2.7e-03
0,7,7,8,8,8,9,9,9,10 (chosen)          5,8,11,14,17,20,23,26,29     2.2e-06   2.3e-03
=====================================  ===========================  ========  ========

The last entry of each list repeats to h = 16, so the table is

  alpha = 0, 7, 7, 8, 8, 8, 9, 9, 9, 10, 10, 10, 10, 10, 10, 10
  beta = 5, 8, 11, 14, 17, 20, 23, 26, 29, 29, 29, 29, 29, 29, 29, 29

``make ber SWEEP=1 FRAMES=3000 CODE=3 BER_ARGS="--jobs 2"`` took 5 minutes
on two cores and gives the floating-point 1e-5 point after four iterations
(12 passes) at 2.38 dB and the fixed-point one at 2.41 dB, 0.03 dB apart
against the 0.3 dB target. The finer sweep
``BER_ARGS="--jobs 2 --start 2.3 --stop 2.55 --step 0.05"`` gives the same
two points. The fixed-point crossing lies next to 2.50 dB, where no bit error
was seen, so it is an upper bound. With the reset tables (given as
``--alpha`` and ``--beta``) a sweep of 2.0 to 2.8 dB in steps of 0.2 dB with
1,000 frames a point gives 2.65 dB and 2.67 dB.

=======  ===========  ===========  ===========  ===========  =====================
Eb/N0    fixed BER    float BER    fixed FER    float FER    fixed frames failed
=======  ===========  ===========  ===========  ===========  =====================
2.30 dB  2.98e-04     1.38e-04     1.03e-01     6.00e-02     2,363
2.35 dB  6.00e-05     3.04e-05     3.47e-02     1.93e-02     1,818
2.40 dB  1.61e-05     4.98e-06     9.67e-03     5.33e-03     1,144
2.45 dB  2.24e-06     1.79e-07     2.33e-03     3.33e-04     634
2.50 dB  0            0            0            0            254
2.55 dB  0            0            0            0            99
=======  ===========  ===========  ===========  ===========  =====================

Many frames without an information bit error still end with FAIL set near
the waterfall (254 of 3,000 at 2.50 dB). The three-pass rule asks for a whole
X, Y and Z pass in which every line is a codeword and no D bit changes, and
these frames had not reached one within 12 passes.
The frames run 3.99 iterations on average at 2.45 dB and 3.63 at 2.8 dB.

Checks
------

``make galois`` runs ``dv/py/check_galois.py``, which builds the model as a
shared library and compares it with the galois package over GF(2^7) on
x^7 + x + 1. The field is passed to galois's BCH codes explicitly, because
they take x^7 + x^3 + 1 by default. It checks
every product and inverse of the field and the position syndromes, the word
encoder of each code against BCH(127, k) with an even parity bit, whole
frames from the encoder calls, and every pattern's algebraic result against
galois decoding of the test vector.

For the frames, galois encodes the information rows and then every column,
the way the RTL does, and the script checks that encoding the parity rows as
rows gives the same corner. The model's coded bits must equal that frame bit
for bit. Each code runs with shortening (0, 0), (48, 48), (0, 48), (48, 0)
and eight random pairs, and with early, single-beat and late frames, which
must set ``enc_user`` and give zeros for the missing bits. The bits past the
end of the coded frame must be zero. The words have 0 to 6 errors on random
codewords with random shortening, plus words built to hit each singular
syndrome case for t = 2 and t = 3. A pattern whose galois correction touches
a shortened position must fail.

For the cube the script takes galois's GF(2^5) and GF(2^4), whose default
polynomials are x^5 + x^2 + 1 and x^4 + x + 1, and checks every product,
inverse and position syndrome of both fields, 100 line encodings of each
length against BCH(31,26) and BCH(15,11) with an even parity bit, and the 16
patterns of 480 words of each length with 0 to 3 errors on random codewords.
About half the 32-sample words are shortened by 1 to 12, and Z words are never
shortened. The cube encoder is compared bit for bit with a galois cube
encoded X, Y, Z, which must equal the one encoded Z, Y, X, at shortening
(0, 0), (12, 12), (0, 12), (12, 0) and one random pair, and with early,
single-beat and late frames. The script ends with a line
``N passed, N failed`` and exits nonzero on any failure. It took 55 seconds
here, about half of it spent by galois compiling its code for the two small
fields.
