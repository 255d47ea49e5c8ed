Performance
===========

Two targets are measured in clock cycles on ``ekt_top``: the frame interval
at four full iterations, and the share of cycles in which the elementary
decoders are clock-enabled at the power operating point. Both come from the
testbench in ``dv/tb/perf``, which drives frames through the top-level
testbench's interface, checks every output beat and status word against the
C model over DPI-C, and reads the lane gate enables, the engine busy flags,
the skip counts and the engine read enables through a probe interface bound
into every engine. The probes are used for these measurements only and never
decide what the design should output.

Throughput
----------

The seven square-code throughput tests run at NENG = 4 and MPAR = 8 and
differ only in the code, the output stream and ADAPT. Frame intervals are
stated and measured at NENG = 4 only, at MPAR = 8 here and at MPAR = 16
below. Profile 0
is programmed over APB to the test's code with no shortening, LIMIT 3 (four
iterations), early termination off and EXPORT clear or set, and committed.
The source then sends maximum-size frames of random samples back to back,
512 beats each, with TVALID high on every cycle, while TREADY stays high on
both output streams.
We take the cycle of every TLAST beat accepted on either stream. The first
32 frames are a warm-up, and the figure is the mean interval over the next 64
TLAST beats, with the worst single interval beside it. Twelve more frames
follow so that the engines are still fully loaded when the last measured
frame leaves. A test fails when the mean is above 560 cycles.

Every beat of both streams is checked against the C model in acceptance
order. A frame must leave on the stream its profile selects, and
``m_axis_tvalid`` and ``m_soft_axis_tvalid`` must never be high in the same
cycle. For exported frames every byte is compared whole with the model's
soft output, the zero bytes past the end of the last beat included. TUSER
is checked on every beat of both streams.

The largest output is the (128,120) code, at 450 beats a frame on either
stream, and the unshortened (128,106) and (128,113) codes give 352 and 400
beats. The plusargs ``+code=N`` (0 to 2), ``+export=1`` and ``+adapt=1``
select the case, so the same build serves all seven tests and the 3D test
below. The table gives seed 1, with the
intervals in cycles.

==============================  =========  ======  =====  =====  ======  ====================================================
test                            code       stream  mean   worst  target  make target
==============================  =========  ======  =====  =====  ======  ====================================================
``perf_throughput``             (128,106)  hard    513.0  741    560     ``make test TEST=perf_throughput SEED=1``
``perf_throughput_code1``       (128,113)  hard    513.0  657    560     ``make test TEST=perf_throughput_code1 SEED=1``
``perf_throughput_code2``       (128,120)  hard    513.0  549    560     ``make test TEST=perf_throughput_code2 SEED=1``
``perf_throughput_soft``        (128,106)  soft    513.0  741    560     ``make test TEST=perf_throughput_soft SEED=1``
``perf_throughput_soft_code1``  (128,113)  soft    513.0  657    560     ``make test TEST=perf_throughput_soft_code1 SEED=1``
``perf_throughput_soft_code2``  (128,120)  soft    513.0  549    560     ``make test TEST=perf_throughput_soft_code2 SEED=1``
``perf_throughput_adapt``       (128,106)  hard    513.0  741    560     ``make test TEST=perf_throughput_adapt SEED=1``
==============================  =========  ======  =====  =====  ======  ====================================================

Every test meets the target on the mean, and each exported case gives
exactly the figures of its hard case. The adaptive case gives those of the
(128,106) hard case, and both were measured again at the current code with
the three-dimensional code in the build. The build is shared by the tests
and took about 2 minutes with a warm compiler cache, and each run took 14 to
28 seconds, on an 8-core machine that other builds and layouts also used.

With early termination off the timing does not depend on the data. In every
test each engine reads a tile word in 32,768 of the 32,832 cycles of the
window, which is 0.5 idle read cycles a half-iteration against the 24
allowed by the budget. The engines are therefore the limit, at 2,052 cycles
a frame each, and the input port at 512 cycles a frame is almost as close.
Single intervals vary from frame to frame with the phase of the four
engines. The longer drains of the (128,113) and (128,120) codes spread
frames that finish close together, which we take to be why their worst
intervals are shorter, but we have not measured that. The tests judge the
target on the mean, so read as a bound on every single interval the target
is not met for the (128,106) and (128,113) codes (see the known issues).

Throughput at MPAR = 16
-----------------------

The seven ``perf_throughput_m16`` tests run the same method at NENG = 4 and
MPAR = 16, with 128-sample input beats and the targets of the 25 Gb/s
tile: a mean interval of at most 202 cycles for (128,106), 229 for
(128,113) and 259 for (128,120), hard and exported. The figures are from
``make test SEED=11``.

==================================  =========  ======  =======  =====  ======
test                                code       stream  mean     worst  target
==================================  =========  ======  =======  =====  ======
``perf_throughput_m16``             (128,106)  hard    190.0    190    202
``perf_throughput_m16_code1``       (128,113)  hard    214.0    214    229
``perf_throughput_m16_code2``       (128,120)  hard    239.0    239    259
``perf_throughput_m16_soft``        (128,106)  soft    190.0    190    202
``perf_throughput_m16_soft_code1``  (128,113)  soft    214.0    214    229
``perf_throughput_m16_soft_code2``  (128,120)  soft    239.0    239    259
``perf_throughput_m16_3d``          3D         hard    1,668.0  7,320  none
==================================  =========  ======  =======  =====  ======

Egress sets the pace at m = 16. It takes the next frame one cycle after the
last take of the one before, which gives exactly 190, 214 and 239 cycles,
while the engines could give a frame every 142 cycles. The 3D interval is
an engine's 3D iteration of 1,664 cycles and 4 cycles more, because a Z
band waits for the late replay of the band before it (see Late replay in
the design chapter).

Clock-enable duty
-----------------

``make power SEED=3`` runs ``scripts/power.py``. It writes 64 AWGN frames
with ``dv/py/awgn.py`` at 3.90 dB, which is 0.5 dB above 3.40 dB, the point where the
floating-point model reaches a BER of 1e-5 after four iterations in the
0.05 dB sweep of the reference model chapter. The frames use the
(128,106) code, no shortening, Q = 5 and the default quantizer, and the seed
of the make command seeds the noise. The script builds the testbench at
NENG = 1 and MPAR = 8 and runs the test ``perf_power``, which sends the same
frames three times in one simulation:

1. the power profile (profile 0): early termination on, LIMIT 3, skip
   threshold THR = 0, reset alpha and beta tables;
2. the reference (profile 1): the same frames at a fixed four iterations
   with early termination off and THR = VMAX;
3. the power profile with ADAPT set (profile 2), reported without a target.

A lane is counted as clock-enabled in a cycle when any of its three gate
enables (receive, process, emit) is high. The duty of an engine is the
enabled lane-cycles of the power run divided by MPAR times the cycles of the
reference run, from its first input beat to its last output TLAST. The test
also prints each gate kind on the same scale, the process-or-emit duty, and
the row and column decodes that the engine skipped. The skip counts must
equal those of the C model.

In every run, an engine whose busy output has been low for more than 16
cycles must have every gate enable low, and after the last frame has left no
engine may be busy or have a gate open. The script prints one closing line
and exits nonzero when the duty is above 40% or any check did not run to the
end.

The lanes steer every band's decoded words onto the lowest lanes (see the
lane steering section of the design chapter), and a lone band keeps its lane
enabled for 61 cycles at MPAR = 8. The table gives ``make power`` at seeds 1
to 3.

======================  ==========  ==========  ==========
figure                  seed 1      seed 2      seed 3
======================  ==========  ==========  ==========
duty (any gate)         37.5%       37.6%       37.7%
receive                 30.9%       30.8%       31.0%
process                 31.5%       31.5%       31.6%
emit                    30.9%       30.8%       31.0%
process or emit         35.0%       35.0%       35.1%
skipped row decodes     12,627      12,560      12,480
skipped column decodes  9,042       9,137       8,584
half-iterations/frame   5.09        5.09        5.03
power run cycles        85,186      85,985      84,758
reference run cycles    133,759     133,759     133,759
======================  ==========  ==========  ==========

Every frame decoded without error and matched the C model in every run of
every seed, and every idle-gate check passed. The target of 40% is met at
each seed with more than two points to spare.

What costs lane-cycles is the span of a decoded band that stands alone. A lane
that decodes bands back to back overlaps their receive, process and emit
stages and pays 16 cycles a band, while a lone band pays the whole span. From
half-iteration 3 on most words are skipped. With a fixed lane for each word
the few decoded words would be spread over all the lanes and mostly stand
alone. Steering puts them on lanes 0, 1 and so on, so lane 0 takes almost
every band that has a decoded word and the upper lanes stay closed. At seed 3
the lanes decoded 20,152 words and skipped 21,064, at 20.0 enabled lane-cycles
a decoded word (16.5 receive, 16.8 process, 16.5 emit), in 1,393 stretches of
open gates averaging 290 cycles. At 16 cycles a decoded word the same run
would give 30%.

``make power`` also runs the C model's prediction (``ekt_cli ber``, see the
reference model chapter) on the same frames and power profile, and prints it
beside the measured duty, with the model's enabled lane-cycles and those of
its reference (for example ``the C model predicts 36.5% (382893 of 1048576
lane-cycles)`` at seed 3). It takes a frame's half-iterations back to back, so
it does not follow the alternation of the two contexts or the drain gaps
while only one context is active. At seeds 1 to 3 it gives 36.3%, 36.5% and
36.5%, about one point below the measured figures. Its enabled lane-cycles are
5% below the measured ones (382,893 against 403,565 at seed 3), which we take
to be those gaps, but we have not measured that.

