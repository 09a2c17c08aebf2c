Coverage
========

Line and branch coverage of the RTL is measured with Verilator 5.052 on the top-level testbench, the same
testbench and tests that ``make test`` runs in the simulator. The test plan's cover points are written as named
``cover property`` statements in ``dv/coverage/lrp_cover.sv``, which binds one small observer module into each
unit that carries a point. The observers read RTL signals and drive nothing. One point is a testbench event:
the stream driver counts each shot it fires with delay 0 because the shot's code answer was not in, in
``code_late_fires`` of the testbench interface, and an observer bound into ``tb_top`` watches that count.

Measurement
-----------

``make coverage`` builds ``tb_top`` from ``dv/tb/tb.f`` and ``dv/coverage/lrp_cover.sv`` once, with
``--binary --timing --assert --coverage-line --coverage-user``, toggle coverage off and the generated C++ at
``-O2``. It then runs every test of ``dv/tests.txt`` whose top is ``tb_top`` and whose expectation is ``pass``,
at ``SEED`` (default 1), ``JOBS`` at a time, each into its own coverage file and each within ``COV_TIMEOUT``
seconds (1,800 by default). A test that fails under coverage fails the target. The ``*_rinit`` variants run with
every register and RAM started from random values (``+verilator+rand+reset+2``). Note that Verilator draws its own
random sequence from the seed, so a test runs the same stimulus type as in the simulator but not the same values.
The coverage files are merged by ``verilator_coverage``, and ``dv/coverage/summary.py`` reports the figures of
``rtl/`` (the macro models in ``rtl/model/`` are not design and are left out). Build, logs, the merged file, the
summary and the list of lines and branches not hit (``missed.txt``) are written to ``build/cov/``.

The figures count source points, not instances. A line or branch of a unit that is instantiated several times, or
elaborated with several parameter sets (the receive and reference banks, the eight pickers), is hit when any
instance hits it. A line is hit when any coverage point that spans it is hit, which gives the same line figures as
the lcov output of ``verilator_coverage``. A branch is one outcome of an ``if``, ``else``, case item or conditional
operator. ``lrp_cal.sv`` and ``lrp_pkg.sv`` hold no executable point and do not appear.

The target fails when the line or the branch total is below 90 percent (``COV_MIN``) or a cover point is never
hit, unless ``dv/coverage/known.txt`` lists the shortfall, in which case it is printed with its figure.

The figures of the lines changed since a revision are given by ``dv/coverage/changed.py``, which reads the same
merged file and exclusions and counts a line or branch when its line was added or changed in ``git diff`` against
that revision. The lines of release 1.3 are those changed since ``61c344a``, the last commit of release 1.2:

.. code-block:: sh

   python3 dv/coverage/changed.py build/cov/merged.dat dv/coverage/exclusions.txt 61c344a

It writes the changed lines and branches not hit to ``build/cov/changed_missed.txt``.

Results
-------

The figures below are those of the coverage stage of the last ``.ci/run`` on a clean clone at seed 1, on the 88
top-level tests of ``dv/tests.txt`` expected to pass, without ``cal_accuracy``, ``cal_temp_sweep`` and ``code_cal``
(``COV_SKIP``). They run 306 and 406 points of 256 shots, and 16 factory runs with 50 such points, which take long
under coverage. ``factory``, ``temp_corners`` and ``track_drift`` run the same calibration logic, and
``code_accuracy``, ``code_zoom`` and ``code_local_mask`` the shot coding and the local threshold. The four
interference parts marked ``known`` are left out with every other test so marked. Every one of the 88 tests passed
under coverage. The coverage runs shared one pool of eight jobs with the other stages (``make ci``), and
``zoom_cal`` was the longest at 1,691 s, then ``code_interferer_coded_sun_256`` at 1,121 s, against the limit of
3,600 s (``COV_TIMEOUT``).

