Avens-PUPPI microarchitecture
=============================

The block runs on one clock and one active-low asynchronous reset. Every region
follows one fixed schedule. T0 is the cycle in which the receiver takes the
region's last input word (or the cycle in which the watchdog closes it). The
receiver needs ``AVP_D_RX`` = 4 cycles to land that word in the event store and
the vertex histograms, so the store bank changes hands at H = T0 + 4 and every
compute offset below counts from H. The first output word reaches the head of
the output FIFOs at H + 174 and the port at H + 175. Every port is registered,
and the input buffer in front of the receiver and the output registers behind
the FIFOs each take one cycle (``AVP_IN_BUF_LAT`` and ``AVP_OUT_BUF_LAT``), so
the port sees T0 + 180 in the cycles of the interface note, which names T0 one
cycle before the receiver acts. Nothing inside the pipeline waits on a
data-dependent handshake, so the latency is fixed by construction in every mode
and at every occupancy.

The shared widths, fields and offsets live in the include files under
``rtl/include``. Every size (lanes, capacities, rows, columns, groups, bins) is
a module parameter whose default comes from those files.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Storage
   * - ``avp_link_rx`` with ``avp_lane_rx`` per lane and ``avp_rx_regnum``
     - Framing, CRC-32, header judgement, completion, interval rule,
       watchdog, truncation, store and histogram writes. ``avp_rx_regnum``
       votes on the region number and keeps the reference number
     - Input register and lateness count per lane, reference number
   * - ``avp_seq``
     - Region token, per-tag receiver status, start strobes
     - Strobe delay counters, status table
   * - ``avp_vertex``
     - Two sets of six 256-bin histograms, merge, window, argmax
     - 2 x 6 x 256 x 12 bits
   * - ``avp_event_store``
     - Two banks of 96 charged and 48 neutral words
     - 2 x 144 x 58 bits
   * - ``avp_classify``
     - Zone, z0 window, PV or PU tag, eight per cycle
     - Pipeline registers
   * - ``avp_bcast``
     - Neighbor list, pT squared code, coarse bins, beats, charged to the
       holding FIFO, slot information to the weight unit
     - Two neighbor buffers
   * - ``avp_bcast_map``, in ``avp_bcast``
     - Row slot map: neutral store reads, pileup charged placement, neutral
       appends to the neighbor list
     - Three neutral buffers (the row slot buffers)
   * - ``avp_pair_array`` with 16 x 8 ``avp_pair_engine``
     - Pair terms, per-row reduction
     - Pipeline registers
   * - ``avp_accum_log``
     - 48 slot sums, in-cone bits, log unit
     - 48 x 40 bits
   * - ``avp_alpha_dly``
     - Alpha delay buffer, the alphas and slot information of a region held
       for its weight window
     - 2 x 24 entries of two slots, read register
   * - ``avp_pu_sample``
     - Pileup sample tap, zone of the PU charged with a pair in the cone
     - Pipeline registers
   * - ``avp_weight`` with ``avp_weight_cdf``
     - Chi-square, CDF table, weight, weighted pT, threshold
     - CDF tables, 2 banks x 2 copies x 1024 x 9
   * - ``avp_pu_estimator`` with ``avp_pu_fold`` and ``avp_pu_sumset``
     - Running pileup mean and inverse variance per zone, fold, restart
     - 2 x 4 x 64 bits of sums, 4 x 114 bits of state and as much staging,
       previous and published copies of 4 x 32 bits
   * - ``avp_median`` with ``avp_median_sort``, ``avp_median_calc`` and
       ``avp_pu_sumset``
     - Median pileup mean and inverse variance per zone, sorted sample
       array, fallback, readback
     - 48 x 18 bits of sorted samples, 2 x 4 x 66 bits of sums, 4 x 16
       bits of medians, 4 x 39 bits of readback
   * - ``avp_sort``
     - Charged holding FIFO, 64-entry sorted array, drain
     - FIFO of 352, array, drain register
   * - ``avp_pack``
     - Output delay buffers, trailers, elastic FIFOs, output registers,
       backpressure flags
     - 2 x 128 x 64 RAM, 2 x 8 FIFO, 2 x 2 output words
   * - ``avp_axis_buf``
     - Two-word buffer with registered ready, valid and data, in front of the
       receiver on each input lane and behind each output FIFO. In front of
       the receiver each entry also holds a copy of the word's CRC field
     - 2 words
   * - ``avp_config`` with ``avp_config_regs`` and ``avp_config_rec``
     - Commit, configuration in force and CDF table path. The APB slave,
       address decode, shadow registers and read data are in
       ``avp_config_regs``, the region records and the regions in flight in
       ``avp_config_rec``
     - Registers, 8 records
   * - ``avp_power``
     - Row enables and whole-array shutdown, engine-cycle counts
     - None
   * - ``avp_monitor``
     - Saturating counters and the occupancy register
     - 32 x 32 bits

Wrappers hold what is technology specific: ``avp_ram_1r1w``, ``avp_ram_1rw``,
``avp_clock_gate`` and ``avp_reset_sync``.

Region tag and records
----------------------

The receiver gives each region a 3-bit tag when it opens, counting up by one
per region. The store bank and the histogram set of a region are selected by
tag bit 0. The configuration unit writes record ``tag`` in the cycle after
the region opens, from a copy of the configuration in force that trails it by
one cycle, so the record holds the configuration of the opening cycle
(section Monitor and configuration timing). Every unit reads its fields
from the record of the region it is working on (``cfg_rec_flat``, eight
records of ``AVP_REC_W`` bits, layout in ``avp_rec.vh``). At H the receiver
presents the region's status (``AVP_RST_*`` fields) and the sequencer keeps it
per tag in ``sq_stat_flat`` from H + 2 until the tag is reused eight regions
later.

Schedule
--------

All offsets are exact and the same in every mode. Strobes come from
``avp_seq`` with the region tag.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - up to H - 1
     - Last store and histogram write of the region
   * - H
     - Receiver status valid
   * - H + 1
     - ``sq_stat`` written
   * - H + 1 .. H + 8
     - Histogram readout, 32 bins per cycle from each bank (strobe ``vtx``)
   * - H + 17
     - Vertex bin valid (``vx_valid``)
   * - H + 18 .. H + 29
     - Charged store reads, beat c at H + 18 + c (strobe ``cls``)
   * - H + 18 .. H + 23
     - Neutral store reads, beat j at H + 18 + j (same strobe)
   * - H + 21 .. H + 32
     - Classified charged, beat c at H + 21 + c
   * - H + 36
     - Store bank and histogram set free; nothing reads them from here on
   * - H + 42
     - Neighbor count, PV count, slot count, cap flag (``bc_info``)
   * - H + 44 .. H + 79
     - Broadcast, beat b of group g at H + 44 + 12g + b (strobe ``bc``)
   * - H + 58 .. H + 93
     - Row sums out of the array, 14 cycles after their beat (strobe ``acc``)
   * - H + 75 .. H + 106
     - Alpha of slot pair k of group g at H + 75 + 12g + k, k = 0..7, written
       into the alpha delay buffer (strobe ``alpha``)
   * - H + 76 .. H + 107
     - Pileup sample of slot pair k of group g at H + 76 + 12g + k
   * - H + 120 .. H + 143
     - Fold slot of the running estimate, state change at H + 143 (strobe
       ``fold``)
   * - H + 122 .. H + 153
     - Delayed slot pair k of group g at H + 122 + 12g + k (strobe
       ``walpha``)
   * - H + 132 .. H + 163
     - Weight of slot pair k of group g at H + 132 + 12g + k
   * - H + 132 .. H + 167
     - Sort window (strobe ``sort``)
   * - H + 168 .. H + 199
     - Drain, rank pair i at H + 168 + i (strobe ``drain``)
   * - H + 170
     - Packer frame start (strobe ``outrd``), first delay buffer read at
       H + 172
   * - H + 174
     - First output word at the head of both FIFOs, at the port one cycle
       later

Slot pair k of group g holds slots 16g + 2k (lane 0) and 16g + 2k + 1 (lane 1).
Because regions are at least 36 cycles apart, region n + 1's events are at
least 36 cycles after region n's. Units that span more than 36 cycles (the
broadcast scheduler, the alpha delay buffer, the sorter, the packer) hold
per-region state indexed by tag.

The weight stage, the sort window and the drain come 47 cycles
(``AVP_SCH_ADLY``) after the alphas, in every mode. This leaves room for a
median estimate of the region's own pileup samples, which needs the last of
them (H + 107) before the first neutral is weighted. The alpha delay buffer
holds the alphas and slot information meanwhile. The packer still starts at
H + 170, so the latency does not change, and it reads each rank pair three
cycles after the drain has written it.

Sequencer strobes
~~~~~~~~~~~~~~~~~

``avp_seq`` takes ``rx_stat_valid`` (which marks H) and gives each strobe as a
one-cycle ``sq_<name>_v`` with ``sq_<name>_tag``. It also keeps
``sq_stat_flat`` (eight status words of ``AVP_RST_W`` bits, written in H + 1
from a copy staged at H, so that the clock gate of the table opens on a
register).

.. list-table::
   :header-rows: 1

   * - Strobe
     - Cycle
     - Used by
   * - ``vtx``
     - H + 1
     - Vertex readout
   * - ``cls``
     - H + 18
     - Classifier and scheduler store reads
   * - ``bc``
     - H + 44
     - Broadcast of beat 0 of group 0
   * - ``acc``
     - H + 58
     - First row sum at the accumulators
   * - ``alpha``
     - H + 75
     - First alpha and slot information, clear of the estimator's sum set
   * - ``fold``
     - H + 120
     - Fold slot of the running estimate
   * - ``walpha``
     - H + 122
     - First delayed slot pair, estimate taken for the region's weights
   * - ``sort``
     - H + 132
     - Sort window open, first weight
   * - ``drain``
     - H + 168
     - Sort window closed, drain pair 0, region's CDF bank released
   * - ``outrd``
     - H + 170
     - Packer frame start


Unit interfaces
---------------

All buses are flat. Lane, beat and slot vectors put element i at
``[i*W +: W]``. Store data words carry bits 57:0 of the candidate word.

