Verification plan
=================

We verify the block against one Python transaction-level model, written from
the interface and microarchitecture notes. The model
predicts every output word, bit for bit, from the input frames, their
acceptance cycles and the register writes. A floating-point path in NumPy and
SciPy computes alpha and the weights in double precision from the same integer
inputs, using ``scipy.stats.chi2`` and the closed form ``erf(sqrt(x / 2))`` of
the one-degree-of-freedom CDF, and holds the accuracy targets with the table
and the reference weight that the microarchitecture notes give (section Error
budget). Where the model
and the RTL disagree, the specification decides which one is fixed.

Environment
-----------

The top-level testbench is written in cocotb with pyuvm. Six cocotbext-axi
sources drive the input lanes, two sinks with random backpressure take the
output lanes, and a cocotbext-apb master drives the register port. A
scoreboard compares every output frame with the model, and a latency monitor
checks that the first output word of a region is presented exactly in cycle
T0 + 180 on every lane on which every word of the earlier frames was
transferred before that cycle, which is the condition of the interface note.
Functional coverage is collected with
cocotb-coverage. Workloads are generated regions: a hard-scatter jet over many
pileup vertices with Gaussian z spread and power-law pT, at chosen
occupancies. Inputs that the project writes itself are kept in
``dv/tests/cases``.

The model holds the two-word input buffer of each lane. It predicts
``tready`` in every cycle from the buffer occupancy at the end of the cycle
before, takes the words from the buffers by the rules of the interface note
and names the receiver's cycles as the note does, so T0 is a port cycle. A
trailer held in a buffer by the 36-cycle rule therefore moves T0 and not the
acceptance cycle, and the latency is checked from T0. The scoreboard reports
the first tready mismatches of each lane and counts the rest. On the output
side the model holds the FIFO with its registered ``tready``, the port
register and the backpressure flag, and on the APB side the wait states, the
effect cycle of every write and the commit cycle. Every counter event is
counted in its count cycle, and a counter read returns the events counted up
to two cycles before its read data is taken.

Beside the comparison with the model, the scoreboard checks the rules of
the interface note on its own in every top-level test, so that a fault
shared by the model and the RTL still shows. It reads only the ports and the
APB writes that completed without an error, and takes the region boundaries
(first word, T0 and the number of words each lane has taken from its buffer)
from the model.

- Every output candidate matches an input candidate of its region, and no
  input candidate is matched twice. Charged candidates and every candidate in
  bypass equal their input word with bits 63:58 cleared. A weighted neutral
  keeps eta, phi, identity and quality, and its pT field equals
  ``(pT * w + 128) >> 8`` of its input pT and the weight w in its z0 field.
- Every weight is at most 256 and is zero or a value of the CDF bank that was
  active when the region opened, whenever every entry of that bank was
  written by the test.
- The region runs with the configuration committed before its first word.
  The bypass flag equals the committed ``CTRL.BYPASS``, a good region sends
  ``min(K, passed, 64)`` candidates, and a weighted neutral meets the
  threshold of its zone under the committed zone boundaries.
- The trailers of both lanes agree on the region number, counts and region
  flags, the word count of each lane matches the words sent, each lane holds
  its share of the ranks unless its drop flag is set, ranks fall in pT, a bad
  region sends no candidates and reserved bits are zero.

SystemVerilog checkers are bound to the RTL in every run. They check the
AXI4-Stream and APB handshakes, FIFO overflow and underflow, store bank
and alpha delay buffer ownership, T0 spacing of at least 36 cycles and the fixed latency. The
latency checker is narrower than the interface note. It checks only a lane
on which tvalid was never held low by tready since reset, so it sees fewer
regions than the latency monitor.
The single-port RAM checker (``avp_ram_1rw_chk``) holds the read data, from
the cycle after a read until the next read or a reset, to the word last
written at that address, counting writes in reset and judging only entries
written since power-up.
The two-port RAM checker (``avp_ram_1r1w_chk``) does the same, expects the
old word when a read meets a write of its address, and like the single-port
checker refuses a read in reset.

A reset can come in any cycle, and ``disable iff`` turns a property off only
at the clock edges where the reset is low. A checker property that looks back
N cycles, through ``$past`` or a ``##N`` delay, therefore holds from the N-th
cycle after reset. Each checker counts the cycles since its own reset was
released and enables such a property once the count covers its depth.

The checkers of the median mode hold the units to the rules of the design
note, section Median pileup estimate, each derived apart from the RTL:

- The sample tap (``avp_pu_sample_chk``) takes a sample exactly where a PU
  charged slot has its in-cone bit set, with the slot's alpha and the zone
  found from ``|eta|`` and the zone boundaries of the region's record.
- The sample array (``avp_median_sort_chk``) keeps its valid entries in a
  prefix from entry 0, in ascending order of key, and as many as the samples
  inserted since the last clear. A clear never meets a batch in flight.
- The calculator (``avp_median_calc_chk``) runs one region at a time on
  inputs that hold still, changes its results only after stage 12 and its
  fallback bits only after stage 1, and gives the fallback, the median and
  the inverse variance, saturated at 65535, that the checker computes from
  the same inputs.

