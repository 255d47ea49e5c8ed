Interface
=========

``ekt_top`` has one clock and one synchronous reset. The decoder takes
frames of soft samples on an AXI4-Stream input of 32 samples a beat and
delivers the information bits on a 32-bit AXI4-Stream output, or, for the
frames of a profile with EXPORT set, the final decisions and reliabilities on
a 256-bit soft output stream. The encoder
has its own pair of streams, and an APB4 slave holds the registers, among
them the profiles that both directions share. A profile selects one of three
square product codes or the three-dimensional code described in its own
section below. Q is the sample width, set by the
LLR_WIDTH parameter. The parameters and their ranges are listed in the
design chapter, and the CONFIG register reports them. The number rules of
the decoding itself are in the decoding algorithm chapter.

The tile size MPAR is 2, 4, 8 (the default) or 16. A block built with
MPAR = 16 decodes about three times as fast, and its streams are wider to
carry that rate: 128 samples a beat in, 64 bits a beat out and 64 positions
a beat on the soft output stream, and 64 information bits in and 128 coded
bits out on the encoder's streams. The registers and the rules of every
stream are the same at every MPAR.

Ports
-----

==================  ====  =============  =====================================================
port                dir   width          meaning
==================  ====  =============  =====================================================
clk                 in    1              the only clock
rst_n               in    1              synchronous reset, active low
test_en             in    1              forces the lane clock gates open (scan and test).
                                         Results are the same whether it is high or low.
                                         It must change only while ``rst_n`` is low.
s_axis_tvalid       in    1              decoder input stream
s_axis_tready       out   1
s_axis_tdata        in    S x Q          S samples, sample n in bits [nQ+Q-1 : nQ]
s_axis_tlast        in    1              last beat of a frame
s_axis_tuser        in    3              profile number, read on the first beat only
m_axis_tvalid       out   1              decoder output stream
m_axis_tready       in    1
m_axis_tdata        out   B              B information bits, bit n is the n-th bit
m_axis_tlast        out   1              last beat of a frame
m_axis_tuser        out   32             frame status on the TLAST beat, zero on other beats
m_soft_axis_tvalid  out   1              soft output stream
m_soft_axis_tready  in    1
m_soft_axis_tdata   out   8 x P          P positions, position n in bits [8n+7 : 8n]
m_soft_axis_tlast   out   1              last beat of a frame
m_soft_axis_tuser   out   32             frame status on the TLAST beat, zero on other beats
s_apb_psel          in    1              APB4 slave
s_apb_penable       in    1
s_apb_pwrite        in    1
s_apb_paddr         in    12             byte address, bits 1:0 ignored
s_apb_pwdata        in    32
s_apb_pstrb         in    4
s_apb_pprot         in    3              ignored
s_apb_pready        out   1
s_apb_prdata        out   32
s_apb_pslverr       out   1
irq                 out   1              level interrupt
s_enc_axis_tvalid   in    1              encoder input stream
s_enc_axis_tready   out   1
s_enc_axis_tdata    in    I              I information bits, bit n is the n-th bit
s_enc_axis_tlast    in    1              last beat of a frame
s_enc_axis_tuser    in    3              profile number, read on the first beat only
m_enc_axis_tvalid   out   1              encoder output stream
m_enc_axis_tready   in    1
m_enc_axis_tdata    out   C              C coded bits, bit n is the n-th coded bit
m_enc_axis_tlast    out   1              last beat of a frame
m_enc_axis_tuser    out   1              length error on the TLAST beat, zero on other beats
==================  ====  =============  =====================================================

S, B and P are the beat sizes of the decoder's streams, and I and C those of
the encoder's.

=======  ==============  ============  =============  ========  ========
MPAR     S (samples)     B (bits)      P (positions)  I (bits)  C (bits)
=======  ==============  ============  =============  ========  ========
2, 4, 8  32              32            32             32        32
16       128             64            64             64        128
=======  ==============  ============  =============  ========  ========

Input stream
------------

