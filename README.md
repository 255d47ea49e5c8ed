# Elkford-TPC

Elkford-TPC is a soft-in, soft-out turbo product-code decoder for the square
of the extended BCH(128,106,8) code, with a per-frame switch to the
(128,113,6) or (128,120,4) component code and shortening of up to 48 rows
and columns. It decodes with the Chase-Pyndiah algorithm (five least reliable
positions, 16 test patterns, a decision and three competitors) on 5-bit
samples, in Verilog-2005 for one 450 MHz clock on ASAP7.

```
 s_axis --> ingress ---- tile words ----> frame store e <--> engine e
 32 x Q     gearbox, band transpose,      3 slots 1R1W        sequencer, 2 contexts
            slot allocation               owner, descriptor   word check, skip path
               |                               |  x NENG      m lanes (gated):
               | order FIFO                    |              receive, algebraic,
               v                               v              select, emit
 m_axis <-- egress <---- D and R bits of the head slot
 s_apb <--> csr: eight profiles, engine mask, counters, histogram, irq
```

## Features

- Three parameters: NENG (1 to 4 engines), MPAR (tile size and lanes per
  engine, 2, 4 or 8) and LLR_WIDTH (4 to 6 bits a sample).
- Eight APB-programmed profiles: component code, shortening, iteration
  limit, per-half-iteration alpha and beta tables, skip threshold and early
  termination, taken per frame from TUSER through shadow copies.
- Two frames interleaved per engine, early termination, skipping of words
  that are already codewords, and reordering so that frames leave in the
  order they arrived, with status on the last output beat.
- Per-lane clock gates (receive, process, emit) from one latch-based gate.

The design is described in `doc/design.rst`, the number rules in
`doc/algorithm.rst` and the ports and registers in `doc/interface.rst`. The
register header for software is `include/ekt_regs.h`.

## Running

| command | what it does |
|---|---|
| `make test SEED=11` | every unit and top-level test |
| `make test TEST=top_rand_profiles SEED=4 NENG=1 MPAR=2` | one test at a reduced build |
| `make lint` | Verilator -Wall and slang on every shipped build |
| `make elab` | Yosys elaboration checks (latches, loops, drivers) |
| `make galois` | C model against the galois package |
| `make mutants` | the planted-fault rows that have joined CI |
| `make ber EBN0=3.0 FRAMES=20000` | BER, FER and iterations of the C and floating-point models |

CI runs `.ci/run`, which installs the Python packages and runs lint, elab,
galois, `make test SEED=11` and the mutants.

## Results

Measured figures are listed with the make target that produced them.
Targets that have not been measured yet are in `doc/known_issues.rst`, which
is the one list of failing tests, missed targets and features not yet built.