Receiver to store, histograms, configuration and sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rx_st_we``, ``rx_st_addr``, ``rx_st_data``, ``rx_st_bank``
     - 6, 6 x 8, 6 x 58, 1
     - Up to six store writes per cycle at distinct addresses; charged at
       0..95, neutral at 96..143 (index of the candidate)
   * - ``rx_hist_we``, ``rx_hist_bin``, ``rx_hist_inc``, ``rx_hist_set``
     - 6, 6 x 8, 6 x 12, 1
     - One histogram update per lane and cycle into bank = lane
   * - ``rx_open``, ``rx_open_tag``
     - 1, 3
     - First word of a region accepted this cycle
   * - ``rx_region_open``
     - 1
     - A region is open (from its first word to its T0, inclusive)
   * - ``rx_t0``, ``rx_t0_tag``
     - 1, 3
     - T0 of a region
   * - ``rx_stat_valid``, ``rx_stat_tag``, ``rx_stat``
     - 1, 3, 26
     - Region status at H
   * - ``rx_ev_crc``, ``rx_ev_regnum``
     - 6 each
     - Per-lane CRC and region number errors of a region, with its status at H
   * - ``rx_ev_watchdog``
     - 1
     - Watchdog closure, with the status at H
   * - ``rx_ev_discard``
     - 6
     - Discarded frames, in the cycle after their tlast was taken
   * - ``rx_ev_ch_drop``, ``rx_ev_ne_drop``
     - 3 each
     - Truncated candidates, two cycles after they were taken, so a region's
       drops arrive by H - 2 and the monitor counts them with its status

Vertex and classifier
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``vx_valid``, ``vx_tag``, ``vx_bin``
     - 1, 3, 8
     - Vertex bin at H + 17
   * - ``cs_rd_en``, ``cs_rd_bank``, ``cs_rd_beat``
     - 1, 1, 4
     - Charged read request, eight words, data one cycle later on
       ``cs_rd_data`` (8 x 58)
   * - ``ns_rd_en``, ``ns_rd_bank``, ``ns_rd_beat``
     - 1, 1, 3
     - Neutral read request, data one cycle later on ``ns_rd_data``
   * - ``cl_valid``, ``cl_tag``, ``cl_beat``
     - 1, 3, 4
     - Classified beat c at H + 21 + c
   * - ``cl_word``
     - 8 x 58
     - Candidate words of indices 8c .. 8c + 7, defined only where
       ``cl_kept`` is set
   * - ``cl_kept``, ``cl_pv``, ``cl_pu``, ``cl_pass``
     - 8 each
     - Kept (index below the kept count), primary vertex, pileup, passes to
       the sorter (kept PV, or kept in bypass)

Broadcast scheduler, array, accumulators and weight unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``bc_beat_v``, ``bc_tag``, ``bc_group``, ``bc_beat``, ``bc_first``, ``bc_last``
     - 1, 3, 2, 4, 1, 1
     - Beat presented to the array
   * - ``bc_row_v``, ``bc_row_eta``, ``bc_row_phi``, ``bc_row_ebin``, ``bc_row_pbin``, ``bc_row_idx``
     - 16, 16 x 12, 16 x 12, 16 x 6, 16 x 4, 16 x 8
     - Row operands of the beat's group
   * - ``bc_col_v``, ``bc_col_eta``, ``bc_col_phi``, ``bc_col_ebin``, ``bc_col_pbin``, ``bc_col_idx``, ``bc_col_pt2``
     - 8, 8 x 12, 8 x 12, 8 x 6, 8 x 4, 8 x 8, 8 x 21
     - Column operands, neighbor entries 8b .. 8b + 7
   * - ``bc_cone2``, ``bc_floor2``
     - 15, 15
     - From the region record
   * - ``pw_row_en``, ``pw_array_en``
     - 16, 1
     - Row enables aligned with the beat at the array input
   * - ``ar_v``, ``ar_tag``, ``ar_group``, ``ar_first``, ``ar_last``
     - 1, 3, 2, 1, 1
     - Row sums of a beat, 14 cycles after it
   * - ``ar_row_sum``, ``ar_row_incone``
     - 16 x 40, 16
     - Saturated sum of the row's eight terms, any pair in the cone
   * - ``al_v``, ``al_tag``, ``al_pair``, ``al_group``
     - 1, 3, 3, 2
     - Alpha of a slot pair at H + 75 + 12g + k
   * - ``al_alpha``, ``al_incone``
     - 2 x 16, 2
     - Alpha and in-cone bit of slots 16g + 2k and 16g + 2k + 1
   * - ``bc_slot_v``, ``bc_slot_tag``, ``bc_slot_kind``, ``bc_slot_word``, ``bc_slot_idx``
     - 1, 3, 2 x 2, 2 x 58, 2 x 8
     - Slot information in the same cycle as ``al_*``. Kind 0 is empty, 1
       neutral and 2 PU charged
   * - ``ad_v``, ``ad_tag``
     - 1, 3
     - Delayed slot pair at H + 122 + 12g + k
   * - ``ad_alpha``, ``ad_incone``, ``ad_kind``, ``ad_word``, ``ad_idx``
     - 2 x 16, 2, 2 x 2, 2 x 58, 2 x 8
     - Alpha, in-cone bit and slot information of the pair, as written
       47 cycles before
   * - ``ps_v``, ``ps_tag``
     - 1, 3
     - Pileup sample of a slot pair at H + 76 + 12g + k
   * - ``ps_take``, ``ps_alpha``, ``ps_zone``
     - 2, 2 x 16, 2 x 2
     - Sample of each lane (PU charged with the in-cone bit), its alpha and
       zone
   * - ``wt_v``, ``wt_tag``, ``wt_keep``, ``wt_key``, ``wt_idx``, ``wt_word``
     - 1, 3, 2, 2 x 16, 2 x 8, 2 x 58
     - Weighted neutrals at H + 132 + 12g + k. The word has the weighted pT
       and the weight in place of pT and z0
   * - ``bc_chg_n``, ``bc_chg_tag``, ``bc_chg_word``, ``bc_chg_idx``
     - 4, 3, 8 x 58, 8 x 8
     - Passing charged pushed into the holding FIFO, dense, up to eight per
       cycle from H + 22 to H + 33
   * - ``bc_info_v``, ``bc_info_tag``, ``bc_nbr_n``, ``bc_pv_n``, ``bc_slot_n``, ``bc_capped``
     - 1, 3, 7, 7, 6, 1
     - Region occupancy at H + 42

Sorter, packer and status
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``so_dr_v``, ``so_dr_tag``, ``so_dr_pair``
     - 1, 3, 5
     - Drain of rank pair i at H + 168 + i, i = 0..31
   * - ``so_dr_v0``, ``so_dr_v1``, ``so_dr_word0``, ``so_dr_word1``
     - 1, 1, 58, 58
     - Ranks 2i and 2i + 1
   * - ``so_dr_count``, ``so_dr_pass``
     - 7, 8
     - Entries held (up to 64) and candidates inserted in the window, valid
       with pair 0

Numeric formats
---------------

Hardware units are 0.25 GeV per pT LSB and pi/720 rad per eta and phi LSB. The
reference model implements the same integer steps.

Coarse bins
  ``ebin = floor((eta + 2048) / 120)`` (0..34) and
  ``pbin = min(max(floor((phi + 720) / 120), 0), 11)``. A pair passes the bin
  test when the eta bins differ by at most one and the phi bins differ by at
  most one modulo 12, so bin 11 is adjacent to bin 0. No divider is used.

Distances
  ``deta = eta_r - eta_c``. ``dphi = phi_r - phi_c`` wrapped once into
  -720..719 (subtract 1440 above 719, add 1440 below -720). Both magnitudes
  are clamped to 255 and ``dr2 = deta^2 + dphi^2`` (17 bits).

Pair selection
  A pair counts when both operands are valid, the indices differ, the bin
  test passes and ``dr2 < cone2``. ``dr2f = max(dr2, floor2, 1)``.

pT squared code
  ``P = pT^2`` (32 bits). Below 2^16 the code is ``shift = 0``, ``mant = P``.
  Otherwise ``shift = msb(P) - 15`` and ``mant = P >> shift``. The code is
  ``{shift[4:0], mant[15:0]}``.

Reciprocal
  ``q = msb(dr2f)``; ``f`` is the 10 bits below the leading one (zero-filled
  when q < 10). ``RECIP[f] = min(round(2^26 / (1024 + f)), 65535)``.

Pair term
  ``prod = mant * RECIP[f]`` (32 bits), ``k = shift - q + 4``. The term is
  ``prod << k`` for k >= 0 and ``prod >> -k`` otherwise, saturated at 2^40 - 1.
  Its LSB is 2^-20 of pT^2 / dR^2 in hardware units.

Sums
  Row sums and slot sums saturate at 2^40 - 1. All terms are non-negative, so
  the saturated sum does not depend on the order of the additions.

Log and alpha
  For a sum S > 0, ``p = msb(S)`` (0..39) and ``f`` the 10 bits below the
  leading one (zero-filled when p < 10).
  ``alpha = PTAB[p] + LTAB[f]`` with
  ``PTAB[p] = round(1024 * ((p - 20) * ln 2 + ln C))``,
  ``LTAB[f] = round(1024 * ln(1 + f / 1024))`` and
  ``C = 0.0625 * (720 / pi)^2``, the conversion to GeV^2 / rad^2. Alpha is a
  16-bit signed value with LSB 2^-10. A zero sum gives -32768.

Chi-square
  ``d = alpha - mean`` (17 bits signed), ``X = |d|^2 * ivar`` (48 bits, LSB
  2^-36). The inverse variance ``ivar`` has LSB 2^-16 and is at most 65535,
  so the smallest allowed spread is one alpha unit in every zone.

CDF index
  ``neg = d < 0``. For X < 2^26 the exponent is 0 and ``mant = X >> 21``.
  Otherwise ``L = msb(X)``; for L >= 41 the code saturates at exponent 15 and
  mantissa 31; else ``exp = L - 25`` and ``mant`` is the 5 bits below the
  leading one. The index is ``{neg, exp[3:0], mant[4:0]}``.

Weight and weighted pT
  ``w = CDF[index]`` (0..256). A slot without any pair in the cone gets w = 0.
  ``wpt = (pT * w + 128) >> 8``. A neutral is kept when ``wpt >= threshold``
  of its zone. PV charged carry w = 256 and wpt = pT. In bypass every kept
  candidate is passed unchanged with key pT.

Zone
  ``zone = [|eta| >= B0] + [|eta| >= B1] + [|eta| >= B2]``.

