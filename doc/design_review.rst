Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan. They worked
concrete cases through it and reported the faults they could show. The plan was fixed for each one. The table
keeps the failing case, its severity, the fix and the test or run that covers it. A test name refers to
``make test TEST=<name>``. The state of each test (passing, or listed in ``doc/known_issues.rst``) is given in
the known-issues list, not here.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 8 40 30 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R1
     - high
     - Point contexts were tied to the two histogram buffers. With SHOTS = 8 in DUMP mode, or with long AXI stalls,
       a new point overwrote the context of a point whose sweep was still running, so its later channels used the
       wrong gates, temperature and table.
     - A pool of four contexts, freed at write-back or drop. A point starts only with a free buffer and a free
       context, and ingress decides this during the last shot of the previous point.
     - ``cfg_every_point``
   * - R2
     - high
     - In DUMP mode the descriptor was claimed at the first record, long after the sweep had to emit dump data.
       The sweep waited for credit that never came and the block hung.
     - The descriptor is claimed, or the point dropped, before the sweep issues its first bin, in every mode.
       Dump credit exists only after the claim.
     - ``dump_late_desc``; ``empty_ring``
   * - R3
     - high
     - The walk table was read from the active table while a point was processed, so a table load landing in
       mid-point mixed old offsets and gains with new walk entries.
     - The walk table swaps with the rest of the table and is copied into each point's coefficient set.
     - ``table_midpoint``; ``table_snapshot_race``
   * - R4
     - high
     - A registered ready that only kept room for four entries let a bank FIFO overflow when four events per
       cycle went to four bins of one bank.
     - Ready counts the entries still inside ingress and keeps room for four beyond them. Bank FIFOs are 32 deep.
     - ``bank_storm_one_bank``; FIFO overflow assertion in ``lrp_hist``
   * - R5
     - high
     - The centroid window included bins outside 0..1023, blanked bins and the FIRST_PHOTON fold bin, moving
       echoes near the edges by up to several LSB.
     - Window bins carry a valid bit. Invalid bins add nothing to any sum or to the width, and only in-gate bins
       can be maxima.
     - ``edges``
   * - R6
     - high
     - The drift filter truncated, so it lagged a rising drift by up to 2^s - 1 steps, 59 ps at s = 4.
     - The filter keeps extra fractional bits and is rounded where it is used.
     - ``track_drift``; filter checks in ``cal_cal``
   * - R7
     - high
     - A 16-bit gain near 1.0 left up to 31 ps of rounding at long range, the whole bias budget.
     - The table stores the gain as a deviation with 2^-19 steps, and the interpolated gain keeps at least 20
       fractional bits.
     - range checks in ``cal_cal``; ``temp_corners``
   * - R8
     - medium
     - A merged update that crosses 1,023 must add only the residuals of the hits that fit, but the entry held
       only their sum.
     - Update entries carry each hit's residual in lane order.
     - ``bank_storm``; ``hist_unit``
   * - R9
     - medium
     - A TABLE descriptor posted behind unused POINT descriptors while disarmed never ran.
     - CTRL.RING_FLUSH hands the unused descriptors back while disarmed.
     - ``flush_table``
   * - R10
     - medium
     - With one reference channel lost, the mean of the remaining one moved the reference time by half the
       difference of the two channels.
     - The missing channel's time is estimated from the present one with the difference of their nominal times.
     - ``ref_one_lost``
   * - R11
     - medium
     - Shoulder maxima of strong echoes filled the eight candidate slots and pushed out a weaker real surface.
     - Candidates within PULSE_WIDTH bins of a stronger one merge into it at capture.
     - ``shoulders``; ``lanes_peak``

Second review
-------------

A second reading of the plan and the requirements found the cases below. Nothing was run by the reviewer.

