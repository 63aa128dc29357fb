# Avens-PUPPI

Avens-PUPPI is a fixed-latency pileup-per-particle identification (PUPPI)
processor for a level-1 trigger ASIC. It takes up to 96 charged and 48 neutral
candidates of one detector region on six 64-bit AXI4-Stream lanes, finds the
primary vertex, evaluates all 4,608 neighbor pairs on a 16 x 8 engine array,
weights every neutral by its local pileup shape, and returns up to 64 weighted
candidates on two output lanes. It accepts one region every 36 cycles and
sends the first output word exactly 180 cycles after the region's last input
word. The target clock is 450 MHz on ASAP7.

```
 s0..s5 AXI4-Stream
   |
 +-v-----------+   +--------------+   +-------------+
 | link_rx     |-->| event_store  |-->| classify    |--+
 | CRC, framer |   | 2 banks      |   | z0 window   |  |
 +-----+-------+   +--------------+   +------^------+  |
       |                                     |         v
       |           +--------------+          |  +-------------+   +-------------+
       +---------->| vertex       |----------+  | bcast       |-->| pair_array  |
                   | 2x6 x 256    |             | nbr list    |   | 16 x 8      |
                   +--------------+             +------+------+   +------+------+
                                                       |                 |
 APB --> config (records, CDF banks)                   |          +------v------+
         monitor (counters)                            |          | accum_log   |
         power (row gates)                             |          +------+------+
                                                       |                 |
                   +--------------+   +-----------+    |          +------v------+
 m0, m1 <----------| pack         |<--| sort      |<---+----------| weight      |
  AXI4-Stream      | delay, FIFOs |   | top 64    |               | chi2, CDF   |
                   +--------------+   +-----------+               +-------------+
```

## Features

- Six input lanes with CRC-32 check, region framing, truncation at 96 charged
  and 48 neutral, a watchdog, and realignment by region number
- Vertex finder with six banked 256-bin pT-weighted z0 histograms, a
  three-bin window and an argmax tree
- Charged classification with a z0 window per eta zone
- 16 x 8 pair engines with phi wrap, cone and floor, a reciprocal table and
  pipelined products; coarse eta-phi bins isolate operands
- 40-bit slot sums, a log table, a signed chi-square and a 1,024-entry
  loadable CDF table in two banks
- Top-K sorter on weighted pT, packer with elastic output FIFOs and a
  sustained-backpressure flag
- APB4 register port with shadow registers and commit at region boundaries
- Clock gates per engine row and per storage group, monitors for occupancy,
  errors and gating duty
- Run-time modes: cone radius, Delta-R floor and zone map; alpha over PV
  charged or over charged plus neutrals; output K; bypass

## Documents

The specification and the engineering notes are in `doc/`, with the notes
on synthesis, proofs and mutants beside their scripts.

- Avens-PUPPI interface: ports, frames, flow control, errors and registers
- Avens-PUPPI microarchitecture: units, schedule, numeric formats and buffers
- Design review: the findings and the tests that cover them
- Verification plan: test plan, coverage and cover points
- Synthesis and layout (in `syn/`), Formal proofs (in `dv/formal/`) and
  Mutants (in `dv/mutants/`)
- The register header `sw/avp_regs.h`
- Tools (in `tools/`): which tool runs each make target, and its version

## Running the checks

The test command is:

```
make ci
```

It runs `make lint` (Verilator and slang on the whole design and the bound
checkers), `make test` (the model tests, every unit test and the top-level
tests on both simulators, on fixed seeds, with line coverage on Verilator),
`make elab` (synthesis reads the design and reports no unintended latch,
loop, or undriven or multiply driven net), `make formal` (SymbiYosys proofs
at small sizes), `make coverage-report` and `make mutants` (every row of the
mutant table whose test passes on the unchanged tree). `.ci/run` installs the Python
packages, pinned there, and runs it. SciPy 1.18.1 is not served for Python
3.11, so 1.17.1 is used. `make synth` and `make pnr` run outside
`make ci`. Which tool runs each step is given in the Tools note in `tools/`.

## Measured results