Vertex
  ``bin = (z0 + 512) >> 2``, so bin k holds z0 from 4k - 512 to 4k - 509 and
  a z0 on an edge falls in the upper bin. Each kept charged adds
  ``min(pT, 4095)`` to its bin, which saturates at 4095. The six banks are
  summed, ``W[k] = M[k-1] + M[k] + M[k+1]`` with M[-1] = M[256] = 0, and the
  vertex is the lowest k with the largest W. The vertex z0 is
  ``4 * bin - 510``, and a charged is PV when ``|z0 - vz| <= window[zone]``.

Error budget
~~~~~~~~~~~~

The weight slope against alpha is at most 0.80 per sigma, so the weight target
of 2/256 leaves about 0.005 sigma for alpha once 0.5/256 is taken by the table
and rounding. With sigma at least 1.0 that is 0.005 in alpha. The relative
error of a sum is at most 2^-15 from the pT squared code, 2^-10 from the
reciprocal index, 2^-17 from the table and 2^-10 from the log mantissa, and the
two rounded log tables add at most 2^-10 in alpha. The sum of these is about
0.0031 in alpha, inside the budget. The CDF code has 32 steps per octave, so
the step in weight is at most 0.242 / 32 of full scale, and a table filled with
the CDF at the middle of each step is within 1/256 of the CDF.

The accuracy targets hold for a table whose positive codes hold 256 times the
CDF at the middle of their step, rounded, and whose negative codes hold 0.
They are measured against the floating-point weight erf(sqrt(X / 2)) of the
floating-point alpha when it is above the mean, and 0 when it is at or below
the mean or the neutral has no neighbor. The floating-point alpha is taken
over the pairs, PV flags and floor of the integer path, and the running and
median estimates are worked out in floating point by the same rules.

Receiver
--------

Each input lane has its own parser (``avp_lane_rx``) with a frame state, a
running CRC and the per-lane state of the recovery rules: the lateness count
m, the recorded distance a, the hold flags of the header at its input and the
aligned state.
``avp_link_rx`` holds the region state, the watchdog, the interval rule, the
truncation and the store writes. Its region number stages (``avp_rx_regnum``)
take the plurality vote of the clean frames, keep the reference R and give
each lane the values it judges headers against. The top instantiates the
receiver together with the input buffer of each lane as one module
(``avp_link_rx_front``), which is also laid out as one unit. Every cycle named
here is a receiver cycle, as in the rest of this note.

Header judgement
~~~~~~~~~~~~~~~~

A lane in its idle state judges the word at its input against R in the cycle
the word arrives. Three tests are made, each written once as a function:

- Behind, for d in [-BEHIND_MAX - m, -1] on every lane. The number is
  compared with the window start R - (m + BEHIND_MAX - 1) and with R. When
  the window wraps past zero the header is behind when it lies below E or at
  the start and above. The same test against R - 127 gives the wide window
  [-128, -1], and on an unaligned lane a header that is in the wide window
  and not behind is far behind (section Far-behind decision below).
- Loss window, for d in [1, LOSS_MAX], or [1, 127] on an unaligned lane,
  which is a range test of n - R.
- Ahead, which holds the header. At its first judgement a header is held at
  R + 2 or, with a valid recorded distance, at E + a. A header held by
  confirmation is held again while it stays in the loss window. A header held
  once is never held again. Behind takes precedence in every term, as in the
  interface note.

The behind and ahead tests compare the 8-bit number with values that come
from registers, and the ahead test has only equality compares on the number.
The windows do not overlap, because m is at most 128 - BEHIND_MAX and
LOSS_MAX is below 128. The lane refuses to elaborate when a window does not
fit in its half of the number space. The saturation of m is the smaller of
its field maximum and 2^(REGNUM_W - 1) - BEHIND_MAX, so the formal runs at
small sizes get a legal count from the same parameters.

A hold of either kind keeps tready low. Once the interval rule allows it, the
lane counts as delivered and stays in its hold state until T0, and the header
is judged again after that. A held header that is then out of the loss window
goes to the behind test or is taken, like a header held once.

A frame taken in the loss window records a. The lane keeps a + 1 = n - R,
the same subtract that the loss window test of a taken frame reads, and it
sets the valid bit. The first judgement of the next header clears it,
whatever its outcome, and so do reset and any cycle outside the mask. The
record loads registers only, so this subtract is not on a path to the region
control.

A header held by confirmation waits at the input from its hold, at T0 at the
latest, to its next judgement after T0. At T0 each lane therefore tests the
word at its input against the loss window of every option and registers the
results, and in the cycle after T0 its option vector selects one. The result
is kept in ``confirmed_loss_q`` until the next T0, because R and the waiting
header do not change in between. The window compares are off every path from
the header word to the region control.

The header class reaches ``rx_tready``, ``rx_open``, ``rx_region_open`` and
``rx_t0`` in the cycle the word arrives. The lanes therefore give the region
control their done and first-word terms with the class in the last term, and
the lane mask is applied after ``ln_done``.

Each lane makes two judgements of the same word with the same functions. The
settled one uses R, E, R + 2, E + a and the window start from registers, and
the kept loss window result. It drives ``ln_done`` and the first-word terms
of the region end, and through them the completion, the watchdog close and
``rx_t0``. The other one uses these values as selected in the cycle after T0 and drives ``ln_first``,
tready, the frame state, the lateness count, the recorded distance, the hold
flags and the header registers. The two differ only in the cycle after T0. In
that cycle the interval rule holds ``interval_ok_q`` low, because INTERVAL is
at least 2 (the receiver refuses to elaborate otherwise), so no lane delivers
and no region ends, and the settled judgement gives the region end exactly. A
bound checker asserts both facts. Each lane reads its own copy of
``interval_ok_q`` (``g_interval``), kept apart in synthesis, because the one
flag for the trailer, hold, delivery and alignment terms of every lane had
more than 50 loads and slowed the T0 vote path. The checker asserts that the
copies equal the flag.

The valid of R arrives last, because the drop of R compares the lane mask
with its copy (section Alignment), so we keep it out of the settled tests:

- Each lane gives its settled terms twice, with R valid (``ln_done_ref``,
  ``ln_first_settled_ref``) and without R (``ln_done_no_ref``,
  ``ln_first_no_ref``). Without R no header is behind, far behind or ahead,
  so every header is judged as taken.
- The receiver forms the completion and the watchdog close from each set, and
  ``rn_settled_valid`` selects the region end between them. The valid then
  passes one multiplexer on its way to ``rx_t0`` and the option vectors
  registered at T0.
- The lane selects its own ``ln_done`` for the lateness count, and the
  receiver selects the per-lane term ``first_settled`` for the watchdog close
  that the lanes read.

The other judgement still gates its tests with the valid, because ``ln_first``,
tready and the word kinds are not on a tight path, and moving the valid to
their end took slack from the lanes' CRC state registers.

The settled window start (``settled_start_q``) is loaded every cycle from the
R of the next cycle minus each offset that ``behind_q`` can load at the same
edge, selected with the update of ``behind_q``. It always equals
R - (m + BEHIND_MAX - 1). The wide start R - 127 has a register of its own
(``settled_wide_q``), loaded every cycle from the R of the next cycle. The settled E + a (``confirm_q``) is
loaded every cycle from the R in force plus a + 1, so it lags by one cycle.
It is wrong only in the cycle after a frame records a, and the lane judges no
header in that cycle because it is then inside the frame or has delivered it.
The checker compares the two judgements in every cycle but the one after T0.

In the cycle after T0, R is one of several options: the number register of
each lane, or E. Every lane judges the header against each option in
parallel, and its own option vector, loaded at T0, selects one bit of each
test. The values of the options are formed at T0 and registered, so the
judgements in the cycle after T0 compare the word with registers only and no
adder lies on the path to ``ln_first``, tready and the configuration commit.
The region number stages register R, R + 1 and R + 2 of each option
(``option_items_q``). Each lane registers, per option, the window start for
each value that ``behind_q`` can load at the T0 edge (unchanged, one more
close, m = 0, m = 1) and for the wide window, E + a for the kept and for a
newly recorded a + 1, and the loss window test of the word at its input. In
the cycle after T0 the update made at that edge (``behind_way_q``,
``recorded_q``) selects the window start and E + a of each option.

The cut is cycle-identical because every selected value equals the value the
lane formed in the cycle after T0 before. The picked lane delivered a clean
frame before T0 and takes no header at T0, so its number register keeps its
value across the T0 edge, and E changes only in the cycle after T0. The
registers of the lane differ across that edge only by the updates that
``behind_way_q`` and ``recorded_q`` name, and a held header that waits across
T0 is the word that was tested at T0. The T0 registers are loaded through a
clock gate enabled by the region end and do not test the enable again, which
keeps some 2,400 register loads off that late net.

The watchdog term reaches the lateness count and the loss of a frame in
flight without the completion of the other lanes, because a lane that is
enabled and not done keeps the region from completing.

Alignment
~~~~~~~~~

Each lane keeps its aligned state in ``aligned_q``. Reset clears it, and so
does every cycle in which the lane is outside the mask, so a lane that enters
the mask starts unaligned. When the lane takes a header, ``frame_exp_q``
records whether R was valid and the number was E. It is kept while the frame
is in its body, and the trailer sets ``aligned_q`` when its CRC matches. A
one-word frame has no body and never aligns the lane.

An unaligned lane judges with the wide loss window. The loss window test has
both upper bounds, a step n - R of LOSS_MAX + 1 and of 128, and selects one
with ``aligned_q``. It does so for the recorded distance and for the option
loss registers formed at T0. Those registers take the aligned state of the
T0 cycle, which also holds in the cycle after T0 for any lane that reads
them, because a lane that holds a header takes no trailer.

The behind window is the same on both kinds of lane, so ``behind_q`` and
its window starts need no step when a lane aligns.

The region number stages keep a copy of the lane mask of the previous cycle
(``mask_q``). When the mask in force differs from the copy and no lane of
the mask in force has ``ln_aligned`` set, ``ref_valid_q`` is cleared. A lane
that enters the mask was outside it in the cycle before, so it is unaligned.
A commit at T0 changes the mask in the cycle after T0, and there the clear
wins over the load of R. The same term gates ``rn_ref_valid`` and
``rn_settled_valid`` in that first cycle of the new mask, so a header judged
there is judged without R, as the interface note asks for every word taken
under the new mask. The gate puts a compare of the mask with ``mask_q`` in
front of the header judgement and of the last multiplexer of the region end.
In the full design the mask comes from a register of the configuration unit.