============================ ================= =================
File                         Lines             Branches
============================ ================= =================
``lrp_bg.sv``                199/207 96.1%     66/68 97.1%
``lrp_cal_coef.sv``          6/6 100.0%        2/2 100.0%
``lrp_cal_factory.sv``       281/282 99.6%     119/121 98.3%
``lrp_cal_range.sv``         145/145 100.0%    24/25 96.0%
``lrp_cal_snap.sv``          179/179 100.0%    65/66 98.5%
``lrp_cal_table.sv``         47/47 100.0%      29/29 100.0%
``lrp_cal_track.sv``         161/161 100.0%    38/38 100.0%
``lrp_code.sv``              562/574 97.9%     521/533 97.7%
``lrp_coinc.sv``             34/34 100.0%      19/19 100.0%
``lrp_coinc_buf.sv``         77/77 100.0%      34/34 100.0%
``lrp_coinc_cut.sv``         108/108 100.0%    50/50 100.0%
``lrp_coinc_store.sv``       21/21 100.0%      10/10 100.0%
``lrp_coinc_support.sv``     103/103 100.0%    19/19 100.0%
``lrp_div.sv``               13/13 100.0%      4/4 100.0%
``lrp_dma.sv``               99/101 98.0%      36/38 94.7%
``lrp_dma_axi.sv``           169/169 100.0%    37/38 97.4%
``lrp_dma_dump.sv``          315/322 97.8%     116/123 94.3%
``lrp_dma_rec.sv``           102/102 100.0%    24/24 100.0%
``lrp_dma_ring.sv``          255/256 99.6%     72/75 96.0%
``lrp_fifo.sv``              12/12 100.0%      8/8 100.0%
``lrp_health.sv``            185/185 100.0%    53/55 96.4%
``lrp_hist.sv``              168/168 100.0%    83/83 100.0%
``lrp_hist_bank.sv``         183/183 100.0%    72/72 100.0%
``lrp_hist_fifo.sv``         47/47 100.0%      16/16 100.0%
``lrp_hist_sweep.sv``        53/53 100.0%      15/15 100.0%
``lrp_ingress.sv``           29/29 100.0%      4/4 100.0%
``lrp_ingress_check.sv``     174/175 99.4%     38/40 95.0%
``lrp_ingress_frame.sv``     118/120 98.3%     55/56 98.2%
``lrp_ingress_lookup.sv``    98/98 100.0%      19/19 100.0%
``lrp_ingress_merge.sv``     36/36 100.0%      8/8 100.0%
``lrp_interp.sv``            82/86 95.3%       15/16 93.8%
``lrp_interp_div.sv``        16/16 100.0%      10/10 100.0%
``lrp_interp_frac.sv``       8/8 100.0%        6/6 100.0%
``lrp_interp_mean.sv``       50/50 100.0%      12/12 100.0%
``lrp_interp_moment.sv``     56/56 100.0%      6/6 100.0%
``lrp_interp_sums.sv``       64/65 98.5%       5/6 83.3%
``lrp_interp_time.sv``       85/85 100.0%      29/29 100.0%
``lrp_interp_width.sv``      98/98 100.0%      26/26 100.0%
``lrp_log.sv``               101/101 100.0%    72/72 100.0%
``lrp_merge.sv``             78/78 100.0%      27/27 100.0%
``lrp_peak.sv``              240/240 100.0%    87/87 100.0%
``lrp_peak_post.sv``         252/252 100.0%    84/84 100.0%
``lrp_pileup.sv``            185/185 100.0%    40/40 100.0%
``lrp_ram_sp.sv``            20/20 100.0%      7/8 87.5%
``lrp_ref.sv``               237/237 100.0%    91/94 96.8%
``lrp_regs.sv``              29/29 100.0%      9/9 100.0%
``lrp_regs_apb.sv``          226/226 100.0%    75/75 100.0%
``lrp_regs_cfg.sv``          109/109 100.0%    35/35 100.0%
``lrp_regs_count.sv``        52/52 100.0%      10/10 100.0%
``lrp_regs_ctx.sv``          44/44 100.0%      16/16 100.0%
``lrp_seq.sv``               49/49 100.0%      24/24 100.0%
``lrp_sqrt.sv``              12/12 100.0%      4/4 100.0%
``lrp_top.sv``               9/9 100.0%        2/2 100.0%
``lrp_zoom.sv``              47/47 100.0%      19/19 100.0%
``lrp_zoom_pick.sv``         150/150 100.0%    61/61 100.0%
total                        6283/6322 99.4%   2428/2470 98.3%
============================ ================= =================

