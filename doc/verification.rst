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

The environment has a stream source, a sink on each output stream, an APB
master and a scoreboard. The two sinks are one class with separate knobs
(ready percentage, stall rate and length, a TREADY script and a hold mode),
so ``m_axis`` and ``m_soft_axis`` see independent backpressure. All of them work on one cycle scheme. The agents drive their
signals with nonblocking assignments just after the rising edge, and the
scoreboard looks at the ports at the falling edge, when everything has
settled, and works out which transfers the next rising edge will make. Nothing
in the testbench races the design.

A reset normally makes the APB master drop the transfer it has on the bus.
A test can set the master's hold option instead, and then the setup or access
phase stays on the bus through the reset with PSEL, PENABLE, PADDR and PWDATA
unchanged, and a queued transfer may start inside the reset. No other test
sets it.

In each cycle the scoreboard handles the events of the coming edge in this
order:

1. An APB access that completes is checked against the register model as it
   stands in this cycle (PSLVERR always, read data where it can be predicted).
2. An input beat is passed to the model, 32 samples at a time. A first beat
   calls ``ekt_dpi_frame_begin``, which snapshots the model's copy of the
   profile, and a TLAST beat calls ``ekt_dpi_frame_end``, which decodes the
   frame and queues its expected output beats and status. The EXPORT bit of
   the active copy at the first beat decides whether the queued beats are
   the 32-bit words of ``m_axis`` or the 256-bit soft beats.
3. An output beat on either stream is compared with the head of that queue:
   data, TLAST and TUSER.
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

The choices made once per profile or per frame are drawn by ``randomize()``.
``tb_top_profile`` holds the component code, both shortenings, the limit, ET,
the threshold and the alpha and beta tables as rand members, and
``tb_top_frame`` holds the frame's profile, noise class and length class.
Their ``dist`` constraints carry the weights. For example, each shortening
is 0 in two draws of eight, 48 in one and any value from 0 to 48 in the
other five, a quarter of the profiles take the fixed alpha and beta ramps,
and a test that asks for 20% length errors gets early, late and single-beat
frames in a third of those each. The limit is drawn from 1 to ``max_limit``,
a plain member that the test sets, mostly from ``+max_limit``. Everything
drawn per beat or per cycle (samples, flips, gaps, TREADY and idle data)
still comes from ``$urandom``, because Verilator 5.052 manages about 100
``randomize()`` calls a second, and fewer on the profile class. A failed
``randomize()`` stops the test with ``$fatal``.

Verilator's solver needs two precautions. It favours the top of a plain
``inside`` range (in a check of 1,000 draws, ``inside {[0:4]}`` gave 4 half
of the time), while a ``dist`` of equal weights comes out uniform, so every
range is written as a ``dist``. And ``randomize()`` runs the SMT solver z3,
which must be on PATH. Without it every call fails and stops its test.

The encoder ports have a source, a sink and a scoreboard of their own, on
the same cycle scheme. The encoder scoreboard takes each cycle before the
decoder's, so a first beat sees the active copy of its profile before a
commit of the same edge lands, and gets the old copy as the interface chapter
requires. It keeps every input beat of a frame, and when the TLAST beat is
accepted it passes them to the model (``ekt_dpi_enc_begin``, ``_bit``,
``_end``) and gets the coded beats and the length-error flag. The encoder
sends each row as soon as it is encoded, so the output of a frame starts long
before its input ends. The scoreboard therefore holds the output beats of a
frame until its prediction exists and then compares them in order. It also
notes the cycles of each frame's first and last output beat, which the
throughput test uses.

Checks
------

=====================================  ============================================================
check                                  how
=====================================  ============================================================
output data, TLAST position, TUSER     every beat against the model, TUSER zero on non-TLAST beats
soft bytes, TLAST position, TUSER      every ``m_soft_axis`` beat against the model's soft beats,
                                       all 32 bytes including the zero bytes past the end, and
                                       TUSER as on ``m_axis``
stream of a frame                      a frame's beats must come on the stream that its profile
                                       copy selects, and a beat offered on the other one fails
order over both streams                a beat offered on either stream must belong to the oldest
                                       frame not yet delivered, and at most one TVALID is high
frame order, loss, duplication         expected frames are kept in acceptance order, and an extra
                                       beat, a missing frame or a frame left at the end fails
PSLVERR                                predicted for every access (unmapped address, write to a
                                       read-only register, partial PSTRB, out-of-range field)
register read data                     predicted for every read except STATUS, SKIP_ROWS,
                                       SKIP_COLS and SKIP_Z, which are predicted only when no frame
                                       is in flight
counters and histogram                 FRAMES, FAILURES, LENERRS and HIST from frames delivered on
                                       either stream,
                                       SKIP_ROWS, SKIP_COLS and SKIP_Z from the model's skip counts
irq                                    every cycle out of reset, equal to the OR of the bits set in
                                       both IRQ_STATUS and IRQ_ENABLE of the model in the same cycle,
                                       and low in every reset cycle after the first
ENGINE_EN = 0                          a first beat accepted while the mask has been zero fails
reset                                  TREADY, PREADY and both output TVALIDs low in every reset
                                       cycle, and no beat on either stream for a frame in flight
                                       at the reset
handshakes                             concurrent assertions: output beat held under backpressure
                                       on both streams, at most one output TVALID,
                                       TUSER zero without TLAST, APB access phase after setup,
                                       no APB wait states, the testbench's own source held
encoder beats, TLAST, TUSER            every coded beat against the model, TUSER zero on beats
                                       without TLAST
encoder order, loss, duplication       frames kept in acceptance order, and a beat with no frame
                                       outstanding, a beat past the expected TLAST, an early TLAST
                                       or a frame left at the end fails
encoder reset                          s_enc TREADY and m_enc TVALID low in every reset cycle, and
                                       a beat offered in the first cycle after a reset is accepted
encoder handshakes                     concurrent assertions: coded beat held under backpressure,
                                       TUSER zero without TLAST, the testbench's own input held,
                                       and the bound ``ekt_encoder_checker``
encoder register loads                 each data register loads in no more cycles than its stage
                                       takes values, plus the reset cycles (``make coverage``, see
                                       the encoder unit testbench)
first cycle after reset                a first beat offered in the first cycle after a reset must be
                                       accepted then
APB transfer held through a reset      in ``top_apb_reset_hold``, PSEL, PENABLE and PREADY high with
                                       the held address in the first cycle after the reset, PSLVERR
                                       and read data against the reset register model, and the write
                                       read back
STATUS bits 8 and 9                    every STATUS read: bit 8 set exactly while an input frame is
                                       open, bit 9 set whenever a beat is offered on either output
                                       stream and clear
                                       when no accepted frame is left to deliver (see below)
STATUS engine bits                     no more engine bits than frames that can be decoding, none for
                                       an engine that holds none of them, and the bit of every placed
                                       frame when all of them must be decoding
engine choice                          the scoreboard checks each frame that STATUS lets it place
                                       against the mask, the fewest-frames rule and the round robin,
                                       and ``top_mask_in_flight`` checks the mask around a write
SKIP_ROWS, SKIP_COLS after a clear     in ``top_lenerr_stall``, between the model's skips of the
                                       frames accepted after the clear and those plus the skips of
                                       the frames outstanding at it
effective coefficient A                every ``coef_update`` pulse of every engine against the
                                       model's A(h) of the frame with that sequence number, and
                                       exactly HALF pulses before the frame's TLAST beat (see
                                       "Adaptive coefficient" below)
watchdog                               a cycle limit in every test and a time-out on every wait
cover points                           each test lists the cover points it must hit, and a miss
                                       fails it
=====================================  ============================================================

``irq`` and STATUS bits 8 and 9 are checked in the exact cycle that the
interface chapter gives. In every cycle ``irq`` must equal the OR of the bits
set in both IRQ_STATUS and IRQ_ENABLE of the register model as a read would
return them in that cycle, so it must rise in the cycle after the TLAST beat
that sets an enabled cause and fall in the cycle after the write that clears
it. While ``rst_n`` is low, ``irq`` must be low from the second cycle of the
reset on, because the first clock edge of the reset clears it. The first
reset cycle is not checked. A first beat accepted in the cycle in which an
ENGINE_EN write of zero completes is allowed, and from the next cycle on it
is an error.

STATUS and the engine choice
----------------------------

Bits 8 and 9 follow the ports, and the scoreboard checks them in the cycle
of the read. The engine bits are checked only as far as the ports fix them,
because the ports do not show where a frame is. A frame can be decoding only
between the acceptance of its TLAST beat and the cycle before its first
output beat is offered, and we allow an engine bit a cycle of lag at that
first output beat, since the interface chapter ties the engine bits to no
port. The lag is allowed also when the first beat follows the previous
frame's TLAST beat with no idle cycle. The rules are these:

* Bit 8 must be set in a read exactly when an input frame is open, that is
  from the cycle after a first beat without TLAST is accepted up to and
  including the cycle in which its TLAST beat is accepted. A read in the
  cycle of a first beat sees it clear, and a read in the cycle after the
  TLAST beat sees it clear.
* Bit 9 must be set in every read made while an output beat is offered, and
  clear in every read made while no output beat is offered, no output frame
  is part way out and no accepted frame waits to leave, the cycle right
  after the last TLAST beat included. When frames wait, egress may already
  hold the next one, so a read with the output quiet is judged later. If a
  read at least a cycle on, with no frame delivered in between, shows the
  next frame to leave still decoding, the earlier read must have had bit 9
  clear. The one cycle between the two reads is the engine bits' lag.

* An engine bit needs a frame that can be decoding. A read with more engine
  bits than such frames fails, and so does a bit for an engine that holds
  none of them when the engine of each of them is known.
* When a read shows as many engine bits as there are frames that can be
  decoding, each of those frames is decoding on an engine of its own. The
  scoreboard then places the one frame whose engine it did not know, and a
  frame already placed whose bit is clear fails. A frame is also placed at
  its first beat when the mask leaves it a single engine, and at NENG = 1.
* A frame's engine choice is checked once a read shows the frame and every
  frame held at its first beat decoding, with no frame delivered since, so
  the numbers of frames held are exact. The engine must be enabled, have a
  free slot and hold the fewest frames, and when the previous frame's
  engine is known it must be the one that the round robin from the engine
  after it gives. A first beat accepted in the cycle an ENGINE_EN write
  completes or in the next may use either mask, but from the next cycle on
  the frame's engine, whenever the mask or STATUS shows it, must be enabled
  in the new mask. With the mask delayed by a register in front of the
  ingress engine choice (planted in a copy, not kept), ``top_mask_in_flight``
  at seed 1 fails at a narrowing write with "frame 5 went to engine 1, which
  ENGINE_EN 0x1 disables". Before this rule the same fault was caught only
  two cycles after a later widening write, by the test's own check.

For example, at NENG = 4 with the previous frame on engine 1, engines 1 and
2 each holding a frame and engines 0 and 3 idle, the next frame must go to
engine 3, not engine 0.

The round robin counts from the engine that took the previous first beat,
as the interface chapter states. The first frame after a reset is checked
against the fewest-frames rule only, not against the round robin's start
at engine 0. An engine that already decodes a frame shows no change when it takes
another, so frames sent to busy engines are never placed, and the choice
among engines that all hold frames is not checked. No read can require an
engine bit to be set, because the interface chapter bounds neither when a
frame starts decoding nor when it stops.

Three choices were made for the encoder. A late frame may send its coded
TLAST beat before the dropped tail of its input has ended, because the flag is
known once beat E_i arrives without TLAST, so the scoreboard accepts either
order. The rule of at most 4 idle cycles between back-to-back frames is
checked for shortened frames as well as the largest ones, because the
interface chapter states it for any frames. A beat offered in the first cycle
after a reset must be accepted in that cycle.

Soft output stream
------------------

The register model keeps EXPORT in each profile's staging and active copy,
like every other profile field, and a commit copies it into the model with
``ekt_dpi_profile_export``. A frame takes the flag of the active copy at its
first beat, so a commit that meets the first beat leaves the frame on the
stream of the old copy. At the TLAST beat the model decodes the frame once,
and the scoreboard queues either its ``m_axis`` words or its soft beats, each
beat as eight words from ``ekt_dpi_soft_data``. The scoreboard also checks
that the model's own snapshot of the profile carries the same flag, which
catches a testbench that forgets to mirror a commit.

Both streams share one expected queue, because the interface chapter orders
frames over both of them together. In every cycle the scoreboard looks at
both TVALIDs. A beat offered on one stream while the head of the queue
leaves on the other fails, and so does a beat with nothing outstanding. This
is stricter than checking accepted beats only, because a younger frame's
first beat must not even be offered before the older frame's TLAST beat has
been accepted. A frame has left when its TLAST beat is accepted, and only
then do FRAMES, FAILURES, LENERRS, the histogram, the interrupt causes and
the cover points see it, on whichever stream it came.

A mismatch on ``m_soft_axis`` names the frame, the beat and the first byte
that differs, as its information position and its row and column in the
matrix, with both bytes split into D, SIGN and MAG, and says how many of
the 32 bytes differ. For example, a frame of the unshortened (128,106)
code whose position 40 differs reports row 0 and column 40.

The tests that step a frame to its TLAST beat and hold it
(``wait_last_pending``, ``hold_outputs``) do so on both streams, and the
sink whose TLAST beat waits is given by ``pending_sink``. The exit-bound test
keeps EXPORT clear, because the bound it checks is stated for ``m_axis``.

Adaptive coefficient
--------------------

The register model keeps ADAPT (PROF[p].CTRL bit 18) in the staging and
active copy of every profile, and a commit mirrors it into the model with
``ekt_dpi_profile_adapt``. A frame takes ADAPT with the rest of the active
copy at its first beat. Profiles drawn by ``randomize_fields`` set ADAPT in
``+adapt_pct`` percent of the draws, and half of those draws take the
published alpha schedule (0, 3, 5, 8, 11, 14, 16, 16 in sixteenths, then 16)
in place of the drawn table. ADAPT is drawn after ``randomize()`` and only
when the percentage is above zero, so the tests that leave it at zero keep
their random sequences and run ADAPT-clear frames only. They are the check
that ADAPT clear gives today's bits. The exceptions are ``top_first_cycle``
and ``top_regs``, whose CTRL words with random or all-ones spare bits now
set ADAPT in some profiles.

A wrong A often changes no output bit, so A is checked on its own in every
top-level test. ``ekt_coef_checker`` is bound into every ``ekt_alpha_adapt``
and hands each ``coef_update`` pulse (context, sequence number,
half-iteration and value) to the scoreboard through the package
``ekt_coef_pkg``. The scoreboard numbers frames as ingress does, from 0
after every reset and modulo 2^8, and when a frame's TLAST beat is accepted
it reads A(h) for h = 1 to HALF from the model (``ekt_dpi_frame_coef``).
Each pulse must then name a frame in flight, come from the same engine and
context as the frame's earlier pulses, carry the next half-iteration in
order and equal the model's A(h). When the frame's TLAST beat leaves, it must
have had exactly HALF pulses. A pulse that arrives before a late frame's
TLAST beat is held until that beat. A mismatch stops the test with a short
case in this form, followed by the sequence number, the checker instance
and context, ADAPT, the profile and the source frame::

  FAILED seed S cycle C: A check, frame N half H: expected X, got Y (...)

Two checks keep the model honest at the same time. The scoreboard sums the
magnitudes of the samples it passed to the model, the first
(128 - s_r)(128 - s_c) of the frame, and the model's S_R must equal that sum.
Each A(h) of the model must also follow from the rule of the algorithm
chapter applied to the model's own S_C(h-1) and N_B(h-1) and the frame's
profile copy. Neither needs the RTL.

The checker also asserts the port contract on its own, in every build that
contains the unit (the perf testbench included):

=========================  ==================================================================
assertion                  rule
=========================  ==================================================================
a_update_active            a pulse needs a frame taken by its context
a_update_seq               a pulse names the sequence number of the frame that its context
                           took last (DS_SEQ of the slot at the take)
a_update_half              the pulses of a frame count 1, 2, 3 and so on from the take
a_update_after_continue    a pulse for h of 2 or more follows a continue decision of its
                           context and no stop
a_update_table             h = 1 of every frame, and every h of a frame with ADAPT clear,
                           takes 8 x alpha[a] of the slot's profile
a_decision_count           a decision after half-iteration h comes after exactly h pulses
a_coef_held                a context's byte of ``coef`` equals its last pulse's value in
                           every cycle without a pulse of that context
=========================  ==================================================================

The checker publishes, for the tests, whether any context has an adaptive
frame with a continue decision and no pulse yet (a division in progress),
and it reports a take of an ADAPT-clear frame within 8 cycles of an
adaptive frame's stop in the same context. Its cover properties
c_adapt_update (a pulse for h of 2 or more of an adaptive frame),
c_coef_clamp (an adaptive pulse of 255) and c_stop_then_table_take count
towards ``make coverage`` like those of the other checkers.

These tests cover the feature. All of them run at NENG=1 and MPAR=2 unless
the table says otherwise, and all of them compare every output bit, soft
byte and status word with the model as any top-level test does.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - test
     - what it does
     - cover points it must hit
   * - top_adapt_rand
     - ``top_rand_profiles`` with ``+adapt_pct=50``: random profiles, half
       of them adaptive and half of those with the published schedule, EXPORT
       random, random lengths, gaps, backpressure, commits and bad writes.
       Profile 7 runs L = 8 with ET off and ADAPT set. It runs at LLR_WIDTH 4
       and 6 with 20 frames (``_q4``, ``_q6``), at NENG=2 with MPAR=4 and 24
       frames (``_m4``), at MPAR=8 with 30 frames and limits up to 8 (``_m8``)
       and at NENG=4 with MPAR=8 and 40 frames (``_e4``).
     - the four of top_rand_profiles, adapt_frame, adapt_soft_frame,
       adapt_half_16
   * - top_adapt_alone
     - Adaptive frames sent one at a time, each waiting for the previous one
       to leave and then a random gap of up to a half-iteration, so one
       context decodes alone and the first band of each half-iteration
       follows its decision closely. Three profiles: code 0 with ET on, code
       1 shortened at L = 2 with ET off, and a random one. Also at MPAR=8
       with limits up to 4 (``_m8``).
     - adapt_frame, adapt_update_context_alone, adapt_stop_early,
       adapt_stop_limit
   * - top_adapt_stop_table
     - The input is saturated and the output always ready. Adaptive frames
       that stop after two or three half-iterations (clean or lightly noisy,
       ET on) alternate with ADAPT-clear frames, and a long frame every
       fourth pair keeps the other context busy, so the context that stops
       takes the waiting ADAPT-clear frame at once. Also at MPAR=8
       (``_m8``).
     - adapt_stop_early, adapt_stop_then_table_take,
       c_stop_then_table_take
   * - top_adapt_commit
     - ADAPT of profile 3 is flipped by commits: one cycle before, on the
       edge of and one cycle after a first beat naming it, while a frame of
       it pauses part way in, while one waits behind another with both
       outputs held, and while one is part way out. Then 10 frames of three
       profiles under random traffic and 10% length errors, with a flip every
       500 to 4,000 cycles.
     - adapt_flip_meets_first_beat, adapt_flip_mid_input,
       adapt_flip_frame_held, adapt_flip_mid_output, adapt_frame,
       commit_one_before_first_beat, commit_one_after_first_beat
   * - top_adapt_codes
     - Five profiles alternate between frames: adaptive codes 0, 1 and 2 at
       s_r = s_c = 48 (ET on, ET off at L = 2, ET on), an ADAPT-clear
       profile at s_r = s_c = 48 and a random adaptive one, under random
       traffic. Also at MPAR=8 with limits up to 4 (``_m8``).
     - adapt_code_0, adapt_code_1, adapt_code_2, adapt_max_shortening,
       profile_switch, adapt_stop_early, adapt_stop_limit
   * - top_adapt_length
     - Adaptive frames with early, late and single-beat TLAST, one at a time
       and then back to back with 60% length errors. An early frame's S_R
       holds only the samples that arrived.
     - adapt_length_early, adapt_length_late, adapt_length_single
   * - top_adapt_clamp
     - Clean and lightly noisy frames on a profile with alpha 16 and beta 1
       or 2, where S_R is large beside E(h) and A clamps at 255, and on a
       profile whose alphas are all zero, so A is 0.
     - adapt_coef_clamp, adapt_alpha_zero
   * - top_adapt_estimate_zero
     - Every beta is zero and the frames are clean. Code 0 at threshold 0
       skips every word, and code 1 with no skipping decodes every word to
       one codeword with no competitor, so both S_C and N_B x beta are zero
       and A = 8 x alpha[a]. Two frames of random data follow, on which most
       words have no candidate.
     - adapt_estimate_zero, frame_failed
   * - top_adapt_half_16
     - Runs at MPAR=8. Medium noise on adaptive profiles at L = 8, with ET
       off (16 half-iterations) and with ET on.
     - adapt_half_16, adapt_stop_early
   * - top_adapt_reset
     - Four rounds. Three adaptive frames are sent, and once the checker
       shows a division in progress the test waits 0 to 4 cycles and resets,
       with a frame of the reset profile and an APB read in the first cycle
       after the reset. The sequence numbers restart, and two adaptive
       frames follow. Also at MPAR=8 (``_m8``).
     - reset_mid_division, first_cycle_beat, apb_first_cycle, adapt_frame
   * - perf_throughput_adapt
     - ``perf_throughput`` with ADAPT set: NENG=4, MPAR=8, code 0, L = 4
       with ET off and the output always ready. The mean interval between
       TLAST beats over 64 measured frames must be 560 cycles or fewer, and
       the worst single interval is printed.
     - none

These cover points are counted by the scoreboard, and the first two of the
checker's:

=============================  ==================================================================
cover point                    hit when
=============================  ==================================================================
adapt_frame                    an adaptive frame is delivered
adapt_code_N                   an adaptive frame of component code N is delivered
adapt_soft_frame               an adaptive exported frame is delivered
adapt_max_shortening           an adaptive frame with s_r = s_c = 48 is delivered
adapt_half_16                  an adaptive frame is delivered with HALF = 16
adapt_stop_early               an adaptive frame is delivered with HALF below 2L of its copy
adapt_stop_limit               an adaptive frame is delivered with HALF = 2L
adapt_length_early, _late,     an adaptive frame had an early, late or single-beat TLAST
_single
adapt_estimate_zero            the model's E(h) of a delivered adaptive frame was zero for some h
adapt_coef_clamp               its floor(8 x alpha[a] x S_R / E(h)) was above 255 for some h
adapt_alpha_zero               its alpha[a] was zero for some h of 2 or more
adapt_update_context_alone     the checker saw a pulse for h of 2 or more of an adaptive frame
                               while the other context of its engine held no frame decoding