.. list-table::
   :header-rows: 1
   :widths: 5 8 40 30 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - S1
     - high
     - In bright ambient light with FIRST_PHOTON and Coates, every shot has fired early in the histogram. The last
       bins see N - S = 1 or 0, so one ambient photon saturates the corrected count and becomes the strongest
       echo, and the empty tail drives the background minimum and the threshold to zero.
     - PILEUP_CFG.NS_FLOOR: bins with N - S below the floor are invalid for the filter and peak search, blocks
       that contain them are left out of the background minimum, and the channel is flagged FLOOR_HIT.
     - ``bright_sun``
   * - S2
     - high
     - RING_FLUSH accepted while a TABLE descriptor was being loaded handed the descriptor back to firmware while
       the hardware still read its image and later wrote it back, corrupting ring ownership.
     - RING_FLUSH is refused while any descriptor is fetched, executed or written back, or a point is in flight.
     - ``flush_during_table``; ``flush_table``; ``flush_outcome``; ``dma_unit``
   * - S3
     - high
     - Factory calibration counted points without a reference time, adding the nominal-versus-true reference
       error of those points into every channel's offset.
     - Points flagged REF_LOST are left out of every factory sum and count, so they count against the
       half-the-points rule.
     - ``factory_ref_lost``
   * - S4
     - high
     - Factory mode wrote the point's mean reference time into both reference rows, so a later loss of one
       reference channel shifted every range by half the channels' difference.
     - Each reference channel's own time is summed and counted separately and written to its own row.
     - ``factory_ref_rows``
   * - S5
     - medium
     - Factory results written to the active table across a point start gave that point a snapshot with some new
       and some old offsets, and a pending table swap in between left the table mixed for good.
     - Factory results are collected first and written as one uninterrupted group. Table swaps and coefficient
       snapshots wait until the group is complete. A TABLE descriptor taken while a factory run is requested or
       busy is written back with CAL_BUSY and not executed, because a swap after the group would replace the
       factory results.
     - ``factory_atomic``; ``table_during_factory``

Third review
------------

The changes for the stuck-channel check, the drift filter of the deviation from the nominal, the table hazards and
the window read of the merge were reviewed from the requirements, the specification and the unit notes only, by a
reviewer who had no part in them. Nothing was run by the reviewer. The fixes are in the specification and the
design.

.. list-table::
   :header-rows: 1
   :widths: 5 8 40 30 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - T1
     - high
     - A TABLE descriptor taken before a factory request passed the CAL_BUSY check, and its slow load ended during
       the run. Its swap then landed inside the run, mixing the gain and walk of two tables in the sums, or after
       the result group, so the new offsets sat in the shadow copy while CAL_DONE reported them written.
     - A run begins only at a point start at which no table load is in progress, and the request waits meanwhile.
     - ``factory_atomic``; ``table_during_factory``; ``dma_unit``
   * - T2
     - medium
     - A factory request could not be withdrawn, and while it waited every TABLE descriptor came back CAL_BUSY, so
       firmware that had requested a run before loading a table had to arm and calibrate against undefined gains,
       or reset.
     - A CAL_CTRL write with FACTORY = 0 withdraws a request whose first point has not started. The start wins
       in the start cycle.
     - ``regs_unit``
   * - T3
     - medium
     - The unit notes of calibration and DMA still described the filter of the reference time, the load over a
       queued snapshot as a hazard, and descriptor codes 0 to 3 only.
     - The notes follow the specification. Which unit holds back the load's first write (the DMA, on a hold from
       the snapshot unit) is stated.
     - none (documents)
   * - T4
     - medium
     - The notes gave three different release cycles for a context, so a marker or a ring flush two cycles after
       a B response could take or pass a context that the specification still counted as in use.
     - A context is in use for the two cycles after its release event and free from the third, with one release
       per cycle, stated alike in the specification and the notes.
     - ``flush_outcome``
   * - T5
     - medium
     - In FIRST_PHOTON mode with a cover-glass return in every shot, every first event folds into bin GATE_LO - 1,
       so T = M and a healthy channel entered the stuck map after STUCK_POINTS points.
     - M leaves out the fold bin, while T still counts it.
     - ``health``; ``health_unit``
   * - T6
     - low
     - The table epoch had no width and no sampling cycle, so a narrow epoch could wrap during a run of REF_LOST
       points and a stale filter value would look valid.
     - The epoch counts without limit and is noted as the snapshot reads the table. The design keeps a flag per
       coefficient set that cannot wrap.
     - ``track_drift``; ``cal_cal``
   * - T7
     - low
     - It was not said whether a claim that meets a refused TABLE descriptor drops its point, or when a TABLE
       descriptor counts as taken for the CAL_BUSY check.
     - The claim goes on to the next descriptor, and a TABLE descriptor is taken in the cycle before its load
       start.
     - ``dma_unit``; ``table_during_factory``

