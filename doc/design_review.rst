Design review
=============

Each row of the table below is a case in which an earlier version of the
interface and microarchitecture notes failed: operations that meet on the same
state, full queues, errors and resets in mid-operation, and the timing and
power budgets. DR-22 to DR-35 concern the registered ports and the recovery
rules of the receiver, DR-A1 to DR-A4 its lane alignment windows, DR-A5
to DR-A10 the aligned state that realigns a lane after a reset or lane mask
entry, DR-A11 and DR-A12 the far-behind headers that lanes jumping
together share,
DR-36 the commit rule as read before the release, DR-M1 to DR-M4 the median
pileup estimate and its schedule, and DR-M5 to DR-M9 the timing mends
of its closure (the split log stage, the registered read of the alpha
delay buffer and the copy of the CRC field in the input buffers). A row
gives the failing case, its severity, the fix in the specification, and the
tests or runs that check it. Where they check the row only in part, the
entry says what is missing.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - DR-01
     - The vertex is ready several cycles after classification would start,
       so with the PV charged at store indices 88 to 95 the first broadcast
       beat reads a neighbor list that is not yet built.
     - High
     - Readout at 32 bins per cycle, vertex valid at H + 17, broadcast from
       H + 44 only after the list is complete.
     - Top-level tests ``StoreAndPairCorners`` (PV charged at the last
       store indices) and ``DefaultModeOccupancies`` (back to back); schedule
       assertions in the classifier and scheduler checkers
   * - DR-02
     - The completing trailer's data and a candidate accepted just before T0
       reach the store and histogram after the compute side starts reading.
     - Medium
     - Bank and histogram handover at H = T0 + 4. Every write lands by
       H - 1, and compute offsets count from H.
     - Top-level test ``VertexCorners`` (charged and neutral one cycle
       before T0); receiver proof in ``make formal`` (writes land by T0 + 3,
       no write to a bank from its H). The late charged of the test falls in
       bin 138. A late write into bin 0, which the first readout beat reads,
       is covered by the receiver and vertex finder proofs, and the receiver
       unit test ``test_last_words_land`` checks that it lands by T0 + 3.
   * - DR-03
     - A region with no neighbor entries keeps the array off, so its slot sums
       hold the previous region's values.
     - High
     - Slot sums are loaded at the group's first beat whatever the gating, and
       a per-slot in-cone bit marks a slot with no neighbors.
     - Top-level test ``StoreAndPairCorners`` (neutrals with only PU
       charged after a full region, neutral with no neighbor)
   * - DR-04
     - The weight slope is 0.80 per sigma at the pileup mean, so an alpha
       error of 0.01 at sigma 1 alone costs 2.04/256.
     - Medium
     - Alpha budget of 0.005 sigma at the smallest allowed sigma (1.0 in
       every zone), with the formats sized from it.
     - Top-level test ``Accuracy`` (shares within 2/256 and 0.04)
   * - DR-05
     - About 120,000 storage flops clock at every occupancy because ASAP7 has
       no enable flop.
     - Medium
     - Clock gates per histogram set, store bank, buffer and FIFO group,
       enabled on write or clear only.
     - Idle-gate assertions on the histogram groups in the histogram bank
       checker and on the holding FIFO rows in the holding FIFO checker. The
       store banks, buffers and output FIFO groups have no such assertion.
       Power is checked with
       ``make power`` at quarter and full occupancy. On the seed 0 netlist of
       the release RTL the ratio is 28.7%, which meets the 40% target
       (Synthesis and layout, section Release measurements).
   * - DR-06
     - A lane whose link is down never sends its trailer, the region never
       completes and a lane mask commit waits forever.
     - High
     - The watchdog closes the region as bad, and missing lanes discard to
       their next tlast. A commit applies whenever no region is open. This
       commit rule is superseded by DR-10, which also lets a commit take
       effect at T0.
     - Top-level test ``WatchdogSilentLane``; receiver unit test
       ``test_watchdog_silent_lane``
   * - DR-07
     - Trailers on all six lanes in one cycle complete a region 26 cycles
       after the previous one while the store bank is still in use.
     - High
     - No trailer on any lane is accepted earlier than 36 cycles after the
       previous T0.
     - Top-level test ``AlignedTrailers``; T0 spacing assertion in the
       receiver checker; receiver proof in ``make formal``
   * - DR-08
     - A reset or a lost frame leaves lanes one frame apart for good.
     - High
     - Discard through the first tlast after reset, and realignment by
       region number.
     - Top-level tests ``ResetMidTraffic``, ``LostInputFrame``,
       ``IndependentResetAndMask`` and ``LockstepResetAndMask`` (a lane held
       inside its frame at the reset); receiver unit tests
       ``test_reset_mid_frame`` and ``test_lost_frame``
   * - DR-09
     - Region n's first weights leave while region n - 1's sort window is open.
     - High
     - The sort window opens with the region's first weight and lasts 36
       cycles, while a region's weights span 32 cycles.
     - Top-level test ``DefaultModeOccupancies`` (back-to-back full
       regions at 36-cycle spacing); sorter unit tests
       ``test_full_back_to_back_ties`` and ``test_full_back_to_back_wide``
   * - DR-10
     - A lane mask commit in the cycle of a first word splits a lane's frame
       across two configurations.
     - Medium
     - A commit takes effect only at the end of a cycle with no region open
       or at T0, and tready for a first word comes from the configuration in
       force.
     - Top-level test ``CommitTiming``; configuration unit tests
       ``test_commit_meets_first_word`` and ``test_commit_waits_for_t0``
   * - DR-11
     - The running estimate restarts at region open but folds after the
       weights, so it depends on region spacing, and bad regions fold.
     - Medium
     - Every estimator change happens in the region's fold slot in region
       order. Bad regions and other modes do not fold.
     - Top-level test ``RunningSpacing`` (36-cycle and about 150-cycle
       spacing give the same words) and ``RunningBadRegions``; estimator
       unit tests ``test_restart_and_use_rule_with_gaps`` and
       ``test_bad_regions``
   * - DR-12
     - A PU charged with no PV neighbor has an undefined alpha that enters the
       estimator sums.
     - Medium
     - Slots without an in-cone pair are left out of the estimator.
     - Top-level test ``RunningIsolatedPileup``
   * - DR-13
     - Under sustained backpressure a frame loses its trailer and the region
       vanishes with its flags.
     - Medium
     - A candidate is written only with two free entries, and a frame with
       no room for its trailer is counted as lost with a sticky flag.
     - Top-level test ``OutputBackpressure``; packer unit test
       ``test_stalled_sink_loses_frames``; packer proof in ``make formal``
       (no write into a full FIFO, and a drop or loss event for every word
       not written). The two-free-entry rule and the sticky flag are checked
       in simulation only.
   * - DR-14
     - Six insertions per cycle into the 64-entry array need a compare and a
       13-way select in one loop, about 1.8 ns.
     - High
     - Keys are compared one cycle ahead and the compare bits move with the
       entries, so the loop holds only the select.
     - ``make synth`` at full size with seeds 0 and 1 reports no failing
       endpoint on the release RTL, so the sorter's update loop meets
       450 MHz in synthesis (Synthesis and layout, section Release
       measurements). The sorter is laid out at KMAX=16 only.
   * - DR-15
     - In the charged plus neutral mode 48 neutrals and 60 PV charged need
       more pairs than 36 beats provide.
     - Medium
     - The 96-entry neighbor cap is part of the algorithm, PV charged first,
       flagged and counted. The model applies the same selection.
     - Top-level test ``ChargedPlusNeutralCap``
   * - DR-16
     - The pair array and the vertex finder are each far past the layout size
       limit.
     - Medium
     - Those units are laid out at reduced sizes through their parameters,
       and the full design is synthesized and timed.
     - ``make pnr`` at reduced sizes and ``make synth`` at full size. On the
       release RTL every unit of the layout list met every layout check, the
       receiver laid out with its input buffers, and both seeds of the full
       design met the clock in synthesis (Synthesis and layout, section
       Release measurements).
   * - DR-17
     - A bit error in one header number (100 read as 164) makes every lane
       discard good frames for up to 64 regions, because the number was
       trusted before the CRC.
     - High
     - The reference number is set at completion from CRC-clean frames only,
       so a CRC error costs its own region, and the next one as well when
       the corrupted number is E + 1.
     - Top-level tests ``CrcAndNumberErrors``,
       ``StreamingCorruptedHeaders`` and ``RegionHeldCorruptedHeaders`` (a
       corrupted number E + 1 costs two regions); receiver unit tests
       ``test_crc_error`` and ``test_corrupt_header``
   * - DR-18
     - In the running-estimate mode a zone with one PU slot per region has a
       region variance of zero, and the running variance collapses.
     - Medium
     - The moving average is taken over the region mean and mean square, and
       the variance is derived from them.
     - Top-level test ``RunningOneSlotPerZone``; estimator unit test
       ``test_variance_floor``
   * - DR-19
     - The first two running-estimate regions after a mode change use reset or
       stale constants, and a bad first region skips the restart.
     - Medium
     - Those regions use the fixed constants of their own record. The restart
       happens at the first running region even if it is bad.
     - Top-level tests ``RunningFirstRegions`` and ``RunningModeChanges``;
       estimator unit tests ``test_restart_and_use_rule_with_gaps`` and
       ``test_bad_regions``
   * - DR-20
     - A short watchdog limit closes a region less than 36 cycles after the
       previous T0, and the next region's words overwrite a bank still read.
     - High
     - A watchdog close waits until 36 cycles after the previous T0, and the
       closing cycle is the region's T0.
     - Top-level test ``WatchdogShortLimit``; receiver unit test
       ``test_watchdog_waits_for_interval``
   * - DR-21
     - Writes made while a commit is pending leak into that commit, giving a
       mix of two settings that was never committed.
     - Medium
     - Shadow register and table writes are refused with PSLVERR while a
       commit is pending, and the pending state is readable.
     - Top-level test ``WritesRefusedWhilePending``; configuration unit
       test ``test_commit_waits_for_t0``
   * - DR-22
     - After a watchdog close a lane with no frame in flight discards its next
       frame. With sources that hold each lane's next frame until every lane
       has finished the current one, that lane then misses every later region,
       and each is closed by the watchdog.
     - High
     - Only a lane inside a frame discards. A lane late through a close has its
       lateness count raised, so its late frame is discarded as behind.
     - Receiver unit test ``test_watchdog_lane_outside_frame``; top-level
       tests ``IndependentHeaderAtWatchdogClose``,
       ``LockstepHeaderAtWatchdogClose`` and ``LockstepStoppedLane``
   * - DR-23
     - One CRC-clean header far ahead becomes the reference and makes every
       other lane discard its frames for up to 127 regions.
     - High
     - The region number is E when a clean frame carries it, and only frames
       one behind (more after watchdog closes) are discarded. The behind
       window of this fix is superseded by DR-A1.
     - Receiver unit test ``test_expected_preferred``; top-level tests
       ``IndependentFarAheadNumber`` and ``LockstepFarAheadNumber``
   * - DR-24
     - With lockstep sources a header two ahead (a wrong number E + 2) is held
       twice. The second hold waits for frames that cannot start, so the region
       is closed by the watchdog and a later region's data is lost.
     - High
     - Only a header one ahead is held, and only once. Any other distance is
       taken. Superseded by DR-A3, which also holds a header that confirms a
       loss of 2 to LOSS_MAX frames.
     - Receiver unit test ``test_two_ahead_taken``; top-level tests
       ``IndependentTwoAheadNumber`` and ``LockstepTwoAheadNumber``
   * - DR-25
     - With lockstep sources, a repeated frame on one lane and a lost frame on
       another leave the two lanes two frames apart. Every region then waits
       for a frame that the two-word buffer cannot reach, and the watchdog
       closes each.
     - High
     - None within a two-word buffer. Such a source breaks the source rule of
       the interface note (section Errors and recovery, Sources), which states
       the outcome: every region it blocks is closed by the watchdog as bad,
       and no candidate of a closed region reaches a good one. It is listed
       in Avens-PUPPI, section Known issues.
     - Top-level test ``LockstepDuplicateFrame`` injects the case and checks
       the stated outcome. Partly: the case has no fix, so the test checks
       the outcome and not a recovery.
   * - DR-26
     - A lane that stalls between frames for three or more regions closed by
       the watchdog resumes with frames three behind, which are taken, and
       every later region is bad.
     - High
     - A lateness count per lane widens the behind window by one for each such
       close.
     - Receiver unit tests ``test_behind_late`` (two closes) and
       ``test_lateness_saturates`` (119 and 130 closes)
   * - DR-27
     - A corrupted header whose number lands one or two ahead is held for two
       regions and then taken, and the lane's real frames are discarded after
       it, so three regions are lost.
     - High
     - Hold only at one ahead and only once. The note states that such a header
       costs up to two regions.
     - Receiver unit tests ``test_hold_then_take`` and
       ``test_two_ahead_taken``; top-level tests
       ``StreamingCorruptedHeaders`` and ``RegionHeldCorruptedHeaders``
       (corrupted headers one and two ahead)
   * - DR-28
     - A CRC-clean frame numbered E + 1 that carries the candidates of region E
       is taken as a lost frame, and the region that takes it is marked good.
     - Medium
     - None. The block trusts a CRC-clean number, and the note states the
       outcome.
     - Receiver unit test ``test_region_number_error``
   * - DR-29
     - After a reset with one lane on a wrong number, the highest-number rule
       makes that lane the reference and every other lane counts number errors.
     - Medium
     - The region number is the number carried by the most clean frames, with
       the highest rule only on a tie.
     - Receiver unit test ``test_plurality``
   * - DR-30
     - With one lane enabled, a far wrong number becomes the region number and
       no bit marks it. It was not stated whether a CRC-bad frame counts for
       the number rules.
     - Medium
     - Bit 36 is set when R is valid and the region number is not E. A CRC-bad
       frame carries no number.
     - Receiver unit tests ``test_number_not_expected`` and
       ``test_corrupt_header``
   * - DR-31
     - A header that would be held in the watchdog closing cycle could be
       either a delivery or a discarded frame.
     - Low
     - A hold in the closing cycle is a delivery and the header stays held
       (Requests that meet).
     - Receiver unit test ``test_hold_at_watchdog_close``
   * - DR-32
     - A held header judged again in the completion cycle would open the next
       region in the T0 cycle, where a commit takes effect.
     - Low
     - A header is judged at the earliest in the cycle after the completion.
     - Receiver unit test ``test_hold_then_take``, with ``rx_open`` checked
       against the model in every cycle
   * - DR-33
     - A watchdog close with no CRC-clean frame made R invalid, so a late frame
       of that region was taken into the next one.
     - Low
     - R keeps the region number (E) when it was valid.
     - Receiver unit tests ``test_watchdog_lane_outside_frame`` and
       ``test_watchdog_close_without_clean_frame`` (no clean frame in the
       closed region)
   * - DR-34
     - It was not stated how often a lane holding a header counts a number
       error.
     - Low
     - A header held once is held for one region. A header held by
       confirmation (DR-A3) is held for one region per frame lost. Each
       region in which a lane holds a header counts one error for it.
     - Receiver unit tests ``test_hold_then_take`` and
       ``test_region_number_error`` (a header held once), and
       ``test_confirmed_hold_after_two_lost`` and
       ``test_confirmed_hold_after_eight_lost`` (holds by confirmation, with
       3 and 9 errors)
   * - DR-35
     - A registered tready cannot refuse a trailer at the port, so a source
       that sends a region's last trailer before the 36-cycle spacing has it
       accepted early.
     - Medium
     - The trailer is held in the input buffer and T0 is named from the
       receiver. The note states that the latency from acceptance is then
       longer than 180 cycles.
     - Top-level test ``FullRateLanes`` (back-to-back regions with trailers
       held in the buffers)
   * - DR-A1
     - A lane replays its last two frames (headers E - 2 and E - 1). With only
       d = -1 counted as behind, and no watchdog close, E - 2 is taken and
       the lane stays two frames behind, so every later region is bad. With
       region-held sources every region is closed by the watchdog. A reset in
       mid-recovery that ends on a tie of three lanes against three leaves
       three lanes two behind in the same way.
     - High
     - A behind window of BEHIND_MAX = 8 frames, widened by the lateness.
       Behind frames are discarded until the lane reaches E.
     - Top-level tests ``StreamingReplayPair``,
       ``StreamingRepeatsAndReplays``, ``RegionHeldRepeatsAndReplays``,
       ``StreamingResetTie`` and ``RegionHeldResetTie``; receiver unit tests
       ``test_replay_of_eight_discarded``, ``test_replay_of_nine_taken`` and
       ``test_lateness_saturates``
   * - DR-A2
     - A lane's source alone restarts at 0 while E is 200 (d = 56). Under a
       confirmed-ahead rule with no limit the lane would be held 56 regions,
       and then its stale frames would land in good regions without a flag.
     - High
     - A confirmed hold only up to LOSS_MAX = 8. Beyond it the frames are
       taken and every region is bad until the lane is masked. This holds for
       an aligned lane. DR-A5 realigns the lane after a reset or when it
       enters the mask again.
     - Top-level tests ``StreamingLoneRestart``, ``RegionHeldLoneRestart``
       and ``StreamingLostBeyondMax``; receiver unit test
       ``test_no_hold_beyond_loss_max`` (9 lost frames). With region-held
       sources the watchdog closes keep E in step with the silent lane, so
       ``RegionHeldLostBeyondMax`` checks k - 1 closes and recovery as in
       DR-A3.
   * - DR-A3
     - A region-held source loses frames r and r + 1 on one lane. Its frame
       r + 2 waits for the other lanes' r + 1, which wait in the input
       buffers for region r, which waits for that lane, so the watchdog
       closes region r. For k lost frames there are k - 1 closes. With
       streaming sources a lane that lost two or more frames stayed ahead for
       good.
     - Medium
     - The first header after a loss of 2 to LOSS_MAX frames is taken and
       records its distance, and the next header that confirms it is held
       until E reaches it. The interface note states k - 1 closes for
       region-held sources, none for streaming sources within WATCHDOG, and
       the longest lost burst that the default WATCHDOG covers.
     - Top-level tests ``StreamingLostPair``, ``StreamingLostBursts``,
       ``RegionHeldLostBursts``, ``StreamingLostMax`` and
       ``RegionHeldLostMax``; receiver unit tests
       ``test_confirmed_hold_after_two_lost`` and
       ``test_confirmed_hold_after_eight_lost``. Partly: the longest lost
       burst that the default WATCHDOG covers (about 27 frames at the nominal
       pace) is worked out in the interface note, not tested, because the
       top-level tests drop lost frames without their link time.
   * - DR-A4
     - A lane sends region r's data numbered r + 1 with a clean CRC. The
       header is held, then taken by region r + 1, which is good and carries
       region r's candidates of that lane.
     - Medium
     - None. The receiver follows the source's numbering, which a frame that
       passes its CRC carries. The interface note states the outcome.
     - Top-level tests ``IndependentWrongNumber``, ``LockstepWrongNumber``,
       ``StreamingWrongNumbers`` and ``RegionHeldWrongNumbers``
   * - DR-A5
     - One lane loses LOSS_MAX + 1 frames, replays BEHIND_MAX + 1, or its
       source alone renumbers it 20 ahead. Every later region is bad with bit
       36, and a reset does not end it. The reset clears R and the lane's
       history but not the offset of its source from the others, so from the
       second region after it the lane's headers are again outside every
       window. A lane that leaves the mask and enters it again is judged the
       same way, so the lane is lost until it is masked for good.
     - High
     - Each lane has an aligned state. Reset and lane mask entry make it
       unaligned, and an unaligned lane has the behind window -128 to -1 and
       the loss window 1 to 127, so it discards any replay and holds by
       confirmation after any loss. The interface note states the costs:
       k + 2 bad regions after a reset and k + 1 after mask entry for a lane
       k ahead, and one region for a lane behind. The behind window of this
       fix is superseded by DR-A11.
     - Top-level tests ``UnalignedLostBurst``, ``UnalignedReplay`` and
       ``UnalignedRenumbering`` (reset after the fault, then the lane leaves
       and enters the mask), each failing on the receiver before the fix;
       receiver unit tests ``test_reset_lane_far_ahead``,
       ``test_reset_lane_far_behind``, ``test_mask_entry_ahead``,
       ``test_mask_entry_behind``, ``test_aligned_lane_narrow_windows`` and
       ``test_unaligned_wrap``
   * - DR-A6
     - In a first version of the DR-A5 rule R stayed valid when a commit left
       only unaligned lanes in the mask. Those lanes judge against a stale R
       with the wide behind window, so a source that had moved on by up to
       128 frames was discarded frame by frame with no bad region to show it.
     - Medium
     - R becomes invalid at a commit that changes ``LANE_MASK`` so that no
       lane of the new mask is aligned.
     - Receiver unit tests ``test_mask_change_drops_reference`` and
       ``test_mask_change_at_t0_drops_reference``; top-level test
       ``RegionNumberAtMaskCommit``; region number checker ``a_ref_dropped``
   * - DR-A7
     - In the same first version a lane aligned on a header that read E.
       A corrupted header that happens to read E, with a failing CRC, aligned
       a lane whose source was 20 frames behind, which then kept the narrow
       windows and took every later frame into a bad region.
     - Medium
     - A lane aligns only when a frame that it took with R valid and d = 0
       ends with a trailer whose CRC matches.
     - Receiver unit tests ``test_corrupt_header_reads_expected`` and
       ``test_held_header_aligns``; top-level test ``UnalignedAfterCrcError``
   * - DR-A8
     - A region-held source numbers one lane two or more frames apart from the
       others after a reset. The lane holds or discards, the open region
       waits for frames that the source keeps back, and the watchdog closes
       every region.
     - Low
     - None. A region-held source cannot send one lane's frames ahead of the
       others', so no rule of the receiver can realign the lane. The interface
       note states the outcome, and the lane must be masked.
     - Partly: top-level test ``RegionHeldLoneRestart`` checks the same
       outcome for an aligned lane. The case after a reset is stated and not
       tested.
   * - DR-A9
     - An unaligned lane 100 frames behind, with full frames, discards for
       longer than ``WATCHDOG`` cycles of link time, so the open region is
       closed by the watchdog before the lane reaches E.
     - Low
     - None in the design. The interface note gives the cost, about j closes
       for the smallest j with 26 (k + j) < ``WATCHDOG`` (j + 1), which is 2
       for k = 100 at the default ``WATCHDOG``.
     - Receiver unit test ``test_reset_lane_behind_past_watchdog`` (two
       closes)
   * - DR-A10
     - The receiver cleared R at the end of the first cycle of a mask change
       that drops it, so the header judged in that cycle, which after a commit
       at T0 is the first header of the next region, saw the old R. It could
       be discarded as behind, or taken at d = 0 and align its lane against
       the old R. With two new lanes numbered 20 ahead, that lane then kept
       the narrow windows and every later region was bad.
     - High
     - The drop also hides R from the lanes in that cycle, as the interface
       note asks for every word taken under the new mask. The note did not
       change.
     - Receiver unit tests ``test_drop_at_t0_header_behind``,
       ``test_drop_at_t0_header_at_expected``,
       ``test_drop_at_t0_new_numbering`` and ``test_drop_without_region``,
       each failing on the receiver before the fix; region number checker
       ``a_drop_hides_ref`` and ``a_aligned_has_ref``
   * - DR-A11
     - With the DR-A5 rule an unaligned lane discarded every header behind E.
       After a reset R comes from the plurality of the first region while no
       lane is aligned, so a restart of every source 40 frames back was
       discarded on every lane and no region opened. After a mask entry the
       entering lanes discarded the same restart while the aligned lane took
       it, and the watchdog closed every region. The wide behind window
       assumed that R was right and the lane was off, which holds only for a
       lane alone.
     - High
     - Every lane keeps the behind window -BEHIND_MAX - m to -1. A header
       further behind on an unaligned lane is deferred and decided from the
       lanes' registered state two cycles before: discarded once a lane of
       the mask took a frame at E, taken once every lane of the mask took,
       held or deferred a header with none at E. The interface note states
       the rule once, in section Far behind headers, and the Recovery section
       follows it. DR-A12 refines the decision.
     - Top-level tests ``ResetRestartBehind40``, ``ResetRestartBehind9``,
       ``ResetRestartBehind100``, ``StreamingResetRestart``,
       ``MaskEntryRestartBehind40``, ``StreamingMaskEntryRestart`` and
       ``RegionHeldMaskEntryRestart``, each failing on the receiver before the
       fix, with ``ResetRestartAhead2``, ``ResetRestartAhead40``,
       ``MaskEntryRestartAhead40`` and ``UnalignedFarReplay`` unchanged by it;
       receiver unit tests ``test_far_behind_*`` (15); model tests of the
       common jumps; lane checker ``a_far_discarded``, ``a_far_taken``,
       ``a_far_deferred`` and ``a_defer_waits``, receiver checker
       ``a_far_bits``
   * - DR-A12
     - In the first version of the DR-A11 rule only a take at E decided a
       far-behind header as behind, and a deferral opened the region. In a
       common jump back of 12 with one lane late by ten closes, that lane
       discarded the jump as a replay while an unaligned lane waited for its
       take at E, so the discards ran one after the other and the watchdog
       closed the region. A stray far-behind frame during a pause of the
       sources opened a region that the watchdog closed six times, each close
       moving R past the frames that came next.
     - Medium
     - A discard of a frame as behind also shows that R describes the
       sources, like a take at E, and a deferral opens no region. The
       decision counts what the lanes did since the last T0.
     - Receiver unit tests ``test_far_behind_discard_vouches``,
       ``test_far_behind_late_lane_common_jump`` and
       ``test_far_behind_stray_frame_in_pause``; model test of a discard
       that decides; receiver proofs (``avp_link_rx``, ``avp_rx_progress``)
   * - DR-36
     - A COMMIT write completes in the cycle in which a pending commit takes
       effect, while the next region opens. The note gave no outcome. The
       model absorbed the write, and the design started a new commit that
       waited for the next T0 and refused shadow writes until then.
     - Low
     - A COMMIT write acts in its effect cycle, like every register write,
       so it requests a new commit when the earlier one no longer pends
       there. The interface note gives the case in Requests that meet, and
       the model follows it.
     - Top-level test ``CommitWriteAsCommitTakesEffect`` (the write one cycle
       before, in and after that cycle) and the model test of the same case
   * - DR-M1
     - When the fold slot moves with the delayed weight stage, the fold of
       region n reads the per-zone sums of the set that region n + 2 shares
       with it by tag bit 0, after region n + 2 has cleared it and taken
       samples into it.
     - High
     - The samples are taken from the undelayed alphas, so the sums and the
       fold slot (H + 120 to H + 143) keep their cycles, and region n + 2
       clears the set at its ``alpha`` strobe only after the fold of region
       n has read it.
     - Top-level test ``RunningBackToBack`` (running regions with samples in
       every zone back to back at 36 and at 47 cycles, with the estimate
       registers read against the model)
   * - DR-M2
     - Five equal samples in a zone give ``Vc = 5 * 2^20``, ``f = 256`` and
       ``5 * 52429 >> 2 = 65536``, which wraps the 16-bit inverse variance
       to 0, so the zone's neutrals get a chi-square of 0.
     - High
     - The inverse variance saturates at 65535 after the multiply and shift.
     - Top-level test ``MedianEqualSamples`` (1 to 12 equal samples in a
       zone, where 3, 5, 6, 10 and 12 saturate, with ``MED_IVAR`` read back
       and held to the median rule); bound checker ``avp_median_calc_chk``
       (inverse variance of every zone against the rule, saturation
       included)
   * - DR-M3
     - The median and inverse variance of four zones, formed one zone after
       the other, are ready after the first delayed slot pair has reached the
       stage that selects the zone constants.
     - High
     - The four zones are computed side by side, and their results are ready
       from H + 124 (``AVP_SCH_MED_USE``).
     - Top-level test ``FullRateLatencyMedian`` (back-to-back full regions in
       the median mode, first words at exactly T0 + 180); schedule assertions
       in the bound checkers, with ``avp_median_calc_chk`` allowing results
       only in the cycle after stage 12
   * - DR-M4
     - The alpha delay buffer holds the slots of a region for more than one
       region interval (47 cycles), and with regions 36 cycles apart the half
       that a region writes can still be read for the region two before it.
     - High
     - The halves are selected by tag bit 0, so the next region writes the
       other half. Each entry belongs to one region from its write to its
       read, and region n + 2 writes an entry 26 cycles after region n has
       read it (47-cycle buffer, alphas at H + 75). The bound checker keeps
       a valid bit per entry and holds the writes and reads to it.
     - Top-level tests ``FullSlotsMedian`` (twelve back-to-back regions with
       all 48 row slots taken) and ``FullRegionsBypass`` (twelve back-to-back
       regions with 96 passing charged); formal job ``avp_alpha_dly`` (buffer
       ownership)
   * - DR-M5
     - With the log stage split, the alphas come at H + 75 and the last
       pileup sample at H + 107. A median front that keeps its 35 steps from
       the ``alpha`` strobe runs the index at H + 110 and writes the results
       at the end of H + 124, so slot pair 0 of group 0 takes the previous
       constants in H + 124 and a read with A at T0 + 130 returns the values
       from before the region. With the index kept at H + 109, the count of
       the last sample, added in sample stage 2, lands one cycle after the
       index reads it.
     - Medium
     - The index cycle is named in the schedule include
       (``AVP_SCH_MED_INDEX``, H + 109) and the front's step count is derived
       from it. The count adds in sample stage 1, so it is final at the end
       of H + 108, and the array lands at the end of H + 109. Elaboration
       stops if the counts or the array land after the index reads them.
     - Unit test ``unit/median`` (counts and readback against the model),
       top-level tests ``MedianRegisters`` (reads with A at T0 + 129 and
       T0 + 130), ``MedianSampleCounts`` and ``FullRateLatencyMedian``;
       the elaboration checks in the median unit
   * - DR-M6
     - With its read registered, the alpha delay buffer clocks a data
       register on every read, and that register has no reset. From reset to
       the first read it holds unknown slot flags, and after each region it
       holds the last slot pair until the next read.
     - Low
     - The read register opens only on read cycles. ``ad_v`` is a reset
       register on the free-running clock, and the weight unit takes slot
       data only with ``ad_v``. The Power section counts the read register.
     - Checker assertion that ``ad_v`` follows a read one cycle later;
       ``make gate`` from an unknown start (control outputs known); formal
       job ``avp_alpha_dly``
   * - DR-M7
     - The copy of the CRC field in each input buffer has the same source
       and enable as the word, so synthesis may merge the two and the load
       split is lost. A copy that differs from the word would make the CRC
       result disagree with the header judgements.
     - Low
     - The buffer's head register is kept apart in synthesis, and the lane
       checker asserts that the copy equals the word's CRC field whenever
       the word is valid.
     - ``make synth-units`` on the receiver front (vote path from the
       buffer heads at +646.0 ps, against +384.6 ps before); assertion
       ``a_crc_copy`` in the top-level tests on both simulators. The
       progress proof cuts the CRC compare, so the copy is not in its state
   * - DR-M8
     - The input buffer module also stands behind each output FIFO. A copy
       built into the module would add unused bits there.
     - Low
     - The copy is made in the receiver front, which gives its buffers a
       word of the candidate word and the CRC field. The output buffers keep
       their width, and only the kept head register reaches them (about 115
       more cells in the packer, no register).
     - ``make lint`` (no unused bits); unit synthesis of the packer
       (1,872 registers, as before)
   * - DR-M9
     - A reset between a region's writes into the alpha delay buffer and its
       reads leaves the checker's per-entry valid bits set, so the first
       region after reset with the same tag bit 0 would fail a correct
       design.
     - Low
     - The checker's valid bits reset with ``rst_n``.
     - Checked by reading only. No test resets the block between the writes
       and the reads of a median region with the checker bound.