adapt_stop_then_table_take     the checker saw a context take an ADAPT-clear frame within 8
                               cycles of an adaptive frame's stop there
reset_mid_division             a reset started while a division was in progress
adapt_flip_meets_first_beat    a commit that changes ADAPT shares an edge with a first beat
                               naming its profile
adapt_flip_mid_input           such a commit lands while a frame naming the profile is part way in
adapt_flip_frame_held          such a commit lands while a frame naming the profile waits
adapt_flip_mid_output          such a commit lands while a frame naming the profile is part way out
=============================  ==================================================================

What these tests do not check. They see A only at ``coef_update`` and in
the output bits, and never the statistics that the lanes and the skip path
send to ``ekt_alpha_adapt``. A wrong sum shows only through a wrong A, and a
sum that is off by a little often gives the same A. The cycle in which emit
and the skip path read A is not visible here either. A band scaled with the
A of the previous half-iteration shows in the output bits only when the two
values differ, which ``top_adapt_alone`` makes likely but cannot force.
That rule is the engine checkers' own. A frame in which every decoded word
has no candidate, the literal reading of E = 0, is not reached, because
with random data some words of every pass still get a candidate. So
``top_adapt_estimate_zero`` reaches E = 0 through zero betas instead. The
``make power`` figure with ADAPT set has no target, and
``perf_throughput_adapt`` compares its output with the model but not its A,
because the perf scoreboard does not collect the updates. The checker's own
assertions run there.

With the engine, lanes, ingress and model of the feature in place, the 19
new list lines and ``perf_throughput_adapt`` passed at seeds 1, 2 and 3 at
their listed builds without coverage, and the whole top-level list (93
lines) passed at seed 1 (``python3 dv/run_tests.py --area top --seed 1
--jobs 2``). ``perf_throughput_adapt`` gave a mean interval of 513.0 cycles
and a worst single interval of 741 cycles at each seed, the same as
``perf_throughput``. ``make power SEED=3`` gave a duty of 37.7% with the
power profile and 47.3% with ADAPT set on it, at 5.03 and 5.12
half-iterations a frame. To see the A check fail, a copy of the checker that
was not kept added 1 to each value of h = 3 that it handed over, and
``top_adapt_alone`` at seed 1 then stopped at its first frame with
"A check, frame 0 half 3: expected 36, got 37".

``make coverage`` was run at seed 11 with two jobs in a separate clone at
the commit that added the adaptive coefficient unit to ``make synth``, and
its analysis again with the cover points of this section. All 177 tests
passed, and it gave lines 2,994 of 3,055 (98.0%), branches 1,654 of 1,675
(98.7%), scoreboard cover points 146 of 146 and cover properties 44 of 44,
with c_stop_then_table_take hit 5 times in ``top_adapt_stop_table`` and 3
times in ``top_adapt_stop_table_m8``.

Three-dimensional code
----------------------

A profile with CODE = 3 selects the cube of the algorithm chapter, and the
testbench treats it like any other profile. The register model accepts code 3
with L of 1 to 5 and s_x and s_y of 12 or less, checks a write of CTRL against
the staged SHORTEN and the other way round as the interface chapter gives, and
keeps SKIP_Z beside SKIP_ROWS and SKIP_COLS with the same rule for reads while
frames are in flight. The source builds a cube frame from the model's cube
encoder, plane by plane with x fastest, and sends (32 - s_x)(32 - s_y) x 16
samples. The scoreboard needs nothing new for the output, because the model
decodes the cube at the TLAST beat and queues its beats and status as for a
square frame. It adds the model's X, Y and Z skips of each pass to the three
skip counters. ``top_rand_profiles`` takes ``+cube_pct=N`` and then turns N
percent of its random profiles into cubes.

These tests run at NENG=1 and MPAR=2 unless the table says otherwise, and the
suffixes select parameters as in the list of tests below.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - test
     - what it does
     - cover points it must hit
   * - top_3d_frames
     - Cube frames alone, from clean to random data, under random traffic:
       unshortened at L = 2 with ET on and a skip threshold of 2, s_x = 9 and
       s_y = 5 at L = 1 with ET off, and a random shortening at L = 2 with ET
       on. Also at MPAR=8 with 8 frames (``_m8``).
     - code_3, cube_frame_converged, cube_stop_early, cube_stop_limit,
       cube_skip_x, cube_skip_y, cube_skip_z
   * - top_3d_mixed
     - Profiles 0 to 2 are square of codes 0 to 2 and profiles 3 to 7 random
       cubes, and square and cube frames alternate under random backpressure
       on both outputs, about half of the profiles exported. Also at NENG=2
       with MPAR=4 (``_m4``), at MPAR=8 with 12 frames (``_m8``) and at NENG=4
       with MPAR=8 with 16 frames (``_e4``).
     - code_0 to code_3, profile_switch
   * - top_3d_max_shorten
     - Cubes at s_x = s_y = 12 (L = 1 with ET off and L = 2 with ET on)
       alternate with square frames of the three codes at s_r = s_c = 48.
       Also at MPAR=8 with 10 frames (``_m8``).
     - cube_max_shortening, max_shortening, profile_switch
   * - top_3d_limits
     - L = 1 and L = 5 with ET on and off. The frame of L = 5 with ET off
       runs 15 passes and uses alpha[16], so it is sent at MPAR=8 only
       (``_m8``), where passes are short.
     - cube_half_3, cube_stop_limit, cube_stop_early, and at MPAR=8
       cube_half_15
   * - top_3d_soft_adapt
     - Exported, adaptive and exported adaptive cube profiles (one with the
       published alpha schedule) beside an exported square profile, with
       independent backpressure on the two outputs. Also at MPAR=8 with 10
       frames (``_m8``).
     - cube_soft_frame, cube_adapt_frame, adapt_frame, soft_frame,
       adapt_soft_frame, hard_then_soft, soft_then_hard
   * - top_3d_length
     - Early, late and single-beat TLAST on cube frames, one of them a clean
       frame one beat short. At s_x = 2 a row is 30 samples, so a beat carries
       parts of up to three rows.
     - length_exact, length_early, length_late, length_single, cube_lenerr
   * - top_3d_commit_switch
     - A commit switches profile 1 from a square code at s = 40 to a cube and
       back while a frame naming it is part way in and older frames of the
       old copy are still held. The square code and the shortenings change
       every round.
     - commit_mid_input, commit_frame_held, code_0 to code_3
   * - top_3d_reset_z
     - A reset halfway through the first Z pass of a cube frame (two passes
       of 512/m bands after its last input beat), with a frame and a read of
       SKIP_Z in the first cycle after it. Two rounds, then a cube frame that
       must decode to the end. Also at MPAR=8 (``_m8``).
     - reset_in_traffic, first_cycle_beat, apb_first_cycle, code_3
   * - top_3d_pslverr
     - The CTRL and SHORTEN cross-checks in both write orders: code 3 over a
       staged s = 40, over s_x or s_y of 13, and at L = 6 and 8 must fail,
       SHORTEN above 12 under a staged code 3 must fail, and the way back to a
       square code at s = 40 works only with CTRL first. Each outcome is
       stated in the test as well as predicted by the register model, and a
       cube frame is decoded between.
     - apb_write_error, code_3
   * - top_3d_held_younger
     - A leading frame is held on its TLAST beat, and behind it a cube frame
       is followed by two square frames that stop after two half-iterations.
       Half an iteration later STATUS is read, and the younger frames must
       wait while the cube frame still decodes and then leave after it. Two
       rounds. Also at MPAR=8 (``_m8``).
     - cube_younger_held, code_3
   * - top_3d_ingress_bound
     - One cube frame for each shortening, at full input rate with both
       outputs always ready, L = 1 and clean data, eight profiles a round.
       At MPAR=2 the 25 pairs of s_y in {0, 7, 8, 11, 12} and s_x in
       {0, 1, 6, 11, 12}, and at MPAR=4 (``_m4``) s_y in {0, 1, 6, 11, 12}
       with every s_x (65 frames). At MPAR=8 (``_m8``) all 169 pairs, then
       21 frames at s_x = s_y = 12 with a pause of 16 cycles after one of
       the beats 170 to 190. The pause lets the writer catch up, and planes
       14 and 15 then arrive at full rate with the writer waiting for plane
       14, which is the case that sets the 3D bound. With ``+ingress_report``
       the top checker prints every frame's ingress time and the worst one.
       Once every frame has left, the test reads the checker's worst 3D
       ingress time and limit and prints them. It fails if no 3D frame was
       timed or the worst time is above the limit, and at MPAR=8 also unless
       the worst time equals the limit.
     - code_3, cube_max_shortening
   * - top_3d_grid
     - The directed case of the three-pass failure rule, described below.
       Three frames: the grid on the steered profile, on the carried profile
       and on an exported copy of the steered profile. Also at MPAR=8
       (``_m8``).
     - cube_frame_failed, cube_frame_converged, cube_grid_checked,
       cube_soft_frame
   * - top_3d_vsat
     - Runs at LLR_WIDTH 4 and 6 (``_q4``, ``_q6``). Alpha 16 in every pass,
       the largest beta and heavy noise or random data, so V and R'_out reach
       VMAX. Half of the frames are exported and one profile is adaptive.
     - cube_soft_vmax, cube_soft_frame, cube_stop_limit
   * - top_3d_engine_mix
     - Square and cube frames in the two contexts of one engine, with the
       input saturated so that all three slots stay held, and output stalls
       of up to 3,000 cycles. Also at MPAR=8 (``_m8``), where the cubes run
       L = 4.
     - all_slots_held, profile_switch, code_3, output_stall_2000
   * - top_3d_rand_e4
     - ``top_rand_profiles`` at NENG=4 and MPAR=8 with ``+cube_pct=30``, 24
       frames and limits up to 3.
     - as top_rand_profiles
   * - top_enc_cube
     - The encoder ports with cube profiles at s_y and s_x of 0 and 0, 12
       and 12, 0 and 1, and 12 and 1 beside three square profiles, with
       input gaps, output stalls and length errors, every beat against the
       model.
     - enc_cube_max_shortening, as the other encoder tests
   * - top_enc_cube_loopback
     - Runs at MPAR=8 with 6 frames. Cube frames from the encoder at three
       shortenings, mapped to full-reliability samples with a few flipped
       bits at distinct x, y and z, go through the decoder and must come
       back equal to the encoder input.
     - loopback_code_3, loopback_flipped, enc_cube_max_shortening,
       enc_no_shortening
   * - perf_throughput_3d
     - Back-to-back unshortened cube frames at NENG=4 and MPAR=8 (see the
       performance chapter).
     - none

The scoreboard hits these cover points at the delivery of a cube frame, and
the tests hit cube_grid_checked and cube_younger_held themselves:

=============================  ==================================================================
cover point                    hit when
=============================  ==================================================================
cube_frame_converged,          a cube frame is delivered with FAIL clear or set
cube_frame_failed
cube_stop_early                a cube frame is delivered with HALF below 3L of its copy
cube_stop_limit                a cube frame is delivered with HALF = 3L
cube_half_N                    a cube frame is delivered with HALF = N (3 to 15)
cube_skip_x, cube_skip_y,      the model skipped more X, Y or Z words of a cube frame than the
cube_skip_z                    wholly shortened ones
cube_max_shortening            a cube frame with s_x = s_y = 12 is accepted
cube_soft_frame                an exported cube frame is delivered
cube_adapt_frame               an adaptive cube frame is delivered
cube_soft_vmax                 an exported cube frame has a byte with MAG at VMAX
cube_lenerr                    a cube frame ended before or after its expected beat
cube_grid_checked              the model gave the expected status for the grid frame
cube_younger_held              with four frames outstanding half an iteration after the square
                               frames behind a cube frame went in, STATUS showed an engine
                               decoding
enc_cube_max_shortening        an encoder frame is accepted for a cube at s_x = s_y = 12
loopback_code_3                a cube loopback frame came back equal to its information
=============================  ==================================================================

The three-pass failure rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A rule that looked at the last two passes only, as the square code does,
would call some cube frames decoded whose X lines are not codewords. Random
frames reach that case too rarely to rely on, so ``top_3d_grid`` builds one
by hand. The cube is all zero, received as a strong 0 everywhere except a
grid of 16 samples at one column x0, rows y1 to y4 and planes z1 to z4, which
are received as a weak 1. The rows are the support of a weight-4 Y codeword
and the planes that of a weight-4 Z codeword, which the test finds in
GF(2^5) and GF(2^4) itself. The profile has s_y = 3 and s_x = 2, L = 1, ET
off and no skipping. With alpha[2] = 0 (the steered profile) the X pass
leaves V = 0, so the Y pass reads the channel again. With alpha[2] = 16 (the
carried profile) the X pass's correction reaches the Y pass. The model must
decode the grid as follows:

============  ==============================  ==============================
pass          steered, alpha[2] = 0           carried, alpha[2] = 16
============  ==============================  ==============================
input         grid set                        grid set
1 (X)         grid cleared, the 16 X-lines    grid cleared, the 16 X-lines
              through it changed              through it changed
2 (Y)         grid set again, the 4 Y-lines   nothing changed
              at x0 changed
3 (Z)         nothing changed                 nothing changed
status        HALF 3, FAIL 1, CORR 0          HALF 3, FAIL 0, CORR 16
============  ==============================  ==============================

Before any frame is sent, the test decodes the grid on each profile with the
model and reads back the D of all 16,384 samples after every pass, the
changed and codeword flags of every word, and cw(h) and chg(h). D must match
the table at every sample, exactly the lines through the grid must change in
a pass that moves it, and every word of every pass must decode to a
codeword. The test then checks the final D with its own S1 and parity
tables. Every Y-line and Z-line is a codeword, and on the steered profile
exactly the 16 X-lines through the grid have odd parity. From the model's
flags, the two-pass condition (cw(2), cw(3) and not chg(3)) holds on both
profiles while the three-pass condition fails on the steered one only, so
the frame tells the two rules apart. Each pass must skip only its wholly
shortened lines, which are 48 X-lines, 32 Y-lines and 154 Z-lines here. We
run these checks before the frames go in because the scoreboard streams
every accepted beat into the same model frame.

The ports show no single pass. The RTL gets the steered frame, the carried
frame and the steered grid on a profile with EXPORT set, and the scoreboard
checks the output bits, the status and every soft byte against the model.
An exported value is R + V with the V that the Z pass wrote, so the Z pass's
own extrinsic values reach a port in that frame. After the last frame the
test reads FAILURES, SKIP_ROWS, SKIP_COLS and SKIP_Z. With L = 1 each skip
counter takes exactly one pass of every frame, and each counter must rise by
the model's count for its pass. Inside the block, ``ekt_convergence_checker``
works out cw(h) and chg(h) of every RTL pass from the engine's own D writes
and asserts the failure rule at the stop.

The engine testbench sees the single passes that the ports hide.
``eng_cube_grid`` sends the same grid on the steered and the carried profile
to one engine and frame store, and keeps the model's D after every pass
(``frame_pass_d``) for each frame. Every word that the engine writes back must
then carry its frame's R and the D of its own pass. A word is written once in
an X or Y pass, and m times in a Z pass, once for each tile row r in turn. The
Z write of row r must carry rows 0 to r from the Z pass and the later rows
from the Y pass, because the later rows are decoded in later bands. On the
steered frame this puts the grid set in the Y pass's writes and cleared in the
X pass's, which is the D that the failure rule must see. The grid's Z pass
changes no D bit, so noisy cube frames follow in the same test (one at
MPAR = 2, two at MPAR = 8), and the
test fails unless some Z writes carry changed samples of each kind. As in
every engine test, each lane's W of every pass is compared with the model's,
and the final R, V and D of every word, HALF, FAIL and the skip counts are
checked at the end. V is compared only after the last pass, because the model
keeps no V per pass. The pass flags cw(h) and chg(h) of the RTL are checked
only through FAIL and ``ekt_convergence_checker``.

================  ==========  ======
test              seeds       result
================  ==========  ======
top_3d_grid       1, 2, 11    pass
top_3d_grid_m8    1, 2, 11    pass
eng_cube_grid_m2  1, 2, 11    pass
eng_cube_grid_m8  1, 2, 11    pass
================  ==========  ======

Unit tests of the code
~~~~~~~~~~~~~~~~~~~~~~

The engine, lane, algebraic, word check, register block and encoder
testbenches each have their own cube tests. The engine testbench places a
cube in the tile words as 512 rows (32z + y) of 32 columns, and for every
pass compares each lane's W with the model's, X, Y and Z lanes alike, counts
the reads and writes of every Z pass (each word once for each of its m tile
rows) and checks the Z skip count against the model. In
``eng_cube_grid`` it also compares R and D of every word that the engine writes back with the model's D after that word's pass.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - what it does
   * - eng_cube
     - Four cube profiles, unshortened, at s_x = s_y = 12 and two at random
       shortening, with thresholds of VMAX or 2 to 8 and ET on. The frames are
       clean, light, medium, one flip, heavy and random. At MPAR = 2, 8 and at
       MPAR = 4 with LLR_WIDTH = 6 (``eng_cube_m4_q6``).
   * - eng_cube_et_off
     - ET off at L = 1 and at L = 2 (MPAR = 2) or 5, where the model must give
       3L passes, beside a third profile at L = 5. At MPAR = 2 and 8.
   * - eng_cube_adapt
     - Three adaptive cube profiles, one with ET off and one with
       alpha[3] = 0. At MPAR = 2 and 8.
   * - eng_cube_grid
     - The grid of ``top_3d_grid`` on the steered profile (alpha[2] = 0) and
       the carried profile (alpha[2] = 16), at s_y = 3, s_x = 2, L = 1, ET off
       and no skipping, then one heavy and one medium noisy cube frame. The
       model must give the grid's D of the three-pass rule's table and HALF 3
       with FAIL 1 or 0. Every write-back of these frames is compared with
       the model's D after its pass (see the three-pass failure rule). Four
       grid frames and two noisy frames at MPAR = 8, and two grid frames and
       one heavy frame at MPAR = 2.
   * - eng_mixed
     - Square and cube frames in turn from a burst, so that the two contexts
       hold one of each. The test fails if a square and a cube frame never
       decoded together. At MPAR = 2, 8 and at MPAR = 4 with LLR_WIDTH = 4
       (``eng_mixed_m4_q4``).
   * - lane_cube_m2, lane_cube_q4, lane_cube_q6, lane_cube_m8
     - 1,000 bands at MPAR = 2, 2,000 at MPAR = 4 with LLR_WIDTH 4 and 6, and
       4,000 at MPAR = 8, mixing X and Z lines of both fields with square
       bands, against the model's word decode. A Z line comes as one valid
       sample a cycle. The testbench checks the model with its own GF(2^5)
       and GF(2^4) reference.
   * - alg_lines
     - Every pattern of 2,000 X, Y and Z line cases generated from galois's
       BCH(31,26) and BCH(15,11) (``dv/py/gen_alg_cases.py --seed 3``), with
       random square cases among them.
   * - word_check_directed_m8, word_check_directed_m2
     - The word check testbench (``dv/tb/word_check``) drives one
       ``ekt_word_check`` with band words shaped as the R' stage sends them
       and compares S1, S3, S5, the parity, the smallest ``|R'|`` and the
       codeword verdict of every band with the model's word check, which it
       first checks against its own syndromes. A result must come exactly
       3 cycles (WCHK_LAT) after the band's last word. The directed tests
       send a codeword, one, two and three errors, all zeros, all ones,
       zeros at RMAX and a random word at every shortening of the three
       square codes (0 to 48) and of X and Y lines (0 to 12), eight of each
       on Z lines, and one error at every position of every kind of line,
       all back to back in random order. A reset right after a band must
       lose its result, and a reset that cuts a band must give no result.
   * - word_check_rand_m8, word_check_rand_m2, word_check_q4, word_check_q6
     - 50,000 random words at MPAR = 8 and 20,000 at MPAR = 2, half of them
       square and half X, Y and Z lines. Half follow the previous band with
       no gap and the rest after idle cycles whose inputs carry noise. One
       band in 20 has idle cycles between its words, and about one in 50
       meets a reset before it or in its middle. ``word_check_q4`` (MPAR = 8,
       20,000 words) and ``word_check_q6`` (MPAR = 4, 10,000 words) run the
       same at LLR_WIDTH 4 and 6.
   * - csr_cube
     - Code 3 at L = 1 and 5 accepted and at 6 to 8 refused, square to cube
       from s = 40 in both write orders, each of s_x and s_y one above 12,
       cube back to square, cross-checks against the staged and never the
       active copy, another profile's code ignored, and writes at a reset.
       At NENG=1, at NENG=2 with LLR_WIDTH 4 (``_q4``) and at NENG=4 with
       LLR_WIDTH 6 (``_e4``).
   * - enc_cube
     - 120 cube frames with input gaps, 70% output ready, stalls of up to 40
       cycles and profile changes, one of them at a first beat.
   * - enc_cube_lenerr
     - 120 cube frames, a quarter early and a quarter late.
   * - enc_cube_rate
     - Six back-to-back frames at each s_x of 0, 1 and 12 and s_y of 0 and
       12, with the output always ready (see the performance chapter).
   * - enc_cube_rate_all
     - The same with three frames at every s_x and s_y from 0 to 12.
   * - enc_mixed
     - 200 frames, 40% of them cubes, with gaps, 50% output ready, stalls of
       up to 60 cycles and 25% length errors.
   * - enc_cube_reset
     - 120 frames, 60% of them cubes, with a reset every 1,500 cycles or so.
   * - enc_mixed_rate
     - 200 frames of the three square codes and the 3D code, unshortened and
       shortened, back to back with the output always ready. Same checks as
       enc_rate.
   * - enc_order_bound_d2, enc_mixed_rate_d2, enc_cube_rate_all_d2,
       enc_mixed_d2
     - The same tests on an encoder whose order queue and cube queue have
       two entries each (defines ``ENC_TB_ORDER_DEPTH`` and
       ``ENC_TB_CUBE_QUEUE_DEPTH``), the depth the design chapter says would
       do.

The encoder scoreboard compares every coded cube with the model and also
checks on its own that every X, Y and Z line of it is a codeword (zero
remainder over the first n - 1 positions and even parity over all n).

``make galois`` checks the model's cube code against galois. It takes
GF(2^5) and GF(2^4) with galois's default polynomials, checks every product,
inverse and position syndrome of both fields, line encodings against
BCH(31,26) and BCH(15,11) with an even parity bit, and the 16 patterns of
words of both lengths with 0 to 3 errors. The cube encoder must equal a
galois cube encoded X, Y, Z and Z, Y, X at five shortenings and with early,
single-beat and late frames. The model chapter gives the counts.

