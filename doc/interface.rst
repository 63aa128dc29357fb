Avens-PUPPI interface
=====================

Avens-PUPPI takes the particle candidates of one detector region on six input
lanes, finds the primary vertex, weights every neutral by its local pileup
shape and returns up to 64 weighted candidates on two output lanes. It accepts
one region every 36 cycles. The first output word of a region is presented
exactly 180 cycles after the region's T0, whatever the occupancy and the mode,
on a lane that has transferred the words of its earlier frames (see Latency and
output flow). For a source that keeps the 36-cycle interval, T0 is the cycle of
the region's last input word (see Regions). Everything in this note is seen at
the ports and registers. The arithmetic behind the weights is given in the
microarchitecture notes (section Numeric formats), which are part of this
specification.

Ports
-----

All ports are synchronous to ``clk``. Lanes ``s0`` to ``s5`` are inputs and
``m0`` and ``m1`` are outputs, each an AXI4-Stream port without tkeep, tstrb,
tid, tdest or tuser.

Every input port goes into a register before any logic, and every output port
is driven from a register, so no combinational path runs from an input to an
output. The input lanes have a buffer of two words (see Regions), the output
lanes have a register stage behind their FIFOs (see Latency and output flow),
and the APB port is registered on both sides (see Transfer timing).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 450 MHz target
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``s<i>_axis_tdata``
     - in
     - 64
     - Input word, lane i = 0..5
   * - ``s<i>_axis_tvalid``
     - in
     - 1
     -
   * - ``s<i>_axis_tready``
     - out
     - 1
     -
   * - ``s<i>_axis_tlast``
     - in
     - 1
     - Marks the frame trailer
   * - ``m<j>_axis_tdata``
     - out
     - 64
     - Output word, lane j = 0, 1
   * - ``m<j>_axis_tvalid``
     - out
     - 1
     -
   * - ``m<j>_axis_tready``
     - in
     - 1
     -
   * - ``m<j>_axis_tlast``
     - out
     - 1
     - Marks the frame trailer
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr``
     - in
     - 13
     - Byte address, bits 1:0 ignored
   * - ``apb_pwdata``
     - in
     - 32
     -
   * - ``apb_pstrb``
     - in
     - 4
     - Ignored, every write writes the whole register
   * - ``apb_pprot``
     - in
     - 3
     - Ignored
   * - ``apb_prdata``
     - out
     - 32
     -
   * - ``apb_pready``
     - out
     - 1
     -
   * - ``apb_pslverr``
     - out
     - 1
     -

Reset
-----

The block has one clock domain and one reset. ``rst_n`` clears every control
register, the input buffers, every region in flight, the output FIFOs, the
counters, the median readback registers and the configuration, which returns to the reset values of the
register map (bypass mode). The CDF table RAMs are not cleared and their
contents are undefined after reset. The release of ``rst_n`` is synchronized
inside the block. The internal reset ends on the second rising edge of ``clk``
after ``rst_n`` rises, and the registers leave their reset state on the third.
The cycle that follows this third rising edge is called the first cycle after
reset in this note. Before it no input lane asserts tready, no output lane
asserts tvalid and no APB transfer completes (``apb_pready`` low). A request
presented in the first cycle after reset is held by its master and completes
normally.

``rst_n`` clears the port registers as soon as it falls, not at an edge of
``clk``. The tready of every input lane, the tvalid and tlast of every output
lane, ``apb_pready``, ``apb_pslverr`` and ``apb_prdata`` fall at once, at any
point of the cycle, so a handshake in the cycle in which ``rst_n`` falls is
undefined for a partner that keeps running.

After reset each input lane discards its words up to and including its first
tlast, because the block cannot tell whether the source was in mid-frame. An
output frame that was being sent when reset was asserted is cut off without its
trailer.

Candidate word
--------------

The same word is used on input and output.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 15:0
     - pT
     - Unsigned, 0.25 GeV per LSB
   * - 27:16
     - eta
     - Signed, pi/720 per LSB
   * - 39:28
     - phi
     - Signed, pi/720 per LSB, legal range -720 to 719 (see below)
   * - 49:40
     - z0
     - Signed; on output a weighted neutral carries its weight here
   * - 52:50
     - identity
     - See below
   * - 57:53
     - quality
     - Passed through unchanged
   * - 63:58
     - reserved
     - Ignored on input, zero on output

.. list-table::
   :header-rows: 1

   * - Identity
     - Meaning
     - Class
   * - 0
     - Charged hadron
     - Charged
   * - 1
     - Electron
     - Charged
   * - 2
     - Muon
     - Charged
   * - 3
     - Reserved
     - Charged
   * - 4
     - Photon
     - Neutral
   * - 5
     - Neutral hadron
     - Neutral
   * - 6, 7
     - Reserved
     - Neutral

A candidate is charged when identity bit 2 is clear.

A phi outside -720 to 719 is not flagged or counted. It goes through the same
integer arithmetic as a legal value (microarchitecture notes, section Numeric
formats), so it falls into the first or last phi bin and its phi differences
are wrapped only once by 1440.

Input frames
------------

Each enabled input lane sends one frame per region. The first word is the
header and the last word, marked by tlast, is the trailer. Every word between
them is a candidate. Any lane may carry charged and neutral candidates in any
mix.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - Header
     - 7:0
     - Region number, incremented by one per region modulo 256
   * - Header
     - 63:8
     - Ignored (covered by the CRC)
   * - Trailer
     - 31:0
     - CRC-32 of the header and candidate words
   * - Trailer
     - 63:32
     - Ignored

The CRC is the common CRC-32 (reflected polynomial 0xEDB88320, initial value
0xFFFFFFFF, final XOR 0xFFFFFFFF, input and output reflected). It runs over the
header and the candidate words in order, each word taken as eight bytes with
bits 7:0 first. It equals zlib's ``crc32`` of the words written
little-endian. A frame whose first word carries tlast has no candidates and no
CRC. It opens a region like a header, counts as its lane's trailer under the
36-cycle rule, and is a CRC error on its lane.

Regions
-------

Each input lane has an input buffer of two words at the port. ``tready`` is
driven from a register. It is high in a cycle when at most one word was left
in the buffer at the end of the previous cycle, so a source can send one word
per cycle, and it is low while the block is in reset (see Reset). The receiver
takes the words of a lane from its buffer in order. A word accepted at the
port in cycle c is taken in cycle c + 1, unless the receiver holds the lane (a
lane waiting for its region to complete, a trailer waiting for the 36-cycle
rule, or a held or deferred header, see Errors and recovery). The rules of
this note that speak of a word being taken, discarded or held apply to words
leaving the buffer.

