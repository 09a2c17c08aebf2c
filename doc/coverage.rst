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
``-O2``. The testbench files are built without coverage points (``dv/coverage/coverage.vlt``), because only
``rtl/`` and the cover points are counted and those points slowed every run. It then runs every test of
``dv/tests.txt`` whose top is ``tb_top`` and which is expected to pass at ``SEED`` (default 1), except those of
``COV_SKIP``, ``JOBS`` at a time, each into its own coverage file and each within ``COV_TIMEOUT`` seconds. A test
that fails under coverage fails the target, and a test with a post-check runs it after a passing run, as
``make test`` does. The ``*_rinit`` variants run with every register and RAM started from random values
(``+verilator+rand+reset+2``). The testbench draws every random value from a generator of its own component,
seeded from ``+seed`` and the component's name, so a test draws the same scene under coverage as in the simulator;
each top-level test prints a digest of its drawn scene to show it. In ``make ci`` the top-level tests run only
here, and their verdicts count in the test stage. The coverage files are merged by ``verilator_coverage``, and
``dv/coverage/summary.py`` reports the figures of ``rtl/`` (the macro models in ``rtl/model/`` are not design and
are left out). Build, logs, the merged file, the summary and the list of lines and branches not hit
(``missed.txt``) are written to ``build/cov/``.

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

The figures below are those of the coverage stage of a ``.ci/run`` on a clean clone of commit 14c4ab3, at seed 1,
merged from its 83 coverage runs, all of which passed. The twelve ECC tests are among the runs.
``cal_accuracy``, ``cal_temp_sweep`` and ``code_cal`` run 306 and 406 points of 256 shots, and 16 factory runs with 50
such points, which take long under coverage; ``factory`` and ``temp_corners`` run the same calibration logic, and
``code_accuracy``, ``code_first_photon`` and ``code_local_mask`` the shot coding and the local threshold. Four
interference parts are left out as in release 1.4. The 28 tests of ``COV_RANKED_OUT`` were ranked out on release 1.4.1
(``make coverage-rank``), and the ranking was not repeated for release 1.5. Every test left out runs in the simulator
in the test stage. The coverage runs shared one pool of eight jobs with the other stages (``make ci``).

