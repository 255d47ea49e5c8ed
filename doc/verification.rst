Verification
============

The top-level testbench drives ``ekt_top`` from its ports only and compares
everything that comes out against the C reference model, which it calls over
DPI-C. It is a class-based SystemVerilog testbench in ``dv/tb/top`` with no
UVM. Every test is self-checking, runs from the random initial state that the
test runner sets up, and stops with ``$fatal`` at the first mismatch after
printing the seed, the frame and beat, and the expected and actual values.

How the testbench works
-----------------------

The environment has a stream source, a stream sink, an APB master and a
scoreboard. All of them work on one cycle scheme. The agents drive their
signals with nonblocking assignments just after the rising edge, and the
scoreboard looks at the ports at the falling edge, when everything has
settled, and works out which transfers the next rising edge will make. Nothing
in the testbench races the design.

In each cycle the scoreboard handles the events of the coming edge in this
order:

1. An APB access that completes is checked against the register model as it
   stands in this cycle (PSLVERR always, read data where it can be predicted).
2. An input beat is passed to the model, 32 samples at a time. A first beat
   calls ``ekt_dpi_frame_begin``, which snapshots the model's copy of the
   profile, and a TLAST beat calls ``ekt_dpi_frame_end``, which decodes the
   frame and queues its expected output beats and status.
3. An output beat is compared with the head of that queue: data, TLAST and
   TUSER.
4. Only then do the APB write, a commit (which copies the profile into the
   model with ``ekt_dpi_profile`` and ``ekt_dpi_profile_table``), a counter
   clear and the interrupt causes of a delivered frame take effect.

This order gives exactly the outcomes of the "Meeting requests" table in the
interface chapter. For example, a frame whose first beat meets a commit of its
profile is snapshotted in step 2, before the commit lands in step 4, so it
gets the old copy.

Input frames are real codewords. The source encodes random information with
the model's encoder, maps each bit to a sign-magnitude sample and adds
Gaussian noise, hard bit flips or a length error. Samples past the end of the
last beat, the TUSER of later beats and the data of idle cycles are random, so
the design must ignore them. Since the source builds each frame from the
profile that the testbench believes is active, a commit that lands between
building and sending a frame simply turns it into a length-error frame, and
the model still predicts it correctly.

Checks
------

=====================================  ============================================================
check                                  how
=====================================  ============================================================
output data, TLAST position, TUSER     every beat against the model, TUSER zero on non-TLAST beats
frame order, loss, duplication         expected frames are kept in acceptance order, and an extra
                                       beat, a missing frame or a frame left at the end fails
PSLVERR                                predicted for every access (unmapped address, write to a
                                       read-only register, partial PSTRB, out-of-range field)
register read data                     predicted for every read except STATUS, SKIP_ROWS and
                                       SKIP_COLS, which are checked only when no frame is in flight
counters and histogram                 FRAMES, FAILURES, LENERRS and HIST from delivered frames,
                                       SKIP_ROWS and SKIP_COLS from the model's skip counts
irq                                    every cycle, against IRQ_STATUS and IRQ_ENABLE of the model
ENGINE_EN = 0                          a first beat accepted while the mask has been zero fails
reset                                  TREADY, PREADY and m_axis TVALID low in every reset cycle
handshakes                             concurrent assertions: output beat held under backpressure,
                                       TUSER zero without TLAST, APB access phase after setup,
                                       no APB wait states, the testbench's own source held
watchdog                               a cycle limit in every test and a time-out on every wait
cover points                           each test lists the cover points it must hit, and a miss
                                       fails it
=====================================  ============================================================

Two timing choices were made where the interface chapter leaves room. The
``irq`` output may follow IRQ_STATUS and IRQ_ENABLE in the same cycle or one
cycle later, because "from a register" allows either. A first beat accepted
in the first cycle after an ENGINE_EN write of zero is allowed, and from the
second cycle on it is an error.

Tests
-----