A region opens with the first word that is taken and not discarded, or with a
held header (see Errors and recovery), and it completes when
every lane enabled in ``LANE_MASK`` has delivered its trailer or holds a
header for a later region. A lane that has delivered its trailer is held until the region
completes, so only one region fills at a time. Its buffer then fills with the
first two words of its next frame and ``tready`` falls. Headers and candidates
of the next region flow as soon as a lane is released.

The receiver's cycles are named one cycle before the receiver acts, so that
they are the cycles of the port for a word that was not held. T0 is the cycle
before the one in which the region completes (the last trailer is taken, a
header is held, or the watchdog closes the region), and a region opens in the
cycle before its first word is taken. When the last trailer was not held in
the buffer, T0 is the cycle in which it was accepted at the port. Every cycle
in this note that counts from T0 or from the opening cycle is a port cycle.

On every lane a trailer is taken, and a header held, only in a cycle that
gives a T0 at least 36 cycles after the previous T0, whether or not it is the
last delivery of its region. A region that takes longer than 36 cycles is
simply later. A full region spread evenly over six lanes (24 candidates per
lane) runs at one region every 36 cycles with ``tready`` high. A source that
sends a region's last trailer before the 36 cycles have passed has that
trailer accepted into the buffer and held there. Its latency counted from the
acceptance is then 180 cycles plus the cycles the trailer was held, because
``tready`` is a register and cannot look at ``tlast``. A source that keeps the
interval sees exactly 180 cycles.

The receiver keeps candidates in arrival order, ordered by cycle and then by
lane index, up to 96 charged and 48 neutral. The rest are dropped, counted and
flagged in the output trailer. Kept charged candidates get the indices 0 to 95
and kept neutral candidates 96 to 143, in that order. The index identifies a
candidate for tie breaking and self exclusion.

The receiver takes and discards one word per cycle from the buffer of a lane
outside ``LANE_MASK``, so that lane's tready is high from the second cycle
after it left the mask. These words are not judged and not counted. A commit
takes effect only while no region is open or at a T0 (see Commit), so a lane
that leaves the mask is never inside a frame of an open region. A header that
the lane holds is dropped with the other words, and a lane that was
discarding drops the rest of that frame without counting it. A lane that
enters the mask through a commit discards its words up to and including its
next tlast before it takes part.

With ``LANE_MASK`` = 0 every lane is outside the mask and its words are
discarded as above. No region opens then, and the watchdog does not run,
until a commit enables a lane.

Processing
----------

In the default mode the block finds the primary vertex from the kept charged
(pT-weighted z0 histogram, three-bin window, lowest bin on a tie) and tags
each kept charged as primary vertex (PV) or pileup (PU) with the z0 window of
its eta zone. PV charged pass with weight 256. PU charged are dropped. Each
neutral gets alpha over the PV charged inside the cone (or, in the charged plus
neutral mode, over the PV charged and the other neutrals, capped at 96
neighbors with PV charged first), a signed chi-square against its zone's
pileup mean and inverse variance, and a weight from the CDF table. A neutral
with no neighbor inside the cone gets weight zero. The weighted pT is
``(pT * w + 128) >> 8``, and a neutral is kept when its weighted pT is at least
its zone's threshold. In bypass mode every kept candidate, PU charged included,
passes unchanged with weight 256 and no threshold. No charged is marked PV in
bypass, so the PV counter counts none and the neighbor list holds only the
neutrals of the charged plus neutral mode. The exact integer
arithmetic is given in the microarchitecture notes (section Numeric formats).

In the running-estimate mode (``CTRL.PUMODE`` = 1, BYPASS = 0) the kept PU
charged also fill the free row slots after the neutrals, and their alphas
update a running pileup mean and inverse variance per zone once per region.
From the third region of a run of running regions on, each region uses the
estimate left by the region two before it in place of ``PU_MEAN`` and
``PU_IVAR``. The first two regions of a run use the constants of their own
record, and the first region of a run restarts the estimate from them. A bad
region does not fold its samples into the estimate, but a bad first region of
a run still restarts it. The arithmetic and the rules are given in
the microarchitecture notes (section Running pileup estimate). The estimate
can be read in ``PU_RMEAN`` and ``PU_RIVAR``.

In the median mode (``CTRL.PUMODE`` = 2, BYPASS = 0) the kept PU charged fill
the free row slots as in the running-estimate mode, but each zone's pileup
mean and inverse variance come from the region's own PU charged alone, so the
weights of a region follow its own pileup and nothing carries over from one
region to the next. Per zone the mean is the lower median of the alphas of
the region's samples and the inverse variance is taken from their mean square
deviation about that median, in exact integer arithmetic. A zone with fewer
than ``MEDMIN`` samples falls back to ``PU_MEAN`` and ``PU_IVAR`` of the
region's record. The region is not bad because of it, and counter 31 counts
the zone. The results of the last median region that is not bad can be read
in ``MED_MEAN``, ``MED_IVAR``, ``MED_STAT`` and ``MED_COUNT``. A median region
neither folds nor restarts the running estimate, so a running region that
follows it is the first region of a new run. A bad median region sends no
candidates, like any bad region, and it changes neither the readback
registers nor counter 31. In bypass the pileup mode has no effect, except
that counter 30 also counts a bypass region with the reserved value.

The value 3 of ``CTRL.PUMODE`` is reserved. A region whose record holds it
runs as in the fixed mode (no PU charged fill the row slots and the
constants of the record apply), and counter 30 counts it.

Arithmetic in the microarchitecture notes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sections of the microarchitecture notes listed below are part of this
specification. Those notes count cycles from H, which is T0 + 5 in the cycles
of this note, because they name T0 one cycle later.

.. list-table::
   :header-rows: 1

   * - Section
     - Gives
   * - Numeric formats
     - The integer steps from candidate fields to weight: coarse bins,
       distances, pair selection, sums, alpha, chi-square, CDF index, weight
       and weighted pT, zone and vertex
   * - Running pileup estimate, opening paragraphs
     - Which regions are running and which are first running regions
   * - Running pileup estimate, Pileup slots
     - Which PU charged fill the free row slots of a running region
   * - Running pileup estimate, Samples
     - Which slots give a sample and the per-zone sums of a region
   * - Running pileup estimate, State and fold
     - The state of each zone and its reset values, the fold slot (T0 + 125
       to T0 + 148) and the fold steps in their order
   * - Running pileup estimate, Use of the estimate
     - Which estimate or constants each region uses
   * - Median pileup estimate, opening paragraphs and Samples and median
     - Which regions are median regions, their samples, the lower median,
       the spread, the inverse variance and the fallback of a zone
   * - Median pileup estimate, Use and readback
     - The constants each neutral of a median region uses, and what the
       readback registers and counter 31 show

