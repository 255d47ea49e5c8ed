Known issues
============

This is the one list of failing tests, missed targets and features that are
not built yet, with the reason for each. A failing test stays in its test list
with the ``known_failure`` mark (see the verification chapter), and no test
carries it today.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - egress drain time proved at small tiles only
     - The egress_drain proof closes at MPAR = 2 and 4, for square and 3D
       frames, where the reader never waits for the band buffer. At
       MPAR = 8 extraction sets the pace and its invariants were not
       written, so the 505-cycle bound rests on a_drain_time and the
       438-cycle 3D bound on a_cube_drain_time. Both judge only frames whose
       output stayed ready through the whole drain. Most random tests stall
       the output in every drain, so in a seed-11 run of the 51 top-level
       tests that the list then held only 13 judged any frame (see the
       verification chapter). Egress's own requests (reads and the free of
       the slot it took only) are likewise proved at MPAR = 2 and 4 only,
       and checked at every size by a_drain_reads and a_drain_free, which
       need no ready output. For exported frames the bound is proved over
       both streams at the same sizes. In simulation a_drain_time judges
       exported frames only in the three soft ``perf_throughput`` tests at
       MPAR = 8, where both streams are always ready. The top-level tests
       stall the soft stream during every drain, and ``top_exit_bound``
       keeps EXPORT clear.
   * - parts of the exit bound argued, not proved
     - The exit_bound proof replaces the lanes by their schedule (the last
       band of a half-iteration written back 91 cycles after it starts at
       m = 8), which a_decision_time checks in simulation only. The 16P + 2
       cycles a READY slot may wait for a context are argued from the proved
       per-frame bound and checked in simulation (a_exit_bound). Ingress is
       in no proof, so its part of the whole exit bound (I, from the TLAST
       beat to READY, with a bound of its own for 3D frames) is argued and
       checked by a_ingress_time, and a frame
       cut short by an early TLAST is not covered by I at all. The four
       control proofs run at small sizes, all at LLR_WIDTH = 4 (slot_owner
       at MPAR = 2, frame_order at MPAR = 2 with two engines, exit_bound at
       MPAR = 8 with one engine, egress_drain at MPAR = 2 and 4 with two engines).
       The exit_bound proof with 3D contexts runs at MPAR = 8 only, and the
       frame store checker treats an engine as mixed when any other slot
       held a 3D frame since the slot's last state change, which is looser
       than needed.
   * - proofs read internal names
     - The helper invariants of the formal wrappers name signals inside
       ``ekt_sequencer``, ``ekt_iteration_control``, ``ekt_frame_store``,
       ``ekt_egress`` and ``ekt_fifo``, so a change of those units needs the
       wrappers updated before ``make formal`` passes again. The egress_drain
       invariants also fix egress's cycle timing (reads from the second cycle
       after the take, the count 7 cycles after the last read), so a change
       of a pipeline stage there needs them rewritten as well. The 3D pin at
       words 2 and 3 of a band also fixes the extractor's rate of one row a
       cycle. Since the
       soft output stream, frame_order names about 30 registers inside
       egress, and both egress proofs cut the soft unit's beat output, so
       the soft bytes and the CORR field are in no proof. A beat of the next
       frame offered before the previous frame's TLAST beat on the same
       stream names no frame, so the proof would not see it. The scoreboard
       and the soft tests' own watch check it in simulation.
   * - encoder register loads bounded per test
     - The loads of the encoder's data registers are counted from each
       test's coverage data as a whole and bounded by ``make coverage``
       only (see the encoder unit testbench in the verification chapter).
       The bound names no cycle, and it allows one load per reset cycle, so
       extra loads up to that count pass (9 reset cycles in most encoder
       tests, 228 in ``enc_reset`` at seed 11). The control registers
       (valid bits, input state, offsets, counts and pointers) are outside
       the bound, so one loaded in more cycles than it needs is not caught.
       The bound finds each register by its name in ``scripts/coverage.py``,
       so renaming one fails ``make coverage`` until the list follows. No
       power run measures the encoder.
   * - frame interval judged on the mean
     - The seven square-code ``perf_throughput`` tests (three codes, hard and
       exported, and (128,106) adaptive)
       fail when the mean interval over 64 frames is above 560 cycles, and
       each measures 513.0 at seed 1. Single intervals vary with the phase
       of the four engines, and the longest ones there are 741 cycles for
       code 0 and 657 for code 1, on either stream (549 for code 2), so a
       reading of the target that bounds every single interval is not
       met.
   * - frame store misses WC setup by 0.9 ps
     - The one layout of ``ekt_frame_store`` (MPAR = 8) at the current RTL
       routes every net with no DRC violation and meets hold at both corners
       and setup at BC, but one endpoint misses WC setup by 0.9 ps: the path
       from the input ``ing_wr_en``, which keeps 40% of the cycle outside,
       through the write-enable fan-out to a macro's write data pin. At the
       RTL before the adaptive coefficient, whose only change here is the
       S_R field, it passed with +157.7 ps. A second attempt needs the machine to itself
       for 40 minutes (23.2 GB peak) and has not been made. It would take
       this input's budget from the full-size synthesis run, as the port
       budget rule does for the sequencer. The frame store's RTL at MPAR = 8
       has not changed since that layout.
       Egress with its soft path is laid out at MPAR = 2 only, because at
       MPAR = 4 it is 82,618 cells. With the cube path the encoder is 95,866
       cells and is laid out as its column, cube and output units. The
       full-size ``make synth`` run passes at +298 ps.
   * - select and receive stages laid out only inside the lane
     - A lane stage laid out on its own gets separate trees for ``clk`` and
       ``clk_gated``, which the flow does not balance, so paths from its few
       registers on ``clk`` into its gated registers need 140 to 165 ps of
       hold buffering (select stage). This stopped ``ekt_select`` (two
       attempts) and ``ekt_receive`` (one) at the buffer limit, so the list
       now lays these two stages out only inside the lane at MPAR = 4, where
       both trees hang from ``clk``. Their MPAR = 8 width is timed only by
       ``make synth``, without wires.
   * - unit port budgets not checked in both directions
     - The port budget rule takes a smaller budget where the assembled top
       needs less, and it is used for the sequencer's take path, the
       iteration control's skip magnitude and the register block's
       ``engine_busy`` only. The register block's figure comes from the
       sequencer synthesized alone, not from the assembled top. At other
       ports the logic of the next unit takes more than 40% of the cycle in
       the top (1,285 ps after the outputs of ``ekt_receive``), so a unit
       that passes its layout has not covered those paths with wires. The
       skew between units of the assembled top is not known either.
   * - parts of the design in no layout
     - The logic of ``ekt_engine`` and ``ekt_top`` themselves is in no
       layout: 6,207 cells in each engine outside its kept units (the lane
       feeds' muxes, the band ring, the busy and gate-enable logic) and 365
       cells in the top (the order FIFO and the engine choice fan-out), as
       counted in a full-size ``make synth`` run before the register
       block's last change, which is not in these parts. The encoder's own
       input, row queue and frame order logic (95,866 cells for the whole
       encoder at the flow's floorplan step, less 85,949 in its column,
       cube and output units) is in no layout either.
   * - ingress claim assertions partly exercised
     - a_claim_spacing and a_rec_push_free were never made to fire by a
       planted fault. While gear_busy holds the next first beat back, their
       cases cannot arise, and a fault that lifts gear_busy is caught first
       by a_beat_in_frame (see the verification chapter). a_claim_spacing
       also flags only a second claim of the same slot, not another slot
       picked from the stale choice. a_emit_f_exact takes the choice of
       competitor from the same wires as the design, so it checks the sign
       and width of F, not the choice. The convergence checker sees only the
       engine's reads and writes.
   * - CI over its time on two and on eight cores
     - A clean-clone run of ``.ci/run`` with an empty HOME, pinned to two
       cores with ``taskset -c 0,1`` while other builds of two jobs or less
       used the other cores, was made with the sixteen-by-sixteen decoder's
       tests but before the encoder's MPAR = 16 tests. Its test stage alone
       took 5,311 s (88.5 minutes), against 52 minutes before the tile, and
       the run had passed every stage up to the mutants when it was stopped
       after 23 of the 68 mutant rows, 127 minutes after it started. So a
       two-core run takes well over the 120-minute limit of a landing and
       the aim of 100 minutes. The eight-core run at the current code took
       52 minutes, over the half hour it should stay near, and its 16,218
       CPU-seconds alone put a two-core run at 135 minutes or more (see the
       verification chapter). The test stage is about
       10,600 CPU-seconds, two thirds of it gcc on 58 coverage builds (the
       NENG = 4, MPAR = 16 top-level and throughput models take 680 s each
       on one core, the five register block builds about 200 s each), and
       the mutant stage about 140 CPU-minutes. No test has been made cheaper
       yet.
   * - small testbench and model weaknesses
     - The power run checks skip counts as totals over each run, so a skip
       booked to the wrong pass or frame that keeps the totals is not
       caught. The encoder checker's order bound constants (57 rows and the
       three rows of the cube path) are written in two of its modules, and
       its count of rows the cube path holds leaves out the 96-bit bit
       buffer, which matters only for a cube queue far deeper than 8. The
       model keeps D after every pass for every frame, which only the DPI
       calls need and which costs time in ``make ber``.
   * - hand-written rules of the sby mutant proofs
     - The miters of rows 61 and 67 are written from their units' ports and
       registers before every proof, but each row's rules file and the
       ``unmatched`` names of its script are kept by hand. Row 61's helper
       assertions name the stages of the decision pipeline and the age of
       each in cycles after the decision. A renamed stage register stops the
       proof at elaboration, and a stage added to or moved in that pipeline
       fails the induction, until the rules are edited. A stale unmatched
       name fails the row with a message. An unmatched port is checked only
       by the rules. The proofs run at MPAR = 8 and LLR_WIDTH = 5 only.
   * - one RC corner in layout timing
     - The platform gives one OpenRCX rules file, so the WC and BC timing of
       a layout use the same extracted parasitics.
   * - gate-level test at one size and seed
     - ``make gates`` runs ``top_smoke`` and ``top_3d_pslverr`` only, at
       NENG = 1, MPAR = 2 and seed 1. The netlist thus decodes five square
       frames and one 3D frame, which stops after pass 4, so it runs a single
       Z pass. No exported or adaptive frame and no reset in traffic is
       simulated on it. The Verilator run uses cells rebuilt from their
       Liberty functions, and only the Icarus run uses the ASAP7 cell models.
       The reset test holds every input at a known idle value.
   * - RAM macro branch in one top-level build
     - ``top_rand_profiles_macros`` builds the ``EKT_ASAP7_MACROS`` branch of
       the RAM wrapper at NENG = 1 and MPAR = 8 only, with our own model of
       ``fakeregfile_128x64`` in place of the macro, and ``make lint`` lints
       it at the default size and at NENG = 4, MPAR = 16. The other tilings,
       the gated 48-macro row of MPAR = 16 among them, are simulated by the
       wrapper's own test (``ram_macros_4state``, in Icarus only), and
       at MPAR = 2 also by the netlist run of ``make gates``. No top-level
       test at MPAR = 16 builds the branch in CI. The mutant draw of
       ``scripts/mutants.py`` still leaves the branch's lines out.
   * - top_rand_resets delivers few frames at some seeds
     - Profile 7 keeps eight iterations with early termination off, so at
       MPAR = 2 a frame of it holds back every younger frame for 65,000
       cycles or more, longer than the usual time between two random
       resets. At seed 2 at the listed size 30 frames were accepted and
       only 8 delivered, the rest lost to resets. The test therefore asks
       only for a quarter of the frames that no reset lost.
   * - oldest-READY rule reached only through the testbench
     - In normal operation a free context takes a slot in the cycle it
       becomes READY, so two READY slots are never offered together.
       ``eng_oldest_ready`` makes the case by showing the engine its READY
       slots as LOADING until all three are loaded, so the rule is checked on
       a slot view that the frame store itself never produces.
   * - counter saturation tested at unit level only
     - ``csr_saturation`` loads the counter registers of ``ekt_csr`` near
       2^32 - 1 by hierarchical reference and checks that every counter and
       histogram bin stops there, but no top-level test comes near that
       count, so the saturation is not seen with the frame events and skip
       counts of real frames. The unit test drives skip increments of up to
       15 per engine where an engine gives at most MPAR, and it reads the
       counters only between events. It names the counter registers inside
       ``ekt_csr``, so renaming one breaks its build.
   * - STATUS and the engine choice seen in part
     - The scoreboard checks the engine bits of STATUS and the engine choice
       only where the ports fix them (see the verification chapter), and it
       allows an engine bit a cycle of lag at a frame's first output beat.
       No read can require an engine bit to be set. Bit 9 is not judged
       while frames wait to leave unless a later read shows the next one
       still decoding. A frame sent to an engine that already decodes one is
       never placed, so the choice among engines that all hold frames is not
       checked. The first frame after a reset is checked against the
       fewest-frames rule only, so a round robin that does not start at
       engine 0 is not caught.
   * - ENGINE_EN one cycle after a narrowing write
     - A first beat offered in the cycle after an ENGINE_EN write that
       narrows the mask is accepted a cycle later, which the interface
       chapter allows. So ``top_mask_in_flight`` reaches a first beat one
       cycle after the write only with widening writes, and the choice with
       the old mask at that cycle is seen only for them.
   * - cover point names kept twice
     - The scoreboard cover points that ``make coverage`` requires are listed
       in ``scripts/coverage.py`` and in the test plan of the verification
       chapter, and the two lists must be kept in step by hand.
   * - soft output stream tests, limits
     - Every soft byte is checked against the C model, and
       ``top_soft_zero_tail`` checks the bytes of frames with a zero alpha at
       their stop against the input samples without the model. The first
       frame after a reset is always hard in the soft tests, because EXPORT
       resets to 0. In ``top_soft_stall_last`` the next frame is taken to be
       decoded when the STATUS engine bits read clear, or after four
       half-iterations when a short decode falls between two reads. The
       random part of ``top_soft_export_commit`` leaves the stream of each
       frame to the scoreboard alone. The byte adders of the soft unit are
       held at zero during hard frames, but no power run measures egress.
   * - 3D frames leave in bursts
     - ``perf_throughput_3d`` measures a mean interval of 4,096.0 cycles
       against the 4,300 target, but the worst single interval is 27,133
       cycles. With identical frames the eight contexts of the four engines
       run in step, so frames finish in groups. A reading of the target that
       bounds every single interval is not met.
   * - single passes of the grid case, limits
     - ``eng_cube_grid`` compares the D of every write-back with the model's
       D after its pass, but V only after the last pass, because the model
       keeps no V per pass, and the RTL's pass flags only through FAIL and
       the convergence checker. The grid's own Z pass changes no D bit, so
       the rule for Z writes (rows 0 to r from the Z pass) is exercised by
       the noisy cube frames that follow, and the test fails at a seed whose
       noisy frames change no D bit in a Z pass. That never happened at
       seeds 1, 2 and 11.
   * - 3D ingress loses cycles at a few shortenings
     - At MPAR = 8 ingress takes one beat a cycle for 3D frames when a plane
       has at least 512 samples, except at 7 of the 148 shortenings, where it
       loses one or two cycles over two frames near a frame's end. A 3D frame
       occupies an engine for 16,384 cycles, so this has no effect on the
       frame interval.
   * - encoder queues deeper than needed
     - With the default row queue of 4 rows the encoder's frame order queue never holds more
       than two frames (see
       the encoder section of the design chapter), and its cube queue needs
       two entries to take a pair every cycle, but both are built with 8
       entries (``ORDER_DEPTH`` and ``CUBE_QUEUE_DEPTH``). Two entries each
       would save 456 flops. The encoder tests pass with two entries
       (the ``_d2`` tests), but the RTL was left as it was laid out and
       synthesized. The bound is argued by hand and asserted in simulation,
       and no proof covers it.
   * - encoder cube end compare before the frame's length is written
     - ``ekt_enc_cube`` writes a 3D frame's last beat index two cycles after
       the frame's first beat, and in those two cycles it already compares
       beat counts 1 and 2 with the index held before. That is the reset
       value (all ones) or the last 3D frame's index, which is 33 or more,
       so no legal frame ends early. The compare is right only because of
       those values, and a smaller 3D frame would need it held off until the
       index is written. This was found by reading the RTL for registers
       that control logic reads before a load or reset, which found no such
       read elsewhere, and no test aims at it.
   * - 3D duty from a short run, without a target
     - ``make power`` measures the cube's duty on 8 unshortened frames at one
       Eb/N0 and only at NENG = 1 and MPAR = 8 in CI, with ADAPT clear. The
       duty target of the specification is stated for the square code, so the
       3D duty (44.8% to 45.8% at seeds 1 to 3) has none. The C model's 3D
       prediction was compared with the testbench on 2 to 8 frames at MPAR
       = 2, 4 and 8, at seed 3 only below MPAR = 8.
   * - 3D BER point from a short sweep
     - The fixed-point crossing at 2.41 dB sits next to a point with no bit
       errors in 3,000 frames, so it is an upper bound. Near the waterfall
       many 3D frames are flagged FAIL with no bit errors (254 of 3,000 at
       2.50 dB), because the three-pass rule needs three quiet passes. The
       3D alpha and beta table was chosen from single Eb/N0 points.
   * - 3D tests at few seeds
     - The new 3D tests ran at seeds 1 and 11, and the engine's 3D tests at
       MPAR = 4 and 8 also at seeds 2 and 3. Every ``top_3d_*`` test,
       ``top_enc_cube`` and ``top_enc_cube_loopback`` also ran at seeds 2 to
       5 at their listed builds, 112 runs. All passed except
       ``top_3d_engine_mix_m8`` at seeds 2 and 5, which delivered all six
       frames as the model expected but never held an output beat for 2,000
       cycles, so its cover point output_stall_2000 was missed (the test
       now forces that stall). The 50 tests of the 3D code ran at seeds 6
       to 10 as well, with two failures that led to fixes (see the
       verification chapter). No other seed was run.
   * - clock-enable duty at MPAR = 16 over its target
     - ``make power SEED=3 MPAR=16`` measured a lane clock-enable duty of
       41.7% against the 40% target (37.7% at MPAR = 8 on the same frames,
       unchanged). Two changes brought it down from 44.3%. Replaying bands
       of at most eight words eight cycles late (see Late replay in the
       design chapter) lets a lane's receive gate run straight into its
       process gate and gave 41.8%. Scaling and saturating in one emit stage
       at m = 16 ends every decoded band a cycle earlier and gave 41.7%,
       because the reference run, which has the same shorter write-back
       latency, also got shorter (233,825 of 561,072 lane-cycles against
       236,323 of 565,184). A lone square band still keeps its lane enabled
       for 37 cycles while bands start every 8. A replay of the seed-3 gate
       trace with shorter band spans, done outside the repository, puts each
       cycle taken out of the receive, process and emit pipelines at about
       0.4 points, so the target needs about four cycles more. Steering
       cannot help, because every lane a band uses is open for the band's
       whole span, and lowest-lane steering already opens no more lanes in
       a cycle than the band with the most decoded words around it needs.
       The process-or-emit duty of the same run is 37.4%. Every gate of an
       idle engine was closed in the first idle cycle. The C model has no
       lane schedule for m = 16, so the run prints no prediction there, and
       the MPAR = 16 power run is not part of CI.
   * - linked timing of the full size at MPAR = 16 does not fit the machine
     - ``make synth NENG=4 MPAR=16`` synthesizes every part (9.2 million
       cells in all, at most 1.6 GB in Yosys), but OpenSTA passed 16.8 GB
       within 84 s of linking them and was stopped. At the 3.6 to 3.9 kB a
       cell of the smaller runs it would need 32 to 34 GB, so no setup
       slack at NENG = 4, MPAR = 16 exists and the target is not checked.
       At NENG = 1, MPAR = 16, which shares the engine and every part below
       it with NENG = 4, the linked timing runs (9.7 GB). Its first run
       missed by -281 ps behind one gate that drove the read enable of a
       slot's 48 macros. With the read clock of those macros gated by the
       read enable, ``make synth NENG=1 MPAR=16`` meets setup by +192 ps,
       the encoder at MPAR = 16 included (see the performance chapter). The
       worst path is now the write enable of the same 48 macros. The
       MPAR = 8 full-size run was not repeated with the present parts.
   * - shortened encoder frames at MPAR = 16 slower than their input
     - The encoder's row path and output gearbox take one row a cycle, so a
       shortened square frame needs about max(E_i + split beats, 128 - s_r)
       cycles (about 80 for the (128,106) code at s_r = s_c = 48, against 53
       input beats). No target covers shortened frames, and the unshortened
       intervals are not affected (see the encoder section of the design
       chapter).
   * - receive's second hold entry unused at MPAR = 16
     - The late replay of short bands at m = 16 makes receive end every band
       before the next one writes its list, so only one of its two hold
       entries (review finding E3) is ever held. The lane checker's
       ``a_hold_one_band`` asserts this in every test, in place of the cover
       of both entries, which no test could hit any more. The second entry
       of the list, band fields, bank and span is still built and could be
       removed.
   * - MPAR = 16 outside the proofs and the layouts
     - The proofs keep their sizes. The exit_bound proof allows one decision
       in flight, which holds only at m = 8 and below, so the exit bound at
       m = 16 rests on the engine and frame store checkers in simulation. The
       egress drain at m = 16 (242 cycles, 251 for 3D frames) rests on the
       egress sweeps and a_drain_time. No unit has been laid out at MPAR = 16,
       and the frame store's layout configuration fits only the m = 8 slots.
   * - length error of the model counted in 32-sample beats
     - The C model decides LENERR from the number of 32-sample beats. At
       MPAR = 16 the top-level scoreboard gives the model only the N samples
       of a frame whose TLAST comes on beat E, so that the model's rule
       matches E = ceil(N / 128). The model itself does not know the beat
       size.
   * - soft combining of retransmitted frames not built
     - The requirements list it as later work, and it has not been planned
       or started. No port, register or storage exists for the earlier soft
       values of a retransmitted frame.