A frame is the transmitted region of its matrix, rows s_r to 127 by columns
s_c to 127, sent row by row and packed S samples to a beat with no gap at
row ends. Sample 0 of the first beat is position (s_r, s_c). A sample is Q
bits in sign-magnitude form. Bit Q-1 is the sign, 1 for a received bit 1,
and bits Q-2 to 0 are the magnitude. The frame expects
N = (128 - s_r)(128 - s_c) samples in E = ceil(N / S) beats, and the
samples of the last beat past N are ignored. For example, a frame without
shortening is 512 beats, and one with s_r = s_c = 48 has 6,400 samples in
200 beats. At MPAR = 16 the same frames are 128 and 50 beats.

The first beat after reset or after a TLAST beat is the frame's first beat,
and its TUSER names the profile (0 to 7). The frame uses the profile's
active copy as it stands in the cycle in which its first beat is accepted.

Length errors:

* TLAST on beat b < E. The samples of beats 1 to b are used, and every later
  transmitted position becomes an erasure. TLAST on the first beat is such a
  case.
* No TLAST on beat E. The beats after beat E, up to and including the next
  TLAST beat, are accepted and dropped.

In both cases the frame is decoded and delivered with LENERR set in its
status. A frame of exactly E beats with TLAST on beat E has LENERR clear.

TREADY is low while ``rst_n`` is low, and low at a first beat whenever no
enabled engine has a free slot. Apart from these cases it can be low on any
beat.

A first beat goes to the enabled engine with a free slot that holds the
fewest frames, counted from the slot states of the cycle before. Ties go
round robin from the engine after the one that took the previous first beat
(engine 0 after reset).

Output stream
-------------

Each frame gives (k - s_r)(k - s_c) information bits, the final D over rows
s_r to k-1 and columns s_c to k-1, row by row, packed B to a beat from bit
0 with no gap at row ends. Bits of the last beat past the end are zero. For
example, the (128,106) code without shortening gives 11,236 bits in 352
beats, and the last beat carries 4 of them. At MPAR = 16 the same frame is
176 beats, and the last carries 36 bits. Frames of a profile with EXPORT
set leave on the soft output stream instead, as described below.

The status word on TUSER of the TLAST beat has these fields. HALF, CORR and
FAIL are defined under "Stopping, limits and status" in the decoding
algorithm chapter.

======  ======  ==============================================================
bits    field   meaning
======  ======  ==============================================================
4:0     HALF    half-iterations run (passes for a 3D frame)
19:5    CORR    corrected bits
20      FAIL    failure
21      LENERR  the input frame had a length error
24:22   PROF    the profile number the frame named
31:25   -       zero
======  ======  ==============================================================

Soft output stream
------------------

A frame whose profile copy has EXPORT set leaves on ``m_soft_axis`` and
sends nothing on ``m_axis``. It gives the same (k - s_r)(k - s_c)
information positions in the same order as the output stream, one byte a
position, packed P positions to a beat from byte 0 (bits 7:0) with no gap
at row ends. Bytes of the last beat past the end are zero. The (128,120)
code without shortening, the largest output, gives 14,400 positions in 450
beats, and the unshortened (128,106) code 11,236 positions in 352 beats.
At MPAR = 16 they are 225 and 176 beats, so an unshortened square frame
there takes 128 beats in and 176 (code 0) to 225 (code 2) beats out on
either output stream.

The byte of a position holds the final decision and the final a-posteriori
value R'_out of the position, which the decoding algorithm chapter defines
under "Exported values". The layout does not depend on LLR_WIDTH.

======  ======  ==============================================================
bits    field   meaning
======  ======  ==============================================================
5:0     MAG     ``|R'_out|``, 0 to VMAX (bits above bit Q-1 are zero)
6       SIGN    1 when R'_out is negative, the sign convention of an input
                sample (a received bit 1), and 0 when R'_out is zero or more
7       D       the final decision, the bit that the output stream would send
======  ======  ==============================================================

SIGN and D can differ, because a decision need not agree with the value that
the next half-iteration would have read. TUSER carries the status word of
the output stream on the TLAST beat and is zero on every other beat.