Output frames
-------------

Each output lane sends one frame per region, also for an empty or bad region.
The exceptions are a frame lost because the lane's output FIFO had no room for
its trailer (see Latency and output flow) and a frame cut off by reset (see
Reset). The candidates that pass are ranked by weighted pT (pT in bypass),
largest first, with ties to the lower index. With ``passed`` the number of
candidates that pass (every kept candidate in bypass), the first ``n = min(K,
passed, 64)`` are sent. Lane 0 sends the even ranks and lane 1 the odd ranks,
each in rank order, followed by a trailer word with tlast. A bad region sends
no candidates.

An output candidate word is the input word with bits 63:58 cleared. For a
weighted neutral the pT field holds the weighted pT and the z0 field holds the
9-bit weight (bit 9 zero). PV charged and every candidate in bypass keep their
input word.

.. list-table::
   :header-rows: 1

   * - Trailer bits
     - Field
   * - 7:0
     - Region number
   * - 15:8
     - Candidate words sent on this lane in this frame
   * - 23:16
     - Candidates meant for both lanes, n, zero for a bad region
   * - 31:24
     - Candidates that passed (``passed``), before the K and capacity cuts
   * - 32
     - Charged truncated
   * - 33
     - Neutral truncated
   * - 34
     - Neighbor list capped at 96
   * - 35
     - CRC error on an enabled lane
   * - 36
     - Region number mismatch
   * - 37
     - Closed by the watchdog
   * - 38
     - Bypass mode
   * - 39
     - Candidate words of this frame dropped on this lane
   * - 40
     - A frame was lost on this lane since its previous trailer
   * - 41
     - Sustained backpressure on this lane when the trailer was written
   * - 63:42
     - Zero

A region is bad when bit 35, 36 or 37 is set. The region number is given
in Errors and recovery. A bad region runs through the schedule like a good
one, so its trailer carries ``passed`` in bits 31:24 and the truncation and
neighbor flags in bits 32 to 34. Bits 15:8, 23:16 and 39 are zero, because no
candidate is sent.

Latency and output flow
~~~~~~~~~~~~~~~~~~~~~~~

The first word of a region (a candidate, or the trailer of an empty frame) is
presented with tvalid in cycle T0 + 180 on both lanes, provided that every
word of earlier frames on the lane was transferred before that cycle. The
block writes the words of a frame into the lane's output FIFO at one per cycle
from T0 + 178. Each lane has an eight-word elastic FIFO, and its words leave in
the order they were written. A word written in cycle c is presented from cycle
c + 2 or from the cycle after the transfer of the word before it, whichever is
later.

The FIFO sees ``tready`` through a register, so it learns of a transfer one
cycle late. A word therefore holds its entry from the cycle after it is
written until the cycle after it is transferred. In cycle c the FIFO holds the
words written before c that were not transferred before c - 1, and the
entries it does not hold are free.

- A candidate word is written only when the FIFO has at least two free
  entries. Otherwise it is dropped, counted, and trailer bit 39 is set.
- The trailer is written when the FIFO has at least one free entry. Otherwise
  the whole frame is lost (no word of it was written), the lost-frame counter
  counts it, the sticky ``STATUS.LOST`` bit of the lane is set at the end of
  the next cycle, and the lane's next trailer carries bit 40.
- The sustained-backpressure flag of a lane is set in cycle c + 2 when cycle c
  is the (``BP_LIMIT`` + 1)-th or a later one of consecutive cycles with
  tvalid high and tready low, and it is clear otherwise. ``BP_LIMIT`` is the
  value in force in cycle c + 1. The flag therefore rises in the second cycle
  after the (``BP_LIMIT`` + 1)-th stalled cycle and falls in the second cycle
  after the next transfer. Each rise is counted. Trailer bit 41 is the flag in
  the cycle in which the trailer is written.

Errors and recovery
-------------------

The receiver keeps a reference number R, the number of the last completed
region, which may be invalid. R is invalid after reset. At every completion,
the watchdog close included, R becomes the region number, unless R was
invalid and no frame of the region passed its CRC, in which case R stays
invalid. R also becomes invalid at a commit that changes ``LANE_MASK`` so
that no lane of the new mask is aligned (see below), because no lane is then
left that R describes. At a T0 this happens after R has taken the region
number. While R
is valid the expected number is E = (R + 1) mod 256, and each
header leaving a buffer is judged by its distance d = (n - E) mod 256 from E,
read as a signed number from -128 to 127. A header is judged at the earliest
in the cycle after the completion of the previous region, so the next region
never opens in the T0 cycle of the previous one.

Two constants bound the recovery windows.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - BEHIND_MAX
     - 8
     - Frames a lane may repeat or replay and have discarded
   * - LOSS_MAX
     - 8
     - Consecutive frames a lane may lose and still realign

Each lane keeps four more pieces of state:

- A lateness count m. It grows by one, saturating at 128 - BEHIND_MAX = 120,
  at every watchdog close at which the lane has not delivered its trailer.
  A held header counts as a delivery, so a close does not raise m for a lane
  that holds one. Reset, lane mask entry, a taken frame and a held header set
  it to 0.
- A recorded distance a, valid or not. A frame taken with d in the loss
  window L records a = d, and it stays recorded when the watchdog then cuts
  the frame off. The first judgement of the lane's next header clears it, whatever the
  outcome of that judgement, and so do reset and a change of the lane's mask
  bit. Only the header that directly follows the recorded frame on the lane
  can therefore use it.
- Whether the header at the head of its buffer is held, once or by
  confirmation (see below). Both end when the header leaves the buffer.
- Whether the lane is aligned. Reset and lane mask entry make it unaligned.
  It becomes aligned when a frame that it took with R valid and d = 0 ends
  with a trailer whose CRC matches, so a corrupted header that happens to read
  E does not align it. Every lane has the behind window
  -BEHIND_MAX - m <= d <= -1. An aligned lane has the loss window L of
  1 <= d <= LOSS_MAX. An unaligned lane has no history with the other lanes,
  so its loss window L is 1 <= d <= 127, and a header further behind than
  its behind window, d < -BEHIND_MAX - m, is far behind and is decided with
  the other lanes (see Far behind headers below).

.. list-table::
   :header-rows: 1

   * - Header number n
     - Outcome
   * - d = 0, or R invalid
     - Taken.
   * - -BEHIND_MAX - m <= d <= -1
     - Behind: the frame is discarded up to and including its tlast and
       counted (counter 9). It opens no region and delivers nothing.
   * - d < -BEHIND_MAX - m on an unaligned lane
     - Far behind: deferred, and then behind or taken, as the lanes decide
       (see Far behind headers below).
   * - d in the loss window L, and d = a (first judgement) or the header is
       held by confirmation
     - Confirmed ahead: the header is held by confirmation.
   * - d = 1, first judgement of this header
     - Ahead by one: the header is held once.
   * - Any other d, or d = 1 at a later judgement of the header
     - Taken. When d is in the loss window L the lane records a = d.