Clock-enable duty of 3D frames
------------------------------

``make power`` runs a second simulation, ``perf_power_3d``, on the same
build. It takes 8 unshortened cube frames that ``awgn.py --code 3`` writes at
2.88 dB, which is 0.5 dB above the 2.38 dB where the floating-point model of
the cube reaches a BER of 1e-5 after four iterations (see the
three-dimensional code results of the reference model chapter). The seed of
the make command seeds these frames too. Every profile carries the cube's own
alpha and beta table, which the script takes from ``dv/py/ber.py`` and the
testbench writes over APB. The power profile is L = 4 (12 passes) with early
termination on and THR = 0, and the reference runs the same frames through 12
passes with early termination off and THR = VMAX. The duty is formed as for
the square code. No pass with ADAPT set is run for the cube.

The specification states the 40% target for the square code, at 0.5 dB above
its own 1e-5 point and over 64 frames. The targets of the 3D code cover the
frame interval and the BER only, so the 3D duty is printed without a target
and does not decide the exit status of ``make power``. A 3D run that misses a
check, or whose log gives no Z-line count, fails it.

Iteration control counts the skipped words of X passes with the row skips, of
Y passes with the column skips and of Z passes on ``skip_z_inc``. The
testbench probes all three in every engine, checks their totals over all
frames and engines against the model at the end of each run, and prints
them per engine. A skip booked to the wrong pass or frame that leaves the
totals unchanged is not caught by this check.

=======================  ==========  ==========  ==========
figure                   seed 1      seed 2      seed 3
=======================  ==========  ==========  ==========
duty (any gate)          45.8%       45.7%       44.8%
receive                  26.3%       26.3%       25.8%
process                  41.1%       41.0%       40.4%
emit                     27.7%       27.6%       27.1%
process or emit          44.1%       44.1%       43.2%
skipped X-line decodes   8,010       7,958       8,064
skipped Y-line decodes   7,883       8,487       8,008
skipped Z-line decodes   15,640      14,623      14,849
passes/frame             10.88       10.88       10.75
power run cycles         115,798     114,774     113,767
reference run cycles     132,128     132,128     132,128
=======================  ==========  ==========  ==========

Every frame decoded without error and matched the C model in both runs of
every seed, and every idle-gate check passed. The cube's duty is 7 to 8
points above the square code's, mostly because its frames run longer. The
stopping rule needs a whole X, Y and Z pass without a sign change, so a cube
frame runs 10.75 to 10.88 of its 12 passes and the power run lasts 86% to
88% of the reference run, against 63% to 64% for the square code. A decoded word
costs 18.6 to 18.8 enabled lane-cycles (20.0 for the square code).

An X or Y band reads only 32/m words, but process and emit start at the same
offsets as in a band of 128/m words. At m = 8 a lone X or Y band therefore
keeps its lane enabled for 7 cycles of receive and then, after 12 closed
cycles, for 30 cycles from process to its last emit output, 37 lane-cycles
in all. A Z band reads 16 words and costs the 61 cycles of a square band. The
shortest stretch of open gates in the 3D runs is 7 cycles.

With a warm build ``make power SEED=3`` took 39 s here, of which the square
simulation took 22 s and the 3D one 15 s, while other jobs shared the
machine. The first run, which built the testbench, took 1 minute 46 seconds
and peaked at 1.1 GB.

The C model's prediction for the cube follows the lane gates of every band
kind (see the reference model chapter) and gives 46.2%, 46.1% and 45.2% at
seeds 1 to 3. Its enabled lane-cycles are within 0.06% of the measured ones
(484,007 against 484,194 at seed 1). The rest of the difference is the
reference, which the model takes as 16,384 cycles a frame while the measured
reference run lasts from the first input beat to the last TLAST beat (132,128
cycles for 8 frames, 1,056 more than 8 x 16,384). At smaller m the Z bands also read fewer
words than a square band. We ran ``python3 scripts/power.py --seed 3 -p
MPAR=4 --frames 8 --frames-3d 4`` and the same with ``-p MPAR=2 --frames 4
--frames-3d 2``, and the model's enabled lane-cycles of the cube frames were
within 0.01% of the measured ones at both sizes. The table gives seed 3 at
each size.

====  ======  =============  ====================  =================
MPAR  frames  measured duty  measured lane-cycles  model lane-cycles
====  ======  =============  ====================  =================
8     8       44.8%          473,562               473,837
4     4       41.4%          437,336               437,315
2     2       28.2%          299,922               299,938
====  ======  =============  ====================  =================

Three-dimensional code
----------------------

``perf_throughput_3d`` measures the frame interval of the cube (CODE = 3) on
the same testbench and build as the other throughput tests, with ``+code=3``.
Profile 0 is an unshortened cube at L = 4 (twelve passes) with early
termination off, EXPORT clear and the output always ready, at NENG = 4 and
MPAR = 8. The source sends back-to-back frames of 16,384 random samples, 512
beats each, and every output beat and status word is checked against the C
model. A cube frame keeps an engine far longer than a square one, so the test
takes 8 frames of warm-up and the mean interval between TLAST beats over the
next 16, and fails when the mean is above 4,300 cycles, the schedule's 4,096
plus 5%.

======================  =======  ======  ======  ======================================================
test                    mean     worst   target  make target
======================  =======  ======  ======  ======================================================
``perf_throughput_3d``  4,096.0  27,133  4,300   ``make test TEST=perf_throughput_3d SEED=1``
======================  =======  ======  ======  ======================================================

Seed 11 (``make test TEST=perf_throughput_3d SEED=11``) gives the same
figures. At m = 8 an iteration of a cube reads 64 X
bands, 64 Y bands and 128 Z bands of 16 cycles, so one engine needs 4 x 4,096
cycles for a frame at L = 4, and four engines give exactly the mean of 4,096
cycles. Because every frame takes the same time, the eight contexts run in
step and frames leave in bursts, so single intervals reach several times the
mean while the mean meets the target. As for the square code, the target is
judged on the mean.

An engine that holds a cube frame also makes the square frame beside it wait
through whole Z passes. The exit bound of a square frame in such a mixed
engine is given in the exit bound section of the design chapter, under 3D
frames and mixed engines.

The encoder's rate on cube frames is measured by ``enc_cube_rate`` (``make
test TEST=enc_cube_rate SEED=1``) in the encoder's unit testbench. It sends
six back-to-back frames at each s_x of 0, 1 and 12 and s_y of 0 and 12, with
no input gap and the output always ready, and the target is an interval of at
most 516 cycles between frames of 512 beats. Every interval equals the
frame's beat count, so no output cycle inside or between frames is idle.

=====  =====  ================  =================
s_x    s_y    beats a frame     interval (cycles)
=====  =====  ================  =================
0      0      512               512
1      0      496               496
0      12     320               320
12     0      320               320
1      12     310               310
12     12     200               200
=====  =====  ================  =================

At MPAR = 16 the encoder's rate is measured by ``enc_rate_m16`` (``make
test TEST=enc_rate_m16 SEED=1``), which sends back-to-back unshortened frames
of each code with no input gap and the output always ready, and prints the
interval of every shortening beside them. The limits are the input beats
plus 4 for square frames and 516 cycles for 3D frames. It passed at seed 1
with these figures.

==========  ============  =============  =================  =====
code        input beats   output beats   interval (cycles)  limit
==========  ============  =============  =================  =====
(128,106)   176           128            176                180
(128,113)   200           128            200                204
(128,120)   225           128            225                229
3D          117           128            512                516
==========  ============  =============  =================  =====

Shortened square frames leave at their row pace, which the design chapter
explains. For the (128,106) code with s_r = 0 the interval equals the input
beats up to s_c = 15. From there the queue fills during the parity burst and
the interval grows over the input beats (143 cycles for 141 beats at
s_c = 21, 130 for 125 at s_c = 31), and from s_c = 32 on the 128 coded rows
set it at 128 cycles.

Square and cube frames mixed are measured at the top level by
``top_enc_mixed_rate`` (``make test TEST=top_enc_mixed_rate SEED=1``). It
sends 169 frames of eight profiles (the three square codes unshortened and
at their largest shortenings, and cubes at s_y/s_x of 0/0, 12/12, 0/1 and
12/0), with every ordered pair of profiles following once, with no input gap
and the output always ready. No output cycle inside a frame is idle, and no
cycle between two frames is idle either, whatever the pair, so every
interval equals the frame's beat count. At most two frames were in flight at
the ports. The test passed at seeds 1 to 11 at NENG = 1, MPAR = 2 and at seed
1 at NENG = 4, MPAR = 8 (``make test TEST=top_enc_mixed_rate SEED=1 NENG=4
MPAR=8``), with the same figures.

The BER of the cube is measured with ``make ber SWEEP=1 FRAMES=3000
CODE=3``. After four iterations (12 passes) the floating-point model reaches
a BER of 1e-5 at 2.38 dB and the fixed-point model at 2.41 dB, 0.03 dB apart
against the target of 0.3 dB. The reference model chapter gives the sweep
and the alpha and beta tables that it uses.

Synthesis and timing
--------------------

``make synth`` runs the synthesis step of the OpenROAD flow (Yosys with the
slang front end) from ``syn/config.mk`` and ``syn/constraint.sdc``, the same
two files that layout uses, and times the result at the slow corner (RVT
cells, SS, 0.63 V, 100 C) with OpenSTA. The size is NENG = 4, MPAR = 8,
LLR_WIDTH = 5 unless ``NENG``, ``MPAR`` or ``LLR_WIDTH`` are given. The macro
branch of the RAM wrapper is selected by ``EKT_ASAP7_MACROS``, so the frame
store slots and the band delays are tiled from ``fakeregfile_128x64`` macros,
and every smaller array (the receive magnitude banks, FIFOs, the profile
registers) is built from flops. The ingress band buffer is kept as one
register per row, because a tile word reads a slice of every row of a half
in the same cycle, which no macro can serve.