============================ ================= =================
File                         Lines             Branches
============================ ================= =================
``lrp_bg.sv``                201/209 96.2%     66/68 97.1%
``lrp_cal_coef.sv``          53/53 100.0%      19/19 100.0%
``lrp_cal_factory.sv``       300/302 99.3%     123/127 96.9%
``lrp_cal_range.sv``         162/162 100.0%    26/27 96.3%
``lrp_cal_snap.sv``          191/191 100.0%    72/72 100.0%
``lrp_cal_table.sv``         152/152 100.0%    73/73 100.0%
``lrp_cal_track.sv``         171/171 100.0%    37/38 97.4%
``lrp_code.sv``              570/578 98.6%     525/533 98.5%
``lrp_coinc.sv``             39/39 100.0%      22/22 100.0%
``lrp_coinc_buf.sv``         79/79 100.0%      34/34 100.0%
``lrp_coinc_cut.sv``         111/111 100.0%    50/50 100.0%
``lrp_coinc_store.sv``       26/26 100.0%      12/12 100.0%
``lrp_coinc_support.sv``     125/125 100.0%    22/22 100.0%
``lrp_cordic.sv``            51/55 92.7%       18/20 90.0%
``lrp_div.sv``               13/13 100.0%      4/4 100.0%
``lrp_dma.sv``               104/105 99.0%     37/38 97.4%
``lrp_dma_axi.sv``           174/174 100.0%    37/38 97.4%
``lrp_dma_dump.sv``          379/386 98.2%     137/144 95.1%
``lrp_dma_rec.sv``           126/126 100.0%    34/34 100.0%
``lrp_dma_ring.sv``          309/312 99.0%     93/99 93.9%
``lrp_fifo.sv``              12/12 100.0%      8/8 100.0%
``lrp_health.sv``            185/185 100.0%    53/55 96.4%
``lrp_hist.sv``              270/270 100.0%    125/125 100.0%
``lrp_hist_bank.sv``         302/302 100.0%    106/106 100.0%
``lrp_hist_fifo.sv``         47/47 100.0%      16/16 100.0%
``lrp_hist_sweep.sv``        53/53 100.0%      15/15 100.0%
``lrp_ingress.sv``           29/29 100.0%      4/4 100.0%
``lrp_ingress_check.sv``     174/175 99.4%     39/40 97.5%
``lrp_ingress_frame.sv``     120/122 98.4%     55/56 98.2%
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
``lrp_peak.sv``              244/244 100.0%    89/89 100.0%
``lrp_peak_post.sv``         254/254 100.0%    84/84 100.0%
``lrp_pileup.sv``            189/189 100.0%    40/40 100.0%
``lrp_ram_2p.sv``            22/22 100.0%      9/10 90.0%
``lrp_ram_ecc.sv``           29/59 49.2%       7/13 53.8%
``lrp_ram_sp.sv``            15/15 100.0%      2/2 100.0%
``lrp_ref.sv``               241/241 100.0%    91/94 96.8%
``lrp_regs.sv``              33/33 100.0%      9/9 100.0%
``lrp_regs_apb.sv``          231/231 100.0%    76/76 100.0%
``lrp_regs_cfg.sv``          113/113 100.0%    37/37 100.0%
``lrp_regs_count.sv``        55/55 100.0%      10/10 100.0%
``lrp_regs_ctx.sv``          69/69 100.0%      30/30 100.0%
``lrp_regs_ecc.sv``          114/117 97.4%     31/37 83.8%
``lrp_seq.sv``               56/56 100.0%      28/28 100.0%
``lrp_sqrt.sv``              12/12 100.0%      4/4 100.0%
``lrp_top.sv``               9/9 100.0%        2/2 100.0%
``lrp_xyz.sv``               136/139 97.8%     46/46 100.0%
``lrp_zoom.sv``              47/47 100.0%      19/19 100.0%
``lrp_zoom_pick.sv``         153/153 100.0%    63/63 100.0%
total                        7327/7404 99.0%   2774/2829 98.1%
============================ ================= =================

The coverage of the lines changed since release 1.4.1 (``changed.py``) was not measured for release 1.5. Of the
lines changed since b27b82a (the ring write strobe and the walk tables), 24 of 26 lines and 9 of 10 branches are
hit. The two lines not hit end an evaluation in the cycle of a ring write (``lrp_dma_ring.sv:332-333``), which needs
a TABLE descriptor released by the end of the table clear in the setup cycle of a DMA_BASE or DMA_SIZE write. No
top-level test does that. ``dma_unit`` reaches it, with a TABLE descriptor held for the clear and the ring written in
the cycle after the clear ends (seen with a print added to a copy of the RTL), but unit tests are not run under
coverage.

Cover points
------------

The observers of a unit are bound into every instance of it, and a point counts as hit when any instance hits it.
The guard points count the markers taken between the coarse marker and the guard marker of a point. The echo points
compare the 11-bit time bin of the merged result.