Each test runs at NENG=1 and MPAR=2 unless the table says otherwise. The
heavier ones run again at MPAR=8 with the suffix ``_m8``, because some faults
(the magnitude banks, the band schedule) appear only at the default tile size.
``top_rand_profiles`` also runs at NENG=2 with MPAR=4 (``_m4``), at NENG=4
with MPAR=8 (``_e4``) and at LLR_WIDTH 4 and 6 (``_q4``, ``_q6``), and
``top_engine_mask`` runs at NENG=4 with MPAR=4. The suffix only selects the
parameters, and every variant runs the same test class.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - test
     - what it does
     - cover points it must hit
   * - top_smoke
     - A few frames of the reset profile with light noise.
     - frame_converged
   * - top_rand_profiles
     - All eight profiles are random (code, shortening, limit, ET, threshold,
       alpha and beta), and so are the frame lengths, the input gaps and the
       output backpressure. Staging writes, commits, bad writes, W1C writes,
       reads and, with NENG above 1, engine mask changes run beside the
       frames. Profile 7 runs to L = 8 with ET off, so the first frame uses
       alpha[16]. A quarter of the seeds hold test_en high.
     - profile_switch, frame_lenerr, apb_write_error, half_16
   * - top_gates_open
     - top_rand_profiles with ``+test_en``, which holds test_en high
       throughout, so every clock gate is forced open and the outputs must
       still match the model. It also runs at NENG=2 and MPAR=8 with 16
       frames (``_m8``).
     - profile_switch, frame_lenerr, apb_write_error, half_16,
       c_gate_forced_open
   * - top_rand_resets
     - top_rand_profiles at NENG=2 with a reset now and then among the
       register traffic, and without the long first frame.
     - apb_write_error, reset_in_traffic, first_cycle_beat
   * - top_reorder
     - A leading frame is stepped to its TLAST beat and held there. Behind
       it an older frame with ET off and L = 4 is followed by two younger
       frames that stop after two or three half-iterations. At NENG=1 the
       frames share the two contexts, and at NENG=2 (``_e2``, ``_m8``) they
       use two engines, whose STATUS bits are polled to see the younger
       frame's engine go idle first.
     - younger_done_early (NENG=2), c_younger_done_held
   * - top_max_shorten
     - Three profiles with s_r = s_c = 48 and different codes and tables
       alternate between frames, with noise up to random data.
     - max_shortening, profile_switch
   * - top_backpressure
     - The input is saturated and three profiles with different k and s_c
       take turns. Each frame is stepped to its TLAST beat and held there for
       2,500 cycles, so its slot is refilled while the frame is still
       leaving.
     - all_slots_held, refill_during_drain, output_stall_2000,
       profile_switch
   * - top_length_errors
     - Early TLAST, late TLAST, TLAST on the first beat, one beat short and
       one beat long, then bad frames back to back.
     - length_exact, length_early, length_late, length_single
   * - top_reset
     - Reset alone, then reset with input, decode and output all busy. After
       each reset a frame and an APB read start in the first cycle, and the
       frames that follow use the reset profile with no register write.
     - reset_in_traffic, first_cycle_beat, apb_first_cycle
   * - top_commit_first_beat
     - A commit lands one cycle before, in the same cycle as, and one cycle
       after the first beat of a frame naming that profile. The old and new
       copies differ in code and shortening.
     - commit_meets_first_beat, commit_one_before_first_beat,
       commit_one_after_first_beat
   * - top_engine_mask
     - At NENG=2, one engine is disabled while it holds frames, then the
       other. STATUS is polled to make sure a disabled engine never takes a
       new frame. A mask of zero then holds a first beat for 400 cycles.
     - first_beat_held_by_mask, engine_drained_while_disabled
   * - top_engine_balance
     - Runs at NENG=2 and NENG=4 (``_e2``, ``_e4``). Engine 0 alone is
       enabled and takes two long frames, then every engine is enabled and
       NENG-1 more frames are sent. The engine choice (fewest frames held)
       must give each idle engine one, so STATUS must show every engine
       decoding at once. Three rounds.
     - all_engines_busy
   * - top_limit_one
     - L = 1 and clean frames with one wrong bit. Every frame must come back
       with FAIL clear, HALF = 2 and CORR = 1.
     - frame_converged, half_2
   * - top_skip_small_alpha
     - Alpha of 1 to 3 sixteenths and a skip threshold of 0 or 1, so that
       noisy frames have many codeword rows and columns skipped through the
       skip path while V is still small.
     - skip_decoded_word
   * - top_late_halves
     - L = 8 with ET on. The model decodes noisy candidate frames (medium
       noise and 150 to 700 hard flips) until it has found one that stops
       after 11, 13 and 15 half-iterations, and only those three are sent.
       Random tests almost never reach these odd counts.
     - half_11, half_13, half_15
   * - top_regs
     - Reset values of every register, the PSLVERR cases, reserved bits, a
       commit with a partial strobe, interrupts and W1C, STATUS inside input
       and output frames, a read, a W1C and a clear that meet a TLAST beat,
       then the counters and histogram before and after a clear.
     - apb_write_error, apb_read_error, read_meets_frame,
       clear_meets_frame, w1c_meets_cause, frame_failed, frame_lenerr

