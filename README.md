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
  frame, realigns a lane after up to 8 lost frames by a confirmed hold,
  realigns a lane at any distance after a reset or lane mask entry, takes a
  restart of every source at any distance also while the lanes are
  unaligned, and takes the region number by plurality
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
unit test and the directed top-level tests on both simulators, the weight and
pack unit tests and a top-level macro suite again on both simulators with the
RAM wrappers mapped to the PDK macro models, and the random regression of at
least 1,020 regions and the random recovery regression of at least 1,200 on
the simulator named in the Tools note, on fixed seeds, with line coverage on
Verilator), `make elab`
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
Register map 1.1 adds the median mode. Its first RTL (commit 6673a9a) was
tested at the top level but missed the clock in one synthesis seed and was
not run at gate level. The median closure revision closes it: the log table lookup and the
add after it are in separate stages, so the alphas come one cycle later
(H + 75) and the alpha delay buffer holds them 47 cycles, the buffer's read
is registered, the median unit counts its samples in their first stage, one
sum-set module serves the median unit and the running estimator, each input
buffer keeps a copy of the CRC field for the trailer compare, and the median
sorted array, calculator and sample tap have bound checkers. The alpha
delay buffer holds no register that no logic reads, and elaboration stops
outside the delays for which it is correct. The latency is still exactly
180 cycles in every mode, and no value at the ports changed.

An earlier revision realigns an input lane whose source is further
from the other lanes than the recovery windows reach. A lane is unaligned
after a reset and after it enters the lane mask, until a frame that it took
at the expected number passes its CRC, and an unaligned lane takes a jump
ahead at any distance by a confirmed hold. R is dropped when a mask change
leaves no aligned lane in the mask. Commit 4562fdd holds its RTL.

The revision before this one mends how an unaligned lane judges a header
behind the expected number. The revision before that discarded it at any distance, so lanes
that jumped back together after a reset or a lane mask entry (a restart of
their sources) were all discarded, and no region formed, or the watchdog
closed every region. Every lane now discards only within the behind window
of its lateness count, and a header further behind on an unaligned lane
waits in its buffer, opening no region, until the other lanes show whether
R still describes them: it is discarded once a lane of the mask took a frame
at the expected number or discarded one as behind, and taken once every
lane has shown its header with neither (interface note, section Far behind
headers). The weight unit selects the median constants after its stage 3
subtract, and the receiver's settled judgement applies R's valid last, both
for timing. The register map and the latency did not change. Commit 30f7eb1
holds its RTL.

This revision changes no RTL, so commit 30f7eb1 still holds the RTL. The RAM
wrappers map onto the PDK macro models when `AVP_RAM_MACROS` is defined, as
synthesis, layout and the equivalence check define it, and no CI run
simulated that branch, so a fault in it (the address quarter select of the
single-port wrapper inverted) passed every test. `make test` now runs the
weight and pack unit tests and a top-level macro suite with the macro models
on both simulators, and the coverage report counts the macro branch. The new
top-level tests `CdfEveryEntry`, `CdfQuartersBothLanes` and
`DelayBufferFullRegions` write and read every CDF table entry and delay
buffer entry through the ports, in both builds. Bound checkers of the two
wrappers hold the read data to a shadow of the words written. Mutant row 64
is that fault, killed by the top-level macro suite, and sixteen more one-line
faults of the macro branches were applied to copies (Mutants, section Faults
in the macro branches).

Each figure of the results table names its make target and the commit whose
RTL it ran on. Commits 08aadf2 and 6e15fde have the RTL of commit 30f7eb1. Commit d2d2aee holds the RTL of the median closure revision
before the realignment one. Commit ddff3cd has the same RTL. Commit f54b88e
differs from it only in the alpha delay buffer (two unread registers that
synthesis removed, a second test of the read enable, no range guard) and in
comments. A figure marked "release" comes from commit 0606b99, one marked
6673a9a or 132a1ff from the first median RTL (the two have the same RTL).

## Measured results

The targets are the block's specified targets, given in the Target column.