R'_out is scaled by the coefficient A(h) of the frame's last half-iteration
h. With ADAPT clear, A(h) is 8 * ``alpha[a]`` of the frame's profile copy,
where a = h + 1, and a = 16 at h = 16. With early termination off a frame of limit
L stops at h = 2L, so only ``alpha[2L+1]`` (``alpha[16]`` at L = 8) scales
its exported values. With early termination on it can stop at any h from 2
to 2L, so every one of ``alpha[3]`` to ``alpha[2L+1]`` can. Software that
exports a profile must set these alphas for that purpose. A zero there
exports R'_out = R, the channel value, for every position of a frame that
stops at that point. With ADAPT set, A(h) also carries the frame's own
measured ratio, and the scale of R'_out changes from frame to frame, but a
zero ``alpha[a]`` still gives A(h) = 0 and R'_out = R.

Output order
------------

Frames leave in the order their first beats were accepted, over both output
streams together and whatever order they finish decoding in. A frame has
left when its TLAST beat is accepted. The beats of a frame are offered only
after the TLAST beat of the frame before it has been accepted, on either
stream. So a stalled ``m_soft_axis`` holds back the hard frames behind an
exported frame, and a stalled ``m_axis`` holds back the exported frames
behind a hard frame. In every cycle at most one of ``m_axis_tvalid`` and
``m_soft_axis_tvalid`` is high, and so at most one TLAST beat is accepted.
On both streams a beat that has been offered stays offered, unchanged, until
it is accepted.

Registers
---------

Every register is 32 bits wide at a word address. The slave has no wait
states, and PREADY is high except while ``rst_n`` is low. A transfer
completes in its access phase, the cycle in which PSEL, PENABLE and PREADY
are high. A read returns the register as it stands in that cycle, so it does
not see an event of the same cycle, and a write takes effect from the next
cycle. Reads have no side effects. Bits that the tables below do not list
read zero and ignore writes.

PSLVERR is high in the access phase, and the write changes nothing, for:

* an address that no register below has, such as 0x038, 0x080 or offset
  0x28 of a profile
* a write to a read-only register, or a write with any PSTRB bit low
* a write to a profile register with a field out of the range given below
* a write that would leave the staging copy of a profile with CODE = 3 and
  either L over 5 or SROW or SCOL over 12, as described under
  "Three-dimensional code" below

A read with PSLVERR returns zero. A read of a write-only register returns
zero without PSLVERR.

==========  =============  ======  ====================================================
address     name           access  contents
==========  =============  ======  ====================================================
0x000       ID             RO      0x454B5401
0x004       CONFIG         RO      [3:0] NENG, [12] and [7:4] MPAR, [11:8] LLR_WIDTH
0x008       ENGINE_EN      RW      [NENG-1:0] engine enable mask, reset all ones
0x00C       COMMIT         WO      [7:0] bit p set commits profile p
0x010       IRQ_STATUS     W1C     [0] FRAME, [1] FAIL, [2] LENERR, reset 0
0x014       IRQ_ENABLE     RW      [2:0] enable of each IRQ_STATUS bit, reset 0
0x018       STATUS         RO      [NENG-1:0] engine decoding, [8] ingress in a
                                   frame, [9] egress busy, as described below
0x01C       COUNT_CLEAR    WO      [0] set clears every counter and histogram bin
0x020       FRAMES         RO      frames delivered (TLAST beats accepted on either
                                   output stream)
0x024       FAILURES       RO      frames delivered with FAIL
0x028       LENERRS        RO      frames delivered with LENERR
0x02C       SKIP_ROWS      RO      row decodes skipped, wholly shortened rows included
0x030       SKIP_COLS      RO      column decodes skipped, wholly shortened columns
                                   included
0x034       SKIP_Z         RO      Z-line decodes skipped, wholly shortened Z-lines
                                   included
0x040+4n    HIST[n]        RO      frames delivered with HALF = n + 1, n = 0 to 15
0x100+64p   PROF[p].CTRL   RW      profile p, p = 0 to 7, fields below
0x104+64p   PROF[p].SHORT  RW
0x108+64p   PROF[p].ALPHA  RW      four registers, alpha[4i+1] to alpha[4i+4] at +4i
0x118+64p   PROF[p].BETA   RW      four registers, beta[4i+1] to beta[4i+4] at +4i
==========  =============  ======  ====================================================

