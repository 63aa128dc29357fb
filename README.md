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
                   +--------------+   +-----------+               +---^------+--+
                                                                      |      |
                                                                  +---+------v--+
                                                                  | pu_estimator|
                                                                  | mean, ivar  |
                                                                  +-------------+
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
- Running pileup estimate: the alphas of the pileup charged update a
  per-zone mean and inverse variance once per region, by a moving average of
  the mean and mean square, readable over APB
- Run-time modes: cone radius, Delta-R floor and zone map; alpha over PV
  charged or over charged plus neutrals; fixed per-zone pileup constants or
  the running estimate; output K; bypass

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

It runs `make lint` (the Verible format check, then Verilator and slang on
the whole design and the bound checkers), `make test` (the model tests, every
unit test and the directed top-level tests on both simulators, and the
1,000-region random regression on the simulator named in the Tools note, on
fixed seeds, with line coverage on Verilator), `make elab` (synthesis reads
the design and reports no unintended latch, loop, or undriven or multiply
driven net), `make formal` (SymbiYosys proofs at small sizes),
`make coverage-report` (line and branch coverage from lcov, and the cover
points of the verification plan) and `make mutants` (every row of the mutant
table whose test passes on the unchanged tree). `.ci/run` installs the Debian
and Python packages, pinned there, and runs it. SciPy 1.18.1 is not served
for Python 3.11, so 1.17.1 is used.

`make synth`, `make pnr`, `make gate` (the synthesized netlist against the
model, and reset from unknown state) and `make power` (gate-level dynamic
power at quarter and full occupancy) run outside `make ci`. Which tool runs
each step is given in the Tools note in `tools/`.

## Measured results

Each figure names the make target that measured it. Targets are the
requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, last input word to first output word | exactly 180 cycles, every region | 180 on every checked region of the 34 directed top-level tests on both simulators and of the random regression | `make test` |
| Region interval, full regions spread evenly over six lanes | one region every 36 cycles | 36 cycles | `make test` (`DefaultModeOccupancies`) |
| Weights within 2/256 of the floating-point model, fixed constants | at least 99% of neutrals | 100% of 618 neutrals | `make test` (`Accuracy`) |
| Alpha within 0.04 of the floating-point model, fixed constants | at least 99% of neutrals | 100% of 514 neutrals with neighbors | `make test` (`Accuracy`) |
| Weights within 2/256, running estimate | at least 99% of neutrals | 100% of 1,179 neutrals, worst 1.31/256 | `make test` (`RunningLongRun`) |
| Alpha within 0.04, running estimate | at least 99% of neutrals | 100% of 970 neutrals with neighbors, worst 0.0017 | `make test` (`RunningLongRun`) |
| Engine enable duty at 30 charged and 15 neutral per region | at most 30% | 4.6% (4,200 of 92,160 engine-cycles) | `make test` (`EngineDuty`) |
| Gate-level dynamic power, quarter against full occupancy | at most 40% | 46.1% (22.96 mW against 49.83 mW) after the second attempt; 68.2% at the first | `make power` |
| Gate-level run of the full-size netlist | every word equal to the model, control outputs known from reset | 23 regions and 1,088 words equal, no unknown control output or output word bit, on the netlist of the second power measurement | `make gate` |
| Setup slack at 450 MHz, ASAP7 slow corner, full design | no negative slack | -135.1 ps with an ideal clock and -11 ps by the layout estimate of synthesis on the final RTL; -76.1 ps in the best run | `make synth` |
| Unit layouts, slow and fast corners | all nets routed, no DRC, no negative slack | met for eleven units, four of them at reduced sizes | `make pnr` |
| Line and branch coverage of the RTL | 90% | 98.4% of lines (2,397 of 2,437), 99.3% of branches (1,016 of 1,023), from lcov | `make test`, `make coverage-report` |
| Cover points of the verification plan | every bin hit | every bin of the fourteen points and the mode crosses hit | `make test`, `make coverage-report` |
| Formal proofs at small sizes | proven | 20 tasks in 10 jobs, all unbounded by k-induction | `make formal` |
| Mutants | every row caught or closed | 33 of 34 killed, 1 proved equivalent, none waived | `make mutants` |
| CI time on 2 cores | well inside 120 minutes | 47 minutes on 2 cores (46:59, on the tree before the last power clock gates) | `.ci/run` |

The unit layouts and the reduced sizes are listed in Synthesis and layout
(section Unit layout), the power and gate-level runs in the same note
(section Power and gate-level simulation), the proofs in Formal proofs
(section Results) and the mutants in Mutants. The full design is over 40,000
cells, so it is synthesized and timed whole and laid out unit by unit from
one configuration in `syn/layout/`. The pair array, the vertex finder, the
sorter and the event store are laid out at reduced sizes set through their
parameters.

## Known issues

Each line is an open item with its reason. None of them fails `make ci`.

- The full design misses 450 MHz with an ideal clock in synthesis after two
  attempts on the failing paths: -76.1 ps at best (7 endpoints in the
  estimator fold and the weight unit), and -135.1 ps over 26 endpoints on the
  final RTL, which adds the power clock gates (weight unit, receiver input
  paths and estimator fold). The layout estimate of synthesis misses by
  11 ps. Every unit meets the clock when synthesized and laid out alone, and
  the slack of unchanged units moves by up to about 100 ps between full runs.
  The runs are listed in Synthesis and layout (section Failing paths).
- Gate-level dynamic power at quarter occupancy is 46.1% of full occupancy,
  against the 40% target, after two attempts (68.2% at the first). The
  second attempt gated the clocks of the RAM macros, the region records, the
  sorter array and the store and scheduler word registers. The registers that
  remain on the free-running clock (the sorter drain register, whole
  histogram sets on each write and clear, and the pipelines that load every
  cycle) now hold the ratio above the target. About 333,000 nets are unknown
  for part of the quarter-occupancy window and count as quiet. The runs are
  in Synthesis and layout (section Power).
- There is no layout of the whole design. Layout runs unit by unit, and the
  pair array, vertex finder, sorter and event store only at reduced sizes, so
  paths between units and the real clock and reset trees are timed only in
  synthesis. The layouts of the units that gained clock gates for power were
  not run again.
- That the sorter's holding FIFO never overflows is proven by two proofs
  that compose, one of the scheduler's pushes per region and one of the FIFO
  occupancy under that bound, both at a reduced size that keeps the schedule
  (Formal proofs, section Holding FIFO occupancy). The full-size peak of 196
  of 224 entries is worked out by hand from the same case.
- The fixed latency is shown by separate proofs of the receiver, sequencer
  and packer and a written argument that composes them (Formal proofs,
  section Fixed latency), not by one proof over the chain.
- After a watchdog close, a lane that had no frame in flight discards its
  next frame. With sources that hold a lane's next frame until every lane has
  finished the current one, as one testbench source model did, that lane then
  misses every following region and each is closed by the watchdog. Sources
  that stream each lane on its own recover within two regions through the
  region number check.
- A CRC-clean header whose region number is far ahead makes every lane
  discard its frames until it reaches that number, which can take up to 127
  regions. This follows from the realignment rule of the interface note.
- The interface note does not give the cycle in which a completed region is
  counted. The design counts it about eight cycles after T0 and the model at
  T0, so the tests read the counters only after the regions have drained.