Far-behind decision
~~~~~~~~~~~~~~~~~~~

A far-behind header is judged from two facts about the lanes since the last
T0, taken two cycles late so that both arrive from registers:

- Some lane of the mask took a header or a one-word frame at E, or
  discarded a frame as behind (``ln_vouched``).
- Every lane of the mask took, held or deferred a header (``ln_shown``).

Each lane sets these flags in the cycle of its own take, discard, hold or
deferral, and clears them in the cycle after T0 unless it acts in that
cycle, like ``ln_hdr_seen``. The flags do not depend on an open region. The
receiver registers the OR of ``ln_vouched`` and the AND of ``ln_shown`` over
the lane mask in the next cycle, one copy per lane (``g_far``) for the same
reason as the interval flag copies, and the lane reads them as
``ln_any_vouched`` and ``ln_all_shown``. A fact from cycle c - 2 therefore
reaches the judgement in cycle c. In the cycle after T0 the flags still
describe the closed region, so the receiver loads zeros then and the lanes
ignore both bits in that cycle. A far-behind header judged in the first two
cycles after T0 always defers.

The far-behind test is the wide test without the behind test, on an
unaligned lane (``far``, with the settled ``settled_far``). With
``ln_any_vouched`` the header is stale and the frame is discarded, as for a
behind header. Otherwise with ``ln_all_shown`` it is judged as taken, and
otherwise it defers: tready stays low and ``ln_first`` stays low, so the
deferral opens no region and keeps no region from opening later.
``ln_first`` is kept for takes and holds because it resets the lateness
count and loads ``ln_hdr_num``, which a deferral must not do. A deferral is
not a delivery, so ``ln_done`` stays low, the region cannot complete, and a
watchdog close raises m. The decision bits are registers, so they enter the
judgement terms as late AND and OR terms beside the header class.

A deferral counts as a judgement, so it clears the recorded distance.
``deferred_q`` records it until the header leaves the buffer, and the ahead
test takes its first-judgement input from ``held_once_q`` and ``deferred_q``,
so a header judged after a deferral is never held once or at a recorded
distance.

The lane checker keeps its own account of the frame taken at d = 0 and
asserts that the lane aligns exactly on that frame's CRC-clean trailer, that
it stays aligned inside the mask, and that the window start and windows
follow the aligned state. It also keeps its own account of the region flags
and asserts the outcome of every far-behind judgement against the decision
bits, including that a far-behind header is taken once the bits allow it.
The receiver checker asserts that each copy of the bits is the OR and AND of
the flags of the cycle before. The region number checker asserts that R is
invalid after a mask change that leaves no aligned lane, that the lanes do
not see R in the cycle of that change, that an aligned lane in the mask
always has a valid R, and that nothing else makes R invalid.

Region number stages
~~~~~~~~~~~~~~~~~~~~

These stages are the module ``avp_rx_regnum``. It reads the frame results,
header numbers and aligned states of the lanes, the lane mask and the region
end of the region control, and returns R, E and R + 2 to the lanes and the
region number, bit 36 and the number error lanes to the status at H.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - T0
     - Each clean frame (its trailer may arrive in this cycle) votes for the
       lanes that carry its number. The votes of a lane are a thermometer from
       a sorting network of AND and OR pairs. Among the lanes whose number has
       the most votes, the tie rule picks one. The pick and the lanes that
       voted are registered (``pick_q``, ``voted_q``), and so are the option
       vector of each lane (``option_q``) and the values of every option.
   * - T0 + 1
     - R, E and R + 2 are selected with the pick from the registered options
       of the header number registers (or of E when a clean frame
       carries it, or when no frame is clean). The region number, bit 36 and
       the number error lanes are registered. The headers of the next region
       are judged against every option in this cycle, and the option vector
       selects the results.
   * - T0 + 2
     - R and the values that follow it are registers again.
   * - T0 + 4
     - Status and region events at H.

No header waits for R, so the first header of the next region is taken at
T0 + 1. The relations between header numbers (equal, ahead) come
from the number registers, which hold the numbers of the closed region through
T0 + 1. A frame whose header was taken in the cycle before its trailer is
therefore covered too. The tie rule reads the ahead relation in the T0
cycle among tied lanes only. A tied lane delivered a clean frame, so its
header was taken before T0 and its number register does not change at the T0
edge. One-word frames and held headers, which can load the number register at
T0, never pass the CRC and are never tied.

The cycle after T0 reads the clean frames from ``voted_q`` and not from the
lanes' frame results. A commit at T0 changes the lane mask from that cycle on,
and with ``voted_q`` the number is formed from the lanes of the T0 cycle by
construction, so a region with a clean frame always has a pick. An earlier
version read the lanes' registers there and kept a zero option for an empty
pick. That case was not reached in the unit tests, and the option is gone.

The option vector of each lane is registered at T0, because the path from
``voted_q`` through the keep term, the vector, the lane selects, the word
kinds and ``ln_first`` to ``rx_open``, ``rx_region_open`` and the commit
enable of the configuration unit (177 loads) had too little margin. At T0
the vector is formed from the pick and the clean frames of that cycle, which
``pick_q`` and ``voted_q`` hold in the next cycle. Its keep term also reads
``ref_valid_q``, which is written only in the cycle after T0, and the
``ln_hdr_exp`` bits of the clean lanes, which hold because a lane that has
delivered takes no header at T0. A region end never falls in the cycle after
T0, so the register is clear in every other cycle, as the formed vector was,
and the lanes see the same values in every cycle. The region number checker
asserts that every lane's vector equals the shared one, and the receiver
proofs take that equality into their strengthening. The clean frames now
reach these registers in the T0 cycle, beside the pick.

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Meaning
   * - ``ref_valid_q``, ``ref_q``
     - 1, 8
     - R, loaded at T0 + 1. ``ref_valid_q`` is also cleared by a mask change
       that leaves no aligned lane
   * - ``mask_q``
     - 6
     - The lane mask of the previous cycle
   * - ``exp_q``, ``hold_q``
     - 8 each
     - R + 1 (E) and R + 2, the number of a header one ahead
   * - ``pick_q``
     - 6
     - The tied lane that gives R, one-hot, loaded at T0
   * - ``option_q`` per lane
     - 7
     - The option vector of the cycle after T0, loaded at T0 and clear in
       every other cycle
   * - ``option_items_q``
     - 7 x 24
     - R, R + 1 and R + 2 of each option, loaded at T0
   * - ``voted_q``
     - 6
     - The lanes whose frame passed its CRC at T0
   * - ``late_q`` per lane
     - 7
     - Lateness count m, saturating at 120
   * - ``behind_q`` per lane
     - 8
     - m + BEHIND_MAX - 1, the offset of the behind window start from R
   * - ``record_valid_q``, ``record_step_q`` per lane
     - 1, 8
     - The recorded distance a, kept as a + 1
   * - ``confirm_q`` per lane
     - 8
     - E + a from the R in force one cycle before
   * - ``settled_start_q``, ``settled_wide_q`` per lane
     - 9 each
     - Borrow and behind window start R - (m + BEHIND_MAX - 1), and the
       wide window start R - 127
   * - ``start_keep_q``, ``start_late_q``, ``start_base_q``, ``start_one_q``,
       ``start_wide_q`` per lane
     - 7 x 9 each
     - Window start of each option for each value of ``behind_q`` after
       the T0 edge and for the wide window, loaded at T0
   * - ``confirm_keep_q``, ``confirm_record_q`` per lane
     - 7 x 8 each
     - E + a of each option with the kept and with the newly recorded a + 1,
       loaded at T0
   * - ``option_loss_q`` per lane
     - 7
     - Loss window test of the word at the input against each option, loaded
       at T0
   * - ``behind_way_q``, ``recorded_q`` per lane
     - 4, 1
     - The update of the window start (one-hot) and of a + 1 at the last
       edge
   * - ``confirmed_loss_q`` per lane
     - 1
     - The header held by confirmation lies in the loss window of R
   * - ``held_once_q``, ``held_confirmed_q``, ``deferred_q`` per lane
     - 1 each
     - The header at the lane input was held, it is held by confirmation, and
       it was deferred
   * - ``held_q``, ``ln_hdr_exp`` per lane
     - 1 each
     - The lane holds a header in this region, and its last header number was
       R + 1
   * - ``aligned_q``, ``frame_exp_q`` per lane
     - 1 each
     - The lane is aligned, and the frame in its body was taken with R valid
       at d = 0
   * - ``ln_vouched``, ``ln_shown`` per lane
     - 1 each
     - Since the last T0 the lane took a header or one-word frame at E or
       discarded a frame as behind, and it took, held or deferred a header
   * - ``any_vouched_q``, ``all_shown_q`` per lane copy
     - 1 each
     - The OR of ``ln_vouched`` and the AND of ``ln_shown`` over the lane
       mask, one cycle later, zero when loaded in the cycle after T0

The CRC of a lane folds each word into its state register in the cycle the
word is taken, from the input buffer register, so the trailer compare starts
from the state register. The CRC field of a trailer shares its bits with
the header number and with the pt, eta and phi fields of a candidate, which
have many loads. The input buffer therefore holds a second copy of the CRC
field, and the trailer compare reads the copy, so that the vote at T0 does
not wait on those loads. The clock gates of the lane input word, the CRC state and the
store operands take enables that are low in reset, so they have no reset of
their own. Their test enable is the receiver's ``rx_test_en``, which the top
level drives from ``dft_test_en``.

Vertex finder
-------------

Each input lane writes its own histogram bank (``avp_hist_bank``), which holds
both sets of 256 bins. The receiver gives a bank at most one update per cycle.
The bin number is decoded into a one-hot group and a one-hot bin within the
group before the bank's input register, and the bin is read, added to and
written back in the next cycle. An update on the port in cycle c is therefore
seen by a readout from c + 2 on, and the last write of a region, at H - 1,
is in the bins by the readout at H + 1.

The bins of a set are clocked in groups of 16 (``GROUP_BINS``), each behind a
clock gate of its own that opens only in a cycle that writes the group. Each
group has a valid bit on the free-running clock, reset with the block. We
never clear the bins themselves:

- the last readout beat of a set (H + 8) clears the valid bits of the whole
  set in one cycle
- a group whose valid bit is low reads as zero, both in the readout and in
  the read-modify-write of an update
- the first update of a group after a clear writes the increment into its
  bin and zeros into the other 15 bins, and sets the valid bit.

So a bin that an earlier region of the same set wrote, and that the current
region did not, reads as zero.

Readout and pipeline
~~~~~~~~~~~~~~~~~~~~

Beat b of the readout (bins 32b to 32b + 31, plus bin 32b + 32 for the window
of the top bin) is read from every bank at H + 1 + b. The beat is a one-hot
register that returns to beat 0 after the last beat, so the read selects come
from registers only. Each bank presents the beat of both sets, the lane pair
sums are formed for both, and the set is picked after the adders, by the tag
of the strobe at H + 1 and by the held set from then on.

.. list-table::
   :header-rows: 1

   * - Stage
     - Beat b held in
     - Content
     - Loads when
   * - 1
     - H + 2 + b
     - Three lane pair sums of 33 bins
     - ``sq_vtx_v`` (beat 0, own register), readout busy (beats 1 to 7)
   * - 2
     - H + 3 + b
     - Six-bank sums of 33 bins, top bin of the beat below
     - Stage 1 valid
   * - 3
     - H + 4 + b
     - 32 three-bin windows
     - Stage 2 valid
   * - 4 to 6
     - H + 5 + b to H + 7 + b
     - Argmax tree, two levels per stage
     - Valid of the stage before
   * - 7
     - H + 8 + b
     - Running maximum and its bin
     - Argmax valid

Every stage register sits behind a clock gate enabled by the valid bit of the
item it loads, and the valid bits stay on the free-running clock. Stage 7
holds the result of the last beat from H + 15. Its bin and the tag of the
strobe hold until the next region reaches stage 7, at least 36 cycles later,
so only the valid bit is delayed by two more cycles to ``vx_valid`` at
H + 17.

The argmax tree keeps the lower entry unless the upper one is strictly larger,
and a later beat replaces the running maximum only when it is strictly larger,
so a tie goes to the lowest bin, also across two beats.

The clock gates of the beat 0 register and of the bank input registers take
their enables straight from the ports ``sq_vtx_v`` and ``rx_hist_we``. A port
is budgeted 889 ps into the cycle, and a gate latch must see its enable before
the falling edge, so there is no time for logic in front of these latches.
For this reason beat 0 has a stage 1 register of its own.

Engine timing
-------------

The pair engine, one engine row and the whole array were synthesized on
their own at the ASAP7 slow corner (RVT cells, 2,222 ps clock with 100 ps
uncertainty) to settle the engine's pipeline depth before the rest of the
design leaned on it. The engine has ten stages and the row adds a three-level
carry-save tree, so a beat's row sums leave the array 14 cycles after it
enters.

The figures below are from manual runs, which were not repeated. No make
target runs these syntheses. They were run by hand with the unit synthesis
script in ``tools/syn`` and the constraints in ``syn/engine`` (Pair engine
and row synthesis, section Setup), on an older RTL of these units, before the
engine product was split into 8 x 8 partial products and before the array's
row sum loading and stage 1 clock gates. The slack is the synthesis estimate
before placement.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Registers
     - Worst setup slack (ps)
   * - ``avp_pair_engine``
     - 3,186
     - 355
     - +115
   * - ``avp_pair_row``
     - 24,775
     - 3,167
     - +84
   * - ``avp_pair_array``
     - 403,941
     - 52,436
     - +5

The row adds only the low half of its sum, and the array output stage adds the
high half and saturates. A full-width add in the last tree stage missed the
clock by 31 ps in the whole-array run.

Stage 8 of the engine forms the product from four 8 x 8 partial products, and
stage 9 adds them. A 16 x 8 partial product missed the margin of 150 ps by
about 140 ps, because synthesis builds its final sum as a ripple adder. Each
row sum of the output stage loads only for a beat in which its row ran, and
the registered row enable forces the sum of a gated row to zero at the output.

Middle unit timing
------------------

Each unit is synthesized alone with 889 ps of delay on its inputs, so a path
from an input port must be short even where it starts at a register in the
full design. We therefore register the inputs that feed long paths and give
the cycle back inside the unit, with every schedule offset unchanged.

- The scheduler registers the classified beats on entry. The neighbor list,
  the pileup placement and the PV count work one cycle later, and the list
  append of the neutrals moves one step, so the list is complete at H + 43.
  The charged pushes are placed from the input register without a register of
  their own and still leave one cycle after the classified beat (H + 22 to
  H + 33).
- The accumulators register the row sums on entry and add them one cycle
  later. The log unit registers the two table outputs and adds them in the
  next stage, because the lookup and the add do not fit in one cycle at the
  slow corner. The first alpha of a group therefore leaves six cycles after
  the row sums of its last beat, and the ``alpha`` strobe is at H + 75.
- ``avp_power`` counts the valid rows in groups of four, adds the group
  counts and applies the beat condition last.

A clock gate latch opens in the low phase, so its enable must settle half a
cycle after the edge. The gates of these units take their enables from
registers, or straight from an input port with no logic in front of the latch.
The gates have no reset of their own, because their enables are low in reset,
and a reset on the latch would put the reset net on every enable path. The
registers of a large bank do not test the enable again behind the gate, which
would load the enable with every flip-flop of the bank.

In the pair array, stage 1 of every row has a gate of its own on the row's
``pw_row_en`` bit, and stage 1 of the column operand delay has one on
``pw_array_en``. Stages 2 to 5 are gated on the registered enables of the
beats they hold. A stage 1 register can therefore load in a cycle without a
beat for its row, and that value is never used, because stage 2 and the
output follow the registered enable. The OR with the test enable is then the
only logic between the port and the latch. Synthesis removes it while the top
ties the test enable low, but it will cost slack on this path once scan
drives the net (Synthesis and layout, section Pair array and event store).

The scheduler and the array take the test enable from their port straight to
every gate, with no register. A registered copy would be a scan cell of its
own, and shift data would close the gates while scan drives the net. The test
enable is a static signal, held through a whole test, so the unit constraints
time no path from it.

Monitor and configuration timing
--------------------------------

The monitor adds each 32-bit counter in four bytes. Every byte is summed both
with and without a carry in, and the carry passes from byte to byte through a
select, so no add in the counter cycle is wider than eight bits. The carry out
of the top byte saturates the counter. The counts still take effect in the
same cycles as before, so a read at A returns the events counted up to A - 2.

The gates of the monitor follow the rule above. The status and broadcast
information stages and the occupancy register take ``rx_stat_valid`` and
``bc_info_v`` straight from the ports, and every other gate takes its enable
from registers. To make this possible we moved three pieces of the input
stage:

- The kept counts per tag are written from the status stage in the cycle
  after H. A ``LAST_OCC`` capture of the same tag in that cycle takes the
  status stage directly.
- The truncation drops are delayed by two cycles instead of one. The pending
  sum in the cycle after the status then ends with the drops of H - 2, and it
  is added to the counters without a register of its own.
- The engine increment is held on the free-running clock, like the discard
  count. A gate on its nonzero test would need an OR of eight input bits in
  front of the latch.

Counters 30 and 31 enter the same way. The top compares the pileup mode in
the record of ``rx_stat_tag`` with the reserved value and presents the result
on ``cfg_reserved``, which the status stage registers with the rest of the
status, so counter 30 adds in the cycle of the region count. The fallback
count ``md_ev_fall`` (0 to 4) has a register of its own, gated by ``md_ev_v``
from the port, and the event bit itself runs on the free-running clock.

No receiver output reaches a latch of the configuration unit. A record is
written in the cycle after its region opens, from a copy of the configuration
in force that trails it by one cycle. That copy is also presented in place of
the record in the cycle after the opening, so every reader still sees the
record from the cycle after the opening, also when a commit takes effect at
the end of the opening cycle. The region-open bit of ``STATUS`` enters the
response register through a select of its own, after the rest of the read word
has settled. The median readback registers are selected straight from the
``md_rd_*`` ports of the median unit, like ``PU_RMEAN`` and ``PU_RIVAR``, so a
read returns the value of its first access cycle. A ``MEDMIN`` write is
limited to 1 to 48 before the shadow register, so the configuration in force
and every record hold a value in that range. The gate of the APB input
registers takes ``apb_psel`` alone, so the address register takes its reset
value only from the reset edge.

The counter read in the monitor (``cfg_cnt_idx`` to ``mon_cnt_rdata``) and
``avp_power`` are combinational from input to output. In a unit synthesized
alone each of these paths has only the part of the cycle that the input and
output delays leave. In the full design the same paths start and end at
registers.

Buffers
-------

.. list-table::
   :header-rows: 1

   * - Buffer
     - Writer
     - Reader
     - Lifetime
     - Worst case and margin
   * - Store bank (2)
     - Receiver, open to H - 1
     - Classifier and scheduler, H + 18 .. H + 29
     - To H + 35
     - Next writer from H + 36; 6 cycles
   * - Histogram set (2)
     - Receiver, open to H - 1
     - Vertex, H + 1 .. H + 8, valid bits cleared at H + 8
     - To H + 8
     - Next writer from H + 36; 27 cycles
   * - Neighbor buffer (2)
     - Scheduler, H + 21 .. H + 43
     - Array, H + 44 .. H + 79
     - To H + 79
     - Next writer of the same buffer (region n + 2) from H + 93; 13 cycles
   * - Neutral buffer (3)
     - Scheduler, H + 19 .. H + 24
     - Array rows to H + 79, slot information to H + 106
     - To H + 106
     - Next writer of the same buffer (region n + 3) from H + 127; 20 cycles.
       The alpha delay buffer takes the slot information at H + 75 .. H + 106,
       so the weights need no fourth buffer.
   * - Alpha delay buffer (2 x 24)
     - Alphas and slot information, entry tag[0], g, k at H + 75 + 12g + k
     - Read register, H + 121 + 12g + k, at the weight unit one cycle later
     - 46 cycles per entry
     - Region n + 2 writes the same entry 26 cycles after its read. Its first
       group (H + 147 .. H + 154) meets the reads of the last group of region
       n (H + 145 .. H + 152) in the same half, so ownership is per entry.
   * - Charged holding FIFO
     - Scheduler, H + 22 .. H + 33, written one cycle later
     - Sorter, four per cycle from H + 132
     - To H + 155
     - Four regions of 96 overlap, peak 340 of 352 at H + 34 of the newest
       region, worked out by hand. The proof covers a reduced size with the
       same schedule (Formal proofs, section Holding FIFO occupancy).
   * - Sorter drain register
     - Sorter, H + 168
     - Drain, H + 168 .. H + 199
     - 32 cycles
     - Next copy at H + 204; 4 cycles
   * - Output delay buffer (2 x 128)
     - Drain, slot tag[1:0] x 32 + i at H + 169 + i, one cycle after pair i
     - Packer, pair i at H + 172 + i
     - To H + 204 at full rate
     - Written three cycles ahead of its read. Reused by region n + 4 from
       H + 313
   * - Output FIFO (2 x 8)
     - Packer
     - Output registers of the lane
     - Elastic
     - Candidate written only with two free entries, counted with the
       registered tready