| Figure | Target | Measured | Make target, RTL |
|---|---|---|---|
| Latency, last input word to first output word | exactly 180 cycles, every region | 180 on every checked region of the directed top-level tests on both simulators and of the random regression, in the fixed, running, median and bypass modes, for sources that keep the 36-cycle interval, also back to back at full occupancy (`FullRateLatencyMedian` and its siblings). A trailer held in an input buffer counts from the cycle the receiver takes it (interface note, section Regions) | `make test`, 08aadf2 |
| Latency on the top with the datapath cut | first word at T0 + 180 on every lane not held | proven unbounded (k-induction depth 6) on the delayed back end with the alphas at H + 75, also for the first region after a reset in mid-region | `make formal` (`avp_latency`), 08aadf2 |
| Region interval, full regions spread evenly over six lanes | one region every 36 cycles | 36 cycles | `make test` (`DefaultModeOccupancies`), 08aadf2 |
| Weights within 2/256 of the floating-point model, fixed constants | at least 99% of neutrals | 100% of the 492 neutrals sent, weight read from the output word (126 more were not sent) | `make test` (`Accuracy`), 08aadf2 |
| Alpha within 0.04 of the floating-point model, fixed constants | at least 99% of neutrals | 100% of the 405 neutrals sent with neighbors | `make test` (`Accuracy`), 08aadf2 |
| Weights within 2/256, running estimate | at least 99% of neutrals | 100% of the 992 neutrals sent, worst 1.31/256 (187 more were not sent) | `make test` (`RunningLongRun`), 08aadf2 |
| Alpha within 0.04, running estimate | at least 99% of neutrals | 100% of the 805 neutrals sent with neighbors, worst 0.0017 | `make test` (`RunningLongRun`), 08aadf2 |
| Weights within 2/256, median estimate on the block's own medians | at least 99% of neutrals | 100% of the 1,080 neutrals sent, worst 1.19/256, against the floating-point lower median and spread about it, with 345 of 360 zones (95.8%) on their own median and counter 31 at 15 | `make test` (`MedianOwnAccuracy`), 08aadf2 |
| Alpha within 0.04, median estimate on the block's own medians | at least 99% of neutrals | 100% of the 1,080 neutrals sent, worst 0.0021 (958 with neighbors) | `make test` (`MedianOwnAccuracy`), 08aadf2 |
| Weights and alpha, median estimate with mostly fallback zones | at least 99% of neutrals | 100% of the 692 neutrals sent within both targets, worst 1.22/256 and 0.0016, with 41 of 144 zones on their own median and the rest on the fixed constants | `make test` (`MedianAccuracy`), 08aadf2 |
| Engine enable duty at 30 charged and 15 neutral per region | at most 30% | 4.6% (4,200 of 92,160 engine-cycles) | `make test` (`EngineDuty`), 08aadf2 |
| Gate-level dynamic power, quarter against full occupancy, default configuration | at most 40% | 29.3% (12.98 mW against 44.27 mW) on the seed 0 netlist, 106,204 and 97,727 nets unknown for part of the window. Realignment revision (4562fdd): 29.3%. Median closure (f54b88e): 29.2%. Release: 28.7% | `make power`, 30f7eb1 |
| Gate-level dynamic power, quarter against full occupancy, median mode | at most 40% | 41.0% (18.21 mW against 44.41 mW), missed. 40.9% on the first median RTL (132a1ff). Every zone falls back at full occupancy, while quarter regions compute the alphas of the pileup charged that the median needs (Synthesis and layout, section Median closure measurements) | `make power POWER_MODE=median`, f54b88e and 132a1ff |
| Gate-level run of the full-size netlist | every word equal to the model, control outputs known from reset | 33 regions (10 in the median mode), 1,480 words, 66 latency checks and 35 register reads equal to the model, every control output known on all 10,320 cycles from an unknown start, on the seed 0 netlist | `make gate`, 30f7eb1 |
| Setup slack at 450 MHz, ASAP7 slow corner, full design | no negative slack | No failing endpoint in either seed. Worst register endpoint +153.5 ps in seed 0 (estimator fold stage) and +113.1 ps in seed 1 (median calculator stage 3, from its copy of the median), read back equal. Clock gate latches that borrow time report 0.0 ps, and no clock is out of reach. The first synthesis of the far-behind change missed by 35.1 ps in seed 0 (weight stage 3 from `md_run`) and 4.8 ps in seed 1 (receiver option vector from the lane mask), which the two timing mends close (Synthesis and layout, section Far-behind header measurements) | `make synth`, `make synth SYNTH_SEED=1`, `make synth-paths`, 30f7eb1 |
| Configuration commit path and receiver T0 vote path | at least +100 ps | Commit path +422.3 ps (seed 0) and +337.0 ps (seed 1), receiver option registers +236.0 ps and +200.9 ps | `make synth`, 30f7eb1 |
| Paths from an input port to an output port | none | none, in both seeds | `make synth`, `make synth SYNTH_SEED=1`, 30f7eb1 |
| Unit layouts, slow and fast corners | all nets routed, no DRC, no negative slack | met, with the routed netlist proved equal to its RTL, for the two units whose RTL changed in the far-behind revision, the receiver front and the weight unit. The median unit's layout of the realignment revision (4562fdd), and those of the median closure (ddff3cd, f54b88e) and earlier for the other units, stand, because their RTL did not change | `make pnr` (`PNR_UNITS`), 30f7eb1 |
| Line and branch coverage of the RTL | 90% | 98.8% of lines (3,407 of 3,449) and 98.4% of branches (1,507 of 1,532) from lcov, after the listed exclusions (Verification plan, section Coverage), with the macro branch of the RAM wrappers counted and every one of its 19 lines and 10 branches hit by the macro suites | `make test`, `make coverage-report`, 6e15fde |
| Cover points of the verification plan | every bin hit | every bin of the sixteen points and the four mode crosses hit | `make test`, `make coverage-report`, 08aadf2 |
| Formal proofs at small sizes | proven | 32 tasks in 13 jobs, every proof task unbounded by k-induction and every cover statement reached, among them the receiver jobs with the aligned state and far-behind decision of the lanes (`avp_link_rx`, `avp_rx_progress`), the ownership of the alpha delay buffer at small and full size (`avp_alpha_dly`), the median unit's sum sets, sample array and results (`avp_median`) and the latency on the delayed back end (Formal proofs, section Results) | `make formal`, 08aadf2 |
| Mutants | every row caught or closed | 50 rows, 26 in control logic: 45 killed, 3 proved equivalent with eqy (rows 21, 39 and 41), 2 waived with reasons judged by reading (rows 40 and 42). Rows 60 to 63 were drawn from the sum-set module, and row 64 is a fault of the macro branch of the single-port RAM wrapper, killed by the top-level macro suite | `make mutants`, 6e15fde |
| CI time | within 60 minutes on 4 cores | 34 minutes (2,022 s) for `.ci/run` on a clean clone on 4 cores (`taskset -c 0-3`) of the 8-core machine, and 23 minutes (1,398 s) on all 8: 1,000 tests passed, 32 formal tasks, 50 mutant rows, in both runs. The revision before took 14 minutes (864 s) on 8 cores, before the macro suites | `.ci/run`, 97e5c4b and 6e15fde |