Assertions and cover properties of the code
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Most checkers learned the cube's passes, and some gained assertions of their
own. The checker named in each row is bound as in the sections above.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - assertions (checker)
     - what they say
   * - a_read_after_write (engine)
     - No address of a slot is read while a write to it is pending, in every
       pass of both codes. A Z band rewrites whole words, so a read in
       between would lose another tile row's update.
   * - a_half_complete, a_decision_time, a_wait_bound, a_frame_time
       (engine)
     - A pass is decided with every word written (m times each in a Z pass),
       a fixed time after its last band starts plus that band's span. The
       wait and the frame time use the period of each pass kind and the code
       of the frame that the other context held meanwhile.
   * - a_pass_order (engine)
     - Square passes alternate rows and columns, and cube passes run X, Y
       and Z in turn.
   * - a_ingress_time (top)
     - A frame of its expected length is READY within I cycles of its TLAST
       beat, with I of a square or a 3D frame by the code of its claim. The
       3D limit is computed from the design chapter's formula.
   * - a_ready_claimed (top)
     - Every slot READY belongs to a frame whose claim is still outstanding.
   * - a_exit_bound (frame store)
     - READY and DECODING within the bounds of the design chapter, with the
       longer waits of an engine that holds a cube frame.
   * - a_stop_converged, a_converged_codewords (convergence)
     - An early stop needs a whole iteration (three cube passes) of codewords
       with no D changed, and a frame delivered without failure has every X,
       Y and Z line a codeword in GF(2^5) or GF(2^4).
   * - a_skip_release, a_skip_result, a_result_once, a_square_on_time
       (iteration control)
     - Every skip decision leaves at the time a band of TILES words has its
       word-check result, whatever the band's length, with a result of its
       own that no later band has overwritten.
   * - a_start_small_field, a_start_comp_known (algebraic)
     - A cube line starts with S1 of its own field and positions inside the
       line, and with a known component.
   * - a_rcv_mask_shape, a_emit_mask_shape (lane)
     - Every sample of a cycle is valid, or one sample of a Z line.
   * - a_rprime_word_as_read, a_rprime_mask (R')
     - The word leaves as read, lane i sample k at i m + k or, in a Z band,
       sample (r, i), and the valid mask is the one of the read.
   * - a_emit_rprime, a_hold_word (emit feed)
     - The R' that the emit feed forms again from the band-delay FIFO is
       sat(R + V) of the word as read, and the held word is that word.
   * - a_merge_word (write-back)
     - A Z word is the held word with sample (r, i) replaced by line i's V
       and D. Row and column words as before.
   * - a_half_refill, a_half_open (ingress)
     - A cube half refilled early is full again only after its last word
       was read, and a half is opened early only at m = 8 and only while it
       is full.
   * - a_length_last, a_lenerr_value (ingress)
     - Beat E of the frame, from (32 - s_x)(32 - s_y) x 16 samples for a
       cube, is the last expected beat and no other, and the length-error
       flag handed over is the one that the beats give.
   * - a_word_once, a_word_sample, a_words_all (ingress)
     - Every tile word of a frame is written once, with the R that a
       reference built from the accepted beats gives each position, and the
       frame is READY only after all of them.
   * - a_cube_drain_time (egress)
     - A cube frame's TLAST beat leaves within the drain bound of the design
       chapter while the stream at the head of the output queue stays ready.
   * - a_claim_profile (top)
     - A claimed cube profile has s_x and s_y of 12 or less and L of 1 to 5.
   * - a_one_owner, a_order_no_overflow, a_order_no_underflow,
       a_output_has_frame, a_cube_shortening (encoder)
     - One of the encoder's two paths owns the input between a first beat
       and its frame's end, the frame order queue between the paths neither
       overflows nor underflows, every output beat has a frame, and a cube
       profile's shortening is 12 or less.
   * - a_order_count, a_order_bound, a_order_bound_closed,
       a_order_full_closed, a_queue_count, a_queue_two_frames (encoder)
     - The order queue's count follows its pushes and pops and never passes
       the bound that the checker derives from the queue depths (two frames,
       three with a 64-row queue). At the bound neither path could take a
       first beat, and the queue is full only when neither could, so the
       queue never holds a first beat back. The checker stops at time zero
       if ``ORDER_DEPTH`` is smaller than the bound. The cube queue's count
       follows its pushes and pops, and it holds the last pair of one frame
       at most.
   * - a_input_fill, a_input_empty_between_frames, a_last_beat_known,
       a_y_rows_first, a_z_planes_first, a_queue_no_overflow,
       a_queue_no_underflow, a_pack_fill, a_pack_zero_above_fill,
       a_pack_end_has_bits (encoder)
     - The cube path's bit buffers, its stage order (Y parity rows and Z
       parity planes after their information), its queue and its packer.

The new cover properties are c_mixed_contexts (a square and a cube frame
decode in one engine), c_z_rewrite (a Z pass reads a word again after it has
written as many words as the slot holds), c_cube_converged (an early stop
without failure) and c_cube_limit_fail (FAIL at the limit), c_merge_z (a Z
word merged from skipped and decoded lines), c_rprime_z and c_rcv_one_sample
(a partial sample mask), c_result_held (a skip decision released in a cycle
without a word-check result), c_half_open_fill (a segment written into an
early opened half), c_row_pair (two rows in one gearbox cycle),
c_cube_drain_ready (a cube frame's drain judged by a_cube_drain_time), and
the encoder's c_enc_cube_first, c_enc_order_bound (the order queue at its
bound), c_enc_order_bound_stalled (the same with the output and the input
stalled), c_enc_cube_queue_two_frames (a pair of the next frame behind a
frame's last pair), c_enc_cube_queue_full, c_enc_cube_y_rows and
c_enc_cube_z_planes. In the square path's checker the frames in flight are
bounded in the same way (``a_frame_count``), at two with the 4-row queue and
three with the 64-row one.

Runs and limits
~~~~~~~~~~~~~~~

The new tests passed at seed 1. At seed 11 they passed in a run of the whole
list with coverage (``python3 dv/run_tests.py --seed 11 --coverage``), made
before ``top_enc_cube`` and ``top_enc_cube_loopback`` were added. Every
``top_3d_*`` test and both ``top_enc_cube`` tests then ran at seeds 2 to 5.
All passed except ``top_3d_engine_mix_m8`` at seeds 2 and 5, which delivered
every frame correctly but missed its cover point of a 2,000-cycle output
stall, because its random stalls are short beside a frame at m = 8. The test
now stalls the output for 2,500 cycles at its first beat and passes at seeds
1, 2 and 5.

The 50 tests of the 3D code then in the list (every ``top_3d_*``,
``top_enc_cube*``, ``eng_cube_*``, ``enc_cube*``, ``enc_order_*`` and
``enc_mixed*`` test) then ran at seeds 6 to 10, each seed one
``python3 dv/run_tests.py --seed N`` with the 50 tests named by ``--test``,
and 248 of the 250 runs passed. ``enc_cube_reset`` at seed 6 sent no early
frame of a single beat, which the test requires, and its source now makes
every fourth early frame one. At seed 10 ``top_3d_max_shorten_m8`` found a
3D frame READY 29 cycles after its TLAST beat against the square bound of
28, which led to the 3D ingress bound of the design chapter. Both tests pass
at those seeds now. These are not checked:

* The order queue's bound is derived by hand and asserted in simulation. No
  proof covers it, and the cube queue's depth of two rests on the rate tests
  at seeds 1, 2 and 11, not on a derivation.
* The word check testbench drives one ``ekt_word_check`` alone. The m word
  checks of iteration control and the release of their results are
  checked only through the skip decisions and the convergence checker in the
  engine and top-level tests.
* The egress drain of a cube frame is proved at m = 2 and 4 (see the formal
  section). At m = 8 it rests on a_cube_drain_time, which judges only
  frames during whose drain the output stayed ready.
* The RTL's V after a single pass is not compared with the model, which
  keeps no V per pass. ``eng_cube_grid`` compares every lane's W and every
  written D per pass, and V only after the last pass.
* The encoder's rate with a frame whose TLAST comes after its last
  information beat is not measured. ``top_enc_mixed_rate`` leaves such frames
  out of its rate check, as the interface chapter does.

Sixteen-by-sixteen tile
-----------------------

MPAR = 16 is checked by the same model and scoreboards as the smaller
sizes, because a frame decodes to the same bits at every m. Three units got
testbenches of their own, because their m = 16 logic is new and hard to
reach fully from the top level.

=====================  ==========================================================
testbench              what it checks
=====================  ==========================================================
``dv/tb/select``       ``ekt_select`` at PPC = 2 (and at m = 8 and 2) against a
                       reference that takes the candidates one at a time in
                       pattern order. Every result field is compared in the
                       cycle after the handoff. A run fails unless it produced
                       a beta band, an empty band, a pair of one codeword, a
                       tie inside a pair, a tie with an earlier codeword, an
                       invalid candidate, the parity position among the five
                       least, more than four distinct codewords and every
                       component.
``dv/tb/ingress``      ``ekt_ingress`` behind a slot model, with random frames
                       of every code and shortening, 3D frames, early and late
                       TLAST, input gaps and a reset in mid-frame followed by a
                       first beat in the first cycle after it. The ingress
                       checker compares every tile word with the accepted
                       beats, and the test checks the 3D pacing and, at full
                       rate, one beat a cycle.
``dv/tb/egress``       ``ekt_egress`` behind a frame store model holding random
                       R, V and D, with random or always-ready outputs, every
                       code and shortening, EXPORT on and off, 3D frames, Q =
                       4 and 6 and resets in mid-traffic. Expected beats come
                       from the interface chapter's packing rule computed in
                       the testbench. The two sweeps run every square profile
                       (7,203) and every 3D profile (169) back to back with the
                       outputs ready and print the worst drain. The square
                       sweep runs at m = 16, 8 and 4. The watchdog gives each
                       frame its drain bound G on top of its margin (1,000
                       cycles with the outputs always ready), because at
                       m = 4 and 2 the reads alone take T^2 + 10 cycles a
                       frame (1,034 at m = 4). Both sweeps also pass at m = 2
                       (``-p MPAR=2``, seed 1, 34 s for the square sweep),
                       which CI does not run.
=====================  ==========================================================

The algebraic testbench checks the pairs at m = 16 against the model and
galois (``alg_pairs_m16``, ``alg_pairs_singular_m16``,
``alg_pairs_lines_m16``). The lane tests at m = 16 check every decoder's W
against the model. ``lane_corners_m16`` classifies the model's own
candidates pair by pair as a two-pattern lane sees them and fails unless it
met a pair of one codeword, a tie inside a pair, a tie with a kept
candidate, all 16 patterns giving one codeword, four errors with the parity
bit corrected and a tie at the fifth least position.

The engine testbench checks, at every m, that no word is read before all
its earlier reads were written back and that no word is written more often
than it was read. It prints the read-to-write latency, the band spacing and
the shortest Z revisit. ``eng_z_period_m16`` requires square, X and Y bands
8 cycles apart and Z bands max(16, ceil((L_z + 1)/4)) apart, with L_z
measured at the ports (68 cycles, so 18). ``eng_cube_steer_m16`` requires
consecutive X and Y bands whose decoded lanes differ. Nineteen engine tests
run at m = 16, among them every code, maximum shortening, the adaptive
coefficient, 3D frames, mixed frames, the grid of the three-pass rule and
resets in a Z pass.

The top-level testbench takes its stream widths from the build's MPAR. At
m = 16 a hard beat is two of the model's 32-bit words and a soft beat two of
its 32-byte beats. The model judges a length error by beats of 32 samples,
so for a frame whose TLAST comes on beat E the scoreboard gives the model
only the frame's N samples, which makes its judgement the same as the rule
E = ceil(N / 128). Early and late TLAST give the right flag unchanged. There
are 26 top-level tests at m = 16 on three builds (NENG = 1 at Q = 5 and 6,
NENG = 4 at Q = 4), covering random profiles under backpressure, every
code, maximum shortening, early termination on and off, EXPORT, ADAPT, 3D
frames, length errors, resets in mid-frame with an access in the first
cycle after them, and a younger frame held behind an older one. The
throughput tests at m = 16 are in the performance chapter.

The encoder streams of the top-level testbench follow MPAR as well. A coded
beat of 128 bits is as wide as a decoder input beat, so the loopback tests
turn coded bit n of a beat into sample n of the decoder's beat.
``top_enc_loopback_m16`` sends the three square codes at s_r = s_c = 48 and
unshortened (``+enc_unshortened``), and ``top_enc_cube_loopback_m16`` sends
cubes at (s_y, s_x) of (0, 0), (12, 12) and (5, 1), both with a few flipped
bits, and every frame must decode back to the encoder's input. Both run on
the NENG = 1, Q = 6 build.

The new assertions of the tile are ``a_hold_write_free``,
``a_hold_band_entry``, ``a_hold_read_written`` and ``a_hold_span_free``
(lane checker), ``a_result_once`` with two entries and
``a_longest_on_time`` (iteration control checker), ``a_syndromes_taken``,
``a_syndromes_ready`` and a queue of due decisions in ``a_decision_time``
(engine checker), the wide gearbox checker, and ``a_drain_time`` and
``a_cube_drain_time`` with the m = 16 bounds.

These are not checked:

* The exit_bound proof stays at MPAR = 8. Its abstract lanes allow one
  decision in flight, while at m = 16 the other context's last band can
  start before a decision, so the exit bound at m = 16 rests on the
  simulation checkers.
* The egress drain at m = 16 is in no proof. It rests on the sweeps and on
  a_drain_time, which judges only frames whose output stayed ready.
* The power run at m = 16 is not in CI (see the performance chapter).

Tests
-----

The tests list is ``dv/tb/top/tests.list``. Each test runs at NENG=1 and
MPAR=2 unless the table says otherwise. Some faults (the magnitude banks, the
band schedule) appear only at the default tile size, so seven tests run
again at MPAR=8 with the suffix ``_m8``: top_rand_profiles (60 frames with
limits up to 8), top_reorder (at NENG=2), top_max_shorten,
top_backpressure, top_length_errors, top_reset and top_skip_small_alpha.
``top_rand_profiles`` also runs at NENG=2 with MPAR=4 (``_m4``), at NENG=4
with MPAR=8 (``_e4``, 80 frames with limits up to 8), at NENG=3 with MPAR=2
(``_e3``) and at LLR_WIDTH 4 and 6 (``_q4``, ``_q6``). ``top_engine_mask``
runs again at NENG=4 with MPAR=4 (``_e4``) and at NENG=3 with MPAR=2
(``_e3``), and ``top_apb_reset_hold`` at NENG=2 with MPAR=4 (``_m4``).
``top_engine_balance`` and ``top_status`` run at NENG=3 as well, so every
engine count of the tested range builds and checks the engine choice. The
five tests of requests in flight (``top_first_cycle`` to
``top_lenerr_stall``) each run again at MPAR=8 with the suffix ``_m8``,
keeping their NENG. The suffix only selects the parameters, and every
variant runs the same test class.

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
       EXPORT, alpha and beta), and so are the frame lengths, the input gaps
       and the backpressure, drawn apart for each output stream. About half
       the profiles export, so hard and exported frames are mixed. Staging writes, commits, bad writes, W1C writes,
       reads and, with NENG above 1, engine mask changes run beside the
       frames, and a bad write is made after the last frame if none was
       picked. Profile 7 runs to L = 8 with ET off, so the first frame uses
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
       register traffic, and without the long first frame. If no reset has
       landed with frames in flight by the middle frame, one is forced once
       frames have been in flight for a random number of cycles, up to a
       half-iteration. After every reset, forced or random, a frame of the
       reset profile (with no lead gap) and an APB read start in the first
       cycle. At least a quarter of the frames that no reset took out of
       flight must be delivered. Also at NENG=1 with MPAR=8 (``_m8``) and at
       NENG=4 with MPAR=8 (``_e4``).
     - apb_write_error, reset_in_traffic, first_cycle_beat, apb_first_cycle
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
     - At NENG=2 (and 3 and 4), one engine is disabled while it holds frames,
       then the other. STATUS is polled to make sure a disabled engine never
       takes a new frame. A mask of zero then holds a first beat for 400
       cycles.
     - first_beat_held_by_mask, engine_drained_while_disabled
   * - top_engine_balance
     - Runs at NENG=2, 3 and 4 (``_e2``, ``_e3``, ``_e4``). Engine 0 alone is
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
       noise and 20 to 700 hard flips) until it has found one that stops
       after each of 3 to 15 half-iterations, and only those 13 are sent.
       Random tests reach the odd and the late counts only now and then.
     - half_3 to half_15
   * - top_first_cycle
     - About 120 resets of 4 to 8 cycles. In the first cycle after each one
       a read or a write of one register (every mapped register once, and
       eight unmapped addresses) starts, with random low address bits,
       random reserved bits in valid profile words, now and then an
       out-of-range field or a partial strobe, beside a decoder and an
       encoder first beat. Before each reset the registers are moved off
       their reset values, or both inputs are left inside frames with the
       decoder holding another. Three resets land 0 to 40 cycles after an
       early TLAST. Every 20th access and each of those three waits for
       its frames to be delivered, and a profile written in the first cycle
       is committed and used by a frame.
     - apb_first_cycle, apb_first_cycle_write, first_cycle_beat,
       enc_first_cycle_beat, first_cycle_both_beats, apb_write_error,
       apb_read_error, reset_both_inputs_busy, reset_during_fill
   * - top_mask_in_flight
     - Runs at NENG=2. Engine E holds frame A, and frame B's first beat is
       accepted 1 cycle before to 3 cycles after an ENGINE_EN write that
       either narrows the mask to E or widens it from E to every engine.
       STATUS then shows whether B went to E, which must follow the old mask
       before the write and the new one from the second cycle after it.
       Then the mask goes to zero part way into a frame (its remaining beats
       must be taken and it must leave with the mask still zero) and with
       every slot holding a frame (all must leave). Last, a first beat waits
       because E's three slots are held under a stalled output, and a mask
       moved to an idle engine must let it in within 64 cycles, while a zero
       mask must keep it out after E's slots free. At NENG=1 only the zero
       mask parts run.
     - first_beat_held_by_mask, mask_zero_mid_frame, mask_zero_frames_held,
       mask_zero_holds_waiting_beat, and at NENG above 1
       mask_write_after_first_beat, mask_write_meets_first_beat,
       mask_write_before_first_beat, mask_opens_waiting_beat
   * - top_commit_in_flight
     - A decoder and an encoder first beat naming one profile share an edge
       one cycle before, with and one cycle after a commit of it. A first
       beat waits for a slot while its profile is committed, so it must
       take the new copy. A first beat held by a zero mask is let in by a
       mask write, with a commit of its profile queued 0 or 3 cycles after
       the write. Then 12 frames
       of three interleaved profiles, exact, early and late (one with a tail
       of 300 beats), under output stalls of up to 1,500 cycles: each
       frame's profile is committed with a new code and shortening in the
       cycle of a chosen beat (TLAST, beat E of a late frame or the first
       dropped beat), and another thread commits the profiles of frames
       that wait, decode or leave.
     - commit_mid_input, commit_meets_input_last, commit_frame_held,
       commit_mid_output, length_early, length_late, profile_switch,
       commit_meets_first_beat, commit_one_before_first_beat,
       commit_one_after_first_beat, enc_commit_meets_first_beat,
       enc_commit_before_first_beat, enc_commit_after_first_beat,
       both_first_beats_meet_commit, commit_while_beat_waits
   * - top_dual_resets
     - Runs at NENG=2. Random frames on both inputs with random gaps, random
       backpressure and stalls of up to 1,500 cycles on both outputs, and
       random profile commits, IRQ writes and register reads at unaligned
       addresses. Six resets land when both directions hold frames, every
       other one with the decoder output inside a frame. After each one a
       decoder first beat, an encoder first beat and an APB access start in
       the first cycle.
     - reset_both_streams, reset_both_outputs_busy, first_cycle_both_beats,
       first_cycle_beat, enc_first_cycle_beat, apb_first_cycle
   * - top_lenerr_stall
     - 16 frames of four profiles queued at once, so the input is saturated:
       exact, early, late (one with a tail of 700 beats) and single-beat
       frames, the fourth profile sending random data at one iteration so
       that it fails. Each TLAST beat is held up to 2,500 cycles, STATUS is
       read, and the beat then meets a read of its HIST bin, FAILURES,
       LENERRS, FRAMES or IRQ_STATUS, a W1C of its causes or a COUNT_CLEAR
       (always a clear for a failed length-error frame). Until a STATUS read
       has landed inside an input frame, each hold starts by waiting up to
       2,500 cycles for an input frame with at least 32 beats left and
       reading STATUS there. Two thirds of the way through a clear lands
       with frames in flight, and the skip counters are then checked against
       their bounds. Also at NENG=2 with MPAR=8 (``_e2``).
     - all_slots_held, refill_during_drain, length_early, length_late,
       length_single, frame_lenerr, frame_failed, read_meets_frame,
       read_meets_hist, clear_meets_frame, clear_meets_failed_lenerr,
       w1c_meets_cause, skip_decoded_word, status_in_and_out_frames
   * - top_regs
     - Reset values of every register, the PSLVERR cases, reserved bits, a
       commit with a partial strobe, interrupts and W1C, STATUS inside input
       and output frames, a read, a W1C and a clear that meet a TLAST beat,
       then the counters and histogram before and after a clear. Between
       these, STATUS is read back to back (a read every other cycle, with
       now and then an idle cycle so that the phase drifts) while frames of
       200 beats, every third one ended early, go in and out one at a time,
       until reads have landed on both sides of every change of bits 8 and
       9, or 40 frames have been sent.
     - apb_write_error, apb_read_error, read_meets_frame,
       clear_meets_frame, w1c_meets_cause, frame_failed, frame_lenerr,
       status_meets_first_beat, status_after_first_beat,
       status_meets_input_last, status_after_input_last,
       status_meets_output_first, status_after_output_last
   * - top_soft_mixed
     - Profiles 1 and 3 are hard, profile 5 draws EXPORT and the others
       export. The exported profiles hold every code, the smallest frame, a
       profile that stops early on clean frames and one at L = 8 with ET off.
       A frame is first stepped to its TLAST beat and held there while the
       other stream is ready and the next frame, which leaves on that other
       stream, has been accepted and decoded. Then both TREADYs rise in the
       same cycle. This is done with an exported frame ahead of a hard one
       and the other way round. Random frames of all profiles follow, with
       15% length errors and backpressure drawn apart for each stream. Also
       at MPAR=8 with 48 frames and limits up to 8 (``_m8``).
     - soft_frame, hard_then_soft, soft_then_hard,
       soft_last_waits_hard_ready, hard_last_waits_soft_ready,
       both_ready_rise_at_last, soft_stop_early, soft_stop_limit,
       soft_half_16, soft_lenerr, soft_max_shortening, soft_code_0,
       soft_code_1, soft_code_2
   * - top_apb_reset_hold
     - 16 resets of 4 to 40 cycles, each with one APB transfer held through
       it by the master's hold option. In turn, the setup phase is in the
       last reset cycle, in the cycle before the reset, so that the access
       phase spans every reset cycle, or in a random earlier reset cycle. No
       access phase can start before that, because PREADY is high outside
       reset. The transfers are writes of IRQ_ENABLE, ENGINE_EN, a profile
       staging register and COMMIT, writes that the register map rejects, and
       reads of ID, CONFIG and a staging register, at random low address
       bits. Half the rounds first move the registers off their reset values.
       Every second round and a quarter of the others send frames first and
       reset at a random point of their flight, and the test fails if fewer
       than a quarter of the resets find frames in flight. After each reset
       every write is read back. An ENGINE_EN mask of zero written through
       the reset must keep the next first beat out, and a mask of one engine
       must show that engine decoding the next frame in STATUS. A staging write is committed and a frame of its
       profile is sent. One or two frames follow every reset and must be
       delivered, and ``irq`` must then match IRQ_STATUS and IRQ_ENABLE. In
       half the rounds, except those with an ENGINE_EN write, a decoder frame
       also starts in the first cycle.
     - apb_setup_in_last_reset_cycle, apb_access_held_whole_reset,
       apb_write_error, first_cycle_beat
   * - top_status
     - Runs at NENG=4 and NENG=3 with MPAR=2 (``_e4``, ``_e3``) and at NENG=2
       with MPAR=8 (``_m8``). In each round one to NENG small frames that
       decode for thousands of cycles are sent one at a time, a fifth of them
       with an early TLAST. Half of them, and every one that the mask would
       send to a busy engine, follow a random mask write that leaves an idle
       engine enabled. STATUS is read until the scoreboard has placed each
       frame.
       The frames then leave under backpressure with STATUS read every few
       cycles. Six rounds are followed by random frames of three profiles
       with gaps, pauses, length errors, mask changes and output stalls,
       with STATUS read all the time, and then by two more rounds.
     - status_input_frame_only, status_output_frame_only,
       status_ports_idle_decoding, engine_status_matched, and at NENG above
       1 engine_choice_checked and engine_choice_round_robin
   * - top_exit_bound
     - The output is always ready, and every frame's exit, from the
       acceptance of its TLAST beat to its own TLAST beat out, is measured
       and checked against the whole exit bound of the design chapter,
       I + 2LP + 3 + G. A frame that N older frames are still ahead of at
       its TLAST beat gets N (G + 1) more and L raised to their largest
       limit. With N of two or more the context wait 2L'P + 2 is added as
       well, because the ports do not show whether both contexts of its
       engine were busy. Each round programs every limit from 1 to 8 with ET
       on and off, the largest frame at L = 8 with ET off, the smallest frame
       and the (128,120) frame that is slowest to extract. It sends two
       frames into an empty block, four with gaps of up to two
       half-iterations and 3 x NENG + 3 back to back. The worst exit and the
       smallest margin are printed. 36 frames, and 60 at NENG=2 with MPAR=8
       (``_m8``).
     - max_shortening, profile_switch, half_2, half_16, frame_converged
   * - top_enc_random
     - Encoder frames name random profiles, with random lengths (15% length
       errors), input gaps and output backpressure with stalls of up to
       3,000 cycles. Profiles 1 to 3 hold the three codes, profile 1 with
       s_r = s_c = 48 and profile 2 without shortening. Some stretches have
       input pauses of up to 800 cycles. The decoder runs its own noisy
       frames at the same time, profiles 4 to 7 are rewritten and committed,
       and ENGINE_EN is now and then zero for up to 1,500 cycles, which must
       not hold up the encoder. In the first of these windows the encoder
       output is held ready until an input beat is accepted, and the random
       length of the window starts after that beat. Output stalls could
       otherwise cover every window.
     - enc_code_0, enc_code_1, enc_code_2, enc_max_shortening,
       enc_no_shortening, enc_profile_switch, enc_input_gap,
       enc_input_pause_100, enc_input_throttled, enc_output_stall_100,
       enc_frame_lenerr, enc_beside_decoder, enc_beat_engines_off
   * - top_enc_length_errors
     - Encoder frames with an early TLAST, a late TLAST, TLAST on the first
       beat, one beat short, one beat long and a tail of 700 beats (longer
       than the coded frame), then bad frames back to back.
     - enc_length_exact, enc_length_early, enc_length_late,
       enc_length_single, enc_frame_lenerr
   * - top_enc_reset
     - Reset alone, then reset with the encoder's input and output both
       inside frames and a decoder frame in flight. After each reset an
       encoder frame and an APB read start in the first cycle, and the frames
       that follow use the reset profile with no register write.
     - enc_reset_mid_frame, enc_first_cycle_beat, apb_first_cycle
   * - top_enc_commit_first_beat
     - As top_commit_first_beat, on the encoder input. The old and new copies
       differ in code and in both shortenings. Then the profile of a frame
       is committed while the frame's input is part way in, and the frame
       must keep its old copy to the end.
     - enc_commit_meets_first_beat, enc_commit_before_first_beat,
       enc_commit_after_first_beat, enc_commit_mid_frame
   * - top_enc_loopback
     - Profiles 1 to 3 hold the three codes with s_r = s_c = 48 and take
       turns. Every coded frame is mapped to full-reliability samples, 0 to 3
       bits in distinct rows and columns are flipped, and the frame is sent
       to the decoder. The decoded bits must equal the encoder's input, with
       FAIL and LENERR clear. Also at MPAR=8 with 9 frames (``_m8``).
     - loopback_code_0, loopback_code_1, loopback_code_2, loopback_flipped,
       enc_max_shortening, enc_profile_switch
   * - top_enc_throughput
     - 24 frames without shortening, the three codes in turn, back to back
       with the input always offered and the output always ready. It prints
       the mean and worst interval between TLAST beats and fails above 516
       cycles, on an idle output cycle inside a frame, or on more than 4
       idle cycles between frames. Then 24 shortened frames of random
       profiles get the same idle checks.
     - enc_no_shortening, enc_max_shortening, enc_code_0, enc_code_1,
       enc_code_2
   * - top_enc_mixed_rate
     - Square and 3D frames mixed back to back, with the input always
       offered and the output always ready. Eight profiles hold the
       extremes of both codes (the three square codes unshortened, (128,113)
       at s_r = s_c = 48, (128,120) at s_r = 48, and 3D frames at s_y and
       s_x of 0 and 0, 12 and 12, 0 and 1, and 12 and 0). Each first sends
       one frame into an idle encoder. Then 65 frames follow in which every
       ordered pair of the eight profiles occurs once, and 24 frames of
       which half end with an early TLAST. Three rounds of 24 frames with
       four square and four 3D profiles of random code and shortening
       follow. The test fails on an idle output cycle inside a frame or on
       more than 4 idle cycles between frames, and prints the idle cycles
       by pair of codes, the first-beat latency of the lone frames and the
       most frames in flight at the ports. Last, the output is held low
       while 12 small frames and then 12 single-beat frames are offered, and
       the test prints how many the encoder takes before its input stops.
     - enc_code_0 to enc_code_3, enc_no_shortening, enc_max_shortening,
       enc_cube_max_shortening, enc_profile_switch, enc_input_throttled,
       enc_frame_lenerr, enc_rate_square_after_square,
       enc_rate_cube_after_square, enc_rate_square_after_cube,
       enc_rate_cube_after_cube