The pair engine, the pair array, the sorter, the link receiver and the
pileup estimator have unit testbenches of their own, and the other units have
small unit tests. The estimator bench compares ``pe_run``, ``pe_mean``,
``pe_ivar`` and the register outputs with the model in every cycle. Every
directed test runs on both simulators on fixed seeds in ``make test``. The
random regression runs on the simulator that runs it faster, which the Tools
note names.

The RAM wrappers of the CDF tables and the output delay buffers hold a
behavioral array and a mapping onto the PDK macro models, which is built
when ``AVP_RAM_MACROS`` is defined and is the one that synthesis maps. Most
suites simulate the behavioral array, so ``make test`` also runs the macro
branch on both simulators:

- ``unit_macros/weight`` and ``unit_macros/pack``, the weight and pack unit
  tests with the define and the macro models;
- ``top_macros/1`` and ``top_macros/2``, two shards of the top-level tests
  that the top-level runner lists for the macro suite, those that fill, swap
  and read the CDF tables and keep the delay buffers loaded.

Test plan
---------

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
   * - Bypass
     - Reset state end to end, a full region and a stream of generated
       regions
   * - Default mode
     - Generated regions at full, typical and quarter occupancy; back-to-back
       full regions at 36-cycle spacing; empty regions between full ones
   * - Schedule hazards
     - PV charged at the last store indices (DR-01); last words one cycle
       before T0 (DR-02); neutrals with only PU charged after a full region
       (DR-03)
   * - Pair corner cases
     - Phi seam, pair inside the floor, pair on the cone radius, self pair,
       neutral with no neighbor, sum saturation
   * - Vertex
     - Tie on a bin edge, track on a bin boundary, bin saturation, both
       histogram sets
   * - Input flow
     - Aligned trailers (DR-07), skewed lanes, truncation, CRC error, region
       number mismatch, corrupted header number (DR-17), silent lane and
       watchdog (DR-06), short watchdog limit (DR-20), lost frame and reset in
       mid-traffic (DR-08), a word in the first cycle after reset
   * - Configuration
     - Register map against the C header, commit with a first word and at T0
       (DR-10), writes refused while pending (DR-21), CDF bank swap and busy
       bank wait; STATUS read back to back while regions flow, with table
       commits and LAST_OCC read at T0 + 47 and T0 + 48
       (``StatusWhileRegionsFlow``) and with output
       backpressure (``StatusBackpressureFlag``), and the running estimate
       read across fold slot ends (``EstimateReadAtFoldEnd``); a table write
       after a swap at the T0 of the last of four back-to-back full regions,
       with its first access cycle in S + 1, S + 172 and S + 173, checked
       against the bank being free from S + 173 (``ShadowBankFreeAfterSwap``)
   * - Commit meeting a commit
     - A commit pending over a region takes effect at the end of T0 + 1, the
       next region opens in T0 + 1, and a second COMMIT write completes in
       T0, T0 + 1 or T0 + 2 (``CommitWriteAsCommitTakesEffect``). COMMIT and
       STATUS are read until the model shows no commit pending, and a CTRL
       write is made in that time. Every read, ``apb_pslverr`` and output
       word must equal the model, which absorbs the write in T0 and starts a
       new commit, pending until the next region's T0, for the other two.
   * - Output
     - Sustained backpressure with drops and lost frames (DR-13), K below the
       count
   * - Modes
     - Charged plus neutral alpha with a capped list (DR-15)
   * - Running estimate
     - Zones with one PU slot per region over many regions, against the
       averaged mean and mean square (DR-18, ``RunningOneSlotPerZone``); the
       first two running regions after a mode change, and a bad first running
       region (DR-19, ``RunningFirstRegions``); running, fixed, running at two
       region spacings (DR-11, ``RunningSpacing``); isolated PU charged left
       out of the sums (DR-12, ``RunningIsolatedPileup``); CRC and watchdog
       regions (``RunningBadRegions``); mode changes without an idle gap
       (``RunningModeChanges``); reset in a run (``RunningReset``); a long run
       with the accuracy figures (``RunningLongRun``); the fold at the limits
       of every field, the use rule with gaps and bad regions in the
       estimator unit test
   * - Median estimate
     - After every region the readback registers and counter 31 are read,
       compared with the model and held to the median rule of the
       microarchitecture notes, computed in the test from the model's
       samples. Odd and even sample counts, ties, equal samples and the
       median inside a run of equal alphas, one region at a time, back to
       back at 36 cycles and back to back with one lane carrying up to 45
       candidates (``MedianCountsAndTies``); 1 to 12 equal samples in one
       zone, where 3, 5, 6, 10 and 12 samples saturate the inverse variance
       at 65535 (DR-M2, ``MedianEqualSamples``); one sample,
       MEDMIN - 1 and MEDMIN samples, MEDMIN of 1, 6 and 48 with 47 and 48
       samples, and MEDMIN written as 0 (``MedianSampleCounts``); 48
       neutrals, no charged, an empty and a truncated region, where every
       zone falls back (``MedianNoSamples``); samples in one zone only
       (``MedianOneZone``); a CRC error, bypass with PUMODE 2, and the charged
       plus neutral mode (``MedianBadAndBypass``)
   * - Mode changes
     - Fixed, median, running and median by commits at T0 under traffic
       without an idle gap, then the same with 150 cycles between regions,
       with the running estimate read and its restart after median regions
       checked (``MedianModeChanges``); PUMODE 3 in the default, charged plus
       neutral and bypass modes and in a bad region, counter 30, and a
       running region after it that restarts (``ReservedPumode``)
   * - Median registers
     - MEDMIN storing rule, reset values, writes to the readback registers
       refused, reads of ``MED_IVAR``, ``MED_STAT``, ``MED_COUNT`` and
       ``MED_MEAN`` with their first access cycle in T0 + 129 and T0 + 130,
       reads of counter 31 with their data taken in T0 + 130 and T0 + 131,
       a MEDMIN write set up in the first cycle after reset and readback reads
       set up there after a median region (``MedianRegisters``)
   * - Schedule of the median mode
     - Running regions with samples back to back at 36 and at 47 cycles, so
       that a fold slot meets the next regions' samples (DR-M1,
       ``RunningBackToBack``); ten back-to-back full regions in each mode,
       with two latency checks per region at exactly T0 + 180 (DR-M3,
       ``FullRateLatencyFixed``, ``FullRateLatencyRunning``,
       ``FullRateLatencyMedian`` and ``FullRateLatencyBypass``); twelve
       back-to-back full regions with 144 passing candidates in bypass
       (``FullRegionsBypass``) and with all 48 row slots taken by 24 neutrals
       and 24 sampled PU charged in the median mode (DR-M4,
       ``FullSlotsMedian``)
   * - Ports
     - All six lanes at one word a cycle for a full region, alone and for six
       regions back to back, with T0 and the latency from the last trailer's
       acceptance checked against the held cycles (``FullRateLanes``); random
       output ``tready`` throttling at 10, 30 and 60% over 36 regions
       (``OutputThrottling``); reset in mid-traffic followed by a word on every
       input lane with both output ``tready`` low, an APB read and an APB
       write, each in the first cycle after reset (``FirstCycleOnEveryPort``,
       which passes); a register write that its master drops in reset, and a
       write and a counter read whose access phase is held through reset and
       must complete one wait state after the first cycle after reset
       (``ResetDuringTransfer``); a
       reset with a commit pending over an open region, then a STATUS read set
       up in the first cycle after reset, the shadow registers read back and a
       region run with the reset configuration (``ResetWithCommitPending``);
       two table reads of one entry at a bank swap in cycle S, after a region
       that the watchdog closes with a commit pending, with the two banks
       loaded with different weights (``TableReadAcrossSwap``). The read with
       its first access cycle in S must return the entry of the bank that
       becomes active and complete in S + 4, without waiting for the bank.
       A second read, set up in the cycle after the first completes, must
       return the entry of the bank that was active before the swap and
       complete by S + 177.
       The scoreboard checks the Reset section in every cycle of every test:
       ``tready``, ``tvalid`` and ``apb_pready`` low until the first cycle
       after reset, and ``tready`` high in that cycle.
   * - Reset and look-back
     - With the reset configuration and sinks that are always ready, a region
       with two candidates on each lane, then ``rst_n`` low from T0 + 176 for
       one and for two cycles and from T0 + 177 for one cycle, so that the
       reset falls between the packer read and the first output word. No
       word of the region may leave the ports, and a region sent after each
       reset is compared with the model (``ResetBeforeFirstWord``). An ID read
       whose master holds the transfer through a reset of one and of two
       cycles, asserted in its setup cycle and in its first access cycle, must
       return the ID, and a region follows each case
       (``ResetDuringRegisterRead``). Both tests run with every checker bound.
   * - Recovery
     - Each case runs twice, with lanes that stream on their own
       (``Independent...``) and with sources that hold each lane's next frame
       until every lane has finished the current one (``Lockstep...``): a lost
       frame and a repeated frame at region 245 and across the wrap at 255; a
       CRC-clean number 100 ahead, then right numbers; wrong numbers E + 1,
       E - 1 and E - 2, also across the wrap; a number two ahead; a source that
       restarts at 0 alone for four regions; a header accepted in the closing
       cycle of a watchdog close; a stopped lane that the lane mask drops after
       three watchdog closes; a reset with lanes in different phases, then the
       lane dropped from and returned to the mask. Every region is compared
       with the model. A test also fails when a region of the other lanes is
       missing, when the bad regions differ from those that the interface note
       gives for its faults, or when the watchdog closes a region that the note
       does not close. With repeats on one lane the lock-step source falls two
       frames behind and breaks the source rule of the note, so
       ``LockstepDuplicateFrame`` checks only what the note states for such a
       source: a region closed by the watchdog sends no candidate, and a good
       region carries only candidates sent under its number and none of a
       closed region. A further test gives a region whose only clean frame
       comes from a lane that leaves the mask by a commit at that region's T0,
       once with R invalid and that lane delivering last, and once with R
       valid and that lane delivering first a number two ahead of E. The
       first commit leaves no aligned lane in the mask and so drops R, and the
       second keeps it. The trailers of that region and of the two after it are
       checked against the note (``RegionNumberAtMaskCommit``). A watchdog close with one lane
       holding a header one ahead and another lane silent, after which a
       header at d = -BEHIND_MAX - 1 must be taken on the holding lane and
       discarded on the silent one, so the close raised m on the silent lane
       alone (``HeldHeaderKeepsLateness``). Four regions with a CRC error,
       each with PV charged and a capped neighbor list in the charged plus
       neutral mode, and reads of counters 6 and 7 with their data taken in
       T0 + 48 and T0 + 49 (``PileupCountersOnBadRegions``).
   * - Recovery windows
     - Each case runs with streaming sources (``Streaming...``) and with
       region-held sources (``RegionHeld...``), which send every lane's frame
       of region n, a lost frame being simply not sent, before any frame of
       region n + 1. Faults on one lane in mid-traffic: lost bursts of 1, 2, 3
       (across the wrap), 8 and 9 frames; a frame repeated 1, 2 and 3 times,
       and replays of 2 (across the wrap) and 8 frames; CRC-clean numbers
       E + 1, E + 2, E + 100 and E - 2; corrupted headers that fail the CRC
       with E + 1, E + 2 and 100 off either way; a lone restart at 0 where 200
       was due, until the lane mask drops the lane. Faults on all lanes: a
       common restart and a common skip of two regions. Then a reset while a
       lane recovers from a lost burst, with three lanes inside their frame,
       which ends on a tie of three lanes against three, and faults on two
       lanes in nearby regions. The test works out the region numbers, the bad
       regions and the watchdog closes from its faults and the recovery tables
       of the interface note, reads them from the output trailers, and checks
       that every good region carries only candidates that it sent under that
       region's number. ``WATCHDOG`` keeps its reset value of 1,024 cycles.
   * - Realignment of unaligned lanes
     - Every lane sends its frame of step r from cycle 5 + 36 r with one to
       four candidates, so a lost frame costs its link time, and the sinks are
       always ready. Lane 2 loses LOSS_MAX + 1 frames
       (``UnalignedLostBurst``) or replays BEHIND_MAX + 1
       (``UnalignedReplay``), so every region after the fault is bad. After 16
       regions ``rst_n`` is low for two cycles while the sources go on, 30
       regions later lane 2 leaves the mask, and 8 regions later it enters
       again. A lone source that numbers its lane 20 ahead, then a reset
       (``UnalignedRenumbering``). After the reset at the start, a frame at
       d = 0 that fails its CRC, followed by a loss of LOSS_MAX + 1 frames and,
       once the lane is aligned, a replay of BEHIND_MAX + 1 frames
       (``UnalignedAfterCrcError``). A replay of 20 frames on lane 2, then a
       reset, so that the lane's first header after the reset is far behind
       while the other lanes are at E (``UnalignedFarReplay``). Each test
       states its bad regions from the costs in the Recovery section of the
       interface note (k + 2 after a reset and k + 1 after mask entry for a
       lane k ahead, one region for a lane behind). It checks that the
       regions at the ports equal the model's, that the stated regions are
       bad and that every later good region carries exactly the candidates
       that the lanes in the mask sent for it. It also checks in the model
       that lane 2 starts at the distance that the test is written for, so
       that a change in the stimulus timing shows as such.
   * - Common jumps of unaligned lanes
     - Every frame has zero to three candidates, the sinks are always ready
       and ``WATCHDOG`` keeps its reset value. After ``rst_n`` is low for one
       to three cycles, every lane sends a one-word frame and then a frame
       numbered X, which the first region takes with R invalid, and every
       lane then sends six frames that start 40, 9 or 100 behind E, or 2 or
       40 ahead of it (``ResetRestart...``). With only lane 0 in the mask,
       three regions align it, all lanes enter the mask, lanes 1 to 5 send a
       one-word frame, and every lane then jumps 40 behind or ahead
       (``MaskEntryRestart...``). The frames are sent in the slots of the
       realignment tests, except in ``StreamingResetRestart``,
       ``StreamingMaskEntryRestart`` and ``RegionHeldMaskEntryRestart``,
       which use the sources of their names.
       From the Far behind headers and Recovery sections of the interface
       note, the region of the jumped frames is bad with bit 36 and the five
       after it are good and carry every lane's candidates. The tests also
       check that at most two regions are bad and that the ports equal the
       model. The receiver unit tests ``test_far_behind_*`` check the
       decision cycle by cycle against the unit model: the discard two cycles
       after another lane's take at E or discard behind, the take two cycles
       after the last lane shows its header, no region opened by a deferral,
       a silent lane, a lane late by several watchdog closes, a stray frame
       during a pause, one-word frames under the 36-cycle rule, events in the
       T0 cycle, a mask commit and number wrap.
   * - Counters
     - Reads in mid-traffic whose data is taken one cycle before, in and one
       cycle after the first cycle that shows the count of a region, for the
       counters counted in T0 + 5, T0 + 47 and in the broadcast beats
       (``CountersAtTheirCycle``). Each cause of counter 9 (the discard after
       reset, a behind one-word frame and a repeated frame, the rest of a frame
       cut by a watchdog close, the discard after mask entry), read with its
       data taken in K + 1 or K + 2 of the model's count cycle K, and both
       non-causes, checked against a count kept from the note
       (``DiscardCounterCauses``). Behind headers at d = -8 and -2, at -9 after
       a watchdog close, and a header at -9 that is taken
       (``DiscardCounterBehindWindow``)
   * - CDF table entries
     - Every entry of both banks is written with a table whose value at each
       index differs from its neighbors and from the entries at the same
       low address in the other three quarters, then read back over APB
       against the values written and the model. The reads visit the four
       quarters at each low address in turn, back to back, with two to six
       idle cycles after them, or followed by a write of a new value to an
       entry of the same or another quarter that is read later in the pass.
       A commit swaps the banks, the other bank is loaded and read the same
       way while regions weigh with the first, and the first bank is read
       again after the second swap. The test fails unless all 1,024 entries
       of each bank were read (``CdfEveryEntry``)
   * - CDF quarters on the weight path
     - Four regions of four PV charged and 48 neutrals in their cones. The
       zone means are set from the model's alphas between the nearer and the
       farther neutrals, and the zone inverse variances range from 256 to
       16,384, which spreads the CDF indices over all four quarters. Two
       regions weigh with each bank, loaded with tables on which a read of
       the wrong quarter gives another weight. Every candidate is sent and
       compared at the output lanes. The test fails unless each quarter was
       reached on even and odd slots (both weight lanes, one table copy
       each) of both banks (``CdfQuartersBothLanes``)
   * - Output delay buffers
     - In bypass, four back-to-back regions of 72 candidates with distinct
       words, each sending 64, which write and read every entry of both lane
       buffers. The test fails unless all 264 words reached the ports. Four
       more regions follow with 10% random backpressure, then four more with
       both output lanes stopped for 40 cycles inside a frame, and the drop
       and lost-frame counters are read (``DelayBufferFullRegions``)
   * - Targets
     - Fixed latency on every region; accuracy against the floating-point
       path in the default and median modes (``Accuracy``,
       ``MedianAccuracy``); accuracy in the median mode with at least 90% of
       the zones on their own median over at least 1,000 neutrals sent, from
       90 regions of 96 charged and 12 neutral at eta 240 to 560 with zone
       boundaries 330, 400 and 470 and MEDMIN 3, where the zones that fell
       back must also equal counter 31 (``MedianOwnAccuracy``); engine enable
       duty at 30 charged and 15 neutral per region
   * - RAM macros
     - The weight and pack unit tests and the top-level macro suite with the
       RAM wrappers mapped to the macro models (section Environment)
   * - Random regression
     - At least 1,275 regions on five fixed seeds, see below
   * - Random recovery regression
     - At least 1,200 regions of resets, lane mask changes, common jumps and
       lone-lane faults on three fixed seeds, see below