The synthesis and layout runs of the RTL of 30f7eb1 are listed in Synthesis and
layout (section Far-behind header measurements), the earlier ones in its
sections Receiver realignment measurements, Median closure measurements,
Register map 1.1 measurements and Release measurements, the proofs
in Formal proofs (section Results) and the mutants in Mutants. The full
design has about 1.12 million cells, far past the 40,000 up to which a block
is laid out whole, so it is synthesized and timed whole (`make synth`) and
laid out unit by unit from one configuration in `syn/layout/`. The pair
array, the vertex finder, the sorter, the event store and the broadcaster
are laid out at reduced sizes set through their parameters. The receiver
front (`avp_link_rx_front`, the six input buffers and the receiver) is laid
out as one unit, as it sits in the top.

## Known issues

Each line is an open item with its reason. None of them fails `make ci`, and
none is a fault of the block known to corrupt data or to hang it. In every
fault case of the interface note a region that cannot be made good is
flagged bad, except a CRC-clean frame with a wrong number, which follows the
source's numbering.

- The median mode misses the power target: its quarter-occupancy dynamic
  power is 41.0% of full (`make power POWER_MODE=median`, commit f54b88e,
  and 40.9% on 132a1ff), against at most 40%. Quarter regions fill their
  free row slots with pileup charged, whose alphas the median needs, so the
  pair array and the back end work on those slots as well as the neutral
  ones, while full regions leave no slot to the pileup charged. The two
  figures are measurements of the RTL as built, and no mend was tried in
  this revision. Gating the weight unit's lanes on neutral slots would save
  part of the difference, and the rest is the median's own work. The fixed
  configuration meets the target (29.2%).
- The median-mode power run was made on the netlist of commit f54b88e and
  not repeated on this revision's RTL (30f7eb1), because a pair of timer runs
  takes about 40 minutes and 13 GB. The default-mode pair was repeated on
  30f7eb1 (29.3%).
- In the median-mode power run every zone of the full-occupancy regions
  falls back, because full regions fill every row slot with neutrals and
  leave no pileup charged to sample. The median unit therefore works only in
  the quarter-occupancy run of that pair.