The soft output tests below are directed cases of the soft output stream.
The scoreboard judges every soft byte, TUSER, the status and the order over
both streams as it does for any frame. Each of these tests also watches the
two output streams at the ports on its own and fails when ``m_axis_tvalid``
and ``m_soft_axis_tvalid`` are high in the same cycle, when one stream
offers a beat while a frame is part way out on the other, or when
``m_soft_axis_tvalid`` is high in a reset cycle. The watch keeps every
frame that leaves (its stream, its beats and its status), and the tests
compare those records with what they sent. ``top_soft_codes`` also runs at
LLR_WIDTH 4 and 6 (``_q4``, ``_q6``), at NENG=2 with MPAR=4 (``_m4``), at
MPAR=8 (``_m8``) and at NENG=4 (``_e4``).

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - test
     - what it does
     - cover points it must hit
   * - top_soft_stall_last
     - An exported frame (code 2, s_r = s_c = 48) is stepped to its TLAST
       beat and held there while the hard frame behind it decodes, which
       STATUS shows. ``m_axis_tready`` stays high for another 100 to 400
       cycles, and no beat may appear on ``m_axis`` until the soft TLAST
       beat is accepted. Then, with the soft head and with the hard head in
       turn, both TREADYs rise in the same cycle while the head TLAST beat
       waits and the next frame is decoded. That cycle must take the TLAST
       beat alone, and a read of FRAMES, IRQ_STATUS or the head frame's HIST
       bin in the same cycle must return 0. The next frame is held at its own
       TLAST beat, and FRAMES, every HIST bin, the FRAME cause and ``irq``
       must show one frame, then two once it has left. Two rounds.
     - soft_last_held_hard_ready, both_ready_soft_last,
       both_ready_hard_last, soft_last_waits_hard_ready,
       both_ready_rise_at_last, soft_then_hard, hard_then_soft
   * - top_soft_export_commit
     - EXPORT of profile 3 is flipped by commits while frames naming it are
       in flight. A commit lands one cycle before, in the same cycle as, and
       one cycle after a first beat naming the profile, and the old and new
       copies also differ in code and shortening. Other commits land while
       a frame of the profile pauses part way in, while one waits behind a
       frame of another profile with both outputs stalled, and while one is
       part way out. Every frame whose copy is known must leave on the
       stream that copy selects, and the frame whose first beat meets the
       commit must take the old copy. Then 12 frames of three profiles run
       under random gaps, length errors and stalls of up to 1,500 cycles on
       both outputs, with EXPORT of profile 3 flipped every few thousand
       cycles.
     - export_commit_before_first_beat, export_commit_meets_first_beat,
       export_commit_after_first_beat, export_flip_mid_input,
       export_flip_frame_held, export_flip_mid_output,
       export_flip_between_frames
   * - top_soft_reset
     - Four resets, each with an exported frame, a hard frame and another
       exported frame in flight. Every other reset lands with part of the
       exported frame accepted and its next beat offered under a stalled
       ``m_soft_axis``, and the others with its TLAST beat waiting and the
       hard frame behind it decoded. In the first cycle after each reset a
       frame of the reset profile starts with either a read of a register or
       a write of PROF[1].CTRL with EXPORT set. That write is committed and
       used by an exported frame, and after each reset one more hard and one
       more exported frame must leave.
     - reset_mid_soft_frame, reset_soft_last_waiting, first_cycle_beat,
       apb_first_cycle, apb_first_cycle_write, soft_after_reset
   * - top_soft_codes
     - 18 frames, hard and exported, under random gaps and backpressure on
       both outputs. The profiles alternate between frames, and six of the
       seven have s_r = s_c = 48: code 0 with ET on, code 1 with ET off at
       L = 2, code 2 with a threshold of 0 to 4, a hard profile, code 2 at
       L = 8 with ET off (h = 16), and random data at L = 1. The seventh is
       a random exported profile. The first ten frames place each case,
       ending with an early, a late and a single-beat frame, and the rest
       are random with 25% length errors. Each frame must leave on the
       stream of its profile with its profile number in PROF.
     - soft_code_0, soft_code_1, soft_code_2, soft_max_shortening,
       profile_switch, soft_stop_early, soft_limit_et_off, soft_half_16,
       soft_skipped_words, soft_frame_failed, soft_length_early,
       soft_length_late, soft_length_single, soft_then_hard,
       hard_then_soft
   * - top_soft_zero_tail
     - Exported frames with 2 to 8 hard flips, of three profiles whose
       alphas are zero wherever they can stop: L = 4 with ET off and
       alpha[9] = 0 (the interface chapter's example), L = 3 with ET on and
       alpha[3] to alpha[7] = 0, and L = 8 with ET off and alpha[16] = 0.
       The second profile gets clean frames, because its V is zero from
       h = 2 on and noisy frames then run to the limit. The others get light
       or medium noise. Apart from the model, the test rebuilds R of every
       information position from the input samples and requires SIGN and
       MAG of its byte to be the sign and magnitude of R, and every byte
       past the end to be zero. Seven frames.
     - zero_tail_frame, zero_tail_early_stop, zero_tail_half_16,
       zero_tail_sign_opposes_d

These tests hit these cover points themselves, and the scoreboard hits the
others:

=================================  ==============================================================
cover point                        hit when
=================================  ==============================================================
soft_last_held_hard_ready          an exported TLAST beat was held 100 or more cycles with the
                                   next hard frame decoded and ``m_axis_tready`` high throughout
both_ready_soft_last,              both TREADYs rose in one cycle that took the TLAST beat of an
both_ready_hard_last               exported or a hard frame, with the next frame decoded
export_commit_before_first_beat    a commit that flips EXPORT lands one cycle before, on the edge
export_commit_meets_first_beat     of, or one cycle after a first beat naming its profile
export_commit_after_first_beat
export_flip_mid_input              such a commit lands while a frame naming the profile is part
                                   way in
export_flip_frame_held             such a commit lands while a frame naming the profile waits
                                   behind another
export_flip_mid_output             such a commit lands while a frame naming the profile is part
                                   way out
export_flip_between_frames         two frames of one profile left one after the other on
                                   different streams
reset_mid_soft_frame               a reset starts with an exported frame part way out and its
                                   next beat offered
reset_soft_last_waiting            a reset starts with an exported TLAST beat waiting
soft_after_reset                   an exported frame left after a reset
soft_limit_et_off                  an exported frame with ET off stopped at h = 2L
soft_skipped_words                 the model skipped more words of an exported frame than the
                                   wholly shortened ones
soft_length_early, _late, _single  an exported frame had an early, late or single-beat TLAST
zero_tail_frame                    an exported frame with a zero alpha at its stop was checked
                                   against its input samples
zero_tail_early_stop               such a frame stopped early with ET on
zero_tail_half_16                  such a frame stopped at h = 16
zero_tail_sign_opposes_d           such a frame had a byte whose D differs from SIGN
=================================  ==============================================================

All ten list lines passed at seeds 1 to 3 at their listed builds without
coverage (``make test TEST=top_soft_codes_q4 SEED=2 COVERAGE=0 JOBS=2`` and
so on), each run taking 2 to 15 seconds, first with a copy of the top-level
checker whose drain assertions counted the TLAST beats of both streams, and
again with the checker as committed, whose assertions do so (see the formal
section). With alpha[9] of the first
profile set to 15 in DUT and model alike, ``top_soft_zero_tail`` failed at
its own byte check while the scoreboard agreed with the design, so that
check does not depend on the model.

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
enc_code_N                     an encoder frame is accepted for component code N
enc_max_shortening             an encoder frame is accepted with s_r = s_c = 48
enc_no_shortening              an encoder frame is accepted with s_r = s_c = 0
enc_profile_switch             two encoder frames in a row name different profiles
enc_input_gap                  an encoder input frame has an idle cycle between its beats
enc_input_pause_100            an encoder input frame has 100 idle cycles in a row
enc_input_throttled            s_enc TREADY is low for a beat inside a frame
enc_output_stall_100           a coded beat waits 100 cycles
enc_length_exact               an encoder frame ends on its expected beat
enc_length_early               an encoder frame ends before its expected beat
enc_length_late                an encoder frame ends after its expected beat
enc_length_single              an encoder frame ends on its first beat
enc_frame_lenerr               a coded frame is delivered with TUSER set
enc_beside_decoder             an encoder beat and a decoder beat share an edge
enc_beat_engines_off           an encoder input beat is accepted while ENGINE_EN is zero
enc_first_cycle_beat           an encoder beat is accepted in the first cycle after a reset
enc_reset_mid_frame            a reset starts with the encoder's input and output inside frames
enc_commit_meets_first_beat    a commit and an encoder first beat naming its profile share an edge
enc_commit_before_first_beat   the commit lands one cycle before the encoder's first beat
enc_commit_after_first_beat    the commit lands one cycle after the encoder's first beat
enc_commit_mid_frame           a commit lands while an encoder frame naming its profile is in flight
enc_rate_K_after_J             in ``top_enc_mixed_rate``, a frame of kind K (square or cube) left
                               right after one of kind J with the output always ready
loopback_code_N                a loopback frame of code N came back equal to its information
loopback_flipped               such a frame had flipped bits
apb_first_cycle_write          the APB setup phase in the first cycle after a reset is a write
apb_setup_in_last_reset_cycle  an APB setup phase in the last cycle of a reset completes in the first
                               cycle after it
apb_access_held_whole_reset    an APB access phase held through every cycle of a reset, its setup
                               phase in the cycle before, completes in the first cycle after it
first_cycle_both_beats         decoder and encoder first beats are accepted in the first cycle after
                               a reset
reset_both_inputs_busy         a reset starts with both inputs inside frames and the decoder holding
                               another
reset_during_fill              a reset starts 0 to 40 cycles after an early TLAST beat was accepted
reset_both_streams             a reset starts while both the decoder and the encoder hold frames
reset_both_outputs_busy        a reset starts with both outputs inside frames
commit_mid_input               a commit lands while an input frame naming its profile is part way in
commit_meets_input_last        such a commit shares an edge with that frame's TLAST beat
commit_frame_held              a commit lands while a frame naming its profile is held and not leaving
commit_mid_output              a commit lands while a frame naming its profile is part way out
both_first_beats_meet_commit   a decoder and an encoder first beat share an edge within a cycle of
                               a commit of their profile
commit_while_beat_waits        a commit lands while the first beat of a frame naming its profile
                               waits for a slot
mask_write_after_first_beat    a first beat is accepted before an ENGINE_EN write completes
mask_write_meets_first_beat    a first beat is accepted 0 or 1 cycles after an ENGINE_EN write
mask_write_before_first_beat   a first beat is accepted 2 or more cycles after an ENGINE_EN write
mask_zero_mid_frame            ENGINE_EN goes to zero while an input frame is part way in
mask_zero_frames_held          ENGINE_EN goes to zero while every slot holds a frame
mask_opens_waiting_beat        a first beat waiting for a slot is taken after the mask moves to an
                               idle engine
mask_zero_holds_waiting_beat   a first beat waiting for a slot stays out after slots free with the
                               mask at zero
read_meets_hist                a read of HIST[n] shares an edge with the TLAST beat of a frame with
                               HALF = n + 1
clear_meets_failed_lenerr      COUNT_CLEAR shares an edge with the TLAST beat of a frame with FAIL
                               and LENERR
status_in_and_out_frames       a STATUS read lands inside an input frame and with an output beat held
status_input_frame_only        a STATUS read must show bit 8 set and bit 9 clear
status_output_frame_only       a STATUS read must show bit 8 clear and bit 9 set
status_ports_idle_decoding     a STATUS read must show bits 8 and 9 clear while frames decode
engine_status_matched          a STATUS read shows every frame that can be decoding on an engine of its
                               own, all of them placed or placed by this read
engine_choice_checked          a frame's engine is checked against the round robin
engine_choice_round_robin      such a frame went to a tied engine above the lowest tied one
status_meets_first_beat        a STATUS read shares an edge with the first beat of an input frame
                               that has more than one beat
status_after_first_beat        a STATUS read is made in the cycle after such a first beat
status_meets_input_last        a STATUS read shares an edge with the TLAST beat of such a frame
status_after_input_last        a STATUS read is made in the cycle after that TLAST beat
status_meets_output_first      a STATUS read is made in the first cycle in which an output frame's
                               first beat is offered
status_after_output_last       a STATUS read is made in the cycle after the TLAST beat of the last
                               frame outstanding
soft_frame                     an exported frame is delivered on ``m_soft_axis``
soft_code_N                    an exported frame of component code N is delivered
soft_stop_early                an exported frame is delivered with HALF below 2L of its copy
soft_stop_limit                an exported frame is delivered with HALF = 2L
soft_half_16                   an exported frame is delivered with HALF = 16
soft_frame_failed              an exported frame is delivered with FAIL set
soft_lenerr                    an exported frame is delivered with LENERR set
soft_max_shortening            an exported frame with s_r = s_c = 48 is delivered
hard_then_soft                 an exported frame is delivered right after a hard one
soft_then_hard                 a hard frame is delivered right after an exported one
soft_last_waits_hard_ready     an exported frame's TLAST beat waits while ``m_axis_tready`` is
                               high and the next frame, already accepted, is a hard one
hard_last_waits_soft_ready     a hard frame's TLAST beat waits while ``m_soft_axis_tready`` is
                               high and the next frame, already accepted, is an exported one
both_ready_rise_at_last        both TREADYs rise in the same cycle while a TLAST beat is offered
=============================  ==================================================================

Encoder unit testbench
----------------------

``dv/tb/encoder`` drives ``ekt_encoder`` directly, with the profile vector
driven by the testbench instead of the CSR, and compares every coded frame
with the model's encoder (``ekt_dpi_enc_begin``, ``ekt_dpi_enc_bit``,
``ekt_dpi_enc_end``). It uses the same cycle scheme as the top-level
testbench. The scoreboard takes the frame's code and shortening from the
profile vector in the cycle its first beat is accepted, feeds the model the
bits of the first E_i beats (or of every beat of an early frame), and expects
the length-error flag whenever the frame did not end exactly on beat E_i.
The fields that the encoder must ignore hold random values, and so do the
bits past the end of a last beat and the TUSER of later beats. The bound
checker ``ekt_encoder_checker`` runs in every test. Beside the handshakes,
the row queue and the snapshot, it asserts that each stage's data registers
keep their values in every cycle in which the stage takes nothing, so an
encoder with no frame inside and no input beat does not toggle them. It also
rebuilds the valid bits of the beat, information and coded stages and the
snapshot's count of parity rows from the input beats, the pipeline advance
and the snapshot pops, and asserts that the design's own agree. A register
that reloads the value it already holds passes these value checks, so its
loads are counted as well (see register loads below).

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - test
     - what it does
     - cover points it must hit
   * - enc_rand
     - 300 frames over random profiles (a third of each shortening at 0 and
       a third at 48), with input gaps, output backpressure and stalls of up
       to 40 cycles, early and late TLAST, random profile changes, and a
       change of the named profile in the cycle its first beat is taken. It
       runs again at LLR_WIDTH 4 and 6 (``enc_rand_q4``, ``enc_rand_q6``),
       which change the stride of the profile vector.
     - every code, s_r = 48, s_c = 48, early TLAST, TLAST on the first beat,
       late TLAST, change at a first beat
   * - enc_rand_backpressure
     - 150 frames as above with long input gaps and the output ready 30% of
       the time.
     - as enc_rand
   * - enc_reset
     - 300 frames with random profiles, lengths, length errors, input gaps,
       backpressure and profile changes, and a reset of 4 to 8 cycles every
       750 to 6,000 cycles, a beat offered in the first cycle after each one, and
       TREADY and TVALID checked low in reset.
     - reset in traffic, beat in the first cycle after reset
   * - enc_rate
     - 160 frames with no input gap, no length error and the output always
       ready, half of them unshortened. Checks the output beat in every cycle
       of a frame and at most 4 idle cycles between back-to-back frames, and
       prints the interval between back-to-back largest frames. A third of
       the frames start after a random pause, which exempts them from the idle
       limit only.
     - two largest frames back to back
   * - enc_rate_sweep
     - For every code and every s_c, a small frame followed by the frame
       under test with its first beat 0 to 50 cycles late, so that the new
       frame meets the output gearbox busy, just finishing, and drained. Same
       checks as enc_rate, 14,994 frames.
     - every code
   * - enc_deep_queue
     - 200 frames as in enc_rand with few input gaps and the output ready
       90% of the time, on an encoder built with a 64-row queue
       (QUEUE_DEPTH = 64). The queue then holds most of a small frame, so a
       frame's last row can reach the column registers while the previous
       frame's parity rows are still in the snapshot, and must wait there.
     - as enc_rand, and a last row waiting for the snapshot
   * - enc_order_bound
     - 18 frames back to back, the smallest and largest of the square codes
       and of the 3D code in every ordered pair of kinds, with the output
       held for chosen cycles (0 to 2,000, plus 0 to 3 from the seed) before
       a frame's first beat and before its last beat. A hold before a last
       beat keeps the leaving frame in the order queue while the next frame
       comes in as far as the path lets it.
     - two frames in the order queue and no more, with the output and the
       input both stalled
   * - enc_order_bound_deep
     - enc_order_bound on the encoder with the 64-row queue of
       enc_deep_queue, where a whole small square frame fits in the queue.
     - three frames in the order queue, with the output and the input both
       stalled