Random regression
-----------------

Five tests (``RandomRegression1`` to ``4``, seeds 201 to 204, and
``RandomRegressionMedian``, seed 205) each run until 255 regions have
completed, and fail if 500 regions sent do not get there.
Both CDF banks are loaded first, one with the standard table and one with
the same table rounded to multiples of 8. Each region then draws:

- Occupancy: empty, up to 6 charged and 4 neutral, the quarter, power,
  typical and full workloads, 97 to 120 charged with 30 to 64 neutral, a
  uniform draw up to 110 and 60, or one of the phi seam, lonely neutral and
  floor pair regions.
- Lane split: random, round robin, or skewed onto one to three lanes with
  empty frames on the others.
- Input error, on one random lane in 12% of regions: CRC error, a clean
  header number off by 1, 2, 3, 56 or 128, a corrupted header number with a
  CRC error, a one-word frame, or a silent lane. After a silent lane the next
  region is held back past the watchdog limit, so that the watchdog closes the
  region.
- Gap before the region: none, 1 to 40 cycles or 40 to 300 cycles.

In 12% of regions a reconfiguration starts in the background. It waits for the
last commit, writes CTRL (one of four modes with equal chance: bypass or
running estimate, each with or without the charged plus neutral mode, default,
or charged plus neutral, with K from 0 to 127) and a random subset of
the cone, floor, zone boundaries, z0 windows, pileup means and inverse
variances, thresholds, watchdog limit, lane mask, backpressure limit,
averaging shift and 4 to 40 CDF entries, then writes COMMIT 1 to 120 cycles
later, wherever the traffic is. ``RandomRegressionMedian`` adds the median
mode, at twice the chance of the others, and PUMODE 3 to the draw, gives a
bypass commit any PUMODE, and writes MEDMIN (0, 1, 2, 3, 4, 6, 12, 48 or 63)
in 30% of its reconfigurations. A watchdog limit of 0, 40 or 80 is kept for
one commit only. Output backpressure changes every 30 regions (0 to 50% of
cycles), and 2% of regions start a full stall of both output lanes for 60 to
500 cycles, which drops words and loses frames. Input gaps change with it
(0 to 30% of cycles). Each lane queues its frames on its own, as independent
sources do.