CONFIG holds MPAR as a 5-bit value whose high bit is bit 12, so
MPAR = 16 x CONFIG[12] + CONFIG[7:4]. At MPAR 2, 4 and 8 bit 12 is clear and
bits 7:4 hold MPAR, and at MPAR = 16 bits 7:4 read zero with bit 12 set. For
example, a block with NENG = 4 and LLR_WIDTH = 5 reads 0x00000584 at
MPAR = 8 and 0x00001504 at MPAR = 16.

Every counter and histogram bin is 32 bits, resets to 0 and stops at
2^32 - 1. HIST[0] stays zero, because a frame runs at least two
half-iterations and a 3D frame at least three passes. SKIP_ROWS, SKIP_COLS
and SKIP_Z count the skipped words of every engine and every half-iteration
or pass, and skips of several engines in one cycle all count. Skips are
counted as the words are decoded, so every skip of a frame is in the counters
from the cycle after the frame's TLAST beat is accepted on ``m_axis`` or
``m_soft_axis``. The skipped X-lines of a 3D frame count in SKIP_ROWS, its
Y-lines in SKIP_COLS and its Z-lines in SKIP_Z, which square frames leave
unchanged.

The STATUS bits show the state in the access cycle:

* Bit e is set while engine e is decoding a frame, from taking it from its
  slot to marking it done.
* Bit 8 is set from the cycle after a first beat without TLAST is accepted
  up to and including the cycle in which the frame's TLAST beat is accepted.
* Bit 9 is set while egress holds a frame or has output beats waiting on
  either stream, so it is set in every cycle in which ``m_axis_tvalid`` or
  ``m_soft_axis_tvalid`` is high. With no frame left in flight, bit 9 is
  clear from the cycle after the last TLAST beat is accepted.

A TLAST beat accepted on either output stream sets FRAME in IRQ_STATUS, and
also FAIL or LENERR when the frame's status has them set. FAILURES,
LENERRS and the histogram count such beats in the same way. ``irq`` comes from a
register and equals, in every cycle, the OR of the bits set in both
IRQ_STATUS and IRQ_ENABLE as they read in that cycle. It therefore rises in
the cycle after the TLAST beat that sets an enabled cause, and falls in the
cycle after the write that clears the last such cause or its enable.

PROF[p].CTRL, where VMAX is as defined under "Symbols" in the decoding
algorithm chapter:

======  ======  ========  ==================================================
bits    field   reset     values
======  ======  ========  ==================================================
1:0     CODE    0         0 (128,106), 1 (128,113), 2 (128,120), 3 the 3D code
10:8    LIMIT   3         iteration limit L minus 1, so L is 1 to 8 (1 to 5
                          with CODE = 3)
16      ET      1         early termination on
17      EXPORT  0         the profile's frames leave on ``m_soft_axis``
18      ADAPT   0         the profile's frames scale W by an adaptive coefficient
29:24   THR     VMAX      skip threshold, 0 to VMAX, larger values rejected
======  ======  ========  ==================================================

PROF[p].SHORT:

======  ======  ======  ======================================
bits    field   reset   values
======  ======  ======  ======================================
5:0     SROW    0       s_r, 0 to 48, larger values rejected (s_y
                        with CODE = 3, 0 to 12)
21:16   SCOL    0       s_c, 0 to 48, larger values rejected (s_x
                        with CODE = 3, 0 to 12)
======  ======  ======  ======================================

PROF[p].ALPHA i holds alpha[4i+1] in bits 4:0, alpha[4i+2] in bits 12:8,
alpha[4i+3] in bits 20:16 and alpha[4i+4] in bits 28:24, each 0 to 16 with
larger values rejected. PROF[p].BETA i holds beta[4i+1] to beta[4i+4] in the
same bytes, in bits 6:0 of each, each 0 to 2^(Q+1) - 1 with larger values
rejected. A write with one field out of range is rejected whole. The reset
tables, for h = 1 to 16, are

=====  ==  ==  ==  ==  ==  ==  ==  ==  ====================
h      1   2   3   4   5   6   7   8   9 to 16
=====  ==  ==  ==  ==  ==  ==  ==  ==  ====================
alpha  0   4   6   8   10  12  13  14  15
beta   B1  B2  B3  B4  B5  B6  B7  B8  B8
=====  ==  ==  ==  ==  ==  ==  ==  ==  ====================

