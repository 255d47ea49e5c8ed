Decoding algorithm
==================

The decoder runs the Chase-Pyndiah turbo decoding of product codes, as
described in "Turbo décodage de code produit haut débit utilisant un code
BCH étendu (128,106,8) t=3" (Cuevas, Adde, Kerouédan, Arzel, Le Masson),
sections II.2 and II.3. The rules below are bit exact, so the C reference
model and the RTL produce the same bits. Where this chapter and that paper
differ, this chapter is right. The floating-point model that ``make ber``
runs beside these rules is described in the reference model chapter.

Symbols
-------

Q is the sample width (the ``LLR_WIDTH`` parameter). We write

=========  =====================  ===========================
name       value                  at Q = 5
=========  =====================  ===========================
RMAX       2^(Q-1) - 1            15
VMAX       2^Q - 1                31
=========  =====================  ===========================

``sign(x)`` is 1 when x < 0 and 0 otherwise, so a zero value decides bit 0.
For a bit b we write ``pm(b)`` for +1 when b = 0 and -1 when b = 1.

Code and positions
------------------

The field is GF(2^7) with the primitive polynomial x^7 + x + 1, and alpha is
the class of x. Elements are written as 7-bit integers whose bit i is the
coefficient of alpha^i. ``log(X)`` is the exponent e in 0 to 126 with
alpha^e = X, for X nonzero.

A word has 128 positions. Position j, for j from 0 to 126, holds the
coefficient of x^(126-j) of the BCH code polynomial, so position 0 is sent
first and carries the highest degree. Position 127 is the overall even
parity of positions 0 to 126. The error locator of position j < 127 is
``alpha^(126-j)``, and the position of a locator X is ``126 - log(X)``.

For a word y the syndromes are

  S_i = sum over j in 0..126 of y_j * alpha^(i * (126 - j)),  i = 1, 3, 5

and the parity is the XOR of y over all 128 positions.

The component code is chosen per frame:

=========  ===============  ===  ====================
code       (n, k, d)        t    syndromes used
=========  ===============  ===  ====================
0          (128, 106, 8)    3    S1, S3, S5
1          (128, 113, 6)    2    S1, S3
2          (128, 120, 4)    1    S1
=========  ===============  ===  ====================

Code value 3 selects the three-dimensional code of the last section, which
follows the rules of this chapter with its own fields, words and passes. The
generator polynomial is the product of the
minimal polynomials of alpha, alpha^3 and alpha^5, taking the first t of
them. A word is a *codeword* of the frame's code when the syndromes used by
its code are zero and its parity is even.

Shortening
----------

A frame is shortened by s_r rows and s_c columns, the SROW and SCOL fields
of its profile. Matrix position (i, j) is *shortened* when i < s_r or
j < s_c. Shortened positions carry known zeros. In a row pass the word is
row i and its shortened positions are j < s_c, so its shortening is
s = s_c. In a column pass the word is column j and s = s_r. A row with
i < s_r (in a row pass) or a column with j < s_c (in a column pass) is
*wholly shortened*.

Stored values
-------------

Each matrix position holds three values.

=====  =========================================  ==================
name   format                                     range
=====  =========================================  ==================
R      Q-bit two's complement                     -RMAX to +RMAX
V      (Q+1)-bit two's complement                 -VMAX to +VMAX
D      1 bit                                      0 or 1
=====  =========================================  ==================

An input sample, in the sign-magnitude form of the interface chapter,
converts to R = +magnitude when its sign is 0 and R = -magnitude when it is
1, so a negative zero becomes R = 0. A loaded frame starts with V = 0 and
D = sign(R) at every position. A shortened position starts with R = +RMAX,
V = 0 and D = 0. An erasure (a position missing after an early TLAST) is
R = 0, V = 0, D = 0.

Saturation to a range of -X to +X is written ``sat_X``. Every saturation in
the decoder is symmetric, so the most negative two's complement value is
never produced.

Half-iterations
---------------

A frame is decoded in half-iterations h = 1, 2, 3 and so on, at most 2L,
where L is the profile's iteration limit. Odd half-iterations decode
the 128 rows and even ones the 128 columns. Every word of half-iteration h
reads the values written by half-iteration h-1 (the loaded values for
h = 1), so the order of words within a half-iteration does not matter.

