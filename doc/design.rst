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
MPAR         2, 4, 8,  8        tile size m, lanes per engine, samples per lane
             16                 and cycle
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
  m_axis <--------+ egress <------ R, V and D of the head slot
  m_soft_axis <---+ one output queue for both streams, soft band buffer
                    and byte packer for exported frames
  s_apb <--> csr (profiles, engine mask, histogram, counters, irq)
  s_enc_axis --> encoder --> m_enc_axis

The units of the block are these modules. The engine and the lane have their
own tables below.

=========================  =========================================================
module                     contents
=========================  =========================================================
``ekt_top``                the units below, the order FIFO, and NENG engines with
                           their frame stores
``ekt_ingress``            input handshake, length rules, engine and slot choice,
                           claim and order FIFO push
``ekt_gearbox``            beats to 32-column row segments, erasure fill
``ekt_band_buffer``        double-buffered band of m rows and its tile-word writer,
                           shortened positions
``ekt_fifo``               flop FIFO of the order FIFO, the egress output and the
                           encoder row queue
``ekt_frame_store``        three slots of one engine, owner states, descriptors
``ekt_ram_1r1w``           RAM wrapper, flops or ASAP7 macros
``ekt_engine``             one engine, with the modules listed under Engine
``ekt_egress``             head slot take, corrected-bit count, extraction, packing,
                           status and the output queue of both streams
``ekt_egress_soft``        soft bytes of exported frames, soft band buffer
                           (``ekt_egress_soft_buffer``) and byte packer
``ekt_csr``                APB registers, profiles, counters, histogram, interrupt
``ekt_encoder``            encoder input control, row checks and row queue
``ekt_enc_columns``        encoder column registers and snapshot
``ekt_enc_output``         encoder output gearbox
``ekt_enc_output_wide``    encoder output bit buffer of 128-bit beats (m = 16)
``ekt_enc_widen``          four 32-bit cube beats into one 128-bit beat (m = 16)
=========================  =========================================================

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

The three-dimensional code
--------------------------

A 3D frame (CODE = 3) fills the same slot. Its cube of 32 x 32 x 16 samples
is kept as a matrix of 512 rows by 32 columns, where row 32z + y holds the
X-line at (y, z) and column x is the position along it. The tiles are the
same m x m words, at address (row div m) x (32/m) + (x div m), so a tile
never spans two planes. At m = 8, for example, sample (x, y, z) = (13, 9, 2)
is in row 73 and column 13, which is tile (9, 1) at address 37, sample (1, 5)
of the word. ``ekt_band_addr`` turns a band's index and read count into this
address, and both the sequencer's reads and write-back's writes use it, so
the two cannot disagree.

A 3D iteration has three passes, X, Y and Z, in that order, and each band of
a pass covers m lines. The three band kinds differ in what they read and how
a lane gets its samples.

======  ========================  ===========  ====================  ===============
pass    band index                reads        lane i gets           bands a pass
======  ========================  ===========  ====================  ===============
X       row tile (32z + y) div m  32/m words   tile row i            512/m
Y       {z, J}                    32/m words   tile column i         512/m
Z       {r, J, I}                 16 words     sample (r, i) of      1,024/m
                                  (z = 0..15)  each word
======  ========================  ===========  ====================  ===============

An X band therefore reads one tile row of a plane and a Y band one tile
column of a plane, transposed, exactly as a row or column band of the square
code reads 128/m words. A Z band reads tile (I, J) of every plane, and each
word gives each lane a single sample, so a lane takes one sample a cycle for
16 cycles. Every band keeps the square code's period, ``BAND_CYCLES`` =
max(128/m, 16) at m = 2 to 8, and its reads take the first cycles of it, so
the lanes and the receive, emit and write-back stages keep their fixed
offsets and only walk fewer words. At m = 8 an iteration is 64 + 64 + 128 bands of 16 cycles,
4,096 cycles, and four iterations take an engine 16,384 cycles. At m = 2 the
same iteration is 256 + 256 + 512 bands of 64 cycles, 65,536 cycles.

A Z band rewrites whole words of which it decodes only tile row r, so no
band may read a word between a Z band's read of it and that band's write.
The Z pass orders its bands by r, then J, then I, so word (I, J, z) is read
again (32/m)^2 bands later, 256 cycles at m = 8, against a read-to-write
latency of about 76 cycles. An X or Y pass reads each word once, and a
context's next pass starts only after its last write.

The sixteen-by-sixteen tile
---------------------------

A build with MPAR = 16 packs a 16 x 16 tile into each word and gives every
engine 16 lanes of 16 samples. At NENG = 4 it decodes 25 Gb/s of
information at four full iterations, one unshortened (128,106) frame every
202 cycles, (128,113) every 229 and (128,120) every 259. The decoding rules
do not depend on m, so a frame decodes to the same bits at every MPAR, and
every code and profile field works at m = 16. The streams widen with m (128
samples in, 64 bits and 64 soft bytes out, see the interface chapter), and
the encoder takes 64 information bits and sends 128 coded bits a beat (see
the encoder section). Everything below is built only at m = 16, and the
m = 2, 4 and 8 builds keep their logic and schedules.

A tile word is 256 samples, 3,072 bits at Q = 5, and a slot is 64 words,
which holds the same bits as at m = 8. A square band is 8 words and a
half-iteration 8 bands.

Two patterns a cycle
~~~~~~~~~~~~~~~~~~~~

At one test pattern a cycle a band would take 16 cycles to process and an
engine 1,024 cycles a frame, which gives one frame every 256 cycles at
NENG = 4. At m = 16 each lane therefore tries two patterns a cycle
(``PPC`` = 2). Algebraic has a second copy of its pipeline, and patterns
2k and 2k+1 enter together in cycle k. It captures the five positions and
the syndromes at the band start and issues the pairs from those registers
in the next 8 cycles, so the position tables stay out of the per-pattern
path, and ``ALG_LAT`` is 5 instead of 4. Each candidate bus carries both
entries, entry e being pattern 2k + e, and receive has six magnitude read
ports for select instead of three.

Select scores each candidate in its own ``ekt_select_score`` unit and
inserts both into the kept list in one cycle (``ekt_select_pair``), with
exactly the result of taking 2k and then 2k+1. The rule is this:

* Each candidate is placed behind every kept entry whose metric is not
  larger, as a single candidate is.
* On equal metrics 2k goes ahead of 2k+1, because its pattern is lower.
* 2k+1 is dropped when it matches a kept codeword or when it is the same
  codeword as a 2k that was taken. The two masks are compared a cycle
  early, outside the list's loop.
* A candidate whose place falls past the fourth entry is not placed, and
  the kept entries move down by the number of candidates placed ahead of
  them.

Checking 2k+1 against the old list rather than the list after 2k is safe.
The only old entry that 2k can push out is the last, and if 2k+1 matches it,
every entry then kept has a metric no larger than 2k+1's, so 2k+1 falls past
the fourth place anyway. ``SEL_LAT`` stays 3, because the loop of the list
with both 128-bit compares still fits the cycle.

Band schedule
~~~~~~~~~~~~~

Bands start every ``BAND_CYCLES`` = max(128/m, 16/PPC) cycles, 8 at m = 16,
and a band holds the read port for max(8, its reads) cycles. A square band
reads 8 words in 8 cycles and an X or Y band 2 words, but a Z band still
reads 16 words. The stage offsets are fixed from the band start and sized
for the longest band, ``BAND_READS`` = max(128/m, 16) reads, so every band
kind follows one schedule. At m = 2 to 8 both constants equal the old
``BAND_CYCLES``. Read counts such as ``band_span`` are ``READ_W`` bits wide,
because a Z band's last read count, 15, does not fit the 3 bits of a tile
index at m = 16.

=============================  =========  ========
point, cycles after the start  m = 16     m = 8
=============================  =========  ========
first word-check word          4          4
skip decision                  22         22
receive offset                 29         29
lane emit offset (from the     34         41
receive offset)
merge offset                   67         75
write of read k                68 + k     76 + k
=============================  =========  ========

Inside the lane cycle 0 is the receive offset, where a Z band's first
receive word arrives. The five least are final at 19, the pairs reach select from 24 to
31, the handoff to emit is at 34, and the last emit write of a square band
is at 44. Emit scales and saturates in one stage at m = 16, so
``LANE_EMIT_LAT`` is 4 there and 5 below.

Late replay
~~~~~~~~~~~

A square, X or Y band has at most 8 words, but the lane schedule waits for
16. If such a band were replayed from cycle 0, its receive gate would close
at 10 and the process gate would open at 19, and a lane that decodes bands
k and k+2 but not k+1 would be enabled for two short stretches with a gap
between them. We therefore replay every band but a Z band ``RCV_LATE`` =
``BAND_READS`` - ``TILES`` cycles late, 8 at m = 16 and 0 below, so that its
last receive word falls in cycle 15 like a Z band's. A lone square band then
keeps its lane enabled from cycle 8 to 44 in one stretch, and the next band's
receive on the same lane runs while this band is processed.

The receive follower fires ``RCV_LATE`` cycles later for such a band, and the
receive delay keeps its words for up to 30 cycles in its 32 entries. The
lane ends a band when ``TILES`` - 1 cycles have passed since its first word
and its last word is in, which is cycle 15 for every band kind, so the band
start and everything after it keep their cycle. Iteration control holds
only one band's syndromes for the receive feed, and the next band's skip
decision replaces them before a late band's first word. The feed therefore
takes a late band's syndromes and fields one cycle after an on-time band
would take them, while the follower still points at the band's ring record,
and holds them in its per-lane registers until the replay. A Z band after
another kind would overtake that band's late words, so the sequencer starts
a Z band at least 16 cycles after a band of another kind. This adds at most
8 cycles where a 3D pass or a frame of the other context turns to Z bands.
The lane checker's ``a_emit_offset_late`` and the engine checker's
``a_syndromes_taken`` check the new timing.

Because bands start every 8 cycles while the offsets are sized for 16
reads, two bands can sit between their last read and their release at once.
Each value held for a band from its end until a later stage takes it has
two entries selected by band parity at m = 16:

* receive's running five-least list, its band fields, bank index and span
  counter,
* iteration control's word-check results waiting for the skip decision.

Since the late replay (above), receive ends every band before the next one
writes its list, so only one of receive's two entries is ever held, and the
lane checker's ``a_hold_one_band`` checks this in every test. The second
entry is still built (see the known issues). Two entries are exactly enough
for the schedule without the late replay. In receive the next band of the same parity
first writes an entry in the cycle in which the older band starts, and that
start still reads the old contents. In iteration control band k+1's result
arrives in band k's release cycle. The band ring has 16 records, of which
up to 9 are live, and the magnitude array has four banks (a band holds its
bank from cycle 1 to 31 and band k+4 first writes it at 33). The lane checker
(``a_hold_write_free``, ``a_hold_band_entry``), the iteration control checker
(``a_result_once``) and the engine checker (``a_ring_room``) assert that no
entry or record is rewritten before its last reader.