where B1 to B8 are 3, 5, 7, 9, 11, 13, 14, 15 scaled by 2^(Q-4) (so 6, 10,
..., 30 at Q = 5). Every profile resets to these tables, with CODE 0, no
shortening, LIMIT 3 (four iterations), ET on, EXPORT off, ADAPT off and
THR = VMAX (no skipping).

With ADAPT clear, half-iteration h scales the extrinsic W by ``alpha[a]``
sixteenths (a = h + 1), exactly as the table gives it. With ADAPT set, the
decoder also multiplies it by the ratio of the frame's mean input
reliability to the mean extrinsic reliability it measures, so the alpha
table is then read in normalized units, where 16 stands for 1. For example,
the published schedule 0, 0.2, 0.3, 0.5, 0.7, 0.9, 1, 1 is written as 0, 3,
5, 8, 11, 14, 16, 16 (and 16 for h = 9 to 16). The rule for the coefficient,
A(h), is given under "Effective coefficient" in the decoding algorithm
chapter. Its statistics come from the frame itself, so after a length error
only the samples used count (an erasure counts zero). ADAPT leaves beta and
the skip threshold as they are, and the encoder ignores it.

Reads of a profile register return its staging value, and frames never use
the staging registers. A COMMIT write copies the staging registers of every
profile whose bit is set into its active copy, and frames whose first beat
is accepted from the next cycle on use the new copy.

Three-dimensional code
----------------------

CODE = 3 selects a three-dimensional product code. Its frame is a cube of
32 x 32 x 16 samples (x, y, z), so it fills the slot of a square frame. The
lines in X (fixed y and z) and in Y (fixed x and z) are words of the extended
BCH(32,26) code, and the lines in Z (fixed x and y) are words of the extended
BCH(16,11) code. Every component corrects one error. The information sits at
x and y below 26 and z below 11, which gives 7,436 information bits in a
cube of 16,384.

In a line of length n (32 or 16), position j from 0 to n-2 holds the
coefficient of x^(n-2-j), and the polynomial of these positions is a multiple
of the generator, x^5 + x^2 + 1 for X and Y and x^4 + x + 1 for Z.
Position n-1 makes the line's parity even. The position of a sample within
an X-line is x, within a Y-line y and within a Z-line z.

Profile. With CODE = 3 the SCOL field is s_x, which shortens the positions
x below s_x of every X-line, and SROW is s_y, which shortens the rows y
below s_y of every plane. Both are 0 to 12, and Z is never shortened. L is 1
to 5. The alpha, beta and skip threshold fields keep their meaning, with
half-iteration h read as pass h.

Each write is checked against the whole staging copy that it would leave. A
write of CTRL with CODE = 3 and LIMIT over 4 is rejected, and so is one with
CODE = 3 while the staged SROW or SCOL is over 12. A write of SHORT with
SROW or SCOL over 12 is rejected while the staged CODE is 3. The staged
value of the other register is used, never the active one. A rejected write
returns PSLVERR and changes neither register. So software that turns a
square profile with long shortening into a 3D one writes SHORT first and
then CTRL, and one that turns a 3D profile back into a square one with long
shortening writes CTRL first. For example, with SROW = SCOL = 40 staged, a
write of CTRL with CODE = 3 is rejected, while a write of SHORT with 12 and
12 followed by that CTRL write is accepted. Writes to other profiles never
affect the check, and a COMMIT copies the staging registers as they are.

Input. A 3D frame is sent plane by plane (z = 0 to 15), row by row within a
plane (y = s_y to 31) and x fastest (x = s_x to 31), packed S samples a
beat with no gap at row or plane ends. It expects
N = (32 - s_x)(32 - s_y) x 16 samples in E = ceil(N / S) beats, and the
length-error rules of the input stream apply unchanged. For example, an
unshortened 3D frame is 512 beats, and one with s_x = s_y = 12 has 6,400
samples in 200 beats (128 and 50 beats at MPAR = 16). At MPAR = 16 a beat
of a 3D frame can hold samples of up to eight rows, and the decoder may take
it at 32 samples a cycle, so TREADY can be low for three cycles of every
beat. The engines decode 3D frames far more slowly than that.

