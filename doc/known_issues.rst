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
   * - coverage and layout
     - ``make coverage`` and ``make pnr`` are not written, so line and
       branch coverage and layout were not run, and no timing with wires,
       clock tree or hold has been measured.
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
       the ``make gates`` results were measured with the band buffer split
       and have not been measured again since it was withdrawn. The
       NENG = 1, MPAR = 8 figure was also mapped flat, before
       ``syn/config.mk`` kept the hierarchy.
   * - gate-level test at one size and seed
     - ``make gates`` runs ``top_smoke`` only, at NENG = 1, MPAR = 2 and seed
       1. The Verilator run uses cells rebuilt from their Liberty functions,
       and only the Icarus run uses the ASAP7 cell models. The reset test
       holds every input at a known idle value.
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