Z bands at m = 16
~~~~~~~~~~~~~~~~~

A plane holds 2 x 2 tiles, so a Z pass reads word (I, J, z) again four bands
later. The read-to-write latency of a word is L_z = 68 cycles, so at 16
cycles a band a word would be read again before it was written. The Z band
period is therefore max(16, ceil((L_z + 1) / 4)) = 18 cycles at m = 16, a
constant of the sequencer. A word is read again four cycles after its
write, and the engine checker's pending-write assertion stays on in every
pass. At m = 2 to 8 the Z period is ``BAND_CYCLES`` as before.

A 3D iteration at m = 16 is 32 + 32 X and Y bands of 8 cycles and 64 Z bands
of 18, 1,664 cycles, and up to 8 more where a Z pass follows a late band.
3D frames are outside the 25 Gb/s target.

Pass period and exit bound
~~~~~~~~~~~~~~~~~~~~~~~~~~

The last word of a square band is written D = 75 cycles after the band
starts. With both contexts busy a context passes every
max(2 x 64, 64 + D + 3) = 142 cycles, an engine takes 4 x 142 cycles a frame
at four iterations, and four engines give a frame every 142 cycles, which is
well under the output's own pace (about 190 cycles for (128,106), see
Egress). The pass of one context is shorter than the time from its last band
to its decision (77 cycles), so the other context's last band can start
before a decision is made. Iteration control and the sequencer keep every
decision per context, and the engine checker's ``a_decision_time`` keeps a
queue of the decisions due.

The exit bound's period is P = W + (T - 1)B + D + 3 with T = 8, B = 8,
D = 75 and W = 79, which gives P = 213 and 2LP + 1 = 1,705 cycles at L = 4.
The wait W is the other context's pass and one band, 71 cycles, and 8 more
because a Z band may wait for a late band (see Late replay). Beside a 3D
context the wait is 65 x 18 - 1 + 8 = 1,177 cycles.