Each figure names the make target that measured it. Targets are the
requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, last input word to first output word | exactly 180 cycles, every region | 180 on every region of the 20 top-level tests, on both simulators | `make test` |
| Region interval, full regions spread evenly over six lanes | one region every 36 cycles | 36 cycles | `make test` (`DefaultModeOccupancies`) |
| Weights within 2/256 of the floating-point model | at least 99% of neutrals | 100% of 618 neutrals | `make test` (`Accuracy`) |
| Alpha within 0.04 of the floating-point model | at least 99% of neutrals | 100% of 618 neutrals | `make test` (`Accuracy`) |
| Engine enable duty at 30 charged and 15 neutral per region | at most 30% | 4.6% (4,200 of 92,160 engine-cycles) | `make test` (`EngineDuty`) |
| Gate-level dynamic power, quarter against full occupancy | at most 40% | 46.1% (22.96 of 49.83 mW), not met | `make power` |
| Setup slack at 450 MHz, ASAP7 slow corner, full design | no negative slack | met by 5 ps by the layout estimate of synthesis; -188.2 ps with an ideal clock | `make synth` |
| Unit layouts, slow and fast corners | all nets routed, no DRC, no negative slack | met for ten units, four of them at reduced sizes | `make pnr` |
| Line and branch coverage of the RTL | 90% | 99.9% of lines, 99.6% of branches | `make test`, `make coverage-report` |
| Formal proofs at small sizes | proven | five proofs, all unbounded by k-induction | `make formal` |
| Mutants | 30 caught or closed | 29 killed, 1 proved equivalent, none waived | `make mutants` |

The unit layouts and the reduced sizes are listed in Synthesis and layout
(section Unit layout), the proofs in Formal proofs (section Results) and the
mutants in Mutants.
The full design is over 40,000 cells, so it is synthesized and timed whole
and laid out unit by unit from one configuration in `syn/layout/`. The pair
array, the vertex finder, the sorter and the event store are laid out at
reduced sizes set through their parameters.

## Known issues

Each line is an open item with its reason. None of them fails `make ci`.

- The running pileup estimate (`CTRL.PUMODE` = 1) is not built. The rules are
  specified (the design review rows on the running estimate), the weight unit
  keeps a place for it in its pipeline, and until it is built the block uses
  the fixed per-zone constants in that mode.
- Gate-level dynamic power at quarter occupancy is 46.1% of full occupancy,
  against the 40% target (`make power`, which fails while the target is
  missed). The RAM macros now clock only when accessed, and register power
  (17.1 against 28.3 mW) is the share that stays. Synthesis and layout
  (section Power) lists the groups that still clock at any occupancy.
- The full design misses 450 MHz with an ideal clock in synthesis, worst
  -188.2 ps over 19 endpoints. Every failing endpoint is on the unbuffered
  partial-product fan-out of `ivar_s4` in the weight unit. The receiver,
  sorter FIFO and accumulator paths of earlier runs were mended in the RTL
  and now meet. The layout estimate of synthesis meets the clock by 5 ps.
  The runs and mends are listed in Synthesis and layout (section Failing
  paths).
- There is no layout of the whole design. Layout runs unit by unit, and the
  pair array, vertex finder, sorter and event store only at reduced sizes, so
  paths between units and the real clock and reset trees are timed only in
  synthesis.
- The top-level tests collect nine functional cover points under their own
  names, which do not map one to one onto the fourteen cover points of the
  verification plan. The report prints both lists side by side.
- Two lines and three branches of the RTL are not hit: an APB master that drops
  PSEL during a table access, a back-to-back APB transfer without an idle
  cycle, and the receiver watchdog counter holding at all ones.
- The sorter's holding FIFO is proven to lose and duplicate nothing, but that
  it never overflows rests on a simulation assertion, because the proof would
  need the scheduler and the sorter together over three regions.
- Verible formatting is not applied, because it reflows the non-ANSI port
  declarations that the include-file parameters need. Files are aligned by
  hand.
- In four-state simulation the row and column operand buses and the unused
  slot words carry unknown values for entries that were never written. Their
  valid bits are always known, and the checkers compare only filled slots.