Output. The information bits leave in the same order, planes z = 0 to 10,
rows y = s_y to 25 and x = s_x to 25 fastest, packed B to a beat as for a
square frame. A frame gives (26 - s_x)(26 - s_y) x 11 bits, or as many
bytes on the soft output stream when its profile has EXPORT set. An
unshortened 3D frame gives 7,436 bits in 233 beats, the last carrying 12 of
them, and one with s_x = s_y = 12 gives 2,156 bits in 68 beats (117 and 34
beats at MPAR = 16). The encoder
takes a 3D frame's information bits in this output order and sends the
coded cube in the input order above, with the length-error rules of a
square frame.

Status. An iteration of a 3D frame is three passes, X, Y and then Z, so
pass h is an X pass when h mod 3 = 1, a Y pass when h mod 3 = 2 and a Z pass
when h mod 3 = 0. HALF counts passes, 1 to 3L, and HIST[n] counts frames with
HALF = n + 1 in the same way. With early termination off a frame stops at
3L, and with it on it runs at least 3 passes. CORR counts the corrected bits
over the whole cube, all 16,384 positions. The decoding algorithm chapter
gives the stopping rule and FAIL of a 3D frame.

Exported values. Pass h writes V with ``alpha[h+1]``, so R'_out of an
exported 3D frame that stops after pass h is scaled by ``alpha[h+1]`` (by
A(h) with ADAPT set). With early termination off only ``alpha[3L+1]``
scales it, and with it on every one of ``alpha[4]`` to ``alpha[3L+1]`` can.
Software that exports a 3D profile must set these alphas for that purpose.

Skips. The skip rule and threshold are those of the square code, applied to
the X-, Y- and Z-lines. A pass has 512 X-lines, 512 Y-lines or 1,024
Z-lines. A Y-line at x below s_x, an X-line at y below s_y and a Z-line at
either are shortened throughout and always skipped, and they count in
SKIP_COLS, SKIP_ROWS and SKIP_Z as any other skip.

Register header
---------------

The C header ``include/ekt_regs.h`` gives every address, field position and
width, range and reset value of this chapter as a macro, and the register
header test compares each with this chapter and with the RTL. Addresses are
``EKT_REG_*`` (``EKT_REG_PROF_CTRL(p)`` and the like for the profiles),
fields ``*_LSB`` and ``*_W``, and reset values ``*_RESET``. The 3D code and
MPAR = 16 add these macros.

===============================  =======  ========================================
macro                            value    meaning
===============================  =======  ========================================
``EKT_REG_SKIP_Z``               0x034    address of SKIP_Z
``EKT_PROF_CODE_3D``             3        CODE of the 3D code
``EKT_PROF_3D_SHORT_MAX``        12       largest SROW and SCOL of a 3D profile
``EKT_PROF_3D_LIMIT_MAX``        5        largest L of a 3D profile (LIMIT field 4)
``EKT_CONFIG_MPAR_HIGH_LSB``     12       high bit of MPAR in CONFIG
``EKT_CONFIG_MPAR_HIGH_W``       1
``EKT_SOFT_BEAT_POSITIONS_M16``  64       P at MPAR = 16 (``EKT_SOFT_BEAT_POSITIONS``
                                          is 32, P at MPAR 2 to 8)
===============================  =======  ========================================

Meeting requests
----------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - requests that meet
     - outcome
   * - a COMMIT of profile p completes in the cycle in which a first beat
       naming p is accepted, on the decoder or the encoder input
     - the frame gets the old active copy
   * - a staging write or a commit of profile p while frames that named p
       are in flight
     - no effect on those frames, because each keeps the copy it took at its
       first beat
   * - a COMMIT that changes EXPORT of profile p while frames that named p
       are in flight
     - each frame leaves on the stream that its own copy selects, in
       acceptance order with the others
   * - a COMMIT that changes ADAPT of profile p while frames that named p
       are in flight
     - each frame is decoded with the ADAPT of its own copy, so the change
       takes effect from the next frame whose first beat names p after the
       commit
   * - the TLAST beat of a frame waits at the head on one stream, and both
       TREADYs rise in the same cycle while the next frame's first beat is
       already waiting
     - only the head beat is offered, so the TLAST beat is accepted in that
       cycle and the next frame's first beat is offered from the next cycle
       on. FRAMES and the interrupt causes count the frame once
   * - a register read in the cycle in which an event changes the register
       (a counter increment, an interrupt cause)
     - the read returns the value before the event
   * - a COUNT_CLEAR write in the cycle in which a counter or histogram bin
       increments
     - the clear wins, so the event is not counted
   * - a W1C write to IRQ_STATUS in the cycle in which a cause is set
     - the cause stays set, and the other bits written 1 are cleared
   * - an ENGINE_EN write that disables an engine holding frames, one still
       being received included
     - the engine finishes and delivers them, and gets no new frame while
       disabled
   * - an ENGINE_EN write that completes in cycle t, and first beats
     - a first beat accepted in cycle t can go to an engine that the new
       mask disables. One accepted in cycle t+1 can go to the engine chosen
       under the old mask only where the new mask enables it. With
       ENGINE_EN = 0, TREADY stays low at a first beat until an engine is
       enabled.