================================  ============================  ==================
pass                              other context square          other context 3D
================================  ============================  ==================
square (8 bands, D = 75)          213                           1,311
X or Y (32 bands of 8, D' = 69)   399                           1,497
Z (64 bands of 18, D' = 83)       1,299                         2,397
================================  ============================  ==================

The checkers apply these figures at m = 16. The exit_bound proof stays at
MPAR = 8, because its abstract lanes allow one decision in flight.

Skip counts
~~~~~~~~~~~

All 16 words of a band can be skipped in one release, so the skip
increments from each engine to the register block are 5 bits wide at
m = 16 and 4 bits below.

Ingress and egress
~~~~~~~~~~~~~~~~~~

At m = 16 ingress takes 128 samples a beat. A square row is 80 to 128
samples, so a beat touches at most three rows, and ``ekt_wide_gearbox``
replaces the gearbox. A beat waits in a one-beat hold and leaves it as one
chunk, the whole beat for a square frame or a quarter of it a cycle for a 3D
frame. Each chunk is written into the band buffer of 16 rows by 128 samples
as up to three rotated and masked row segments in one cycle, through a
second write port of ``ekt_band_buffer`` that is built only at m = 16. The
tile writer is shared and writes a band as 8 words. The next frame's first
beat is taken in the cycle in which the previous frame's last chunk goes, so
unshortened square frames come in at one beat a cycle with no gap. The
frame length is one multiply, registered a cycle after the first beat, and
S_R gets a fourth adder stage.

A 3D beat is given to the gearbox as four quarters, one a cycle, so TREADY
is low for three cycles after every accepted 3D beat before beat E. The
engines take 3D frames far more slowly than one beat every four cycles.

The ingress bound at m = 16 is I = T + 9 = 17 cycles for square frames and
T + 12 = 20 for 3D frames. Beat E of a square frame lies wholly in the last
band, which needs at least 10 beats, so its chunk goes in the cycle after
the TLAST beat. The half is full 3 cycles later, the 8 words and the
writer's drain take 10 more, and the slot is READY 3 cycles after that. The
writer then owes nothing of the band before, which it wrote in 8 cycles
while the last band needed at least 9 more chunks. A 3D frame's last quarter
with samples goes up to three cycles later. ``a_ingress_time`` in the top
checker and in the ingress checker applies both limits.

At m = 16 egress reads the head slot one band of 16 rows at a time, and the
hard and soft extractors take the next 64 positions of the frame every cycle
across row ends. A cursor walks the information rows of both halves of the
band buffer. In each take it sends what is left of row A, and when that
does not fill the beat it adds the start of row B, the next row, which may
be in the other half. A take releases at most one half. The four stages are
the take, a 32-to-1 row select of A and B, the shift and mask of each
segment, and the merge into the beat, which leaves in the next cycle from
the output queue of five entries. Rows of 64 positions or more give a full
beat every take. Shorter rows, in (128,106) frames with s_c of 43 or more
and in 3D frames, can need two takes a beat. The soft path uses the same
soft band buffer module as the smaller sizes, here 2 x 16 rows x 128 bytes
(32,768 flops) with rows A and B read in one cycle, and follows the hard
path's records byte for byte.

A 3D band at m = 16 is only two reads, fewer than the read latency and
capture, so at m = 16 a half is claimed from its last read until its
release, and the reader waits on the claim rather than on the full flag.

Counting from the take, band b's half is full at 14 + 8b, and with one beat
a take the TLAST beat leaves T + 9 + beats cycles after the take: 193, 217
and 242 cycles for the unshortened codes (176, 200 and 225 beats). The
drain bound at m = 16 is

  G = max(T^2 + 10, T + 9 + 225) = 242 cycles,

and a 3D frame drains within T + 9 + 2 x 117 = 251 cycles, two takes for
each of its 117 beats. ``a_drain_time`` and ``a_cube_drain_time`` apply both.
Back-to-back unshortened frames leave egress every 190, 214 and 239 cycles.

Bits and flops at m = 16
~~~~~~~~~~~~~~~~~~~~~~~~

Figures are for Q = 5 and one engine unless a row says otherwise.

================================================  =============================  ==================
item                                              m = 16                         m = 8
================================================  =============================  ==================
slot (RAM)                                        64 x 3,072 bits, 48            256 x 768 bits, 24
                                                  fakeregfile_64x64              fakeregfile_128x64
band-delay FIFO (RAM)                             64 x 3,072 bits, 48            128 x 768 bits
                                                  fakeregfile_64x64
receive delay (RAM)                               32 x 1,536 bits, 24            32 x 384 bits
                                                  fakeregfile_128x64
held-word ring and input register (emit feed)     19,968 flops                   4,992
lane registers of the receive and emit feeds      4,130 flops                    1,210
band ring                                         16 records, 3,920 flops        8 records, 1,136
word-check result entries                         2 x 432 flops                  216
magnitude array of one lane                       4 banks, 2,560 flops           3 banks, 1,920
second pattern pipeline and hold entries          116 + 123 flops a lane         none
second score unit of select                       297 flops a lane               none
egress D-bit band buffer                          4,096 flops                    2,048
soft band buffer (egress, whole block)            32,768 flops                   16,384
soft path of egress (whole block)                 41,131 flops                   20,101
================================================  =============================  ==================

The RAM wrapper tiles an array of exactly 64 words from fakeregfile_64x64
macros and every other depth from fakeregfile_128x64, so an engine at
m = 16 has 144 + 48 macros of 64 words and 24 of 128 words.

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
sequence number, its length-error flag, the sum S_R of its sample
magnitudes, and the half-iterations used and failure flag written by
iteration control when the frame stops.

Ingress
-------

Ingress takes 32 samples a beat (128 at MPAR = 16). The first beat of a
frame (the first beat after reset or after a TLAST) names its profile on
TUSER. Every cycle
ingress chooses the engine for the next frame by the rule under "Input
stream" in the interface chapter, counting an engine's frames as its slots
that are not FREE, and takes that engine's lowest FREE slot. When no engine
qualifies, TREADY is low at a first beat. The first beat snapshots the
profile's active copy, and in the next cycle ingress claims the slot, writes
the descriptor and pushes the engine and slot into the order FIFO. The
order FIFO has one entry per slot of the block, so it cannot overflow.

A gearbox places the samples of each row, packed row-major across beats,
into a double-buffered band buffer of m rows by 128 samples. A full band is
written to the slot as 128/m tile words, one a cycle, and shortened
positions are forced to R = +RMAX as the words are formed. Bands that are
wholly shortened are generated without input. A frame expects
(128 - s_r)(128 - s_c) samples, which is
E = ceil((128 - s_r)(128 - s_c) / 32) beats, and unused samples of the last
beat are ignored. When TLAST comes before beat E, ingress fills the rest of
the frame with erasures. When beat E is not the TLAST, the following beats up
to the TLAST are dropped. Both set the length-error flag, and the frame is
still decoded. A new first beat is accepted only once the gearbox has passed
on the whole previous frame. The slot passes to its engine as READY only
after its TLAST beat has been accepted and its last word written, so the
flag is settled before decoding starts.

A 3D frame arrives as 16 planes of 32 - s_y rows (y = s_y to 31), each row
holding x = s_x to 31, so it expects (32 - s_x)(32 - s_y) x 16 samples, and
the length rules above apply unchanged. The band buffer keeps its size, and
one half holds four bands of m rows side by side: rows 32z + y of the band
with index b = (32z + y) div m go to half rows 0 to m-1, columns
32 (b mod 4) + x. Word J of the half then holds band b at x tile
J mod (32/m), and the writer's address, (half number) x (128/m) + J, is the
cube's address (b x (32/m) + x div m). At m = 8 a half is one plane. For
example, row y = 13 of plane 2 goes to half row 5 of the plane's half, columns
32 to 63, and its sample x = 21 is in word 6 of that half, address
2 x 16 + 6 = 38, as the layout gives for row 77 and column 21. The writer
itself is the square code's except for its shortening flags, which test the
row within the plane against s_y and x against s_x. The shortened rows of
every plane take no input, because the gearbox goes from row 31 of a plane
to row s_y of the next. Only at m = 2, where a half is rows 0 to 7 of a
plane, can a whole half be shortened (s_y of 8 or more), and it is then
written without input like a shortened band of the square code.

A 3D row is a single segment of 20 to 32 samples, so a beat can end two rows
and touch three. The gearbox therefore has two lanes, lane 0 for the even
rows of the band buffer and lane 1 for the odd rows, and a second rotate
cuts the odd row that follows an even one. A pair leaves in one cycle once
the ring holds both rows (or the input has ended), and a row leaves alone
otherwise. Square segments take the lane of their row one at a time, so
square frames give the same words in the same cycles as before. The second
rotate's ring position is a register kept beside the first, so the pair adds
no adder to the rotate path.

At m = 8 the gearbox takes up to 64 samples a cycle, and a 3D plane is one
half of 16 words. To keep the input going across the exchange of halves, the
gearbox may refill a 3D half once the writer has issued words 0 to 7 of it.
At two rows a cycle the gearbox reaches the third band of the half only
after the writer has read it, and the half stays full for the writer until
its last word. The half that takes the last plane of a frame is not opened
early, so that the last plane comes in only after the writer has released
the plane two before it, which keeps the time from the TLAST beat to READY
within the 3D bound I of the exit bound. A beat is also taken in a cycle in which a 3D row leaves the
ring and frees the third that the beat needs, so that the lone first row of
a plane with odd s_y does not stall the input. Ingress then accepts a beat
every cycle when a plane has 512 samples or more, apart from a cycle or two
before the last plane of some frames. Below 512 samples the slot's write
port sets the pace, as for heavily shortened square frames. With
s_x = s_y = 12, for example, a plane is 12.5 beats and a frame of 200 beats
needs at least the 256 cycles of its words.

Beside the gearbox, ingress sums the frame's S_R. Each accepted beat's 32
magnitudes are masked to the expected length, so the unused samples of beat
E count nothing and dropped beats never enter, and they are added in three
stages (sums of 4, sums of 16, then the frame's accumulator of Q + 13
bits). Each beat carries the index of its frame's record through the
stages, because the next frame's first beat can follow at once. The total
goes to the frame store with the ready event and is written into the
descriptor when the slot becomes READY. The ingress checker asserts that
no beat of the frame is still in the stages at that point, and compares
S_R with its own sum of the accepted beats.

The ingress checker also builds, from the accepted beats and the named
profile alone, the R that every position of the frame must get. It compares
every tile word written with it at the address the layout gives, for square
and 3D frames, and checks that each word of a frame is written exactly once,
that beat E and no other is taken as the last, and the length-error flag
handed over.

Engine
------

An engine has m lanes, an R' stage, iteration control with one word check for
each word of a band, a skip path, a band-delay FIFO and a sequencer with two
contexts, A and B. A context holds one DECODING frame. A free context takes
the engine's oldest READY slot (lowest sequence number modulo 2^8), judged
from the slot states registered at the start of the cycle, so a slot that
becomes READY in that cycle waits for the next choice.

The sequencer issues one half-iteration at a time, reading one tile word a
cycle, and issues a band every ``BAND_CYCLES`` cycles, max(128/m, 16) at
m = 2 to 8 and 8 at m = 16 (see The sixteen-by-sixteen tile). After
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
   1R1W RAM behind the wrapper, which holds the word exactly as it was read
   (R, V and old D) until emit takes it. From there the whole word and the
   sign y of each sample's R' wait for write-back in a small ring of
   registers, written once and read ``LANE_EMIT_LAT`` cycles later.
2. Word check. There is one word check for each of the band's m words,
   part of iteration control and never clock-gated. It accumulates S1, S3,
   S5, the parity and the smallest ``|R'|`` of its word, and at the band's
   end iteration control decides whether the word is skipped.
3. Receive. Once the skip decision is known, a fixed delay after the read
   (the band's 128/m words plus the word check latency and a few cycles of
   read and decision pipeline), the band's R' values are presented a second
   time, from a delay RAM, to the lanes. The band's decoded words are steered
   onto the lowest lanes (see below), so a band with n decoded words uses
   lanes 0 to n-1. Receive finds the five least reliable positions and fills
   one bank of the magnitude array. A skipped word never reaches a lane, and
   a lane that gets no word of the band keeps its gates closed.
4. Process. Algebraic decoding takes one test pattern a cycle, 16 cycles a
   band, and select scores one candidate a cycle.
5. Emit. The emit feed pops the band's words from the band-delay FIFO and
   forms R' = sat(R + V) again. It uses the same module as the R' stage
   (``ekt_rprime_word``), so the two apply one rule for saturation and for
   shortened positions. Each lane gets the R' and old D of the word it
   received, m positions a cycle, and forms W, V and D.
6. Write-back. Each word is written back to its own address at a fixed
   latency after it was read, with V and D taken from the lane it was
   steered to. The samples of a skipped word come from the skip path, which
   computes D = y and V from A and beta without any lane logic, so
   skipping a word leaves the lanes' gates closed while every sample is
   still written exactly once.

Each band carries its context, half-iteration number and profile fields down
the pipeline, so two frames with different profiles can share the pipeline
with no flush between them. The fields wait in the band ring, a small array
of band records written when the band starts. The receive, emit and
write-back stages each follow the ring with a stage follower
(``ekt_stage_follower``), which fires a fixed number of cycles after the
band's start time, reads the band's record and walks its reads 0 to span
(the record's ``band_span``, 128/m - 1 for a square band). The
receive and emit followers also delay the band's steering (used lanes and
src) by the RAM read latency, to meet the read data. Each of these registers
loads only as the band's first word passes it, once a band, so they stay
still while the engine is idle.

In the 3D code a band record names its pass (``band_pass``: row or X,
column or Y, Z), its component (``band_comp``: the square code, X and Y
lines of 32, Z lines of 16), whether the frame is 3D (``band_cube``), its index, its last read count
``band_span`` and a mask ``band_whole`` of its lines that are shortened
throughout. The R' stage reads the pass and tile row r with every read, and
write-back addresses its writes through ``ekt_band_addr`` with the band's own
pass, cube, index and read count, as the sequencer does for the reads.

Every sample stream inside the engine (check, receive and emit) carries a
valid mask of m bits, common to all lanes. Square, X and Y words set every
bit. In a Z band, read z gives lane c sample (r, c) of the word at slot
z mod m and sets only that bit, so for m = 8 reads 0 to 7 set bits 0 to 7 and
read 9 sets bit 1 again. The R' stage and the emit feed both take R' and
the mask from ``ekt_rprime_word``, which puts the lane's sample in every slot
of a Z cycle. It is given tile row r of the word as well as the whole word.
The R' stage registers that row beside the word after the read, while the
emit feed selects it at the FIFO's output. Only the slot in the mask counts,
and the other slots carry copies rather than zeros because the copies cost no
logic.
Note that the skip path's changed flag of a Z line ORs over every slot, which
is right only because every slot holds the same sample.

The band-delay FIFO holds each word exactly as it was read, in lane order for
row and column bands and in tile order for Z bands. A Z band has to write
back the m - 1 tile rows it did not decode, and their V cannot be rebuilt
from R' once R + V has saturated. (With Q = 5, R = 15 and V = 31 give R' =
31, and R' - R would store V = 16.) The emit feed therefore forms R' again
at the FIFO's output with ``ekt_rprime_word``, which also gives the y of
every sample in place, and the ring of held words carries whole samples with
their y. Write-back builds every word from the held copy. A row word is line
i at tile row i, a column word line i at tile column i, and a Z word is the
held word with sample (r, c) replaced by line c's V and D at the read's slot,
taken from its lane or from the skip path. The skip path works on the lines
of the band as before, so in a Z band it sees sample (r, c) of the held word
in every slot of line c.

Holding whole words and forming R' twice adds these registers at m = 8 and
Q = 5. The FIFO keeps its width of 2Q + 2 bits a sample.

=========================================  =======  ==========================
register                                   flops    reason
=========================================  =======  ==========================
held-word ring and its input register      2,304    6 more bits a sample
(6 words of 64 samples)                             (whole sample and y)
R' stage output R' word                    384      R' beside the word as read
R' stage tile row of a Z read              96       Z sample pick
band ring (8 records)                      96       pass, cube, index, span,
                                                    component, line mask
emit feed payload, read count, mask        42       Z pick and forcing
spans, masks, Z flags, write-back fields   56       span walk, Z merge
=========================================  =======  ==========================

=========================  ==================================================
module                     contents
=========================  ==================================================
``ekt_engine``             band ring, steer stage, lanes and the units below
``ekt_sequencer``          contexts, slot take, band issue and read addresses
``ekt_rprime_stage``       read data, transpose, tile row of a Z read, and
                           the registers around ``ekt_rprime_word``
``ekt_rprime_word``        R', Z sample pick and valid mask of one word, in
                           the R' stage and again in the emit feed
``ekt_iteration_control``  word checks, skip rule, stopping rule, skip counts
``ekt_lane_steer``         lane permutation of one band's skip mask
``ekt_receive_feed``       receive delay and the lanes' receive inputs
``ekt_emit_feed``          band-delay FIFO, R' formed again by
                           ``ekt_rprime_word``, the lanes' emit inputs, ring
                           of held words and y
``ekt_write_back``         skip path, merge, transpose back, Z row merge and
                           write
``ekt_stage_follower``     ring walk of the receive, emit and merge stages,
                           and the steering delayed with the band
``ekt_word_check``         S1, S3, S5, parity and smallest ``|R'|`` of one
                           word, one per lane inside iteration control
``ekt_skip_path``          V, D and changed flags of skipped words, inside
                           write-back
``ekt_band_delay``         fixed-latency word FIFO on the RAM wrapper, for the
                           receive delay and the band-delay FIFO
``ekt_alpha_adapt``        S_C and N_B sums and coefficient A of both contexts
``ekt_coef_divide``        sequential divider of A, inside ``ekt_alpha_adapt``
=========================  ==================================================

Lane steering
-------------

Word i of a band (tile row i in a row pass, tile column i in a column pass)
is decoded when its skip bit is clear. The decoded words of a band go to
lanes 0, 1, 2 and so on in order of i, and the lanes above them stay idle.
Lane j takes word src[j], and decoded word i goes to lane dst[i], the number
of decoded words below i. For example, at m = 8 a band whose words 0, 2, 4
and 7 are decoded uses lanes 0 to 3 with src = 0, 2, 4, 7, and a band with
only word 5 decoded uses lane 0. Consecutive bands then keep the same low
lanes busy, so their receive, process and emit stages overlap and a lane
costs 16 cycles a band instead of the whole lone-band span.

``ekt_lane_steer`` forms the permutation from the skip mask. A lane is used
when some decoded word names it, so the count of decoded words, which runs to
m, is never held in log2(m) bits. The skip mask arrives 22 cycles after the
band's first read at m = 8. It is registered, the permutation is formed in the
next cycle and written into the band's ring record (used lanes, src and dst),
and the receive stage reads the record at cycle 25. Steering therefore adds no
cycle to the band schedule. Three m-to-1 muxes apply it in front of registers
that the lanes need anyway. The receive feed gives lane j the R' words,
syndromes and parity of word src[j], the emit feed gives it the R' and old D
of the same word, and write-back takes word i's V and D from lane dst[i] and
puts the band's codeword and changed flags back in word order for iteration
control.

Shortening inside a word is the same for every word of a band and travels in
the band information, so a lane's result does not depend on which word it is
given. Wholly shortened words are always skipped and never steered, so a band
of them uses no lane. A band with every word decoded gets the identity. Each
band's record carries its own permutation and each stage reads the record of
the band it serves, so the last band of one context's half-iteration and the
first band of the other's can follow each other with different passes and
profiles. The permutation fields are not reset. A stage reads only records
written since reset, because its pointer must trail the ring's write pointer.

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
produced by ``scripts/gen_gf_tables.py``, and each generated file says so on
its first line.

Lines of the three-dimensional code run on the same lanes. The band
information carries the band's component, which gives the word length n
(128, or 32 for X and Y lines and 16 for Z lines) and the field. A receive
and an emit word come with a mask of their valid samples, all ones for square,
X and Y bands and one bit for a Z band, whose lane gets one sample a cycle.
The position of sample k is base + k, where the base starts at 0 and grows by
m after every word whose mask has bit m-1 set, so a Z sample read in cycle z
sits at position z. Receive keeps invalid samples out of the five-least
search and writes only valid samples into the magnitude banks, which hold one
entry per position with a write enable per sample. Emit counts the ``|W|``
sum, the beta count and the changed flag over valid samples only, and a
band's last emit word is the one that holds position n-1. The V, W and D of an
invalid sample are left as they come out, because write-back takes only the
valid one.

We start every band at the time a band of 128/m words would start, counted
from its first receive word, whatever its length. Bands of 4, 8, 16 or 128/m
words can then follow each other every ``BAND_CYCLES`` on one schedule, and
a short band cannot overtake the patterns of the band before it in
algebraic. The receive stage therefore times the band start from
``rcv_first`` and no longer reads ``rcv_last``, which the lane checker still
checks.

A line has t = 1, so algebraic takes the square code's t = 1 path with
sigma1 = S1. At the start it looks up the S1 terms of the five positions in
the line's own field, and S1 of the word comes zero-extended in the 7-bit
field with S3 and S5 at zero. The one root is at n - 2 - log S1, from the
line's log table in the stage before the result, and it is rejected when it
falls below the shortening. Select keeps the parity bit of a line at mask
position n-1 and looks up its magnitude there, so mask positions from n
upwards stay clear. For example, an X line with S1 = 1 has its root at
position 30, and with S1 = alpha^30 at position 0, which is rejected for any
shortening above 0. The word checks use the same position rule and S1 terms,
selected by their ``in_comp`` input.

=========================  ==================================================
module                     contents
=========================  ==================================================
``ekt_lane``               three clock gates and the four stages below
``ekt_receive``            sort keys, list of five, magnitude banks
``ekt_algebraic``          16 patterns, Peterson's method, table root finder
``ekt_select``             metrics, decision and three competitors, handoff
                           buffer to emit
``ekt_emit``               W, scaling by A, saturation, V and D, and the
                           word's ``|W|`` sum and beta count
``ekt_clock_gate``         latch-based clock gate
``ekt_gf_mul``             GF(2^7) multiplier
``ekt_gf_inv``             GF(2^7) inverse, one register stage inside
``ekt_gf_position_rom``    S1, S3, S5 terms of one position, also used by the
                           word checks
``ekt_gf_log_rom``         log table
``ekt_gf_quadratic_rom``   root of u^2 + u = c, indexed by log c
``ekt_gf_cubic_rom``       roots of v^3 + v = c, indexed by log c
``ekt_gf_locator_rom``     position of an error locator
``ekt_gf5_position_rom``   S1 term of a position of a line of 32, GF(2^5)
``ekt_gf5_log_rom``        log table of GF(2^5) on x^5 + x^2 + 1
``ekt_gf4_position_rom``   S1 term of a position of a line of 16, GF(2^4)
``ekt_gf4_log_rom``        log table of GF(2^4) on x^4 + x + 1
=========================  ==================================================

The lane's timing is fixed by two constants in ``ekt_params.vh``:
``LANE_EMIT_OFS``, the cycles from a band's first receive word to its first
emit input word, and ``LANE_EMIT_LAT``, the cycles from an emit input word to
the matching output word. Both depend only on MPAR.

A lone band, one that its lane does not share with the bands before and
after it, keeps the lane enabled from its first receive word to its last
emit write, which is 2 x (128/m) + ALG_LAT + 25 cycles, 61 at m = 8 and 37
for a square band at m = 16 (see Late replay). To
keep it short, receive forms its sort keys in the stage that takes the input
word, and select adds a candidate's six metric terms in one stage.

==============================  ==========================
step (m = 8)                    cycles after the first word
==============================  ==========================
receive words                   0 to 15
five least final, band start    19
algebraic results               23 to 38
select list final               41
handoff to emit                 41
emit input words                41 to 56
last emit write                 60
==============================  ==========================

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

Synthesized builds have one more gate in every RAM that is a single row of
more than eight fakeregfile_64x64 macros, which at m = 16 means each frame
store slot and band-delay FIFO (48 macros each). The RAM's read enable opens
the gate, the gated clock drives the read clock of all 48 macros, and their
own read enables are tied high. We do this because one cell cannot drive 48
read enable pins within the cycle, while a gated clock is a clock net that
clock tree synthesis buffers. It also keeps the macros' read clock still in every
cycle without a read. The test enable of this gate is tied low, because the
macros are in no scan chain and forcing it open would not change the read
data. The 64-word receive delay at m = 4 (two macros) and every
fakeregfile_128x64 array keep their read enables on the ungated clock.

A lane counts as clock-enabled in a cycle when any of its three gates is
open. When an engine holds no frame its lanes hold no band, so every gate
closes within 16 cycles. ``make power`` found every gate closed in the first
cycle in which the engine was idle. At m = 16 a band of at most eight words
reaches the lane late, so that its receive gate runs straight into its
process gate (see Late replay).

Iteration control
-----------------

Iteration control is one unit per engine. It makes the skip decision for
each word of a band, collects the codeword and changed flags of each pass
per context, decides after each pass's last write-back whether the frame
continues or stops (the algorithm's stopping rule), and writes the passes
used and the failure flag into the descriptor. It counts skipped words of
row passes and 3D X passes together, of column and Y passes together, and
of Z passes on their own (``skip_z_inc``).

The word checks take the samples of the check stream with their valid mask
and the component of the band on the stream (``check_band_comp``). That is
not the band being decided (``check_comp``), because a band's first words
arrive two cycles before the previous band's skip decision. A band of TILES
words has its word-check result WCHK_LAT cycles after its last word, which
is the time the ring's receive, emit and merge offsets were built for. A
shorter band (an X or Y band has 32/m words) has its result earlier, so we
hold it and release the skip decision at the same time after the band's
first word as for a band of TILES words. A shift register of the first-word
strobe, TILES + 2 bits long, gives that time. The held result cannot be
overwritten before its release, because the next band's result comes at
least BAND_CYCLES + 3 cycles after the first word.

The skip value magnitude is min(VMAX, (A x beta[h] + 64) >> 7), formed from
the A that the check stage reads by the band's context. It is registered a
cycle after the skip mask, to keep the 8 by Q+1 bit multiply out of the word
check path, and goes into the band's record with the lane steering. For a
band of an adaptive frame iteration control also reports the band's beta
positions from skipped words, n - s for each skipped word that is not
wholly shortened (n = 128, 32 or 16 by the band's component), two cycles
after the mask and tagged with the band's context and sequence number.

Each context keeps the codeword and changed flags of its last three passes.
The sequencer tells iteration control which contexts hold a 3D frame
(``ctx_cube``), which stays valid for every flag of a pass because a context
takes its next frame only after the stop. A square frame has converged
after pass h (h of 2 or more) when passes h-1 and h decoded to codewords
with no D bit changed, and stops at pass 2L. A 3D frame needs passes h-2,
h-1 and h (h of 3 or more), and stops at pass 3L. At the limit a 3D frame's
failure flag is clear only when passes h-2, h-1 and h decoded to codewords
and passes h-1 and h changed no D bit. Checking only the last two passes
would pass a frame whose last Y pass moved a Y-by-Z grid of bits and left
X lines with odd parity.

Adaptive coefficient
--------------------

Emit and the skip path scale W by the effective coefficient A of the
algorithm chapter. One ``ekt_alpha_adapt`` per engine holds A for both
contexts, and the receive feed and the check stage read it by the band's
context, at the points where they took alpha from the band record before.
A cannot travel with the band from its issue. With one context active, band
0 of half-iteration h is issued three cycles after the decision on h-1, and
an adaptive A(h) needs the sums of h-1 and a division first. The receive
feed loads A into the band information at its hit, and the check stage reads
it every cycle, so the skip decision uses the A read in the cycle before
``skip_valid``.

Each context keeps these registers. A take loads the frame's fields from
the descriptor, clears the sums and sets A(1) = 8 x alpha[2].

==========  ==========  =================================================
register    bits, Q=5   contents
==========  ==========  =================================================
active      1           set at the take, cleared at a stop decision
ADAPT       1           the frame's ADAPT bit
seq         8           the frame's sequence number (``DS_SEQ``)
slot        2           the frame's slot, for its alpha and beta tables
S_R         18          from the descriptor (``DS_SR``), written by ingress
                        before the slot became READY
S_C         23          ``|W|`` sum of competitor positions, this pass
N_B         15          beta positions, this pass
A           8           coefficient of the current half-iteration
==========  ==========  =================================================

Statistics reach the sums from two sides. The lanes give ``out_wsum`` and
``out_bcount`` with every output word, and that word is merged by write-back
in the same cycle, so the merging band's context and sequence number tag
them. An adder tree of three register stages (inputs, the two halves of the
lanes, the total) adds them across the lanes. Iteration control gives the
skipped words' beta positions of each band. A statistic is added only when
its sequence number is that of the frame its context holds. A take
therefore drops whatever the previous frame still has in flight, and
nothing of one frame reaches the sums of another. For a frame with ADAPT
clear every statistic is zero, so the tree does not toggle.

At a continue decision on half-iteration h-1 (h = dec_half + 1), a frame
with ADAPT clear gets A(h) = 8 x alpha[a] two cycles later. An adaptive
frame runs through the steps below. Cycles count from the last write-back
of h-1 (cycle w), and the timing is the same at every m.

=========  ==========================================================
cycle      step
=========  ==========================================================
w - 1      last lane statistics of h-1, with the merge of the last word
w + 1      continue decision
w + 3      last statistics in the sums, snapshot of S_C and N_B, sums
           cleared
w + 4      N_B x beta[h] and alpha[a] x S_R
w + 5      E(h) and N = 8 x alpha[a] x S_R
w + 6      divider start, or A = 8 x alpha[a] at once when E = 0
w + 16     quotient min(255, floor(N / E))
w + 17     A(h) in the context's register, ``coef_update``
=========  ==========================================================

The first statistics of half-iteration h come from the skip decision of its
band 0, so they always land after the snapshot. The first reads of A(h) are
later than w + 17 at every m, and the margin is smallest at m = 8 with one
context active.

===  ====================  ===================  ==========
m    skip decision read    receive feed read    margin
===  ====================  ===================  ==========
8    w + 24                w + 28               7
4    w + 40                w + 44               23
2    w + 72                w + 76               55
===  ====================  ===================  ==========

``ekt_coef_divide`` is a restoring divider. It compares the numerator with
E << 8 first, so a quotient of 256 or more shows up as a ninth quotient bit
and is clamped to 255, and then gives one quotient bit a cycle. Each step is
one subtract of EST_W + 8 bits (32 at Q = 5, 33 at Q = 6). The result comes
with ``done`` ten cycles after ``start``. One divider serves both contexts.
Their continue decisions are at least one half-iteration's reads apart,
(128/m)^2 cycles, and the whole pipeline above takes 16.

A few cases need care.

* A take and a decision result can fall in one cycle, for different
  contexts. The take wins and the result is held for one cycle. The engine
  test ``eng_adapt_take_collision`` makes it happen.
* A result whose context has taken another frame since its decision is
  dropped, with no write and no ``coef_update``. A and the sums of the new
  frame stay as the take set them. The schedule never produces this, because
  a context takes a new frame only after a stop decision, but the guard
  costs one compare of sequence numbers.
* A is never computed at a stop decision, because the context may take its
  next frame in the following cycle, and that frame must start with
  8 x alpha[2].

``coef_update`` pulses once per half-iteration of every frame, in the cycle
in which ``coef`` first shows the new A, with the context, the frame's
sequence number, h and the value. For h = 1 that is the cycle after the
take. A frame that stops at h has had exactly h pulses. The bound checkers
use it to assert that every read of A by the receive feed and the check
stage finds the A of the band's own frame and half-iteration
(``a_rcv_coef_final``, ``a_check_coef_final``), that A(1) is 8 x alpha[2],
that the snapshot equals the statistics tagged for the frame since the last
snapshot with none left in flight, that the divider is idle at every
decision that needs it, and that every adaptive A follows the rule from its
snapshot. The ``coef_divide`` proof of ``make formal`` shows the divider's
quotient right for every numerator and nonzero estimate at reduced widths
(10-bit numerator, 4-bit estimate), by k-induction of depth 20, and the same
property runs as concurrent SVA in every simulation.

Egress
------

Egress waits until the slot at the head of the order FIFO is DONE, so frames
leave in acceptance order whatever order they finish in. When it takes the
slot (DONE to DRAINING) it copies the descriptor into its own registers and
pops the order FIFO in the same cycle, and from then on it uses only the
copy, EXPORT included. It reads the slot band by band, at most one word a
cycle, and counts the corrected bits over the whole matrix. After reading the
last word it frees the slot, which ingress may refill while the frame's last
beats are still leaving.

For a hard frame the D bits of the bands that hold information rows go to a
double-buffered band buffer of m rows by 128 bits. The extractor takes one
row at a time, shifts it right by s_c and cuts it into chunks of up to 32
bits, and the packer appends each chunk to a 32-bit accumulator, so rows
join with no gap. A full accumulator becomes a beat, and the frame's last
beat carries the status on TUSER.

An exported frame goes through ``ekt_egress_soft`` instead. There every
sample of the word read becomes one byte in the capture stage. Bit 7 is D,
bit 6 is the sign of R + V, and bits 5:0 are min(``|R + V|``, VMAX), which
equals ``|sat_VMAX(R + V)|`` because the saturation is symmetric. A tile of
bytes is written into a soft band buffer of 2 halves by m rows by 128 bytes
(``ekt_egress_soft_buffer``, which also serves m = 16), and a row of it is
selected, shifted right by s_c bytes, cut into chunks of up to 32 bytes and
packed into 256-bit beats, with the bytes past the end of the last beat
zero. The soft unit has no control of its own. A soft position
and a hard bit are the same position, so egress drives the soft capture,
buffer writes, row and shift loads and accumulator from the hard path's own
enables, and a byte moves in the cycle in which the bit of the same position
would move. For example, a (128,106) frame with s_c = 10 has rows of 96
positions, and each row gives three chunks and three beats on either stream.

Each kind of frame writes only its own registers. The soft capture, soft
buffer, soft row and shift registers and soft accumulator are enabled only
while the descriptor copy has EXPORT set, and the hard capture, band buffer,
row and shift registers and accumulator only while it is clear. The read
port, the tags, the half flags, the chunk and accumulator counts and the
corrected-bit count are common.

Both streams share one output queue, the four-entry flop FIFO that paces the
packer. An entry holds the fields below. Only the head entry is offered, on
the stream its port bit names (``m_axis_tvalid`` for a clear bit and
``m_soft_axis_tvalid`` for a set one), and it is popped when that stream
accepts it. At most one TLAST beat is therefore accepted in a cycle, and a
stalled stream holds back every younger frame on the other one. The frame
event for the CSR is a TLAST beat accepted on either stream.

==========  =====  ===========================================================
field       bits   contents
==========  =====  ===========================================================
data        256    the soft beat, or the hard beat in the low 32 bits and zero
                   above
TLAST       1      last beat of the frame
TUSER       32     the status word on the TLAST beat, zero on every other beat
port        1      1 for ``m_soft_axis``, taken from the EXPORT copy
==========  =====  ===========================================================

The queue storage is not reset, so both TVALIDs and TLASTs are formed with
the queue's empty flag, and they are known from the first cycle after reset.

As for a hard frame, egress goes back to idle in the cycle in which it
pushes an exported frame's TLAST beat into the queue. The next frame can be
taken from the following cycle and read while the last beats of the
previous one still wait in the queue. The soft path adds no stage to the
hard path, because the byte forming (a (Q+2)-bit add, a conditional negate
and a clamp) sits between the read data and the capture register, where the
hard path has little more than the engine multiplexer.

The soft path adds these flops at m = 8. The soft buffer scales with m
(4,096 flops at m = 2 and 8,192 at m = 4) and the capture register with
m^2.

=============================  =======
register                       flops
=============================  =======
soft band buffer               16,384
soft capture (one tile)        512
soft row and shifted row       2,048
soft accumulator               256
output queue, 225 bits x 4     900
EXPORT copy                    1
total                          20,101
=============================  =======

The 1,024-bit row path at m = 8 is kept to a few multiplexer levels a
stage: a 16-to-1 row select, a byte shift by up to 48 (six levels), and in
the packing stage a 4-to-1 chunk select with its byte mask and an
accumulator shift by up to 31 bytes (five levels). It has not yet been
through synthesis and timing.

A 3D frame is read in the same address order as a square one. Its slot holds
the cube as 512 rows (row 32z + y) by 32 columns (x), so an address splits
into the plane z, the band of m rows within the plane and the word of the
band, and a band is 32/m words. For a 3D frame egress takes the band and word
numbers from these fields instead of the tile row and column, and otherwise
keeps the geometry registers with k = 26 for every plane. A band therefore
holds information rows when its plane is 0 to 10 and its number within the
plane lies between s_y div m and 25 div m. The word number is the column
offset in the band buffer, so a 3D row fills the low 32 bits (or bytes) of a
buffer row, and the extractor shifts it right by s_x and sends its 26 - s_x
positions as one chunk. Each half of the buffer also keeps a flag for plane
10, because the band ending at row 25 ends the frame only in that plane.
Planes 11 to 15 and rows 26 to 31 are read for the corrected-bit count alone.
An unshortened 3D frame, for example, gives 286 rows of 26 bits, 7,436
positions, which leave as 233 beats with 12 positions in the last one.

With the output ready, the TLAST beat of a 3D frame leaves within these
times of the take. The times hold for every s_x and s_y from 0 to 12, and
a_cube_drain_time in the egress checker asserts them. The egress_drain
proof also proves the m = 2 and 4 times, for square and 3D frames alike.

===  ============  ==========================================
m    drain         set by
===  ============  ==========================================
8    438 cycles    band buffer turnaround, at s_y = 0
4    1,034 cycles  reads of every word, T^2 + 10 with T = 128/m
2    4,106 cycles  reads of every word, T^2 + 10 with T = 128/m
===  ============  ==========================================

At m = 4 and 2 extraction keeps ahead of the reads, so a 3D frame drains
like a square one. At m = 8 a half of the buffer turns around in 16
cycles (four reads, the read latency and capture, and up to eight rows),
which is twice the four reads of a band. An information plane then takes 32
cycles to read instead of 16, and the last word is read 172 cycles later
than for a square frame, which gives 256 + 10 + 172 = 438 cycles. Fewer
information rows shorten it, to 310 cycles at s_y = 12, and s_x moves it
by one cycle at most (where the tail beat falls), because every row is one
chunk. Each figure is at most the square frame's G of the exit bound, so
that bound covers 3D frames too.

Exit bound
----------

A frame's time in its engine is bounded by its iteration limit L and the
engine's fixed schedule. We measure it in half-iteration periods P, the
longest time from a context being ready for a half-iteration to being ready
for the next one:

  P = W + (T - 1) B + D + 3

Here T = 128/m is the number of bands of a half-iteration and B =
``BAND_CYCLES`` the cycles between band starts. D is the write-back latency,
from a band's start to the write of its last word. Iteration control decides
one cycle after that write, and the context is ready again one cycle later,
which with the band start register gives the 3. W = (T + 1) B - 1 is the
longest wait of a ready context, because the other context may start one
whole half-iteration just before it, and a band slot may have just begun.

===  ===  ===  ===  =====  =====================  ===================
m    T    B    D    W      P                      2LP + 1 at L = 4
===  ===  ===  ===  =====  =====================  ===================
8    16   16   91   271    605                    4,841
4    32   32   139  1,055  2,189                  17,513
2    64   64   235  4,159  8,429                  67,433
===  ===  ===  ===  =====  =====================  ===================

From these the following bounds hold for every frame.

- A READY slot is taken in the first cycle in which a context is free.
- A frame runs at most 2L half-iterations, because iteration control stops
  it at half-iteration 2L, so its slot is DECODING for at most 2LP + 1
  cycles.
- A READY slot waits at most 16P + 2 cycles, the longest that a frame held
  by a context can still run (L = 8).
- An idle egress takes a DONE slot at the head of the order FIFO in the
  cycle after it becomes DONE, and a DONE head that waits behind an older
  frame is taken at the latest in the cycle after that frame's TLAST beat
  leaves.

Egress drain
  Egress reads every word of the slot, one a cycle from the second cycle
  after the take, because the corrected-bit count covers the whole matrix,
  and the TLAST beat waits for the count. The last word is read T^2 + 1
  cycles after the take and the count is complete 7 cycles later. A tail
  beat and the output queue add one cycle each, which makes T^2 + 10.
  Extraction cuts each information row into chunks of up to 32 positions,
  one a cycle. The first chunk is packed T + 8 cycles after the take, and a
  row of k - s_c positions takes ceil((k - s_c) / 32) chunks. The longest
  frame for extraction has 120 rows of four chunks (the (128,120) code with
  no shortened row and at most 23 shortened columns), and its TLAST beat
  leaves T + 489 cycles after the take, after a tail beat. An exported frame
  runs through the same cycles, because its bytes move with the hard path's
  enables. When every stream accepts the queue's head beat as soon as it is
  offered (both TREADYs high is the usual case), the TLAST beat of every
  frame, hard or exported, therefore leaves within

    G = max(T^2 + 10, T + 489)

  cycles of the take. That is 505 cycles at m = 8, set by extraction, and
  1,034 and 4,106 cycles at m = 4 and 2, set by the reads. The 505 cycles
  at m = 8 belong to the largest output, 450 beats on either stream. At
  m = 8 the unshortened (128,106) frame, 352 beats, needs 456 cycles,
  because its reads wait for the band buffer and its count ends after its
  last chunk.

  Under that condition the queue holds no beat of an older frame once the
  next frame's beats arrive, because the older frame's TLAST beat leaves
  in the cycle after it is pushed. A frame taken while an older exported
  frame's beats wait on a stalled ``m_soft_axis`` (or the other way round)
  waits for them, as the output order requires. That wait is outside G,
  which the ``egress_drain`` proof and ``a_drain_time`` judge only under the
  condition above.

Ingress
  A frame of its expected length is READY within I cycles of its TLAST beat.
  The gearbox holds at most 96 samples after a beat, so the last segment
  leaves it within 4 cycles, and the last band is full in the band buffer 3
  cycles later. For a square frame at m = 8 the writer has finished the
  previous band by then, because a band takes at least 24 cycles to leave
  the gearbox (three or four segments a row) and 16 cycles to write. The
  last band's T words and the writer's drain then give I = T + 12 = 28. At
  m = 4 and 2 the writer is slower than the input and may still have the
  previous band to write, which gives I = 2T + 7 (71 and 135). A frame whose
  TLAST comes early also waits for its erasure fill, one segment of 32
  columns a cycle, and is not covered by I.

  A 3D frame has a bound of its own. Its rows are single segments that
  leave the gearbox two a cycle, so a half of the band buffer with fewer
  than 32T samples (T beats) fills faster than the writer can empty it.
  That is every 3D half at m = 4 and 2, as for square frames, and at m = 8
  a plane with fewer than 512 samples (for example 20 rows of 20 at
  s_x = s_y = 12). The writer can then still
  owe the whole half before the last when the TLAST beat comes. We count
  from the cycle in which the gearbox passes the last row of that half. The
  half is full 3 cycles later, and its T words, the last half's T words and
  the writer's drain end 2T + 8 cycles after that row. By then the input has
  to bring the N samples of the last half, less the C that the ring holds
  at the end of that cycle (a beat taken in the same cycle included), at 32
  a beat, so the TLAST beat comes at least ceil((N - C) / 32) cycles after
  the row. The last row of a half is odd, and the gearbox never waits inside
  a half, because a half it has started stays free to it until its last
  row. The row leaves either with its even row, taking 2(32 - s_x) samples,
  or alone after its even row left alone, which happens only while the ring
  holds less than a pair. A beat joins the cycle of a row only while the ring
  holds 96 - s_x samples or fewer, so C is at most 64 + s_x after a pair and
  below 64 after a lone row. Hence

    I = 2T + 8 - ceil((N - 64 - s_x) / 32)

  is largest for the smallest last half, at s_x = s_y = 12.

  ===  ============================  ============  ====  =========
  m    last half at s_x = s_y = 12   beats after   3D I  square I
  ===  ============================  ============  ====  =========
  8    one plane, 20 rows of 20      11            29    28
  4    16 rows of 20                 8             64    71
  2    8 rows of 20                  3             133   135
  ===  ============================  ============  ====  =========

  Two other cases give less. When the gearbox waits for the release of the
  half two before the last (the last plane's half is never opened early at
  m = 8), the whole last half except the 96 samples in the ring comes in
  after that release, which gives 2T + 6 - ceil((N - 96) / 32) (28, 63 and
  132). A writer that owes nothing at the TLAST beat gives T + 11. At m = 8
  planes of 512 samples or more stay at 27 cycles or below by the same
  count. For example, ``top_3d_max_shorten_m8`` at
  seed 10 sends an s_x = s_y = 12 frame with gaps whose plane 14 leaves the
  gearbox 11 beats before the TLAST beat with 48 samples of plane 15 in the
  ring. Plane 14 is full 8 cycles before the TLAST beat, planes 14 and 15
  take the writer 32 cycles, and the slot is READY 29 cycles after the TLAST
  beat. a_ingress_time (top checker) takes each frame's code from its claim
  and checks square frames against 28, 71 and 135 and 3D frames against
  29, 64 and 133.

The table sums the parts of a frame's exit with the output always ready,
from the cycle its TLAST beat is accepted to the cycle its own TLAST beat
leaves, for a frame that finds a context free and no older frame still in
flight. L is the frame's own iteration limit. For square frames G and I hold
for every frame size and shortening, so the sum depends only on m and L.

============  ===============================  ===============  ===============  ===================================
part          from, to                         cycles           m = 8            known by
============  ===============================  ===============  ===============  ===================================
ingress       TLAST beat in, slot READY        I                28               argued above, checked by
                                                                                 a_ingress_time
context       READY, taken by a context        0                0                proved (exit_bound)
decoding      taken, slot DONE                 2LP + 2          4,842 at L = 4   proved (exit_bound)
                                                                9,682 at L = 8
egress take   DONE, taken by egress            1                1                proved (frame_order)
drain         taken by egress, TLAST beat out  G                505              proved at m = 2 and 4
                                                                                 (egress_drain), checked by
                                                                                 a_drain_time
whole         TLAST beat in, TLAST beat out    I + 2LP + 3 + G  5,376 at L = 4
                                                                10,216 at L = 8
============  ===============================  ===============  ===============  ===================================

At m = 4 the whole bound is 71 + 2LP + 3 + 1,034 with P = 2,189, and at
m = 2 it is 135 + 2LP + 3 + 4,106 with P = 8,429, which is 18,620 and
71,676 cycles at L = 4. The proofs are unbounded, by k-induction, and the
verification chapter gives their sizes.

Two cases add to the sum. A frame that finds both contexts of its engine
busy waits for one of them, at most 2L'P + 2 cycles, where L' is the larger
limit of the two frames held (16P + 2 at L' = 8). This wait is argued from
the decoding bound and checked by a_exit_bound. A frame behind older frames
is taken by egress by cycle max(d + 1, X' + 1), where d is the cycle it
becomes DONE and X' the cycle in which the TLAST beat of the frame before it
leaves (proved, egress_drain and frame_order), and its own TLAST beat leaves
G cycles later at most. With N older frames not yet sent when its TLAST beat
is accepted, at most 3 x NENG, this adds at most N(G + 1), with L taken as
the largest limit among those frames.

3D frames and mixed engines
  A 3D pass has 512/m X or Y bands or 1,024/m Z bands, and its last band is
  written back D' = D - T + span + 1 cycles after it starts, where span is
  its last read count (32/m - 1 for X and Y, 15 for Z). The wait of a ready
  context is set by the other context's longest pass, W = (T' + 1) B - 1,
  with T' = T while the other context holds square frames and T' = 1,024/m
  once it holds a 3D frame. Each pass then lasts at most its wait, its own
  bands less one times B, its D' and 3 cycles. At m = 8 the waits are 271
  and 2,063 cycles, and the passes last as follows.

  ==============================  =====================  ===================
  pass                            other context square   other context 3D
  ==============================  =====================  ===================
  square (16 bands, D' = 91)      605                    2,397
  X or Y (64 bands, D' = 79)      1,361                  3,153
  Z (128 bands, D' = 91)          2,397                  4,189
  ==============================  =====================  ===================

  A square frame beside a 3D frame is therefore DECODING for at most
  2L x 2,397 + 1 cycles, 19,177 at L = 4, against 4,841 in an engine that
  holds only square frames. A 3D frame's iteration takes at most 5,119
  cycles beside square frames and 10,495 beside a 3D frame (41,981 at
  L = 4). A READY slot waits at most the longest frame that a context can
  still run, which in an engine that holds a 3D frame during the wait is
  5 x 10,495 + 2 = 52,477 cycles at m = 8. The square figures of the table
  above hold only for engines with square frames alone. The exit_bound
  proof, ``a_wait_bound``, ``a_frame_time`` and ``a_exit_bound`` take each
  pass's wait from the code of the frame the other context held meanwhile.
  The ingress part of a 3D frame's exit is its own I (29, 64 and 133 cycles
  at m = 8, 4 and 2), one cycle more than a square frame's at m = 8 and less
  at m = 4 and 2.

CSR
---

The CSR is an APB4 slave. Each profile has staging registers, written by
software, and an active copy loaded from them by a commit. Ingress snapshots
the active copy, so a profile rewritten while frames are in flight takes
effect from the next frame that names it after the commit, and never tears.
The fields are encoded so that no invalid value can be held, and every
profile resets to a valid value.

EXPORT (bit 17 of PROF[p].CTRL) is staged and committed like every other
profile field and sits at ``PF_EXPORT_BIT``, the top bit of the profile
vector, so it reaches the descriptor with the rest of the snapshot and only
egress reads it. The counters, the histogram and the interrupt causes take
egress's frame event, which is a TLAST beat accepted on either output stream.
Egress offers only the head of its one output queue, so there is never more
than one such beat in a cycle.

The address is decoded in the setup phase into a few registers, so that the
access phase only applies a write or drives PRDATA from them. PREADY is low
while ``rst_n`` is low, and a master may hold its transfer through the
reset. So the decode also runs in every reset cycle in which PSEL is high,
whatever PENABLE is, and the held transfer completes with its effect in the
first cycle after the reset.

Encoder
-------

The encoder has its own pair of streams and shares only the profiles with
the decoder. It takes one information beat and sends one coded beat a cycle.
It is a short pipeline whose only state machine is the input control (IDLE,
DATA, FILL after an early TLAST, DROP after a missing one), so the parity
rows of one frame leave while the next frame is being encoded.

==================  =========================================  ==========================================
stage               registers                                  work
==================  =========================================  ==========================================
input control       state, row offset, rows left, frame code   TREADY, placement of each beat, zero fill
                    and s_c                                    and drop on length errors
beat                one beat and its placement                 row assembly (shift and OR into the row)
information row     128 bits at absolute columns               row checks, placement, shift down by s_c
coded row           128 bits from column s_c                   column step, snapshot load, queue push
row queue           4 rows                                     ordering between input and output
output gearbox      current row, offset, bits left             32 bits from one row or two
output              TDATA, TLAST, TUSER                        held while TREADY is low
==================  =========================================  ==========================================

Input control and row assembly
  At a first beat the encoder reads the code, s_r and s_c of the named
  profile's active copy, exactly as ingress does, and keeps them for the
  frame. Two counters follow the input: the offset of the next beat within its
  information row (0 to k - s_c - 1) and the rows left. They tell each beat
  how many of its bits finish the current row, which column its first bit
  goes to, and whether the row it finishes is the last one. A 128-bit
  register holds the information row at its absolute columns. Each beat is
  shifted to column s_c + offset and ORed in, and when the row ends inside
  the beat the remaining bits start the next row at column s_c. A row has at
  least 58 bits, so a beat never finishes two rows.

Row checks
  The check bits are linear in the information bits. Check bit i is the XOR
  of the information columns j whose x^(126-j) mod g has bit i set. For
  t = 1 (g = x^7 + x + 1), for example, column 126 feeds only check bit 0,
  and column 119 feeds bits 0 and 1 because x^7 = x + 1 mod g. The masks of
  the 42 check bits of the three codes and of the three overall parities are
  constants that constant functions in ``ekt_enc_code.vh`` compute from the
  generator polynomials. A finished row therefore gets every check in one
  cycle, however its bits were split across beats, and rows of any length go
  through at one beat a cycle. The checks are placed at columns k to 126,
  highest degree first, the parity at column 127, and the coded row is
  shifted down by s_c so that bit 0 is the first transmitted column.

Column registers
  Each of the 128 columns, counted from s_c, has a 21-bit check register and
  a parity bit. The check state is kept left-aligned, so one register and one
  shift serve the three codes, with the feedback constant of the frame's
  code. As a coded row enters the row queue, every column steps by one bit:
  the feedback is the row's bit XOR the register's top bit, and the register
  shifts left and is XORed with the feedback constant if the feedback is set.
  Row 0 of a frame steps from zero, so the registers are never cleared. The
  parity columns step like every other column, so the checks on checks come
  from the columns.

Snapshot
  The frame's last information row also loads the stepped registers into a
  snapshot, with each column's overall parity (its information parity XOR
  its check bits). The parity rows are read from the snapshot: row k + i
  (i from 0) is the top bit of every column after i left shifts, and row
  127 is the parity bits. The column registers meanwhile take the next frame.
  A frame's last row waits in the coded row stage while the snapshot still
  holds the previous frame's parity rows, and the input side stops with it.
  With the 4-row queue it never waits, because a frame has at least 57 rows
  before its last, so some of them have already left through the output
  gearbox, which takes them only after the parity rows before them. The
  bound checker asserts both rules, and ``enc_deep_queue`` builds the
  encoder with a 64-row queue (parameter QUEUE_DEPTH), where last rows do
  wait.

Output gearbox
  The gearbox holds the current coded row and the offset of its next bit.
  Each cycle it sends 32 bits, and a beat that crosses the row's end takes
  its upper bits from the next row, which is the head of the row queue or,
  after a frame's last information row, the snapshot. A frame's last row ends
  with a TLAST beat padded with zeros, and the next frame's first row is taken
  in that same cycle.

The whole input side advances together and stops only while a coded row
waits for a free queue entry (or a last row for the snapshot), and TREADY is
low then. An information row is shorter than its coded row by 8 to 22 bits,
so the input side is the faster one, the queue fills, and the output sets
the pace. With the input offered and the output ready, the output sends a
beat in every cycle of a frame and in the cycle after its TLAST beat, so
back-to-back frames leave with no idle cycle and the largest frames every
512 cycles (``make test TEST=enc_rate``). From an idle encoder the first
output beat can be taken 6 cycles after the input beat that completes row 0,
which is 7 cycles after the first beat for rows of up to 64 information
bits.

The column registers and the snapshot hold 2 x 128 x 22 flops, most of the
encoder. Every data register loads only when its stage moves (the column
registers only when a row enters the queue), so an idle encoder does not
toggle. The bound checker asserts for each stage that its registers keep
their values in any cycle in which the stage does not move. Control state,
TLAST and TUSER are reset, and data registers are not.
While ``rst_n`` is low TREADY and TVALID are low, and a frame in flight is
lost.

Three-dimensional code
  A first beat whose profile has CODE = 3 goes to a path of its own
  (``ekt_enc_cube``), and every other frame to the square path above, which
  is unchanged. A first beat waits while the other path is inside an input
  frame, and is taken only when both paths and the order queue could take
  it, so that TREADY does not depend on TUSER. The order queue (``ORDER_DEPTH`` =
  8 entries of one bit) records the kind of each accepted frame, and the
  output takes its beats from the path at the queue's head and pops it with
  the TLAST beat. With the default row queue of 4 rows the order queue never holds more
  than two frames, as we show
  below, so it never fills and square traffic gives the same beats in the
  same cycles as before.

  ================  ============================================  ==========================================
  stage             registers                                     work
  ================  ============================================  ==========================================
  input control     state, beat count, last beat, s_x, s_y        TREADY, zero fill and drop as above
  bit buffer        96 bits and fill level                        up to two rows of 26 - s_x bits a cycle
  rows              two 26-bit rows at their columns              X checks, Y step, Y parity rows
  plane stage       two 32-bit rows, 1,024 Z lines of 5 bits      Z step, Z parity planes
  packer            queue of 8 pairs, 128-bit buffer, fill level  32 bits a beat from one to three rows
  output            TDATA, TLAST, TUSER                           held while TREADY is low
  ================  ============================================  ==========================================

  The index of the frame's last input beat is (26 - s_x)(26 - s_y) x 11 - 1
  divided by 32, a 5 by 5 bit product and two shifted adds, which we register
  in the two cycles after the first beat. The third beat cannot arrive
  earlier and every 3D frame has at least 68 beats, so the stale value is
  never compared (a checker assertion).

  The bit buffer takes a beat whenever it holds 64 bits or fewer, so TREADY
  depends on registers only. Each cycle it gives the next one or two
  information rows of a plane, never a pair across a plane's end, shifted to
  their columns s_x to 25. With s_x = 12 one beat can complete three 14-bit
  rows, and the third simply waits a cycle in the buffer. The frame's first
  extraction waits for two rows, because a frame that started in the packer
  with a single 31-bit row (s_x = 1) would leave an idle output cycle.

  The X checks come from constant masks over the 26 information columns, as
  for the square rows, with GF(2^5) on x^5 + x^2 + 1. The two coded rows then
  step the plane's 32 Y check registers (5 bits and a parity bit each) twice
  in one cycle, row 0 of the plane from zero. After the row y = 25 the path
  sends the Y parity rows 26 to 31 as three pairs from these registers (row
  26 + i is check bit 4 - i of every column, row 31 the column parities),
  and the next plane's rows wait meanwhile, so the registers need no
  snapshot.

  The plane stage holds the Z check state of all 32 x 32 lines, 4 bits and a
  running parity each (GF(2^4) on x^4 + x + 1). It is kept in two banks by
  the parity of y, 16 entries of 32 lines each, because the two rows of a
  pair are always rows y and y + 1 of one plane and so update one entry of
  each bank. Every row of planes 0 to 10 steps its entry as it passes,
  the Y parity rows included, and plane 0 steps from zero. After the
  frame's last row of plane 10 the stage sends the five parity planes, rows
  s_y to 31 two a cycle, reading one entry of each bank: row y of plane
  11 + p is check bit 3 - p of the lines (x, y), and plane 15 is their
  overall parity. The next frame's rows wait until the last parity row has
  been read. We keep the banks in plain flops rather than behind
  ``ekt_ram_1r1w``, because every cycle reads and writes an entry of each
  bank, and at 2,560 bits a bank is below the size at which the wrapper
  would use a macro anyway.

  The parity rows of each plane are X codewords, and the parity planes are
  X and Y codewords, without any encoding of their own, because each is an
  XOR of codewords. The unit testbench checks every X-, Y- and Z-line of
  every 3D frame besides comparing it with the model.

  The packer cuts each pair to columns s_x to 31 and packs it into one queue
  entry of up to 64 bits. A 128-bit buffer behind the queue takes an entry
  while it will hold 64 bits or fewer after the cycle's beat, and sends the
  low 32 bits. Both placements of the entry are formed from registers, and
  TREADY only selects one. Bits above the fill level are always zero, so the
  last beat of a frame is padded without a mask, and the next frame's first
  entry is taken in the cycle of that beat.

  The output sets the pace. With s_x = s_y = 12, for example, a plane is 20
  rows of 20 bits, 12.5 output beats, and the path makes it in 7 cycles of
  information pairs and 3 of Y parity pairs, and a parity plane in 10
  cycles. Back-to-back 3D frames with the output always ready leave with no
  idle cycle inside a frame or between frames (``enc_cube_rate``, seed 1):

  ======  ======  ============  ===============  ==============================
  s_y     s_x     beats         worst interval   worst idle cycles before frame
  ======  ======  ============  ===============  ==============================
  0       0       512           512              0
  0       1       496           496              0
  0       12      320           320              0
  12      0       320           320              0
  12      1       310           310              0
  12      12      200           200              0
  ======  ======  ============  ===============  ==============================

  ``enc_cube_rate_all`` runs three frames at each of the 169 shortenings and
  finds no idle cycle either (seed 1).

  A first beat is taken only when the square path is idle
  and can advance and the cube path's bit buffer is empty, so only once the
  frame before has been taken in whole. Neither path can take in a whole
  frame while that frame's first beat waits behind another frame at the
  output. Ahead of the row being assembled, the square path holds the
  information row, the coded row, the 4-row queue and the gearbox's current
  row, 7 rows, while the smallest square frame has 57 rows before its last.
  The cube path holds the 8 pairs of its queue, three pair registers and
  160 bits in the packer and its output register, at most 30 rows, while
  the smallest 3D frame has 154 information rows. So when frame n + 1 has
  been taken in, frame n has left, and only then can frame n + 2 start. The
  order queue therefore holds two frames at most, the one leaving and the
  one coming in. It holds two in every back-to-back pair, because the next
  frame is taken in while the frame ahead is still leaving, and each path
  on its own holds at most two frames for the same reason.

  For example, when the output is held before the TLAST beat of a smallest
  square frame (200 beats), a smallest 3D frame behind it is accepted and
  its input stops when the cube path is full. The queue then holds two
  frames, and the next frame's first beat is not taken
  (``enc_order_bound``).

  A queue of two entries would therefore do. With two entries the queue is
  full only while two frames are in flight, and then no first beat could be
  taken anyway, so the ports would behave exactly as they do with eight. A
  single entry is not enough, because the next frame could then start only
  after the TLAST beat of the frame ahead, and its pipeline latency would
  leave 8 or more idle cycles between frames against the limit of 4. The
  8-entry queue takes 18 flops and a 2-entry one would take 6.

  The cube queue's depth is set by the rate and not by frames, because
  every 3D frame has far more pairs than the queue, which holds the end of
  one frame at most with the start of the next behind it. The queue must
  take a pair in every cycle, and ``ekt_fifo`` refuses a push while full
  even when it pops in the same cycle, so it needs at least two entries. The
  rate tests pass with two entries and fail with one. Its 8 entries of 73
  bits take 594 flops with their pointers, and 2 entries would take 150,
  444 flops less.

  The checker derives the bound from QUEUE_DEPTH and CUBE_QUEUE_DEPTH, and
  the encoder testbench reads it from there. With the 64-row queue of
  ``enc_deep_queue`` a whole small square frame fits in the queue, so the
  order queue can hold a third frame, and it does in
  ``enc_order_bound_deep``. An order queue of two entries is then too short,
  and the checker stops such a build at time zero.

  The Z lines take 5,120 flops, the rest of the path about 1,300. Like the
  square path, the cube path loads a data register only when its stage
  moves.

Encoder at m = 16
~~~~~~~~~~~~~~~~~

At m = 16 the encoder takes 64 information bits a beat and sends 128 coded
bits a beat. The square path keeps the stages of the table above and still
takes one row a cycle through the row checks and the column registers. That
is enough for the largest frames, because an unshortened information row is
106 to 120 bits and so spans 1.7 to 1.9 input beats. Three parts change: the
input control can end two rows in one beat, the row queue holds 16 rows, and
the output gearbox is replaced by a bit buffer (``ekt_enc_output_wide``). The
widths come from ``ENC_IN_W`` and ``ENC_OUT_W`` of ``ekt_params.vh``, and at
m = 2 to 8 the encoder is built exactly as before.

Two rows in one beat
  A 64-bit beat ends two rows when a row has fewer than 64 information bits
  (s_c above k - 64) and the current row has at most 64 - (k - s_c) bits
  left. The input control compares the row offset with 2(k - s_c) - 64, a
  frame constant registered at the first beat. On such a beat it sends the
  beat stage the end of the current row as usual and keeps the rest of the
  beat in a continuation register. In the next cycle it sends that rest as a
  beat of its own, which starts a row at column s_c, holds the whole second
  row and spills into the third. TREADY is low in that cycle. A row of 64
  bits or fewer also ends in a frame's first beat, which cannot happen at
  m = 8, so the first beat's placement is taken from the named profile in
  full. The bound checker asserts that a split follows only a beat with room
  for a whole row after the current row's end, that its rest goes in the
  next cycle the input control moves, and that TREADY is low meanwhile.

Row queue
  ``QUEUE_DEPTH`` defaults to 16 rows at m = 16 (4 below). An entry is the
  coded row, its width and its last flag, 137 bits, so the queue takes 2,192
  flops.

Output bit buffer
  ``ekt_enc_output_wide`` holds up to 255 bits in a 256-bit buffer with a
  fill level. It takes the next row (80 to 128 bits, from the queue or, after
  a frame's last information row, from the snapshot) in every cycle in which
  it will hold fewer than 128 bits after the cycle's beat, and sends the low
  128 bits whenever it holds 128 bits or the frame's last bits. A beat can
  therefore hold bits of three rows (32 + 80 + 16 at s_c = 48, for example).
  A row goes in at the fill level less the beat leaving in the same cycle,
  which is the low 7 bits of the fill level whether or not a beat leaves, so
  the shift comes from registers and the output handshake only picks the
  result. Bits above the fill level are always zero, so the TLAST beat is
  padded without a mask. The next frame's first row is taken in the cycle of
  the TLAST beat. Its checker asserts the zeros above each row's width and
  above the fill level, and that a row of the next frame goes in only with
  the previous frame's TLAST beat.

The rate argument for back-to-back unshortened frames is the parity burst.
The output takes a row a cycle, while the input brings a row every 106/64 =
1.66 cycles or more, so the queue is nearly empty when a frame's last
information row enters it. The gearbox then sends that frame's parity rows
from the snapshot, one 128-bit beat each, and the information rows of the
next frame that arrive meanwhile must wait in the queue.

==========  ========================  ===========  ======================
code        input beats a frame, E_i  parity rows  rows in during burst
==========  ========================  ===========  ======================
(128,106)   176                       22           22 x 64 / 106 = 13.3
(128,113)   200                       15           15 x 64 / 113 = 8.5
(128,120)   225                       8            8 x 64 / 120 = 4.3
==========  ========================  ===========  ======================

With 16 entries the queue takes the 14 rows of the worst burst with room to
spare, so the input never stops and frames leave every E_i cycles, against
the specification's limit of E_i + 4. After the burst the queue drains by
1 - 64/106 = 0.4 rows a cycle, so it is empty about 35 cycles later, well
before the next burst. A 4-row queue would stop the input in every
(128,106) burst and miss the limit.

Shortened frames are correct at every shortening but have no rate target,
and we do not build a second row path for them. The row path takes one row a
cycle, so each beat that ends two rows costs a cycle, and the output takes
one row a cycle, so a frame needs about max(E_i + split beats, 128 - s_r)
cycles. For the (128,106) code with s_r = s_c = 48, for example, that is 53
beats plus 5 split beats on the input side and 80 rows on the output side,
so frames leave about every 80 cycles instead of every 53. Rows shorter than
about 94 bits also fill the queue during a (128,106) burst, because more of
them arrive, and the input then stops for a few cycles. Taking two rows a
cycle would need two steps a cycle in each of the 128 column registers and a
queue that pops two entries.

The order bound still holds. Ahead of the row being assembled the square
path holds the information and coded rows, 16 queued rows, and in the bit
buffer and its output register at most 383 bits, which touch at most 6 rows
of 80 bits, 24 rows in all against the 57 rows of the smallest frame before
its last. The widener adds 224 bits to the cube path's count. So the order
queue still holds two frames at most, and a frame's last row never waits for
the snapshot. The checkers take these counts from MPAR.

3D frames at m = 16
  The cube path takes a 64-bit beat whenever its bit buffer, now 128 bits,
  holds 64 bits or fewer, so TREADY is low on some beats of a 3D frame even
  with the output ready. The index of the last input beat is the information
  bits less one divided by 64. The path still makes 32 coded bits a cycle,
  and ``ekt_enc_widen`` gathers four of them into one 128-bit beat, with
  zeros after the frame's last 32 bits. It takes a word in every cycle while
  the finished beat waits in its output register, so back-to-back 3D frames
  leave every ceil(N_c / 32) cycles, 512 without shortening, one 128-bit beat
  about every fourth cycle.

At m = 16 the square path adds the 64-bit continuation register, a 256-bit
buffer and a 128-bit output register, 12 more queue entries (1,644 flops) and
wider beat registers. The cube path adds 32 buffer bits and the widener's
224 bits.

Reset
-----

There is one clock domain, so a reset is a reset of the whole block. All
control state is reset, RAM contents are not, and nothing relies on RAM
contents that were not written since reset. Every slot becomes FREE and the
order FIFO empties. While ``rst_n`` is low, TREADY and PREADY are low and
TVALID is low on both outputs. Frames in flight at a reset are lost. An
engine raises no take request while ``rst_n`` is low, because the contexts and
slot states it would decide from are not reset until the first reset edge.

Internal interfaces
-------------------

RAM wrapper
  ``ekt_ram_1r1w`` (parameters DEPTH and WIDTH) has one write port
  (``wr_en``, ``wr_addr``, ``wr_data``) and one read port (``rd_en``,
  ``rd_addr``, ``rd_data``). Read data appears ``EKT_RAM_RD_LAT`` = 2 cycles
  after the read request and holds until the next read. A read of an address
  written in the same cycle returns undefined data, and the design never
  does it. For synthesis (``EKT_ASAP7_MACROS``), arrays over 4,096 bits are
  built from ASAP7 macros and smaller ones from flops. A 64-word array uses
  ``fakeregfile_64x64`` and every other depth ``fakeregfile_128x64``. A row
  of more than eight 64-word macros is read on a clock gated by ``rd_en``
  (see Clock gating), which changes neither the latency nor the hold rule.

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
  word: S1, S3, S5, the parity of y, the code, the shortening s, the
  coefficient A, the ADAPT bit and beta[h], in the ``BI_*`` layout of
  ``ekt_params.vh``). The words come on
  128/m consecutive cycles. Exactly ``LANE_EMIT_OFS`` cycles after
  ``rcv_first`` (``LANE_EMIT_OFS`` - ``RCV_LATE`` for a band whose words
  carry every sample, which comes ``RCV_LATE`` cycles late at m = 16)
  the engine presents the same band's R' and old D on
  ``emit_rp`` and ``emit_dold`` for 128/m cycles with ``emit_valid``, and
  ``LANE_EMIT_LAT`` cycles after each of those the lane gives ``out_v``,
  ``out_d`` and ``out_w`` with ``out_valid`` (``out_first`` and ``out_last``
  mark the band's first and last word), and the band's ``out_codeword`` and
  ``out_changed`` flags with ``out_last``. With each output word of an
  adaptive band come ``out_wsum``, the ``|W|`` sum of the word's unshortened
  positions whose W comes from a competitor, and ``out_bcount``, the count
  of its unshortened positions whose W is beta. Both are zero for a word
  with no candidate, for a band with ADAPT clear and between words. The three gate enables come out
  as ``gate_rcv_en``, ``gate_proc_en`` and ``gate_emit_en``.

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