================================== ===================== ======== ==========================================================
Cover point                        Unit                  Hits     Condition
================================== ===================== ======== ==========================================================
``c_bank_fifo_28``                 ``lrp_hist_bank``     1552     bank FIFO holds 28 entries or more
``c_merge_4_hits``                 ``lrp_hist_bank``     3949     an update with four same-bin hits issues
``c_saturation_in_group``          ``lrp_hist_bank``     4        a merged group fills the bin part way through
``c_forward_distance_1``           ``lrp_hist_bank``     23046    old value forwarded from the update one cycle ahead
``c_forward_distance_2``           ``lrp_hist_bank``     10255    forwarded from two cycles ahead
``c_forward_distance_3``           ``lrp_hist_bank``     5604     forwarded from three cycles ahead
``c_forward_distance_4``           ``lrp_hist_bank``     1185     forwarded from four cycles ahead
``c_subarray_wait``                ``lrp_hist_bank``     579611   the head waits a cycle for a write to its sub-array
``c_sweep_held_by_credit``         ``lrp_hist_sweep``    362020   sweep held at a slot start for channel credit
``c_zoom_coarse_marker``           ``lrp_hist``          29       coarse marker of a zoom point
``c_coarse_fence_all_banks``       ``lrp_hist``          29       coarse fence has left all eight receive banks
``c_coarse_fences_apart``          ``lrp_hist``          13       the same, the fences leaving in different cycles
``c_pick_beside_sweep``            ``lrp_hist``          867      pick read beside a processing sweep of the other buffer
``c_pick_beside_dump_sweep``       ``lrp_hist``          867      the same, beside a DUMP sweep
``c_guard_after_one_shot``         ``lrp_ingress``       24       guard marker after exactly one guard shot
``c_guard_after_several_shots``    ``lrp_ingress``       2        guard marker after three guard shots or more
``c_zoom_short_close``             ``lrp_ingress``       3        a zoom point closes without a fine shot (ZOOM_SHORT)
``c_zoom_short_guard_closes``      ``lrp_ingress``       1        the guard marker is the closing marker
``c_fine_run_fold``                ``lrp_ingress``       4356     FIRST_PHOTON fine event folded into a run's fold bin
``c_fine_counted_out``             ``lrp_ingress``       114027   fine event counted out (CNT_ZOOM_OUT)
``c_pick_candidate_skipped``       ``lrp_zoom_pick``     397      candidate skipped because its pages would exceed eight
``c_pick_eight_pages``             ``lrp_zoom_pick``     336      mask of a channel written with eight pages
``c_page_below_added``             ``lrp_zoom_pick``     1528     candidate at a page's first coarse bin adds the page below
``c_page_above_added``             ``lrp_zoom_pick``     1509     candidate at a page's last coarse bin adds the page above
``c_candidate_at_coarse_bin_0``    ``lrp_zoom_pick``     52       candidate at coarse bin 0 placed without a page below
``c_candidate_at_coarse_bin_63``   ``lrp_zoom_pick``     22       candidate at coarse bin 63 placed without a page above
``c_run_start_in_sweep``           ``lrp_peak``          3416     used segment above segment 0 starts a run
``c_segment_continues``            ``lrp_peak``          3774     used segment above segment 0 continues its predecessor
``c_context_pool_full``            ``lrp_seq``           1659     all four contexts in use
``c_ring_empty_drop``              ``lrp_dma_ring``      7        point dropped because the ring is empty
``c_table_descriptor_done``        ``lrp_dma_ring``      158      TABLE descriptor executed to the end
``c_ring_flush_accepted``          ``lrp_dma``           10       RING_FLUSH accepted
``c_ring_flush_refused``           ``lrp_dma``           32       RING_FLUSH refused
``c_axi_error_halt``               ``lrp_dma``           5        AXI error response halts the DMA
``c_table_load_held``              ``lrp_dma``           31       a table load starts with snapshots queued
``c_table_hold_two_snapshots``     ``lrp_dma``           40       a table load held for 170 cycles or more
``c_table_load_in_factory_run``    ``lrp_dma``           13570    a factory run is requested during a load
``c_ref_lost_point``               ``lrp_ref``           17       point with both reference channels lost
``c_one_ref_lost``                 ``lrp_ref``           5        point with one reference channel lost
``c_temp_clamped_low``             ``lrp_cal_snap``      8        temperature below the table, clamped
``c_temp_clamped_high``            ``lrp_cal_snap``      82       temperature above the table, clamped
``c_table_swap_at_point_start``    ``lrp_cal_table``     33       shadow table swapped in at a point start
``c_factory_run_done``             ``lrp_cal_factory``   10       factory run completed without error
``c_drift_flag``                   ``lrp_cal``           10       reference drift beyond the margin
``c_echo_at_bin_0``                ``lrp_merge``         2638     echo reported at time bin 0
``c_echo_at_bin_1023``             ``lrp_merge``         37       echo reported at time bin 1,023
``c_echo_above_bin_1023``          ``lrp_merge``         3057     echo reported above time bin 1,023
``c_four_of_four_echoes``          ``lrp_coinc_cut``     22386    ECHOES=4 and four echoes kept by the echo cut
``c_win_write_at_credit_bound``    ``lrp_win_owner_mon`` 207      window write 54 cycles after its bank's release
``c_stuck_enter``                  ``lrp_health``        38       a channel enters the stuck map
``c_stuck_leave``                  ``lrp_health``        21       a channel leaves the stuck map
``c_stuck_map_full``               ``lrp_health``        65970    all 64 receive channels in the stuck map
``c_stuck_thr_moves_map``          ``lrp_health``        4        a new STUCK_POINTS changes the map at once
``c_stuck_status_set``             ``lrp_health``        14       HEALTH_STATUS.STUCK goes from 0 to 1
``c_coinc_diff_at_window``         ``lrp_coinc_support`` 236      a range difference exactly at 16 WINDOW
``c_coinc_space_support``          ``lrp_coinc_support`` 4810     support from a channel beside
``c_coinc_prev_support``           ``lrp_coinc_support`` 3665     support from the same channel of the previous point
``c_coinc_diag_support``           ``lrp_coinc_support`` 2819     support from a channel beside in the previous point
``c_coinc_edge_absent``            ``lrp_coinc_support`` 819      an enabled neighbour beyond channel 0 or 63
``c_coinc_no_previous_point``      ``lrp_coinc_support`` 5728     an enabled neighbour of a point without previous point
``c_coinc_flag``                   ``lrp_coinc_cut``     1152     a channel judged in FLAG mode
``c_coinc_drop``                   ``lrp_coinc_cut``     3666     a channel judged in DROP mode
``c_coinc_all_removed``            ``lrp_coinc_cut``     308      every candidate of a channel removed
``c_coinc_lower_rank_kept``        ``lrp_coinc_cut``     446      a candidate kept after a better-ranked one was removed
``c_code_span_1``                  ``lrp_code``          788      an answer with ENABLE set and SPAN 1
``c_code_span_2``                  ``lrp_code``          256      the same at SPAN 2
``c_code_span_3``                  ``lrp_code``          705      the same at SPAN 3
``c_code_span_4``                  ``lrp_code``          256      the same at SPAN 4
``c_code_span_5``                  ``lrp_code``          561      the same at SPAN 5
``c_code_span_6``                  ``lrp_code``          2577     the same at SPAN 6
``c_code_span_7``                  ``lrp_code``          1272     the same at SPAN 7
``c_code_disabled``                ``lrp_code``          981      an answer with ENABLE clear
``c_code_epoch_step_1``            ``lrp_code``          393      consecutive tags of one setting cross into the next epoch at SPAN 1
``c_code_epoch_step_2``            ``lrp_code``          64       the same at SPAN 2
``c_code_epoch_step_3``            ``lrp_code``          88       the same at SPAN 3
``c_code_epoch_step_4``            ``lrp_code``          16       the same at SPAN 4
``c_code_epoch_step_5``            ``lrp_code``          17       the same at SPAN 5
``c_code_epoch_step_6``            ``lrp_code``          39       the same at SPAN 6
``c_code_epoch_step_7``            ``lrp_code``          7        the same at SPAN 7
``c_code_back_to_back``            ``lrp_code``          6482     a request taken in each of four consecutive cycles
``c_code_request_at_first_ready``  ``lrp_code``          1        a request in the first cycle of o_req_ready after a reset
``c_local_entry_block_0``          ``lrp_peak_post``     5600     LOCAL set and a list entry in block 0
``c_local_entry_block_15``         ``lrp_peak_post``     1600     LOCAL set and a list entry in block 15
``c_local_neighbour_other_run``    ``lrp_peak_post``     2424     a block with a local sum beside an entry lies in another run
``c_local_level_left``             ``lrp_peak_post``     2089     block j - 1 sets a level above B
``c_local_level_own``              ``lrp_peak_post``     5745     the entry's own block sets a level above B
``c_local_level_right``            ``lrp_peak_post``     2245     block j + 1 sets a level above B
``c_local_level_cut_block``        ``lrp_peak_post``     793      a block cut by the gate or a fold bin sets a level above B
``c_local_level_b``                ``lrp_peak_post``     17       an entry with members tested against B
``c_local_entry_passes``           ``lrp_peak_post``     1095     LOCAL set and an entry passes its T_e
``c_local_reject_counted``         ``lrp_peak_post``     713      CNT_LOCAL_REJECT incremented
``c_code_fired_late``              ``tb_top``            3        a shot fired with delay 0 because its answer came late
``c_xyz_eps_quadrant_0``           ``lrp_xyz``           3029     an echo with ε in quadrant 0 of the quadrant step
``c_xyz_eps_quadrant_1``           ``lrp_xyz``           2080     an echo with ε in quadrant 1 of the quadrant step
``c_xyz_eps_quadrant_2``           ``lrp_xyz``           1976     an echo with ε in quadrant 2 of the quadrant step
``c_xyz_eps_quadrant_3``           ``lrp_xyz``           1987     an echo with ε in quadrant 3 of the quadrant step
``c_xyz_az_quadrant_0``            ``lrp_xyz``           2766     an echo with az in quadrant 0
``c_xyz_az_quadrant_1``            ``lrp_xyz``           2022     an echo with az in quadrant 1
``c_xyz_az_quadrant_2``            ``lrp_xyz``           1797     an echo with az in quadrant 2
``c_xyz_az_quadrant_3``            ``lrp_xyz``           2487     an echo with az in quadrant 3
``c_xyz_no_angle``                 ``lrp_xyz``           1088     an item of a point with ENABLE set carries NO_ANGLE
``c_xyz_swap``                     ``lrp_xyz``           13       the copies swap at the first item of a point
``c_xyz_swap_cancelled``           ``lrp_xyz``           6        a load start clears a ready shadow without a swap
``c_xyz_long_record_0``            ``lrp_xyz``           222      a long record holds 0 echoes
``c_xyz_long_record_1``            ``lrp_xyz``           412      a long record holds 1 echo
``c_xyz_long_record_2``            ``lrp_xyz``           108      a long record holds 2 echoes
``c_xyz_long_record_3``            ``lrp_xyz``           108      a long record holds 3 echoes
``c_xyz_long_record_4``            ``lrp_xyz``           2286     a long record holds 4 echoes
================================== ===================== ======== ==========================================================

