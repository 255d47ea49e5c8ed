Known issues
============

This is the one list of failing tests, missed targets and features that are
not built yet, with the reason for each.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - lane clock-enable duty (``make power``)
     - Met. With the lane steering and the 61-cycle lone-band span the
       duty is 37.5%, 37.6% and 37.7% at seeds 1 to 3 against the 40%
       target. It was 41.4% at seed 3 before the steering.
   * - encoder not built
     - ``ekt_encoder`` and its ports are specified in the interface chapter
       but are not in the RTL, so ``ekt_top`` has no encoder ports.
   * - formal proofs of slot ownership, ordering and the exit bound
     - Only the GF(2^7) inverse is proved (``make formal``). The ownership
       and ordering properties run as concurrent assertions in simulation
       only.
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