The first row that matches a header gives its outcome, so a header at its
first judgement with d = 1 and a = 1 is held by confirmation.

A held header stays in the buffer. The lane counts as having delivered its
frame to the open region, with no candidates, and opens the region if none is
open. The header is judged again, against the new E, after the region has
completed. A header held once that is judged again is no longer at its first
judgement, so with d = 1 it is taken. A header held by confirmation stays held
in every later region while d is in the loss window L and is taken when d = 0.
If the region number jumps so that d falls outside L and is not 0, it is
judged by the other rows as a header already held once. No hold, of either kind, is
made in a cycle that would give a T0 earlier than 36 cycles after the previous
T0, and neither is the taking of a one-word frame. Such a header waits in the
buffer and is judged again in each cycle, and only the judgement in the cycle
that the 36-cycle rule allows counts as its first judgement and clears a.

A frame that failed its CRC carries no number for the region number and the
number error rules below, although its header was judged like any other, and
a frame taken ahead records its distance whether or not it passes its CRC.

The region number is E when R is valid and a frame of the region that passed
its CRC carries E. Otherwise it is the number carried by the most frames of
the region that passed their CRC. On a tie between numbers, it is the highest
of them, compared modulo 256: the number of the lowest lane among the tied
frames whose number no other tied frame is ahead of (``(a - b) mod 256``
between 1 and 127 means a is ahead of b), or the number of the lowest tied
lane when the numbers wrap so that no such lane exists. When no frame passed
its CRC, the region number is E if R is valid, and otherwise the number in
the header of the lowest enabled lane that delivered a frame or holds a
header. When no lane did, which only a watchdog close can leave, it is the
number in the header of the lowest enabled lane whose header the region took. The frames, the lanes and the lane mask of these rules, and of the
flags and error counts below, are those of the region at its T0. A commit that
changes ``LANE_MASK`` at that T0 does not change the region number, the
flags or the counts, and changes R only as stated at the start of this
section, also when the lane that leaves the mask delivered the
region's only frame that passed its CRC.

A region is bad with trailer bit 36 when a frame that passed its CRC carries
a number other than the region number, when a lane holds a header, or when R
was valid and the region number is not E. Each lane whose frame passed its
CRC with another number than the region number counts one region number
error, and so does each lane that holds a header.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - CRC mismatch on a lane, or a frame of one word
     - The region is bad with trailer bit 35 and the lane's CRC counter
       counts it. Its candidates still went to the store, so the region runs
       through the schedule, but its frames carry no candidates.
   * - Region numbers disagree, a lane holds a header, or the region number
       is not E
     - The region is bad with bit 36 and the number errors are counted as
       stated above.
   * - Region open for ``WATCHDOG`` cycles
     - The region is closed as bad with bit 37 and the watchdog counter counts
       it. For a region opened in cycle o the close happens in cycle
       o + WATCHDOG - 1, or 36 cycles after the previous T0 if that is later,
       and the closing cycle is the region's T0. Each lane inside a frame (its
       header was taken and its trailer was not) discards its words up to and
       including that frame's tlast. A lane with no frame in flight does not
       discard, and because its lateness count has grown, its late frame of
       the closed region is behind and is discarded by the rule above. A header
       taken in the closing cycle belongs to the closed region, so its lane
       discards that frame. A header held in the closing cycle is a delivery
       and stays held. A lane that was already discarding stops at its
       current tlast.
   * - Charged beyond 96 or neutral beyond 48
     - Dropped and counted, trailer bit 32 or 33. The region is not bad.
   * - More than 96 neighbor entries (charged plus neutral mode)
     - Entries past 96 are not used, trailer bit 34, counted.

Far behind headers
~~~~~~~~~~~~~~~~~~

A far-behind header of an unaligned lane either belongs to a lane whose
source is apart from the others, or to lanes that all moved back together,
and only the other lanes can tell which. A lane that took a frame numbered
E, or discarded a frame as behind, shows that R still describes its source,
and then the far-behind lane is apart from it. When every lane has shown its
header and none did either, the lanes have moved together. The header is
judged in every cycle, against what the lanes did up to two cycles before.
In cycle c it is:

- Behind, and discarded as in the table above, when a lane of the mask took
  a header or a one-word frame numbered E, or discarded a header as behind,
  in cycle c - 2 or before.
- Otherwise taken, as by the last row of the table, when by cycle c - 2
  every lane of the mask had taken a header or a one-word frame, held a
  header, or deferred a header.
- Otherwise deferred. The header stays at the head of the buffer and is
  judged again in the next cycle. The lane delivers nothing, so the region
  cannot complete while a lane defers, and a deferral opens no region.

Only what happened after the T0 of the previous region counts, or after
reset when no region has completed since. A deferral is not limited by the
36-cycle rule. The first deferral of a header is its first judgement, so it
clears a, and a later judgement of the header at d = 1 takes it. A deferral
is not a delivery, so a watchdog close raises the lateness count of a
deferring lane, and its header is judged again after the close. A taken
far-behind header gives the plurality rule its number, so the region that
takes the lanes' frames is bad and the next region has their numbering.

Sources
~~~~~~~

The receiver takes one region at a time, and a lane's input buffer holds at
most the start of the lane's next frame. A source must therefore never make a
lane's frame of region n wait for a frame of a later region on another lane.
It may make it wait for frames of region n or earlier. Two kinds of source
keep this rule, and the outcomes below are stated for them:

- Streaming: each lane sends its own frames in order, as fast as its
  ``tready`` allows, whatever the other lanes do.
- Region-held: the source sends its frame of region n on every lane, lost
  frames included, before it sends any frame of region n + 1.

A source that breaks the rule can make the lanes wait on each other. An
example is a source that steps all lanes together, one frame each, after one
lane fell two frames behind. The open region then waits for a frame the block
cannot take, the watchdog closes it as bad, and the same happens to every
region that the source keeps blocked. Candidates of such a region never reach
a good region, because a closed region is bad.

Recovery
~~~~~~~~

With these rules and with streaming sources, a fault on one lane costs the
following, where k is the number of frames in the fault. The other lanes lose
nothing beyond the bad regions. Region-held sources differ for lost frames,
as given in Watchdog closes in recovery below, and for a lane that the source
numbers apart from the others, as given after the table.