The design is synthesized in parts, each once. The top is one part. Every
large unit below it is another: the engine, the frame store, ingress and
egress, and below the engine the lane, the sequencer, the R' stage, lane
steering, iteration control, the receive and emit feeds, write-back and the
adaptive coefficient unit. Each part is synthesized with the parts below it
as black boxes, and the parameters of each black box are read back from the
netlist of the part above, where every instance must show the same values.
The parts run one after another, so the peak memory is that of the largest
part. With ``SYNTH_FREE_GB`` set, each part first waits until that many GB
of the machine are available, because another job can take the memory that
a large part needs. The script joins the netlists into one, and OpenSTA
links it, so that the timed design holds NENG engines of MPAR lanes each,
with every net at its real load. Synthesizing the whole top in one run gives
every one of the 32 lanes its own module, and at the full size such a run
did not finish on a 24 GB machine.

The lane part keeps the flow's usual hierarchy. The other parts are
flattened around the units that ``make pnr`` lays out (the register block,
the encoder with its column, cube and output units, and the word checks of
iteration control), because the flow cannot weigh a black box when it
chooses the modules to keep. Those units stay modules of their own, so
their ports can be timed. Logic is not optimized across the boundary of a
part or a kept unit, which can only make the figures worse. The flow does
not notice a change of a part's parameters, black boxes or kept units, so
the script builds a part again whenever these differ from its last build.
A part's build folder is named by its parameters, so builds that differ
only in NENG share the engine and every part below it.

Until the MPAR = 16 run below, ``make synth`` had three parts (the lane,
the engine with the lane as a black box, and the top with the engine as a
black box), run side by side. At NENG = 1, MPAR = 2 the two flows agree to
within 0.1%: 338,296 cells, 71,051 um^2 and +299 ps with three parts, and
338,501 cells, 71,093 um^2 and +299 ps with the present parts. The cube of
the encoder is now kept as a module, which moves its worst input path from
+521 ps to +327 ps.

The script fails when a part does not synthesize, when the linked design
does not hold NENG engines and NENG x MPAR lanes, when a cell is left
unlinked, when a report section or the log of a part is missing or cannot
be parsed, when a unit has no timed endpoint, and when the setup slack is
negative. It prints the
cell count, macro count, area, worst setup slack, the ten worst paths, the
worst setup slack of every unit (from a report of every endpoint), the most
of the cycle that the logic around each kept unit takes at its inputs and
outputs (used for the layout budgets, see the layout section), and the wall
time and peak memory of each step.

The constraints are one 2,222 ps clock on ``clk`` with 50 ps of uncertainty.
We assume that the blocks around the decoder launch and capture close to
their registers, so every data input has a maximum input delay of 40% of the
period and a minimum of 5%, and every output the same as output delay. A path
from an input straight to an output therefore has 20% of the cycle, and a
path through a register 60% on each side. There are two exceptions. The
``test_en`` pin is static in functional mode, so paths from it are false.
``rst_n`` drives every control register through no buffer tree before
placement, so its paths are left untimed until clock tree synthesis has
buffered it (set ``EKT_TIME_RESET=1`` to time them). Hold slack is printed
but means nothing before the clock tree exists. The register reference of
the port delays, the 10% budgets of a unit with no register, the smaller
budgets taken from the assembled top and the clock on the lane stages'
``clk_gated`` port matter only to the layout of units (see the layout
section).

================================  ===============  ===============  ===============  ===============
figure                            release 1.0      soft export      adaptive A       3D code
================================  ===============  ===============  ===============  ===============
cells, macros included            2,179,680        2,294,594        2,384,294        2,661,423
fakeregfile_128x64 macros         360              360              360              360
registers (OpenSTA count)         253,512          271,450          278,909          301,988
area (um^2, macros included)      373,401          388,442          400,374          432,914
worst setup slack                 +277 ps          +277 ps          +298 ps          +282 ps
total negative slack              0                0                0                0
lane part, wall time and peak     1 min 44 s,      1 min 10 s,      1 min 13 s,      1 min 29 s,
                                  0.2 GB           0.2 GB           0.2 GB           0.2 GB
engine part, wall time and peak   3 min 48 s,      3 min 00 s,      2 min 51 s,      3 min 24 s,
                                  2.9 GB           2.9 GB           2.9 GB           2.3 GB
top part, wall time and peak      9 min 05 s,      11 min 02 s,     9 min 31 s,      12 min 20 s,
                                  4.7 GB           5.1 GB           5.0 GB           5.1 GB
linked timing, wall time, peak    4 min 08 s,      3 min 44 s,      3 min 32 s,      4 min 21 s,
                                  7.6 GB           8.0 GB           8.3 GB           9.2 GB
================================  ===============  ===============  ===============  ===============

Every column is ``make synth`` at NENG = 4, MPAR = 8. The first was
measured at the RTL of release 1.0 on an 8-core machine that a layout and a
CI run also used. The second was measured with the soft output stream, with
no layout or other synthesis on the machine (the mutant runs of two small
top-level tests shared it), and the whole target took 15 minutes. The third
was measured with the adaptive coefficient, with no layout or other
synthesis on the machine, and took 17 minutes. The fourth was measured with
the three-dimensional code in the decoder and the encoder, with no layout or
other synthesis on the machine (unit test builds and a small proof shared
it), and took 17 minutes. The part times are Yosys's own. All four
columns were measured with the three-part flow.

The three-dimensional code adds 277,129 cells, 23,079 registers and
32,540 um^2. The worst path is still PENABLE to PSLVERR (+282 ps). The
next are the encoder's new 3D input path, from the first beat's TUSER into
the cube's bit buffer and plane counter (+577 ps), and then the encoder's
order queue (+615 ps) and ingress (+645 ps). Of the units that gained a new
path, the sequencer has +1,491 ps, the iteration control +1,327 ps, the word
check +1,498 ps and the encoder's plane stage +1,291 ps. The run printed a
worst hold slack of -13 ps, which means nothing before the clock tree is
built.

The adaptive coefficient adds 89,700 cells, 7,459 registers and
11,932 um^2. Most of it is in the lanes, whose 64 multipliers per engine
now take the 8-bit A in place of the 5-bit alpha, with the word statistics
beside them. Each engine's ``ekt_alpha_adapt`` with its divider and the
ingress S_R tree are small beside that. The worst slack of the new units is
+1,199 ps (``ekt_alpha_adapt``) and +1,304 ps (``ekt_coef_divide``).

The soft output stream adds 17,938 registers and 15,041 um^2. Egress,
synthesized flat with its soft unit, is now 132,227 cells and 17,553 um^2,
of which 20,806 flip-flops (DFFHQx4, 7,580 um^2). At Q = 5 bit 5 of MAG is
always zero, so synthesis removes 2,048 of the soft band buffer's 16,384
flops, and the other 14,336 take about 5,220 um^2. Most of the rest of the
added area is their write enables and the row select and shifts of the soft
packer. The worst path runs from PENABLE to PSLVERR, an input-to-output
path that has only 20% of the cycle. No path failed, so no RTL change was
needed for timing and the SDC holds no exception beyond the two above. The
worst slack of each unit is below. The units the block was expected to find
hardest (the algebraic first stage, the receive rank network and merge, the
select compare, the ingress engine choice, the egress packer, the register
read mux and the profile and mask fan-out to 32 lanes) all keep more than a
quarter of the cycle.

=======================================  ========
unit (worst register or output)          slack
=======================================  ========
PENABLE to PSLVERR, input to output      +298
encoder, from TUSER to its frame fields  +625
ingress                                  +693
lane clock-gate enables                  +706
ingress gearbox                          +745
register block                           +754
algebraic, with its inverse and tables   +809
egress                                   +1090
emit                                     +1155
adaptive coefficient unit                +1199
egress soft unit                         +1212
divider of the adaptive coefficient      +1304
frame store                              +1320
write-back                               +1357
iteration control                        +1403
select                                   +1405
receive feed                             +1421
sequencer                                +1483
receive                                  +1523
=======================================  ========

Slacks are in ps, from the run with the adaptive coefficient. A unit's figure is that of its worst endpoint, named by the
innermost instance on the path, so a path is counted in the unit that it
ends in. The fan-out of the profile and engine-mask registers is therefore
counted in the units that read them.

Synthesis at MPAR = 16
----------------------

``make synth NENG=4 MPAR=16 SYNTH_CORES=4 SYNTH_FREE_GB=12`` synthesizes
every part at the full size of the sixteen-by-sixteen tile. The parts ran
one after another on the 8-core machine while other test runs shared it,
and the whole target took 34 minutes, the stopped linked timing included.

