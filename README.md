# Avens-PUPPI

Avens-PUPPI is a fixed-latency pileup-per-particle identification (PUPPI)
processor for a level-1 trigger ASIC. It takes up to 96 charged and 48 neutral
candidates of one detector region on six 64-bit AXI4-Stream lanes, finds the
primary vertex, evaluates all 4,608 neighbor pairs on a 16 x 8 engine array,
weights every neutral by its local pileup shape, and returns up to 64 weighted
candidates on two output lanes. It accepts one region every 36 cycles and
presents the first output word of a region exactly 180 cycles after the
region's T0, on a lane that has transferred the words of its earlier frames.
For a source that keeps the 36-cycle interval, T0 is the cycle of the
region's last input word. The target clock is 450 MHz on ASAP7. The register
map is version 1.0 (VERSION reads 0x00010000, ID reads 0x41565055).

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

- Every port registered: a two-word buffer on each input lane, registered
  output lanes and APB port, and no path from an input to an output
- Six input lanes with CRC-32 check, region framing, truncation at 96 charged
  and 48 neutral, a watchdog, and recovery by an expected region number that
  discards a replay of up to 8 frames, holds a header one ahead for a lost
  frame, realigns a lane after up to 8 lost frames by a confirmed hold and
  takes the region number by plurality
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
- Clock gates per engine row, per storage group and on the data registers of
  every pipeline stage, monitors for occupancy, errors and gating duty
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
- Design review: the findings and the tests that check them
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
random regression of at least 1,020 regions on the simulator named in the
Tools note, on fixed seeds, with line coverage on Verilator), `make elab`
(synthesis reads the design and reports no unintended latch, loop, or
undriven or multiply driven net), `make formal` (SymbiYosys proofs at small sizes),
`make coverage-report` (line and branch coverage from lcov, and the cover
points of the verification plan) and `make mutants` (every row of the mutant
table, each against its test, where a row whose test does not pass on the
unchanged tree is reported as not run and fails the target). `.ci/run` installs the Debian
and Python packages, pinned there, and runs it. SciPy 1.18.1 is not served
for Python 3.11, so 1.17.1 is used.

`make synth`, `make synth-paths` (the depth of the worst register paths of
that netlist), `make pnr`, `make gate` (the synthesized netlist against the
model, and reset from unknown state) and `make power` (gate-level dynamic
power at quarter and full occupancy) run outside `make ci`. Which tool runs
each step is given in the Tools note in `tools/`.

## Measured results

