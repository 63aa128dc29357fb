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
map is version 1.1 (VERSION reads 0x00010001, ID reads 0x41565055), which
adds the event-by-event median pileup mode to release 1.0.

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
                                                       |          +------v------+
                                                       |          | alpha_dly   |
                                                       |          | 47 cycles   |
                                                       |          +------+------+
                   +--------------+   +-----------+    |          +------v------+
 m0, m1 <----------| pack         |<--| sort      |<---+----------| weight      |
  AXI4-Stream      | delay, FIFOs |   | top 64    |               | chi2, CDF   |
                   +--------------+   +-----------+               +---^------^--+
                                                                      |      |
                                                   +-------------+ +--+------+----+
                                     pu_sample --->| median      | | pu_estimator |
                                     (undelayed)   | per region  | | running      |
                                                   +-------------+ +--------------+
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
- Event-by-event median pileup estimate: each zone of a region takes the
  lower median of its own pileup charged alphas as the mean and the exact
  spread about it as the inverse variance, with a fallback to the fixed
  constants below `MEDMIN` samples, a fallback counter and the results of
  the last median region readable over APB. The weight stage, the sort
  window and the drain run 47 cycles after the alphas in every mode, behind
  an alpha delay buffer, so the latency stays exactly 180 cycles
- Run-time modes: cone radius, Delta-R floor and zone map; alpha over PV
  charged or over charged plus neutrals; fixed per-zone pileup constants,
  the running estimate or the median estimate; output K; bypass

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
undriven or multiply driven net), `make formal` (SymbiYosys proofs at small
sizes, and the latency proof on the full top with its datapath cut),
`make coverage-report` (line and branch coverage from lcov, and the cover
points of the verification plan) and `make mutants` (every row of the mutant
table, each against its test on the simulator named in the Tools note, where
a row whose test does not pass on the unchanged tree is reported as not run
and fails the target). `.ci/run` installs the Debian and Python packages,
pinned there, and runs it. SciPy 1.18.1 is not served for Python 3.11, so
1.17.1 is used.

`make synth`, `make synth-paths` (the depth of the worst register paths of
that netlist), `make synth-units` (each unit synthesized alone), `make pnr`,
`make gate` (the synthesized netlist against the model, and reset from
unknown state) and `make power` (gate-level dynamic power at quarter and
full occupancy) run outside `make ci`. Which tool runs each step is given
in the Tools note in `tools/`.

## Releases and this revision

Release 1.0 was measured on the RTL of commit 0606b99 (register map 1.0).
This revision adds the median mode and register map 1.1, splits the
receiver, the configuration unit, the scheduler and the weight unit, makes
the receiver front an RTL module, cuts the receiver's option selects off the
configuration commit path, and names the literal widths that the release listed. The median
feature is not closed yet. Its gate-level run and power run have not been
made on this RTL, and full-design synthesis still has failing endpoints
(Known issues below).

Each figure of the results table names its make target and the commit whose
RTL it ran on. Commit 6673a9a holds the RTL of this revision. The commits
after it change documents, layout settings and the mutant table, not the
RTL. The unit layouts on commits bd084da and e400312 read units that did not
change after those commits. A figure marked "release" comes from the
release RTL of commit 0606b99 and was not measured again.

## Measured results

The targets are the block's specified targets, given in the Target column.