Every cover point is hit. In the coverage files of all 98 top-level tests of the first run of ``make ci`` on this
release, some points were reached by one test only: ``c_bank_fifo_28`` by ``bank_storm_one_bank``,
``c_context_pool_full`` by ``ctx_pool_full``, ``c_table_hold_two_snapshots`` by ``table_snapshot_race``,
``c_table_load_in_factory_run`` by ``factory_atomic``, ``c_win_write_at_credit_bound`` by ``win_store_stress``,
``c_stuck_map_full`` by ``stuck_all_channels``, ``c_drift_flag`` by ``track_drift`` and
``c_zoom_short_guard_closes`` by ``zoom_short``. ``code_port`` alone reaches SPAN 1, 2, 4 and 5, and ``code_reset``
alone reaches ``c_code_request_at_first_ready`` and ``c_code_fired_late``. ``c_local_neighbour_other_run`` is
reached by ``code_zoom`` and ``xyz_factory_code``.

Points of release 1.5
---------------------

The memory protection adds 16 points. The twelve class points are bound into ``lrp_regs_ecc`` and read its event
and injection inputs, so a point of a class is hit when any unit of that class reports a corrected read, an
uncorrectable read or a write that took an injection. ``c_forward_over_corrected_read`` keeps a history of the
updates whose old value was a corrected read, one bit for each of the five forwarding distances, and is hit by an
update that takes such a value by forwarding, so that the corrected value reaches the add without a second read.
``c_forward_distance_5`` covers the distance that the longer update pipeline adds.

