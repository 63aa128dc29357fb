Verification plan
=================

We verify the block against one Python transaction-level model, written from
the interface and microarchitecture notes without reading the RTL. The model
predicts every output word, bit for bit, from the input frames, their
acceptance cycles and the register writes. A floating-point path in NumPy and
SciPy computes alpha and the weights in double precision from the same integer
inputs, using ``scipy.stats.chi2`` and the closed form ``erf(sqrt(x / 2))`` of
the one-degree-of-freedom CDF, and holds the accuracy targets. Where the model
and the RTL disagree, the specification decides which one is fixed.

Environment
-----------

The top-level testbench is written in cocotb with pyuvm. Six cocotbext-axi
sources drive the input lanes, two sinks with random backpressure take the
output lanes, and a cocotbext-apb master drives the register port. A
scoreboard compares every output frame with the model, and a latency monitor
checks that the first output word of every region is presented exactly 180
cycles after its last input word. Functional coverage is collected with
cocotb-coverage. Workloads are generated regions: a hard-scatter jet over many
pileup vertices with Gaussian z spread and power-law pT, at chosen
occupancies. Inputs that the project writes itself are kept in
``dv/tests/cases``.

Beside the comparison with the model, the scoreboard checks the rules of
the interface note on its own in every top-level test, so that a fault
shared by the model and the RTL still shows. It reads only the ports and the
APB writes that completed without an error, and takes the region boundaries
(first word and T0) from the model.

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
ownership, T0 spacing of at least 36 cycles and the fixed latency.

The pair engine, the pair array, the sorter, the link receiver and the
pileup estimator have unit testbenches of their own, and the other units have
small unit tests. The estimator bench compares ``pe_run``, ``pe_mean``,
``pe_ivar`` and the register outputs with the model in every cycle. Every
directed test runs on both simulators on fixed seeds in ``make test``. The
random regression runs on the simulator that runs it faster, which the Tools
note names.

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
       bank wait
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
   * - Targets
     - Fixed latency on every region; accuracy against the floating-point
       path; engine enable duty at 30 charged and 15 neutral per region
   * - Random regression
     - At least 1,020 regions on four fixed seeds, see below

Random regression
-----------------

Four tests (``RandomRegression1`` to ``4``, seeds 201 to 204) each run until
255 regions have completed, and fail if 500 regions sent do not get there.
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
last commit, writes CTRL (bypass with or without the charged plus neutral
mode, default or charged plus neutral, K from 0 to 127) and a random subset of
the cone, floor, zone boundaries, z0 windows, pileup means and inverse
variances, thresholds, watchdog limit, lane mask, backpressure limit,
averaging shift and 4 to 40 CDF entries, then writes COMMIT 1 to 120 cycles
later, wherever the traffic is. A watchdog limit of 0, 40 or 80 is kept for
one commit only. Output backpressure changes every 30 regions (0 to 50% of
cycles), and 2% of regions start a full stall of both output lanes for 60 to
500 cycles, which drops words and loses frames. Input gaps change with it
(0 to 30% of cycles). Each lane queues its frames on its own, as independent
sources do.

Every output word of every region is compared with the model, and the
invariants above are checked on every region with at least one output frame
(a region whose frames were lost on both lanes has nothing to check). The
latency is checked on every lane whose output FIFO was empty when the
region's frame started, which is the condition of the interface note. A run
of the random suites on the current RTL, with the running estimate in the
mix, gave:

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

The mode of each commit is drawn from bypass, default, charged plus neutral
and running estimate, so runs of running regions of random length, with and
without bad regions inside them, fall between the other modes.

Coverage
--------

``make test`` builds every Verilator model with line coverage, and
``make coverage-report`` merges the results of that run and reports line and
branch coverage of the files in ``rtl/avp_top.f`` against the 90% goal.
``make coverage`` runs the Verilator half of the tests again on its own for
the same report. Exclusions are listed with their reasons in
``dv/coverage_exclusions.txt``. The top-level tests collect functional
coverage with cocotb-coverage, and the report prints it beside the cover
points below.

Cover points
------------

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
``RandomRegression1`` (53 us of design time) took 27 s there and 41 s on the
shared -O1 Verilator model, each pinned to 2 cores beside the other.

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
the shared -O1 build they cost about 510 s, and the 1,032 random regions about
110 s more. The mutant runs of the top-level tests build their own models and
also use -O1, which is cheaper for them because each runs all 20 directed
tests.

Four unit suites (``clock_gate``, ``config``, ``sort`` and
``store_classify``) took 154 s of wall time and 240 s of CPU on both
simulators under the same conditions. Their models are unchanged. The other
unit suites, lint, elab, formal, the coverage report and the mutants were
not timed here, and the whole ``.ci/run`` on 2 cores has not been timed.