.. list-table::
   :header-rows: 1

   * - Fault on one lane
     - Outcome
   * - A lost frame (k = 1)
     - The next header is one ahead and is held once. The region it was held
       in is bad, and the header is taken by the next region.
   * - k consecutive lost frames, 2 <= k <= LOSS_MAX
     - The first header after the loss, numbered E + k, is taken into the
       open region, which is bad, and records a = k. The lane's next header
       confirms the distance and is held for k regions, each of them bad, and
       then taken. So k + 1 regions are bad, and the lane takes part again in
       the region after the first one its source numbered.
   * - More than LOSS_MAX lost frames
     - No header is held by confirmation. Every frame of the lane is taken
       into the open region, and every region is bad with bit 36, until the
       block is reset or the lane leaves the mask. After a reset, or when
       the lane enters the mask again, it realigns as an unaligned lane
       (see below).
   * - A repeated frame, or a replay of up to BEHIND_MAX frames
     - Every repeated header is behind and discarded. No region is bad.
   * - A replay of more than BEHIND_MAX frames
     - Its frames are taken, and every region is bad with bit 36, until the
       block is reset or the lane leaves the mask, as for a lost burst beyond
       LOSS_MAX.
   * - A wrong number E + 1 in a frame that passes its CRC
     - Taken as a lost frame. The region before it is bad, and the region
       that takes it is good and carries that lane's candidates as the
       source numbered them. The lane's next frame, numbered E + 1 again,
       is behind and is discarded.
   * - Any other single wrong number that passes its CRC
     - When behind, the frame is discarded and the lane holds its next,
       correct header once, so its own region is bad. Otherwise its own
       region is bad.
   * - A corrupted header, the frame failing its CRC
     - Its own region is bad, and also the next when the corrupted number is
       E + 1, because the header was held once and the source's next frame
       is then behind and discarded. A corrupted number that falls in the
       behind window is discarded and counted as a discard, not as a CRC
       error. The lane then holds its next header once, so its own region is
       bad with bit 36.

With one lane enabled that lane alone sets the region number, so a wrong
number that passes its CRC moves R with it, and the frames that follow are
judged against that R.

A lane whose source sends the right numbers again takes part within two
regions of the first region its source numbered for, also after it was late
for several regions that the watchdog closed, provided ``WATCHDOG`` is at
least four times the longest frame time (the default covers full frames).
With a shorter ``WATCHDOG`` a late lane can be caught inside a frame or a
discard at several closes in a row before it takes part.

All lanes that jump together ahead of E, or more than BEHIND_MAX + m behind
it, by a restart or a common skip, are taken into the open region, and the
plurality rule gives the next region the new numbering, so at most two
regions are bad. This holds for aligned and unaligned lanes and any mix of
them, after a reset and after a lane mask entry: no lane is at E, so the
far-behind headers of unaligned lanes are taken once every lane has shown
its header. A common jump behind E by at most BEHIND_MAX + m looks like a
replay on every lane: those frames are discarded until the numbers reach E,
and no region is bad. Here m is each lane's own lateness count, and an
unaligned lane whose window does not reach as far discards them too, from
two cycles after another lane's first discard. Lanes that jump while another lane of the mask stays
at E are apart from it: an unaligned lane among them recovers as below, and
an aligned one as in the table above.

After a reset, and for a lane that enters the mask, the lanes are unaligned,
so their loss window covers every distance ahead and their far-behind
headers are decided with the other lanes, until each has taken a frame at
d = 0 that passes its CRC. With streaming sources the lanes agree within two
regions when their sources are at most one frame apart. R is invalid at the
first region after reset, so every lane's frame is taken there and no
distance is recorded, and that region is bad when the lanes disagree. From
then on an unaligned lane recovers as follows.

- A lane k frames behind E, 1 <= k <= 128, while another lane of the mask is
  at E, discards its frames until it reaches E and costs no further bad
  region, provided the discards take less than ``WATCHDOG`` cycles of link
  time. With k > BEHIND_MAX + m its header waits in the buffer until another
  lane has taken its frame at E or discarded a frame as behind, and the
  discards start then. A longer
  discard is cut by watchdog closes, each a bad region with bit 37 that
  moves E on by one. With full frames of 26 words at one word per cycle it
  costs about j closes, the smallest j with 26 (k + j) < ``WATCHDOG``
  (j + 1), which is 2 for k = 100 at the default ``WATCHDOG``.
- A lane k frames ahead, 2 <= k <= 127, is taken once and records a = k,
  then holds its next header by confirmation for k regions. It costs k + 2
  bad regions after a reset and k + 1 after it enters the mask, and takes
  part in the region after the last of them. A lane more than 128 frames
  behind is judged as 256 - k frames ahead.
- A lane that the plurality left behind, for example after a tie of three
  lanes against three, is brought back by the behind rule.

A region-held source cannot send one lane's frames ahead of the others', so
a lane that it numbers two or more frames apart from the other lanes is not
realigned. The lane holds or discards, the open region waits for frames that
the source keeps back, and the watchdog closes every region with bit 37 until
the lane is masked. This holds for an aligned lane inside the windows as
well.

A lane that stops sending is closed out by the watchdog in every region until
``LANE_MASK`` drops it. While it sends nothing, a far-behind header of an
unaligned lane stays deferred unless another lane takes its frame at E or
discards one, so lanes that jump back together while a lane of the mask is
silent wait for it, with no region open and no watchdog close, until that
lane sends or is masked. An aligned
lane whose source alone renumbers beyond these windows, or that resumes with
a backlog so old that its numbers alias, makes every region bad with bit 36
until the block is reset or the lane leaves the mask. An aligned lane never takes a jump beyond LOSS_MAX as a silent
realignment. An unaligned lane discards a jump behind of its own and takes a
jump ahead of its own only after the confirmed hold above.

Watchdog closes in recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~

While a lane discards behind frames, or while its lost frames pass on the
link, it delivers nothing and the open region waits for it.

- Streaming sources see no watchdog close in any case of the table above
  while the region stays open for less than ``WATCHDOG`` cycles. A region
  waits for the link time of the lost or discarded frames and of the frame
  that ends the wait. At the nominal pace of one frame per lane every 36
  cycles, a burst of k lost frames keeps the region open for about
  36 (k + 1) cycles, so the default ``WATCHDOG`` of 1,024 cycles covers a
  lost burst of up to 27 frames, and a replay of BEHIND_MAX full frames of 26
  words (about 234 cycles) with a wide margin.
