Interface
=========

This chapter gives everything that is seen at the ports and registers of
``ekt_top``, enough to write a testbench from. The numbers of the decoding
itself are in the decoding algorithm chapter.

Ports
-----

==================  ====  =============  =====================================================
port                dir   width          meaning
==================  ====  =============  =====================================================
clk                 in    1              the only clock
rst_n               in    1              synchronous reset, active low, at least 4 cycles
test_en             in    1              forces every clock gate open (scan and test)
s_axis_tvalid       in    1              input stream
s_axis_tready       out   1
s_axis_tdata        in    32 x Q         32 samples, sample n in bits [nQ+Q-1 : nQ]
s_axis_tlast        in    1              last beat of a frame
s_axis_tuser        in    3              profile number, read on the first beat only
m_axis_tvalid       out   1              output stream
m_axis_tready       in    1
m_axis_tdata        out   32             32 information bits, bit n is the n-th bit
m_axis_tlast        out   1              last beat of a frame
m_axis_tuser        out   32             frame status on the TLAST beat, zero on other beats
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
irq                 out   1              level interrupt, high while any enabled cause is set
s_enc_axis_tvalid   in    1              encoder input stream
s_enc_axis_tready   out   1
s_enc_axis_tdata    in    32             32 information bits, bit n is the n-th bit
s_enc_axis_tlast    in    1              last beat of a frame
s_enc_axis_tuser    in    3              profile number, read on the first beat only
m_enc_axis_tvalid   out   1              encoder output stream
m_enc_axis_tready   in    1
m_enc_axis_tdata    out   32             32 coded bits, bit n is the n-th coded bit
m_enc_axis_tlast    out   1              last beat of a frame
m_enc_axis_tuser    out   1              length error on the TLAST beat, zero on other beats
==================  ====  =============  =====================================================

Input stream
------------

A frame is the transmitted region of its matrix, rows s_r to 127 by columns
s_c to 127, row by row, packed 32 samples to a beat with no gap at row ends.
A sample is Q bits, sign-magnitude, sign 1 for bit 1. The frame expects
N = (128 - s_r)(128 - s_c) samples in E = ceil(N / 32) beats, and the
samples of the last beat past N are ignored.

The first beat after reset or after a TLAST beat is the frame's first beat,
and its TUSER names the profile (0 to 7). TUSER on other beats is ignored.
The frame takes the profile's active copy as it was before the cycle in
which the first beat is accepted.

Length errors:

* TLAST on beat b < E: the samples of beats 1 to b are used and every later
  position is an erasure (R = 0). TLAST on the first beat is such a case.
* no TLAST on beat E: the beats after beat E up to and including the next
  TLAST beat are accepted and dropped.

In both cases the frame is decoded and delivered with the length-error flag
set. A frame of exactly E beats with TLAST on beat E has the flag clear.

TREADY is low while ``rst_n`` is low, and low when no enabled engine has a
FREE slot at a first beat. It can be low on any beat, so a source must hold
TVALID and TDATA until TREADY.

Output stream
-------------

Each frame gives (k - s_r)(k - s_c) information bits, D over rows s_r to
k-1 and columns s_c to k-1, row by row, packed 32 to a beat from bit 0.
Bits of the last beat past the end are zero. TLAST marks the last beat, and
its TUSER carries the frame status; TUSER is zero on every other beat.
Frames leave in the order their first beats were accepted, whatever order
they finish in. TVALID, TDATA, TLAST and TUSER are held while TREADY is low.

======  ======  ==============================================================
bits    field   meaning
======  ======  ==============================================================
4:0     HALF    half-iterations used, 2 to 16
19:5    CORR    corrected bits, positions where the final D differs from
                sign(R) over the whole matrix, 0 to 16,384
20      FAIL    failure, as defined by the stopping rule
21      LENERR  the input frame had a length error
24:22   PROF    the profile number the frame named
31:25   -       zero
======  ======  ==============================================================

Registers
---------

Every register is 32 bits at a word address. The APB slave has no wait
states: PREADY is high in every access phase except while ``rst_n`` is low,
when it is low. A transfer is complete when PSEL, PENABLE and PREADY are
high. PSLVERR is high in that cycle, and the write changes nothing, for:

* an address that no register below has;
* a write to a read-only register, or a write with any PSTRB bit low;
* a write to a profile register with a value that is out of range, as given
  in the profile tables.

A read of an unmapped address returns zero with PSLVERR. Reads never have a
side effect. Bits marked reserved read zero and ignore writes.