The reviewer also recomputed the record latency with the merge's extra cycle per echo (about 16.1 us against
25 us) and noted that a claim behind several table loads waits for each of them. The DMA notes also asked for an idle
dump path before a ring flush, which the specification's list of flush conditions did not name (settled under V4).

Review of release 1.0
---------------------

A review of release 1.0 against the requirements and the specification found the cases below. The fixes are in the
design, the specification and the tests.

.. list-table::
   :header-rows: 1
   :widths: 5 8 40 30 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - V1
     - high
     - ``i_rst_n`` was one net from the port to about 168,000 register resets, and eight handshake outputs were
       ANDed with the port. The path from ``i_rst_n`` through the reset buffers to ``o_rready`` failed by 94.7 ps
       in the whole-design layout, and a port-to-port path through a reset is not acceptable at a block boundary.
     - The reset is registered at the port by a synchronizer wrapper and again by one register per unit
       (``lrp_reset``), so the logic sees it two cycles late. Each group of handshake outputs is gated by a register
       of the same input, low exactly while its unit is in reset. The specification states the latency, cycle 0
       and the ports in reset.
     - ``reset_ports``; ``reset_midtraffic``; ``reset_x``; ``make gls-reset``; ``make synth``
   * - V2
     - medium
     - A bank of a lane's window store is written again once the merge returns the channel credit, and only an
       assertion on a write and a read of one bank in the same cycle guarded it. A write into a bank whose item was
       still held by the merge and read later would not have been seen.
     - A checker bound into every lane asserts that a window write goes only into a bank of which the merge holds
       no item, in every top-level test, and measures the closest write after a bank's release (54 cycles, the
       bound of the credit path).
     - ``win_store_stress``; every top-level test
   * - V3
     - low
     - No test reached every receive channel in the stuck map at once, nor the withdrawal of a factory request by
       a write of FACTORY = 0.
     - Tests of both.
     - ``stuck_all_channels``; ``factory_withdraw``
   * - V4
     - medium
     - The DMA refused a ring flush while its dump path held data, which the specification's flush conditions did
       not name. After an AXI error halts the ring, a DUMP point aborted by the halt releases its context while its
       histogram data is still discarded, so firmware saw a refusal the specification did not explain.
     - The specification names the condition, and DMA_BUSY stays high until the data is discarded.
     - ``dma_unit``; ``flush_after_halt``
   * - V5
     - high
     - Found while settling V4. After a halt, a point aborted by it releases its context while its record and dump
       bursts may still be on the bus. A flush accepted then handed the buffer back to firmware, and the block
       wrote into it afterwards.
     - A flush also waits until no AW or W beat is pending and every write burst has its B response, and DMA_BUSY
       stays high until then.
     - ``dma_unit``; ``flush_after_halt``
   * - V6
     - low
     - The README named a tag that a landed repository does not hold.
     - The release is stated by its version, with a change history in the README.
     - none (documents)

Review of the long-range zoom plan
----------------------------------