- Region-held sources see up to k - 1 watchdog closes for k lost frames,
  for any k. The lane's next frame waits for the other lanes' frames of the
  region after the lost one, and those wait in the input buffers for the open
  region, which waits for that lane. After the closes the lane's first header
  after the burst is one ahead and is held once, so k regions are bad in all,
  and the lane takes part again in the next region, also for k beyond
  LOSS_MAX.

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. Unused bits read as
zero and are ignored on write. A register read or write takes one wait state.
A table read takes more, and a table write can wait for its bank (see
Transfer timing below). A read of an unmapped address returns zero with
``apb_pslverr`` high, and a read of any other address completes without it.
A write acts by the register it reaches.

.. list-table::
   :header-rows: 1

   * - Write to
     - ``apb_pslverr``
     - Effect
   * - A shadow register (CTRL, 0x010 to 0x028 and 0x030 to 0x078) or a CDF
       table entry, no commit pending
     - Low
     - The fields are stored, with the limits of the register table
   * - A shadow register or a CDF table entry while a commit is pending
     - High
     - None
   * - COMMIT
     - Low
     - Bit 0 = 1 requests a commit when none is pending in the write's
       effect cycle. Bit 0 = 0, or a commit still pending there, has no
       effect.
   * - STATUS
     - Low
     - Each of bits 5:4 written as 1 clears the LOST bit of its lane. The
       other bits are ignored.
   * - A counter
     - Low
     - The counter is cleared (see Counters)
   * - ID, VERSION, LAST_OCC, PU_RMEAN, PU_RIVAR, MED_MEAN, MED_IVAR,
       MED_STAT, MED_COUNT or an unmapped address
     - High
     - None

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x41565055
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010001
     - Register map version, 31:16 major and 15:0 minor (version 1.1)
   * - 0x008
     - CTRL
     - RW shadow
     - 0x00004001
     - 0 BYPASS, 1 AMODE (charged plus neutral), 3:2 PUMODE (0 fixed
       constants, 1 running estimate, 2 median, 3 reserved), 14:8 K (0 to
       64, larger values read back as written and act as 64)
   * - 0x00C
     - COMMIT
     - W, R
     - 0
     - Bit 0 requests a commit when written as 1 and reads the pending
       state
   * - 0x010
     - LANE_MASK
     - RW shadow
     - 0x3F
     - 5:0 enabled input lanes (0 enables none, see Regions)
   * - 0x014
     - WATCHDOG
     - RW shadow
     - 0x400
     - 15:0 cycles a region may stay open, with 0 acting as 1
   * - 0x018
     - CONE2
     - RW shadow
     - 0x2059
     - 14:0 cone radius squared in (pi/720)^2, with a field value above
       14400 stored as 14400
   * - 0x01C
     - FLOOR2
     - RW shadow
     - 0x4
     - 14:0 Delta-R floor squared, with 0 acting as 1
   * - 0x020, 0x024, 0x028
     - ZONE_B0..2
     - RW shadow
     - 0x158, 0x23D, 0x2B0
     - 11:0 zone boundaries on abs(eta); zone = number of boundaries at or
       below abs(eta)
   * - 0x030 + 4z
     - Z0_WIN0..3
     - RW shadow
     - 0x10
     - 9:0 z0 window of zone z
   * - 0x040 + 4z
     - PU_MEAN0..3
     - RW shadow
     - 0
     - 15:0 pileup alpha mean, signed, LSB 2^-10
   * - 0x050 + 4z
     - PU_IVAR0..3
     - RW shadow
     - 0xFFFF
     - 15:0 inverse variance, LSB 2^-16 (0 is allowed and gives chi-square
       0)
   * - 0x060 + 4z
     - THRESH0..3
     - RW shadow
     - 0
     - 15:0 weighted pT threshold of zone z, 0.25 GeV per LSB like pT
   * - 0x070
     - EST_SHIFT
     - RW shadow
     - 3
     - 3:0 running-estimate averaging shift
   * - 0x074
     - BP_LIMIT
     - RW shadow
     - 0x40
     - 15:0 sustained-backpressure limit in cycles
   * - 0x078
     - MEDMIN
     - RW shadow
     - 4
     - 5:0 fewest samples for which a zone of a median region uses its own
       median, 1 to 48 (a field value of 0 is stored as 1 and a value above
       48 as 48)
   * - 0x080
     - STATUS
     - R, W1C
     - 0
     - 0 commit pending, 1 region open, 2 active CDF bank, 3 shadow table
       written since the last swap, 5:4 lost frame on lane 0, 1 (sticky),
       7:6 sustained backpressure on lane 0, 1
   * - 0x084
     - LAST_OCC
     - RO
     - 0
     - 6:0 kept charged, 13:8 kept neutral, 22:16 PV charged, 30:24 neighbor
       entries of the last region
   * - 0x090 + 4z
     - PU_RMEAN0..3
     - RO
     - 0
     - 15:0 running pileup mean of zone z, signed, LSB 2^-10
   * - 0x0A0 + 4z
     - PU_RIVAR0..3
     - RO
     - 0xFFFF
     - 15:0 running inverse variance of zone z, LSB 2^-16
   * - 0x0B0 + 4z
     - MED_MEAN0..3
     - RO
     - 0
     - 15:0 pileup mean that zone z used in the last median region, signed,
       LSB 2^-10 (``PU_MEAN`` of its record when the zone fell back)
   * - 0x0C0 + 4z
     - MED_IVAR0..3
     - RO
     - 0xFFFF
     - 15:0 inverse variance that zone z used in the last median region,
       LSB 2^-16 (``PU_IVAR`` of its record when the zone fell back)
   * - 0x0D0
     - MED_STAT
     - RO
     - 0
     - 3:0 zone z fell back to the record's constants in the last median
       region (bit z)
   * - 0x0D4
     - MED_COUNT
     - RO
     - 0
     - 8z + 5 .. 8z sample count of zone z in the last median region, also
       when it is below ``MEDMIN``
   * - 0x100 + 4c
     - CNT0..31
     - R, write clears
     - 0
     - Counters, see below
   * - 0x1000 + 4i
     - CDF0..1023
     - RW shadow table
     - undefined
     - 8:0 weight of CDF code i, with a field value above 256 stored as 256

The register header gives the same addresses and reset values. A read of a
shadow register returns the shadow value, not the configuration in force.

A read of STATUS or LAST_OCC returns the value of its first access cycle A
(see Transfer timing). The bits that follow the regions and commits change in
these cycles:

- STATUS bit 1 is set when A lies from the cycle after the region's opening
  cycle to T0 + 1 inclusive, so it is still set in the cycle after T0.
- STATUS bits 2 and 3 change together with bit 0 for a commit that swaps the
  banks. A read with A no later than c + 1 (see Commit) returns the old bank
  and bit 3 set, and a read with A at c + 2 or later returns the new bank and
  bit 3 clear.