==========  =============  ======  ====================================================
address     name           access  contents
==========  =============  ======  ====================================================
0x000       ID             RO      0x454B5401
0x004       CONFIG         RO      [3:0] NENG, [7:4] MPAR, [11:8] LLR_WIDTH
0x008       ENGINE_EN      RW      [NENG-1:0] engine enable mask, reset all ones
0x00C       COMMIT         WO      [7:0] one bit per profile, 1 commits it; reads 0
0x010       IRQ_STATUS     W1C     [0] FRAME, [1] FAIL, [2] LENERR
0x014       IRQ_ENABLE     RW      [2:0], reset 0
0x018       STATUS         RO      [NENG-1:0] engine is decoding a frame, [8]
                                   ingress inside a frame, [9] egress inside a
                                   frame or output beats pending
0x01C       COUNT_CLEAR    WO      [0] 1 clears every counter and histogram bin; reads 0
0x020       FRAMES         RO      frames delivered (TLAST beats accepted)
0x024       FAILURES       RO      frames delivered with FAIL
0x028       LENERRS        RO      frames delivered with LENERR
0x02C       SKIP_ROWS      RO      row decodes skipped, wholly shortened rows included
0x030       SKIP_COLS      RO      column decodes skipped, wholly shortened columns
                                   included
0x040+4n    HIST[n]        RO      frames delivered with HALF = n + 1, n = 0 to 15
0x100+64p   PROF[p].CTRL   RW      profile p, p = 0 to 7, fields below
0x104+64p   PROF[p].SHORT  RW
0x108+64p   PROF[p].ALPHA  RW      four registers, alpha[4i+1] to alpha[4i+4] at +4i
0x118+64p   PROF[p].BETA   RW      four registers, beta[4i+1] to beta[4i+4] at +4i
==========  =============  ======  ====================================================

All counters are 32 bits, reset to 0, and stop at 2^32 - 1. An interrupt
cause is set when a frame's TLAST beat is accepted on the output (FRAME), and
when that frame has FAIL or LENERR set. ``irq`` is high when any bit is set
in both IRQ_STATUS and IRQ_ENABLE. It comes from a register, so it follows
IRQ_STATUS and IRQ_ENABLE by at most one cycle.

PROF[p].CTRL:

======  ======  ========  ==================================================
bits    field   reset     values
======  ======  ========  ==================================================
1:0     CODE    0         0 (128,106), 1 (128,113), 2 (128,120); 3 rejected
10:8    LIMIT   3         iteration limit L minus 1, so L is 1 to 8
16      ET      1         early termination on
29:24   THR     VMAX      skip threshold, 0 to VMAX; larger values rejected
======  ======  ========  ==================================================

PROF[p].SHORT:

======  ======  ======  ====================================
bits    field   reset   values
======  ======  ======  ====================================
5:0     SROW    0       s_r, 0 to 48; larger values rejected
21:16   SCOL    0       s_c, 0 to 48; larger values rejected
======  ======  ======  ====================================

PROF[p].ALPHA i holds alpha[4i+1] in bits 4:0, alpha[4i+2] in bits 12:8,
alpha[4i+3] in bits 20:16 and alpha[4i+4] in bits 28:24, each 0 to 16 with
larger values rejected. PROF[p].BETA i holds beta[4i+1] to beta[4i+4] in the
same bytes, bits 6:0 of each, each 0 to 2^(Q+1) - 1 with larger values
rejected. The reset tables, for h = 1 to 16, are

=====  ==  ==  ==  ==  ==  ==  ==  ==  ====================
h      1   2   3   4   5   6   7   8   9 to 16
=====  ==  ==  ==  ==  ==  ==  ==  ==  ====================
alpha  0   4   6   8   10  12  13  14  15
beta   B1  B2  B3  B4  B5  B6  B7  B8  B8
=====  ==  ==  ==  ==  ==  ==  ==  ==  ====================

where B1 to B8 are 3, 5, 7, 9, 11, 13, 14, 15 scaled by 2^(Q-4) (so 6, 10,
..., 30 at Q = 5). Every profile resets to these values, with CODE 0, no
shortening, LIMIT 3 (four iterations), ET on and THR = VMAX (no skipping).

Reads of a profile register return its staging value. A commit copies the
staging registers of each selected profile into its active copy in the cycle
the COMMIT write completes, and the active copy is used by frames whose first
beat is accepted from the next cycle on.

Meeting requests
----------------