The plan of zoom points was reviewed from the requirements and the plan alone. Rows Z1 to Z5 are the reviewer's,
fixed in the plan before design. Rows Z6 to Z17 were found while the specification was written from the plan, and
are fixed in the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 8 40 30 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - Z1
     - high
     - Sliding windows were placed around candidates merged at capture. A pedestrian at coarse bin 15 (count 30)
       and a wall at 19 (count 90) left one window at [16, 23], so the pedestrian's fine events were counted out
       and three windows stayed unused.
     - Fixed pages of 256 ns on a grid. The picker keeps the eight best coarse maxima without merging, and in rank
       order each adds its page and, at a page edge, the neighbouring page.
     - ``zoom_close_surfaces``; ``zoom_unit``
   * - Z2
     - high
     - Bit 31 was read with the point's shadowed setting while the TDC die switched its long-range mode on another
       shot, so a return at 3.0 us read as a ghost at 143 m, or flag1 read as timestamp bit 15.
     - ZOOM_CFG.ENABLE can change only while ingress is disarmed and no point is in flight (PSLVERR otherwise).
     - ``zoom_enable_rule``; ``reg_access``; ``regs_unit``
   * - Z3
     - medium
     - In FIRST_PHOTON mode the cover-glass fold landed in coarse bin 0, always a top-ranked maximum, and took a
       window from a surface at 550 m.
     - Coarse bins hold only events in the gate; the coarse fold bin enters the running sum and is never a
       candidate.
     - ``zoom_first_photon``
   * - Z4
     - medium
     - Forward placement of sliding windows could not fit candidates near 600 m: window starts past 56 wrapped the
       11-bit end, and clamping overlapped windows.
     - Pages on a fixed grid of 16, selected by a mask, cannot overlap or wrap.
     - ``zoom_range_ends``
   * - Z5
     - medium
     - Bin 0 of every window was blanked in FIRST_PHOTON mode, even in a window continuing the one before, so an
       echo there lost its largest bin.
     - Only the first bin of a run is a fold bin and blanked.
     - ``zoom_first_photon``; ``lanes_peak``
   * - Z6
     - medium
     - The end of the pick, and so the fine-shot count, depended on the drain of the bank FIFOs, which no port
       shows, so a model could not predict N_f.
     - The guard marker is the first marker accepted PICK_CYCLES = 1,024 cycles or more after the coarse marker,
       and the pick must end before then (asserted).
     - ``ingress_unit``; ``zoom_short``; every zoom test
   * - Z7
     - medium
     - A point shorter than its pick closed during the pick, and the next point's coarse fence waited behind it
       while its fine events met masks not yet written.
     - No point starts while a pick runs; ready is held low and the cycles count as overrun.
     - ``ingress_unit``; ``zoom_short``
   * - Z8
     - medium
     - A channel facing open sky selects no page, so its fine histogram is empty and the stuck check flagged it in
       every zoom point, as it did every channel of a ZOOM_SHORT point.
     - The stuck condition of a zoom point is taken from its coarse histogram during the pick.
     - ``health_unit``; ``zoom_unit``
   * - Z9
     - low
     - The rate monitor counted only accumulated events, so RATE_LO tripped on sky channels in zoom points.
     - Guard and out events count towards the rates.
     - ``ingress_unit``; ``health_unit``
   * - Z10
     - medium
     - The FIRST_PHOTON rank h/(N_c - S) was undefined for N_c - S <= 0, and a cross product with a negative
       divisor reversed the order.
     - A bin with D <= 0 is not a candidate, and h is capped at D.
     - ``zoom_unit``; ``model_selftest``
   * - Z11
     - medium
     - An early FIRST_PHOTON event inside a run (GATE_LO = 300, pages 1 to 3, an event at bin 280) folded into the
       next non-continuing segment, after the bins it precedes, so the pile-up correction under-counted echoes
       just above GATE_LO.
     - It folds into the fold bin of the run that holds the lowest selected page at or above its page.
     - ``ingress_unit``; ``zoom_first_photon``
   * - Z12
     - medium
     - With 11-bit gates, a point without zoom in FIRST_PHOTON mode and GATE_LO above 1,024 had no fold bin, and
       a 10-bit bin address wrapped.
     - In a point without zoom a gate value above 1,023 acts as 1,023.
     - ``regs_unit``; ``lanes_peak``; ``reg_access``
   * - Z13
     - low
     - A later SHOTS write could leave COARSE_SHOTS above SHOTS / 2, because both are shadowed.
     - Each write is checked against the other register as it reads back.
     - ``regs_unit``; ``zoom_enable_rule``
   * - Z14
     - low
     - MIN_COUNT = 0 made an empty coarse bin 63 a candidate.
     - A candidate also needs a count of at least 1.
     - ``zoom_unit``
   * - Z15
     - medium
     - Widening the time clamp and the saturation of dt for every point would change records of points without zoom
       when S0 is tiny.
     - The old limits stay for points without zoom; zoom points use 2^21.
     - ``cal_interp``; ``cal_cal``
   * - Z16
     - low
     - A ZOOM_SHORT point in FIRST_PHOTON mode with Coates has N = 0, so every bin would be a floor bin and every
       record would carry FLOOR_HIT.
     - A ZOOM_SHORT point's masks count as empty, and bins of unused segments are never floor bins.
     - ``zoom_short``; ``lanes_peak``
   * - Z17
     - low
     - A saturated coarse bin was not flagged, although its count limited the pick.
     - A coarse bin or coarse fold bin at 1,023 sets SATURATED of its channel.
     - ``zoom_unit``; ``lanes_peak``