Every output word of every region is compared with the model, and the
invariants above are checked on every region with at least one output frame
(a region whose frames were lost on both lanes has nothing to check). The
latency is checked as the latency monitor checks it in every test. The five
tests run in ``make test``. One run of the first four, on an older RTL that
had the running estimate but not yet the registered ports, the recovery rules
of the receiver, the clock gates of every pipeline stage or the median mode,
gave the figures below. No figures are recorded for
``RandomRegressionMedian``.

.. list-table::
   :header-rows: 1

   * - Test
     - Regions
     - Bad
     - Regions checked by the invariants
     - Output words compared
     - Latency checks
   * - ``RandomRegression1``
     - 257
     - 35
     - 237
     - 3,707
     - 455
   * - ``RandomRegression2``
     - 258
     - 33
     - 214
     - 3,832
     - 373
   * - ``RandomRegression3``
     - 258
     - 17
     - 222
     - 2,437
     - 417
   * - ``RandomRegression4``
     - 258
     - 26
     - 236
     - 3,675
     - 456

In the first four tests the mode of each commit is drawn from bypass,
default, charged plus neutral and running estimate, so runs of running regions of random length, with and
without bad regions inside them, fall between the other modes.

Random recovery regression
--------------------------

Three tests (``RecoveryRegression1`` to ``3``, seeds 301 to 303) run episodes
of 6 to 35 frames per lane until at least 400 regions have completed. The
configuration keeps its reset values (bypass, K = 64 and a ``WATCHDOG`` of
1,024 cycles) apart from the lane mask, and every frame carries one to three
candidates. Each episode draws the pacing of its sources (streaming, paced on
36-cycle slots, or region-held), the share of cycles with output backpressure
(0, 10 or 30%) and with input gaps, and one of five kinds:

- A common jump of every lane, ahead by 1 to 8 or 9 to 127, or behind by 1 to
  8 or 9 to 128, with the far jumps behind drawn most often. It comes on
  lanes that gave a good region, right after a reset in an idle cycle, right
  after one to three lanes enter the mask again, or right after every lane
  has left the mask and entered it again. In half of them each lane's first
  frame of the jump is held back by 0 to 30 cycles, so that the lanes show
  their headers apart.
- A fault on one lane: a lost burst or a replay of 1 to 12 frames, a repeated
  frame, a single wrong number with a clean or a failing CRC, a lone
  renumbering, a frame delayed by 60 to 2,500 cycles, a corrupted CRC or a
  one-word frame. A quarter of them come right after a reset and a quarter
  right after the lane's own mask entry, where a backlog of 2 to 100 older
  frames joins the draw. There the lanes' frames are held back apart as
  above in half of the episodes, and in 30% of them a second lane's frame at
  E is a one-word frame or fails its CRC.
- A reset of one to three cycles in mid-traffic, half of them followed by a
  common jump within three regions.
- One or two lanes that leave the mask and return, silent while outside or
  sending on their slots, with or without a one-word frame for the entry
  discard, some with a common jump as they return. In some episodes the
  lanes jump far behind right after a reset while one lane is silent, and
  the lane mask drops that lane after one to three watchdog closes.