The encoder's data registers are bounded by their loads. Verilator's line
coverage counts the cycles in which each branch arm runs, so the arm that
holds a register's assignment gives the number of cycles in which the
register's enable, as the RTL computes it, was high. The bound checker has a
cover property for each group of registers that counts the cycles in which
the group's stage takes a new value, worked out from the handshakes and its
own stage valid bits (table below). ``make coverage`` then requires, in every
test that contains the encoder, that no register loads in more cycles than
its stage took values plus the reset cycles. The reset cycles are allowed
because the data registers have no reset, so they may load while the
pipeline is flushed. ``python3 scripts/coverage.py --enables`` runs this
check alone on the last run with coverage and prints the counts of every
register. In ``enc_rand`` at seed 11, for example, ``row_reg`` loads in
73,504 cycles against 73,503 beats taken and 9 reset cycles. With its enable
widened to every cycle in which the pipeline advances, it loads in 97,212.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - registers
     - cover property
     - the stage takes a value when
   * - ``frame_code_reg``, ``frame_scol_reg``, ``frame_width_reg``
     - c_enc_first_beat
     - a first beat is accepted
   * - beat stage (``beat_data_reg`` to ``beat_scol_reg``)
     - c_enc_beat_take
     - a beat is accepted outside the drop state, or a zero beat is made
       in the fill state while the pipeline advances
   * - ``row_reg``
     - c_enc_row_take
     - the beat stage holds a beat and the pipeline advances
   * - information stage
     - c_enc_row_done
     - the same, with a beat that ends its row
   * - coded stage
     - c_enc_coded_take
     - the information stage holds a row and the pipeline advances
   * - row queue entries, column check and parity registers
     - c_enc_queue_take
     - the coded stage holds a row and the pipeline advances
   * - snapshot width, length error and parity
     - c_enc_snap_load
     - the same, with the frame's last information row
   * - snapshot checks
     - c_enc_snap_load, c_enc_snap_shift
     - a snapshot load, or a pop of any parity row but the frame's last
   * - gearbox row and length error
     - c_enc_gearbox_take
     - a pop from the row queue or the snapshot
   * - output data, TLAST and TUSER
     - c_enc_output_take
     - the output register was free (TVALID low or TREADY high) outside
       reset, and it holds a beat in the next cycle
   * - (reset allowance)
     - c_enc_reset_cycle
     - every cycle in reset

The control registers (input state, offsets, row counts, valid bits, the
gearbox position, the snapshot count and the FIFO pointers) are outside the
bound. The valid bits load in every cycle in which the pipeline advances, by
design, and a control register loaded in more cycles than it needs is not
caught (see the known issues).

Encoder at m = 16
~~~~~~~~~~~~~~~~~

At MPAR = 16 the testbench drives 64-bit input beats and takes 128-bit
output beats. The model still packs both streams in 32-bit words, so an
input beat gives it two words and an output beat is compared as four, with
the words past the model's last one expected to be zero. The length error is
judged from the build's own beats, E_i = ceil(N_i / 64). The scoreboard also
checks on its own that every row and column of a coded square frame is a
codeword of the extended code (zero remainder by the generator of
BCH(127,k) over GF(2^7) on x^7 + x + 1 over the first 127 positions, and
even parity over all 128), as it does for the lines of a cube. This check
runs at every MPAR. All m = 16 tests share one build (``tb_encoder
MPAR=16``), whose row queue takes the RTL's default of 16 rows.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - test
     - what it does
     - cover points it must hit
   * - enc_rate_m16
     - Runs of back-to-back frames of one profile with the output always
       ready: 8 unshortened frames of each square code, 4 cube frames at each
       s_x of 0, 1 and 12 and s_y of 0 and 12, and 2 frames at every other
       square shortening (14,448 frames in all). Every interval inside a run
       of unshortened square frames must be at most E_i + 4 cycles (180, 204
       and 229), and every interval inside a cube run at most
       ceil(N_c / 32) + 4. The shortened square intervals have no limit and
       are printed, one line per code and s_r.
     - every run measured
   * - enc_cube_shapes_m16
     - 48 cube frames at the six shortenings above, with input gaps, the
       output ready 60% of the time, stalls of up to 40 cycles, early and
       late TLAST and profile changes, one of them at a first beat.
     - all six shortenings, early, single-beat and late TLAST
   * - enc_split_m16
     - 60 frames of the (128,106) code at s_c = 43 to 48, whose rows of 58 to
       63 bits make some beats end two rows. Half the early TLASTs come on
       such a beat, 3% of such beats are followed at once by a reset, and
       further resets come every 1,000 to 8,000 cycles, under backpressure.
     - a beat that ends two rows, TLAST on one, a reset right after one,
       a reset in mid-frame and a beat in the first cycle after it
   * - enc_rand_m16
     - enc_rand with 80 frames.
     - as enc_rand
   * - enc_cube_reset_m16
     - enc_cube_reset with 60 frames, square and cube.
     - reset in mid-frame, beat in the first cycle after reset
   * - enc_mixed_m16, enc_mixed_rate_m16
     - enc_mixed and enc_mixed_rate with 60 frames each. In
       enc_mixed_rate_m16 the limits of enc_rate_m16 apply to consecutive
       frames of one profile.
     - as enc_mixed and enc_mixed_rate

``enc_rate_m16`` at seed 1 (``make test TEST=enc_rate_m16 SEED=1``) gave
these intervals, the same at every interval of a run.

==========================  ============  =============  ==========  =====
frames                      input beats   output beats   interval    limit
==========================  ============  =============  ==========  =====
(128,106), no shortening    176           128            176         180
(128,113), no shortening    200           128            200         204
(128,120), no shortening    225           128            225         229
3D, no shortening           117           128            512         516
3D, s_x = 1                 112           124            496         500
3D, s_x = s_y = 12          34            50             200         204
==========================  ============  =============  ==========  =====

The same test built with a 4-row queue (``QUEUE_DEPTH=4``, run once by hand
and not listed) gave 192 cycles between unshortened (128,106) frames and
failed, so the rate check catches the queue depth that the design chapter
rules out.

Engine tests
------------

The engine testbench in ``dv/tb/engine`` puts one frame store and one engine
under test and plays the ingress and egress roles itself. Every word that it
reads back after a frame is compared with the C model (``ekt_dpi_matrix_*``),
and so are the descriptor's half-iterations, failure and length-error flag and
the skipped row and column counts. Slot states, port ownership, busy and the
gate enables are checked in every cycle. It also checks each lane's W values.
For every band that the engine reads, the testbench takes the model's skip
decision for each word of that frame, half-iteration and band, hands the
decoded words to lanes 0, 1, 2 and so on in word order (its own copy of the
steering rule), and compares each used lane's W outputs with the model's W for
its word. A lane that should be idle must give no output. This check runs in
every engine test. In every engine and top-level test the bound
``ekt_emit_feed_checker`` also checks that the pointers of the emit feed's
held-word ring are one-hot and that the write pointer leads the read pointer
by one entry plus the words in flight, so that no held word is overwritten
before write-back takes it. Each test runs at MPAR = 2 and 8 (``_m2``, ``_m8``), most
of them with three times as many frames above MPAR = 2, and the table names
the other sizes.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - what it does
   * - eng_one_context
     - One frame at a time, so that every half-iteration pays the drain.
       Frames of the reset profile and of a random profile with L = 3 carry
       light to heavy noise or random data.
   * - eng_two_contexts
     - Two profiles take turns, one of them (128,113) with s_r = 10,
       s_c = 20, L = 3 and a skip threshold of 6. The frames arrive in a
       burst, egress sometimes waits, and the test fails if the two contexts
       were never active together. Also at MPAR = 4 with LLR_WIDTH = 6
       (``eng_two_contexts_m4_q6``).
   * - eng_et_off
     - Early termination off at L = 1 and at L = 2 or 3 with random code and
       shortening. The model must give 2L half-iterations.
   * - eng_limits
     - L = 1 and L = 8 with early termination on, and L = 8 with it off, so
       that half-iteration 16 writes V with alpha[16].
   * - eng_codes
     - The three codes with random shortening, L = 3 and thresholds of VMAX
       or 2 to 8. Also at MPAR = 4 with LLR_WIDTH = 4
       (``eng_codes_m4_q4``).
   * - eng_max_shorten
     - s_r = s_c = 48 with the three codes, small alpha in one profile and
       early termination off in another.
   * - eng_skip_sign
     - Codeword frames at full reliability, except one row that carries
       another codeword's pattern less three bits, so that the row pass
       decides a wrong codeword and the column pass skips words whose D
       changes. alpha[2] and alpha[3] are 1 and 2 sixteenths and the
       threshold 3. A third of the frames carry medium noise instead.
   * - eng_limit_one_late_fix
     - L = 1 with early termination on and off, and frames with one wrong
       bit. The model must give HALF = 2 with FAIL clear.
   * - eng_random_profiles
     - Random profiles with limits of 1 to 8, early termination, threshold,
       and alpha and beta tables that often sit at their extremes.
   * - eng_oldest_ready
     - The oldest-READY rule, described below.
   * - eng_steer
     - Also at MPAR = 4 (``_m4``). Strong codeword frames get weak samples,
       some of them wrong in sign, at crossings of chosen rows and columns,
       with the skip threshold between the weak and strong magnitudes and
       alpha[2] = 0. In both passes the bands then follow the pattern no
       decoded word, every word, one word, some words, in turn from a random
       start. Profiles mix the three codes with shortening of 0, 13, 20 or
       48 rows and columns, so that some bands are partly or wholly
       shortened. Besides the lane W check it relies on
       a_steer_matches_skip, a_lanes_low and a_steer_written in the engine
       checker and on the cover property c_steered_lane.
   * - eng_reset
     - A reset while two frames are decoding, then a claim in the first
       cycle after it, whose frame must decode normally.
   * - eng_reset_take
     - A reset that starts in the cycle in which a slot becomes READY with
       both contexts free, then a claim in the first cycle after it, whose
       frame must decode normally. Described below.
   * - eng_reset_take_done
     - The same with the reset in the cycle in which a context frees (its
       done request) while the third slot waits READY behind two decoding
       frames of L = 1 with early termination off.

A free context takes a slot in the cycle it becomes READY, and with two
contexts and three slots at most one slot can wait while both contexts are
busy. So the frame store never offers a context two READY slots in normal
operation, and the random engine tests never check the oldest-READY rule.
``eng_oldest_ready`` makes the case. The testbench shows the engine its
READY slots as LOADING while it loads all three slots and marks them READY
youngest first, then lets the engine see all three in one cycle. The
sequence numbers are 254, 255 and 0 in slots 2, 0 and 1, so neither the
slot index nor the READY order points at the oldest. Following the design
chapter, the contexts must take slot 2 and then slot 0, and slot 1 only
after a context is free again.

The sequencer decides a take from the slot states and contexts of the same
cycle, and a reset clears those only at its first edge. In the first cycle of
a reset the engine would therefore still take a READY slot if the take were
not gated with ``rst_n``, and a_no_take_in_reset in the engine checker is
there to catch it. The frame store resets the slot at that same edge, so such
a take changes nothing that the data checks can see. A random reset lands in
that cycle only by chance. With the gate removed, ``eng_reset_m2`` failed at
one of seeds 1 to 40 (seed 16), and there only in the first cycle of the
simulation, where the random initial state happened to hold a READY slot.
``eng_reset_take`` and ``eng_reset_take_done`` make the case at every seed.
The testbench checks that the take is raised for the expected READY slot, in
``eng_reset_take_done`` together with the done request, and then drops
``rst_n`` at the falling clock edge of that cycle, so that the first reset
edge is the one that would carry the take. The reset lasts 4 to 8 cycles.
With the ``rst_n`` term removed from the take in a copy of the sequencer,
both tests failed on a_no_take_in_reset at MPAR = 2 and 8 at each of seeds 1
to 8, and the unchanged design passed them at the same seeds
(``python3 dv/run_tests.py --test eng_reset_take_m2 --seed 1`` and so on).

Lane and algebraic tests
------------------------