The record latency of the plan was corrected for the 4.1 us window of the last long-range shot: about 21 us against
25 us. This eased no requirement.

Review of coincidence filtering
-------------------------------

Reviewers with only the requirements and the whole plan worked cases through the section on coincidence filtering.
A first pass stopped after its first finding, and a second pass, told of it, looked for the rest. The plan was fixed
for each finding (C1 to C5). Rows C6 to C10 were found while the specification was written, and the specification
carries their fixes.

.. list-table::
   :header-rows: 1
   :widths: 5 8 40 30 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - C1
     - high
     - The point store wrote row c - 1 after deciding channel c, so row 63 was never written. With PREV only,
       NEED = 1 and DROP against a wall that channel 63 sees in every point, channels 63 (PREV) and 62 (DIAG) read a
       row unwritten since reset.
     - After channel 63 is decided both rows 62 and 63 are written, so every row holds the point before when it is
       read. An assertion checks that no unwritten row is read.
     - ``coinc_edges``; ``coinc_unit``
   * - C2
     - high
     - The ECHOES cut was made in lrp_peak before support was known. With ECHOES = 1, a low K, DROP, SPACE and
       NEED = 1, a channel kept only an ambient echo over a supported weaker echo. The filter removed it and the
       record was empty while both neighbours held the real echo.
     - lrp_peak hands on every candidate over the threshold, up to eight, with its rank. The filter judges all of
       them and then keeps the ECHOES best-ranked that pass. With the filter off the records are those of release
       1.1.
     - ``coinc_echo_cut``
   * - C3
     - medium
     - A NumPy model that decided every echo itself in double precision flipped decisions near 16 WINDOW and near
       STRONG on more than 0.1% of echoes.
     - The NumPy model applies the filter to the design's integer ranges and signal counts and compares only echo
       times. The SystemVerilog model decides bit for bit.
     - ``coinc_accuracy``
   * - C4
     - medium
     - One stage formed the difference of two ranges and compared its magnitude with 16 WINDOW, two dependent carry
       chains of about 1.8 ns at the slow corner.
     - The subtract and the compare are in separate stages.
     - ``make synth``; ``make pnr`` of ``lrp_coinc``
   * - C5
     - medium
     - STRONG was a register of its own. A point boundary between two firmware writes applied NEED = 3 with
       STRONG = 0 and dropped strong echoes with little support.
     - STRONG is a field of COINC_CFG, so one write changes the whole setting at one point start.
     - ``coinc_cfg_change``
   * - C6
     - medium
     - The plan had the factory run take the rank-0 candidate. Release 1.1 takes the largest signal among the
       reported echoes, which can be another echo, so a factory run without the filter would have written other
       offsets.
     - The factory run takes the largest signal among the ECHOES best-ranked candidates that were not dropped,
       whatever COINC_CFG holds, which is the echo of release 1.1.
     - ``factory``; ``cal_cal``
   * - C7
     - medium
     - With the filter off in one point and on in the next, a store written only while the filter was on left the
       second point judged against an older point.
     - Every point writes its lists into the store, whatever COINC_CFG holds. Dropped and aborted points count as
       previous points as well.
     - ``coinc_cfg_change``; ``coinc_backpressure``
   * - C8
     - low
     - The record had no place to say why an echo slot stayed empty when the centroid dropped a candidate that the
       cut had reached, because the cut now follows the centroid.
     - A dropped candidate takes its place in the cut and sets ECHO_DROPPED, so with the filter off the flag is
       that of release 1.1.
     - ``coinc_echo_cut``; ``coinc_unit``
   * - C9
     - low
     - Ranges of zoom points with the largest gain deviation can pass 2^21 in 1/16 LSB, beyond the 22 bits of the
       store.
     - Ranges are saturated to 22 bits for the filter only, so two saturated ranges count as coincident.
     - ``coinc_unit``
   * - C10
     - low
     - NEED above the number of enabled neighbour records can never be met.
     - The write is legal and then only strong candidates pass, which gives firmware a filter on signal alone.
       NEED outside 1 to 5 is refused.
     - ``coinc_strong``; ``regs_unit``

