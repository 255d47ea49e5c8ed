Performance
===========

Two targets are measured in clock cycles on ``ekt_top``: the frame interval
at four full iterations, and the share of cycles in which the elementary
decoders are clock-enabled at the power operating point. Both come from the
testbench in ``dv/tb/perf``, which drives frames at the ports, checks every
output beat and status word against the C model over DPI-C, and reads the
lane gate enables, the engine busy flags, the skip counts and the engine read
enables through hierarchical probes. The probes are used for these
measurements only and never decide what the design should output.

Throughput
----------

The test ``perf_throughput`` runs at NENG = 4 and MPAR = 8. Profile 0 is
programmed over APB to the (128,106) code with no shortening, LIMIT 3 (four
iterations) and early termination off, and committed. The source then sends
maximum-size frames of random samples back to back, 512 beats each, with
TVALID high on every cycle, while TREADY on the output stays high. We take
the cycle of every output TLAST beat. The first 32 frames are a warm-up, and
the figure is the mean interval over the next 64 TLAST beats, with the worst
single interval beside it. Twelve more frames follow so that the engines are
still fully loaded when the last measured frame leaves. The test fails when
the mean is above 560 cycles.

It is run with ``make test TEST=perf_throughput SEED=1``.

=====  ==========================  ==============  ======
seed   mean interval               worst interval  target
=====  ==========================  ==============  ======
1      513.0 cycles                741 cycles      560
2      513.0 cycles                741 cycles      560
3      513.0 cycles                741 cycles      560
=====  ==========================  ==============  ======

With early termination off the timing does not depend on the data, so every
seed gives the same figures. Each engine reads a tile word in 32,768 of the
32,832 cycles of the window, which is 0.5 idle read cycles a half-iteration
against the 24 allowed by the budget. The engines are therefore the limit,
at 2,052 cycles a frame each, and the input port at 512 cycles a frame is
almost as close. Single intervals vary from frame to frame, and the target is
set on the mean.

Clock-enable duty
-----------------

``make power SEED=3`` runs ``scripts/power.py``. It writes 64 AWGN frames
with ``dv/py/awgn.py`` at 3.90 dB, which is 0.5 dB above the 3.40 dB where
the floating-point model reaches a BER of 1e-5 after four iterations (see
the measured results of the reference model chapter). The frames use the
(128,106) code, no shortening, Q = 5 and the default quantizer, and the seed
of the make command seeds the noise. The script builds the testbench at
NENG = 1 and MPAR = 8 and runs the test ``perf_power``, which sends the same
frames twice in one simulation:

1. the power profile (profile 0): early termination on, LIMIT 3, skip
   threshold THR = 0, reset alpha and beta tables;
2. the reference (profile 1): the same frames at a fixed four iterations
   with early termination off and THR = VMAX.

A lane is counted as clock-enabled in a cycle when any of its three gate
enables (receive, process, emit) is high. The duty of an engine is the
enabled lane-cycles of the power run divided by MPAR times the cycles of the
reference run, from its first input beat to its last output TLAST. The test
also prints each gate kind on the same scale, the process-or-emit duty, and
the row and column decodes that the engine skipped. The skip counts must
equal those of the C model.

In both runs, an engine whose busy output has been low for more than 16
cycles must have every gate enable low, and after the last frame has left no
engine may be busy or have a gate open. The script prints one closing line
and exits nonzero when the duty is above 40% or any check did not run to the
end.

The figures below were measured after the algebraic pipeline was shortened
from 13 to 4 cycles, which took the span of a lone decoded band from 72 to
63 cycles. The first design measured 42.6% at seed 3.

======================  ==========
figure                  seed 3
======================  ==========
duty (any gate)         41.4%
receive                 31.8%
process                 32.9%
emit                    31.5%
process or emit         38.0%
skipped row decodes     12,480
skipped column decodes  8,584
half-iterations/frame   5.03
power run cycles        84,808
reference run cycles    133,827
======================  ==========

Every frame decoded without error and matched the C model in both runs. The
target of 40% is missed by 1.4 points, and it is listed as a known issue.

What limits the duty is the span of one decoded band rather than the number
of decoded words. A band that a lane decodes keeps one of its gates open
from its first receive word to its last emit output, which is 63 cycles at
MPAR = 8 (the shortest stretch of open gates seen in the run), or about four
band slots. When a lane decodes bands back to back the stages overlap and a
band costs 16 cycles, but from half-iteration 3 on most bands are skipped
and the few decoded ones stand alone. Over the seed 3 run the lanes decoded
20,152 words and skipped 21,064, at 22.0 enabled lane-cycles per decoded word
(16.9 receive, 17.5 process, 16.7 emit). At 16 cycles a decoded word the same
run would give 30%, so a shorter receive-to-emit span is the way to the
target. The duty that the reference model predicts (0.354 at THR = 0)
assumes two band slots for a lone band, so it sits below what the lanes do.