The lane testbench in ``dv/tb/lane`` drives one ``ekt_lane`` on its band
interface. The expected W, V, D, codeword and changed flags of every band come
from the model's ``ekt_dpi_word_decode``, which the testbench first checks
against its own implementation of the algorithm (least reliable positions,
every pattern's candidate, W, V and D). Every output word, the output strobes,
the gate enables in reset and the closing of every gate once no band is in the
lane are checked.

==================  ==========================================================
test                what it does
==================  ==========================================================
lane_rand_m2        2,000 bands of mixed kinds at MPAR = 2, with random idle
                    gaps, test_en now and then and the odd reset
lane_rand_m8        the same with 4,000 bands at MPAR = 8
lane_q4, lane_q6    the same with 2,000 bands at MPAR = 4 and LLR_WIDTH 4 or 6
lane_directed_m8    every kind of band for every code (noise levels, ties,
                    clean, saturating, parity errors, a root in a shortened
                    position, located errors at low positions in patterns 12
                    to 15, no candidate), bands with test_en, and a reset
                    while bands are in the lane. It fails unless some band
                    had no candidate, some used beta only, some decided late
                    and some met a reset.
lane_backtoback_m8  3,000 bands at one band every 16 cycles, half of them with
                    located errors at low positions in patterns 12 to 15
==================  ==========================================================

The algebraic testbench in ``dv/tb/algebraic`` drives ``ekt_algebraic``
with syndromes and five positions and checks every pattern's result against
the model's ``ekt_dpi_alg``, which is itself checked against the
testbench's own decoder (``bch_reference.sv``). ``alg_rand`` runs 60,000
random cases of 0 to 6 errors with random shortening, starts 16 to 60 cycles
apart, and noise in the syndromes that the code does not use.
``alg_singular`` runs the singular syndrome cases of the design review,
roots in and next to shortened positions and flips of position 127, with
results worked out by hand. They run once back to back and once between
random cases, followed by 2,000 random cases.

Register block test
-------------------

The testbench in ``dv/tb/csr`` drives ``ekt_csr`` alone, with APB on one side
and on the other the frame events, status fields and skip increments that
egress and the engines give it. It keeps its own count of every counter and
histogram bin, each stopping at 2^32 - 1 as the interface chapter requires,
and compares every APB read with it. Counting to 2^32 - 1 through the ports
would take 2^32 frames, so the testbench loads each counter register by
hierarchical reference in a cycle with no event in flight, and reads the
loaded value back before it drives anything.

``csr_saturation`` runs at NENG=1 and again at NENG=4
(``csr_saturation_e4``), where the skip increments of four engines add up in
one cycle. It runs six rounds. Every counter starts at 2^32 - 1 in the first
round and a few counts below it in the others (up to 3 for a histogram bin,
40 for FRAMES, FAILURES and LENERRS, and 480 x NENG for the skip counters).
Each round sends six passes of 16 frame events, one for each histogram bin in
random order, with random FAIL and LENERR and with idle cycles that carry
random status fields. In 70% of the cycles every engine offers a row and a
column skip increment of 1 to 15. Every counter is read after each pass.
Then a write to a counter must end with PSLVERR and change nothing, a
COUNT_CLEAR write with bit 0 low must change nothing, and one with bit 0 set
must clear every counter and bin, after which one more pass must count from
zero. The test fails unless every counter and bin was incremented while at
2^32 - 1, reached it from below and was read at it, and unless a skip
increment went past 2^32 - 1 from below in one step.

HIST[0] counts frames with HALF = 1, which the decoder never delivers, so
only this test increments it. Reads are made three cycles after the last
event, so a read that meets an increment is checked by the top-level tests
only.

``csr_export`` sets and clears the EXPORT bit of PROF[p].CTRL alone and
beside its neighbours, through commits, rejected writes, random staging and
a reset, and checks every read against the testbench's staged copy and the
EXPORT bit of the profile vector against the active copy in every cycle. It
and its variants at LLR_WIDTH 4 and 6 (``_q4``, ``_q6``) passed at seed 1
(``make test TEST=csr_export SEED=1 COVERAGE=0 JOBS=2``).

Register header and performance tests
-------------------------------------

``regs_header`` checks every macro of ``include/ekt_regs.h``.
``ekt_regs_dpi.c`` returns each macro's value by name, and the test compares
it with the interface chapter and, wherever the RTL can show it, uses it at
the ports of ``ekt_top``:

* reset values are read over APB after reset, and CONFIG must give the
  build's NENG, MPAR and LLR_WIDTH
* every bit of a profile register is written alone and read back, and each
  field is written at its largest value and one above, which must be
  rejected
* read-only registers must reject writes, and the first address past HIST
  and past the profiles must be unmapped
* two hard frames, one with three wrong samples and one of random samples
  cut short, must carry the model's status values packed by the header's
  fields, and between them they set and clear every field. The counters,
  the interrupt bits and STATUS are read at the header's addresses on the
  way.
* two exported frames must leave on ``m_soft_axis`` only, and every byte of
  every beat is compared with a byte that we build from the model's D and
  R'_out (``ekt_dpi_soft_value``) at the header's MAG, SIGN and D fields.
  The beats are cut at the header's positions per beat and byte width, so
  the beat count and the zero bytes past the end follow from the header
  too. The first frame is of random samples and is held at the soft port
  while STATUS is read. The second is clean but for three wrong samples and
  uses a profile with the largest alpha and beta, so its values saturate.

The test fails unless the exported frames between them give D and SIGN both
set and clear, SIGN unlike D, MAG at zero and at VMAX, and a last beat with
bytes past the end. Addresses, interrupt bits, field constants and the soft
byte fields are also compared with ``ekt_defs.vh``, and the width of
``m_soft_axis_tdata`` with the positions per beat times the byte width.
EKT_SOFT_SIGN_W and EKT_SOFT_D_W are compared with the interface chapter
only, because a one-bit field shows no width at the ports. At the end the
test reads the header again and fails on any ``#define`` other than the
include guard that no step has looked up, so a new macro fails until a check
is written for it.

The test runs at NENG=1 with MPAR=2 and at LLR_WIDTH 4 (``_q4``, NENG=3,
MPAR=4) and 6 (``_q6``, NENG=2, MPAR=8), which covers the threshold and beta
reset values at every sample width and MAG up to 63. With the soft byte
checks the three tests passed at seeds 1, 2, 3 and 11 without coverage
(``make test TEST=regs_header SEED=1 COVERAGE=0 JOBS=2`` and so on). They
have not been run with coverage or in CI since then. Faults planted in
copies of the header that were not kept each made ``regs_header`` fail at
seed 11:

================================  =========================================================
fault                             first error
================================  =========================================================
EKT_PROF_SHORT_SCOL_LSB 17        EKT_PROF_SHORT_SCOL_LSB against the interface chapter:
                                  got 0x00000011, expected 0x00000010 (24 mismatches, among
                                  them the bit walk and all four frames)
EKT_PROF_CTRL_LIMIT_RESET 4u      EKT_PROF_CTRL_LIMIT_RESET against the interface chapter:
                                  got 0x00000004, expected 0x00000003 (9 mismatches, the
                                  others the LIMIT field of each profile read after reset)
EKT_FRAME_ST_PROF_LSB 23          EKT_FRAME_ST_PROF_LSB against the interface chapter: got
                                  0x00000017, expected 0x00000016 (6 mismatches, four of
                                  them the status words of the four frames)
EKT_SOFT_SIGN_LSB 5               EKT_SOFT_SIGN_LSB against the interface chapter: got
                                  0x00000005, expected 0x00000006 (3 mismatches, the third
                                  2,227 wrong bytes of the random exported frame)
a new EKT_PROF_CTRL_SPARE_LSB     macro EKT_PROF_CTRL_SPARE_LSB of include/ekt_regs.h is
                                  checked by no step of this test
================================  =========================================================

The clean exported frame decodes to the all-zero codeword, so its bytes have
SIGN and D clear and the SIGN fault shows only in the random frame. Two more
faults were planted at seed 1. EKT_SOFT_MAG_W 5 failed ``regs_header_q6``
with wrong bytes in both exported frames, whose MAG goes above 31 there.
EKT_SOFT_BEAT_POSITIONS 16u failed ``regs_header`` on the soft port width,
the beat count of both frames and their bytes.

``perf_throughput`` is described in
the performance chapter, and ``perf_throughput_adapt`` runs it with ADAPT
set. ``perf_power`` and ``perf_power_3d`` need the AWGN frames that ``make power``
writes, so they run from that target only and are not in the tests list.
``perf_power`` decodes 64 square frames three times: with the power profile
(ET on, threshold 0), with the fixed four-iteration profile, and with the
power profile and ADAPT set. ``perf_power_3d`` decodes 8 cube frames with the
first two profiles, each carrying the cube's alpha and beta table. In every
pass each output beat is checked against the model, and the skipped row or X,
column or Y and Z-line decodes that the engines report must equal the
model's. ``make power`` prints the duty of the square power profile against
the 40% target and the other two duties without a target.

Buffer and handshake assertions
-------------------------------

Several buffers of the design have no full or empty flag, because their
owners move words on a fixed schedule, and several double buffers keep writer
and reader on the same half only because both toggle their half pointers
equally often. Nothing lines these pointers up again at a frame or band
start, so one lost toggle would put every later band in the wrong half. Five
bound checkers state the rules that keep them correct. The lane checker runs
in the lane, engine and top-level tests, the two band-delay checkers in the
engine and top-level tests, and the ingress and egress checkers in the
top-level tests.

For each double buffer the checker keeps a small model of its own: the
number of halves filled and not yet emptied (0, 1 or 2) and the oldest of
them. A writer must fill the half after the one it filled last, a reader must
take the oldest full half, and the full flags must be exactly those of the
model. The band-delay checkers count the words pushed and not yet popped,
with a pop in the same cycle as a push counted first.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - assertions (checker)
     - what they say
   * - a_delay_not_empty, a_delay_depth (``ekt_band_delay_checker``, bound in
       every ``ekt_band_delay``)
     - A pop reads a word pushed in an earlier cycle, and the words in flight
       never exceed DEPTH.
   * - a_rcv_lag, a_emit_lag, a_lag_margin (``ekt_delay_schedule_checker``,
       bound in ``ekt_engine``)
     - Every word leaves the receive delay at most RCV_POP + RCV_LATE -
       CHECK_OFS cycles and the band-delay FIFO EMIT_POP - CHECK_OFS cycles
       after it came, so they hold at most that many words: 70 and 159 at
       m = 2, 38 and 95 at m = 4, 22 and 63 at m = 8, against depths of 128
       and 256, 64 and 128, 32 and 128. At m = 16 a late band makes the
       receive lag 30 against a depth of 32. a_lag_margin checks at the
       start of simulation that each lag is below its depth.
   * - a_claim_free, a_claim_spacing, a_claim_shown (``ekt_ingress_checker``)
     - A first beat claims a FREE slot of an existing engine. The frame store
       shows a claim two cycles after its first beat, and the engine and slot
       choice is registered from the slot states a cycle later, so no first
       beat may claim the same slot while the choice can still offer it.
       Only gear_busy keeps the next first beat away that long.
   * - a_rec_push_free, a_rec_pop_valid, a_rec_contiguous, a_rec_input,
       a_rec_gearbox (``ekt_ingress_checker``)
     - The two-entry record queue is pushed only into a free entry and popped
       only from a valid one, its valid entries start at the pop pointer, and
       while a frame comes in or the gearbox works on it, its record is the
       newest valid entry (without TLAST while the frame comes in).
   * - a_ring_bound, a_ring_room, a_ring_position, a_ring_idle,
       a_beat_in_frame, a_gear_done_after_input (``ekt_ingress_checker``)
     - The gearbox ring holds at most 96 samples, and a beat is written only
       while it holds at most 64. Until the input ends, the read pointer
       plus the count is the write pointer (modulo 96). An idle gearbox has
       an empty ring, beats enter only at a frame start or inside a frame
       whose input has not ended, and the gearbox finishes a frame only after
       its input has ended.
   * - a_half_fill_free, a_half_fill_order, a_half_read_oldest, a_half_flags
       (``ekt_ingress_checker``)
     - Gearbox segments never land in a full band buffer half and always go
       to the half being filled, the tile-word writer reads only the oldest
       full half, and ``full_reg`` matches the model.
   * - a_head_stable, a_head_ready_safe (``ekt_egress_checker``)
     - head_ready_reg is formed from the order FIFO head of the previous
       cycle. A head that was valid and not popped is still valid and the
       same in the next cycle, and whenever head_ready_reg is set the head is
       the one it was formed from and its slot is still DONE.
   * - a_dbuf_fill_free, a_dbuf_fill_order, a_dbuf_read_oldest, a_dbuf_flags,
       a_dbuf_frame_aligned (``ekt_egress_checker``)
     - The D bits of a word never land in a full half and always go to the
       half being filled, the extractor loads rows only from the oldest full
       half, ``full_reg`` matches the model, and at every take both halves
       are empty, the reader is idle and ``read_half_reg`` equals
       ``x_half_reg``.
   * - a_result_write_free, a_result_read_held, a_result_sel_aligned,
       a_result_write_gated (``ekt_lane_halves_checker``)
     - Select hands a band's result to its half only when that half is free
       or its last read is in the same cycle, emit reads only a half that
       holds a result, ``read_sel_reg`` always names the older result, and
       the handoff comes while the process clock gate is open.
   * - a_bank_range, a_bank_follows_band, a_bank_bands_in_flight
       (``ekt_lane_halves_checker``)
     - ``next_bank_reg`` stays below NBANK, select loads every band's
       context from the magnitude bank that the band's first word was
       written to, and no more than NBANK bands are between that write and
       the context load.

Six cover properties of these checkers mark a bound that the design reaches,
and the coverage target requires each of them somewhere in the run. The
receive delay and the band-delay FIFO hold exactly their lag while bands
follow each other (c_rcv_delay_deepest, c_band_delay_deepest). Back-to-back
bands hand their select result over in the very cycle that emit reads the
last word of the band before, which is why the lane needs the second half
(c_handoff_meets_last). The lane tests at MPAR = 2 and 8 never held two
unread results at once at seed 11, so that case has no cover property.
The gearbox ring fills to 96 samples (c_ring_full) and both band buffer
halves are full (c_band_halves_full) when the tile-word writer falls behind
the input. That happens mostly at m = 2, where the writer needs 64 cycles for
a band that the input delivers in 8 beats. Both egress halves are full
(c_dbuf_halves_full) under output backpressure.

To see that these assertions can fail, one fault at a time was planted in a
throwaway copy of the tree, and the smallest test that reaches it was run at
seed 11. The table gives each fault by file and line of the present code.
The last column names the first failure in the log and any check that failed
in the same cycle or soon after it.

.. list-table::
   :header-rows: 1
   :widths: 18 42 16 24

   * - assertion
     - planted fault
     - test
     - first failure
   * - a_delay_not_empty
     - ``ekt_receive_feed.v`` line 130, ``.push (push)`` becomes ``.push
       (push && !rcv_active)``, so the receive delay loses the words that
       arrive while it is read
     - ``eng_one_context_m2``
     - a_delay_not_empty, the scoreboard later
   * - a_claim_free
     - ``ekt_ingress.v`` line 145, ``alloc_valid_reg <= choice_valid``
       becomes ``alloc_valid_reg <= 1'b1``
     - ``top_rand_profiles``
     - a_claim_free, a_request_owned and the order FIFO checks a cycle
       later
   * - a_rec_pop_valid
     - ``ekt_band_buffer.v`` line 169, ``(state_reg == ST_READY)`` becomes
       ``(state_reg != ST_RUN && state_reg != ST_DRAIN)``, so an idle writer
       reports a frame done from a stale TLAST flag
     - ``top_smoke``
     - a_rec_pop_valid, a_rec_contiguous a cycle later
   * - a_rec_contiguous
     - ``ekt_ingress.v`` line 239, reset value of ``rec_pop_ptr_reg``
       ``1'b0`` becomes ``1'b1``
     - ``top_smoke``
     - a_rec_contiguous alone, in the first cycle after reset
   * - a_rec_input
     - ``ekt_ingress.v`` line 258, ``rec_tlast_reg[rec_push_ptr_reg] <=
       s_axis_tlast`` becomes ``<= 1'b1``
     - ``top_smoke``
     - a_rec_input alone, a cycle after the first beat
   * - a_rec_gearbox
     - ``ekt_ingress.v`` line 247, ``if (writer_done)`` becomes ``if
       (writer_done || input_end)``, so a record leaves at the end of the
       input
     - ``top_smoke``
     - a_rec_gearbox alone, then the watchdog with no mismatch
   * - a_head_stable
     - ``ekt_fifo.v`` line 35, ``mem_reg[wr_ptr_reg]`` becomes
       ``mem_reg[rd_ptr_reg]``, so a push overwrites the head
     - ``top_rand_profiles``
     - a_head_stable and a_head_oldest in the same cycle
   * - a_dbuf_read_oldest
     - ``ekt_egress.v`` line 444, ``x_half_reg <= !x_half_reg`` becomes
       ``x_half_reg <= x_half_reg``
     - ``top_smoke``
     - a_dbuf_read_oldest, a_dbuf_flags and the scoreboard a few cycles
       later
   * - a_dbuf_flags
     - ``ekt_egress.v`` line 443, ``full_reg[x_half_reg] <= 1'b0`` becomes
       ``full_reg[!x_half_reg] <= 1'b0``
     - ``top_smoke``
     - a_dbuf_flags alone, and the scoreboard saw no mismatch
   * - a_result_write_free
     - ``ekt_params.vh`` line 65, ``LANE_EMIT_OFS = TILES + ALG_LAT + 21``
       becomes ``2 * TILES + ALG_LAT + 22``, so emit reads each result a
       band and a cycle later
     - ``lane_backtoback_m8``
     - a_result_write_free, a_result_sel_aligned and the lane scoreboard
       later

With emit a whole band later (``2 * TILES + ALG_LAT + 21``),
``lane_backtoback_m8`` and ``lane_rand_m8`` still passed, because the second
half holds the extra result. One more cycle makes a handoff meet two unread
results.

a_claim_spacing and a_rec_push_free were not made to fire, because while
gear_busy works their cases cannot arise. A first beat within two cycles of
the one before would find the gearbox still active, because it stays active
until the last row of the frame. The gearbox also finishes a frame only after
its last band is in the band buffer, and with two halves the writer must
then have read the frame's other bands, so it is done with the frame before
and its record has left the queue. With ``!rec_valid_reg[rec_push_ptr_reg]``
removed from ``first_ok`` (``ekt_ingress.v`` line 177), nine top-level tests
still passed at seed 11 (``top_rand_profiles``, ``top_backpressure``,
``top_length_errors``, ``top_max_shorten``, ``top_first_cycle``,
``top_lenerr_stall``, ``top_reorder``, ``top_rand_profiles_m8`` and
``top_max_shorten_m8``). With ``!gear_busy`` removed as well,
a_beat_in_frame fired first in ``top_rand_profiles``, ``top_length_errors``,
``top_backpressure`` and ``top_first_cycle``. Reruns that report every
failure instead of stopping at the first (``+verilator+error+limit``), of
these four at seed 11 and of ``top_length_errors`` at seeds 1 to 8, never
showed a_claim_spacing or a_rec_push_free. None of them had a first beat
within two cycles of a single-beat frame, or two records queued at a first
beat.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the wrappers in ``dv/formal`` and prints
one line per proof, for example ``formal frame_order: PASS``. Any other
result fails the target, whether a counterexample, an induction that does not
close, a tool error or a missing tool. Every proof runs in prove mode, which
with smtbmc is k-induction, at depth 4 (20 for gf_inv and coef_divide, 24
for egress_drain and 32 for its task at MPAR = 4, which the target runs
after the default one). The base case checks
the first cycles after reset and the induction step closes the proof for
every reachable state, so none of them is a bounded proof. The induction needs the
helper invariants that each wrapper asserts beside its properties, and these
are proved too. Reset is held in the first cycle and is free afterwards, so
resets in mid-operation are covered.

Each property is written twice. The wrapper states it as an immediate
assertion, because Yosys reads no SVA sequences, and a bound checker in
``dv/sva`` states it as a concurrent assertion that every Verilator test
runs. The checkers also check what the proofs assume of the units that were
left out, so an assumption that the real design breaks fails in simulation.

.. list-table::
   :header-rows: 1
   :widths: 13 27 35 25

   * - proof
     - design and size
     - free inputs, assumptions and abstractions
     - concurrent twins
   * - gf_inv
     - ``ekt_gf_inv`` and ``ekt_gf_mul``
     - The input is free. Property: a x inv(a) = 1 for every nonzero a, and
       inv(0) = 0.
     - a_inverse (``ekt_gf_inv_checker``, bound in ``ekt_algebraic``)
   * - coef_divide
     - ``ekt_coef_divide`` at a 10-bit numerator and a 4-bit estimate
     - Start, numerator and estimate are free, with no start while busy and
       a nonzero estimate. Property: every result is the floor quotient, or
       255 where the quotient would be larger.
     - a_quotient, a_latency (``ekt_coef_divide_checker``)
   * - slot_owner
     - ``ekt_frame_store``, MPAR = 2, LLR_WIDTH = 4
     - Every request of ingress, the engine and egress is free in every
       cycle, with any slot number. The slot RAMs are black boxes whose read
       data is free. Properties: each slot holds one legal state, it moves
       only on its owner's request and only to the next state, an owner's
       request is always carried out, the descriptor changes only at claim,
       ready and done and takes the requester's values, every RAM's write and
       read port is driven only by the slot's owner with the owner's address
       and data, and read data comes from the slot named two cycles earlier.
     - a_state_legal, a_state_step, a_desc_owned, a_ports_owned,
       a_read_routed (frame store checker)
   * - frame_order
     - order FIFO (``ekt_fifo``, six entries), two ``ekt_frame_store``,
       ``ekt_egress`` with its output queue, NENG = 2, MPAR = 2,
       LLR_WIDTH = 4
     - Ingress is replaced by its interface: at most one claim a cycle, only
       of a FREE slot, pushed into the order FIFO in the same cycle, with
       consecutive sequence numbers, a profile the CSR can hold and a free
       profile number. The profile may be square or 3D, a 3D one with L of 1
       to 5 and s_x and s_y of 12 or less, so square and 3D frames mix in any
       order (EXPORT free). The engines' take and done requests
       (with free HALF and FAIL), the LENERR flag and both TREADYs are free,
       so frames finish in any order and either stream can stall at any
       beat. The RAMs are black boxes, and the beat output of
       ``ekt_egress_soft`` is cut, so its byte registers drop out.
       Properties on the take side: the order FIFO holds exactly one entry
       per frame between claim and take, it is never pushed when full, its
       head is the oldest frame not yet taken, egress takes only the head,
       only when it is DONE, pops the FIFO exactly when it takes, and an idle
       egress takes a DONE head in the next cycle. Properties on the output
       side: at most one of the two TVALIDs is high, so at most one TLAST
       beat is accepted in a cycle, every beat is offered on the stream that
       the EXPORT copy of the oldest frame not yet left selects, the TLAST
       beat accepted on either stream is that frame's (its HALF, FAIL,
       LENERR and PROF fields and its sequence number, which equals the
       number of frames that left before it), TUSER is zero on other beats,
       a beat offered on either stream stays offered and unchanged until it
       is accepted, and at most five frames are between take and TLAST.
     - a_order_held, a_head_oldest, a_take_head, a_take_prompt,
       a_one_stream, a_one_last, a_hard_beat_stream, a_soft_beat_stream,
       a_leave_in_order, a_unsent_bound, a_status_on_last_only,
       a_soft_status_on_last_only, a_output_stable, a_soft_output_stable
       (top checker). The assumptions are checked by a_request_owned,
       a_one_claim, a_claim_sequence, a_claim_pushed and a_claim_profile.
   * - exit_bound
     - ``ekt_sequencer``, ``ekt_iteration_control`` and one
       ``ekt_frame_store``, MPAR = 8, LLR_WIDTH = 4
     - Claims, the ingress ready request and egress's take and free are free.
       The R' stage, band delays, lanes and write-back are replaced by their
       schedule: the last band of each half-iteration reports its codeword,
       changed and skip flags (free) exactly D = 91 cycles after it starts,
       and earlier bands report nothing, so every decision of iteration
       control stays possible. Properties: bands start exactly B cycles apart
       within a half-iteration and never closer, a half-iteration is T bands
       of one context in order, a ready context waits at most W cycles, a
       READY slot is taken when a context is free, no frame is decided past
       half-iteration 2L and 2L stops it, a stop reaches the slot as DONE two
       cycles later, and a frame decides to stop within h x P cycles of its
       take at half-iteration h.
     - a_decision_time, a_wait_bound, a_frame_time (engine checker),
       a_exit_bound (frame store checker)
   * - egress_drain
     - ``ekt_egress`` with its output queue, NENG = 2, MPAR = 2 (MPAR = 4
       in the ``m4`` task), LLR_WIDTH = 4
     - The TREADY of the stream that the taken frame's EXPORT copy selects is
       held high from the take until its TLAST beat is accepted, and the
       other TREADY is free. The order FIFO head is free but, as frame_order
       proves, names a legal slot, stays until egress pops it, and stays
       DONE once DONE. Slot states, descriptors (any profile the CSR can
       hold, square or 3D, EXPORT free) and the read data are free, and the
       soft unit's beat output is cut as in frame_order. Properties: the TLAST beat of a taken frame
       leaves within G cycles of the take (4,106 at MPAR = 2 and 1,034 at
       MPAR = 4), on the frame's own
       stream, no TLAST beat leaves without a taken frame, at most one TVALID
       is high, a DONE head present when that beat leaves is taken in the
       next cycle, egress takes only the head, it reads and frees only the
       slot it took and only between the take and the free, and it frees
       that slot before it takes the next one.
     - a_drain_time, a_take_after_last, a_drain_reads, a_drain_free,
       a_drain_one, a_one_stream (top checker)

The solvers are yices for gf_inv, coef_divide, slot_owner, exit_bound and
egress_drain and bitwuzla for frame_order. Wrappers read internal signals of
the design by hierarchical name for their helper invariants, so a renamed
register breaks the proof at elaboration, which fails the target. The times
below are those of the two-core clean-clone CI run (see the results), where
``make formal`` took 175 seconds, one proof after the other.

===============  ======================  =====  ======  ========
proof            engine                  depth  result  run time
===============  ======================  =====  ======  ========
coef_divide      smtbmc yices            20     PASS    3 s
egress_drain     smtbmc yices            24     PASS    23 s
exit_bound       smtbmc yices            4      PASS    56 s
frame_order      smtbmc bitwuzla         4      PASS    22 s
gf_inv           smtbmc yices            20     PASS    < 1 s
slot_owner       smtbmc yices            4      PASS    8 s
egress_drain_m4  smtbmc yices            32     PASS    58 s
===============  ======================  =====  ======  ========

The frame_order wrapper tells frames apart by the descriptor fields that
reach the status word, and the solver may choose them freely for every
frame. So a frame lost, doubled or sent out of turn shows as a wrong stream
or a wrong status at some TLAST beat. CORR is left out of the comparison
because it counts bits of the slot data, which is free here, and the data of
the beats is checked by the scoreboard only. A beat of the next frame sent
ahead of the previous frame's TLAST on the same stream would not show in the
proof, because nothing in a non-TLAST beat names its frame.

Its output-side induction rests on helper invariants on egress that hold
under any backpressure, so none of them counts cycles. Egress is quiet while
idle and in the cycle after the take, with the extraction half equal to the
reader half. The count follows the frame's last read, and the last word
closes the read pipeline. At most one band end is on its way to the full
flags, never to a full half, and the reader has moved to the other half by
then. The half that extraction works on holds the older band, the other half
the next one, and the reader stands at the band after them. Once the
frame's last row is loaded, nothing is pending in the band buffer and the
reader is past the last information band. For a 3D frame a band is m
rows of one plane, and bands follow each other in address order, by plane
and then by band within the plane. After the last information band of a
plane the reader passes the bands after it in that plane and those before
band s_y div m of the next plane, so it stands anywhere between the band
extraction works on and the next information band,
and stops only at the first word of that band when both halves are pending.
The wrapper keeps the plane of the band in each half, written when the
design writes the half's band number, and checks the design's plane 10 flag
against it, so a frame can end only at row 25 of plane 10. Because nothing
here depends on the tile size, the same wrapper also passes at MPAR = 4 and
8 (``-G MPAR=4`` or ``-G MPAR=8`` on the ``read_slang`` line). With 3D
frames that took 27 and 28 seconds, two runs at once, and before them 50 and
66 seconds with three proofs running at once.

The egress_drain induction pins the reader to the cycle count, which holds
only while the reader never waits for the band buffer, and it pins the
extraction side at a few words of every band. In a square band that is from
word 16 on (24 at m = 4), when the band before it has been cut into chunks.
A 3D band is 16 words at m = 2 and is pinned from word 12 on in the same way.
At m = 4 a 3D band is only eight words, and the next band ends while the
rows of the previous one are still being cut, so no word of the band is
quiet in that sense. Instead, a 3D frame is pinned at words 2 and 3 of every
band. By then the band two back has been cut and the last word of the band
just read is still in the read pipeline. So the row and chunk registers are
empty, neither half is full, the row counter starts afresh, and the
extractor points at the half of the band just read if that band holds
information rows and at the reader's own half if it does not. The half of
the band just read also holds its band number and plane 10 flag. Once the
frame's last information band has been cut, the last chunk waits for the
count instead. For example, with s_y = 2 at m = 4 the first band holds rows
2 and 3, its end reaches the full flags at word 4 of the next band, and both
rows are cut before word 2 of the band after that.

A 3D frame reads every word as a square one does, and its last information
row is cut long before the last read, so its TLAST beat leaves as late after
the take as a square frame's and the same G bounds it (4,106 cycles at m = 2
and 1,034 at m = 4). The m = 4 proof is the ``m4`` task of the same script,
at depth 32, because a square band at m = 4 is pinned only in its last 8 of
32 words and the induction does not close at depth 24. ``make formal`` runs
it as ``egress_drain_m4`` after the other proofs. It passed in 78 seconds on
a shared machine at a load average of 12, with a peak of 1.1 GB summed over
its processes, and the m = 2 task took 24 to 29 seconds with the new
invariants. Before the 3D pin was added, the m = 4 run passed its base case,
but its induction failed at the assertion that the last chunk waits once the
reads are done. The counterexample had a 3D frame in plane 15 with the
extractor idle on the wrong half and no chunk left to carry the frame end.

Three faults were planted one at a time in a copy of ``ekt_egress`` that was
not kept, to see that the m = 4 proof fails on a real fault.

====================================  ==================================  ===========================
planted fault                         m4 task                             m2 task
====================================  ==================================  ===========================
the row counter is not restarted      base case fails at step 23, at the  induction fails at the
(``x_fresh_reg``) when a band's last  3D pin: with s_y = 2 the third      extraction check of word 12
row is loaded                         band starts from a stale row
the plane 10 flag is set for plane 9  induction fails at the check of     not run
(``read_final``)                      the half's plane 10 flag
a row is loaded only into an empty    base case fails at step 22: the     PASS, because a 3D band at
row register, one row every two       reader waits at the third band of   m = 2 has two rows and 16
cycles                                a 3D frame with s_y = 0             words
====================================  ==================================  ===========================