- Right after a reset, four lanes far behind, one lane 126 or 127 ahead
  with a clean frame and one lane silent past the watchdog limit. The close
  gives R the number of the lane ahead, so the four lanes judge their
  deferred headers again at 0 to 3 from the new E, most often at 1.

Some episodes also stall both output lanes for 60 to 400 cycles. An episode
ends when the block is idle, and the test resets the block when it is not
idle three times ``WATCHDOG`` plus 3,000 cycles after the sources have
finished. Before every episode other than a reset in mid-traffic, the block
is reset, or every lane leaves the mask and enters it again, unless the last
region of the episode before was good with every lane's candidates. Counters
0, 1, 8, 9 and 18 to 29 are read after every episode.

The scoreboard compares ``tready`` and every output word with the model, and
the bound checkers and the latency monitor run as in every test. A common
jump with no other fault in its episode is also checked at the ports alone.
After the good region of the step before the jump, at most two regions may be
bad before a good region that carries exactly the candidates that every lane
sent for one step under the new numbering. A jump behind by at most
BEHIND_MAX must give no bad region and lose exactly the steps up to E, and
any other jump must lose no more steps than it has bad regions. The tests run
with the random regression, in its shards and on its simulator (see the Tools
note).

Coverage
--------

``make test`` builds every Verilator model with line coverage, and
``make coverage-report`` reports line and branch coverage of the files in
``rtl/avp_top.f`` from the coverage files of that run. ``make coverage`` runs
the Verilator half of the tests again on its own for the same report.

- Verilator's coverage tool writes each coverage file as lcov data on its own,
  because points of differently rooted hierarchies (unit tests, top level) do
  not merge in one call. lcov merges the files and gives the figures.
- A point is a branch when the coverage tool writes it as one. It does so for
  every point of a line that holds more than one point, so the arms of an if
  and the two sides of a conditional operator count, and a case item on a line
  of its own counts as a line.
- A build of ``avp_top`` that runs no test adds every point with a zero count,
  so a unit that no test reaches still counts against the total.
- The macro suites feed the report too, so the RAM wrappers count the points
  of both branches. Each wrapper is also built alone at its default size with
  ``AVP_RAM_MACROS`` defined and no test, which adds the points of its macro
  branch with a zero count. The macro models are not in the file list and are
  not counted.
- The goal is 90% of lines and 90% of branches, judged on lcov's counts. The
  target fails below the goal, and also when lcov prints no figure or a test
  wrote no coverage file.

Exclusions are listed with their reasons in ``dv/coverage_exclusions.txt``.
A line names a file, a line span of a file, or a cover bin
(``cover:POINT/BIN``, with shell wildcards). A span also gives the text of its
first line, or a part of it, in double quotes, because an edit above the span
moves it onto other code. The report prints every file and span that it
excluded with the first excluded line. It fails when a span's first line no
longer holds the quoted text, and when an exclusion matches nothing.