Reset
-----

There is one clock domain, so ``rst_n`` resets the whole block, and it must
be low for at least four cycles. A reset clears all control state. Every
slot becomes free, frames in flight in either direction are lost on every
output stream, the order FIFO and the output streams empty, and every
register takes its reset value. While ``rst_n`` is low, ``s_axis_tready``,
``s_enc_axis_tready``, PREADY, ``m_axis_tvalid``, ``m_soft_axis_tvalid`` and
``m_enc_axis_tvalid`` are low, and from the
first clock edge of the reset ``irq`` is low as well.

In the first cycle after ``rst_n`` rises, both inputs accept a first beat,
and a decoder or encoder frame started then uses the reset profile values.
An APB transfer that is in its setup phase in the last cycle of the reset,
or whose access phase the master holds through the reset (PREADY is low
then), completes in that first cycle with the effect of a transfer made
outside reset. A write is applied, and a read returns the register.

Encoder
-------

The encoder turns a frame of information bits into the coded frame that the
decoder's input expects, as hard bits. It shares only the profiles with the
decoder, so the two directions run at the same time without affecting each
other.

A frame on ``s_enc_axis`` carries the information bits in the order of the
decoder's output, rows s_r to k-1 by columns s_c to k-1, row by row, packed
I to a beat from bit 0 with no gap at row ends, so bit n of beat b (counted
from 1) is information bit I(b - 1) + n. The first beat after reset or
after a TLAST beat is the frame's first beat, and its TUSER names the
profile. The encoder takes the code and the shortening (CODE, SROW and SCOL)
of the profile's active copy as a decoder frame does, and uses no other
profile field. The frame expects N_i = (k - s_r)(k - s_c) bits in
E_i = ceil(N_i / I) beats, and the bits of the last beat past N_i are
ignored.

The coded frame on ``m_enc_axis`` is the transmitted region of the matrix,
rows s_r to 127 by columns s_c to 127, in the order of the decoder's input
samples, packed C to a beat from bit 0 with no gap at row ends. It has
N_c = (128 - s_r)(128 - s_c) bits in E_c = ceil(N_c / C) beats, and the
bits of the last beat past N_c are zero. C equals S at every MPAR, so coded
bit n of a beat becomes sample n of the decoder's input beat, and bit 1 maps
to a sample with sign 1.

================================  ==========  ==========  ===============  ===============
frame                             N_i         N_c         E_i, E_c         E_i, E_c
                                                          (MPAR 2, 4, 8)   (MPAR = 16)
================================  ==========  ==========  ===============  ===============
(128,106), no shortening          11,236      16,384      352, 512         176, 128
(128,113), no shortening          12,769      16,384      400, 512         200, 128
(128,120), no shortening          14,400      16,384      450, 512         225, 128
(128,106), s_r = s_c = 48         3,364       6,400       106, 200         53, 50
3D, no shortening                 7,436       16,384      233, 512         117, 128
3D, s_x = s_y = 12                2,156       6,400       68, 200          34, 50
================================  ==========  ==========  ===============  ===============

At MPAR = 16 the last input beat of an unshortened (128,106) frame carries
36 bits, and each coded beat of an unshortened square frame is exactly one
coded row. Rows of fewer than 64 information bits can end twice in one
input beat. With the (128,106) code and s_c = 48, for example, a row holds
58 information bits. Counting the frame's rows from 0, beat 1 holds all of
row 0 and 6 bits of row 1, and beat 10 holds the last 4 bits of row 9, all
58 of row 10 and 2 bits of row 11.