The hits below are those of the merged coverage of the CI run given under Results, in which the twelve ECC tests
ran under coverage.

===================================== ===================== ======== ===================================================
Cover point                           Unit                  Hits     Condition
===================================== ===================== ======== ===================================================
``c_forward_distance_5``              ``lrp_hist_bank``     899      forwarded from five cycles ahead
``c_forward_over_corrected_read``     ``lrp_hist_bank``     0        an update forwarded a value whose read was corrected
``c_arm_in_hist_scrub_pass``          ``lrp_hist``          155      CTRL.ARM set with the histogram scrubber in mid-pass
``c_table_scrub_writeback_cancelled`` ``lrp_cal_table``     1        a scrub write-back cancelled by a load or factory write
``c_ecc_hist_corrected``              ``lrp_regs_ecc``      605      corrected read of a histogram sub-array
``c_ecc_table_corrected``             ``lrp_regs_ecc``      614      corrected read of a table copy
``c_ecc_coef_corrected``              ``lrp_regs_ecc``      1674     corrected read of a coefficient macro
``c_ecc_dump_corrected``              ``lrp_regs_ecc``      133      corrected read of a dump buffer macro
``c_ecc_hist_uncorrectable``          ``lrp_regs_ecc``      45       uncorrectable read of a histogram sub-array
``c_ecc_table_uncorrectable``         ``lrp_regs_ecc``      37       uncorrectable read of a table copy
``c_ecc_coef_uncorrectable``          ``lrp_regs_ecc``      212      uncorrectable read of a coefficient macro
``c_ecc_dump_uncorrectable``          ``lrp_regs_ecc``      10       uncorrectable read of a dump buffer macro
``c_ecc_hist_injected``               ``lrp_regs_ecc``      2        a histogram write took an injection
``c_ecc_table_injected``              ``lrp_regs_ecc``      2        a table write took an injection
``c_ecc_coef_injected``               ``lrp_regs_ecc``      2        a coefficient write took an injection
``c_ecc_dump_injected``               ``lrp_regs_ecc``      2        a dump buffer write took an injection
===================================== ===================== ======== ===================================================

