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

SystemVerilog checkers are bound to the RTL in every run. They check the
AXI4-Stream and APB handshakes, FIFO overflow and underflow, store bank
ownership, T0 spacing of at least 36 cycles and the fixed latency.

The pair engine, the pair array, the sorter and the link receiver have unit
testbenches of their own, and the other units have small unit tests. Every
test runs on both simulators on fixed seeds in ``make test``.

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
   * - Running estimate (not built yet)
     - Zones with one PU slot per region over many regions, against the
       averaged mean and mean square (DR-18); the first two running regions
       after a mode change, and a bad first running region (DR-19); running,
       fixed, running at two region spacings (DR-11); isolated PU charged
       left out of the sums (DR-12)
   * - Targets
     - Fixed latency on every region; accuracy against the floating-point
       path; engine enable duty at 30 charged and 15 neutral per region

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
- The goal is 90% of lines and 90% of branches, judged on lcov's counts. The
  target fails below the goal, and also when lcov prints no figure or a test
  wrote no coverage file.

Exclusions are listed with their reasons in ``dv/coverage_exclusions.txt``.
A line names a file, a line span of a file, or a cover bin
(``cover:POINT/BIN``, with shell wildcards). The report prints every file and
span that it excluded with the first excluded line, and flags an exclusion
that matches nothing.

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
  region that reads the shadow bank is open or completed within the last 130
  cycles.
- Recovery counts a lane that discards its first frame after reset, a header
  behind the last region number, and a lane entering the mask.
- Output FIFO counts a frame whose first word is written to an empty FIFO and
  every drop, lost frame and rise of the sustained-backpressure flag.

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

All legal combinations are the eight settings of ``CTRL`` bits AMODE, PUMODE
and BYPASS, because the register map refuses none of them. Mode (bypass,
default, charged plus neutral, running estimate) is also crossed with Charged
kept per region, Neutral kept per region and Region spacing. The bins of
the running-estimate mode (PUMODE set outside bypass, and the running estimate
row of every cross) are excluded until the estimator is built. Every other bin
can be reached from the ports.

Every test exports its points, and the coverage report adds up the shards of
the Verilator run and prints every point and cross with its hits per bin. The
report fails when a point of this table was not collected, when its bins
differ from the table, or when a bin is neither hit nor excluded with its
reason.