The plan expected the record latency to grow by the filter's pipeline only, because channel 63 waits for no later
channel. A channel held until its successor arrives also keeps a record credit of the merge, so the last slot reaches
calibration later, and ``make test TEST=latency`` measured about 150 cycles more than release 1.1, well within
25 us. This eased no requirement.

Review of shot coding
---------------------

A reviewer with only the requirements and the whole plan worked cases through the section on shot coding and
reported four findings (S1 to S4). The plan was rewritten for them. Rows S5 and S6 were found while the
specification was written, and the specification carries their fixes.

.. list-table::
   :header-rows: 1
   :widths: 5 8 40 30 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - S1
     - high
     - A spread interferer still passed the threshold. At night, SPAN 7 and a detection probability of 1, SHOTS =
       256 gave a flat stretch of two counts per bin over 128 bins while B came from a dark block. The last bin of
       the stretch was a local maximum far above the threshold, and at SHOTS = 32 fluctuations inside the stretch
       passed as well. The stretch lies at the same bins in every interfered channel, so coincidence filtering
       supported it.
     - DET_CFG.LOCAL tests each candidate against the threshold of the larger of B and its neighbouring block sums.
       A stretch of 128 bins always fills one of them. Rejections are counted in CNT_LOCAL_REJECT, and the masking
       of a weak echo near a strong one is stated.
     - ``code_interferer_*`` and ``code_interferer_coded_*`` (one part per light and shot count);
       ``code_local_mask``; ``lanes_peak_local``
   * - S2
     - high
     - Timestamps counted from the frame start and the delay was subtracted at ingress, so each channel was open
       before the pulse left. In FIRST_PHOTON mode under sunlight about a third of the shots were blocked by a
       detection before the fire, and a dark count on a reference channel there gave a false missing pulse.
     - Timestamps keep counting from the block's own fire, and the front end delays the fire and its frame by
       d(T). Ingress, the gates, the fold and the stuck check are unchanged.
     - ``code_first_photon``
   * - S3
     - medium
     - With d(T) = π(T xor SEED) an interferer coded with SEED xor 0x80 and tags 128 ahead matched every delay.
     - d(T) uses π(π(T) xor SEED), so two different seeds give equal codes for at most three of 256 tags at any
       tag offset.
     - ``code_unit``; ``code_port``; ``code_interferer_coded_*``
   * - S4
     - medium
     - Subtracting up to 127 bins cut zoom points to 576 m, and a gate written before zoom was enabled let time
       bins past 2,047 wrap into early bins.
     - Nothing is subtracted (S2), so zoom points keep their 2,048 time bins.
     - ``code_zoom``
   * - S5
     - medium
     - In a zoom point the buffer block beside a candidate can belong to another run, a part of the range far away
       whose floor says nothing about the candidate's surroundings.
     - Only neighbour blocks of the same run count for L, so each run is judged as if it were the whole channel,
       as the filter and the maximum search already do.
     - ``lanes_peak_local``; ``code_zoom``
   * - S6
     - low
     - A CODE_CFG write while requests were in flight could answer one request with the SEED of one value and the
       SPAN of another.
     - A request is answered with CODE_CFG as it stood in the cycle of its transfer.
     - ``code_unit``; ``code_port``

Review of the shot coding revision
----------------------------------

Release 1.3 missed its interference limit in one dark point at SHOTS 32 (3 of 48 lit channels). Reading that point
against the plan showed two faults of the plan (S7, S8), and the code and the local level were revised. A reviewer
with only the requirements and the whole revised plan then worked cases through it and reported S9 to S11. The plan
was fixed, and the specification carries each fix.