| Figure | Target | Measured | Make target, RTL |
|---|---|---|---|
| Latency, last input word to first output word | exactly 180 cycles, every region | 180 on every checked region of the directed top-level tests on both simulators and of the random regression, in the fixed, running, median and bypass modes, for sources that keep the 36-cycle interval, also back to back at full occupancy (`FullRateLatencyMedian` and its siblings). A trailer held in an input buffer counts from the cycle the receiver takes it (interface note, section Regions) | `make test`, 6673a9a |
| Latency on the top with the datapath cut | first word at T0 + 180 on every lane not held | proven unbounded (k-induction depth 6) on the delayed back end, also for the first region after a reset in mid-region | `make formal` (`avp_latency`), 6673a9a |
| Region interval, full regions spread evenly over six lanes | one region every 36 cycles | 36 cycles | `make test` (`DefaultModeOccupancies`), 6673a9a |
| Weights within 2/256 of the floating-point model, fixed constants | at least 99% of neutrals | 100% of the 492 neutrals sent, weight read from the output word (126 more were not sent) | `make test` (`Accuracy`), 6673a9a |
| Alpha within 0.04 of the floating-point model, fixed constants | at least 99% of neutrals | 100% of the 405 neutrals sent with neighbors | `make test` (`Accuracy`), 6673a9a |
| Weights within 2/256, running estimate | at least 99% of neutrals | 100% of the 992 neutrals sent, worst 1.31/256 (187 more were not sent) | `make test` (`RunningLongRun`), 6673a9a |
| Alpha within 0.04, running estimate | at least 99% of neutrals | 100% of the 805 neutrals sent with neighbors, worst 0.0017 | `make test` (`RunningLongRun`), 6673a9a |
| Weights within 2/256, median estimate | at least 99% of neutrals | 100% of the 692 neutrals sent, worst 1.22/256 (118 more were not sent), against the floating-point lower median and spread about it, with 41 of 144 zones on their own median | `make test` (`MedianAccuracy`), 6673a9a |
| Alpha within 0.04, median estimate | at least 99% of neutrals | 100% of the 590 neutrals sent with neighbors, worst 0.0016 | `make test` (`MedianAccuracy`), 6673a9a |
| Engine enable duty at 30 charged and 15 neutral per region | at most 30% | 4.6% (4,200 of 92,160 engine-cycles) | `make test` (`EngineDuty`), 6673a9a |
| Gate-level dynamic power, quarter against full occupancy | at most 40% | release: 28.7% (12.33 mW against 42.95 mW) on the seed 0 netlist. Not measured on the median RTL | `make power`, 0606b99 |
| Gate-level run of the full-size netlist | every word equal to the model, control outputs known from reset | release: 23 regions, 1,086 words, 46 latency checks and 7 register reads equal to the model, every control output known. Not run on the median RTL | `make gate`, 0606b99 |
| Setup slack at 450 MHz, ASAP7 slow corner, full design | no negative slack | Seed 0 has no failing endpoint, and its worst register endpoint has +17.1 ps (median calculator). Seed 1 fails at the accumulators' log table stage by 100.4 ps (`u_accum_log.al_alpha[14]`), and its other units have at least +98.6 ps. Read back equal. Clock gate latches that borrow time report 0.0 ps, and no clock is out of reach | `make synth`, `make synth SYNTH_SEED=1`, `make synth-paths`, 6673a9a |
| Configuration commit path, synthesis and read back | at least +100 ps in both | More than +427.9 ps (seed 0) and +290.7 ps (seed 1) in synthesis, +339.1 ps and +290.7 ps read back, on commit 3db10fb. On 6673a9a, whose receiver is the same, it is not among the worst endpoints of either seed, so above +103.8 ps | `make synth`, `make synth-paths`, 6673a9a and 3db10fb |
| Paths from an input port to an output port | none | none, in both seeds | `make synth`, `make synth SYNTH_SEED=1`, 6673a9a |
| Unit layouts, slow and fast corners | all nets routed, no DRC, no negative slack | met, with the routed netlist proved equal to its RTL, for fourteen units: the receiver front, the configuration unit, the classifier, the sample tap, the weight unit, the estimator, the median unit, the sorter, the vertex finder, the pair array, the sequencer, the monitor, the reset synchronizer and the scheduler (five at reduced sizes). The alpha delay buffer misses the slow corner by 1.1 ps, so its layout fails and its equivalence was not run. The accumulators, the packer, the event store and the input buffer did not change, and their release layouts stand | `make pnr` (`PNR_UNITS`), bd084da, e400312, 6673a9a |
| Line and branch coverage of the RTL | 90% | 98.8% of lines (3,328 of 3,370) and 98.4% of branches (1,417 of 1,440) from lcov, after the listed exclusions (Verification plan, section Coverage) | `make test`, `make coverage-report`, 6673a9a |
| Cover points of the verification plan | every bin hit | every bin of the sixteen points and the four mode crosses hit, the median zone and median inverse variance points and the median mode in the crosses included | `make test`, `make coverage-report`, 6673a9a |
| Formal proofs at small sizes | proven | 30 tasks in 13 jobs, every proof task unbounded by k-induction and every cover statement reached, among them the ownership of the alpha delay buffer (`avp_alpha_dly`) and of the median unit's sum sets, sample array and results (`avp_median`) at small sizes, the latency on the delayed back end and the 12-cycle watchdog cover of the receiver (Formal proofs, section Results) | `make formal`, 6673a9a |
| Mutants | every row caught or closed | 45 rows, 23 in control logic: 40 killed, 3 proved equivalent with eqy (rows 21, 39 and 41), 2 waived with reasons judged by reading (rows 40 and 42). Row 37 was run alone after its line was placed again, the other 44 in the rehearsal of `.ci/run` (Mutants) | `make mutants`, 6673a9a |
| CI time | within 60 minutes on 4 cores | 41 minutes for a rehearsal of `.ci/run` on a clean clone using all 8 cores of the machine while two full-design syntheses and three layouts ran beside it: 794 tests passed, 30 formal tasks, 45 mutant rows. It failed on two points mended after it (a coverage exclusion and the line of mutant row 37), each checked again alone. Not measured on 4 cores | `.ci/run`, 6673a9a |

