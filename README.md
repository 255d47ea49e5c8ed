# Elkford-TPC

Elkford-TPC is a soft-in, soft-out turbo product-code decoder for the square
of the extended BCH(128,106,8) code, with a per-frame switch to the
(128,113,6) or (128,120,4) component code and shortening of up to 48 rows
and columns, together with the matching encoder. A profile can also select
a three-dimensional product code of extended BCH(32,26) and BCH(16,11)
lines in the same 16,384-sample frame. Frames leave as hard decisions or,
per profile, as soft values for an outer code. It decodes
with the Chase-Pyndiah algorithm (five least reliable positions, 16 test
patterns, a decision and three competitors) on 5-bit samples, in
Verilog-2005 for one 450 MHz clock on ASAP7.

```
 s_axis --> ingress ---- tile words ----> frame store e <--> engine e
 32 x Q     gearbox, band transpose,      3 slots 1R1W        sequencer, 2 contexts
            slot allocation               owner, descriptor   word check, skip path
               |                               |  x NENG      m lanes (gated):
               | order FIFO                    |              receive, algebraic,
               v                               v              select, emit
 m_axis <--------+ egress <---- R, V and D of the head slot
 32 bits, status  | one output queue for both streams,
 m_soft_axis <----+ soft band buffer and byte packer
 256 bits, bytes    for exported frames
 s_apb <--> csr: eight profiles, engine mask, counters, histogram, irq
               | profiles
               v
 s_enc_axis --> encoder: row gearbox, row checks, 128 column   --> m_enc_axis
 32 bits        registers and snapshot, output gearbox             32 bits
```

The stream widths above are those of MPAR 2 to 8. At MPAR = 16 the input
carries 128 samples a beat, `m_axis` 64 bits, `m_soft_axis` 64 bytes, and
the encoder takes 64 bits and sends 128 bits a beat.

## Features

- Three parameters: NENG (1 to 4 engines), MPAR (tile size and lanes per
  engine, 2, 4, 8 or 16) and LLR_WIDTH (4 to 6 bits a sample).
- A sixteen-by-sixteen tile for 25 Gb/s (MPAR = 16): 16 lanes an engine of
  16 samples each, two test patterns a cycle, 128 samples a beat in, 64 bits
  and 64 soft bytes a beat out. Frames decode to the same bits as at the
  smaller sizes. The encoder takes 64 information bits and sends 128 coded
  bits a beat at MPAR = 16.
- Eight APB-programmed profiles: component code, shortening, iteration
  limit, per-half-iteration alpha and beta tables, skip threshold and early
  termination, taken per frame from TUSER through shadow copies.
- Two frames interleaved per engine, early termination, skipping of words
  that are already codewords, and reordering so that frames leave in the
  order they arrived, with status on the last output beat.
- Per-lane clock gates (receive, process, emit) from one latch-based gate,
  with every band's decoded words steered onto the lowest lanes so that the
  upper lanes stay closed.
- Soft-value export for an outer code. A profile with EXPORT set sends its
  frames out on a second, 256-bit stream (`m_soft_axis`), one byte a
  position with the final decision and the sign and magnitude of the final
  a-posteriori value sat(R + V). Both output streams share one queue, so
  frames leave in acceptance order over the two together, and both run at
  the same frame interval.
- Adaptive feedback coefficient. A profile with ADAPT set scales each
  half-iteration's extrinsic values by the measured ratio of the channel's
  mean reliability to the extrinsic's, estimated from the previous
  half-iteration, so its alpha table is read in normalized units and one
  schedule serves every code and Eb/N0. Frames with ADAPT clear decode
  exactly as before.
- Three-dimensional product code (CODE = 3): a 32 x 32 x 16 cube of
  extended BCH(32,26) lines in X and Y over GF(2^5) and extended BCH(16,11)
  lines in Z over GF(2^4), 7,436 information bits a frame, shortening of up
  to 12 in X and Y and up to five iterations of an X, a Y and a Z pass. It
  runs on the same lanes and frame store, a 3D and a square frame can share
  an engine, and it works with the soft output and the adaptive
  coefficient. The encoder takes 3D frames too.
- An encoder on its own pair of streams with the same profiles (32 bits
  each way, or 64 bits in and 128 out at MPAR = 16). Rows are encoded as
  they arrive, column checks accumulate as the rows pass, and parity rows
  leave while the next frame is encoded, so back-to-back frames leave with
  no idle cycle between them, or at the input's pace at MPAR = 16.