=========================  =========  =======  ===========  ===============  ======
part                       instances  cells    area (um^2)  Yosys wall time  peak
=========================  =========  =======  ===========  ===============  ======
top                        1          115,926  15,836       3 min 15 s       0.9 GB
ingress                    1          252,480  32,365       6 min 46 s       0.9 GB
egress                     1          346,912  42,343       7 min 23 s       1.6 GB
engine                     4          26,969   3,457        0 min 21 s       0.2 GB
frame store                4          97,644   44,126       0 min 53 s       0.4 GB
lane                       64         98,618   11,688       2 min 38 s       0.3 GB
sequencer                  4          1,663    197          0 min 07 s       0.2 GB
R' stage                   4          53,474   7,115        1 min 11 s       0.4 GB
lane steering              4          746      74           0 min 06 s       0.2 GB
iteration control          4          44,454   5,796        2 min 11 s       0.2 GB
receive feed               4          69,542   13,754       1 min 00 s       0.3 GB
emit feed                  4          161,167  33,172       3 min 32 s       0.6 GB
write-back                 4          88,036   9,325        1 min 55 s       0.3 GB
adaptive coefficient unit  4          7,341    998          0 min 20 s       0.2 GB
=========================  =========  =======  ===========  ===============  ======

Cells and area are those of one instance, macros included, from the flow's
synthesis report of each part. Counted once per instance, the design holds
9,231,014 cells and 1,310,643 um^2, three and a half times the cells and
three times the area at MPAR = 8. The 64 lanes are 6.3 million of those
cells.

The linked timing at this size does not fit the machine. OpenSTA grew at
about 2.5 GB every 10 s while it linked the 9.2 million cells, and it was
stopped at 16.8 GB after 84 s, before any report, because the run was
allowed 16 GB. The earlier runs needed 3.6 to 3.9 kB a cell (9.2 GB for
2.66 million cells at MPAR = 8), so the whole would need 32 to 34 GB. So no
setup slack at NENG = 4, MPAR = 16 exists, and the known issues list it.
To time the tile at all, we ran ``make synth NENG=1 MPAR=16 SYNTH_CORES=4
SYNTH_FREE_GB=12``, which shares the engine and every part below it with
the NENG = 4 run. Its first run, before the fix below and before the
encoder at MPAR = 16, held 2,823,661 cells, 274,353 registers and 216
macros in 393,724 um^2, and OpenSTA took 4 min 10 s and 9.5 GB. Its worst
setup slack was -281 ps and the total -823 ps, so it missed the target. Three endpoints fail, and they share one path. It starts
at egress's engine register (``u_egress/eng_reg[0]``), passes a NOR2, five
buffers and an AND2 in egress, and enters the frame store, where one
AO21x1 gate drives the read enable of a slot to its 48 fakeregfile_64x64
macros and to the slot's ``read_pending`` register. That net carries
240 fF with a 3.4 ns slew, and the gate alone takes 1,558 ps. The
endpoints are the ``read_pending`` registers of slots 0 to 2 (-281, -272
and -270 ps), and the macro read-enable pins behind the same net keep
+87 ps. Synthesis buffers no net, so most of the delay is the load on one
small gate. Every other
endpoint keeps at least +290 ps (PENABLE to PSLVERR). The worst of the
encoder's cube is +342 ps, of the lane clock gates +658 ps, of ingress
+769 ps, of algebraic +913 ps, and every other unit of the engine and lane
has more than +1,000 ps.

The fix is in the RTL. A RAM that is one row of more than eight
fakeregfile_64x64 macros now reads them on a clock gated by its read
enable, and their read enable pins are tied high (see Clock gating in the
design chapter). The read enable of a slot then drives one clock gate and
the ``read_pending`` register, while the 48 read clock pins hang on a clock
net that clock tree synthesis buffers. The read latency and the hold rule
do not change, and ``ram_macros_4state`` checks both on
our macro models.

With this change and the encoder at MPAR = 16, ``make synth NENG=1 MPAR=16
SYNTH_CORES=6`` meets setup at the slow corner. The machine ran nothing else
but editing, and the whole target took 35 minutes.

======================  ===================================================
figure                  ``make synth NENG=1 MPAR=16``
======================  ===================================================
worst setup slack       +192 ps, total negative slack 0
worst hold              -13 ps, before clock tree synthesis
cells                   2,820,191 (266,800 registers, 216 macros)
area                    391,869 um^2
linked timing           4 min 04 s, 9.7 GB
======================  ===================================================

The ten worst paths all run from the band buffer's ``wr_valid`` register in
ingress to the write enable pins of slot 0's 48 macros (+192 ps), which one
gate drives as the read enable was driven before. The output ports keep
+289 ps, the encoder's cube +376 ps and the rest of the encoder +520 ps.

Three units first took Yosys far past the allowance at MPAR = 16, each
because a part-select with a variable index over a whole word became a
shifter as wide as the word for every output slice. The RTL now selects
from a narrow group of fixed slices instead, with the same result in every
cycle.

===================================  ===============================  ======
unit and select                      before                           after
===================================  ===============================  ======
band buffer, half of a tile read     ingress part stopped at 17.0 GB  0.9 GB
write-back, lane and Z sample muxes  10.3 GB, out of memory           0.4 GB
emit feed, lane muxes                10.6 GB, out of memory           0.5 GB
===================================  ===============================  ======

The band buffer figure is from the flow. The other two are from Yosys runs
of the flow's first steps (slang read, coarse synthesis, technology
mapping) on the unit alone under a 12 GB limit, the same runs that gave the
figures after the change.

Gate-level test
---------------

``make gates JOBS=2`` synthesizes NENG = 1, MPAR = 2 with ``make synth`` and
runs three tests on the netlist. Two top-level tests run in Verilator on one
build, ``top_smoke`` and then ``top_3d_pslverr``. The second one writes CTRL
and SHORTEN of a code 3 profile in both orders, checks PSLVERR on every write,
and decodes a noisy 3D frame (s_x = s_y = 12, L = 5, early termination on)
and a square frame. We chose it because it is the shortest top-level test with a 3D frame
(about 107,000 cycles, twice ``top_smoke``), its input has no gaps and its
outputs are always ready. A test passes when its log has a ``TEST PASSED``
line and no ``TEST FAILED`` or ``%Error``. For the Verilator build, Yosys
rebuilds every ASAP7 cell from its Liberty function and flattens the netlist,
because Verilator cannot run the sequential primitives of the cell models,
and our own ``fakeregfile_128x64`` model stands in for the macro. A small
shell named ``ekt_top`` gives the netlist the parameters that the testbench
sets, and the bound checkers are left out because their signals no longer
exist, so the scoreboard does not count the A updates of each frame in this
build. The third test runs the netlist in Icarus with the ASAP7 cell models,
starting from X in every register. It holds reset for eight cycles and then
checks for 300 cycles that every control output is 0 or 1, that TREADY,
TVALID and PREADY are low in reset, and that an APB read in the first cycle
after reset completes. It checks ``s_axis_tready``, ``m_axis_tvalid``,
``m_axis_tlast``, ``m_soft_axis_tvalid``, ``m_soft_axis_tlast``,
``s_apb_pready``, ``s_apb_pslverr``, ``irq``, ``s_enc_axis_tready``,
``m_enc_axis_tvalid``, ``m_enc_axis_tlast`` and ``m_enc_axis_tuser``, and
prints each name. The list is one task in ``dv/tb/gates/tb_gates_reset.v``.

With the three-dimensional code the netlist has 339,177 cells, 45,490
registers and 98 macros (71,123 um^2), with a worst setup slack of +299 ps
at the slow corner before placement. All three tests passed at seed 1.

============================================  ======
test (NENG = 1, MPAR = 2, seed 1)             result
============================================  ======
``top_smoke`` on the flattened netlist        passed
``top_3d_pslverr`` on the flattened netlist   passed
reset from X in Icarus, 3,696 checks          passed
============================================  ======

``top_3d_pslverr`` hit the same cover points on the netlist as on the RTL,
and its 3D frame stopped early after pass 4. ``make gates`` prints the wall
time and the peak resident memory of every step (from ``/usr/bin/time -v``).

=============================================  =========  ===========
step                                           wall time  peak memory
=============================================  =========  ===========
synthesis and timing (three parts, OpenSTA)    404 s      1.3 GB
flattening in Yosys                            103 s      3.1 GB
Verilator build at -O0                         546 s      7.1 GB
``top_smoke``                                  40 s       25 MB
``top_3d_pslverr``                             62 s       25 MB
Icarus build                                   36 s       3.2 GB
reset from X in Icarus                         47 s       1.2 GB
=============================================  =========  ===========

The whole target took 20 minutes 38 seconds with a peak of 7.1 GB, in the
Verilator build, on the 8-core machine while other test, proof and layout
runs shared it. Before the three-dimensional code ``make gates`` ran
``top_smoke`` alone. With the adaptive coefficient its steps took 4, 11 and
1 minutes on a shared machine, and with the soft output stream the whole
target took 13 minutes and 5.8 GB on a machine that nothing else used but
editing. The netlist is the linked netlist of ``make
synth`` (its parts joined).

Layout
------

``make pnr`` lays out the design with the stock OpenROAD flow on ASAP7, from
synthesis to the final report, using the same ``syn/config.mk`` and
``syn/constraint.sdc`` as ``make synth``. The whole ``ekt_top`` was 216,959
cells at NENG = 1, MPAR = 2 and 696,216 at NENG = 1, MPAR = 8 in release
1.0 (``make synth``), and is 339,177 at NENG = 1, MPAR = 2 with the
three-dimensional code (``make gates``), while the flow took 32 to 91 minutes and up to 4.8 GB for each
unit of 7,600 to 11,900 cells that passed below. So we lay it out unit by
unit. The configuration takes the top module and its parameters from
``UNIT`` and ``UNIT_PARAMS`` (``ekt_top`` and NENG, MPAR, LLR_WIDTH by
default), and ``syn/pnr.sh`` holds the list of units and sizes that make up
a release run.

==============================================  ===============================
command                                         what it lays out
==============================================  ===============================
``make pnr``                                    every unit of the list, in turn
``make pnr UNIT=ekt_write_back PARAMS=MPAR=8``  one unit at the given size
==============================================  ===============================