Information bit n is placed at row s_r + n div (k - s_c), column
s_c + n mod (k - s_c). Every row s_r to k-1 is then completed as a codeword
of the component code. Positions k to 126 hold the BCH checks, so that the
polynomial with coefficient c_j at x^(126-j) is a multiple of the generator
polynomial, and position 127 makes the row's parity even. Rows k to 127 are
the checks of the columns by the same rule, position i of a column being
row i. The shortened rows and columns are zeros and are not sent. The checks
on checks (rows and columns k to 127) are the same whether they are computed
from the rows or from the columns, because both codes are linear.

A 3D frame (CODE = 3) expects N_i = (26 - s_x)(26 - s_y) x 11 bits, and
information bit n is placed at x = s_x + n mod (26 - s_x), then y from s_y
and z from 0 in turn, as in the output order of a decoded 3D frame. Every
X-line of planes 0 to 10 at y = s_y to 25 is completed with the X code
(positions 26 to 30 are the checks of the polynomial with coefficient c_j at
x^(30-j) over GF(2^5) on x^5 + x^2 + 1, and position 31 makes the parity
even). Rows 26 to 31 of planes 0 to 10 are the Y checks of every column x
by the same rule, and planes 11 to 15 are the Z checks of every line (x, y)
over GF(2^4) on x^4 + x + 1, with plane 15 the parity. Every X-, Y- and
Z-line of the coded cube is then a codeword, because the codes are linear.
The coded frame is the cube in the decoder's input order, (32 - s_x)
(32 - s_y) x 16 bits, packed C to a beat as for a square frame. At
MPAR = 16 a 3D frame's information is packed 64 bits a beat like a square
frame's, so one beat can hold bits of up to six rows, and the table above
gives its beats.

Length errors follow the rules of the decoder input:

* TLAST on beat b < E_i. The bits of beats 1 to b are used and every later
  information bit is zero. TLAST on the first beat is such a case.
* No TLAST on beat E_i. The beats after beat E_i, up to and including the
  next TLAST beat, are accepted and dropped.

In both cases the full coded frame of E_c beats is sent, and TUSER of its
TLAST beat is 1. A frame of exactly E_i beats with TLAST on beat E_i has
TUSER 0 on every beat.

Coded frames leave in the order their first beats were accepted, whatever
their codes, and the input can be throttled by TREADY low on any beat. The
rate rules below hold when the input offers every beat as soon as it is
accepted, the output is always ready, and every frame's TLAST comes on or
before beat E_i. A frame that runs past E_i holds its input for the beats
that are dropped, and the output can go idle while they arrive. The latency
from the first input beat to the first output beat is not specified.

At MPAR 2, 4 and 8 the output sends a beat in every cycle from a frame's
first beat to its TLAST beat, and leaves at most 4 idle cycles between the
TLAST beat of one frame and the first beat of the next. Back-to-back frames
of the largest size (512 output beats) therefore leave one every 516 cycles
or fewer. This holds for square and 3D frames at every shortening, alone or
mixed.

At MPAR = 16 a square frame has more input beats than output beats, so the
input sets the pace and the output has idle cycles inside a frame.
Back-to-back unshortened square frames of one code leave one every E_i + 4
cycles or fewer, which is 180, 204 and 229 cycles for the (128,106),
(128,113) and (128,120) codes, counted from one TLAST beat to the next.
Shortened frames, and unshortened frames of different codes in a row, have
no stated interval, and every shortening is encoded correctly. TREADY can be
low with the output ready when a beat ends two rows or when a frame's
coded rows outnumber its input beats (s_r or s_c large), because the encoder
takes one row a cycle. 3D frames pass at 32 coded bits a cycle, so a coded beat
of a 3D frame leaves about every fourth cycle, and back-to-back 3D frames of
one profile leave one every ceil(N_c / 32) + 4 cycles or fewer (516 cycles
without shortening, 204 with s_x = s_y = 12). A 3D frame's input is taken
at up to 64 bits a cycle, and TREADY is low on some of its beats even with
the output ready. Frames that follow a frame of the other kind have no
stated interval either.