Cover points
------------

The top-level tests collect the cover points below with cocotb-coverage. Each
point is named after its row and has the row's bins. A collector samples the
model after every cycle, so a bin counts what the model predicted and the
scoreboard then compared at the ports.

- Region points are sampled once per completed region. Neighbor list length
  uses the list that the region formed in any mode, and K is sampled for good
  regions only.
- Neutral weight and Neutral outcome are sampled once per weighed neutral of
  a good region outside bypass. A neutral with no neighbor in the cone counts
  as no neighbor whatever its threshold.
- Pair class is sampled once per good region outside bypass, with the set of
  classes that its row and neighbor pairs met, so its hits count regions.
- Commit sorts each commit by when the COMMIT write completed: while no region
  is open (while idle), in the T0 cycle (at T0), or before a region that it
  then waited for (pending over a region).
- A table write waits on a busy bank when it takes a wait state while a
  region that reads the shadow bank is open or completed within the last 178
  cycles.
- Recovery counts a lane that discards its first frame after reset, a header
  behind the last region number, and a lane entering the mask.
- Output FIFO counts a frame whose first word is written to an empty FIFO and
  every drop, lost frame and rise of the sustained-backpressure flag.
- Median zone and Median inverse variance are sampled once per zone of a
  good median region, from the model's samples. A zone with samples below
  MEDMIN falls back, and the other zones count by the parity of their sample
  count. The inverse variance of a zone that does not fall back is saturated
  when the multiply and shift reach 65536, and otherwise clamped when the
  spread is below one per sample.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - Charged kept per region
     - 0, 1 to 29, 30 to 95, 96, truncated
   * - Neutral kept per region
     - 0, 1 to 14, 15 to 47, 48, truncated
   * - Neighbor list length
     - 0, 1 to 8, 9 to 95, 96, capped
   * - Alpha mode x pileup mode x bypass
     - All legal combinations
   * - Neutral weight
     - 0, 1 to 127, 128 to 255, 256
   * - Neutral outcome
     - Kept, below threshold, no neighbor
   * - Pair class
     - Skipped by bin test, outside cone, inside cone, inside floor, across
       the phi seam
   * - Region error
     - None, CRC, region number, watchdog, two at once
   * - Recovery
     - Discard after reset, realignment discard, lane mask entry
   * - Output FIFO
     - Empty at frame start, word dropped, frame lost, sustained backpressure
   * - Commit
     - While idle, pending over a region, at T0, refused write while pending
   * - CDF bank
     - Swap, no swap without a write, write waiting on a busy bank
   * - K
     - 0, 1, below count, 64
   * - Region spacing
     - Exactly 36, 37 to 72, longer
   * - Median zone
     - No sample, below MEDMIN, odd count, even count
   * - Median inverse variance
     - Clamped, saturated, from the spread

All legal combinations are the sixteen settings of ``CTRL`` bit AMODE, the
two PUMODE bits and BYPASS, because the register map refuses none of them.
Mode (bypass, default, charged plus neutral, running estimate, median) is also
crossed with Charged kept per region, Neutral kept per region and Region
spacing. A region with PUMODE 3 counts as default or charged plus neutral. Every bin can
be reached from the ports.

Every test exports its points, and the coverage report adds up the directed
shards (``top/``) of the Verilator run and prints every point and cross with
its hits per bin. The macro suite repeats some of their tests and is left
out. The report fails when a point of this table was not collected, when its
bins differ from the table, or when a bin is neither hit nor excluded with
its reason.

CI time
-------

``make ci`` must finish well inside 120 minutes on a machine with 2 cores.
The top-level tests dominated ``make test``, because each of the four
top-level shards built its own Verilator model of the whole design at -O0
and then simulated at 70 to 220 ns of design time per second. We now build
that model once per run, at -O1, in a folder that the shards share, and each
shard keeps its results and coverage file in its own folder. The unit models
stay at -O0, because their builds are short and their tests shorter. The
random regression runs on the second simulator alone (see the Tools note).

The timings of this section up to the whole-run table were taken by hand on
the RTL before the registered ports, to choose the build options, and were
not repeated. ``RandomRegression1`` (53 us of design time) took 27 s on the
second simulator and 41 s on the shared -O1 Verilator model, each pinned to
2 cores beside the other.

The model builds below were each pinned to 2 cores of the 8-core build
machine while other work ran on it. Build CPU time includes the Verilator run
itself, about 60 s of one core. The speeds are of the same top-level tests,
and they vary with the load.

.. list-table::
   :header-rows: 1

   * - Verilator build of the whole design, with line coverage
     - CPU time
     - Simulation speed
   * - -O0
     - 287 to 293 s
     - 70 to 220 ns/s
   * - -O1
     - 450 s
     - 1,400 to 2,000 ns/s

The suites below ran through the ``make test`` runner with ``--jobs 2`` and
line coverage, pinned to 2 cores of the 8-core build machine while other work
loaded it, so the wall times are longer than on an idle 2-core machine. The
first Verilator shard includes the shared build, and the second waited for
it. The runner now starts such waiting shards after the unit tests.