Each figure names the make target that measured it and the RTL it was
measured on. The targets are the block's specified targets, given in the
Target column.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, last input word to first output word | exactly 180 cycles, every region | 180 on every checked region of the directed top-level tests on both simulators and of the random regression, for sources that keep the 36-cycle interval. A trailer held in an input buffer counts from the cycle the receiver takes it (interface note, section Regions) | `make test` |
| Latency on the top with the datapath cut | first word at T0 + 180 on every lane not held | proven unbounded (k-induction depth 6), also for the first region after a reset in mid-region | `make formal` (`avp_latency`) |
| Region interval, full regions spread evenly over six lanes | one region every 36 cycles | 36 cycles | `make test` (`DefaultModeOccupancies`) |
| Weights within 2/256 of the floating-point model, fixed constants | at least 99% of neutrals | 100% of the 492 neutrals sent, weight read from the output word (126 more were not sent) | `make test` (`Accuracy`) |
| Alpha within 0.04 of the floating-point model, fixed constants | at least 99% of neutrals | 100% of the 405 neutrals sent with neighbors | `make test` (`Accuracy`) |
| Weights within 2/256, running estimate | at least 99% of neutrals | 100% of the 992 neutrals sent, worst 1.31/256 (187 more were not sent) | `make test` (`RunningLongRun`) |
| Alpha within 0.04, running estimate | at least 99% of neutrals | 100% of the 805 neutrals sent with neighbors, worst 0.0017 | `make test` (`RunningLongRun`) |
| Engine enable duty at 30 charged and 15 neutral per region | at most 30% | 4.6% (4,200 of 92,160 engine-cycles) | `make test` (`EngineDuty`) |
| Gate-level dynamic power, quarter against full occupancy | at most 40% | 28.5% (12.21 mW against 42.79 mW) on the seed 0 netlist of the RTL of commit 7218e66 (before the receiver recovery windows and the configuration split), after the same full-occupancy warm-up. 78,709 and 70,390 nets were unknown for part of the window (Synthesis and layout, section Power) | `make power` |
| Gate-level run of the full-size netlist | every word equal to the model, control outputs known from reset | 23 regions, 1,086 words and 46 latency checks equal to the model, no unknown control output or output word bit, on the seed 0 netlist of the present RTL (and on that of commit 7218e66 before it) | `make gate` |
| Setup slack at 450 MHz, ASAP7 slow corner, full design | no negative slack | no failing endpoint in two runs, seeds 0 and 1, on the present RTL (run again after the last receiver text change, with the same figures): worst register endpoint +31.1 ps and +25.4 ps with an ideal clock, 0 ps by the layout estimate, latches that borrow time at 0.0 ps (+60.5 ps and +43.2 ps on the older RTL before the windows) | `make synth`, `make synth SYNTH_SEED=1` |
| Paths from an input port to an output port | none | none, in both runs on the present RTL | `make synth`, `make synth SYNTH_SEED=1` |
| Unit setup slack alone, ideal clock | at least +150 ps | on the older RTL before the receiver recovery windows, at least +147 ps at every register endpoint of every unit but one: the receiver's region number pick, -67.2 ps from unit inputs at the 889 ps port budget (+153.4 ps and +121.9 ps in the full design on the current RTL, seeds 0 and 1, from `make synth`); below +150 ps also at unit input-to-output paths (receiver, monitor counter read, `avp_power`) and latches that borrow time (Synthesis and layout, section Registered ports and unit margin) | unit synthesis of `make pnr` |
| Unit layouts, slow and fast corners | all nets routed, no DRC, no negative slack | met for all sixteen laid-out units on the RTL of commit 7218e66 (before the receiver recovery windows and the configuration split), five of them at reduced sizes, and every routed netlist proved equal to its RTL (`avp_power`, which has no register, is not laid out alone) | `make pnr` |
| Line and branch coverage of the RTL | 90% | 98.6% of lines (2,885 of 2,927) and 98.4% of branches (1,254 of 1,274) from lcov, after the listed exclusions, which take out the reciprocal, mantissa log and exponent log table ROMs (Verification plan, section Coverage), in the CI run of commit 952849f (the present RTL) | `make test`, `make coverage-report` |
| Cover points of the verification plan | every bin hit | every bin of the fourteen points and the mode crosses hit (10 of 10 cover checks), in the same CI run | `make test`, `make coverage-report` |
| Formal proofs at small sizes | proven | 24 tasks in 11 jobs, every proof task unbounded by k-induction and every cover statement reached, the receiver progress proof included (progress within 37 cycles, depth 39); all 24 passed in the CI run of commit 952849f (Formal proofs, section Results) | `make formal` |
| Mutants | every row caught or closed | 30 rows, 15 in control logic, of the 42 drawn, after twelve whose lines are gone were removed (rows 5, 6, 8, 11, 14, 17, 25, 27, 28, 31, 34 and 36): 25 killed, 3 proved equivalent with eqy (rows 21, 39 and 41), 2 waived with reasons (rows 40 and 42, judged by reading, not proved), on the final RTL with the rewritten receiver and the split configuration unit, in 19 minutes with four copies at a time | `make mutants` |
| CI time | well inside 120 minutes, and within 60 minutes on 4 cores | 51 minutes (3,077 s) for `.ci/run` on a clean clone of commit 952849f (the present RTL) pinned to 4 cores of an 8-core machine, with gate-level runs on the other four: 662 tests passed, 24 formal tasks, 30 mutant rows. Not measured on 2 cores this round (Verification plan, section CI time) | `.ci/run` |

The unit layouts and the reduced sizes are listed in Synthesis and layout
(section Unit layout), the power and gate-level runs in the same note
(section Power and gate-level simulation), the proofs in Formal proofs
(section Results) and the mutants in Mutants. The full design is over 40,000
cells, so it is synthesized and timed whole and laid out unit by unit from
one configuration in `syn/layout/`. The pair array, the vertex finder, the
sorter, the event store and the broadcaster are laid out at reduced sizes set
through their parameters.

## Known issues

Each line is an open item with its reason. None of them fails `make ci`.

- Alone, some units stay below the +150 ps target. The receiver's region
  number pick was at -67.2 ps from its unit inputs at the 889 ps port budget
  (the lane mask and a trailer word) on the older RTL before the receiver
  recovery windows. In the full design both inputs are registers, and the
  pick has +153.4 ps and +121.9 ps there on the current RTL. Input-to-output
  paths carry both port budgets: the receiver's ``rx_t0`` (+24.9 ps), the
  monitor's counter read (+103.8 ps) and the combinational ``avp_power``
  (+14.8 ps). Gates whose enable comes through logic from a unit input
  borrow time and report 0.0 ps.
- The full design meets 450 MHz with +25.4 ps at the worst register endpoint
  (seed 1, a receiver lane state behind the option select of the cycle after
  T0), which is below the run-to-run spread of about 100 ps seen before. The
  same netlist timed again as written puts the commit path of the
  configuration unit at -9.9 ps, where the synthesis report gives +38.3 ps.
  A mend that registers the option vector of each lane at T0 is proposed in
  Synthesis and layout (section Receiver recovery windows) and has not been
  made.
