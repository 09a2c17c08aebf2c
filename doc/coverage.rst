Coverage
========

Line and branch coverage of the RTL is measured with Verilator 5.052 on the top-level testbench, the same
testbench and tests that ``make test`` runs in the simulator. The test plan's cover points are written as named
``cover property`` statements in ``dv/coverage/lrp_cover.sv``, which binds one small observer module into each
unit that carries a point. The observers read RTL signals and drive nothing.

Measurement
-----------

``make coverage`` builds ``tb_top`` from ``dv/tb/tb.f`` and ``dv/coverage/lrp_cover.sv`` once, with
``--binary --timing --assert --coverage-line --coverage-user``, toggle coverage off and the generated C++ at
``-O2``. It then runs every test of ``dv/tests.txt`` whose top is ``tb_top`` and whose expectation is ``pass``,
at ``SEED`` (default 1), ``JOBS`` at a time, each into its own coverage file. A test that fails under coverage
fails the target. The ``*_rinit`` variants run with every register and RAM started from random values
(``+verilator+rand+reset+2``). Note that Verilator draws its own random sequence from the seed, so a test runs the
same stimulus type as in the simulator but not the same values. The coverage files are merged by
``verilator_coverage``, and ``dv/coverage/summary.py`` reports the figures of ``rtl/`` (the macro models in
``rtl/model/`` are not design and are left out). Build, logs, the merged file, the summary and the list of lines
and branches not hit (``missed.txt``) are written to ``build/cov/``.

The figures count source points, not instances. A line or branch of a unit that is instantiated several times, or
elaborated with several parameter sets (the receive and reference banks), is hit when any instance hits it. A line
is hit when any coverage point that spans it is hit, which gives the same line figures as the lcov output of
``verilator_coverage``. A branch is one outcome of an ``if``, ``else``, case item or conditional operator.
``lrp_top.sv``, ``lrp_cal.sv`` and ``lrp_pkg.sv`` hold no executable point and do not appear.

The target fails when the line or the branch total is below 90 percent (``COV_MIN``) or a cover point is never
hit, unless ``dv/coverage/known.txt`` lists the shortfall, in which case it is printed with its figure.

Results
-------

Measured by ``make coverage`` at seed 1 on 37 top-level tests, all passing. ``cal_accuracy`` is left out of the
run (``COV_SKIP`` in the Makefile): it runs 306 points of 256 shots and takes more than ten minutes under
coverage, and ``factory``, ``temp_corners`` and ``track_drift`` reach the same calibration logic. The run took
about 11 minutes on 8 cores of a loaded machine, most of it the build.

============================ ================= =================
File                         Lines             Branches
============================ ================= =================
``lrp_bg.sv``                81/81 100.0%      32/32 100.0%
``lrp_cal_coef.sv``          3/3 100.0%        2/2 100.0%
``lrp_cal_factory.sv``       229/233 98.3%     110/115 95.7%
``lrp_cal_range.sv``         134/134 100.0%    19/19 100.0%
``lrp_cal_snap.sv``          147/147 100.0%    53/54 98.1%
``lrp_cal_table.sv``         47/47 100.0%      29/29 100.0%
``lrp_cal_track.sv``         138/138 100.0%    32/33 97.0%
``lrp_div.sv``               13/13 100.0%      4/4 100.0%
``lrp_dma.sv``               97/101 96.0%      35/38 92.1%
``lrp_dma_axi.sv``           169/169 100.0%    37/38 97.4%
``lrp_dma_dump.sv``          244/263 92.8%     78/94 83.0%
``lrp_dma_rec.sv``           85/85 100.0%      20/20 100.0%
``lrp_dma_ring.sv``          247/251 98.4%     68/72 94.4%
``lrp_fifo.sv``              12/12 100.0%      8/8 100.0%
``lrp_health.sv``            84/84 100.0%      22/24 91.7%
``lrp_hist.sv``              90/90 100.0%      48/48 100.0%
``lrp_hist_bank.sv``         142/142 100.0%    60/60 100.0%
``lrp_hist_fifo.sv``         47/47 100.0%      16/16 100.0%
``lrp_hist_sweep.sv``        53/53 100.0%      15/15 100.0%
``lrp_ingress.sv``           255/258 98.8%     71/73 97.3%
``lrp_ingress_merge.sv``     36/36 100.0%      8/8 100.0%
``lrp_interp.sv``            257/261 98.5%     61/63 96.8%
``lrp_interp_frac.sv``       6/6 100.0%        2/2 100.0%
``lrp_log.sv``               100/100 100.0%    72/72 100.0%
``lrp_merge.sv``             48/48 100.0%      23/23 100.0%
``lrp_peak.sv``              199/199 100.0%    72/72 100.0%
``lrp_peak_post.sv``         123/123 100.0%    46/46 100.0%
``lrp_pileup.sv``            151/151 100.0%    30/30 100.0%
``lrp_ram_sp.sv``            20/20 100.0%      7/8 87.5%
``lrp_ref.sv``               237/237 100.0%    91/94 96.8%
``lrp_regs.sv``              338/339 99.7%     96/97 99.0%
``lrp_regs_count.sv``        39/39 100.0%      8/8 100.0%
``lrp_seq.sv``               70/70 100.0%      29/29 100.0%
``lrp_sqrt.sv``              12/12 100.0%      4/4 100.0%
total                        3953/3992 99.0%   1308/1350 96.9%
============================ ================= =================

Cover points
------------

The observers of a unit are bound into every instance of it, and a point counts as hit when any instance hits it.

