Known issues
============

This is the one list of failing tests, missed targets and features that are
not built yet, with the reason for each.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - egress requests not proved
     - The proofs show that egress takes only the DONE head and that no RAM
       port is driven by a unit that does not own its slot. That egress
       itself only ever requests reads and the free of the slot it drains is
       checked in simulation only (a_request_owned), because its induction
       needs invariants over the band buffer extraction that were not
       written. A wrong request would be dropped by the frame store.
   * - egress drain time not bounded
     - ``make formal`` proves that an idle egress takes a DONE head in the
       next cycle, but not how long egress takes to send the previous frame,
       so the wait of a DONE head behind a frame that is still leaving has no
       proved bound.
   * - parts of the exit bound argued, not proved
     - The exit_bound proof replaces the lanes by their schedule (the last
       band of a half-iteration written back 91 cycles after it starts at
       m = 8), which a_decision_time checks in simulation only. The 16P + 2 cycles a READY slot may wait for
       a context are argued from the proved per-frame bound and checked in
       simulation (a_exit_bound). The proofs run at one size each (NENG = 2,
       MPAR = 2 or 8, LLR_WIDTH = 4), and ingress is not in any proof.
   * - proofs read internal names
     - The helper invariants of the formal wrappers name registers inside
       ``ekt_sequencer``, ``ekt_egress`` and ``ekt_fifo``, so a change of
       those units needs the wrappers updated before ``make formal`` passes
       again.
   * - idle encoder toggling not checked
     - The encoder's data flops should load only when their stage advances,
       so that an idle encoder does not toggle. No test or power run
       measures this, so it is unverified.
   * - CI time above the aim on two cores
     - ``.ci/run`` took 30 minutes 51 seconds on an 8-core machine in a clean
       clone, which meets the aim of about half an hour, but it used 130
       CPU-minutes, so a 2-core machine would need over an hour against the
       aim of well inside one. Most of the cost is gcc on the
       coverage-instrumented models and the mutant rows, each of which
       compiles a whole testbench.
   * - most units not laid out
     - ``make pnr`` lists 18 units, and only ``ekt_emit``, ``ekt_algebraic``
       and ``ekt_select`` at MPAR = 8 have been laid out, at 49 to 59 minutes
       each on two cores. The other 15 units of the list
       have no measured routing, clock tree, wire delay or hold, and a full
       ``make pnr`` has never run.
   * - layout figures not from one clean run
     - ``ekt_emit`` was laid out before ``HOLD_SLACK_MARGIN`` was set, and
       its BC hold slack of +0.1 ps comes from that run. Both ``ekt_emit``
       and ``ekt_algebraic`` were timed by ``syn/pnr_sta.tcl`` run on its own
       after the flow, because the timing step of ``make pnr`` changed while
       they ran. The route log of ``ekt_algebraic`` was then overwritten by a
       later flow run that was stopped, so its zero DRC count rests on the
       router's empty violation report alone. Only ``ekt_select`` passed
       ``make pnr`` from start to end, and the other two have not been laid
       out again with the present configuration.
   * - parts of the design in no layout
     - ``ekt_top``, ``ekt_engine`` and ``ekt_lane`` are too large to lay out
       whole, so the lane clock gates and stage control, the logic of the
       engine and the top themselves (the order FIFO and the nets to every
       engine among them) and the encoder's row stage (about 9,300 cells,
       the encoder less its two parts) are in no layout. A unit's ports are
       constrained to 40% and 5% of the period, a budget that has not been
       checked against the assembled top.
   * - one RC corner in layout timing
     - The platform gives one OpenRCX rules file, so the WC and BC timing of
       a layout use the same extracted parasitics.
   * - ``make synth`` refused at MPAR = 8
     - The ingress band buffer is one array of 2 x MPAR rows of 128
       samples, 10,240 bits at MPAR = 8, and the flow refuses any memory over
       4,096 bits. Splitting each row into a RAM behind the RAM wrapper let
       the flow through, but it made ``top_rand_resets`` fail at seed 11 and
       was withdrawn. So the full size and one engine at MPAR = 8 cannot be
       synthesized from the current RTL.
   * - full-size synthesis not timed
     - With the band buffer split, a full-size run with the hierarchy kept
       was stopped when its mapping step had run 83 minutes at 3.8 GB, with
       131 modules mapped by abc one at a time and most lane modules still
       to go. A flat run had first stopped
       at the memory check after 18 minutes at 2.7 GB. One engine at
       MPAR = 8 (+257 ps) and NENG = 1, MPAR = 2 (+264 ps) met setup on that
       revision, and ``make timing UNIT=ekt_top PARAMS="NENG=4 MPAR=8 -D
       EKT_ASAP7_MACROS -b ekt_engine -b ekt_frame_store"`` shows +870 ps for
       ingress, egress and the register block at four engines, but none of
       these runs times the nets that fan out to all four engines.
   * - synthesis and gate-level figures not from the current RTL
     - The figures of the synthesis section of the performance chapter and
       the ``make gates`` results were measured with the band buffer split,
       before the encoder and the lane steering were merged, and have not
       been measured again since. The NENG = 1, MPAR = 8 figure was also
       mapped flat, before ``syn/config.mk`` kept the hierarchy. The reset
       test's list of checked outputs does not hold the encoder's
       ``s_enc_axis_tready``, ``m_enc_axis_tvalid``, ``m_enc_axis_tlast`` and
       ``m_enc_axis_tuser`` yet.
   * - gate-level test at one size and seed
     - ``make gates`` runs ``top_smoke`` only, at NENG = 1, MPAR = 2 and seed
       1. The Verilator run uses cells rebuilt from their Liberty functions,
       and only the Icarus run uses the ASAP7 cell models. The reset test
       holds every input at a known idle value.
   * - encoder snapshot guarded by an assertion
     - The column snapshot of the encoder is reloaded by a frame's last
       information row. It cannot be reloaded while the previous frame's
       parity rows still leave, because the row queue (4 rows) is shorter
       than the smallest frame (58 rows). ``ekt_encoder_checker`` asserts
       this, but no logic enforces it, so a row queue deeper than 57 rows
       would break it.
   * - engine take request in reset
     - The engine's request to take a READY slot is not gated by ``rst_n``.
       Every unit shares one reset, so the frame store is in reset in the
       same cycles and no slot moves, but an engine reset on its own would
       need the gate.
   * - oldest-READY rule reached only through the testbench
     - In normal operation a free context takes a slot in the cycle it
       becomes READY, so two READY slots are never offered together.
       ``eng_oldest_ready`` makes the case by showing the engine its READY
       slots as LOADING until all three are loaded, so the rule is checked on
       a slot view that the frame store itself never produces.
   * - cover point names kept twice
     - The scoreboard cover points that ``make coverage`` requires are listed
       in ``scripts/coverage.py`` and in the test plan of the verification
       chapter, and the two lists must be kept in step by hand.