The documents are in `doc/`. The design chapter describes the design, the
decoding algorithm chapter gives the number rules and the interface chapter
the ports and registers. The register header for software is
`include/ekt_regs.h`.

## Running

| command | what it does |
|---|---|
| `make test SEED=11` | every unit and top-level test, built with line and branch coverage |
| `make test SEED=11 PRUNE=1` | the same, keeping only each model's executable (447 MB of models in `build/sim` instead of 9.5 GB), as CI does |
| `make coverage` | line, branch and cover point figures of the last full test run |
| `make test TEST=top_rand_profiles SEED=4 NENG=1 MPAR=2` | one test at a reduced build |
| `make lint` | Verilator -Wall and slang on every shipped build |
| `make elab` | Yosys elaboration checks (latches, loops, drivers) |
| `make galois` | C model against the galois package |
| `make mutants` | the planted-fault rows that have joined CI |
| `make ber EBN0=3.0 FRAMES=20000` | BER, FER and iterations of the C and floating-point models |
| `make ber SWEEP=1 FRAMES=3000` | the Eb/N0 sweep for the 1e-5 points of both models (`BER_ARGS` passes further options to `dv/py/ber.py`) |
| `make ber SWEEP=1 FRAMES=3000 ADAPT=1 SCHEDULE=published CODE=0` | the same in adaptive mode with the published alpha schedule, with the ideal floating-point point beside it (`CODE` picks the component code, `IDEAL=0` leaves the ideal mode out) |
| `make ber SWEEP=1 FRAMES=3000 CODE=3` | the same for the three-dimensional code with its own alpha and beta table |
| `make power SEED=3` | 64 square and 8 3D frames on one engine: clock-enable duty, skipped decodes and the model's prediction |
| `make power SEED=3 MPAR=16` | the same at MPAR = 8 and then at MPAR = 16, side by side (outside CI) |
| `make formal` | SymbiYosys proofs of slot ownership, frame order, the exit bound, the egress drain time, the GF(2^7) inverse and the divider of the adaptive coefficient |
| `make timing UNIT=ekt_lane` | synthesis and timing estimate of one unit at the ASAP7 slow corner |
| `make synth` | OpenROAD flow synthesis of the design in parts (the top, ingress, egress, the engine, the frame store, the lane and the engine's other large units), linked and timed by OpenSTA at the slow corner (full size unless NENG, MPAR or LLR_WIDTH are given). At NENG = 4, MPAR = 16 the parts take 34 minutes and the linked timing does not fit a 24 GB machine |
| `make gates JOBS=2` | NENG=1 MPAR=2 netlist: `top_smoke` and the 3D test `top_3d_pslverr` in Verilator, reset from X in Icarus (about 21 minutes and 7.1 GB) |
| `make pnr` | OpenROAD layout of every unit in the list of `syn/pnr.sh`, one after the other, checked at WC and BC |
| `make pnr UNIT=ekt_write_back PARAMS=MPAR=8` | layout of one unit at the given size (9 minutes to about two hours for 200 to 64,000 cells on two to eight cores) |

CI runs `.ci/run`, which installs ccache, z3, Icarus Verilog and the Python packages and
runs lint, elab, galois, `make test SEED=11 PRUNE=1`, `make power SEED=3`, coverage,
formal and the mutants, and prints the time of each stage. In a clean clone
of main with an empty HOME, on an 8-core machine that nothing else used but
editing, it passed in 52.2 minutes (352 tests, 72 mutant rows) at the
current code but for the RAM wrapper's gated read clock of MPAR = 16 and
its Icarus test `ram_macros_4state`, which came after it and were run with
`make lint`, `top_rand_profiles_macros` and the four-state tests only. The
ingress fix of the first frame after power-up at MPAR = 16 and its test
`ingress_powerup_m16` also came after it, and were run with `make lint`,
the ingress unit tests, six top-level reset tests and the nine ingress
mutant rows only. Its 16,218 CPU-seconds put a two-core run at 135
minutes or more, and a run pinned to two cores with `taskset -c 0,1`,
made before the encoder's MPAR = 16 tests, was stopped in the mutant stage at 127 minutes (see the
known issues). The stage times are in the verification chapter.
`make synth`, `make gates` and `make pnr` run outside CI.