In single runs under coverage at seed 1, the twelve class points are all hit by ``ecc_inject``, ``ecc_single``
hits the four corrected-read points again and ``ecc_double`` the four uncorrectable-read points.
``ecc_table_scrub_6`` alone reaches a cancelled table write-back. Every run but ``ecc_double``, ``ecc_table_scrub``
and ``ecc_table_scrub_6`` hits ``c_arm_in_hist_scrub_pass``. No run hit ``c_forward_over_corrected_read``.

Exclusions
----------

``dv/coverage/exclusions.txt`` lists the excluded line ranges, each with the text its first line begins with and a
reason. Every point that starts in a range is left out. A row whose line no longer begins with its text stops the
run, so a shifted line is never excluded by accident.

================================= ==================================================================================
Lines                             Reason
================================= ==================================================================================
``lrp_cal_snap.sv:133-134``       ``default`` item: the snapshot state is reset and only assigned named states, so
                                  values 5 to 7 never occur
``lrp_dma_ring.sv:441-442``       ``default`` item: all four values of the 2-bit ``eng_e`` are named states
``lrp_hist.sv:311``               ``default`` item: all four values of the 2-bit ``pick_state_e`` are named states
``lrp_ingress_frame.sv:141-142``  ``default`` item: the frame state is reset and only assigned named states, so
                                  value 3 never occurs
``lrp_peak_post.sv:257``          ``default`` item: the post state is reset and only assigned named states, so
                                  values 12 to 15 never occur
``lrp_seq.sv:219-220``            ``default`` item: both values of the 1-bit ``seq_e`` are named states
``lrp_regs_count.sv:149-150``     saturation of the 32-bit event counters, which needs 2^32 counted events (about
                                  8 s of traffic at full rate) and is beyond any simulation
================================= ==================================================================================

The default item of the datapath case in ``lrp_peak_post.sv`` is not excluded, because it is taken in every state
other than POST_PASS, POST_RANK and POST_EMIT.

Lines and branches not hit
--------------------------

On release 1.4, 45 lines and 44 branches are not hit; the 7 lines and 3 branches among the changed lines are
given above. On release 1.3.1, of the 39 lines and 42 branches not hit, 8 lines and 2 branches are the constant function of the reciprocal table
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