The alpha delay buffer reads each slot pair into a read register, so that
stage 1 of the weight unit starts at a register. Each half of the buffer
counts from the write of pair 0 of group 0 of its region and starts the read
sequence ``AVP_SCH_ADLY`` - 1 cycles after that write. The slot pair then
reaches the outputs exactly ``AVP_SCH_ADLY`` cycles after its write, for any
value from 3 to 73, and the read sequence does not use the ``walpha``
strobe. Elaboration stops outside that range, because above it region n + 2
would write an entry before region n reads it. At 73 the write of region
n + 2 and the last read of region n meet on one entry in the same cycle.
The data is still right, but the bound checker and the ownership proof hold
an entry from its write to its read and flag that cycle, so they accept
delays up to 72. The bound checker also asserts
that the first delayed slot pair of a region comes with that strobe and its
tag.

Every entry is written and read at fixed cycles, so the buffer keeps no valid
bits. The checker keeps one per entry, set by the write and cleared by the
read, and asserts that a write finds its entry free and a read finds it
written.

Power
-----

The pair array has a clock gate per engine row and pipeline stage group,
enabled only for beats that carry a valid slot in that row and at least one
valid neighbor. ``avp_power`` forms the row enables from ``bc_row_v`` and
``bc_col_v``. The whole array is off for a region with no slots or no neighbor
entries, and in bypass. Each RAM macro is clocked only in cycles that read or
write it.

Every clock gate, including those of the RAM wrappers, takes its test enable
from the one net ``dft_test_en`` of ``avp_top``, which reaches each unit on its
own ``*_test_en`` port (``vx_test_en`` of the vertex finder, for example).
No unit registers it on the way to its gates. The net is tied low in this
release, so no gate bypasses its enable.

ASAP7 has no enable flop, so every data register bank sits behind a clock gate
(``avp_clock_gate``) that opens only when its stage holds a valid item. Valid
and control bits stay on the free-running clock with their reset. A control
bit that travels with gated data (the weight control chain, the fold pipes,
the slot carry and flags of the accumulator) sits behind the same gate and
still takes the asynchronous reset. A data register therefore keeps an old
value in idle cycles, and no logic reads it while its valid bit is low. The
banks and their enables:

.. list-table::
   :header-rows: 1

   * - Unit
     - Gated banks and their enables
   * - Port buffers
     - Head word on a push or a held skid word, skid word on an input while
       armed, each output FIFO entry on its write
   * - ``avp_link_rx``
     - Candidate input word of each lane on the buffer's valid, CRC state on
       a taken header or candidate, store address and data and histogram bin
       and increment on the candidate valid
   * - ``avp_vertex``
     - Each group of 16 histogram bins on a write to that group, with one
       valid bit per group in place of a clear of every bin; readout, window
       and argmax stages on their valid bits
   * - ``avp_event_store``
     - Each bank on its write, the address and data of each input lane on
       its write enable, the read words on their read enables
   * - ``avp_classify``
     - Word stages only for beat 0 and for beats that hold a kept word,
       which are the only beats it reads from the store, region fields on
       the classifier strobe
   * - ``avp_bcast``
     - Input words on their lane's kept bit, list stream stages, column
       operands on a beat with a valid neighbor, row operands at the start of
       a group with a valid slot, slot words on a non-empty slot, and the list
       buffers on their writes
   * - ``avp_bcast_map``
     - Placed pileup words on a beat with a pileup charged, and each row of
       the slot buffers on a write to that row
   * - ``avp_pair_array``
     - Engine stages per row on that row's enable (stage 1 on the row enable
       of the beat, later stages on the registered enables), row sums on the
       row enable
   * - ``avp_accum_log``
     - Each input row on its in-cone bit, each of the 48 slots on its first
       beat or a beat that adds to it, the log stages on their valid bits
   * - ``avp_alpha_dly``
     - Each entry only on its write, the read register only on a read
   * - ``avp_pu_sample``
     - Alpha and zone of each lane only on a sample, the tag on a slot pair
   * - ``avp_weight``
     - Every stage of each lane only for a filled slot, the record constants
       when a lane is filled, the CDF read-back word on its valid
   * - ``avp_pu_estimator``
     - Sample pipeline only for pairs that take a sample, sum sets in sample
       and clear cycles, fold datapath only in running regions, state at the
       commit and the published copy at the ``walpha`` strobe
   * - ``avp_median``
     - Sample stages only for pairs with a sample of a median region, sum
       sets in sample and clear cycles, the sample array while a pair is
       inserted, the index, select and calculator stages once per median
       region, the event at H + 123 and the readback on the event
   * - ``avp_sort``
     - Push stage on a charged push, stages 1 to 3 on their valid items, the
       sorter array entries and move record only while a batch holds a valid
       item, and each pair of the drain register only while the two ranks it
       takes next are valid
   * - ``avp_pack``
     - Drain words on their valid, frame fields when a frame starts
   * - ``avp_config``
     - APB address and write data on ``apb_psel``, shadow registers on their
       writes and response registers during a transfer (``avp_config_regs``),
       the configuration in force around a commit, the CDF table address and
       data when a transfer takes the shadow bank, and each of the eight
       region records when its region opens (``avp_config_rec``)
   * - ``avp_seq``
     - Strobe tags on their strobe, the status staging and table on the
       status valid
   * - ``avp_monitor``
     - Each counter on its event or clear, the status stage on
       ``rx_stat_valid``, the broadcast stage and LAST_OCC on ``bc_info_v``,
       pending drop sums on the status stage or a drop, each occupancy tag on
       its status, the median fallback count on ``md_ev_v``. The 8-bit engine
       increment runs on the free-running clock

In most units a gate whose enable is held low by reset registers has its own
reset input tied off, so that no path runs from the reset net into the latch.
The gates of the sorter, the estimator, the median unit, the sample tap and
the weight unit still take the reset.

Weight unit
-----------

``avp_weight`` takes one slot pair per cycle from the alpha delay buffer
(``ad_*``) and presents its result ten cycles later on ``wt_*``. No stage
holds more than one adder or one rank of byte products in series, so that the
unit keeps its margin at the slow corner. The CDF table banks and their
read-back path are in ``avp_weight_cdf``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Zone from ``|eta|`` and the zone bounds, slot fields and the zone
       constants of the record
   * - 2
     - Mean and inverse variance of the zone, from the estimator when
       ``pe_run`` is high, else from the record
   * - 3
     - The median constants of the zone in their place when ``md_run`` is
       high, then ``|alpha - mean|`` and its sign, from two differences formed
       side by side
   * - 4
     - Three 8 x 8 partial squares
   * - 5
     - ``|d|^2``
   * - 6
     - Eight byte products of ``|d|^2`` and the inverse variance
   * - 7
     - Chi-square in two 24-bit halves, the carry of the lower half kept
       apart
   * - 8
     - Carry into the upper half, CDF index and table read, 3, 5 and 7 times
       pT
   * - 9
     - Weight, and pT times each radix-8 digit of the weight
   * - 10
     - Weighted pT, threshold compare on a sum of its own, output registers

The pileup constants come from three sources, in this order of priority: the
median unit (``md_run``), the running estimate (``pe_run``) and the region's
record. The threshold always comes from the record.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``pe_run``, ``pe_mean``, ``pe_ivar``
     - 1, 4 x 16, 4 x 16
     - Running estimate of the region, from H + 123 to the next ``walpha``
       strobe, read in stage 2
   * - ``md_run``, ``md_mean``, ``md_ivar``
     - 1, 4 x 16, 4 x 16
     - Median constants of the region, valid for its weight window from
       H + 124 (``AVP_SCH_MED_USE``), read in stage 3

Stage 2 of the first slot pair selects in H + 123, one cycle before the median
constants are valid, so they replace the stage 2 result in front of the
difference of stage 3.

The CDF index drives the table address in stage 8 without a register of its
own. The threshold test ``wpt >= threshold`` is taken as the sign of
``pT * w + 128 - 256 * threshold``, which equals it for every weight up to 256.

Running pileup estimate
-----------------------

In the running-estimate mode the pileup mean and inverse variance of each zone
come from the alphas of the region's own pileup charged, averaged over earlier
regions, instead of the fixed constants of the record. ``avp_pu_estimator``
sits beside the weight unit and owns all of its state.

A region is *running* when its record has PUMODE = 1 (running estimate) and
BYPASS = 0. A region in the median or the reserved mode is not running. A
running region whose previous region was not running, or which is the first
region after reset, is a *first running region*. Regions are counted in the
order of their tags, which is the order in which they opened.

Pileup slots
~~~~~~~~~~~~

In a running region, and in a median region (section Median pileup
estimate), the scheduler places the kept PU charged in the row slots
after the neutrals, in index order, until the 48 slots are full. They pass
through the array, the accumulators and the log unit like neutrals, with kind 2
on ``bc_slot_kind``, and count in the engine duty. The weight unit never sends
them. Their alpha is taken over the same neighbor list as the neutrals of the
region.

Samples
~~~~~~~

A PU charged slot whose in-cone bit is set gives one sample: its alpha ``a``
(16 bits signed, LSB 2^-10) in its zone ``z``, found from its ``|eta|`` with the
region's zone boundaries as for a neutral. A slot without a pair in the cone
gives no sample. Per zone the estimator keeps the region's count ``n`` (0 to
48), sum ``S`` of ``a`` (signed, LSB 2^-10) and sum ``T`` of ``a^2``
(unsigned, LSB 2^-20). Samples are taken in every region and used only by the
fold of a running region.