=============================== ========================= ======== ===============================================
Cover point                     Unit                      Hits     Condition
=============================== ========================= ======== ===============================================
``c_bank_fifo_28``              ``lrp_hist_bank``         4631     bank FIFO holds 28 entries or more
``c_merge_4_hits``              ``lrp_hist_bank``         960      an update with four same-bin hits issues
``c_saturation_in_group``       ``lrp_hist_bank``         2        a merged group fills the bin part way through
``c_forward_distance_1``        ``lrp_hist_bank``         1957     old value forwarded from the update one cycle ahead
``c_forward_distance_2``        ``lrp_hist_bank``         582      forwarded from two cycles ahead
``c_forward_distance_3``        ``lrp_hist_bank``         3378     forwarded from three cycles ahead
``c_forward_distance_4``        ``lrp_hist_bank``         562      forwarded from four cycles ahead (stage 4 write)
``c_subarray_wait``             ``lrp_hist_bank``         286369   the head waits a cycle for a write to its sub-array
``c_sweep_held_by_credit``      ``lrp_hist_sweep``        13204    sweep held at a slot start for channel credit
``c_context_pool_full``         ``lrp_seq``               260      all four contexts in use
``c_ring_empty_drop``           ``lrp_dma_ring``          4        point dropped because the ring is empty
``c_table_descriptor_done``     ``lrp_dma_ring``          76       TABLE descriptor executed to the end
``c_ring_flush_accepted``       ``lrp_dma``               2        RING_FLUSH accepted
``c_ring_flush_refused``        ``lrp_dma``               2        RING_FLUSH refused
``c_axi_error_halt``            ``lrp_dma``               1        AXI error response halts the DMA
``c_ref_lost_point``            ``lrp_ref``               17       point with both reference channels lost
``c_one_ref_lost``              ``lrp_ref``               6        point with one reference channel lost
``c_temp_clamped_low``          ``lrp_cal_snap``          5        temperature below the table, clamped
``c_temp_clamped_high``         ``lrp_cal_snap``          7        temperature above the table, clamped
``c_table_swap_at_point_start`` ``lrp_cal_table``         28       shadow table swapped in at a point start
``c_factory_run_done``          ``lrp_cal_factory``       4        factory run completed without error
``c_drift_flag``                ``lrp_cal``               8        reference drift beyond the margin
``c_echo_at_bin_0``             ``lrp_merge``             5        echo reported at bin 0
``c_echo_at_bin_1023``          ``lrp_merge``             12       echo reported at bin 1023
``c_four_of_four_echoes``       ``lrp_peak_post``         8934     ECHOES=4 and four echoes kept
``c_stuck_enter``               ``lrp_health``            not run  a channel enters the stuck map
``c_stuck_leave``               ``lrp_health``            not run  a channel leaves the stuck map
``c_stuck_map_full``            ``lrp_health``            not run  all 64 receive channels in the stuck map
``c_stuck_thr_moves_map``       ``lrp_health``            not run  a new STUCK_POINTS changes the map at once
``c_stuck_status_set``          ``lrp_health``            not run  HEALTH_STATUS.STUCK goes from 0 to 1
``c_table_load_held``           ``lrp_dma``               not run  a table load starts with snapshots queued
``c_table_hold_two_snapshots``  ``lrp_dma``               not run  a table load held for 170 cycles or more
``c_table_load_in_factory_run`` ``lrp_dma``               not run  a factory run is requested during a load
=============================== ========================= ======== ===============================================

Every cover point of the measured run is hit. ``c_context_pool_full`` is reached by ``ctx_pool_full``. The stuck-map
and table-load points were added after that run and have been checked by lint only. They bind to ports of
``lrp_health`` and ``lrp_dma``, and ``health``, ``table_snapshot_race`` and ``factory_atomic`` are written to reach
them.

Exclusions
----------

``dv/coverage/exclusions.txt`` lists the excluded line ranges, each with the text its first line begins with and a
reason. Every point that starts in a range is left out. A row whose line no longer begins with its text stops the
run, so a shifted line is never excluded by accident.

=============================== ====================================================================================
Lines                           Reason
=============================== ====================================================================================
``lrp_cal_snap.sv:116-117``     ``default`` item: all four values of the 2-bit ``snap_state_e`` are named states
``lrp_dma_ring.sv:343-344``     ``default`` item: all four values of the 2-bit ``eng_e`` are named states
``lrp_ingress.sv:179-180``      ``default`` item: the frame state is reset and only assigned named states, so
                                value 3 never occurs
``lrp_peak_post.sv:205``        ``default`` item: the post state is reset and only assigned named states, so
                                value 7 never occurs
``lrp_peak_post.sv:252``        ``default`` item of the datapath case on the same state register
``lrp_seq.sv:202-203``          ``default`` item: both values of the 1-bit ``seq_e`` are named states
``lrp_regs_count.sv:117-118``   saturation of the 32-bit event counters, which needs 2^32 counted events (about
                                8 s of traffic at full rate) and is beyond any simulation
=============================== ====================================================================================

Lines and branches not hit
--------------------------

The 39 lines and 42 branches not hit are mostly error and limit cases that no test drives, and parts of the
histogram dump's error handling in ``lrp_dma_dump.sv``: an AXI read error and the context release paths it leads to (``lrp_dma.sv``), a table load
crossing a 4 KB boundary and a full write-back queue (``lrp_dma_ring.sv``), a factory run that ends in error
(``lrp_cal_factory.sv``, ``lrp_regs.sv``), shifts above their clamp (``T_SHIFT`` above 8, ``TRACK_SHIFT`` above
12), saturation of the health rate counters and of the reference missing and double counts, and the
reference-channel branch of ``bank_of`` in ``lrp_ingress.sv``. ``build/cov/missed.txt`` lists each with its line.