The lines changed since release 1.3 (``changed.py`` against ``c0315dc``) in the same run: 690 of 710 lines and 553
of 567 branches, in ``lrp_bg.sv`` (92 of 100 and 23 of 25), ``lrp_code.sv`` (534 of 546 and 508 of 520) and
``lrp_peak_post.sv`` (64 of 64 and 22 of 22). The lines of ``lrp_bg.sv`` not hit are the constant function that
fills the reciprocal table, which runs at elaboration and holds no point that a simulation can reach. The items of
``lrp_code.sv`` not hit are 12 of the 256 entries of the table of π_8, because the top-level tests ask for the
delays of the tags their points use. ``code_unit`` reads every entry of every table, but unit tests are not part of
the coverage run.

Cover points
------------

The observers of a unit are bound into every instance of it, and a point counts as hit when any instance hits it.
The guard points count the markers taken between the coarse marker and the guard marker of a point. The echo points
compare the 11-bit time bin of the merged result.

================================== ===================== ======== ==========================================================
Cover point                        Unit                  Hits     Condition
================================== ===================== ======== ==========================================================
``c_bank_fifo_28``                 ``lrp_hist_bank``     1247     bank FIFO holds 28 entries or more
``c_merge_4_hits``                 ``lrp_hist_bank``     3753     an update with four same-bin hits issues
``c_saturation_in_group``          ``lrp_hist_bank``     3        a merged group fills the bin part way through
``c_forward_distance_1``           ``lrp_hist_bank``     25036    old value forwarded from the update one cycle ahead
``c_forward_distance_2``           ``lrp_hist_bank``     12310    forwarded from two cycles ahead
``c_forward_distance_3``           ``lrp_hist_bank``     6123     forwarded from three cycles ahead
``c_forward_distance_4``           ``lrp_hist_bank``     1496     forwarded from four cycles ahead (stage 4 write)
``c_subarray_wait``                ``lrp_hist_bank``     2895078  the head waits a cycle for a write to its sub-array
``c_sweep_held_by_credit``         ``lrp_hist_sweep``    326952   sweep held at a slot start for channel credit
``c_zoom_coarse_marker``           ``lrp_hist``          90       coarse marker of a zoom point
``c_coarse_fence_all_banks``       ``lrp_hist``          90       coarse fence has left all eight receive banks
``c_coarse_fences_apart``          ``lrp_hist``          55       the same, the fences leaving in different cycles
``c_pick_beside_sweep``            ``lrp_hist``          26095    pick read beside a processing sweep of the other buffer
``c_pick_beside_dump_sweep``       ``lrp_hist``          615      the same, beside a DUMP sweep
``c_guard_after_one_shot``         ``lrp_ingress``       35       guard marker after exactly one guard shot
``c_guard_after_several_shots``    ``lrp_ingress``       52       guard marker after three guard shots or more
``c_zoom_short_close``             ``lrp_ingress``       3        a zoom point closes without a fine shot (ZOOM_SHORT)
``c_zoom_short_guard_closes``      ``lrp_ingress``       1        the guard marker is the closing marker
``c_fine_run_fold``                ``lrp_ingress``       8670     FIRST_PHOTON fine event folded into a run's fold bin
``c_fine_counted_out``             ``lrp_ingress``       821949   fine event counted out (CNT_ZOOM_OUT)
``c_pick_candidate_skipped``       ``lrp_zoom_pick``     401      candidate skipped because its pages would exceed eight
``c_pick_eight_pages``             ``lrp_zoom_pick``     469      mask of a channel written with eight pages
``c_page_below_added``             ``lrp_zoom_pick``     4997     candidate at a page's first coarse bin adds the page below
``c_page_above_added``             ``lrp_zoom_pick``     4907     candidate at a page's last coarse bin adds the page above
``c_candidate_at_coarse_bin_0``    ``lrp_zoom_pick``     128      candidate at coarse bin 0 placed without a page below
``c_candidate_at_coarse_bin_63``   ``lrp_zoom_pick``     114      candidate at coarse bin 63 placed without a page above
``c_run_start_in_sweep``           ``lrp_peak``          9950     used segment above segment 0 starts a run
``c_segment_continues``            ``lrp_peak``          13869    used segment above segment 0 continues its predecessor
``c_context_pool_full``            ``lrp_seq``           1067     all four contexts in use
``c_ring_empty_drop``              ``lrp_dma_ring``      7        point dropped because the ring is empty
``c_table_descriptor_done``        ``lrp_dma_ring``      144      TABLE descriptor executed to the end
``c_ring_flush_accepted``          ``lrp_dma``           10       RING_FLUSH accepted
``c_ring_flush_refused``           ``lrp_dma``           35       RING_FLUSH refused
``c_axi_error_halt``               ``lrp_dma``           4        AXI error response halts the DMA
``c_table_load_held``              ``lrp_dma``           30       a table load starts with snapshots queued
``c_table_hold_two_snapshots``     ``lrp_dma``           38       a table load held for 170 cycles or more
``c_table_load_in_factory_run``    ``lrp_dma``           12638    a factory run is requested during a load
``c_ref_lost_point``               ``lrp_ref``           20       point with both reference channels lost
``c_one_ref_lost``                 ``lrp_ref``           8        point with one reference channel lost
``c_temp_clamped_low``             ``lrp_cal_snap``      6        temperature below the table, clamped
``c_temp_clamped_high``            ``lrp_cal_snap``      80       temperature above the table, clamped
``c_table_swap_at_point_start``    ``lrp_cal_table``     32       shadow table swapped in at a point start
``c_factory_run_done``             ``lrp_cal_factory``   28       factory run completed without error
``c_drift_flag``                   ``lrp_cal``           3        reference drift beyond the margin
``c_echo_at_bin_0``                ``lrp_merge``         2582     echo reported at time bin 0
``c_echo_at_bin_1023``             ``lrp_merge``         68       echo reported at time bin 1,023
``c_echo_above_bin_1023``          ``lrp_merge``         13590    echo reported above time bin 1,023
``c_four_of_four_echoes``          ``lrp_coinc_cut``     31718    ECHOES=4 and four echoes kept by the echo cut
``c_win_write_at_credit_bound``    ``lrp_win_owner_mon`` 210      window write 54 cycles after its bank's release
``c_stuck_enter``                  ``lrp_health``        39       a channel enters the stuck map
``c_stuck_leave``                  ``lrp_health``        21       a channel leaves the stuck map
``c_stuck_map_full``               ``lrp_health``        65952    all 64 receive channels in the stuck map
``c_stuck_thr_moves_map``          ``lrp_health``        4        a new STUCK_POINTS changes the map at once
``c_stuck_status_set``             ``lrp_health``        15       HEALTH_STATUS.STUCK goes from 0 to 1
``c_coinc_diff_at_window``         ``lrp_coinc_support`` 294      a range difference exactly at 16 WINDOW
``c_coinc_space_support``          ``lrp_coinc_support`` 5243     support from a channel beside
``c_coinc_prev_support``           ``lrp_coinc_support`` 4751     support from the same channel of the previous point
``c_coinc_diag_support``           ``lrp_coinc_support`` 3202     support from a channel beside in the previous point
``c_coinc_edge_absent``            ``lrp_coinc_support`` 798      an enabled neighbour beyond channel 0 or 63
``c_coinc_no_previous_point``      ``lrp_coinc_support`` 6204     an enabled neighbour of a point without previous point
``c_coinc_flag``                   ``lrp_coinc_cut``     1216     a channel judged in FLAG mode
``c_coinc_drop``                   ``lrp_coinc_cut``     4303     a channel judged in DROP mode
``c_coinc_all_removed``            ``lrp_coinc_cut``     653      every candidate of a channel removed
``c_coinc_lower_rank_kept``        ``lrp_coinc_cut``     582      a candidate kept after a better-ranked one was removed
``c_code_span_1``                  ``lrp_code``          520      an answer with ENABLE set and SPAN 1
``c_code_span_2``                  ``lrp_code``          532      the same at SPAN 2
``c_code_span_3``                  ``lrp_code``          496      the same at SPAN 3
``c_code_span_4``                  ``lrp_code``          256      the same at SPAN 4
``c_code_span_5``                  ``lrp_code``          805      the same at SPAN 5
``c_code_span_6``                  ``lrp_code``          2318     the same at SPAN 6
``c_code_span_7``                  ``lrp_code``          7182     the same at SPAN 7
``c_code_disabled``                ``lrp_code``          1231     an answer with ENABLE clear
``c_code_epoch_step_1``            ``lrp_code``          258      consecutive tags of one setting cross into the next epoch at SPAN 1
``c_code_epoch_step_2``            ``lrp_code``          132      the same at SPAN 2
``c_code_epoch_step_3``            ``lrp_code``          62       the same at SPAN 3
``c_code_epoch_step_4``            ``lrp_code``          16       the same at SPAN 4
``c_code_epoch_step_5``            ``lrp_code``          25       the same at SPAN 5
``c_code_epoch_step_6``            ``lrp_code``          36       the same at SPAN 6
``c_code_epoch_step_7``            ``lrp_code``          50       the same at SPAN 7
``c_code_back_to_back``            ``lrp_code``          12241    a request taken in each of four consecutive cycles
``c_code_request_at_first_ready``  ``lrp_code``          1        a request in the first cycle of o_req_ready after a reset
``c_local_entry_block_0``          ``lrp_peak_post``     15072    LOCAL set and a list entry in block 0
``c_local_entry_block_15``         ``lrp_peak_post``     6864     LOCAL set and a list entry in block 15
``c_local_neighbour_other_run``    ``lrp_peak_post``     1848     a block with a local sum beside an entry lies in another run
``c_local_level_left``             ``lrp_peak_post``     6596     block j - 1 sets a level above B
``c_local_level_own``              ``lrp_peak_post``     20416    the entry's own block sets a level above B
``c_local_level_right``            ``lrp_peak_post``     8673     block j + 1 sets a level above B
``c_local_level_cut_block``        ``lrp_peak_post``     2510     a block cut by the gate or a fold bin sets a level above B
``c_local_level_b``                ``lrp_peak_post``     204      an entry with members tested against B
``c_local_entry_passes``           ``lrp_peak_post``     4493     LOCAL set and an entry passes its T_e
``c_local_reject_counted``         ``lrp_peak_post``     2453     CNT_LOCAL_REJECT incremented
``c_code_fired_late``              ``tb_top``            6        a shot fired with delay 0 because its answer came late
================================== ===================== ======== ==========================================================