- STATUS bits 7:6 are the sustained-backpressure flags of the lanes in cycle
  A itself (see Latency and output flow).
- LAST_OCC holds the counts of a region for reads with A at T0 + 48 or later.
  A read with A at T0 + 47 returns the counts of the region before.
- ``MED_MEAN``, ``MED_IVAR``, ``MED_STAT`` and ``MED_COUNT`` hold the results
  of a median region that is not bad for reads with A at T0 + 130 or later. A
  read with A at T0 + 129 returns the values before, which are those of the
  last earlier median region that was not bad, or the reset values.

Transfer timing
~~~~~~~~~~~~~~~

A transfer starts with a setup cycle (``apb_psel`` high, ``apb_penable`` low)
and completes in the access cycle in which ``apb_pready`` is high. A wait state
is an access cycle with ``apb_pready`` low. The block registers every APB input
at the end of each cycle and drives ``apb_prdata``, ``apb_pready`` and
``apb_pslverr`` from registers. It decodes the address of the setup cycle in
the first access cycle, and it learns that a transfer has completed in the
cycle after the completing access cycle, which we call the transfer's effect
cycle.

.. list-table::
   :header-rows: 1

   * - Transfer
     - Wait states
     - When the data is taken or written
   * - Register read, also of an unmapped address
     - 1
     - Read data is taken in the first access cycle. It is the register,
       counter or status value of that cycle, registered at its end.
   * - Register write
     - 1
     - At the end of the effect cycle
   * - Refused write (unmapped, read-only, refused by the commit rule, or a
       table write while a commit is pending)
     - 1
     - Nothing is written
   * - Table read
     - 4 + n
     - The bank that is the shadow bank in the first access cycle in which
       it is free is read in the next cycle, and the transfer completes three
       cycles later
   * - Table write
     - 1 + n
     - The shadow bank is written in the effect cycle

Here n is the number of access cycles, counted from the first, in which the
shadow bank is still read by a region in flight (see CDF table below). It is 0
unless the banks were swapped shortly before. A counter write clears its
counter in the effect cycle. Whether a write is refused is decided in its
first access cycle, so a write is refused by the commit rule when the commit
is pending in that cycle.

A setup cycle may follow the completing access cycle directly, with no idle
cycle between the transfers (``apb_psel`` stays high). The new transfer then
has exactly the timing given above, and it completes with the same data,
``apb_pslverr`` and effect as it would after an idle cycle, for reads, writes
and table accesses in any order. Its setup cycle is then the effect cycle of
the transfer before it, whose effect it sees.

A master must keep ``apb_psel`` high from the setup cycle until the transfer
completes. Dropping it earlier is a protocol error, and the block abandons the
transfer. A transfer completes only in a cycle with ``apb_psel``,
``apb_penable`` and ``apb_pready`` high, and a transfer that did not complete
changes no register, counter, table entry, commit request or STATUS bit. This
also holds for a transfer whose ``apb_psel`` is low in the cycle in which
``apb_pready`` is high. ``apb_pready`` is never high in two cycles in a row,
and ``apb_pslverr`` is high only together with it. Because ``apb_pready`` comes
from a register, it can be high in the cycle after the one in which
``apb_psel`` was dropped, where it completes nothing. The block is idle in the
cycle after the one in which ``apb_psel`` was low, and that cycle may be the
setup cycle of a new transfer.

Commit
~~~~~~

Software writes the shadow registers and the shadow CDF table and then writes
COMMIT. The request is pending from the effect cycle of the COMMIT write until
the commit takes effect. Let c be the first cycle, from the completing access
cycle of the write on, in which no region is open, or which is the T0 of the
open region while no other region opens. Both are cycles of the receiver as
named in Regions. The configuration unit acts one cycle after those names,
like the receiver, so the commit takes effect at the end of cycle c + 1. A
commit written while no region is open therefore takes effect at the end of
its effect cycle. At that point the shadow registers become the configuration
in force. The receiver decides whether to take a first word with the
configuration in force, and a region copies its record from that same
configuration when it opens, so every region runs with one configuration from
its first word to its last output word. ``BP_LIMIT`` is the exception. It is
not part of a region's record, and it applies to the output lanes from the
commit on (see Latency and output flow), also to the frames of regions that
opened before. A commit that is pending in a region's opening cycle waits for
that region's T0. A region stuck open is closed by the watchdog, so a commit
never waits forever. The new ``LANE_MASK`` applies to the words that the
receiver takes from cycle c + 1 on, named as in Regions, and the new
``WATCHDOG`` to the regions that open from then on.

While a commit is pending, writes to the shadow registers (CTRL, 0x010 to
0x028 and 0x030 to 0x078) and to the CDF table are refused with
``apb_pslverr`` and change nothing, so a commit covers exactly the writes
made before it. COMMIT reads 1 and STATUS bit 0 is set in a read whose data
is taken after the effect cycle of the COMMIT write and no later than cycle
c + 1. Writing COMMIT again has no further effect when the commit is still
pending in the effect cycle of that write.

CDF table
~~~~~~~~~

The CDF table has two banks, active and shadow. APB accesses at 0x1000 reach
the shadow bank. A commit swaps the banks only when the shadow table was
written since the last swap. A region uses the bank that was active when it
opened, until its last weight. After a swap the new shadow bank may still be
read by regions in flight. A table access to it then waits with
``apb_pready`` low until the last of those regions has passed the weight unit.
When the banks swap at the end of cycle S, the new shadow bank is free again
from cycle S + 173 at the latest, so only an access with an access cycle in
S + 1 to S + 172 can wait for it.

Because the banks are undefined after reset (see Reset), software must write
every entry of the shadow table before a commit that leaves bypass, so that
this commit swaps a defined table in. After a swap the shadow bank holds the
table that was active before it, which is undefined after the first swap since
reset. Software therefore writes the whole table before each commit that is to
change it. A later commit without a table write keeps the active bank. The
weights of a region outside bypass that reads an entry not written since reset
are undefined, and so are its output words and the counts of its trailer. The
block flags no error for it.

Counters
~~~~~~~~

Counters are 32 bits and saturate at 0xFFFFFFFF. A write of any value clears a
counter.

Every event is counted in one cycle, its count cycle, given in the table below
as a port cycle. T0 is the T0 of the region the event belongs to. The
counters of a region that the receiver decides (the region count, the bad
regions, the kept and truncated candidates, the watchdog closures and the CRC
and region number errors of the lanes) are all counted in T0 + 5, also for a
region closed by the watchdog. A truncated candidate is counted with its
region in T0 + 5 and not when it arrives.