Each unit is a top of its own, so its ports get the constraints of the top's
ports: a maximum delay of 40% of the period and a minimum of 5% on every
input and output, the same driving cell and load, and ``test_en`` false where
the unit has it. ``rst_n`` is timed like any other input (``make pnr`` sets
``EKT_TIME_RESET=1``), because the flow buffers the reset net before it
times it. A unit that passes here has met our budget at its boundary, not
the timing of the assembled top.

Inside ``ekt_top`` a unit's ports face registers and logic of other units on
the same clock tree. So the port delays are taken from the clock's arrival
at one of the unit's own registers (``-reference_pin`` on the first register
clock pin that OpenSTA lists), not from the clock source. From the source,
every input that reaches a register through little logic has to be held past
the whole latency of the unit's clock tree, which the launching register of
the other unit also sees in the top. The first layouts of
``ekt_rprime_stage``, ``ekt_receive_feed`` and ``ekt_csr`` were made that
way and stopped in clock tree synthesis, when the hold repair reached the
flow's limit of buffers (see the results). With ideal clocks, as in
``make synth``, the reference adds nothing.

``ekt_receive``, ``ekt_select`` and ``ekt_emit`` take the output of their
lane's clock gate as the port ``clk_gated``, which clocks most of their
registers. The SDC makes it a clock of the same period and edges as ``clk``,
so the flow builds its tree and the paths between the two are timed as one
clock. The register reference is taken from the clock with more registers,
which is ``clk_gated`` for these stages, because in the lane their ports
face the gated registers of the neighbouring stages.

A unit with no register of its own (``ekt_lane_steer``) sits between two
registers of the engine, so it keeps 10% of the cycle on each side. With 40%
on each side its input-to-output paths had 20% of the cycle, and its first
layout missed WC setup by 27.2 ps. Units with registers keep 40% on each
side, so their own input-to-output paths also have only 20% of the cycle,
which ``ekt_sequencer`` missed by 78.3 ps in two layouts.