Every cover point is hit. Some are
reached by one test only: ``c_bank_fifo_28`` by ``bank_storm_one_bank``, ``c_saturation_in_group`` by
``bank_storm``, ``c_context_pool_full`` by ``ctx_pool_full``, ``c_drift_flag`` by ``track_drift``,
``c_table_hold_two_snapshots`` by ``table_snapshot_race``, ``c_table_load_in_factory_run`` by ``factory_atomic``,
``c_win_write_at_credit_bound`` by ``win_store_stress`` and ``c_stuck_map_full`` by ``stuck_all_channels``. The two
ZOOM_SHORT points and ``c_pick_beside_dump_sweep`` are reached by ``zoom_short`` alone, and ``c_pick_beside_sweep``
and ``c_guard_after_several_shots`` by ``zoom_short`` and ``zoom_cal``, whose shots follow each other closely
enough for the pick to span several shots. ``code_port`` alone reaches SPAN 1 to 5 and ``c_code_disabled``, and
``code_reset`` alone reaches ``c_code_request_at_first_ready`` (once) and ``c_code_fired_late``.

Exclusions
----------

``dv/coverage/exclusions.txt`` lists the excluded line ranges, each with the text its first line begins with and a
reason. Every point that starts in a range is left out. A row whose line no longer begins with its text stops the
run, so a shifted line is never excluded by accident.