- The median unit's index stage reads the zone counts at H + 109 and the
  sorted array at H + 110 with no cycle to spare, now that the alphas come
  at H + 75. Elaboration stops if the schedule include moves the samples
  later, so a change there needs a new stage layout of the median front.
- The median calculator's stage 3 (the byte products of the median) is the
  worst register endpoint of the full design in seed 1, with +113.1 ps, and
  has +157.6 ps in seed 0 (`make synth`, 30f7eb1). Its margin from the select
  register had moved between +17.5 ps and +184.7 ps over earlier draws, and
  to -10.3 ps in one draw of an earlier version of the realignment change,
  so stage 3 multiplies a copy of the median registered in stage 2. Its
  products were not split further.
- Alone, the weight unit's stage 3 reads `md_mean` at the 889 ps input
  budget and misses by 62.2 ps, and the receiver's option registers miss by
  105.9 ps from the lane mask (receiver front) and 248.1 ps from `rx_tcrc`
  (receiver alone, `make synth-units`, 30f7eb1). In the full design these
  paths start at registers and have at least +200.9 ps (the receiver option
  registers in seed 1). The receiver alone also has input-to-output paths
  down to -162.3 ps, which it never has in the top, where it is laid out
  with its buffers.
- A fresh reading of the median RTL found clock gate enables with logic in
  front of the latch (in the median unit, the alpha delay buffer, whose new
  read gate adds one more, the sample tap, the weight unit, the scheduler
  map, the register file and the estimator) and enables tested again behind
  a gate (median array, estimator, scheduler map, register file, monitor).
  None changes a result in the tests, and they were not mended.
- The copy of the CRC field in the input buffers is checked against the word
  by a checker assertion in simulation only. The receiver progress proof
  cuts the CRC compare, so the copy is not in its state. The receiver's unit
  testbench drives the copy itself, so only the top-level tests send it
  through the buffers.
- No test resets the block between a median region's writes into the alpha
  delay buffer and its reads with the buffer's checker bound, so the reset of
  the checker's per-entry valid bits is checked by reading only.
- The full-size proof of the alpha delay buffer runs with one lane and narrow
  data words, and the read start was proved at delays of 8, 47 and 48 only.
  Elaboration accepts delays from 3 to 73, but at 73 a write and the last
  read of an entry fall in one cycle, which the checker and the proof flag,
  so they hold the buffer to 72.
- A reading of this revision's RTL left these, none of which changes a
  result in the tests: the median index adds three zone counts and a
  decrement in one stage and the sum-set square update three adds in series
  (both meet the clock in synthesis), `T_W / 2` is named in four places, the
  commit bit of the register file is still a bare bit 0, the copy in the
  input buffers' skid register is not kept apart in synthesis, and
  `sq_walpha_v` and `sq_walpha_tag` enter the alpha delay buffer only for
  its checker. Several checker assertions restate the RTL's own expression
  instead of an independent rule (`a_valid_pipe` of the median calculator,
  `a_take` and `a_pair` of the sample tap, `a_read_out` of the alpha delay
  buffer), and `a_crc_copy` cannot fail in simulation, because the copy and
  the word travel in one buffer vector.
- The top-level suites are split into shards by test name. On Verilator the
  name filter of a shard matches by pattern, so the shard that holds
  `Accuracy` also runs `MedianAccuracy`, and Verilator runs that test twice
  (111 directed tests against 110 on the other simulator). No test is lost.
- `avp_top.v` has about 830 lines, nearly all instances and wires, past the
  guide of about 600 lines per module.
- There is no layout of the whole design, because at about 1.12 million
  cells (`make synth`) it is far past the layout size limit. Paths between
  units, the reset tree and hold at the unit borders under one clock tree are
  therefore not checked.
- `make power` on commit 30f7eb1 counts 106,204 nets at quarter occupancy
  and 97,727 at full as quiet while they are unknown for part of the window
  (106,005 and 97,522 on 4562fdd, 78,650 and 70,332 at the release), most of
  them in the vertex finder, the median unit (22,248) and the estimator
  (12,341). By reading the RTL they are registers behind clock gates that no region has opened since reset,
  and the logic they drive. The median unit's share is the sum sets and
  results that a default-mode run never opens. They were not traced net by
  net.
- The RAM bank gates of the weight unit meet the clock only by borrowing
  time, against the rule that a gate enable settles in half a cycle, because
  the CDF index reaches them through an add, a leading-one search and a
  saturating select.