A port may get a smaller budget where the assembled top shows that the logic
around it needs less. ``make synth`` prints, for every port of every unit in
the list, the latest arrival at an input and the most of the cycle that the
logic after an output takes (the period less the required time at the
output's driver), over every instance of the unit and every bit of the port.
A port then gets that figure plus 10% of the cycle for wiring in place of
40%, but only where its unit misses its layout with 40%. Each such port group
is listed in the SDC with its figure and its reason, and every other port
keeps 40%. The minimum delays stay at 5%. Today three units use the rule:

=========================  ===============================  =========  ======  ======
unit                       ports                            direction  in top  budget
=========================  ===============================  =========  ======  ======
``ekt_sequencer``          ``slot_desc``, ``slot_state``    input      114 ps  336 ps
``ekt_sequencer``          ``eng_take``, ``eng_take_slot``  output     418 ps  640 ps
``ekt_iteration_control``  ``check_beta``                   input      109 ps  331 ps
``ekt_iteration_control``  ``skip_mag``                     output     139 ps  361 ps
``ekt_csr``                ``engine_busy``                  input      170 ps  392 ps
=========================  ===============================  =========  ======  ======

The iteration control's skip magnitude is formed from the band's beta
through about 560 ps of logic, which the 20% left between two 40% budgets
could not hold. Its first layout missed WC setup by 167.8 ps on exactly
these five paths, and in the top both ends are engine registers. With the
derived budgets its second layout passes at +39.0 ps.

The register block reads ``engine_busy`` into PRDATA in the same cycle,
through the read mux, and its first layout at the current RTL missed WC
setup by 17.4 ps on that path with 40% on each side. In the top
``engine_busy`` is the sequencer's ``busy`` output, an OR of its context
and done flags, with no logic between. Its figure in the table is not from
the assembled top. The full-size run's port report was not kept, so the
figure comes from ``syn/unit_timing.sh ekt_sequencer MPAR=8``, the
sequencer synthesized on its own, where ``busy`` arrives at 170 ps.

The other figures come from a full-size ``make synth`` run made before the
register block's last change, whose RTL differs from the release only in
that block. Note that the rule works in one direction only. At some outputs
the logic of the next unit takes more than 40% of the cycle in the top (for
example 1,285 ps after the outputs of ``ekt_receive``, which feed the select
stage's sort), so a unit that passes its layout with 40% on such a port has
not covered that path. The full-size synthesis times those paths whole,
without wires.

A unit passes when every net is routed, the detailed router ends with no DRC
violation, and setup and hold slack are zero or more at both corners. After
the flow's final report, ``syn/pnr_sta.tcl`` reads the routed database, the
parasitics that OpenRCX extracted from the routes and the flow's SDC, with
propagated clocks, and reports the worst and total negative slack of setup
and hold. It runs once for WC (SS, 0.63 V, 100 C) and once for BC (FF,
0.77 V, 25 C), each time with that corner's libraries alone. With both
corners in one run, OpenSTA finds no SS arc to match some FF arcs of the XOR,
XNOR and half-adder cells and warns, and the BC figures move by a few
picoseconds. The script also counts nets with two or more pins and no wire.
``syn/pnr_report.py`` prints the figures with the router's DRC count, the run
time and the peak memory, and fails on a missing report, an unparsed line or
a missed criterion.

The flow repairs hold on global-route parasitics with both corners loaded.
The first layout of ``ekt_emit``, made with no margin, ended at +0.1 ps of
hold slack at BC in our check and at -0.3 ps in the flow's own report, so the
configuration sets ``HOLD_SLACK_MARGIN`` to 20 ps and the repair aims past
zero. Setup keeps no margin. In units with thousands of register-to-register
paths the repair can need more buffers than the flow allows (20% of the
cells) to bring every path 20 ps past zero, and the flow then stops in clock
tree synthesis although no hold slack is negative. The encoder stopped so at
9,251 buffers with every endpoint at +14.8 ps or more, and the repairs of
egress and ingress stalled on one register each while they spent the whole
allowance. These three units, the emit feed and the R' stage aim at 10 ps
instead, and so do the encoder's column and cube units, and
their routed hold slack is checked against zero like every other. Egress
was bound by its pins at MPAR = 4 before the soft output stream (3,520 for
2,620 positions at the flow's usual spacing of two tracks), so its pins may
take every track of the die edge. At its listed MPAR = 2 with the soft path
it has 3,249 pins for 11,464 positions.
The frame store is mostly its 72 register file macros, each with its 210
signal pins along one 33.6 um edge. Placed by the flow's macro placer, they
packed with their pins facing narrow gaps: at 40% utilization the global router
could not clear the overflow, and at 20% with 10 um halos it did, but the
348 um die took the detailed router past 20 GB. The frame store is now
placed by ``syn/frame_store_macros.tcl`` on a die fixed in
``syn/config.mk`` (233.28 by 244.08 um, core 228.96 by 239.76 um). Macro
column c holds the 64-bit column c of every slot's word and macro row 2s+r
holds slot s, macro row r, so the six macros of a column share their write
data and feed the same read multiplexers. Even columns face their pins
left and odd columns are mirrored, so the pairs sit back to back and each
of the seven 18 um channels between and beside the six pairs faces at
most two pin edges and holds the multiplexers and read registers of those
columns. These settings are in ``syn/config.mk`` with their reasons, and
no other unit sees them.

Units and sizes
~~~~~~~~~~~~~~~

Every unit below was synthesized by the flow's synthesis step, the first step
of ``make pnr``, and counted by its floorplan step. The counts are of the RTL
before the three-dimensional code, except those of the encoder and its
parts. A lane is 50,001 cells
at MPAR = 8 and 39,822 at MPAR = 4, so the whole lane is laid out at
MPAR = 4, where its clock gates, stage control and gated registers are
placed and clocked through the gates. Its algebraic and emit stages are
also laid out alone at MPAR = 8. The select and receive stages clock almost
all of their registers from ``clk_gated``, and laid out without their gate
they get two clock trees that the flow does not balance against each other,
which the design never has (see below), so they are laid out only inside
the lane. The engine units are laid out at the default MPAR = 8. The
iteration control holds eight word checks at MPAR = 8, so it is laid out at
MPAR = 4 and one word check at MPAR = 8 on its own. The ingress band buffer
is kept in flops and grows with MPAR, and ingress is past 40,000 cells at
MPAR = 4, so it is laid out at MPAR = 2. Egress was laid out at MPAR = 4
before the soft output stream, because its 5,822 pins at MPAR = 8 needed a
longer die edge than the flow's utilization gives. Its soft band buffer and
packer grow with MPAR too, and with them egress is 82,618 cells at
MPAR = 4 and 58,762 at MPAR = 2, so it is now listed at MPAR = 2, the
smallest size the block allows, still past 40,000 cells. Both have their
four engines. The encoder was laid out whole until the three-dimensional
code took it to 95,866 cells. It is now laid out as its column unit, its
cube unit (with the Z parity planes and the packer) and its output stage,
and its own input, row queue and frame order logic is in no layout.

=========================  ==================  ==============  =======
unit                       size                cells (macros)  in list
=========================  ==================  ==============  =======
``ekt_lane``               MPAR = 4            39,822          yes
``ekt_lane``               MPAR = 8            50,001          no
``ekt_receive``            MPAR = 8            22,435          no
``ekt_algebraic``          MPAR = 8            8,200           yes
``ekt_select``             MPAR = 8            11,398          no
``ekt_emit``               MPAR = 8            7,664           yes
``ekt_sequencer``          MPAR = 8            1,645           yes
``ekt_rprime_stage``       MPAR = 8            10,290          yes
``ekt_lane_steer``         MPAR = 8            195             yes
``ekt_word_check``         MPAR = 8            6,768           yes
``ekt_iteration_control``  MPAR = 4            13,813          yes
``ekt_iteration_control``  MPAR = 8            52,591          no
``ekt_receive_feed``       MPAR = 8            11,860 (6)      yes
``ekt_emit_feed``          MPAR = 8            22,040 (12)     yes
``ekt_write_back``         MPAR = 8            14,599          yes
``ekt_alpha_adapt``        MPAR = 8            6,075           yes
``ekt_frame_store``        MPAR = 8            33,521 (72)     yes
``ekt_ingress``            NENG = 4, MPAR = 2  25,481          yes
``ekt_ingress``            NENG = 4, MPAR = 4  41,226          no
``ekt_egress``             NENG = 4, MPAR = 2  58,762          yes
``ekt_egress``             NENG = 4, MPAR = 4  82,618          no
``ekt_csr``                NENG = 4, MPAR = 8  19,266          yes
``ekt_encoder``            MPAR = 8            95,866          no
``ekt_enc_columns``        fixed               34,200          yes
``ekt_enc_cube``           fixed               48,933          yes
``ekt_enc_output``         fixed               2,816           yes
=========================  ==================  ==============  =======

What no layout holds is the logic of ``ekt_engine`` and ``ekt_top``
themselves. In a full-size ``make synth`` run before the register block's
last change, which is not in these parts, that is 6,207 cells in each
engine outside its kept units (the lane feeds' muxes, the band ring and the
busy and gate-enable logic) and 365 cells in the top (the order FIFO and the
engine choice fan-out).

Results
~~~~~~~

Each row was measured with ``make pnr UNIT=<unit> PARAMS=<size>`` at the
size of the list above. The frame store and egress at MPAR = 2 each ran
alone on an 8-core machine, one after the other, with six and eight cores
(``PNR_CORES``), and the emit feed with six cores beside small builds only
(see below). The other rows ran on an 8-core machine shared with other
layouts and test runs, with two cores for each flow (four for the detailed
routers of the encoder and ingress), and the old egress row is at MPAR = 4
before the soft output stream. Cells are the logic cells of the final layout, without taps, fillers and decaps, and slack is in picoseconds.
Run time is the sum of the flow's step times from synthesis to the final
report, and memory is the peak of its largest step. The detailed router
takes most of both. Because two or three detailed routers at once can run
the machine out of memory, these runs were made in two parts,
the flow's own targets up to global routing with the variables that
``syn/pnr.sh`` sets, and then ``make pnr`` from there once memory allowed.
The flow runs the same steps either way. The frame store and egress at
MPAR = 2 ran in one piece, and their run time is the wall-clock time of
that run (the sum of their step times is 46.4 and 49.3 minutes).

=========================  ==========  ======  =====  ======  ========  ===  ========  =======  ========  =======  ========  =======
unit                       cells       area    util.  nets    unrouted  DRC  WC setup  WC hold  BC setup  BC hold  run time  memory
=========================  ==========  ======  =====  ======  ========  ===  ========  =======  ========  =======  ========  =======
``ekt_lane`` (MPAR = 4)    44,321      5,519   44%    44,203  0         0    +0.0      +71.1    +64.0     +12.6    80 min    12.4 GB
``ekt_sequencer``          2,341       249     53%    2,975   0         0    +467.0    +91.3    +555.4    +20.0    9 min     3.3 GB
``ekt_algebraic``          7,952       927     40%    8,004   0         0    +47.2     +81.5    +681.8    +17.6    40 min    3.0 GB
``ekt_emit``               9,533       1,120   47%    10,407  0         0    +219.8    +89.2    +308.8    +18.8    32 min    3.4 GB
``ekt_word_check``         6,227       697     39%    6,265   0         0    +320.3    +58.2    +785.9    +18.5    45 min    2.6 GB
``ekt_receive_feed``       14,584 (6)  3,287   43%    15,539  0         0    +606.0    +75.3    +943.3    +16.9    54 min    4.8 GB
``ekt_rprime_stage``       13,755      1,703   49%    14,458  0         0    +1044.0   +55.8    +1169.5   +19.0    91 min    4.0 GB
``ekt_lane_steer``         232         23      50%    240     0         0    +1142.7   +293.8   +1447.7   +230.6   9 min     0.9 GB
``ekt_write_back``         16,353      1,833   45%    17,311  0         0    +607.7    +82.7    +943.9    +19.9    86 min    5.0 GB
``ekt_egress`` (MPAR = 4)  12,964      1,716   44%    13,336  0         0    +177.9    +61.3    +293.1    +7.8     83 min    4.3 GB
``ekt_iteration_control``  13,598      1,565   40%    13,720  0         0    +39.0     +57.1    +225.7    +15.8    94 min    4.6 GB
``ekt_csr``                23,732      3,285   47%    23,630  0         0    +33.4     +83.5    +225.4    +18.3    79 min    7.0 GB
``ekt_ingress``            28,947      3,776   45%    30,544  0         0    +26.7     +69.5    +220.7    +7.5     77 min    9.2 GB
``ekt_encoder``            47,864      6,892   42%    47,655  0         0    +158.8    +68.0    +284.3    +7.5     221 min   14.3 GB
``ekt_emit_feed``          27,847(12)  7,119   44%    29,221  0         0    +577.7    +65.5    +885.6    +2.6     74 min    11.4 GB
``ekt_frame_store``        48,300(72)  25,407  46%    54,543  0         0    +157.7    +73.8    +650.0    +18.8    47 min    22.4 GB
``ekt_egress`` (MPAR = 2)  63,691      8,171   44%    63,818  0         0    +155.6    +61.7    +281.3    +8.4     50 min    19.0 GB
=========================  ==========  ======  =====  ======  ========  ===  ========  =======  ========  =======  ========  =======

Area is in um^2 and utilization is that of the core. Every row passes: every
net is routed, the router reports no DRC violation, and setup and hold slack
are positive at WC and BC. ``ekt_rprime_stage`` and ``ekt_lane_steer`` were
laid out with the SDC as it stood before the derived budgets and the gated
clock's reference were added, and the other rows before the per-unit hold
aim and pin spacing. None of these changes applies to them, so their
constraints and settings were the same. ``ekt_sequencer`` passes with the
budgets derived for its take path (see above), where it had missed WC setup
by 78.3 ps in two layouts with 40% on each side. Egress (NENG = 4,
MPAR = 4) is laid out with its hold aim at 10 ps and ends at +7.8 ps of
hold slack at BC. That layout was made before the soft output stream was
added and is kept as a figure of the hard path only. Egress with its soft
band buffer and packer is the row at its listed MPAR = 2 (see below).
``ekt_write_back`` was routed from the global route of an earlier run of the
same files, which is why its step times were measured in two runs.

The rows of the iteration control, the register block, ingress and the
encoder are the second layouts of units that did not pass at first.
``ekt_iteration_control`` passes with the budgets derived for
``check_beta`` and ``skip_mag``, where its first layout had missed WC setup
by 167.8 ps on exactly those paths. ``ekt_encoder`` aims its hold repair at
10 ps. Clock tree synthesis then inserted 3,714 hold buffers, where the
first run stopped at the limit after 9,251, and the routed encoder ends at
+7.5 ps of hold slack at BC. Its detailed router ran on four cores.
Ingress (NENG = 4, MPAR = 2) also aims at 10 ps, and clock tree synthesis
inserted 2,779 hold buffers. Its detailed router was stopped once in its
first pass to leave memory to other runs and then run again from the same
global route on four cores, and the run time counts the second run. The
register block was laid out once to the end, with the register decode of
transfers held through a reset that the design chapter describes (its
earlier runs had been stopped in the detailed router). The step times of
the iteration control include 27 minutes, and those of the encoder 6
minutes, in which the detailed router was stopped while memory was short.
The iteration control, the encoder and ingress were laid out from a copy
of the files in which only ``ekt_csr``, the SDC section of other units and
the frame store's settings differed, and none of them takes part in these.

The lane at MPAR = 4 holds its three clock gates, the stage control and all
four stages, so its gated registers are clocked through the gates. The flow
balanced the gated trees against the registers on ``clk`` and repaired hold
with 7,097 buffers in clock tree synthesis. Its WC setup figure of 0.0 ps is
the path from ``rcv_valid`` into the enable latch of the receive gate, which
borrows 9 ps of the latch's open phase, as a latch may. The first run was
stopped by the kernel's out-of-memory killer in the detailed router, at 12.4
GB, while other jobs shared the machine. The detailed routing was then run
again from the same global route, which is why its run time is the sum of
the two runs (25 minutes to global route, 55 minutes of detailed routing).
The SDC changed between the two only in comments and in the gated-clock
reference rule, which does not apply to the lane.

These layouts did not pass or did not finish:

=======================  ========  ============================================================
unit                     attempts  where it stopped, best figure
=======================  ========  ============================================================
``ekt_select``           2         outside the list, clock tree synthesis, hold repair at the
                                   buffer limit after 2,471 buffers, -63.2 ps left (from
                                   -98.5 ps at 1,799 endpoints)
``ekt_receive``          1         outside the list, clock tree synthesis, hold repair at the
                                   buffer limit after 4,619 buffers (2,563 endpoints)
=======================  ========  ============================================================

The frame store had stopped twice. Its first attempt, with the flow's macro
placer at 40% utilization, stopped in global routing with its congestion not
cleared. Its second, at 20% utilization with 10 um halos, cleared global
routing with setup -1.0 ps on ``ing_wr_slot[0]`` into a macro on
global-route parasitics, and its detailed router needed 20.4 GB within 21
minutes on the 348 um die and was stopped before it ran the machine out of
memory. Its third attempt is the row in the table above: the macros placed
by ``syn/frame_store_macros.tcl`` on the 233 by 244 um die, with nothing
else on the machine and six cores. Global routing ended with no overflow
and setup +151.9 ps, clock tree synthesis inserted 4,613 hold buffers, and
the same input path is now the worst at WC, +157.7 ps into a macro, with no
change to the RTL or the port budgets. The detailed router took 30 minutes
and the machine's memory almost to the end: the flow's peak of 22.4 GB is
that step's.

Egress with its soft band buffer and packer was first laid out, before the
three-dimensional code, at its listed NENG = 4, MPAR = 2, with eight cores and nothing else on the
machine, and passed at the first attempt with the same hold aim of 10 ps.
Clock tree synthesis inserted 7,489 hold buffers, global routing ended with
no overflow and setup +146.8 ps, and the detailed router took 29 minutes
and 19.0 GB. The worst WC setup path runs through the unit from ``rst_n``,
which gates TVALID of both streams, to the ``frame_event`` output, with 40%
of the cycle on each side, and BC ends at +8.4 ps of hold slack.

The emit feed had stopped twice. Its first attempt stopped in clock tree
synthesis at the hold-buffer limit, after 4,708 buffers with a shift line of
448-bit words in place of its ring. Its second, with the ring and the 10 ps
aim, passed global routing with setup +561.9 ps and hold +10.2 ps, and its
detailed router was stopped unfinished at 10.3 GB to leave memory to other
layouts. Its third attempt, with the same files, is the row in the table
above. It ran with six cores on a machine that no other layout or synthesis
shared (top-level test builds of up to two jobs and the formal proofs ran
beside it), and the detailed router ended with no violation after its
optimization passes at 11.4 GB. The first attempt of ingress had stopped in clock
tree synthesis with its hold repair stalled at -1.6 ps on ``wr_eng_reg[0]``.

``ekt_select`` and ``ekt_receive`` clock most of their registers from
``clk_gated`` (1,888 of 1,911 clock sinks in the select stage), and the few
registers on ``clk`` get a tree of their own. Laid out alone, the stage has
two clock ports, and the flow builds and balances each tree apart, so in the
select stage ``clk`` reached its registers after 67 ps and ``clk_gated``
after 207 to 231 ps. Every path from a register on ``clk`` into a gated
register then has to be held by that difference plus the 50 ps uncertainty,
which takes more buffers than the flow allows. Taking the port reference
from the gated clock, the second attempt at the select stage, did not move
these internal paths. In the lane both trees hang from ``clk``, and the flow
balanced the gated trees against the ungated registers (it inserted delay
buffers for that in the lane layout), so this skew comes from laying out a
gated stage on its own. The two stages are therefore laid out only inside
the lane at MPAR = 4, and their MPAR = 8 width is timed only by ``make
synth``, without wires.

Layouts with the adaptive coefficient
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The adaptive coefficient changed the RTL of ``ekt_emit``, ``ekt_lane``,
``ekt_sequencer``, ``ekt_receive_feed``, ``ekt_iteration_control``,
``ekt_write_back``, ``ekt_ingress``, ``ekt_frame_store`` and ``ekt_csr``,
and added ``ekt_alpha_adapt``, which joins the list at MPAR = 8 (6,075
cells at the flow's floorplan step). The units below were laid out again
from the same ``syn/config.mk`` and SDC, each with two cores on an 8-core
machine shared with other layouts, test runs and, for the last two, a CI
run. Run time here is the wall-clock time of ``make pnr``.

=========================  ======  ====  ====  ========  =======  ========  =======  ========  =======
unit                       cells   area  DRC   WC setup  WC hold  BC setup  BC hold  run time  memory
=========================  ======  ====  ====  ========  =======  ========  =======  ========  =======
``ekt_emit``               11,408  1341  0     +204.2    +86.4    +306.6    +16.7    18 min    5.7 GB
``ekt_alpha_adapt``        7,497   946   0     +298.9    +81.3    +810.0    +15.2    11 min    2.5 GB
``ekt_csr``                24,022  3322  0     +104.1    +66.4    +260.4    +16.2    42 min    7.2 GB
``ekt_sequencer``          1,844   200   0     +493.2    +90.1    +571.1    +19.9    5 min     1.3 GB
``ekt_iteration_control``  14,055  1622  0     +25.1     +49.8    +219.4    +19.2    50 min    4.7 GB
``ekt_ingress``            31,154  4089  0     +16.9     +67.2    +213.1    +8.4     77 min    9.1 GB
=========================  ======  ====  ====  ========  =======  ========  =======  ========  =======

Every row routes every net with no router DRC violation and positive slack
at WC and BC, at the first attempt. The emit stage grew from 9,533 to
11,408 cells with the 8-bit coefficient and the word statistics. The
iteration control (MPAR = 4, with the skip statistics and the skip
magnitude now registered a cycle after the mask) passes at WC setup with
+25.1 ps, where its earlier layout had +39.0 ps. Ingress (NENG = 4,
MPAR = 2) with its S_R stages grew from 28,947 to 31,154 cells and passes
with +16.9 ps at WC setup (+26.7 ps before). These layouts replace the
earlier rows of the same units in the table above, which are kept as the
figures before the feature.

The receive feed's layout was started and stopped in its detailed router
to leave memory to a CI run, and has no result. ``ekt_lane`` (MPAR = 4),
``ekt_receive_feed``, ``ekt_write_back`` and ``ekt_frame_store`` have not
been laid out with the adaptive coefficient, so their rows above are of
the RTL before it. In the lane and the receive feed the change is the wider
band field and, in emit, the 8-bit multiply and the word statistics. In
write-back it is the merging band's tag, and in the frame store the S_R
field of the descriptor.

Layouts with the three-dimensional code
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The three-dimensional code changed the RTL of every listed unit but
``ekt_lane_steer``, ``ekt_alpha_adapt`` and ``ekt_frame_store``, and the R'
stage and the emit feed now share ``ekt_rprime_word``. The units below were
laid out again from the same ``syn/config.mk`` and SDC, on an 8-core machine
shared with other layouts and test runs and, for some, ``make gates`` or a
CI run. Each flow ran on two cores, and the detailed routers of the lane,
the emit feed and the encoder's column and cube units on three or four. Most
runs were made in two parts, the flow's own targets up to global routing and
then ``make pnr`` from there, and run time is the sum of the two parts'
wall-clock times. The algebraic stage, the word check and the encoder's
output stage ran in one piece. The machine stopped during the final report
of ingress, after its detailed router had finished, and ``make pnr`` then
ran that step again, so its run time is the sum of its step times. Memory is
the peak of the flow's largest step.

=========================  ======  ====  ====  ========  =======  ========  =======  ========  =======
unit                       cells   area  DRC   WC setup  WC hold  BC setup  BC hold  run time  memory
=========================  ======  ====  ====  ========  =======  ========  =======  ========  =======
``ekt_lane`` (MPAR = 4)    48,338  5953  0     +0.0      +85.6    +24.8     +17.2    86 min    13.5 GB
``ekt_algebraic``          8,466   985   0     +48.4     +90.7    +659.5    +19.5    34 min    3.2 GB
``ekt_emit``               11,596  1369  0     +157.0    +82.3    +279.9    +13.4    24 min    3.8 GB
``ekt_sequencer``          2,137   240   0     +472.4    +90.8    +558.7    +20.0    11 min    1.6 GB
``ekt_rprime_stage``       16,907  2179  0     +974.9    +52.1    +1135.3   +7.4     36 min    4.9 GB
``ekt_word_check``         6,386   714   0     +234.0    +53.4    +725.6    +17.8    36 min    4.1 GB
``ekt_iteration_control``  15,411  1791  0     +15.6     +49.1    +209.7    +17.6    77 min    5.1 GB
``ekt_receive_feed``       15,246  3346  0     +664.9    +76.1    +975.2    +18.0    44 min    5.1 GB
``ekt_emit_feed``          44,879  9405  0     +519.3    +46.5    +838.2    +5.0     105 min   16.1 GB
``ekt_write_back``         18,703  2082  0     +361.5    +91.3    +835.1    +19.5    90 min    7.7 GB
``ekt_ingress``            39,433  4939  0     +49.1     +68.0    +212.6    +7.5     106 min   11.6 GB
``ekt_egress``             63,491  8158  0     +157.7    +66.0    +285.1    +7.6     87 min    18.7 GB
``ekt_csr``                24,223  3355  0     +77.2     +65.6    +249.4    +17.4    78 min    7.2 GB
``ekt_enc_columns``        35,544  5288  0     +339.3    +68.7    +792.7    +6.2     68 min    11.6 GB
``ekt_enc_cube``           51,070  6795  0     +178.1    +60.2    +285.0    +5.2     74 min    15.5 GB
``ekt_enc_output``         3,234   359   0     +75.0     +98.0    +242.6    +22.1    11 min    2.2 GB
=========================  ======  ====  ====  ========  =======  ========  =======  ========  =======

Every row routes every net with no router DRC violation and non-negative
slack at WC and BC, at the first attempt except the R' stage. Ingress
and egress (NENG = 4, MPAR = 2) run at MPAR = 2 with four engines, the iteration
control at MPAR = 4 and the others at MPAR = 8, as listed. The lane grew
from 44,321 to 48,338 cells with the adaptive coefficient's 8-bit multiply
and word statistics and the 3D code's band component, and ends, as before,
at exactly zero WC setup slack, where the flow's repair stops. Ingress grew
from 31,154 to 39,433 cells with the 3D code and passes with +49.1 ps at WC
setup. The cell counts of the receive feed and the emit feed exclude their
6 and 12 macros. These rows replace the earlier rows of the same units in
the tables above, and the lane, the receive feed and write-back now pass
with the adaptive coefficient as well.

The first attempt at ``ekt_rprime_stage`` stopped in clock tree synthesis
at the hold buffer limit, after 3,235 buffers with one endpoint at -3.7 ps.
Its earlier layout predates the 20 ps hold aim. Its second attempt aims at
10 ps, as egress, the encoder's parts, the emit feed and ingress do, and
passes with +7.4 ps of BC hold slack. Its run time is that of the second
attempt, from clock tree synthesis on.

With the cube path the encoder is 95,866 cells at the flow's floorplan
step, twice the 47,864 of its last layout, whose detailed router took
14.3 GB, so it was not laid out whole on this 24 GB machine. Its column
unit, its cube unit with the Z parity planes and the packer, and its output
stage were laid out instead, and they join the list in place of the whole
encoder. The cube unit is the largest of them, and its detailed router took
15.5 GB. Clock tree synthesis inserted 4,733 hold buffers in the cube unit
and 2,933 in the column unit, and both end above +5 ps of BC hold slack.
The encoder's own input, row queue and frame order logic, about 9,900
cells, is in no layout.

The emit feed grew from 27,847 to 44,879 cells with the 3D code, whose
ring of held words carries whole samples with their y for the Z write-back
and which forms R' again at the FIFO's output (see the design chapter). Its
detailed router took 16.1 GB, against 11.4 GB before.

Egress (NENG = 4, MPAR = 2, with its soft path) ran its detailed router
on four cores with no other layout on the machine and the CI run beside it
for its first half. Clock tree synthesis inserted 7,300 hold buffers, global
routing ended with setup +146.0 ps, and the detailed router took 18.7 GB.

The frame store (MPAR = 8) was laid out once at the current RTL, with
eight cores and nothing else on the machine, and misses WC setup by 0.9 ps.
It has 48,874 cells beside its 72 macros, 25,471 um^2 at 46% utilization,
every net routed with no router DRC violation, WC hold +74.8 ps, BC setup
+586.2 ps and BC hold +18.4 ps, in 38 minutes with a peak of 23.2 GB in the
detailed router. Clock tree synthesis inserted 5,186 hold buffers. The one
failing endpoint is the path from the input ``ing_wr_en``, with its 40%
input budget, through the write-enable fan-out buffers to a macro's write
data pin (-0.9 ps). At the RTL before the adaptive coefficient, whose only
change here is the S_R field of the descriptor, the same unit passed with
+157.7 ps (row above). A second attempt, with the port budget of this input
taken from the full-size synthesis run as for the sequencer, has not been
made.

Sign-off runs at the current RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below were made on copies of main at commits e6b7f4a, 9f5fbd7,
dbefcbc and 32b365d, which hold the same RTL and SDC, and at f5abf97, whose
SDC differs only in the register block's budget for ``engine_busy`` (see
the port budget rule above). The flow configuration of the last three
differs from the first two only in the emit feed's macro halo (see below).
Each layout ran the flow's own targets up to global routing on two cores
and ``make pnr`` from there on four to eight, and its run time is the sum
of the two parts. Up to six such runs shared the 8-core machine at a time,
under a limit on the sum of their expected peak memories, so the run times
are longer than those of a run on a machine of its own.

``make synth`` at the full size (NENG = 4, MPAR = 8) meets setup at the
slow corner.

======================  ==============================================
figure                  ``make synth`` at e6b7f4a
======================  ==============================================
worst setup slack       +298 ps (PENABLE to PSLVERR), total negative 0
next worst              +433 ps, ``s_enc_axis_tuser[0]`` to the encoder
                        cube's bit buffer
cells                   2,640,910 (301,983 registers, 360 macros)
area                    431,680 um^2
linked timing           7 min 41 s, 9.2 GB
whole target            33 min
======================  ==============================================

The worst setup slack of the other units is +609 ps or more (the encoder
+609 ps, its order queue +641 ps, ingress +653 ps, the lane clock-gate
enables +654 ps, the register block +709 ps).

``make synth NENG=1 MPAR=16`` at 9f5fbd7 meets setup at the slow corner with
+192 ps, total negative slack 0, in 2,819,732 cells (266,800 registers, 216
macros) and 391,873 um^2. Its worst paths are those of the MPAR = 16 run
above, from the band buffer's ``wr_valid`` register in ingress to the write
enables of slot 0's 48 macros. The linked timing took 9.7 GB. No wall time
is given, because the run was paused for part of it.

``make gates JOBS=2`` at 9f5fbd7 passes: ``top_smoke`` and
``top_3d_pslverr`` on the NENG = 1, MPAR = 2 netlist of 338,178 cells, and
the reset from X in Icarus. Its Verilator build took 7.6 GB.

The units of the list whose RTL differs from that of their last layout are
the lane, the algebraic and emit stages, the sequencer, the R' stage, the
iteration control, the receive and emit feeds, write-back, ingress, egress,
the register block and the encoder's cube unit. Lane steering, the word
check, the adaptive coefficient unit and the encoder's column and output
units have not changed since their layouts. Neither has the frame store
file, and the RAM wrapper's changes (the 64-word macro and the gated read
clock) select the same macros and read enables at MPAR = 8 as before, so
its layout above stands. The shared parameters changed only in values that
MPAR = 16 uses. These units of the list were laid out again:

=========================  ======  ====  ====  ========  =======  ========  =======  ========  =======
unit                       cells   area  DRC   WC setup  WC hold  BC setup  BC hold  run time  memory
=========================  ======  ====  ====  ========  =======  ========  =======  ========  =======
``ekt_lane`` (MPAR = 4)    48,375  5963  0     +0.0      +82.6    +38.7     +17.2    147 min   13.7 GB
``ekt_algebraic``          8,606   995   0     +49.7     +85.8    +673.4    +19.5    47 min    6.0 GB
``ekt_emit``               11,595  1366  0     +205.6    +89.4    +306.6    +18.2    37 min    4.0 GB
``ekt_sequencer``          2,148   242   0     +464.5    +84.4    +556.0    +19.9    20 min    1.9 GB
``ekt_rprime_stage``       16,907  2179  0     +974.9    +52.1    +1135.3   +7.4     44 min    5.7 GB
``ekt_iteration_control``  15,380  1788  0     +11.6     +50.3    +207.5    +15.7    87 min    5.9 GB
``ekt_ingress``            39,298  4934  0     +3.8      +66.5    +209.9    +7.0     136 min   11.5 GB
``ekt_receive_feed``       14,924  3042  0     +663.5    +71.8    +984.7    +17.9    33 min    5.6 GB
``ekt_emit_feed``          44,702  8852  0     +548.0    +33.1    +821.3    +5.9     62 min    15.8 GB
``ekt_write_back``         18,086  1962  0     +387.0    +91.7    +844.3    +18.0    37 min    8.1 GB
``ekt_egress`` (MPAR = 2)  64,012  8265  0     +154.9    +64.6    +283.9    +7.4     81 min    19.2 GB
``ekt_csr``                24,355  3372  0     +114.7    +89.0    +263.2    +17.6    26 min    9.0 GB
``ekt_enc_cube``           51,483  6836  0     +191.6    +59.3    +284.6    +5.7     63 min    16.2 GB
=========================  ======  ====  ====  ========  =======  ========  =======  ========  =======

Each routes every net with no router DRC violation and meets setup and
hold at WC and BC. The iteration control ran at e6b7f4a, the algebraic
stage and the sequencer at 9f5fbd7, the lane, the emit stage, the R' stage
and ingress at dbefcbc (ingress up to global routing at e6b7f4a), the
receive and emit feeds, write-back, egress and the encoder's cube unit at
32b365d, and the register block at f5abf97. All but the emit feed and the
register block pass at their first attempt (see below). These rows replace
the rows of the same units above. The R' stage gives the figures of its
last layout again, to the tenth of a picosecond, at a higher memory peak
with four routing threads. Ingress (NENG = 4, MPAR = 2) keeps +3.8 ps of
WC setup, against +49.1 ps before, and the lane ends at zero WC setup
slack, where the flow's repair stops, as it did before.

The first attempt at the emit feed (MPAR = 8), at e6b7f4a, stopped in
global routing with 159 overflowing edges (23.7% of the routing resources
used in all, 40.4% on M3). Its twelve band-delay macros carry their signal
pins along one 33.6 um edge, and the macro placer had set pairs of them
with those edges facing across the 4 um left by the 2 um halo, where the
overflow lay. The second attempt has a 5 um halo across the pin edges,
which leaves 10 um between facing macros. It ran to global routing at
dbefcbc and then in full at 32b365d. Both global routes end with no
overflow (19.7% used, 37.0% on M3), and the layout passes.

The register block's first attempt, at 32b365d, missed WC setup by 17.4 ps
at one endpoint, the path from ``engine_busy[1]`` through the read mux to
``s_apb_prdata[1]``. It had 24,363 cells, WC hold +89.5 ps, BC setup
+202.5 ps and BC hold +17.2 ps, in 35 minutes with a peak of 7.8 GB. Its
second attempt, at f5abf97, takes the budget of ``engine_busy`` from the
sequencer by the port budget rule and passes (row above). Its worst WC
path is then the one from ``egress_busy`` to ``s_apb_prdata[9]``, which
keeps 40% on each side.