State and fold
~~~~~~~~~~~~~~

Per zone the state holds a running mean ``M`` (34 bits signed, LSB 2^-26), a
running mean square ``Q`` (48 bits unsigned, LSB 2^-36) and the values the
weight unit and the registers see, ``MEAN`` (16 bits signed, LSB 2^-10) and
``IVAR`` (16 bits, LSB 2^-16). Reset sets ``M`` and ``Q`` to zero, ``MEAN`` to
0 and ``IVAR`` to 0xFFFF.

Every region has a fold slot from H + 120 to H + 143 (strobe ``fold``). The
state changes only in
the last cycle of a fold slot, H + 143, and only as follows, in this order.

#. Restart, in a first running region (also when that region is bad). For
   every zone, from the region's own record: ``MEAN = PU_MEAN``,
   ``IVAR = PU_IVAR``, ``M = PU_MEAN * 2^16`` and
   ``Q = 16 * (Vs + Mh^2)`` with ``Mh = PU_MEAN * 2^6`` and ``Vs`` the
   variance of ``i = max(PU_IVAR, 256)``: ``p = msb(i)``, ``f`` the 10 bits of
   ``i`` below its leading one (zero-filled when p < 10) and
   ``Vs = RECIP[f] << (32 - p)`` (LSB 2^-32). The floor of 256 keeps the
   seeded variance at or below 256, far beyond any alpha spread.
#. Fold, in a running region that is not bad. Each zone with ``n > 0`` takes
   the region mean ``m = S * RC[n]`` (LSB 2^-26) and mean square
   ``q = T * RC[n]`` (LSB 2^-36), with the count reciprocal
   ``RC[n] = round(2^16 / n)`` (halves up, ``RC[1] = 65536``), and with
   ``s = EST_SHIFT`` of the region's record (0 to 15)

   * ``M = M + ((m - M) >>> s)`` and ``Q = Q + ((q - Q) >>> s)``, where
     ``>>>`` is an arithmetic shift (rounding toward minus infinity)
   * ``MEAN = min(max(M >>> 16, -32768), 32767)``
   * ``Mh = M >>> 10`` (LSB 2^-16) and ``V = (Q >> 4) - Mh^2`` (signed, LSB
     2^-32). When ``V < 2^32`` it is set to ``2^32``. This clamps the variance
     at 1.0, the smallest spread the inverse variance format allows, so
     ``IVAR`` never overflows.
   * ``p = msb(V)``, ``f`` the 10 bits of ``V`` below its leading one, and
     ``IVAR = RECIP[f] >> (p - 32)``.

   A zone with ``n = 0`` keeps its state.
#. Nothing, in every other region (not running, or running and bad).

``RECIP`` is the reciprocal table of the pair engines (section Numeric
formats). The running variance is the averaged mean square minus the square
of the running mean, so a zone with one sample per region keeps a spread and
does not collapse to the floor.

Use of the estimate
~~~~~~~~~~~~~~~~~~~

A running region n whose regions n - 1 and n - 2 were both running (and came
after the last reset) uses ``MEAN`` and ``IVAR`` as they stood after the fold
slot of region n - 2. Every other region, including the first two running
regions of a run, uses ``PU_MEAN`` and ``PU_IVAR`` of its own record. The
threshold always comes from the record. Because the rule counts regions and
not cycles, the weights do not depend on region spacing.

The estimator takes the constants of region n at its ``walpha`` strobe
(H + 122) and presents them on ``pe_run``, ``pe_mean`` and ``pe_ivar`` from
H + 123 until the next ``walpha`` strobe, which covers stage 2 of every slot
pair of the region (H + 123 to H + 154).

The fold slot stays at H + 120 .. H + 143 and does not move with the weights.
Region n + 2 clears the same sum set at H + 147 at the earliest and adds its
first samples a few cycles later, so a fold slot 47 cycles later would fold
the partial sums of region n + 2 as those of region n. For every region
spacing of
36 cycles or more the copies stand as follows at the ``walpha`` strobe of
region n:

- the fold slot of region n - 1 has ended, by H + 107 at the latest
- the fold slot of region n starts at H + 120 and commits at H + 143, after
  the strobe
- so the state holds the values after fold slot n - 1, and the previous copy
  those after fold slot n - 2.

The estimator therefore always hands region n the previous copy. Before this
change the weights came 47 cycles earlier, and the fold slot of region n - 1
could end before or after the strobe.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``ps_v``, ``ps_tag``
     - 1, 3
     - A slot pair at the sample tap, H + 76 + 12g + k
   * - ``ps_take``, ``ps_alpha``, ``ps_zone``
     - 2, 2 x 16, 2 x 2
     - Sample of each lane (PU charged with the in-cone bit), its alpha and
       zone
   * - ``pe_run``, ``pe_mean``, ``pe_ivar``
     - 1, 4 x 16, 4 x 16
     - Constants of the region in the weight window. With ``pe_run`` low the
       weight unit takes the record's constants
   * - ``pe_rd_mean``, ``pe_rd_ivar``
     - 4 x 16, 4 x 16
     - ``MEAN`` and ``IVAR`` after the last fold slot, for the registers

Storage
~~~~~~~

The per-zone sums are kept in two sets selected by tag bit 0, because region
n + 1 can take its first sample (H + 112) before region n's fold slot reads
the sums. A region clears its set at its own ``alpha`` strobe (H + 75), before
its first sample. Region n - 2 has left that set by then, because its fold
slot ended at H + 71 at the latest. The sums, the state and the two published
copies sit behind clock gates that open only in sample and fold cycles.

Implementation
~~~~~~~~~~~~~~

The samples leave the sample tap ``avp_pu_sample`` at H + 76 + 12g + k. The
tap reads the undelayed alphas and slot information, with the zone bounds of
the record, so the sums are final before the alpha delay buffer hands the
first pair to the weight unit. The estimator squares
the alpha of each lane in three 8 x 8 partial products, registers the count
and alpha increments of each zone and adds them to the sums four cycles after
the tap, so the last sum is final at H + 112. The two squares of a cycle are
added straight into ``T``, which is kept in two 18-bit halves. The carry out
of the lower half enters the upper half with the next add, and the carry of
the last add is added when the fold slot reads ``T``.

The two sum sets are an instance of ``avp_pu_sumset``, the module that also
holds the median unit's sums. It takes a clear per set and three gated
clocks per set, one each for the count, ``S`` and ``T``. The estimator adds
all three sums in the same stage, so one gate per set drives all three
clocks.

The fold datapath ``avp_pu_fold`` takes one zone per cycle and has 14
stages, with every product split into partial products of at most 12 x 12
bits and every sum kept to one adder per stage. ``T`` enters the products in
three 12-bit slices, and the region mean square is added in two halves over
two stages with the carry of the lower half registered. Each averaging step
is formed as ``(a >>> s) - (b >>> s) - c``, which equals ``(a - b) >>> s``
when c is 1 exactly if the low s bits of a are below those of b. No full
difference then stands in front of the shift, and the new mean and the new
mean square are three-operand sums added in two halves. A zone that does not
fold shifts ``M`` or ``Q`` in place of ``m`` or ``q``, which gives a zero
step. ``Mh^2`` is formed from six byte products of ``|Mh|`` placed in three
rows without overlap, and ``V`` is the sum of ``Q >> 4``, the inverted rows
and 3, again in two halves.

The ``fold`` strobe (H + 120) latches the record and status of the region.
Zones 0 to 3 enter at H + 121 to H + 124, and their results are staged by
H + 138. In cycle H + 143 the staged values are written to the state and the
state before the fold to the previous copy, so a read in that cycle still
sees the old values. A region that is not running issues no zone, because
it keeps the state. Restart and fold run in the same pass. A zone of a first
running region that is not bad and has samples is restarted and then folded.
A zone that is restarted but not folded takes ``PU_MEAN`` and ``PU_IVAR``
unchanged. The restart reads ``RECIP`` in
stage 2 and the fold in stage 12, so both share one table.

At the ``walpha`` strobe of region n the estimator copies the previous copy
to ``pe_mean`` and ``pe_ivar``. These outputs carry the same values when
``pe_run`` is low, and the weight unit then takes the record's constants. Because the estimator values reach the weight unit in the cycle
they are used, the weight unit only selects the mean and inverse variance of
the zone with ``pe_run`` in stage 2 and forms ``alpha - mean`` in stage 3.

The state, previous and published registers have no reset of their own,
because their gated clocks do not run in reset. A valid bit on the
free-running clock stands for the reset values (``MEAN`` 0, ``IVAR`` 0xFFFF,
``M`` and ``Q`` zero) until the first commit, which writes every zone, and
until the first ``walpha`` strobe for the published copy.

Median pileup estimate
----------------------

In the median mode each zone's pileup mean and inverse variance come from the
alphas of the region's own pileup charged, so that the weights of a region
follow its own pileup and no state carries over between regions. A region is
a *median region* when its record has PUMODE = 2 and BYPASS = 0. A region
whose record has the reserved PUMODE = 3 runs as a fixed-constant region
(no pileup slots, the constants of its record) and is counted in counter 30.

A median region is not a running region. It neither folds nor restarts the
running estimate, and the running region after it is a first running region
(section Running pileup estimate).

Samples and median
~~~~~~~~~~~~~~~~~~

The samples are those of section Running pileup estimate, Samples. Each PU
charged slot of the region whose in-cone bit is set gives its alpha ``a``
(16 bits signed, LSB 2^-10) in its zone ``z``. Per zone the region has
``n`` samples (0 to 48, and at most 48 minus the neutral count over all
zones), their sum ``S`` and their sum of squares ``T`` (LSB 2^-20).

A zone falls back when ``n < MEDMIN`` or ``n = 0``, with ``MEDMIN`` (1 to
48) from the region's record. It then uses ``PU_MEAN`` and ``PU_IVAR`` of the
record and its fallback bit is set. Every other zone computes, exactly in
integers:

* the lower median ``m``, the sample of rank ``floor((n - 1) / 2)`` when the
  zone's samples are put in ascending order of alpha, rank 0 being the
  smallest. Equal alphas are interchangeable, so the order among them does
  not matter.
* ``V = T - 2 m S + n m^2``, the sum of ``(a - m)^2`` over the zone's
  samples (LSB 2^-20, at least 0 and below 2^38)