- The receiver progress proof (`make formal`, job `avp_rx_progress`) runs at
  two lanes, 3-bit region numbers, windows of 2, two-word frames and a
  20-cycle watchdog, above the four frame times (12 cycles) that the
  interface note asks for. Run again at exactly 12 cycles on the receiver
  before its lanes gained their aligned state, its induction at bound 48
  failed on a wait of 48 cycles with four watchdog closes in a row, and the
  task `cover_wd12` reaches such a wait from reset, also on this revision.
  The note allows that wait, because the closes come from two frames from
  before the sources turned good that pass their CRC with wrong numbers, and
  from the 3-bit numbers, which a lane running 16 frames ahead laps twice
  (Formal proofs, section Run at WATCHDOG 12).
- Three or more lanes, full sizes, frames with candidates, configuration
  changes, sources that pause longer than one cycle or between frames, and a
  reset after the sources turn good are outside that proof and checked in
  simulation only, because the proof is kept to a size that closes within
  CI time.
- Lanes that jump back together, far behind R, while a lane of the mask
  sends nothing, wait with no region open and no watchdog close until that
  lane sends or is masked, so the block then shows no output and no
  watchdog count. A deferral opens no region, because the watchdog closes it
  would bring move R and m together and leave the headers as far behind as
  before, and they cost the frames that follow a stray far-behind frame
  during a pause of the sources. The interface note states the outcome
  (section Recovery), and the receiver unit test
  `test_far_behind_mask_drops_silent_lane` checks it.
- The receiver unit testbench compares `tready` with its model only on lanes
  whose `tvalid` is high. The lane's pop signal follows whatever word sits on
  an idle lane, and a stale word that reads far behind would make the result
  depend on the other lanes, which says nothing about the receiver. The
  top-level tests compare `tready` at the ports in every cycle.
- The far-behind checker assertions restate the receiver's own structure
  (lane flags, one register stage, the lane's judgement) instead of the
  port-cycle rule of the interface note, which only the model comparison of
  the unit and top-level tests checks.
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
  on an aligned lane makes every region bad (bit 36) until the block is
  reset or the lane leaves the mask, because an aligned lane never takes a
  jump beyond the windows as a silent realignment. After the reset, or when
  the lane enters the mask again, it realigns at the cost that the interface
  note states. Region-held sources recover from lost frames after k - 1
  watchdog closes.
- A region-held source that numbers one lane two or more frames apart from
  the others is not realigned: the watchdog closes every region until the
  lane is masked, because such a source cannot send one lane's frames ahead
  of the others'. The interface note states it. `RegionHeldLoneRestart`
  checks it for an aligned lane, and the case after a reset is not tested.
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
- An equivalence run of the weight unit's stage 3 mend, made during this
  revision with the equivalence strategy of the mutant jobs (SAT, depth 5),
  was reported to pass a version with the arms of a select swapped, which
  the SMT strategy caught. Two small designs with swapped arms failed under
  the SAT strategy when tried again, so the report was not reproduced, and
  mutant rows 21, 39 and 41 were not run again with the SMT strategy.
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
- When a reset is asserted in the cycle after a RAM read, the macro branch
  of a wrapper goes on showing the word of the read before, where the
  behavioral array shows the new word (Synthesis and layout, section RAM
  macros). A reading of the weight unit and the packer found that neither
  takes read data then, and the wrapper checkers judge no read word across a
  reset. The RTL was not changed.
- Four one-line faults of the macro branches survive every run (Mutants,
  section Faults in the macro branches). Clocking all four CDF macros of a
  table copy on every access, and loading the read bank on writes, change no
  port. Driving the macro enable from the wrapper enable, and dropping the
  held word of the two-port wrapper, show only while the test enable is
  high, which the top ties low and no test drives. No assertion checks that
  each macro clock gate opens only in the cycles of its quarter.
- The macro suite of the top level is a list of tests in the top-level
  runner, and the unit suites with the macros are a list of units in the test
  runner, so a new test or unit that uses a RAM wrapper runs with the macros
  only once it is added there.
- The time of `.ci/run` on 2 cores was not measured for this revision. On 4
  cores it took 34 minutes, and on 2 cores the release took 48 minutes.
- The release readings of the RTL, the testbench and the documents left
  taste items that change no function: comment blocks of up to 12 lines in
  the receiver, two parallel families of recovery tests with their own
  bases, rules repeated across the interface note (the median readback and
  `PU_RMEAN` read timing are now stated in Registers and again in Requests
  that meet), and lists joined by semicolons in the verification plan and
  the design review.