The proof does not close at m = 8, where extraction sets the pace and has
no quiet cycles. At m = 8 the bound of 505 cycles rests on a_drain_time, and
the 3D bound of 438 cycles of the design chapter rests on
a_cube_drain_time (egress checker). Both check only
frames during whose drain TREADY stayed high. In a seed-11 run of the
51 top-level tests that the list then held, a_drain_time judged frames in
13 of them: 103 frames in eight tests at m = 2, every one at most 4,106 cycles and
some at exactly that, and 61 frames in five tests at m = 8, at most 505
cycles (``top_rand_profiles_m8``) and 456 or 469 in the others. No test at
m = 4 kept the output ready through a drain, and the proof covers m = 4
instead. Most random tests stall the
output during every drain, so the check is idle there. With the soft output
stream, a_drain_time judges a frame while the TREADY of the stream at the
head of the output queue has stayed high since its take, which is the
assumption of the proof. At seed 1 it judged all 36 frames of
``top_exit_bound``, the longest at 4,106 cycles, and none in ``top_smoke``,
``top_backpressure``, ``top_soft_mixed`` and ``top_soft_mixed_m8``, whose
sinks stall during every drain. No exported frame has been judged in
simulation, so for exported frames the drain bound rests on the proof at
m = 2 and 4 only. The same five runs passed every output-order twin. In
``top_soft_mixed`` 32 frames left, 22 of them exported, with up to two frames
between take and TLAST, and in ``top_soft_mixed_m8`` 56 frames, 35 of them
exported. The cover property
c_drain_ready (top checker) is hit by every frame that the check judges, and
the coverage target requires it of ``top_commit_first_beat`` and
``top_first_cycle_m8``. At seed 11 frames of their expected length
took at most 130, 60 and 26 cycles from a TLAST beat to READY at m = 2, 4
and 8, against the limits of 135, 71 and 28 that a_ingress_time checks.
a_ingress_time takes each frame's code from its claim and judges 3D frames
against their own limits of 133, 64 and 29 cycles at m = 2, 4 and 8 (design
chapter, exit bound). In ``top_3d_ingress_bound`` at seeds 1 and 11 the worst
3D frames took 131, 62 and 29 cycles. At full input rate 161 of the 169 frames
at m = 8 take 25 cycles, and the other eight, all with planes of 462 samples
or fewer, take 26 to 28 (28 at s_x = s_y = 12). The paused frames take 29
cycles after beats 174 to 186. At m = 4 and 2 no run has reached the derived limit, which
is 2 cycles above the worst frame seen. The cover property
c_ingress_cube_at_limit (top checker) is hit by a 3D frame of its expected
length that becomes READY exactly at its limit, which ``top_3d_ingress_bound_m8``
does, and that test itself fails unless its worst 3D frame takes exactly the
limit.

The whole exit bound of the design chapter adds up proved and argued parts,
and its table marks which is which. The ingress time I is argued, and
a_ingress_time checks it for every frame of its expected length in every
top-level test. The wait for a context (2L'P + 2) and the lane schedule D of
the exit_bound proof are argued, checked by a_exit_bound and by
a_decision_time in every engine and top-level test at m = 2, 4 and 8. The
remaining gaps are listed in the known issues.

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
c_stop_then_table_take  a context takes an ADAPT-clear frame within 8        top_adapt_stop_table,
                        cycles of its adaptive frame's stop                  top_adapt_stop_table_m8
======================  ===================================================  ======================

The other bound checkers hold 26 cover properties of their own, and
every one of them must be hit somewhere in the run: both contexts active
(c_two_contexts), a band merged with a skipped word (c_skipped_lane), a band
whose decoded words moved to other lanes (c_steered_lane), a slot freed by
egress (c_drained), the six buffer bounds of the section above, the five
of the invariant checkers below and the eleven load counts of the encoder
checker (see the encoder unit testbench).

Invariant checkers
------------------

Two invariants of the design are checked by bound checkers of their own in
simulation: a frame reported as converged has every row and column a
codeword, and soft values saturate and never wrap. A third checker is bound
in every ``ekt_fifo``. The lane tests load the select and emit checkers, the
engine tests every one but the FIFO checker, the top-level and performance
tests all of them, and the encoder tests the FIFO checker only.

``ekt_convergence_checker`` is bound in each engine. It keeps its own copy
of every D bit that the engine writes to its slots, by rows and by columns,
and of the D bits that each engine read returned. At each decision of
iteration control it works out from these copies, without the lanes' flags,
whether every word of the pass just finished is a codeword of the frame's
code (zero at its shortened positions, zero syndromes of the code and even
parity) and whether any write changed a D bit against the word it read. A
word without a candidate keeps D = y, which is never a codeword, and every
other word writes one, so these are cw(h) and chg(h) of the stopping rule in
the algorithm chapter. The decision is judged in the next cycle.

The soft-value checkers recompute every value that the datapath forms by an
addition or a scaling, in integers wide enough to hold the exact result, and
compare it with the register that holds it. F and W never saturate, because
their widths hold the largest values, so for them the check is that they
never wrap.
The write-back checker has no arithmetic to redo. It rebuilds each word
that the merge writes from the sources of its samples, so a wrong lane, skip
choice or tile position in the merge fails at the write itself.

=====================  =============================  ===================================================
assertion              checker, bound in              checks
=====================  =============================  ===================================================
a_stop_converged       convergence, ``ekt_engine``    a stop before half-iteration 2L has ET on, cw(h-1)
                                                      and cw(h), and no D changed in either pass
a_converged_stop       convergence                    with ET on, a frame that has converged stops
a_fail_rule            convergence                    failure at a stop is not (cw(h-1) and cw(h) and
                                                      not chg(h))
a_converged_codewords  convergence                    at a stop without failure, every row and every
                                                      column of the slot's D is a codeword
a_rprime_saturated     R', ``ekt_rprime_stage``       R' = sat_VMAX(R + V) of the exact sum, +VMAX at
                                                      shortened positions, R and D passed on
a_metric_exact         select, ``ekt_select``         each candidate's metric is the exact sum of its six
                                                      terms
a_delta_exact          select                         each competitor's M_c - M_d handed to emit is the
                                                      exact difference, never negative
a_emit_f_exact         emit, ``ekt_emit``             F = (M_c - M_d) pm(d) or beta pm(d), and the R'
                                                      that W subtracts
a_emit_w_exact         emit                           W = F - R' and its magnitude, exact
a_emit_v_saturated     emit                           V = sign(W) min(VMAX, (alpha ``|W|`` + 8) >> 4),
                                                      zero at shortened positions
a_skip_mag_saturated   iteration control,             the skip magnitude is min(VMAX, (alpha beta + 8)
                       ``ekt_iteration_control``      >> 4)
a_skip_v_signed        skip path, ``ekt_skip_path``   a skipped word's V is plus or minus that magnitude
                                                      by y, and zero at shortened positions
a_merge_word           write-back,                    each sample of a word written to the frame store
                       ``ekt_write_back``             has the V and D of its word's source (the skip path
                                                      or lane dst[i]) and its own R, at i m + k of a row
                                                      word or k m + i of a column word
a_push_not_full        FIFO, every ``ekt_fifo``       no push while full, which the FIFO would drop even
                                                      with a pop in the same cycle
a_pop_not_empty        FIFO                           no pop while empty
=====================  =============================  ===================================================

=====================  ==================================================================
cover property         hit when
=====================  ==================================================================
c_converged_frame      a frame stops without failure after two passes of codewords with no
                       D changed
c_rprime_saturated     R + V of an unshortened sample lies outside -VMAX to +VMAX
c_emit_v_saturated     alpha x W / 16 passes VMAX at an unshortened position whose W comes
                       from a competitor
c_beta_v_saturated     the same where W comes from beta
c_skip_v_saturated     alpha x beta / 16 passes VMAX in a band with a skipped word that is
                       not wholly shortened
=====================  ==================================================================

Every test passed with these checkers at seed 11 (see the results below).
Among the engine tests only ``eng_random_profiles`` hit
``c_beta_v_saturated`` and ``c_skip_v_saturated``. The reset tables keep
alpha x beta / 16 at 28 or less at Q = 5, so only other tables saturate
there. At the top level ``c_skip_v_saturated`` was hit in 18 tests.

To see that the checkers fire, one fault at a time was put in a copy of the
tree. ``eng_one_context_m8`` at seed 11 then failed on a_rprime_saturated
with the negative saturation of R' removed, on a_emit_v_saturated with the
saturation of V removed, on a_stop_converged with a stop after one pass of
codewords, and on a_converged_codewords with every lane codeword flag set
and failure held clear. ``eng_random_profiles_m8`` failed on
a_skip_mag_saturated without the skip magnitude's saturation, and
``top_backpressure`` on a_push_not_full with egress packing a beat without
looking at the full flag.

a_merge_word was added after an earlier CI run. The 31 engine
tests, the 62 top-level tests and ``perf_throughput`` passed with it at seed
11, without coverage. With V taken from lane i instead of lane dst[i]
(``ekt_write_back.v`` line 261, ``lane_out_v[(from*MPAR+k)*V_W+:V_W]``
becomes ``lane_out_v[(lane*MPAR+k)*V_W+:V_W]``), ``eng_steer_m8`` and
``eng_two_contexts_m8`` failed first on a_merge_word and the engine
scoreboard later. With column words left untransposed (line 266,
``COL_TILE`` becomes ``ROW_TILE``), ``eng_two_contexts_m8`` and
``top_smoke`` failed first on a_merge_word, and ``top_smoke`` on the
convergence checker and the scoreboard later.

Running the tests
-----------------

The test runner builds each parameter set once and runs every test of the
area. ``make test`` passes its TEST, SEED, NENG, MPAR and LLR_WIDTH on to it,
and the parameters given there override those of the test list::

  make test TEST=top_rand_profiles SEED=4 NENG=1 MPAR=2
  python3 dv/run_tests.py --area top --seed 11

Each area of ``dv/tb`` has a ``files.f`` and a ``tests.list``. A line of the
list gives the test's name and the testbench's top module, then any
parameters (NENG, MPAR, LLR_WIDTH or QUEUE_DEPTH), macros defined for its
build (``+define+NAME``, which also name the build) and plusargs, for example
``top_reorder_m8  tb_top NENG=2 MPAR=8``.

A list line with the word ``iverilog`` is built and run by Icarus Verilog
instead of Verilator. Icarus keeps X and Z, so these four-state tests see a
read outside an array, or a register used before it is loaded, as X where
Verilator would give a value. ``follower_4state`` runs the stage follower at
read latencies 0 to 3 against the expected strobes and payload of every
band, with resets in any phase. ``rprime_4state`` (MPAR = 2) and
``rprime_4state_m8`` check every output word of the R' stage against a
model of its fetch, transpose, shortening and saturation. Icarus writes no
coverage data, so ``make coverage`` leaves these tests out and says so.

The RAM wrapper has a small testbench of its own in ``dv/tb/ram``, because
its macro branch is compiled only with ``EKT_ASAP7_MACROS`` and most of its
tilings appear in no simulated top-level build. It holds five RAMs, one for
each tiling that a synthesized build uses:

==============  ==============================================  ===============
depth x width   macros                                          used for
==============  ==============================================  ===============
64 x 3,072      one row of 48 fakeregfile_64x64, gated read     slot at m = 16
64 x 96         two fakeregfile_64x64                           receive delay
                                                                at m = 4
256 x 768       two rows of 12 fakeregfile_128x64               slot at m = 8
32 x 1,536      one row of 24 fakeregfile_128x64, quarter used  receive delay
                                                                at m = 16
4,096 x 48      32 rows of one fakeregfile_128x64, padded       slot at m = 2
==============  ==============================================  ===============

Each RAM is filled once and then gets random writes and reads for about
12,000 cycles, in runs of 256 cycles at 100, 50 and 10% reads, with no read
of the address written in the same cycle. Inputs change at the clock edge,
as they would from a register, which is the order that a gated read clock
can get wrong in simulation. Read data is checked against a reference array
in every cycle after the first read, two cycles after its request and held
until the next one. For the 48-macro row, the reads that the first and last
macro take (read clock edges with the read enable high) must equal the
reads requested, so a read clock left running fails the test even though
the data stays right. ``ram_macros_4state`` runs it in Icarus with the
macro models of ``dv/models``. A Verilator run of the same testbench passed
too, but it is not in the list, because the runner keys a build by its top
and defines only, so the two would share one build folder.

A test that fails and is listed in the known issues stays in its list with
the word ``known_failure`` at the end of its line. The runner builds and runs
it as usual, reports it as ``KNOWN FAILURE`` with its seed and log, lists it
again before the totals and counts it apart (``90 passed, 0 failed, 1 known
failure``), and the run does not fail for it. A mismatch, an assertion, a
crash, a build error and the testbench's cycle watchdog all count as its
failure. A wall-clock time-out decides nothing, so it fails the run as it
would for any test. A marked test that passes is reported as ``UNEXPECTED
PASS`` and fails the run, so the mark is removed together with the bug.
``make coverage`` leaves a known failure out of its figures and fails on an
unexpected pass. A marked test cannot judge a planted fault, because it fails
without one, so no mutant row may name it.

A test takes ``+frames=N`` to change its number of frames, ``+max_limit=N``
to raise the largest random iteration limit (3 by default, to keep MPAR=2
runs short) and ``+max_cycles=N`` to move its watchdog. ``+adapt_pct=N``
sets ADAPT in N percent of the randomly drawn profiles (0 by default). For debugging,
``+max_errors=N`` prints up to N mismatches before the test stops. The test
still fails.

The runner starts the simulations of a model as soon as that model is built,
longest first by the durations of the previous run, so the last builds
overlap the first tests. Every model is compiled with the evaluation code at
-O1 and the run-once code at -O0 (see the comment in ``dv/run_tests.py``).
Verilator's long evaluation functions are split at 1,000 statements, which
takes about a third off gcc's time on the large models. When ccache is
installed (``.ci/run`` installs it), every compile goes through it with the
cache in ``build/ccache``, so the Verilator runtime library is compiled once
for each set of compile flags and not once for each model.

With ``PRUNE=1`` (``--prune``) the runner deletes everything in a model's
folder but the executable and its build log once the model is linked. CI and
the mutant copies use it. In the two-core clean-clone CI run the models of
``make test SEED=11`` took 447 MB of ``build/sim`` this way, where an
eight-core run without it had left 9.5 GB. The next build of a pruned folder
compiles every file again, from ccache where the objects are there. A build
or run that raises an exception in the runner itself is reported, and each
test left without a result counts as failed.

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
  neither count. This covers the generate branches of sizes that no test
  uses.
* The ``EKT_ASAP7_MACROS`` branch of the RAM wrapper is compiled by
  ``top_rand_profiles_macros``, which runs ``top_rand_profiles`` at NENG=1
  and MPAR=8 with the define set (``+define+EKT_ASAP7_MACROS`` in the test
  list) and our model of the macro in ``dv/models``. Each frame store slot
  is then two rows of twelve ``fakeregfile_128x64`` macros and each band
  delay one row, and the branch's lines count like any other. ``ram_macros_4state``
  compiles the other tilings, the gated read clock included. Other top-level
  sizes simulate the flop branch only. ``make lint`` also lints the default
  size and NENG = 4, MPAR = 16 with the define.

The target is 90% of lines and 90% of branches, every scoreboard cover point
of the table above hit in some top-level test, every cover property of the
bound checkers hit, those above in each of their named tests, and every
data register of the encoder within its load bound in every test that
contains the encoder. No line is excluded today. An exclusion would be
listed in ``scripts/coverage.py`` with its reason.

Lint, elaboration and planted faults
------------------------------------

``make lint`` runs Verilator -Wall and slang on ten builds, given as NENG,
MPAR and LLR_WIDTH: 4 8 5, 1 2 5, 2 4 4, 3 8 6, 1 8 4, 4 2 6, 1 16 5 and
2 16 6, and 4 8 5 and 4 16 5 again with ``EKT_ASAP7_MACROS`` defined and both
macro models added. Any warning fails it, so every waiver is a ``lint_off``
comment in the RTL. ``make elab`` reads the default size and one engine at
MPAR = 16 into Yosys and fails on a latch outside
``ekt_clock_gate``, on a clock gate without its latch, and on anything that
Yosys's ``check`` reports (combinational loops, undriven and multiply driven
nets).

``make mutants`` runs the rows of ``dv/mutants/mutants.tsv`` that have
joined CI. Each row is a one-line fault that ``scripts/mutants.py`` applies
to a copy of the RTL, and its named test must then fail by a mismatch, an
assertion or its cycle watchdog. A build error or a wall-clock time-out is
not a kill. A row whose test is ``eqy`` must instead be proved equivalent to
the original by eqy, one whose test is ``sby`` by its own SymbiYosys script,
and a waived row carries its reason in the table. The script finds each
row's line by its old text, nearest to the recorded line number, so rows
survive edits above them.

Before the simulated rows, the script builds and runs their tests on an
unmodified copy of the tree. A row is judged only if its test passes there,
and otherwise it fails the run. Every copy is built with ``--incremental``,
which keeps Verilator's large evaluation files apart and names the sources
relative to the model folder, so the copies generate the same C++ text
except where the fault is. The unmodified copy fills the compiler cache,
and a row then compiles only the one or two files that its fault changes.
A fault that changes the model's header recompiles every file that
includes it. The eqy and sby rows start first, beside the unmodified copy,
because the eqy proofs take minutes each. The run prints how many rows were
killed, proved and waived, and fails if any row is none of these or more
than two are waived.

The table has changed in these ways since its first draw of 30 rows. Rows
16, 19 and 39 did not build and left, and rows 31, 32 and 41 were drawn in
their place. When the engine was split into its stage units, eight rows
left because their lines had gone: rows 8, 11, 13, 20, 23 and 30, which
their tests had killed, and rows 12 and 28, which had survived (row 12 was
by then proved equivalent by eqy and row 28 waived as unobservable). The two
survivors are back as rows 46 and 47 with their faults unchanged, on the
lines of ``ekt_stage_follower`` that now do the same jobs. Row 12 had
carried the band's skip mask through the read latency, which the band's
steering payload does now (row 46), and row 28 had set the reset value of
the emit word counter (row 47). The four encoder rows were first numbered
33 to 36, which the engine rows drawn on another branch also used, and they
became rows 42 to 45. No fault has been rewritten. Rows 5, 27 and 31 moved
to tests written to kill them, rows 7, 22 and 24 moved from their tests to
eqy proofs, and row 41 moved from its test to eqy and then to a four-state
test.

Rows 41 and 46 read the element after the last of a two-entry pipe.
Verilator, and the netlist that Yosys makes for eqy, both read the first
element there, so to them each fault is the unmodified design, and eqy had
passed row 41 on that reading. slang refuses row 46 outright. The language
makes the read X, and the four-state tests ``rprime_4state`` and
``follower_4state`` kill rows 41 and 46 on it.

Row 47 moves the word counter of the stage follower to all ones in reset.
The counter holds while the stage is idle and is loaded with zero by the
next band, and ``first`` and ``last`` are gated by the active flag, so no
test can see the fault. Its own eqy script (``dv/mutants/eqy/87.eqy`` now)
places the three units that hold a follower (``ekt_emit_feed``,
``ekt_receive_feed`` and ``ekt_write_back``) side by side at MPAR = 2, with
the two counters and the logic that only they drive left unmatched, so eqy
must show that every other register and every output of the three units
agrees. The three partitions that hold a counter are proved by PDR from the
initial state, because only a whole band walk relates the two counters, and
the others by induction. The same script fails on a real fault, such as an
active flag that resets to one or a band that ends a word early.

When the band schedule at MPAR = 16 sized the follower's word counter
in READ_W bits, the text of row 47's line changed and the row no longer
applied, so it left the table. Its fault is back unchanged as row 87 on
the new line, with the same eqy script, and eqy proves it equivalent.

Row 65 swapped a sign in the sample index of the emit feed's lane mux. When
that mux was rewritten to select from R' regrouped by slot, because
indexing the whole word took Yosys out of memory at MPAR = 16, the row's
line went and the row left the table. Its fault is back as row 93, the same
sign swap in the sample index of the regrouping, with the same test.

Rows 48 to 53 were drawn with ``scripts/mutants.py draw --count 6 --since
fbc768c``, which draws only on the RTL lines that the soft output stream
added or changed, and committed before any of them ran. Three are in
control (the hard TVALID, the queue pop and the frame event) and three in
data (the padding of the read words, the soft byte's default and the D bit
of a sample). Rows 48, 49, 50 and 53 are killed by ``top_rand_profiles``,
whose random profiles export about half of their frames, and row 52 by
``top_soft_mixed``. Row 51 widens the slice that copies the read words into
their zero-padded vector by two bits, which only writes zeros over the
padding, so no test can see it. Its own eqy script
(``dv/mutants/eqy/51.eqy``) proves egress equivalent at NENG = 2, MPAR = 2,
where the wider slice stays inside the vector. The proof splits into about
9,000 partitions, mostly the soft band buffer's flops, and took 25 minutes
one partition at a time, so the script runs three at once.

The soft output stream also rewrote the line of row 25, which pushed the
flush beat of a frame with TLAST set (``push_data = {status, 1'b1,
acc_reg}``). Egress now forms every push from one set of flags, and a flush
push sets TLAST through ``acc_clear``. Row 25 found its line gone in the
first CI run after the change and left the table, and its fault came back
as row 54 on the ``acc_clear`` line, where ``flush_push && pack_last``
likewise keeps the flush push from ending the frame.

The adaptive coefficient removed the line of row 15, which read the band's
alpha out of the descriptor in the sequencer. Alpha is now read by
``ekt_alpha_adapt`` at each continue decision, so row 15 left the table and
its fault (``DS_PROFILE_LSB-PF_ALPHA_LSB``) came back as row 55 on the line
of ``dec_alpha``. Rows 56 to 61 were then drawn with ``scripts/mutants.py
draw --count 6 --since`` on the lines that the feature added or changed, and
the table was committed before any of them ran. The tests of rows on the
new unit's lines are ``eng_adapt_random_profiles_m8``, which decodes
adaptive profiles against the model and checks A of every half-iteration.
Rows 55, 56, 58, 59 and 60 are killed by their tests. Row 57 loads the
held result registers at every take or result rather than only when the
two meet, and they are read only in the cycle after both met, when both
versions loaded them alike. Its own eqy script (``dv/mutants/eqy/57.eqy``)
leaves the held registers unmatched and proves the coefficient registers
by PDR from their initial state and the rest by induction. The same script
fails on a copy that loads them only at a take without a result. Row 61
leaves a context's active flag set after its stop. No test can kill it, and
it is proved equivalent with SymbiYosys instead, as described below.