## Results

Each figure names the make target that measured it. Timing figures are in
cycles, because wall-clock timings on the development machines are noisy.

| figure | measured | target | make target |
|---|---|---|---|
| frame interval, NENG=4, MPAR=8, four iterations, early termination off, (128,106) hard | mean 513.0 cycles, worst 741 | 560 or fewer (mean) | `make test TEST=perf_throughput SEED=1` |
| the same, (128,113) and (128,120) hard | mean 513.0 and 513.0, worst 657 and 549 | 560 or fewer (mean) | `make test TEST=perf_throughput_code1 SEED=1` (and `_code2`) |
| the same, every frame exported on `m_soft_axis`, (128,106), (128,113) and (128,120) | mean 513.0, 513.0 and 513.0, worst 741, 657 and 549 | 560 or fewer (mean) | `make test TEST=perf_throughput_soft SEED=1` (and `_soft_code1`, `_soft_code2`) |
| the same, every frame adaptive, (128,106) | mean 513.0 cycles, worst 741 | 560 or fewer (mean) | `make test TEST=perf_throughput_adapt SEED=1` |
| frame interval at MPAR = 16, NENG = 4, four iterations, early termination off, (128,106), (128,113) and (128,120), hard and exported | mean 190.0, 214.0 and 239.0 cycles, worst 190, 214 and 239, the same for exported frames | 202, 229 and 259 or fewer (mean) | `make test TEST=perf_throughput_m16 SEED=11` (and `_code1`, `_code2`, `_soft`, `_soft_code1`, `_soft_code2`) |
| frame interval of unshortened 3D frames at MPAR = 16, NENG = 4, L = 4 | mean 1,668.0 cycles, worst 7,320 | none | `make test TEST=perf_throughput_m16_3d SEED=11` |
| frame interval of unshortened 3D frames, NENG=4, MPAR=8, L = 4 (12 passes), early termination off | mean 4,096.0 cycles, worst 27,133 (the eight contexts run in step, so frames leave in bursts) | 4,300 or fewer (mean) | `make test TEST=perf_throughput_3d SEED=1` |
| Eb/N0 for BER 1e-5 after four iterations | float 3.41 dB, fixed 3.49 dB, distance 0.09 dB | within 0.3 dB | `make ber SWEEP=1 FRAMES=3000` |
| the same in adaptive mode with the published alpha schedule, (128,106) | float 3.27 dB, fixed 3.31 dB, distance 0.03 dB | within 0.3 dB | `make ber SWEEP=1 FRAMES=3000 ADAPT=1 SCHEDULE=published BER_ARGS="--start 3.1 --stop 3.8 --step 0.05"` |
| Eb/N0 for BER 1e-5 of the 3D code after four iterations (12 passes), with its own table | float 2.38 dB, fixed 2.41 dB, distance 0.03 dB | within 0.3 dB | `make ber SWEEP=1 FRAMES=3000 CODE=3` |
| fixed-point 1e-5 point of the tuned reset table, of the adaptive mode with the published schedule, and of the ideal floating-point mode, for (128,106), (128,113) and (128,120) | (128,106) 3.43, 3.31 and 3.28 dB, (128,113) 3.56, 3.45 and 3.41 dB, (128,120) 4.19, 4.28 and 4.24 dB, each in the order tuned, adaptive, ideal | none | `make ber SWEEP=1 FRAMES=3000 CODE=0` (and `ADAPT=1 SCHEDULE=published`, `CODE=1`, `CODE=2`, ranges in the reference model chapter) |
| BER, FER and iterations at 3.0 dB, 20,000 frames | fixed 4.66e-2, 0.957 and 4.00, float 4.32e-2, 0.913 and 4.00 | none | `make ber EBN0=3.0 FRAMES=20000` |
| encoder frame interval, back-to-back largest frames, output always ready | 512 cycles, no idle cycle between frames | none (the interface chapter allows 516) | `make test TEST=enc_rate SEED=1` |
| encoder frame interval, back-to-back 3D frames at s_x = 0, 1, 12 and s_y = 0, 12, output always ready | each interval equals the frame's beats (512, 496, 320, 320, 310 and 200 cycles), no idle output cycle | at most 516, no idle cycle inside a frame | `make test TEST=enc_cube_rate SEED=1` |
| encoder frame interval at MPAR = 16, back-to-back unshortened frames of (128,106), (128,113), (128,120) and the 3D code, output always ready | 176, 200, 225 and 512 cycles (worst equals mean) | at most the input beats plus 4 (180, 204 and 229), 516 for 3D frames | `make test TEST=enc_rate_m16 SEED=1` |
| lane clock-enable duty at 3.90 dB, 64 frames, one engine | 37.5%, 37.6% and 37.7% at seeds 1, 2 and 3 | 40% or less (met) | `make power SEED=1` (and 2, 3) |
| lane clock-enable duty of the same frames with ADAPT set on the power profile | 47.3% at seed 3 | none | `make power SEED=3` |
| lane clock-enable duty of 8 unshortened 3D frames at 2.88 dB, one engine, L = 4 (12 passes) | 45.8%, 45.7% and 44.8% at seeds 1, 2 and 3 | none | `make power SEED=1` (and 2, 3) |
| lane clock-enable duty at MPAR = 16, the same 64 frames, one engine | 41.7% at seed 3 (37.7% at MPAR = 8 on the same frames), after two attempts that brought it down from 44.3% | 40% or less (missed) | `make power SEED=3 MPAR=16` |
| gate enables after an engine holds no frame | all low within 16 cycles in every check | 16 cycles | `make power SEED=1` (and 2, 3) |
| C model against galois, square codes, the GF(2^5) and GF(2^4) lines and the cube encoder | 59,939 passed, 0 failed | all pass | `make galois` |
| unit and top-level tests | 352 passed, 0 failed, in a clean-clone CI run; `ram_macros_4state` and `ingress_powerup_m16`, added after it, passed on their own | all pass | `make test SEED=11 PRUNE=1` |
| line and branch coverage of `rtl/` | lines 98.1% (4,079 of 4,156), branches 98.6% (2,373 of 2,406) | 90% each | `make coverage` |
| test plan cover points and checker cover properties | 163 of 163 and 70 of 70 hit | all hit | `make coverage` |
| encoder frame interval at the top level, largest frames | mean and worst 512 cycles | none (the interface chapter allows 516) | `make test TEST=top_enc_throughput SEED=1` |
| formal proofs (k-induction, unbounded) | 7 of 7 PASS: slot_owner, frame_order and egress_drain (both over both output streams and with 3D frames, egress_drain at MPAR = 2 and 4), exit_bound (with 3D passes and mixed engines), gf_inv, and coef_divide (the adaptive coefficient's divider at reduced widths) | all PASS | `make formal` |
| worst setup slack at 2,222 ps, slow corner, full size (NENG=4, MPAR=8) | +298 ps at commit e6b7f4a, 2,640,910 cells, 431,680 um^2 with 360 macros, all 4 engines and 32 lanes linked and timed in one run; the soft band buffer is 14,336 flops after synthesis (about 5,220 um^2, measured before the adaptive coefficient) | 0 or more | `make synth` |
| worst setup slack at 2,222 ps, slow corner, MPAR = 16 | +192 ps at NENG = 1 at commit 9f5fbd7 (2,819,732 cells, 391,873 um^2 with 216 macros, the encoder at MPAR = 16 included). At NENG = 4 every part synthesizes (about 9.2 million cells), but the linked timing does not fit a 24 GB machine, so the full size is not timed | 0 or more | `make synth NENG=1 MPAR=16` (and `NENG=4`) |
| layout at WC and BC, unit by unit | 19 layouts in the list, the encoder as its column, cube and output units. At commits e6b7f4a, 9f5fbd7, dbefcbc, 32b365d and f5abf97 (the same RTL), the units whose RTL changed since their last layout pass: the lane, the algebraic and emit stages, the sequencer, the R' stage, the iteration control, ingress, the receive and emit feeds, write-back, egress, the register block (at its second attempt, with the port budget rule on `engine_busy`) and the encoder's cube unit (worst WC setup +0.0 ps in the lane and +3.8 ps in ingress). Lane steering, the word check, the adaptive coefficient unit and the encoder's column and output units pass and are unchanged since their layouts. `ekt_frame_store`, unchanged at MPAR = 8 since its one layout, misses WC setup by 0.9 ps at one input path | every unit routed, no DRC violation, no negative slack | `make pnr UNIT=ekt_lane PARAMS=MPAR=4` (and the other units of `syn/pnr.sh`) |
| netlist simulation, NENG=1, MPAR=2 | `top_smoke` and `top_3d_pslverr` (a 3D frame and a square frame) passed, 12 control outputs known after reset from X (3,696 checks), at commit 9f5fbd7 | pass | `make gates JOBS=2` |
| planted faults (72 rows of `dv/mutants/mutants.tsv`, 12 of them on the encoder, 7 on the soft output stream's lines, 7 on the adaptive coefficient's, 17 on the three-dimensional code's and 12 on the sixteen-by-sixteen tile's, 4 of these on the encoder's) | all 72 rows in CI: 62 killed by their test, 8 proved equivalent (6 by eqy, rows 61 and 67 by SymbiYosys miters from reset), 2 waived with reasons, 0 neither | every row killed or proved, at most two waived | `make mutants` |

The 0.09 dB distance was measured with 3,000 frames a point, which places each
crossing to about 0.05 dB. The performance figures and their method are in
the performance chapter, and the model figures in the reference model chapter.

Synthesis estimates of each unit at the ASAP7 slow corner (Yosys and
OpenSTA, no wire load) are made with `make timing UNIT=ekt_lane`. The
synthesis figures above come from the OpenROAD flow's synthesis step and
OpenSTA before placement, so they carry no wire delay and are not a
sign-off. The lane and the engine are synthesized once each and linked
NENG x MPAR and NENG times into the timed netlist. The method, the
constraints and the worst slack of every unit are in the synthesis section
of the performance chapter.

The whole `ekt_top` is too large for the layout flow on our machines, so
`make pnr` lays out the design unit by unit from the one `syn/config.mk` and
`syn/constraint.sdc`: the whole lane at MPAR=4 with its clock gates, its
algebraic and emit stages and the engine units at MPAR=8, the iteration
control at MPAR=4, ingress and egress at MPAR=2 with four engines,
the register block at NENG=4, and the encoder's column, cube and output
units. A unit's ports keep 40%
of the cycle outside (10% for the lane steering, which has no register). A
unit that misses its layout with 40% gets smaller budgets at the ports where
the full-size `make synth` run (for the register block's `engine_busy`, the
sequencer synthesized alone) shows that the logic around them needs less.
The list, the sizes, the port budget rule, the results and the parts in no
layout are in the layout section of the performance chapter.

Open items, missed targets and features not yet built are listed in the
known issues chapter.

## Releases

Version 1.0 is the decoder and the encoder with every feature listed above
but the soft-value export, with the testbench, the C and floating-point
models, the proofs and the flow scripts, at commit 3ffad09. Every target of
the specification was measured there, and the known issues listed no data
corruption and no hang.

Main has since gained the soft-value export, the adaptive feedback
coefficient and the three-dimensional product code, in the decoder and the
encoder. All three are in the RTL, the models, the proofs and the
top-level tests, and the frame interval is measured with them. The decoder
and the encoder also build at MPAR = 16 and meet their 25 Gb/s intervals
there, while the layouts at that size are not done and the full-size
linked timing does not fit the machine. Main has no release number yet.

What did not pass or was not run:

- The layout of `ekt_frame_store` at the current RTL misses WC setup by
  0.9 ps on the path from the input `ing_wr_en` to a macro's write data, at
  its first attempt. It needs a 24 GB machine to itself (23.2 GB peak), and a
  second attempt has not been made. The encoder is laid out as its column, cube and output
  units, and its own input and queue logic, like the logic of the engine and
  the top themselves (the lane feeds' muxes, the band ring, the order FIFO),
  is in no layout.
- The frame interval target is met on the mean for every code, hard and
  exported, with every frame adaptive and for 3D frames. Single intervals
  reach 741 cycles for the square codes and 27,133 for 3D frames.
- `.ci/run` pinned to two cores is far over its 100 minutes and over the
  120-minute limit of a landing: with the decoder's MPAR = 16 tests the test
  stage alone took 88.5 minutes, and the run was stopped in the mutant
  stage at 127 minutes.
- At MPAR = 16 the lane clock-enable duty is 41.7% against its 40% target
  after two attempts, OpenSTA cannot link the full size (NENG = 4) in the
  machine's memory, so only NENG = 1 is timed (it meets setup), and no
  unit is laid out.
- The proofs run at small sizes, and the netlist test at one size and one
  seed. Other limits of the checks are in the known issues.
