Design
======

Elkford-TPC decodes the square product of an extended BCH(128,k) code with
the Chase-Pyndiah algorithm. A frame is a 128 x 128 matrix whose rows and
columns are all codewords of the frame's component code. Software programs up
to eight profiles, each frame names one, and the profile fixes the component
code, the shortening, the iteration limit and the soft-output tables. The
numbers of the algorithm are in the decoding algorithm chapter. This chapter
describes how the hardware is organized, and the interface chapter gives
what is seen at the ports and registers.

Everything runs on one clock, ``clk``, with one synchronous active-low reset,
``rst_n``. Three parameters size the block.

===========  ========  =======  =================================================
parameter    range     default  meaning
===========  ========  =======  =================================================
NENG         1 to 4    4        decoding engines, each with its own frame store
MPAR         2, 4, 8   8        tile size m, lanes per engine, samples per lane
                                and cycle
LLR_WIDTH    4 to 6    5        Q, the width of one input sample
===========  ========  =======  =================================================

Block diagram
-------------

::

  s_axis --> ingress ------ tile words -------> frame store e <---> engine e
  32 x Q     gearbox, band transpose,           3 slots 1R1W         sequencer, 2 contexts
             slot allocation                    owner, descriptor    R' and word check
                |                                    |   x NENG      m lanes (gated)
                | order FIFO (engine, slot)          |               skip path (ungated)
                v                                    v               iteration control
  m_axis <-- egress <------ D and R bits of the head slot
  s_apb <--> csr (profiles, engine mask, histogram, counters, irq)
  s_enc_axis --> encoder --> m_enc_axis

Matrix, tiles and addresses
---------------------------

Row i and column j of the matrix run from 0 to 127. A tile word packs an
m x m tile, rows mI to mI+m-1 by columns mJ to mJ+m-1, at address
I x (128/m) + J. Sample (r, c) of the tile sits at index r x m + c of the
word, and each sample holds R, V and D in 2Q+2 bits (R in the low Q bits,
then V in Q+1 bits, then D). At the default size a word has 64 samples of 12
bits (768 bits) and a slot has 256 words. The names of these widths and
fields are in ``rtl/include/ekt_params.vh``.

A *band* is m consecutive rows (row pass) or m consecutive columns (column
pass), which is 128/m tile words. In a row pass, band I reads the words
I x (128/m) + J for J = 0, 1, ..., and lane r takes row mI + r of each word,
positions mJ to mJ+m-1. In a column pass, band J reads the words
I x (128/m) + J for I = 0, 1, ..., and lane c takes column mJ + c of each
word, positions mI to mI+m-1. A transpose multiplexer at the engine's memory
port selects between the two, so one word serves both passes. A half-iteration
reads (128/m)^2 words, one a cycle: 256 cycles at m = 8.

Slots and ownership
-------------------

Each engine has a frame store of three slots. A slot is a 1R1W RAM of
(128/m)^2 words behind the RAM wrapper, with an owner register and a
descriptor. The owner register selects which unit drives the slot's write
and read ports, so a unit that does not own a slot cannot reach it. Only the
owner moves a slot to its next state.

==========  ========  ===========  ==========  ====================================
state       owner     write port   read port   left by
==========  ========  ===========  ==========  ====================================
FREE        ingress   none         none        ingress claims it at a first beat
LOADING     ingress   ingress      none        ingress, after TLAST and the last word
READY       engine    none         none        a free context takes it
DECODING    engine    engine       engine      iteration control stops the frame
DONE        egress    none         none        egress takes the order FIFO head
DRAINING    egress    none         egress      egress, after reading the last word
==========  ========  ===========  ==========  ====================================

The descriptor holds the frame's profile snapshot, its profile number, its
sequence number, its length-error flag, and the half-iterations used and
failure flag written by iteration control when the frame stops.

Ingress
-------

Ingress takes 32 samples a beat. The first beat of a frame (the first beat
after reset or after a TLAST) names its profile on TUSER. On that beat
ingress picks the engine, claims a FREE slot in it, snapshots the profile's
active copy into the descriptor, and pushes the engine and slot into the
order FIFO. The engine is an enabled engine with a FREE slot holding the
fewest frames (slots not FREE), with ties broken round robin. With no such
engine TREADY is low. The order FIFO has one entry per slot of the block, so
it cannot overflow.

A gearbox places the samples of each row, packed row-major across beats,
into a double-buffered band buffer of m rows by 128 samples, filling the
shortened columns with R = +RMAX. A full band is written to the slot as 128/m
tile words, one a cycle. Bands that are wholly shortened are generated
without input. A frame expects (128 - s_r)(128 - s_c) samples, which is
E = ceil((128 - s_r)(128 - s_c) / 32) beats; unused samples of the last beat
are ignored. When TLAST comes before beat E, ingress fills the rest of the
frame with erasures. When beat E is not the TLAST, the following beats up to
the TLAST are dropped. Both set the length-error flag, and the frame is still
decoded. The slot passes to its engine as READY only after its TLAST beat has
been accepted and its last word written, so the flag is settled before
decoding starts.