================================= ==================================================================================
Lines                             Reason
================================= ==================================================================================
``lrp_cal_snap.sv:128-129``       ``default`` item: all four values of the 2-bit ``snap_state_e`` are named states
``lrp_dma_ring.sv:354-355``       ``default`` item: all four values of the 2-bit ``eng_e`` are named states
``lrp_hist.sv:256``               ``default`` item: all four values of the 2-bit ``pick_state_e`` are named states
``lrp_ingress_frame.sv:140-141``  ``default`` item: the frame state is reset and only assigned named states, so
                                  value 3 never occurs
``lrp_peak_post.sv:257``          ``default`` item: the post state is reset and only assigned named states, so
                                  values 12 to 15 never occur
``lrp_seq.sv:213-214``            ``default`` item: both values of the 1-bit ``seq_e`` are named states
``lrp_regs_count.sv:149-150``     saturation of the 32-bit event counters, which needs 2^32 counted events (about
                                  8 s of traffic at full rate) and is beyond any simulation
================================= ==================================================================================

The default item of the datapath case in ``lrp_peak_post.sv`` is not excluded, because it is taken in every state
other than POST_PASS, POST_RANK and POST_EMIT.

Lines and branches not hit
--------------------------

Of the 39 lines and 42 branches not hit, 8 lines and 2 branches are the constant function of the reciprocal table
in ``lrp_bg.sv``, and 12 lines and 12 branches are entries of the π_8 table in ``lrp_code.sv`` (see Results). The
other 19 lines and 28 branches are error and limit cases that no test drives. In the DMA they are an AXI read
error and the context release paths it leads to (``lrp_dma.sv``), a table load crossing a 4 KB boundary, a claim
that waits for the read port or behind a ring flush request, and a full write-back queue (``lrp_dma_ring.sv``), a
free write-data slot of a dump burst whose beat has not arrived (``lrp_dma_axi.sv``), and in ``lrp_dma_dump.sv``
the credit steps of a group or block that frees in the cycle of a returning credit or a taken bin, the discard of
the mask block of an aborted zoom DUMP point and a dropped burst that waits for its data. Calibration misses the
carry into the upper half of a factory reference sum and a factory run that waits for a snapshot before its write
(``lrp_cal_factory.sv``), a shift above its clamp (``T_SHIFT`` above 8) and the
negative saturation of the time difference in a zoom point (``lrp_cal_range.sv``). The others are the saturation
of the health rate counters, of SIGNAL and of the reference missing and double counts, a FIRST_PHOTON window bin
whose residual sum reaches 32 times its count (``lrp_interp.sv``), a reference right neighbour outside the window,
a RAM read past the end of its array, and in ``lrp_ingress.sv`` the reference-channel branch of ``bank_of``, a
GATE_LO above 1,023 and a closing marker that sends an armed frame to SYNC. The last one needs ARM set again in the
cycle of the closing marker of a point that ran on after a disarm, while the next start is not possible, because
ingress otherwise holds the marker back until a start is possible. ``build/cov/missed.txt`` lists each with its
line.
