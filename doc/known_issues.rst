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
   * - encoder not built
     - ``ekt_encoder`` and its ports are specified in the interface chapter
       but are not in the RTL, so ``ekt_top`` has no encoder ports.
   * - formal proofs of slot ownership, ordering and the exit bound
     - Only the GF(2^7) inverse is proved (``make formal``). The ownership
       and ordering properties run as concurrent assertions in simulation
       only.
   * - synthesis and layout
     - ``make synth`` and ``make pnr`` are not written, so full-size
       synthesis, layout and the gate-level test were not run. Unit timing is
       an estimate without wire load (``make timing``).
   * - CI time above the aim on two cores
     - The stages timed at JOBS=4 on the shared machine (see "CI time" in
       the verification chapter) need about 118 CPU-minutes from scratch: 69
       for the test run with coverage, 44 for the mutants, 3 for elab and
       about 2 for lint and galois. The formal proofs of ownership, ordering
       and the exit bound were not timed. On two free cores that is at
       least an hour, not well inside one. On eight free cores we expect
       about 20 to 25 minutes, which was not measured because the machine
       was shared. Most of the cost is gcc on the coverage-instrumented
       models (about half as much CPU again as without coverage) and the
       mutant rows, each of which compiles a whole testbench.