The profile gives for every h from 1 to 16 a feedback coefficient
``alpha[h]``, unsigned in units of 1/16, and a reliability ``beta[h]``,
unsigned in units of R'. Their ranges are those of the profile registers in
the interface chapter. Half-iteration h writes V scaled by the effective
coefficient A(h), formed from ``alpha[a]`` with a = h + 1, except a = 16 at
h = 16, so the V that half-iteration h reads carries ``alpha[h]``. ``alpha[1]`` is therefore never used. Decoding never
reads the V written by the frame's last half-iteration, but an exported
frame sends it out (see "Exported values" below).

Decoding one word
-----------------

Step 1: soft input. For each position j of the word,

  R'_j = +VMAX                 if j < s (shortened)
  R'_j = sat_VMAX(R_j + V_j)   otherwise

and the hard decision is y_j = sign(R'_j). The magnitude ``|R'_j|`` is 0 to
VMAX.

Step 2: word check. S1, S3, S5 and the parity of y, and
``minmag = min over all 128 positions of |R'_j|``.

Step 3: skip rule. The word is *skipped* when it is wholly shortened, or when
y is a codeword of the frame's code and ``minmag > thr``, where thr is the
profile's skip threshold. Because ``minmag`` is at most VMAX, thr = VMAX
never skips a word that is not wholly shortened. A skipped word is written
as described under `Write-back`_ with D = y and W_j = beta[h] * pm(y_j).

Step 4: least reliable positions. The five least reliable positions
p0 to p4 are the five unshortened positions (s to 127) with the smallest
``|R'_j|``, ordered by ``|R'_j|`` and then by position, lower first. Position 127
takes part. So p0 is the least reliable, and of two positions with equal
magnitude the lower one comes first. For example, when positions 12 and 40
both have ``|R'|`` = 3 and every other unshortened position is larger,
p0 = 12 and p1 = 40.

Step 5: test patterns. Pattern index n from 0 to 15 flips this set F_n of
positions:

===========  ===============================================
n            F_n
===========  ===============================================
0            none
1 to 5       {p0}, {p1}, {p2}, {p3}, {p4}
6 to 9       {p0,p1}, {p0,p2}, {p0,p3}, {p0,p4}
10 to 12     {p1,p2}, {p1,p3}, {p1,p4}
13, 14       {p2,p3}, {p2,p4}
15           {p3,p4}
===========  ===============================================

The test vector is z = y with the positions of F_n inverted. Its syndromes
are those of y plus ``alpha^(i*(126-p))`` for each p in F_n with p < 127. A
flip of position 127 changes no syndrome, and because the candidate's
parity bit is recomputed below, it has no effect on the candidate at all.

Step 6: algebraic decoding. From the syndromes of z (only those the code
uses), find the error set E, a set of positions in 0 to 126, or fail.

t = 1:

* S1 = 0: E is empty.
* otherwise: E = {position of S1}.

t = 2:

* S1 = 0 and S3 = 0: E is empty.
* S1 = 0 and S3 != 0: fail.
* S1 != 0 and S1^3 = S3: E = {position of S1}.
* otherwise: the locator is z^2 + s1 z + s2 with s1 = S1 and
  s2 = (S1^3 + S3) / S1. E is the positions of its two roots when it has
  two distinct roots in GF(2^7). Otherwise fail.

t = 3, with Delta = S1^3 + S3:

* S1 = S3 = S5 = 0: E is empty.
* Delta = 0, S1 != 0 and S5 = S1^5: E = {position of S1}.
* Delta = 0 in any other case: fail. This covers S1 = S3 = 0 with S5 != 0,
  and S1^3 = S3 with S5 != S1^5.
* Delta != 0: s1 = S1, s2 = (S1^2 S3 + S5) / Delta,
  s3 = Delta + S1 s2.

  * s3 != 0: the locator is z^3 + s1 z^2 + s2 z + s3. E is the positions of
    its three roots when it has three distinct roots in GF(2^7). Otherwise
    fail.
  * s3 = 0 and s2 != 0: the locator is z^2 + s1 z + s2. E is the positions
    of its two roots when it has two distinct roots. Otherwise fail.
  * s3 = 0 and s2 = 0: fail.

A root of these locators is an error locator X itself (the locator is monic
in z, not in 1/z). A root is never zero, because the constant term is
nonzero, so every root maps to a position in 0 to 126. The pattern also
fails when any position of E is shortened (below s). A pattern that does not
fail gives a *candidate*.

These are the rules that a correct root finder gives. The RTL finds the
roots with tables instead of a search, and any method that finds the same
roots gives the same candidates. Every accepted locator is consistent with
all the syndromes of the code, so a candidate is always a codeword.

Step 7: candidate. The candidate c of pattern n is z with the positions of
E inverted (a position both flipped and located returns to its y value), and
c_127 set to the XOR of c_0 to c_126. Its *metric* is

  M = sum of ``|R'_j|`` over the positions j in 0..127 where c_j != y_j.

The metric is at most 6 * VMAX and is held in Q+3 bits.

Step 8: decision and competitors. Two candidates are the same codeword when
their bits are equal. Among the distinct codewords, each taken with its
lowest pattern index, the *decision* d is the one with the smallest metric,
ties going to the lower pattern index. The *competitors* c1, c2, c3 are the
next distinct codewords in the same order (metric, then pattern index). There
may be fewer than three. Only the first three count, so a codeword ranked
fifth or later is never used.

Step 9: soft output. With a decision, for each position j:

* if some competitor differs from d at position j, take the first such
  competitor in the order c1, c2, c3, with metric M_c, and
  W_j = (M_c - M_d) * pm(d_j) - R'_j;
* otherwise W_j = beta[h] * pm(d_j).

M_c - M_d is never negative and at most 6 * VMAX, so ``|W_j|`` is at most
7 * VMAX. W is held in Q+5 bits and never saturated.

Step 10: no candidate. When all 16 patterns fail, D = y, W_j = 0 at every
position, and the word is not a codeword.

Write-back
----------

For every position j of a decoded, skipped or failed word:

* D_j = d_j for a decoded word, and y_j for a skipped or failed word.
* V_j = pm_sign(W_j) * min(VMAX, (A(h) * ``|W_j|`` + 64) >> 7), which is
  the magnitude A(h) * ``|W_j|`` / 128 rounded half up, saturated to VMAX,
  with the sign of W_j (V_j = 0 when W_j = 0). A(h) is the effective
  coefficient of half-iteration h, given under `Effective coefficient`_.
  For a profile with ADAPT clear it is 8 * alpha[a], and the rule is then
  the same as (alpha[a] * ``|W_j|`` + 8) >> 4. For example, alpha[a] = 8
  (A = 64) and W_j = -13 give V_j = -((832 + 64) >> 7) = -7.
* At a shortened position (j < s, and every position of a wholly shortened
  word), V_j = 0 and D_j = 0 whatever the rules above give.
* R_j is never changed.

A skipped word's W_j is beta[h] * pm(y_j), so its V_j is
pm(y_j) * min(VMAX, (A(h) * beta[h] + 64) >> 7) at every unshortened
position.

The word's *changed* flag is set when any D_j differs from the D it read.
The word is a *codeword* when it was skipped or decoded (it had at least one
candidate), and not a codeword when it had no candidate.

Effective coefficient
---------------------

A(h) is an integer from 0 to 255 in units of 1/128. With ADAPT clear it is
8 * alpha[a] in every half-iteration, so the alpha table scales W directly.
With ADAPT set the alpha table is read in normalized units, and A(h) scales
W by the measured ratio of the channel's mean reliability to the
extrinsic's mean reliability, as in the normalization of "Near-Optimum
Decoding of Product Codes: Block Turbo Codes" (Pyndiah).

Three sums are taken. S_R is a frame's and the other two a half-iteration's.

* S_R is the sum of the sample magnitudes (``|R|``) of the samples that
  ingress accepted for the frame, that is the first (128 - s_r) * (128 - s_c)
  samples received before TLAST. Erasures after an early TLAST count zero,
  samples dropped after the expected length are not counted, and shortened
  positions are not samples. S_R is at most 16,384 * RMAX and is held in
  Q+13 bits.
* N_B(h) counts unshortened positions of half-iteration h whose W is a beta
  value: every unshortened position of a skipped word that is not wholly
  shortened, and every unshortened position of a decoded word where no
  competitor differs from the decision. It is at most 16,384.
* S_C(h) is the sum of ``|W_j|`` over the other unshortened positions of
  decoded words, those whose W comes from a competitor metric. It is held in
  Q+18 bits.

Words with no candidate and wholly shortened words add nothing to N_B or
S_C. With ADAPT set,

* A(1) = 8 * alpha[2];
* for h of 2 or more, E(h) = S_C(h-1) + N_B(h-1) * beta[h], and
  A(h) = 8 * alpha[a] when E(h) = 0, otherwise
  A(h) = min(255, floor(8 * alpha[a] * S_R / E(h))).

E(h) estimates the sum of ``|W_j|`` that half-iteration h will produce over
the same positions. Its beta part uses the beta of half-iteration h itself,
because the beta table ramps from pass to pass and most positions carry beta
once decoding is under way. Only the competitor part and the split between
the two come from half-iteration h-1. A(h) is fixed before half-iteration h
writes its first V, so its own W cannot be used.

For example, take Q = 5, code (128,106) with no shortening, and a frame
whose 16,384 accepted samples have ``|R|`` = 8 each, so S_R = 131,072.
Half-iteration 1 ends with N_B(1) = 10,000 and S_C(1) = 60,000. With
beta[2] = 8 and alpha[3] = 5, E(2) = 60,000 + 10,000 * 8 = 140,000 and
A(2) = floor(8 * 5 * 131,072 / 140,000) = floor(37.45) = 37. A competitor
position with W_j = -13 then gets V_j = -((37 * 13 + 64) >> 7) = -4, and a
skipped word at beta[2] = 8 gets magnitude (37 * 8 + 64) >> 7 = 2 where the
table rule (A = 40) gives 3.

The skip rule and the exported values use R + V as before, so they follow
A. An exported frame's R'_out carries A of its last half-iteration.

Stopping, limits and status
---------------------------

For a half-iteration h of a frame, ``cw(h)`` is true when every one of its
128 words was a codeword, and ``chg(h)`` is true when any word's changed flag
was set. After half-iteration h, for h of 2 or more, the frame has
*converged* when

  cw(h-1) and cw(h) and not chg(h-1) and not chg(h).

With early termination on, the frame stops after the first half-iteration at
which it has converged. Otherwise, or when it never converges, it stops
after half-iteration 2L. The status of the stopped frame, where h is its
last half-iteration, is:

==================  ========================================================
field               value
==================  ========================================================
HALF                h, 2 to 16
FAIL                not (cw(h-1) and cw(h) and not chg(h))
CORR                the number of matrix positions where the final D differs
                    from sign(R), 0 to 16,384
==================  ========================================================

A clear FAIL means that the last two passes prove the final D to be a
product codeword. The pass before the last made its words codewords, and
the last pass confirmed its own words without changing a bit. This is
weaker than the stopping rule, so a frame run to its limit whose last pass
changed nothing is not reported as failed. A converged frame always has
FAIL clear. The layout of the status word and its LENERR and PROF fields are
given with the output stream in the interface chapter.

Exported values
---------------

A frame whose profile has EXPORT set sends out, for every information
position (rows s_r to k-1 by columns s_c to k-1), its final decision D and

  R'_out = sat_VMAX(R + V)

where R and V are the values that the frame store holds for the position
when the frame stops. V is the one written by the frame's last
half-iteration h, scaled by A(h), which is 8 * ``alpha[h+1]``
(``alpha[16]`` at h = 16) with ADAPT clear, so
R'_out is exactly the R' that half-iteration h+1 would have read at an
unshortened position. This holds for decoded, skipped and failed words
alike. A word with no candidate wrote V = 0, so its positions export R.

For example, a profile with L = 4 and early termination off stops at h = 8,
so its exported values carry ``alpha[9]``. With the reset tables that is
15/16. If software sets ``alpha[9]`` to 0, every exported value is R, and
the sign of R'_out then opposes D at every position that the decoder
corrected.

Three-dimensional code
----------------------

Code 3 is the product of three short codes instead of two long ones. It fills
the same 16,384 samples as a square frame and runs the same word rules, with
smaller words and three passes an iteration.

Components. X and Y use the extended BCH(32,26,4) code over GF(2^5) built on
x^5 + x^2 + 1, and Z uses the extended BCH(16,11,4) code over GF(2^4) built on
x^4 + x + 1. Both have t = 1, and each generator is the field polynomial
itself, the minimal polynomial of alpha. In a word of length n (32 or 16),
position j from 0 to n-2 holds the coefficient of x^(n-2-j), position n-1 is
the overall even parity, the locator of position j is alpha^(n-2-j), and

  S1 = sum over j in 0..n-2 of y_j * alpha^(n-2-j).

A word is a codeword when S1 = 0 and its parity is even. S3 and S5 are not
used.

Cube. Sample (x, y, z) has x and y from 0 to 31 and z from 0 to 15. The
information sits at x < 26, y < 26 and z < 11, so a frame carries
26 x 26 x 11 = 7,436 information bits at rate 0.454, and the minimum distance
is 4^3 = 64. An X-line is the 32 samples x = 0 to 31 at one (y, z), a Y-line
the 32 samples y = 0 to 31 at one (x, z), and a Z-line the 16 samples z = 0 to
15 at one (x, y). The position of a sample in its line is its x, y or z.

Shortening. The SCOL field gives s_x and the SROW field s_y, each 0 to 12. The
sample (x, y, z) is shortened when x < s_x or y < s_y, and a shortened sample
is a known zero exactly as in the square code. An X-line has shortening s_x and
a Y-line s_y. Z-lines are never shortened. An X-line with y < s_y, a Y-line
with x < s_x and a Z-line with x < s_x or y < s_y are wholly shortened.

Passes. An iteration is an X pass, a Y pass and a Z pass, so pass h (1 to 3L,
with L at most 5) decodes the X-lines when h mod 3 = 1, the Y-lines when
h mod 3 = 2 and the Z-lines when h mod 3 = 0. Pass h takes the place of
half-iteration h everywhere above: it uses beta[h], writes V with A(h) formed
from alpha[h+1], and its sums S_C(h) and N_B(h) feed A(h+1) with ADAPT set. A
skipped Z-line counts 16 positions in N_B, a skipped X-line 32 - s_x and a
skipped Y-line 32 - s_y. Every line of a pass reads only its own samples, so
the order of lines within a pass does not matter.

Decoding a line. Steps 1 to 10 apply with n in place of 128. The five least
reliable positions are taken from s to n-1, and flipping position n-1 changes
the parity only. With t = 1 the algebraic step is the t = 1 rule above in the
small field. S1 = 0 gives no error, and S1 != 0 gives the error position
j = n-2-log(S1), which always exists because every nonzero element is a power
of alpha. The pattern fails when j < s. The candidate then gets position n-1
set for even parity, and select, the soft output and write-back are unchanged.

For example, take an X-line with s_x = 0, beta[h] = 14 and A(h) = 64, whose
R' is +8 except at positions 7 (-2), 11 (-6), 20 (+3), 31 (+4) and 2 (+5). The
sent line was all zeros and y has two errors, at 7 and 11, so its parity is
even. S1 = alpha^23 + alpha^19 = 15 XOR 6 = 9 = alpha^29, and the least
reliable positions are 7, 20, 31, 2 and 11.

* Pattern 0 locates j = 30 - 29 = 1. Its candidate has ones at 1, 7, 11 and
  the parity position 31, metric 8 + 4 = 12.
* Pattern 1 flips 7, which leaves S1 = alpha^19 and locates 11. The candidate
  is all zeros, metric 2 + 6 = 8.
* Pattern 2 flips 20 and locates 9 (metric 11), and pattern 4 flips 2 and
  locates 15 (metric 13).

The decision is the all-zero line of pattern 1, and the competitors are
patterns 2, 0 and 4. Position 7 gets W = (11 - 8) + 2 = 5 from pattern 2 and
V = 3, position 1 gets W = (12 - 8) - 8 = -4 from pattern 0, and the 24
positions that no competitor touches get W = 14 and V = 7. The reference
model gives exactly these values.

Stopping and failure. cw(h) and chg(h) are taken over the lines of pass h.
After pass h, for h of 3 or more, the frame has converged when

  cw(h-2) and cw(h-1) and cw(h) and not chg(h-2) and not chg(h-1) and not chg(h).

That is one X, Y and Z pass without a change, so the lines of every direction
are codewords and the frame is a product codeword. With early termination on a
frame therefore runs at least 3 passes. A frame that stops at its limit,
h = 3L, has

  FAIL = not (cw(h-2) and cw(h-1) and cw(h) and not chg(h-1) and not chg(h)).

The square code's two-pass test is not enough here. Suppose that the last Y
pass moves four Y-lines at one x to other Y codewords that differ in the same
four rows, and that these four lines sit at the four z of a weight-4 Z
codeword. The 16 bits that changed form a grid that is a Y codeword in every
plane and a Z codeword along every line, so every Y-line and every Z-line is a
codeword, and the Z pass after it changes nothing. But each of the 16 X-lines
through the grid has one bit flipped, so it has odd parity. The three-pass
test sees the change in the Y pass and reports the frame as failed. A frame
stopped by early termination has FAIL clear.

Status. HALF counts passes, 3 to 15, because even early termination needs
three. CORR counts the samples of the whole cube whose final D differs from
sign(R).

Order of samples. The input is sent plane by plane (z = 0 to 15), row by row
(y = s_y to 31) with x from s_x to 31 fastest, so a frame has
(32 - s_x)(32 - s_y) x 16 samples, and the length rules of the square code
apply to that count. The output, hard or exported, holds the information
samples z = 0 to 10, y = s_y to 25 and x = s_x to 25 in the same order. An
exported value is R'_out = sat_VMAX(R + V) as above, scaled by alpha[h+1] of
the stopping pass h (alpha[4] to alpha[3L+1]).