Cover points
------------

The scoreboard counts these and prints them at the end of every test.

=============================  ==================================================================
cover point                    hit when
=============================  ==================================================================
frame_converged, frame_failed  a frame is delivered with FAIL clear or set
frame_lenerr                   a frame is delivered with LENERR set
half_N                         a frame is delivered with HALF = N (2 to 16)
code_N                         a frame is accepted for component code N
max_shortening                 a frame is accepted with s_r = s_c = 48
profile_switch                 two frames in a row name different profiles
length_exact                   a frame ends on its expected beat
length_early, length_late      a frame ends before or after its expected beat
length_single                  a frame ends on its first beat
all_slots_held                 a first beat waits while 3 x NENG frames are held
refill_during_drain            a first beat is accepted while 3 x NENG frames are held and one of
                               them is part way out
output_stall_2000              an output beat waits 2,000 cycles
first_cycle_beat               an input beat is accepted in the first cycle after a reset
apb_first_cycle                an APB setup phase is in the first cycle after a reset
reset_in_traffic               a reset starts with input, decode and output all busy
commit_meets_first_beat        a commit and a first beat naming its profile share an edge
commit_one_before_first_beat   the commit lands one cycle before the first beat
commit_one_after_first_beat    the commit lands one cycle after the first beat
read_meets_frame               a read of FRAMES or IRQ_STATUS shares an edge with a TLAST beat
clear_meets_frame              COUNT_CLEAR shares an edge with a TLAST beat
w1c_meets_cause                a W1C shares an edge with a cause it clears
first_beat_held_by_mask        a first beat waits 100 cycles with ENGINE_EN zero
engine_drained_while_disabled  a disabled engine went idle and stayed idle under traffic
younger_done_early             an engine is idle while an older frame is still outstanding
all_engines_busy               STATUS shows every engine decoding at once
skip_decoded_word              the model skipped more words than the wholly shortened ones
apb_read_error                 a read ended with PSLVERR
apb_write_error                a write ended with PSLVERR
=============================  ==================================================================

Two cover properties of the bound checker ``ekt_corner_checker`` watch the
design itself rather than the ports. The coverage target checks that each
named test hits its property in its own run.

======================  ===================================================  ======================
cover property          hit when                                             tests
======================  ===================================================  ======================
c_younger_done_held     a slot is DONE while a slot with an older sequence   top_reorder,
                        number is LOADING, READY or DECODING, and an output  top_reorder_e2,
                        beat is held (TVALID high, TREADY low)               top_reorder_m8
c_gate_forced_open      test_en is high, an engine is busy and at least one  top_gates_open,
                        lane gate enable is low                              top_gates_open_m8
======================  ===================================================  ======================

The other bound checkers hold a few cover properties of their own (both
contexts active, a skipped word merged, a slot freed), and every one of them
must be hit somewhere in the run.

Engine test of the oldest-READY rule
------------------------------------

A free context takes a slot in the cycle it becomes READY, and with two
contexts and three slots at most one slot can wait while both contexts are
busy. So the frame store never offers a context two READY slots in normal
operation, and the random engine tests never check the rule. The directed
test ``eng_oldest_ready`` (MPAR 2 and 8) makes the case. The testbench shows
the engine its READY slots as LOADING while it loads all three slots and
marks them READY youngest first, then lets the engine see all three in one
cycle. The sequence numbers are 254, 255 and 0 in slots 2, 0 and 1, so
neither the slot index nor the READY order points at the oldest. Following
the design chapter, the contexts must take slots 2 and 0 at once, and slot 1
only after a context is free again.

Running the tests
-----------------

The test runner builds each parameter set once and runs every test of the
area. ``make test`` passes its TEST, SEED, NENG, MPAR and LLR_WIDTH on to it,
and the parameters given there override those of the test list::

  make test TEST=top_rand_profiles SEED=4 NENG=1 MPAR=2
  python3 dv/run_tests.py --area top --seed 11

