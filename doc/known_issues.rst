Known issues
============

This is the one list of failing tests, missed targets and features that are
not built yet, with the reason for each.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - lane clock-enable duty 41.4% against 40% (``make power SEED=3``)
     - A lone decoded band keeps its lane enabled for 63 cycles from its
       first receive word to its last emit output, and from half-iteration 3
       on most decoded bands stand alone. Two attempts were made: separate
       receive, process and emit gates with the skip threshold at 0 (42.6%),
       then a four-stage algebraic pipeline (41.4%).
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
       band of a half-iteration written back 93 cycles after it starts at
       m = 8), which a_decision_time checks in simulation only. The 16P + 2 cycles a READY slot may wait for
       a context are argued from the proved per-frame bound and checked in
       simulation (a_exit_bound). The proofs run at one size each (NENG = 2,
       MPAR = 2 or 8, LLR_WIDTH = 4), and ingress is not in any proof.
   * - proofs read internal names
     - The helper invariants of the formal wrappers name registers inside
       ``ekt_sequencer``, ``ekt_egress`` and ``ekt_fifo``, so a change of
       those units needs the wrappers updated before ``make formal`` passes
       again.
   * - coverage, synthesis and layout
     - ``make coverage``, ``make synth`` and ``make pnr`` are not written, so
       line and branch coverage, full-size synthesis, layout and the
       gate-level test were not run. Unit timing is an estimate without wire
       load (``make timing``).
   * - CI time above ten minutes
     - ``.ci/run`` builds about twenty Verilator models, the full Yosys
       elaboration at NENG = 4 takes about six minutes, and the mutant rows
       build a copy of the design each. One run of ``.ci/run`` in a fresh
       clone took about 25 minutes on an 8-core machine, well over the ten
       minutes aimed at.
   * - oldest-READY choice not exercised
     - The engine testbench allows the choice to use the slot states of the
       cycle before, and its stimulus never produced two READY slots of
       different age at a choice, so the rule is not checked by any test.
   * - early finish in top_reorder not observed
     - At NENG = 1 the ports do not show whether the younger frame really
       finished before the older one, so top_reorder checks order and data
       only.
   * - test_en not exercised in CI
     - top_rand_profiles holds ``test_en`` high on about a quarter of its
       seeds, but not at SEED = 11, so the CI run never simulates the
       forced-open gates.
   * - idle encoder toggling not checked
     - The encoder's data flops should load only when their stage advances,
       so that an idle encoder does not toggle. No test or power run
       measures this, so it is unverified.