- The unit timing, layout and power figures in this README were measured
  before the recovery windows (BEHIND_MAX, LOSS_MAX and the confirmed hold)
  were added, because ``make pnr`` has not been run on the new receiver and
  ``make power``, started on the seed 0 netlist of the present RTL, had not
  finished its timing runs after about 75 minutes (its two gate-level runs
  passed). The full synthesis and ``make gate`` have, with the figures
  above. Of the unit runs only the synthesis step of
  ``make pnr PNR_UNITS=avp_link_rx`` ran on it, seed 0. Its layout estimate
  puts the receiver's input-to-``rx_t0`` path at both 889 ps port budgets at
  -43.5 ps, against -25.8 ps for the receiver before the recovery windows.
  The +24.9 ps given above for the same path is the timing with an ideal
  clock of the receiver before the recovery windows (Synthesis and layout,
  section Registered ports and unit margin), so the two figures of the
  earlier receiver are two measures of one path. Two
  manual runs of the same synthesis with 80 ps input delays, as from the
  input buffer registers, met the clock on every path and were not repeated.
- Apart from that receiver run, no unit synthesis has been run on the RTL
  after commit 7218e66 (the test enable on every clock gate, the receiver
  recovery windows and the configuration split). The unit margins come from
  two earlier RTLs: the receiver, the configuration unit, the monitor, the
  broadcaster and the classifier from the RTL of commit 7218e66, and the
  other units from the RTL of the registered ports, before the second round
  of receiver timing changes (Synthesis and layout, section Registered ports
  and unit margin).
- Gate-level power counts 78,709 nets at quarter occupancy and 70,390 at full
  as quiet while they are unknown for part of the window: registers behind
  clock gates that no region of the workload opened since reset (vertex bin
  groups, the running estimate in the default mode, buffer rows), and the
  logic they drive. This was judged by reading, not traced net by net.
- There is no layout of the whole design. Layout runs unit by unit, and the
  pair array, vertex finder, sorter, event store and broadcaster only at
  reduced sizes.
- The receiver progress proof (``avp_rx_progress``) runs at two lanes,
  3-bit region numbers, BEHIND_MAX and LOSS_MAX of 2, frames of two words
  and a watchdog of 20 cycles, about four frame times. With streaming sources
  that send agreeing numbers it proves, by k-induction at depth 39, that a
  region completes without the watchdog within 37 cycles. Three or more
  lanes, full size, frames with candidates and configuration changes after
  the sources turn good are not covered. With a watchdog of 12 cycles the
  wait of 78 cycles and six closes in a row found before is still reached,
  which is why the interface note asks for a watchdog of four frame times.
- A source that breaks the source rule of the interface note (section
  Errors and recovery, Sources), for example one that steps all lanes
  together, one frame each, after one lane fell two frames behind, makes the
  lanes wait on each other. Every region it blocks is closed by the watchdog
  as bad, for as long as the source keeps that order, so the link carries no
  good region then. ``LockstepDuplicateFrame`` injects that case and checks
  the stated outcome (no candidate of a closed region reaches a good one).
  Streaming and region-held sources keep the rule.
- The interface note gives the longest lost burst that the default
  ``WATCHDOG`` covers for streaming sources (about 27 frames at the nominal
  pace) from the link time of the lost frames. The top-level tests drop lost
  frames without their link time, so that figure is worked out, not
  measured.
- A source that sends a region's last trailer before 36 cycles have passed
  since the previous T0 has it accepted into the input buffer, and its
  latency counted from that acceptance is longer than 180 cycles, because
  ``tready`` is a register and cannot look at ``tlast``.
- The holding FIFO proofs run at a reduced size that keeps the schedule. The
  full-size peak of 196 of 224 entries is worked out by hand from the same
  case.
- Two files stand near the rule of about 600 lines of logic per module and
  were not split further: ``avp_link_rx.v`` (646 lines that are neither blank
  nor comment, ports included) and ``avp_config.v`` (645, of them 86 lines of
  ports). A split of the receiver's region number stages into a module of
  their own was proposed by the RTL reading and not made.
- In the weight unit the CDF index reaches the enables of the RAM bank clock
  gates through an add, a leading-one search and a saturating select. It
  meets the clock only because the gate latch borrows time, against the rule
  that a gate enable settles in half a cycle. Registering the index, or
  gating the four macros on the read enable alone, would end it. Neither was
  done.
- The release readings of the RTL, the testbench and the documents found
  more taste items (comment length in the receiver, repeated rules in the
  interface note, repeated test shapes in the new recovery tests) that were
  not mended.