.. list-table::
   :header-rows: 1

   * - Index
     - Counter
     - Count cycle
   * - 0
     - Regions completed
     - T0 + 5
   * - 1
     - Bad regions
     - T0 + 5
   * - 2, 3
     - Charged kept, charged truncated
     - T0 + 5
   * - 4, 5
     - Neutral kept, neutral truncated
     - T0 + 5
   * - 6
     - PV charged, bad regions included
     - T0 + 47
   * - 7
     - Regions with a capped neighbor list, bad regions included
     - T0 + 47
   * - 8
     - Watchdog closures
     - T0 + 5
   * - 9
     - Input frames discarded, see below
     - The cycle after the one in which the frame's tlast is taken from the
       input buffer
   * - 10, 11
     - Output candidate words dropped, lane 0 and 1
     - The cycle after the one in which the word would have been written to
       the output FIFO
   * - 12, 13
     - Output frames lost, lane 0 and 1
     - The cycle after the one in which the trailer would have been written
       to the output FIFO
   * - 14, 15
     - Sustained-backpressure events, lane 0 and 1
     - The cycle in which the flag is set
   * - 16
     - Enabled engine-cycles (engines enabled, summed over cycles)
     - T0 + 49 + 12g + b
   * - 17
     - Scheduled engine-cycles (128 per broadcast beat, 4,608 per region)
     - T0 + 49 + 12g + b
   * - 18 to 23
     - CRC errors, lanes 0 to 5
     - T0 + 5
   * - 24 to 29
     - Region number errors, lanes 0 to 5
     - T0 + 5
   * - 30
     - Regions whose record holds the reserved ``PUMODE`` 3, bad and bypass
       regions included
     - T0 + 5
   * - 31
     - Zones of median regions that fell back to the record's constants,
       adding 0 to 4 per median region that is not bad
     - T0 + 129

Counter 9 counts one for each frame that a lane in ``LANE_MASK`` discards:

- the frame that a lane discards after reset
- a frame whose header is behind, a one-word frame included
- the rest of a frame that a lane was inside when the watchdog closed the
  region
- the frame that a lane discards after it enters the mask.

The words that a lane outside the mask drops do not count, and neither does a
frame whose tlast leaves the buffer while its lane is outside the mask.

A region has 36 broadcast beats, beat b = 0 to 11 of group g = 0 to 2.
Counter 17 adds 128 in each of them, in every mode and also for a bad region.
Counter 16 adds eight for every engine row enabled in that beat (a row with a
slot, in a beat with at least one neighbor entry). In bypass no row is
enabled, so counter 16 adds nothing. The engine enable duty is counter 16
divided by counter 17.

A read whose data is taken in cycle A (see Transfer timing) returns the events
counted up to cycle A - 2. The counters of a region that count in T0 + 5 are
therefore seen by a read whose data is taken in T0 + 7 or later. A write that
clears a counter in cycle W (see Transfer timing) leaves exactly the events
counted in W and later, and a read whose data is taken in W + 1, as in a read
right after the clearing write, returns zero.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - Commit pending and a region's opening cycle
     - The commit waits for the region's T0, and the region uses the old
       configuration.
   * - Commit pending and T0
     - The commit takes effect at the end of the cycle after T0. The next
       region uses the new configuration.
   * - A commit taking effect and the completing access cycle of a COMMIT
       write
     - The write acts in its effect cycle, the cycle after, where the commit
       is no longer pending, so it requests a new commit. Its cycle c is
       counted from the completing access cycle as in Commit. When a region
       opens in the completing access cycle, the new commit waits for that
       region's T0, and shadow and table writes are refused while it is
       pending. A COMMIT write that completes one cycle earlier has its
       effect cycle while the commit is still pending and has no further
       effect.
   * - Last trailer and watchdog expiry
     - The region completes normally without the timeout flag.
   * - A trailer of another lane and watchdog expiry
     - The trailer counts as delivered and that lane does not discard.
   * - A header held as the last delivery and watchdog expiry
     - The region completes normally without the timeout flag, like a last
       trailer, and the header stays held.
   * - A header held on one lane, not the last delivery, and watchdog expiry
     - The hold counts as delivered, that lane does not discard, and the
       header stays held for the next region.
   * - Counter clear and event
     - The event is counted after the clear.
   * - Table write and bank swap
     - A table write is refused while the commit is pending, so it cannot
       meet the swap.
   * - Table write and a region reading the same bank
     - The write waits with ``apb_pready`` low until the bank is free.
   * - Table read and a bank swap
     - A table read takes the bank that is the shadow bank in the first of
       its access cycles in which that bank is free, and returns that bank's
       entry, also when the banks swap before the entry is read. A read whose
       first access cycle is the swap cycle S therefore returns the entry of
       the bank that becomes active. A read with its first access cycle after
       S takes the new shadow bank, the one active before the swap, and waits
       until the regions in flight have released it.
   * - Reset and an APB transfer
     - The transfer does not complete while the block is in reset (see Reset)
       and changes nothing. A master that holds its access phase through
       reset sees the transfer complete in the cycle after the first cycle
       after reset, because the one wait state of a register access is
       counted from the first cycle after reset, and it acts on the reset
       state. A transfer whose setup phase is in the first cycle after reset
       completes one cycle later.
   * - Reset and a pending commit
     - The commit is dropped. The shadow registers and the configuration in
       force both return to their reset values, bank 0 is active and STATUS
       bits 0 and 3 are clear.
   * - Reset and a table access waiting on a busy bank
     - The access does not complete while the block is in reset. Reset ends
       every region in flight, so an access that its master holds through
       reset does not wait for the bank. It reaches bank 1, the shadow bank
       after reset.
   * - STATUS.LOST clear and a lost frame whose trailer would have been
       written in the completing access cycle of the clearing write
     - The bit is set at the end of the effect cycle, where the clear acts,
       and the set wins. The bit stays set, as it does for a frame lost
       later.
   * - Read of ``PU_RMEAN`` or ``PU_RIVAR`` and the last cycle of a fold slot
     - A read whose first access cycle is T0 + 148, the last cycle of the
       region's fold slot, returns the values from before the fold. A read
       whose first access cycle is T0 + 149 or later returns the new values.
   * - Read of ``MED_MEAN``, ``MED_IVAR``, ``MED_STAT`` or ``MED_COUNT`` and
       the update by a median region
     - A read whose first access cycle is T0 + 129 returns the values from
       before the region. A read whose first access cycle is T0 + 130 or
       later returns the region's results.
   * - A commit that changes ``PUMODE`` or ``MEDMIN`` and a region in flight
     - The region keeps the mode and ``MEDMIN`` of its record to its last
       output word. The next region to open uses the new values.