.. list-table::
   :header-rows: 1

   * - Suite
     - Verilator (s)
     - Second simulator (s)
   * - ``top/1``
     - 427
     - 18
   * - ``top/2``
     - 414
     - 22
   * - ``top/3``
     - 41
     - 25
   * - ``top/4``
     - 32
     - 23
   * - ``top_random/1``
     - not run
     - 54
   * - ``top_random/2``
     - not run
     - 51
   * - All of the above
     - 555 s wall, 673 s CPU
     -

Before the change the same directed tests cost four -O0 builds
(4 x 293 s) and at least 436 s of Verilator simulation (95 us of design time
at 220 ns/s), at least 1,610 s of CPU, or 13 to 14 minutes on 2 cores. With
the shared -O1 build they cost about 510 s, and the random regression about
110 s more. The mutant rows of the top-level tests build their own models and
also use -O1, which is cheaper for them because each runs every test of its
module.

The macro suites build a second -O1 Verilator model of the whole design,
with the macros, which their two shards share. They were timed on their own
together with ``unit/pack`` and ``unit/weight``, with ``--jobs 2`` and line
coverage on the 8-core machine, not pinned, while other work loaded it. The
run took 223 s of wall time and 770 s of CPU. The first Verilator shard
includes the shared build (about 200 s), and the second waited for it. The
coverage report builds the two wrappers again with the macros, which took
16 s. On a clean clone on 8 cores, ``.ci/run`` took 1,398 s with the macro
suites, against 864 s before them, and on 4 of the cores it took 2,022 s.

.. list-table::
   :header-rows: 1

   * - Suite
     - Verilator (s)
     - Second simulator (s)
   * - ``top_macros/1``
     - 223
     - 19
   * - ``top_macros/2``
     - 87
     - 16
   * - ``unit_macros/weight``
     - 19
     - 8
   * - ``unit_macros/pack``
     - 12
     - 3

Four unit suites (``clock_gate``, ``config``, ``sort`` and
``store_classify``) took 154 s of wall time and 240 s of CPU on both
simulators under the same conditions. Their models are unchanged. The other
unit suites, lint, elab, formal, the coverage report and the mutants were
not timed here.

The whole of ``.ci/run`` is timed on a clean clone, pinned to the cores
given, and includes the installation of the Debian and Python packages. The
runs below are those recorded so far. The last three are on the release
RTL, each pinned to 2 cores of the 8-core machine while synthesis, layout
and power runs loaded the other cores.

.. list-table::
   :header-rows: 1

   * - Run
     - RTL
     - Cores
     - Time
     - Tests
     - Formal tasks
     - Mutant rows
   * - Fresh clone, ``taskset -c 0,1`` on the 8-core machine beside other
       work, 187% of one core on average
     - before the clock gates of the second power measurement
     - 2
     - 47 min (46:59)
     - 420
     - 16
     - 34
   * - The CI run that landed before commit 7218e66, on the CI machine
     - an earlier RTL, before the receiver and timing changes that led up to
       commit 7218e66
     - not recorded
     - 41 min (2,486 s)
     - not recorded
     - not recorded
     - not recorded
   * - Fresh clone of commit 952849f, ``taskset -c 0-3`` on the 8-core machine,
       with gate-level runs on the other four cores
     - commit 952849f, the RTL with the receiver recovery windows
     - 4
     - 51 min (3,077 s)
     - 662
     - 24
     - 30
   * - Fresh clone of commit 2b1636e, ``taskset -c 0,1``, 189% of one core
     - the release RTL
     - 2
     - 89 min (5,342 s)
     - 670
     - 24
     - 30
   * - Fresh clone of commit bae01f6, ``taskset -c 6,7``, 189% of one core
     - the release RTL, one more receiver unit test
     - 2
     - 90 min (5,370 s)
     - 672
     - 24
     - 30
   * - Fresh clone of commit 7599c19, ``taskset -c 0,1``, 191% of one core
     - the release RTL, mutant rows on the second simulator
     - 2
     - 48 min (2,874 s)
     - 672
     - 24
     - 30
   * - Fresh clone of commit 6673a9a, all 8 cores, beside two full-design
       syntheses and three unit layouts
     - register map 1.1, the median mode and the delayed back end
     - 8
     - 41 min
     - 794
     - 30
     - 45 (row 37 failed to map and was run alone after its fix)
   * - Fresh clone of commit 6c5de5e, ``taskset -c 0-3``, beside synthesis,
       layout and power runs on the other four cores
     - the median closure, RTL of commit d2d2aee
     - 4
     - 21 min (1,281 s)
     - 807
     - 32
     - 49

Later RTL added tests and formal tasks and changed the mutant table, so an
earlier time is no bound for the present run. In the run of commit bae01f6
the tests took 33 minutes, the proofs 16 and the mutant rows 39 on
Verilator. The mutant rows then moved to the second simulator, which gave
every row the same result without a model build per row (Tools note).
In the run of commit 7599c19 the tests took 28 minutes, the proofs 11 and
the mutant rows 8. In the run of commit 6673a9a the tests took 21 minutes, the proofs 12
(the holding FIFO proof alone about 11) and the mutant rows about 7. It was
not repeated on 4 cores. The run of commit 6c5de5e on 4 cores passed every
target, and the run before it, on the same RTL but for the alpha delay
buffer, failed only on a coverage exclusion whose line had moved.