.. list-table::
   :header-rows: 1
   :widths: 5 8 40 30 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - S7
     - high
     - d(T) as the upper SPAN bits of π(π(T) xor SEED) drew the 32 delays of a point from 128 values with about
       four repeated pairs. One dark point held 5, 22 and 5 interferer hits in three blocks, and a bin of three
       hits in every lit channel.
     - The tag is split at SPAN into x and the epoch e, and d(T) = π_n(π_n(x) xor a) xor b with a and b taken
       from π_8(π_8(e) xor SEED). Each epoch of 2^SPAN tags takes every delay once, so a point of at most 2^SPAN
       shots takes each delay at most twice.
     - ``code_unit`` (every tag, SPAN and seed, with the property checked exhaustively); the interference tests
       at seeds 1 to 5
   * - S8
     - high
     - The local level left the candidate's own block out. A stretch of 128 bins straddling three blocks showed
       half-filled neighbours while its own block was full.
     - The level is the largest local sum among blocks j - 1, j and j + 1.
     - The interference tests; ``lanes_peak_local`` at the smallest passing echo
   * - S9
     - high
     - LOCAL gives each entry its own threshold, but lrp_peak still keeps the eight largest filter outputs. At
       SHOTS 256, SPAN 7, detection probability 1 and taps 1, 2, 1 about 13 maxima on the stretch fill the list,
       all fail their level, and a weak echo elsewhere that would pass its own threshold is lost.
     - None in the design. The capture is unchanged, and the specification states the limitation: LOCAL removes
       the floor's false echoes but does not win back sensitivity for echoes as weak as its maxima.
     - ``code_local_mask`` (a weak echo below the maxima may be lost, one above them is always reported); known
       issues
   * - S10
     - high
     - GATE_LO = 24, the standard call, leaves block 0 out of B. A stretch in bins 24 to 70 then showed a level of
       7 of its bins, and its maxima passed for K below 3.8 in every lit channel. The same held at GATE_HI and
       after a fold bin in zoom points.
     - A block with at least 16 valid bins gives a local sum scaled to 64 bins by a constant reciprocal table. B
       keeps its rule.
     - ``lanes_peak_local`` (stretch from GATE_LO = 24, zoom run after a fold bin); the interference tests with
       the stretch at the gate edge
   * - S11
     - medium
     - The epoch's word held only SPAN bits of a bijection of SEED, so at SPAN 7 one other seed per epoch shared
       the order (SEED 5 against 138), and that lidar at a tag offset of 0 or 128 put 32 hits in one bin. The
       floor of a coded interferer is a random triangle of 255 bins, not an even spread.
     - a and b are the low and high SPAN bits of the whole 8-bit word, so at SPAN 4 and above distinct seeds give
       distinct orders in every epoch. The K rule of the tests models the coded floor as a triangle.
     - ``code_unit`` (distinct orders, every epoch and seed); ``code_interferer_coded_*``

Review of the Cartesian transform
---------------------------------

A reviewer with only the requirements and the whole plan worked cases through the section on angle tables and the
Cartesian transform and recomputed its budgets.