=======================================================  =============================================
requests that meet                                       outcome
=======================================================  =============================================
a commit of profile p and the first beat of a frame      the frame gets the old active copy
naming p, in one cycle (decoder or encoder input)
a staging write to profile p while frames that named p   no effect on those frames, even after a
are in flight                                            commit. Later frames see it once committed.
an APB read of a counter in the cycle it increments      the read returns the value before the increment
a COUNT_CLEAR write in the cycle a counter increments    the clear wins, so that event is not counted
a W1C write to IRQ_STATUS in the cycle a cause is set    the cause stays set
TLAST on the first beat of a frame                       an early TLAST, as above
an ENGINE_EN write that disables an engine holding       the engine finishes and delivers them; it gets
frames                                                   no new frame while disabled
ENGINE_EN = 0                                            TREADY stays low at a first beat until an
                                                         engine is enabled
an ENGINE_EN write and a first beat within one cycle     the engine choice may use the old mask for a
                                                         first beat accepted in the cycle the write
                                                         completes or the next one; later first beats
                                                         use the new mask
=======================================================  =============================================

Reset
-----

``rst_n`` must be low for at least four cycles. A reset clears every control
register: slots become FREE, frames in flight are lost, the order FIFO and
every stream port empty, and every register takes the reset value above.
While ``rst_n`` is low, both input TREADYs, PREADY and both output TVALIDs
are low. In the first cycle after ``rst_n`` rises the block accepts a beat on
either input and an APB access, and a frame started then uses the reset
profile values.

Encoder
-------

The encoder turns a frame of information bits into the coded frame that the
decoder's input expects, as hard bits. It has its own pair of streams and
shares only the profiles with the decoder, so the two directions run at the
same time without affecting each other.

A frame on ``s_enc_axis`` carries the information bits in the order of the
decoder's output: rows s_r to k-1 by columns s_c to k-1, row by row, packed
32 to a beat from bit 0 with no gap at row ends. The first beat after reset
or after a TLAST beat is the frame's first beat, and its TUSER names the
profile. The encoder takes the code and the shortening (CODE, SROW, SCOL) of
the profile's active copy as it was before the cycle in which the first beat
is accepted, exactly as ingress does, so a commit meeting the first beat
gives the old copy. The other profile fields are not used. The frame expects
N_i = (k - s_r)(k - s_c) bits in E_i = ceil(N_i / 32) beats, and the bits of
the last beat past N_i are ignored.

The coded frame on ``m_enc_axis`` is the transmitted region of the matrix,
rows s_r to 127 by columns s_c to 127, row by row, packed 32 to a beat from
bit 0 with no gap at row ends, which is the order of the decoder's input
samples. It has N_c = (128 - s_r)(128 - s_c) bits in E_c = ceil(N_c / 32)
beats, and the bits of the last beat past N_c are zero. Bit 1 of the output
maps to a decoder sample with sign 1.

Information bit n is placed at row s_r + n div (k - s_c), column
s_c + n mod (k - s_c). Every row s_r to k-1 is then completed as a codeword
of the component code: positions k to 126 hold the BCH parity, so that the
polynomial with coefficient c_j at x^(126-j) is a multiple of the generator
polynomial, and position 127 makes the row's parity even. Rows k to 127 are
the checks of the columns by the same rule, position i of a column being
row i. The shortened rows and columns are zeros and are not sent. The checks
on checks (rows and columns k to 127) come out the same whether they are
computed from the rows or from the columns, because both codes are linear.
The RTL computes them from the columns (its column registers take every
transmitted column, parity columns included), and the C model computes them
by encoding the parity rows as rows, so each checks the other.

Length errors follow the rules of the input stream:

* TLAST on beat b < E_i: the bits of beats 1 to b are used and every later
  information bit is zero. TLAST on the first beat is such a case.
* no TLAST on beat E_i: the beats after beat E_i up to and including the
  next TLAST beat are accepted and dropped.

In both cases the full coded frame of E_c beats is sent, and TUSER of its
TLAST beat is 1. A frame of exactly E_i beats with TLAST on beat E_i has
TUSER 0 on every beat.

Coded frames leave in the order their first beats were accepted. TVALID,
TDATA, TLAST and TUSER are held while TREADY is low, and the input may be
throttled by TREADY low on any beat. When the input offers every beat as
soon as it is accepted and the output is always ready, the output sends a
beat on every cycle from a frame's first beat to its TLAST beat, and leaves
at most 4 idle cycles between the TLAST beat of one frame and the first beat
of the next. Back-to-back frames of the largest size (no shortening, 512
output beats) therefore leave one every 516 cycles or fewer. The latency from
the first input beat to the first output beat is not specified.

While ``rst_n`` is low, ``s_enc_axis_tready`` and ``m_enc_axis_tvalid`` are
low. A reset loses an encoder frame in flight, in part or whole, and the
encoder accepts a first beat in the first cycle after ``rst_n`` rises.
