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
   * - top_rand_resets
     - top_rand_profiles at NENG=2 with a reset now and then among the
       register traffic, and without the long first frame.
     - apb_write_error, reset_in_traffic, first_cycle_beat
   * - top_reorder
     - An older frame with ET off and L = 4 is followed by two younger
       frames that stop after two or three half-iterations, while the output
       is held. At NENG=1 the frames share the two contexts, and at NENG=2
       (``_e2``) they use two engines, whose STATUS bits are polled to see
       the younger frame's engine go idle first.
     - younger_done_early (NENG=2)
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
half_N                         a frame is delivered with HALF = N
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
skip_decoded_word              the model skipped more words than the wholly shortened ones
apb_read_error                 a read ended with PSLVERR
apb_write_error                a write ended with PSLVERR
=============================  ==================================================================

Engine tests
------------

The engine testbench in ``dv/tb/engine`` puts one frame store and one engine
under test and plays the ingress and egress roles itself. Every word that it
reads back after a frame is compared with the C model, and slot states, port
ownership, busy and the gate enables are checked in every cycle. It also
checks each lane's W values. For every band that the engine reads, the
testbench takes the model's skip decision for each word of that frame,
half-iteration and band, hands the decoded words to lanes 0, 1, 2 and so on
in word order (its own copy of the steering rule), and compares each used
lane's W outputs with the model's W for its word. A lane that should be idle
must give no output. This check runs in every engine test.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - test
     - what it does
     - checks it relies on
   * - eng_steer
     - Runs at MPAR = 2, 4 and 8 (``_m2``, ``_m4``, ``_m8``). Strong
       codeword frames get weak samples, some of them wrong in sign, at
       crossings of chosen rows and columns, with the skip threshold between
       the weak and strong magnitudes and alpha[2] = 0. In both passes the
       bands then follow the pattern no decoded word, every word, one word,
       some words, in turn from a random start. Profiles mix the three codes
       with shortening of 0, 13, 20 or 48 rows and columns, so that some
       bands are partly or wholly shortened.
     - the lane W check; a_steer_matches_skip, a_lanes_low and
       a_steer_written in the engine checker; cover c_steered_lane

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

Results
-------

These runs used the final testbench against the RTL as it stood at the time
of each run, and none of them failed.

=====================================  =======  ==================
run                                    seeds    result
=====================================  =======  ==================
every test of the list (26)            7 to 11  26 of 26 passed
top_rand_resets                        1 to 8   8 of 8 passed
every test of the list (28)            11       28 of 28 passed
=====================================  =======  ==================

The last row was run with ``python3 dv/run_tests.py --area top --seed 11``
on the design with lane steering. The rows above it were run before it.

The longest test at MPAR=2 takes about 7 seconds and the longest of all
(top_rand_profiles_e4) about 10 seconds, on a shared machine.