* ``Vc = max(V, n * 2^20)``, which clamps the mean square deviation at 1.0,
  the smallest spread the inverse variance format allows
* ``p = msb(Vc)`` (at least 20) and ``f`` the 10 bits of ``Vc`` below its
  leading one
* ``MEAN = m`` and ``IVAR = min((n * RECIP[f]) >> (p - 20), 65535)``

``RECIP`` is the reciprocal table of the pair engines (section Numeric
formats). The saturation after the multiply and shift is needed because the
clamp alone still lets ``n * RECIP[f]`` reach 2^16 after the shift, for
example with five equal samples (``Vc = 5 * 2^20``, ``f = 256``,
``5 * 52429 >> 2 = 65536``).

Use and readback
~~~~~~~~~~~~~~~~

Every neutral of a median region uses the ``MEAN`` and ``IVAR`` of its zone
in the chi-square of section Numeric formats, and the threshold of its zone
from the record. The weights of a bad median region are formed but never
sent.

The results of a median region that is not bad are written to the readback
registers (``MED_MEAN``, ``MED_IVAR``, ``MED_STAT`` with the fallback bits and
``MED_COUNT`` with ``n`` per zone) at the end of cycle H + 124
(``AVP_SCH_MED_PUB``), and in the same cycle counter 31 adds the number of
zones that fell back. A bad median region and a region of another mode change
neither. After reset the readback registers hold ``MEAN`` 0, ``IVAR`` 0xFFFF,
no fallback bit and counts of zero.

Schedule
~~~~~~~~

The last alpha of a region leaves the log unit at H + 106, and the first
neutral of the region needs the median in the chi-square stage. The weight
stage, the sort window and the drain therefore run ``AVP_SCH_ADLY`` = 47
cycles later than the alphas in every mode, so that the offsets do not depend
on the mode. The slot alphas, in-cone bits and slot words wait in the alpha
delay buffer, and the latency from T0 to the first output word is unchanged.
The pileup samples are still taken from the undelayed alphas (H + 76 + 12g +
k), so the running estimate's sums and fold slot keep their cycles. The
median unit has its results ready for the weight unit from H + 124
(``AVP_SCH_MED_USE``), when the first delayed slot pair reaches the stage
that selects the zone constants.

Implementation
~~~~~~~~~~~~~~

``avp_median`` holds all state of the median mode. It takes the pileup
samples beside the running estimator and presents the constants of a median
region to the weight unit from H + 124.

A sample of slot pair k of group g arrives at H + 76 + 12g + k and is
registered only when a lane takes a sample and the region at the front of
the unit is a median region. In the next cycle, sample stage 1, the count of
each zone adds its increment directly, because the index stage reads the
counts one cycle after the last stage 1. The alpha increment is registered
and added to ``S`` in stage 2. The square of each alpha is formed as in the
running estimator, from three 8 x 8 partial products of its magnitude,
steered to its zone and added into ``T`` in stage 4. ``T`` is kept in two
18-bit halves, and the carry of the lower half enters the upper half with
the next add. The carry of the last add is taken in by the calculator. The
sums are an instance of ``avp_pu_sumset``, as in the running estimator, but
the count, ``S`` and ``T`` each have a gate per set of their own, because
they add in different stages.

The samples are also inserted into a 48-entry array kept in ascending order
of the key ``{zone, alpha ^ 0x8000}``, so that each zone occupies a run of
its own. The array has two insertion ports and follows the sorter. In the
cycle after a pair is registered, both lanes are compared with every entry
and with the pair being inserted, and the order of the two lanes is compared
beside them and applied to the compare bits afterwards, so a lone sample on
lane 1 becomes the first item. In the next cycle the bits are steered by the
last move and the array takes the pair. The last pair lands at the end of
H + 109. The median of zone z is then entry ``base + (n - 1) / 2``, where the
base counts the samples of the zones below it.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - H + 75
     - ``alpha`` strobe
     - Clear the array and the sum set of tag bit 0, take the mode from the
       record
   * - H + 76 .. H + 107
     - Sample tap
     - Lanes with a sample registered
   * - H + 77 .. H + 108
     - Sample 1
     - Zone increments, count, magnitudes, array compare
   * - H + 78 .. H + 109
     - Sample 2
     - Alpha sum, partial squares, array update
   * - H + 79 .. H + 110
     - Sample 3
     - Squares in their zone
   * - H + 80 .. H + 111
     - Sample 4
     - Square sum
   * - H + 109
     - Index
     - Entry of each median, counts, record constants and MEDMIN latched
   * - H + 110
     - Select 1
     - 16 to 1 in each of three groups of entries, per zone
   * - H + 111
     - Select 2
     - Group of the median, ``m``
   * - H + 112
     - Calculator 1
     - ``m`` times each 3-bit half of ``n``, fallback flag
   * - H + 113
     - Calculator 2
     - ``D = n * m - 2 * S``, copy of ``m``
   * - H + 114
     - Calculator 3
     - Each byte of the copy of ``m`` times each byte of ``D``
   * - H + 115
     - Calculator 4
     - ``m`` times each byte of ``D``
   * - H + 116
     - Calculator 5
     - Lower 18 bits of ``V = T + m * D`` and their carry, two partial sums
       of the upper 20 bits
   * - H + 117
     - Calculator 6
     - Upper 20 bits of ``V``
   * - H + 118
     - Calculator 7
     - ``Vc = max(V, n * 2^20)`` and its leading one ``p``
   * - H + 119
     - Calculator 8
     - ``f`` and ``p - 20``
   * - H + 120
     - Calculator 9
     - ``RECIP[f]``
   * - H + 121
     - Calculator 10
     - ``RECIP[f]`` times each half of ``n``
   * - H + 122
     - Calculator 11
     - ``n * RECIP[f]``
   * - H + 123
     - Calculator 12
     - Shift right by ``p - 20``, saturation at 65535, fallback, ``md_mean``,
       ``md_ivar``, ``md_run`` and the event count
   * - H + 124
     - Readback
     - ``md_ev_v`` high, readback written at the end of the cycle

The index stage is placed at H + 109 (``AVP_SCH_MED_INDEX``, 15 cycles
before ``AVP_SCH_MED_USE``), and the step counter of the front is derived
from it. The counts are final from H + 109 and the array from H + 110, so
the index stage and select stage 1 read them with no cycle to spare. The
last add to ``S`` falls in the index stage itself, which is early enough
because calculator stage 2 is the first to read ``S``.
Elaboration of ``avp_median`` stops if the schedule offsets would make
either read come before its data, or if the back stages would no longer end
at ``AVP_SCH_MED_USE``.

The four zones have a calculator each, with a reciprocal table each, so the
calculator stages run once per region. ``m`` is split into an unsigned low
byte and a signed high byte, so no product of ``m`` and ``D`` is wider than
9 x 9 bits, and stage 4 joins the two halves. ``V`` lies below 2^38, so every
operand of its sum is taken modulo 2^38 and the sign bits above are dropped.
Stage 7 finds the leading one of ``V`` and that of ``n * 2^20`` beside the
clamp compare and keeps the one the clamp selects. Calculator stage k reads the
inputs and the results of earlier stages directly, because each stage is
loaded once per region and holds its value until the next median region
reaches it. The count of each zone drives every stage, so the clamp and
the product with ``RECIP`` take registered copies of their own, kept apart
in synthesis. In the same way stage 3 multiplies a copy of ``m`` registered
in stage 2 and kept in synthesis. The select 2 register that holds ``m`` also
drives stages 1 and 12, and its paths into the byte products left stage 3
without a margin that held between synthesis draws. The copy equals ``m``
because ``m`` holds over the calculator stages.

Every store belongs to one region over a fixed span, and the bound checker
and the formal job check each span.

- The sum sets are selected by tag bit 0. A region clears its set at its
  ``alpha`` strobe, and the calculator reads ``T`` until H + 116. Region
  n + 1 adds from H + 113 at the earliest, so a single set would not do,
  while region n + 2 clears the set at H + 147 at the earliest.
- The array is cleared at the ``alpha`` strobe and read once, in select
  stage 1 at H + 110. The next ``alpha`` strobe comes at H + 111 at the
  earliest and clears the array at the end of that cycle, so one array is
  enough.
- The index, select and calculator stages run from H + 109 to H + 124 and
  are free again 20 cycles before the index stage of the next region.
- ``m`` is registered at the end of H + 111 and read by calculator stages 1
  and 12 and by the copy of stage 2 until H + 123. The next region registers
  it at the end of H + 147 at the earliest.
- ``md_mean`` and ``md_ivar`` are written at the end of H + 123 and read by
  the weight unit until H + 155. The next region writes them at H + 159 at
  the earliest.

The front of the unit (``alpha`` strobe to index stage) and the back stages
are timed by a step counter and a shift register on the free-running clock.
Each sample stage, the count, the alpha sum and the square sum of each set and the array
batch and entries have a gate of their own, as do the index, both select stages and each calculator stage,
which open once in a median region. The results, the event count and the
readback are behind gates that open at H + 123 and on the event. The
readback registers take the asynchronous reset to their reset values, and
the other gated registers have none.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``sq_alpha_v``, ``sq_alpha_tag``
     - 1, 3
     - ``alpha`` strobe, H + 75 of every region
   * - ``cfg_rec_flat``, ``sq_stat_flat``
     - 8 x 320, 8 x 26
     - Region records and receiver status by tag
   * - ``ps_v``, ``ps_tag``
     - 1, 3
     - Slot pair at the sample stage, H + 76 + 12g + k
   * - ``ps_take``, ``ps_alpha``, ``ps_zone``
     - 2, 2 x 16, 2 x 2
     - Sample of each lane, its alpha and zone
   * - ``md_run``, ``md_mean``, ``md_ivar``
     - 1, 4 x 16, 4 x 16
     - Constants of the region from H + 124 until the next region's
       H + 124, ``md_run`` low outside a median region
   * - ``md_ev_v``, ``md_ev_fall``
     - 1, 3
     - Event of a median region that is not bad, in H + 124, with its
       fallback zones
   * - ``md_rd_mean``, ``md_rd_ivar``, ``md_rd_fall``, ``md_rd_count``
     - 4 x 16, 4 x 16, 4, 4 x 6
     - Readback of the last median region that is not bad, written at the
       end of H + 124
   * - ``md_test_en``
     - 1
     - Test enable of the clock gates