Engine
------

An engine has m lanes, an R' stage, iteration control with one word check per
lane, a skip path, a band-delay FIFO and a sequencer with two contexts, A and
B. A context holds one DECODING frame. A free context takes the engine's
oldest READY slot (lowest sequence number modulo 2^8), judged from the slot
states registered at the start of the cycle, so a slot that becomes READY in
that cycle waits for the next choice.

The sequencer issues one half-iteration at a time, reading one tile word a
cycle, and issues a band every ``BAND_CYCLES`` = max(128/m, 16) cycles. After
a half-iteration of one context it issues the other context's next
half-iteration if that context is ready, so the drain of one frame is hidden
behind the other's reads. A context's next half-iteration is issued only
after its previous one has written back its last word and iteration control
has decided to continue. With one context active this costs the drain
latency.

The lanes run in lockstep on a fixed schedule with no backpressure inside
the engine. For each band, in order:

1. Read. The words are read from the slot and R' is formed for each sample
   (the algorithm's step 1). Every word also enters the band-delay FIFO, a
   1R1W RAM behind the wrapper, which holds R, V and old D until write-back.
2. Word check. Each lane's word check, part of iteration control and never
   clock-gated, accumulates S1, S3, S5, the parity and the smallest ``|R'|`` of
   its word, and at the band's end iteration control decides whether the
   lane's word is skipped.
3. Receive. Once the skip decision is known, a fixed delay after the read
   (the band's 128/m words plus the word check latency and a few cycles of
   read and decision pipeline), the band's R' values are presented a second
   time, from a delay RAM, to the receive stage of each lane that decodes its
   word. Receive finds the five least reliable positions and fills one bank
   of the magnitude array. A skipped band never reaches its lane, so the
   lane's receive gate stays closed for it.
4. Process. Algebraic decoding takes one test pattern a cycle, 16 cycles a
   band, and select scores one candidate a cycle.
5. Emit. Emit takes the band's R' and old D again from the band-delay FIFO,
   m positions a cycle, and forms W, V and D.
6. Write-back. Each word is written back to its own address at a fixed
   latency after it was read. The samples of a skipped lane come from the skip
   path, which computes D = y and V from alpha and beta without any lane
   logic, so skipping a word leaves the lane's gates closed while every
   sample is still written exactly once.

Each band carries its context, half-iteration number and profile fields down
the pipeline, so two frames with different profiles can share the pipeline
with no flush between them.

Lanes
-----

A lane is one elementary decoder: receive, algebraic, select and emit. Its
receive stage sorts the m new magnitudes each cycle and merges them into the
running list of five, lower position first on equal magnitude. It writes the
band's ``|R'|`` values into one bank of a 128-entry magnitude array. Select looks
up the magnitudes of a candidate's changed positions there. At m = 8 a band
arrives every 16 cycles while the last patterns of a band reach select about
20 cycles after its patterns start, so the array rotates through as many
banks as the receive-to-select latency needs (three at m = 8), each band
carries its bank index, and an assertion checks that no bank is written while
select still reads it.

Algebraic decoding runs the 16 patterns through a pipeline of syndrome
update, Peterson's method with one GF(2^7) inversion, and a root finder that
uses a log table and solution tables for the normalized quadratic and cubic
instead of a Chien search. Select keeps the decision and three competitors
sorted by metric. Emit handles m positions a cycle. The constant tables are
produced by ``scripts/gen_gf_tables.py``, and the generated file says so on
its first line.

The lane's timing is fixed by two constants in ``ekt_params.vh``:
``LANE_EMIT_OFS``, the cycles from a band's first receive word to its first
emit input word, and ``LANE_EMIT_LAT``, the cycles from an emit input word to
the matching output word. Both depend only on MPAR.

Clock gating
------------

All gating uses one latch-based module, ``ekt_clock_gate``, with a test
enable that forces it open. Each lane has three gates: receive, process
(algebraic and select) and emit. Each opens only while a band that the lane
decodes occupies its own stage, so skipped words, idle lanes and the cycles
between a decoded band's stages are gated. The R' stage, the word checks,
the skip path and the sequencer are never gated. They are the part of the
engine that must see every word, and they hold no decoder state.

The enables are computed from band-valid flags that are clocked by the
ungated clock. While ``rst_n`` is low every enable is forced on, so every
gated flop sees clock edges during reset and its synchronous reset takes
effect. Reset must therefore be held for at least four cycles.

A lane counts as clock-enabled in a cycle when any of its three gates is
open. When an engine holds no frame its lanes hold no band, so every gate
closes within 16 cycles.

Iteration control
-----------------

Iteration control is one unit per engine. It makes the skip decision for
each lane and band, collects the codeword and changed flags of each
half-iteration per context, decides after each half-iteration's last
write-back whether the frame continues or stops (the algorithm's stopping
rule), and writes the half-iterations used and the failure flag into the
descriptor. It counts skipped row and column decodes.

Egress
------

Egress waits until the slot at the head of the order FIFO is DONE, so frames
leave in acceptance order whatever order they finish in. When it takes the
slot (DONE to DRAINING) it copies the descriptor into its own registers and
pops the order FIFO in the same cycle, and from then on it uses only the
copy. It reads the slot band by band into a double-buffered band buffer,
counts the corrected bits over the whole matrix, extracts the information
bits of the frame's own profile, packs them 32 to a beat, and puts the status
on TUSER of the TLAST beat. After reading the last word it frees the slot,
which ingress may refill while the frame's last beats are still leaving.

CSR
---

The CSR is an APB4 slave. Each profile has staging registers, written by
software, and an active copy loaded from them by a commit. Ingress snapshots
the active copy, so a profile rewritten while frames are in flight takes
effect from the next frame that names it after the commit, and never tears.
The fields are encoded so that no invalid value can be held, and every
profile resets to a valid value.

Reset
-----

There is one clock domain, so a reset is a reset of the whole block. All
control state is reset, RAM contents are not, and nothing relies on RAM
contents that were not written since reset. Every slot becomes FREE and the
order FIFO empties. While ``rst_n`` is low, TREADY and PREADY are low and
TVALID is low on both outputs. Frames in flight at a reset are lost.

Internal interfaces
-------------------

RAM wrapper
  ``ekt_ram_1r1w`` (parameters DEPTH and WIDTH) has one write port
  (``wr_en``, ``wr_addr``, ``wr_data``) and one read port (``rd_en``,
  ``rd_addr``, ``rd_data``). Read data appears ``EKT_RAM_RD_LAT`` = 2 cycles
  after the read request and holds until the next read. A read of an address
  written in the same cycle returns undefined data, and the design never
  does it. For synthesis, arrays over 4,096 bits are built from ASAP7
  ``fakeregfile_128x64`` macros and smaller ones from flops.

Frame store
  ``ekt_frame_store`` (one per engine) has an ingress side (claim a FREE slot
  with its descriptor, write words, mark it READY with its length-error
  flag), an engine side (take a READY slot, read and write words, mark it
  DONE with half-iterations used and failure), and an egress side (take a
  DONE slot, read words, free it). It outputs every slot's state and
  descriptor. A request from a unit that does not own the slot is ignored and
  flagged by an assertion.

Lane
  ``ekt_lane`` takes a band's receive stream (``rcv_valid``, ``rcv_first``,
  ``rcv_last``, ``rcv_rp`` with m R' values, and ``rcv_info`` on the first
  word: S1, S3, S5, the parity of y, the code, the shortening s, alpha[a] and
  beta[h], in the ``BI_*`` layout of ``ekt_params.vh``). The words come on
  128/m consecutive cycles. Exactly ``LANE_EMIT_OFS`` cycles after
  ``rcv_first`` the engine presents the same band's R' and old D on
  ``emit_rp`` and ``emit_dold`` for 128/m cycles with ``emit_valid``, and
  ``LANE_EMIT_LAT`` cycles after each of those the lane gives ``out_v``,
  ``out_d`` and ``out_w`` with ``out_valid``, and the band's codeword and
  changed flags with ``out_last``.

Algebraic
  ``ekt_algebraic`` takes, with a ``start`` pulse, the code, the shortening
  s, S1, S3, S5 of y and the five positions p0 to p4. A fixed number of
  cycles later it gives 16 results on consecutive cycles, in pattern order:
  the pattern index, whether the pattern gives a candidate, the number of
  located errors (0 to 3) and their positions (in any order). Starts are at
  least 16 cycles apart.

Budgets
-------

=================================  ============================================
item                               figure
=================================  ============================================
clock                              450 MHz, 2.22 ns
input, maximum frame               512 beats, so 512 cycles a frame at best
one engine, four iterations        8 x 256 = 2,048 cycles a frame at m = 8
four engines                       512 cycles a frame at best
target                             one frame every 560 cycles or fewer
engine overhead allowed            about 24 cycles a half-iteration
output, maximum frame              11,236 bits, 352 beats
=================================  ============================================

The throughput is measured with NENG = 4 and MPAR = 8, 32 warm-up frames,
then the mean interval between TLAST beats over the next 64 frames, with the
worst single interval printed beside it.