.. list-table::
   :header-rows: 1
   :widths: 5 8 40 30 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - A1
     - medium
     - In a zoom point α was the midpoint of the whole point, but echoes come only from fine shots. With 8 coarse
       shots and 1 guard shot of 32 at 200 kHz, α lay 22.5 us early, 0.85 m at 600 m under a 10 Hz scan.
     - The first sample is taken at the first accumulating shot, which is the first fine shot in a zoom point (the
       guard marker's cycle).
     - ``xyz_zoom`` (zoom points under a moving scan, α against the model)
   * - A2
     - low
     - The plan put the transform at 3,000 flops. The rotations alone need about 5,000, and the side fields of an
       item would add 3,100 more if carried through some fifty stages. The latency margin was given as 8 us, and it
       is 6 us (4 us in zoom points).
     - The side fields wait in a buffer beside the pipeline. The figures were corrected, and the plan asks for at
       least 20 micro-rotations with 5 guard bits, which keep the error within 4 units.
     - ``make synth`` (area of lrp_xyz); ``xyz_latency``

Review of the ECC plan
----------------------

A reviewer with only the requirements and the whole plan worked cases through the section on ECC and scrubbing of
the SRAM against the rest of the plan. The code widths fit the macros, a scrub pass takes about 0.25 ms and the
decode of a 39-bit word is about ten gate levels.

.. list-table::
   :header-rows: 1
   :widths: 5 8 40 30 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - E1
     - high
     - An uncorrectable word that feeds every channel set CAL_ECC only in the record of its own channel, and the
       reference channels 64 and 65 have none. With TRACK on, every record carried DRIFT and none an ECC flag.
     - Such a word (table rows 64 and 65, walk words) sets CAL_ECC in every record of the point, and the point does
       not update the drift filter. The nominal reference times of a snapshot are flops, so no coefficient word
       feeds every channel.
     - ``ecc_ref``
   * - E2
     - high
     - A double flip in the reference peak bin of channel 64 was read as zero and moved t_ref by about 1 ns in a
       flagged point. The drift filter (TRACK_SHIFT 4) carried 62 ps into the next, unflagged point and stayed above
       30 ps for ten points, and a factory run would have written the error into the table.
     - A marked reference channel has no time (one-channel estimate or REF_LOST), its point neither updates the
       filter nor enters a factory sum, and a factory run counts a marked receive channel as a point without an
       echo.
     - ``ecc_ref``
   * - E3
     - medium
     - In DROP mode a double flip that zeroed channel 10's echo took the support from channels 9 and 11, whose echoes
       were dropped without a flag, in that point and through the store in the next.
     - A marked channel supports every candidate, as an absent one does, and a record whose decision read a marked
       channel carries HIST_ECC.
     - ``ecc_coinc``, ``coinc_unit``
   * - E4
     - medium
     - The factory offset write is a read-modify-write of the word that also holds the gain. On an uncorrectable
       read it wrote the new offset beside the gain bits as read with fresh check bits, so a gain off by up to 9%
       was used later without a flag.
     - On an uncorrectable read the word is left unwritten and flagged, and the channel is set in CAL_FAIL.
     - ``ecc_factory``
   * - E5
     - medium
     - A TABLE descriptor posted in the first cycle after reset, with a fast memory, wrote the shadow copy while the
       new table clear was still running on the same one-port macro, so either the clear zeroed loaded words or the
       load stalled.
     - The table takes no access until its clear has ended, and the DMA holds a TABLE descriptor at the head of the
       ring until then.
     - ``ecc_reset``

Review of release 1.4
---------------------

A review of release 1.4 read its test lists, CI logs and known issues and worked the cases below through the
testbench and the design. The fixes are in release 1.4.1.

.. list-table::
   :header-rows: 1
   :widths: 5 8 40 30 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - R1
     - medium
     - ``code_zoom`` and ``track_drift`` passed in the simulator and failed their own scene checks in the coverage
       build at seed 1, because the two simulators seed ``$urandom`` differently and the per-cycle draws of the
       drivers and the memory model came between the plant's draws. Both tests had been left out of coverage.
     - Every draw comes from a generator of its own component, seeded from the test's seed and the component's
       name, and each top-level test prints a digest of its scene. The model showed that DRIFT was not due in the
       failing draw, so both scenes were made to hold with margin.
     - ``code_zoom``, ``track_drift`` at seeds 1 to 5 in both builds; digests of five tests at seeds 1 to 3
   * - R2
     - medium
     - Four interference parts were marked known at every seed, although each failed at one seed only, so a
       regression at seed 1 would not fail CI.
     - A known failure names its seeds (``known:1,5``), and the test must pass at every other seed.
     - ``make test`` on test lists with planted failures
   * - R3
     - low
     - The side queue of ``lrp_xyz`` held 11,584 bits in flops, most of the unit's 94,911 cells.
     - A delay line on ``lrp_ram_2p`` with three 64 x 64 register-file macros.
     - ``lrp_ram_2p``, ``xyz_*``; ``make pnr PNR_UNITS=lrp_xyz``
   * - R4
     - medium
     - Properties over two cycles read the state before a one-cycle reset in the cycle after it, so some fired
       falsely and some missed a stage that a reset failed to clear.
     - 23 of 47 such properties fixed, with the sampled reset in the antecedent or a history of the reset.
     - ``xyz_reset``, ``reset_midtraffic`` with one-cycle resets at seeds 1 to 3
   * - R5
     - low
     - No test ran a factory calibration or a shot-coded point with the transform on.
     - A test was added.
     - ``xyz_factory_code``
   * - R6
     - medium
     - ``make ci`` took about 12,400 CPU seconds, about 110 minutes on two cores.
     - Top-level tests run once, under coverage, whose verdicts count in the test stage; the testbench is built
       without coverage points; the simulator compiles on the threads its job runs on.
     - ``make ci`` (its CPU total, README)