The three-dimensional code rewrote the lines of rows 7, 33, 35, 36 and 41,
so those rows left the table and their faults came back as rows 62 to 66 on
the lines that now do the same jobs: the reset of emit's last-word flags,
the sequencer's last-band compare, the follower's last-word compare, the
emit feed's pick of a lane's word and the R' stage's read-word pipe. Rows
67 to 74 were then drawn with ``scripts/mutants.py draw --count 8 --since``
on the RTL lines that the decoder's 3D code added or changed, and rows 75 to
78 with ``--count 4 --unit encoder`` on the encoder's, and the table was
committed before any of them ran. Rows whose line serves 3D bands only name
a 3D test (``eng_cube_m8``, ``top_3d_max_shorten`` or ``enc_cube``). Every
new row but two is killed by its test. Row 74 narrows the slice that feeds
the GF(2^5) position table of the word check to the table's own five bits,
which the port truncates anyway. Its own eqy script
(``dv/mutants/eqy/74.eqy``) reads the word check with the tables it
instantiates and proves it equivalent, and the same script fails on a copy
that shifts the slice by one position. Row 67 resets iteration control's
decision pass number to all ones, which no test can see, and it is proved
equivalent with SymbiYosys as described below. Row 47's eqy script now also
leaves the write-back's new line view and address unit unmatched, and it
passes again.

Both soft extractors now share one soft band buffer
(``ekt_egress_soft_buffer``), and egress forms the first and last
information rows of each half once for both extractors. The line of row 52,
the soft byte's default, moved into the shared buffer unchanged, so the row
now names that file and is killed by ``top_soft_mixed`` as before. The line
of row 79 in ``ekt_egress_wide`` is gone, so row 79 left the table and its
fault (``!=`` for ``==`` in the compare with the last information band) is
back as row 88 on the line of ``half_last_row`` in ``ekt_egress``, which
now serves every m. ``egress_rand_m16`` kills it. The other egress rows
whose lines only moved carry their new line numbers. ``mutants.py run --all
--jobs 2 --ids 3,14,48,49,50,51,52,53,54,82,88`` gave 10 rows killed and
row 51 proved equivalent by its eqy script, which now reads the shared
buffer too.

Rows 61 and 67 need a proof from reset, which eqy does not give, because
its partitions start from any state. Each has its own SymbiYosys script
(``dv/mutants/sby/ROW.sby``), and ``scripts/mutants.py`` runs a row whose
test is ``sby`` through that script. The two RTL folders take the place of
``@GOLD@`` and ``@GATE@``, and the row's own folder the place of
``@WORK@``. Anything but a PASS fails the row. The script reads a miter
that places the original unit and the changed copy side by side on the
same inputs. The copy's files are included inside a wrapper module, so
their module names stay apart from the original's. Both copies start with
one reset cycle and equal power-up state, and k-induction of depth 2 with
bitwuzla proves that their ports agree in every cycle.

The miter is not kept in the repository. Before each proof,
``scripts/sby_miter.py`` reads the unit named in the script's ``[miter]``
section into Yosys at the parameters given there, flattens it, and writes
the miter into the row's folder from the ports and registers it finds.
The runner then hands sby the script without that section, so a port or
register added to the unit is in the next proof with no edit. A helper
assertion states that every register of the two copies is equal (every
element, for an array), except the registers that the section lists as
``unmatched``. Every output port is compared, except an unmatched one.
Both proofs run at the default size, MPAR = 8 and LLR_WIDTH = 5.

Only a small rules file for each row is written by hand
(``ekt_alpha_adapt_rules.svh`` and ``ekt_iteration_control_rules.svh``),
and the miter includes it at its end. It holds the assumptions about the
unit's neighbours and the assertions that relate the unmatched registers
and ports. The generator stops, and the row fails with its message, when
an unmatched name is not in the unit, when a register has no name that a
hierarchical reference can reach, or when the unit lacks ``clk`` or
``rst_n``.

The generator was tried on copies of the two units. For row 61 an input
(``spare_in``) and an output (``spare_out``) behind a new register were
added to both copies, and for row 67 an output (``dec_spare``) behind a
new register that toggles with each flag word. Each copy also carried the
row's own fault. A second run of each put a fault into the copy's new
register.

========================================  ================================
run                                       result
========================================  ================================
``mutants.py run --ids 61,67 --jobs 1``   both equivalent (sby), 34 s
row 61, ports and register added          PASS, all three compared
the same, copy inverts the new input      FAIL at step 1
row 67, port and register added           PASS, both compared
the same, copy resets the register to 1   FAIL at step 1
row 61, unknown unmatched name            row fails before sby runs
========================================  ================================

The miter of row 61 compares the same registers as the hand-written miter
it replaced, and also the loop variable ``c``, which Yosys keeps as a
register. The miter of row 67 compares the same registers as before. Row 61
now compares the context, sequence number, pass and value of
``coef_update`` in every cycle rather than only while ``coef_update`` is
set, and row 67 compares its ports from the reset cycle on rather than from
the cycle after it.

Row 61 changes the flag that is read by two
guards, the continue decision and the check that a result still belongs to
its context. Neither can see a stopped context. A decision always names a
context that holds a frame, and a result leaves at most 16 cycles after its
continue decision, long before that context's next decision. The proof
assumes three rules of the engine, which the bound checker
``ekt_decision_checker`` asserts in simulation with the same spacing of 17
cycles:

==============================================  ==========================================
rule                                            why the engine keeps it
==============================================  ==========================================
a take names a context that holds no frame      the sequencer takes into the first context
                                                whose active flag is clear in its
                                                registers, so never into a context that
                                                stops in the same cycle
a decision names a context that holds a frame   iteration control decides after the last
                                                band of a pass, which the sequencer issues
                                                only for an active context (a helper
                                                invariant of the ``exit_bound`` proof)
two decisions are at least 17 cycles apart      a pass has at least 16 bands, which start
                                                at least 16 cycles apart, so decisions
                                                are at least 244 cycles apart at m = 8
==============================================  ==========================================

The first two rules also hold in the first cycle of a reset, when a
decision loaded just before it can still arrive. With the checker bound,
``eng_adapt_random_profiles_m8``, ``eng_adapt_reset_m8``,
``eng_reset_take_m8``, ``eng_cube_adapt_m8``,
``eng_adapt_take_collision_m8``, ``top_adapt_reset_m8``,
``top_3d_mixed_m8`` and ``top_rand_resets_m8`` passed at seed 1. A copy of
the checker with a spacing of 300 fails ``eng_adapt_random_profiles_m8`` at
a decision 282 cycles after the one before. The helper assertions add
that the two flags differ only for a context whose frame has stopped, and
that each stage of the decision pipeline (the wait, snapshot, products,
estimate, the divider's count and the held result) belongs to a context
that holds its frame and is exactly as old as its stage. The active flags
are the one unmatched register. The proof took 15 seconds in sby. A cover
run at depth 40, made with the earlier hand-written miter and the same
rules, reached states in which the two flags differ while a table result, a
division result and a ``coef_update`` of the other context are under way,
so the rules leave those cases open. On a copy whose take clears the flag,
the induction step fails on the helper assertion that the copy's flags
cover every context that holds a frame, so the row fails. A bounded run of
depth 24 on that copy, with the helper assertions taken out, finds
``coef``, ``coef_update`` and ``coef_update_value`` apart at step 4.

Row 67 changes the reset value of the pass number that comes with each
decision. The sequencer reads it only inside ``if (dec_valid)``, and the
adaptive unit only through its continue decision. The proof needs no rule
of the engine. It shows that every other port agrees in every cycle, that
``dec_valid`` stays low from a reset to the first load of the number, and
that the two numbers agree from that load on. The number
(``dec_half_reg``) and its port ``dec_half`` are unmatched, and the rules
file holds the last two checks. The helper assertion compares every other
register of the two copies, the word checks' included. The script reads
the RTL with ``--no-proc`` and runs ``proc -norom``, so that the position
tables stay logic, because a table turned into a memory would be free
state in the induction step. The generator reads the unit the same way.
The proof took 22 seconds in sby, and it fails in the base case at step 1
on a copy whose ``dec_valid`` resets to one.

Results
-------

A clean-clone run of ``.ci/run`` with an empty HOME, made at the current
code on an 8-core machine that nothing else used but editing, passed in
33.7 minutes.

=====================================  ===================================================
target                                 result
=====================================  ===================================================
``make lint``                          seven builds clean in Verilator and slang (80 s)
``make elab``                          default size clean (91 s)
``make galois``                        59,939 passed, 0 failed (51 s)
``make test SEED=11``                  249 of 249 passed (923 s)
``make power SEED=3``                  duty 37.7%, every check passed, 47.3% with
                                       ADAPT set and 44.8% for 3D frames (no target)
                                       (74 s)
``make coverage``                      lines 3,558 of 3,635 (97.9%), branches 2,072 of
                                       2,103 (98.5%), scoreboard cover points 163 of 163,
                                       cover properties 75 of 75, encoder register loads
                                       within their bound in every test (14 s)
``make formal``                        7 of 7 PASS, egress_drain at MPAR = 2 and 4
                                       (201 s)
``make mutants``                       60 rows (585 s): 50 killed by their test, 8 proved
                                       equivalent (rows 22, 24, 47, 51, 57 and 74 by eqy,
                                       rows 61 and 67 by SymbiYosys), 2 waived (rows 18
                                       and 38, each a loop that hangs the simulator
                                       inside one evaluation)
=====================================  ===================================================

The cover properties count each name once and each test that a name is
required of once more (62 names, 13 required hits).

The six lines and four branch arms of the ``EKT_ASAP7_MACROS`` branch are in
the counts, and all of them were hit by ``top_rand_profiles_macros``.

Before the exact ``irq`` and STATUS checks described below, every test of the
top-level list, 62 tests at their listed builds (twelve parameter sets), also
passed at seeds 1 to 10 without coverage, 620 runs in all. One seed ran at a
time on one build folder, with four jobs (``python3 dv/run_tests.py --area top
--seed 1 --jobs 4``, then seeds 2 to 10). No run showed a scoreboard
mismatch, an assertion, a missed cover point, a watchdog or a time-out. The
ten seeds took 17 minutes of wall time, 5 of them for the first seed with its
builds. Seed 11 is CI's own run above. The tests that print figures gave
these over the ten seeds.

=========================  ========================================================
test                       seeds 1 to 10
=========================  ========================================================
``top_late_halves``        449 to 2,369 candidate frames a seed for its 13 stops
``top_exit_bound``         smallest margin to the exit bound 4,793 cycles (seed 3)
``top_exit_bound_m8``      smallest margin to the exit bound 546 cycles (seed 2)
``top_status_e4``          14 to 28 engine choices checked a seed, 1 to 10 of them
                           where the round robin passed over a lower tied engine
``top_status_e3``          13 to 19 engine choices checked, 3 to 6 past a lower
                           tied engine
``top_status_m8``          11 to 16 engine choices checked, 2 to 5 past a lower
                           tied engine
``top_rand_resets``        8 to 24 of the 30 accepted frames delivered (8 at seed 2)
``top_enc_throughput``     mean and worst interval between TLAST beats of the
                           largest frames 512 cycles at every seed, against the
                           limit of 516, so no idle cycle between them
=========================  ========================================================

Once ``irq`` and STATUS bits 8 and 9 were checked in their exact cycle and
``top_regs`` had its back-to-back STATUS reads, every test of the top-level
list passed again at seeds 1 to 10 at its listed build without coverage, 620
runs (``python3 dv/run_tests.py --area top --seed 1 --jobs 2`` and so on).
The list passed seeds 1 to 10 once more after the ENGINE_EN rule of the
previous section was added. The check of ``irq`` during reset and the engine
bits' lag at a first beat that directly follows a TLAST beat passed seeds 1
to 10 on a copy of the scoreboard without that rule, and with it they ran
at seed 11 only, in CI.

Three faults were then planted in copies of the RTL that were not kept, each
delaying one port of the register block by a register, and every top-level
test was run against each at seed 1. With the scoreboard and tests as they
were before, ``top_regs``, ``top_status_e4``, ``top_rand_profiles`` and
``top_lenerr_stall`` had passed with all three.

=========================  ================================================================
delayed by one cycle       tests that failed, and the first error of one of them
=========================  ================================================================
``irq``                    25 of 62, every test that enables an interrupt. ``top_regs``:
                           irq: expected 1, got 0 (IRQ_STATUS 001, IRQ_ENABLE 111)
STATUS bit 8               8 of 62: ``top_regs``, ``top_status_e3``, ``top_status_e4``,
                           ``top_status_m8``, ``top_mask_in_flight`` and its ``_m8``,
                           ``top_first_cycle_m8`` and ``top_apb_reset_hold_m4``.
                           ``top_status_e4``: STATUS 0x00000000: bit 8 0, expected 1 (input
                           frame open, 1 beats accepted)
STATUS bit 9               4 of 62: ``top_regs``, ``top_mask_in_flight`` and its ``_m8``,
                           and ``top_status_m8``. ``top_regs``: STATUS 0x00000200: bit 9 set
                           with no frame left to deliver (8 delivered)
=========================  ================================================================

The load bound of the encoder's data registers came after these runs. With
it, the encoder tests passed at seed 11 with coverage and at seeds 1 to 3
without, and every test of the top-level list and ``perf_throughput`` passed
at seed 11 with coverage, one build at a time (``python3 dv/run_tests.py
--area encoder --seed 11 --coverage``, then ``python3 scripts/coverage.py
--enables``, and so on). No test that contains the encoder broke the bound.
``make coverage`` itself, which runs the whole list on one build folder, was
not rerun at that point. The results table above comes from a later run. Four faults were then planted in copies of the RTL that were not
kept, and the encoder tests were run against each at seed 11, with the
checker as it was before and with the bound.

.. list-table::
   :header-rows: 1
   :widths: 32 16 52

   * - planted fault
     - before
     - with the load bound
   * - ``row_reg`` loaded whenever the pipeline advances
     - 8 of 8 passed
     - bound broken in all 8 tests. ``enc_rand``: row_reg of
       tb_encoder.dut loaded in 97212 cycles, its stage took a value in
       73503 and reset lasted 9
   * - coded stage loaded whenever the pipeline advances
     - 8 of 8 passed
     - bound broken in all 8 tests. ``enc_rand``: coded_row_reg loaded in
       97212 cycles, its stage took a value in 26584
   * - snapshot checks also shifted on the last parity pop
     - 8 of 8 passed
     - bound broken in all 8 tests. ``enc_rand``: snap_check_reg loaded in
       4996 cycles, its stage took a value in 4696
   * - output data loaded whenever the output register is free
     - 8 of 8 failed
     - 8 of 8 failed as before. ``enc_rand``: a_output_hold failed at 31
       ns, so the value check already catches it

The first three write back values that are held or dead, so the scoreboard
and the hold assertions pass. The coded and row faults reload the row that
the stage before still holds, and the snapshot fault shifts checks that are
never read again before the next frame's load.

Since the soft output stream was added, about half of the random profiles
export, and these tests passed at seeds 1 to 3 at their listed builds
without coverage (``python3 dv/run_tests.py --seed 1 --jobs 2 --test
top_smoke --test top_rand_profiles`` and so on, then seeds 2 and 3). The
table gives the frames delivered in each run and how many of them left on
``m_soft_axis``. ``top_smoke``, ``top_backpressure``, ``top_reset`` and
``top_regs`` use fixed profiles with EXPORT clear and passed at all three
seeds as before.

==========================  ============  ============  ============
test                        seed 1        seed 2        seed 3
==========================  ============  ============  ============
``top_rand_profiles``       31, 10 soft   31, 18 soft   31, 19 soft
``top_rand_profiles_m8``    61, 21 soft   61, 52 soft   61, 24 soft
``top_rand_profiles_q4``    31, 9 soft    31, 18 soft   31, 19 soft
``top_rand_profiles_q6``    31, 9 soft    31, 18 soft   31, 19 soft
``top_rand_resets``         7, 1 soft     10, 1 soft    16, 2 soft
``top_soft_mixed``          32, 22 soft   32, 20 soft   32, 23 soft
``top_soft_mixed_m8``       56, 35 soft   56, 34 soft   56, 33 soft
==========================  ============  ============  ============

Every exported frame matched the model in every byte, and no run showed a
stream, order, TUSER or counter mismatch. The 21 tests that use the changed
hold and step helpers or random profiles (``top_first_cycle``,
``top_commit_in_flight``, ``top_lenerr_stall``, ``top_mask_in_flight``,
``top_dual_resets``, ``top_status_e3``, ``top_exit_bound``,
``top_enc_random``, ``top_enc_loopback``, ``top_reorder``,
``top_commit_first_beat``, ``top_limit_one``, ``top_length_errors``,
``top_max_shorten``, ``top_engine_mask``, ``top_late_halves``,
``top_apb_reset_hold``, ``top_gates_open``, ``top_skip_small_alpha``,
``top_enc_reset`` and ``top_enc_commit_first_beat``) passed at seed 1. The
rest of the list, the other seeds and ``make coverage`` were not run for the
soft stream.

These runs were made with a copy of ``ekt_top_checker`` in which
``a_drain_time`` and ``a_take_after_last`` count a TLAST beat accepted on
either stream, made before the committed checker did so. The full list ran
again with the committed checker in the seed-11 run of ``make test`` (see
the CI section).

To see the soft checks fire, two faults were planted in copies that were
not kept, and ``top_soft_mixed_m8`` was run at seed 1. With the model's
R'_out taken as R alone, it failed at the first exported beat with "position
0 (row 37, column 20) expected 0xca (D 1 SIGN 1 MAG 10), got 0xd6 (D 1 SIGN
1 MAG 22), 32 of 32 bytes differ". With the stream of frame 2 flipped in the
scoreboard, it failed as soon as that frame's first beat was offered on
``m_soft_axis``.

The runs below were made before the top-level testbench drew its profile and
frame choices with ``randomize()``, so they used other random streams than
the tests use today. Their top-level runs at seeds 1 to 10 at the listed
builds were repeated above, and the rest, with the register block's own
test, were not repeated since.

``top_exit_bound`` and ``top_exit_bound_m8`` also passed at seed 12 at their
listed builds (``make test TEST=top_exit_bound SEED=12 COVERAGE=0``).

``csr_saturation`` and ``csr_saturation_e4`` also passed at seeds 1 to 30
(``python3 dv/run_tests.py --area csr --seed 1`` and so on).

The five tests of requests in flight at MPAR=2 (``top_first_cycle`` to
``top_lenerr_stall``) also passed at seeds 12 to 15 (``make test
TEST=top_first_cycle SEED=12`` and so on).

``top_rand_resets``, ``top_rand_resets_m8`` and ``top_rand_resets_e4``
passed at seeds 12 to 40 at their listed builds, and ``top_rand_resets`` also
at seeds 1, 4, 9 and 14 at NENG=2 with MPAR=4. In the earlier runs at seeds
5, 6, 7, 10 and 39 of ``top_rand_resets`` the resets were counted, and every
one of them was followed by a first beat and an APB setup phase in its first
cycle. ``top_lenerr_stall``, ``top_lenerr_stall_m8`` and
``top_lenerr_stall_e2`` passed at seeds 12 to 20 at their listed builds
(``python3 dv/run_tests.py --test top_rand_resets --seed 12`` and so on).

An earlier seed sweep ran every top-level random, reset and
backpressure test at seeds 1 to 40 (11 left out) at its listed build and
at seeds 1 to 20 at NENG=1 with MPAR=2 and at NENG=2 with MPAR=4, the other
top-level tests at seeds 1 to 20 and the encoder tests at seeds 1 to 10,
1,898 runs in all (``python3 dv/run_tests.py --test top_reset --seed 12 -p
NENG=2 -p MPAR=4`` and so on). No run showed a scoreboard mismatch, an
assertion, a watchdog or a time-out. The 24 failures were cover points
that the tests left to chance. Those of ``top_rand_resets`` and
``top_lenerr_stall`` led to the changes above. ``top_gates_open_m8`` missed
``apb_write_error`` at seed 4, which the final bad write now covers (it
passes there now), and
``top_enc_random`` missed ``enc_beat_engines_off`` at seed 15 at NENG=2
with MPAR=4, where every window with the engines off fell inside a stall of
the encoder output. That test now holds the output ready in its first
window and passes there. The sweep ran before the emit feed's
ring and the test changes above, and apart from its top-level runs at seeds 1
to 10 at the listed builds it was not repeated.

CI time
-------

These are the stage times that ``.ci/run`` printed in clean clones of main
with an empty HOME. The eight-core run with the sixteen-by-sixteen tile and
the encoder at MPAR = 16 (352 tests, 72 mutant rows) had the machine to
itself but for editing and two single-job unit test runs, and passed in 52
minutes 9 seconds with 15,001 s of user and 1,217 s of system time, so two
cores cannot run it in less than 135 minutes. Its table changed from row 65
to row 93 (see the mutant section) after the coverage stage, and nothing
else that it runs differs. The two-core run, pinned with ``taskset -c 0,1``
while other builds of at most two jobs used the other cores, ran before
the encoder's MPAR = 16 tests and the last tile changes, and was stopped in
the mutant stage after 23 of its 68 rows, 127 minutes after it started. The
3D code's runs had the machine to themselves but for editing.

=================================  ===================  ===================  ===================  ===================
stage                              two cores, 3D        eight cores, 3D      two cores, tile      eight cores, tile
                                   code (249 tests,     code (249 tests,     decoder (342         and encoder (352
                                   60 rows)             60 rows)             tests, 68 rows)      tests, 72 rows)
=================================  ===================  ===================  ===================  ===================
``make lint``                      88 s                 80 s                 189 s                236 s
``make elab``                      92 s                 91 s                 93 s                 84 s
``make galois``                    44 s                 51 s                 48 s                 50 s
``make test SEED=11`` (coverage)   3112 s               923 s                5311 s               1396 s
``make power SEED=3``              101 s                74 s                 105 s                80 s
``make coverage``                  15 s                 14 s                 19 s                 21 s
``make formal``                    175 s                201 s                203 s                202 s
``make mutants``                   1669 s               585 s                stopped after        1058 s
                                                                             about 1,650 s
=================================  ===================  ===================  ===================  ===================

The two-core test stage is about 10,600 CPU-seconds: 7,263 s of builds (58
coverage builds, the NENG = 4, MPAR = 16 top-level and throughput models
about 680 s each and the five register block builds about 200 s each) and
3,349 s of runs.

Most of the test time is gcc on the coverage-instrumented models, and the
runner keeps every core busy. A simulated mutant row compiles only the
files that its fault changes, so the six eqy and two sby proofs and the
builds of the unmodified copy take most of the mutant stage. Lint, elab and formal run
one job at a time and gain nothing from more cores.

Of the 77 lines that the two-core CI run missed, 52 are in the encoder's
constant functions (``rtl/include/ekt_enc_code.vh``), which run only at
elaboration and so are never counted as executed, 15 are in the register
block, one is in the frame store and nine are the default arms of the nine
generated GF tables. The 31 branch misses are 20 arms of the same constant
functions, the nine tables' default arms, and single arms in the algebraic
unit and the frame store. ``python3 scripts/coverage.py --files`` lists them
by file. They are counted as misses, not excluded.