A test takes ``+frames=N`` to change its number of frames, ``+max_limit=N``
to raise the largest random iteration limit (3 by default, to keep MPAR=2
runs short) and ``+max_cycles=N`` to move its watchdog. For debugging,
``+max_errors=N`` prints up to N mismatches before the test stops. The test
still fails.

The runner starts the simulations of a model as soon as that model is built,
longest first by the durations of the previous run, so the last builds
overlap the first tests. Every model is compiled with the evaluation code at
-O1 and the run-once code at -O0 (see the comment in ``dv/run_tests.py``).

Coverage
--------

Coverage is taken from the ordinary test run, so each model is built once.
``make test`` builds every model with ``--coverage-line --coverage-user``
(``COVERAGE=0`` turns it off), and each simulation writes its own data file
to ``build/sim/coverage``. ``make coverage`` merges the data files of the
last full run with ``verilator_coverage``, writes them as an lcov file, and
counts only the files under ``rtl/``. When there is no full run with
coverage in ``build/sim``, it runs the tests at SEED=11 first. A failed
test, a missing data file, a line of the report it cannot parse or an empty
report fails the target.

We count as follows:

* A line is a source line that carries a Verilator line coverage point (an
  lcov ``DA`` record). It counts once, however many models, parameter sets
  and instances compile it, and it is hit when any of them executed it.
* A branch is one arm of an ``if``, ``else if`` or ``case``, or one side of a
  ``?:``. It is read from the merged data file rather than the lcov file,
  because lcov numbers every arm of a line as block 0 and so would merge two
  arms of one kind on one line. An arm counts once by file, line, column and
  kind, and it is hit when any instance took it.
* Code that no test build compiles carries no coverage point and is in
  neither count. This covers the ``EKT_ASAP7_MACROS`` branch of the RAM
  wrapper and the generate branches of sizes that no test uses.

The target is 90% of lines and 90% of branches, every scoreboard cover point
of the table above hit in some top-level test, and every cover property of
the bound checkers hit, the two above in each of their named tests. No line
is excluded today. An exclusion would be listed in ``scripts/coverage.py``
with its reason.

Results
-------

These runs used the final testbench against the RTL as it stood at the time
of each run, and none of them failed.

=====================================  =======  ==================
run                                    seeds    result
=====================================  =======  ==================
every test of the list (26)            7 to 11  26 of 26 passed
top_rand_resets                        1 to 8   8 of 8 passed
=====================================  =======  ==================

The longest test at MPAR=2 takes about 7 seconds and the longest of all
(top_rand_profiles_e4) about 10 seconds, on a shared machine.

Coverage of ``rtl/`` over ``make test SEED=11``, read by ``make coverage``:

=============================  ==============================  ========
figure                         measured                        target
=============================  ==============================  ========
lines                          2,446 of 2,465 (99.2%)          90%
branches                       1,420 of 1,428 (99.4%)          90%
scoreboard cover points        46 of 46 hit                    all
cover properties               5 of 5 hit                      all
=============================  ==============================  ========

CI time
-------

These times were taken with ``time`` at JOBS=4 on the shared 8-core machine
while other work kept its load average between 8 and 16, so they are noisy
and longer than on a machine of our own. The CPU column is user time and is
the better guide to a machine with fewer cores.

==========================================  ===========  ===========
stage                                       wall         CPU
==========================================  ===========  ===========
``make test SEED=11`` without coverage      1,141 s      2,686 s
(before this change, -O2)
``make test SEED=11`` with coverage,        2,314 s      4,119 s
every model built from scratch
``make test SEED=11`` with coverage again,  957 s        2,579 s
unchanged models not recompiled
``make coverage`` on the data of that run   6 s          4 s
``make mutants`` (30 rows, two workers)     1,363 s      2,611 s
``make elab`` (default size only)           159 s        161 s
``make lint``                               54 s         53 s
``make galois``                             64 s         63 s
``make formal`` (GF(2^7) inverse only)      2 s          2 s
==========================================  ===========  ===========

The formal time covers only the GF(2^7) inverse, the one proof that the
target held when it was timed. The first test run had 64
tests, and ``top_late_halves`` was added before the second. The misses that
remain are 13 lines of the register block, one line of the frame store, and
the default arm of each generated GF table. The branch misses are one arm
each in the algebraic unit, the register block, the frame store and the five
GF tables.