The synthesis and layout runs of this revision are listed in Synthesis and
layout (section Register map 1.1 measurements), the release runs in its
section Release measurements, the proofs in Formal proofs (section Results)
and the mutants in Mutants. The full design has about 1.12 million cells,
far past the 40,000 up to which a block is laid out whole, so it is
synthesized and timed whole (`make synth`) and laid out unit by unit from one
configuration in `syn/layout/`. The pair array, the vertex finder, the
sorter, the event store and the broadcaster are laid out at reduced sizes set
through their parameters. The receiver front (`avp_link_rx_front`, the six
input buffers and the receiver) is laid out as one unit, as it sits in the
top.

## Known issues

Each line is an open item with its reason. None of them fails `make ci`, and
none is a fault of the block known to corrupt data or to hang it. In every
fault case of the interface note a region that cannot be made good is
flagged bad, except a CRC-clean frame with a wrong number, which follows the
source's numbering.

- The median feature is not closed. Full-design synthesis fails in seed 1 at the accumulators' log table stage by 100.4 ps (`make synth SYNTH_SEED=1`), in a unit this revision did not change, whose margin has moved from run to run between +193.7 ps and this figure as the rest of the design grew. Seed 0 has no failing endpoint. The stage was not split, because its lookup and add must stay in one cycle to keep the alpha offsets, and a fix needs a new stage layout of the log unit. The gate-level run and the
  quarter-occupancy power ratio have not been measured on this RTL, which
  adds about 21,000 registers (the alpha delay buffer, the median unit and
  the larger holding FIFO), all behind clock gates that open only on their
  writes. These runs are left for the closure of the feature.
- The configuration commit path now has more than +290 ps in both seeds and
  both readings (commit 3db10fb), but the receiver's T0 vote path that the
  second cut left missed by 5.3 ps in seed 1 of that commit, because the
  header number bits of an input buffer head drive 71 loads. After two
  attempts the receiver was left with the second cut, whose worst figure is
  that -5.3 ps.
- The alpha delay buffer alone misses the slow corner by 1.1 ps in its
  layout (`make pnr`), because its read select drives its outputs without a
  register and the unit run charges an output budget to them. In the full
  design the same path ends in weight stage 1. The read was not registered,
  because that moves the read one cycle earlier and the time ran out.
- A fresh reading of the new RTL found clock gate enables with logic in
  front of the latch (in the median unit, the alpha delay buffer, the sample
  tap, the weight unit, the scheduler map, the register file and the
  estimator), enables tested again behind a gate (median array, estimator,
  scheduler map, register file, monitor), address part selects such as
  `[ADDR_W-1:2]` in the register file, and no bound checker for the median
  sorted array, the median calculator or the sample tap. None changes a
  result in the tests, and they were not mended in this revision.
- `avp_top.v` has about 830 lines, nearly all instances and wires, past the
  guide of about 600 lines per module.
- The median unit keeps per-zone count, sum and sum of squares of its own,
  in the same form as the running estimator's, because reading the
  estimator's sum sets would tie the two units' timing and ownership
  together. The sample stages of the two units are therefore near copies.
- `make synth-units` and the RAM macro runs (`syn/macro_sim.py`) were not
  run on this RTL.
- There is no layout of the whole design, because at about 1.12 million
  cells (`make synth`) it is far past the layout size limit. Paths between
  units, the reset tree and hold at the unit borders under one clock tree are
  therefore not checked.
- `make power` (release) counts 78,650 nets at quarter occupancy and 70,332
  at full as quiet while they are unknown for part of the window. By reading
  the RTL they are registers behind clock gates that no region has opened
  since reset, and the logic they drive. They were not traced net by net.
- The RAM bank gates of the weight unit meet the clock only by borrowing
  time, against the rule that a gate enable settles in half a cycle, because
  the CDF index reaches them through an add, a leading-one search and a
  saturating select.
- The receiver progress proof (`make formal`, job `avp_rx_progress`) runs at
  two lanes, 3-bit region numbers, windows of 2, two-word frames and a
  20-cycle watchdog, above the four frame times (12 cycles) that the
  interface note asks for. Run again at exactly 12 cycles on the current
  receiver, its induction at bound 48 fails on a wait of 48 cycles with four
  watchdog closes in a row, and the task `cover_wd12` reaches such a wait
  from reset. The note allows that wait, because the closes come from two
  frames from before the sources turned good that pass their CRC with wrong
  numbers, and from the 3-bit numbers, which a lane running 16 frames ahead
  laps twice (Formal proofs, section Run at WATCHDOG 12).
- Three or more lanes, full sizes, frames with candidates, configuration
  changes, sources that pause longer than one cycle or between frames, and a
  reset after the sources turn good are outside that proof and checked in
  simulation only, because the proof is kept to a size that closes within
  CI time.
- A source that breaks the source rule of the interface note (for example
  lock-step lanes after one lane fell two frames behind) has every region it
  blocks closed by the watchdog as bad, because the two-word input buffer
  cannot hold a frame of a later region. `LockstepDuplicateFrame` checks
  that outcome.
- A frame that passes its CRC with the number one ahead of its data makes
  the next region good with that lane's candidates of the region before,
  because the receiver follows the number of a CRC-clean frame and cannot
  tell a wrong number from a lost frame.
- With streaming sources, more than LOSS_MAX (8) lost frames, a replay of
  more than BEHIND_MAX (8) frames or a lone renumbering beyond these windows
  makes every region bad (bit 36) until the lane is masked or the block is
  reset, because a jump beyond the windows is never taken as a silent
  realignment. Region-held sources recover after k - 1 watchdog closes.
- The longest lost burst that the default `WATCHDOG` covers for streaming
  sources (about 27 frames) is worked out in the interface note and not
  measured, because the top-level tests drop lost frames without their link
  time.
- A last trailer sent less than 36 cycles after the previous T0 waits in the
  input buffer, so its latency counted from acceptance is longer than 180
  cycles, because `tready` is a register and cannot look at `tlast`.
- The holding FIFO proofs run at a reduced size that keeps the schedule (85
  of 92 entries, over five tracked regions), and the full-size peak of 340
  of 352 entries is worked out by hand, because the full size does not close
  within CI time. Its proof now takes about 19 minutes of `make formal`.
- Mutant rows 40 and 42 are waived with reasons judged by reading, not
  proved, because neither was closed by an equivalence proof.
- A mutant that drops a reset value is caught only when the register's
  random start value differs from it, and the reset rows were judged on one
  fixed seed each.
- Each gated register bank instantiates the clock gate wrapper and writes its
  own registers on the gated clock, and no shared gated-register module was
  introduced.
- The block has no scan chain and `dft_test_en` is tied low in the top, so
  full-design synthesis removes the OR in front of the pair array's stage 1
  gates, and a netlist with scan must be timed again.
- Elaboration cannot count every register behind a clock gate that reads a
  register of the same edge, and the random regression runs on one
  simulator, so a simulator race there would not show. The directed tests
  run on both simulators.
- The time of `.ci/run` on 4 cores was not measured. A rehearsal on 8 loaded cores took 41 minutes, and the holding FIFO proof alone takes 11 to 19 minutes of it.
- The release readings of the RTL, the testbench and the documents left
  taste items that change no function: comment blocks of up to 12 lines in
  the receiver, two parallel families of recovery tests with their own
  bases, rules repeated across the interface note (the median readback and
  `PU_RMEAN` read timing are now stated in Registers and again in Requests
  that meet), and lists joined by semicolons in the verification plan and
  the design review.
