# Lahnstein-LRP

Lahnstein-LRP is the digital half of an automotive lidar receiver. It takes TDC timestamps from 64 receive
channels and two internal reference channels on four event lanes, histograms them per point, finds up to four
echoes per channel, calibrates them over temperature and writes 64-byte records to memory over AXI4. It runs on
one 533 MHz clock on ASAP7 with the platform's SRAM macros. Long-range points reach 600 m by coarse-then-fine
zoom histogramming in the same 1,024 bins per channel. A coincidence filter gives every echo its support from the
neighbouring channels and the previous point, and can flag or remove echoes without support. Shot coding answers the
front end's request for a pseudo-random fire delay of every shot, which spreads another lidar firing at the same
rate over up to 256 ns, and a local threshold keeps that spread floor from passing as echoes. The Cartesian
transform turns every reported echo into x, y and z from its range, a table of two angles per channel and the scan
angle of its point, sampled from the encoder, and writes them into 128-byte records. Every SRAM macro holds its
words under a SECDED code: a single-bit error is corrected wherever it is read, a double-bit error is detected and
flags the records it touches (HIST_ECC, CAL_ECC), and scrubbers rewrite the histogram buffers while the block is
disarmed and the calibration table in free cycles. The specification is `doc/interface.rst`.

This is release 1.5 (see Change history). Every feature of the requirements, the later work included, is built and
tested at the top level. The closure of ECC is not complete: the proof of the update pipeline behind the ECC
wrappers is undecided and runs as a bounded check, and the whole-design netlist misses the clock on one group of
paths. The known-issues list gives these and the other targets the release misses, among them a whole-design
layout, and the sign-off steps that were not run.

```
 4 event lanes --+                     +-- 8 receive banks -- 8 processing lanes -- merge -- interp -- cal -- coinc -- xyz -- dma -- AXI4
 shot markers ---+-- lrp_ingress ------+     (lrp_hist)       pileup, bg, peak                         ^               ^
 temperature ----+    bank FIFOs       +-- 2 reference banks -- lrp_ref -------------- reference time --+      angle table
 scan angle -----+                                                                                               and α
 code requests -- lrp_code -- code answers                              lrp_regs, lrp_health -- APB4, irq
```

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file; `lrp.f` is the synthesis build, `lrp_sim.f` adds the RAM macro models |
| `dv/` | unit testbenches (`dv/unit`), the top-level environment and tests (`dv/tb`), proofs (`dv/formal`), the test list `dv/tests.txt` |
| `doc/` | specification, design review, known issues |
| `sw/` | C register header |
| `syn/` | synthesis constraints (`syn/README.rst`) |
| `pnr/` | layout settings, constraints, report hook and layout check (`pnr/README.rst`) |
| `tools/` | the simulator, synthesis, router and equivalence hooks behind the make targets, with their own README |

## Build and test

The test command, which CI runs on a clean clone:

```
make ci
```

`make ci` runs `lint`, `elab` and the coverage build side by side, and then one pool of `JOBS` processes for the
simulations of `test`, `mutants` and `coverage`, the equivalence proofs of surviving mutant rows and the tasks of
`make formal`. The jobs start longest first, in the order of `LONG_TESTS` in the Makefile, so no stage waits for
the tail of another. Each top-level test that the coverage build runs is run only there, and its verdict counts
in the test stage (the report marks it "coverage build"); the unit tests, the `*_rinit` variants, whose random
start the simulator gives, and the tests of `COV_SKIP` run in the simulator. This holds because the testbench
draws every value from a generator of its own component, so both builds draw one scene at a seed, which the scene
digest that each top-level test prints shows. The verdicts of every stage are checked after the pool, a failed
stage or a missing verdict fails the run, and each target still runs alone as a pool of its own jobs. The run ends
with its wall time, the CPU time (user and system) of everything it started, and the cores it had.

A run of `.ci/run` on a clean clone of commit 14c4ab3 with an empty HOME, on a machine of 8 cores with nothing else
running, passed with these figures, the seconds counted from the start of the pool:

| stage | wall time | CPU time |
|---|---|---|
| lint, elab, coverage build and job lists, side by side | 132 s | 548 s |
| pool of 217 jobs, 8 at a time | 1,513 s | 10,732 s |
| formal jobs (6 proof tasks) | 353 s | 555 s |
| coverage jobs (83 tests) | 1,513 s | 5,094 s |
| test jobs (62 tests and unit tests in the simulator) | 1,319 s | 4,104 s |
| mutant jobs (66 jobs, the proof of row 112 among them, 580 s) | 1,327 s | 977 s |

The whole run took 1,649 s and 11,284 CPU seconds, which misses the aim of 9,000 CPU seconds that keeps the run within
CI's limit on a machine of two cores (known issues). Release 1.4.1 took 1,414 s and 10,162 CPU seconds.

`make test TEST=name SEED=n` runs one test. `make synth` synthesizes the whole design at the slow corner, and
`make pnr` lays out the design unit by unit on ASAP7 with OpenROAD-flow-scripts, checks each layout and proves
each routed netlist equal to its RTL (`pnr/README.rst`). The synthesized netlist has its own checks:
`make equiv-synth` (equivalence with the RTL), `make gls` (first_call on the netlist) and `make gls-reset`
(control outputs after a reset from unknown values). None of these is part of CI. `make help` lists the targets.
The simulator, synthesis, router and equivalence tools are named only in `tools/` (see `tools/README.rst`);
lint, coverage and proofs use Verilator, slang and SymbiYosys. The accuracy tests need
Python 3 with NumPy.

## Features

All fifteen units are built and wired into `lrp_top`, and top-level tests run every one of them.

- Four 32-bit event lanes with a registered ready that counts the entries in flight, a shot-marker stream, tag,
  channel and TDC-flag checks, range gates with the FIRST_PHOTON fold, and a counter for every event not
  accumulated.
- Ten histogram banks of two buffers, each buffer four one-port sub-arrays on the ASAP7 SRAM macros, with a
  forwarding read-modify-write update pipeline, saturation in lane order and a credit-gated sweep.
- Eight processing lanes: Coates pile-up correction with a floor on N - S, block background and CFAR threshold,
  an 8-tap matched filter, top-eight candidate capture with merge, and up to four echoes per channel. The merge
  puts channel results back in order and reads each echo's window from its lane's store.
- Background-corrected centroid, signal count and width; reference time with lone-channel alignment and REF_LOST.
- Calibration: active and shadow tables swapped at point start, a coefficient snapshot per point, temperature
  interpolation with clamping, gain as a deviation, amplitude walk, a drift filter of the reference time's
  deviation from the table's nominal, and factory calibration. A table load never overwrites a copy that a queued
  snapshot still reads, and a TABLE descriptor taken during a factory run is refused with CAL_BUSY.
- AXI4 DMA with a descriptor ring, 64-byte records, histogram dump, table loads, whole-point drop, error halt and
  ring flush.
- APB4 registers, a point sequencer with four contexts, interrupts and a health monitor with event-rate,
  stuck-channel (dead or on one TDC code), reference-loss, saturation and overrun checks.
- Long-range zoom points to 600 m (ZOOM_CFG): 16-bit timestamps with bit 15 in event bit 31, a coarse histogram of
  64 bins of 64 ns in the first shots, a pick sweep beside the processing sweep, eight pickers (`lrp_zoom`) that
  select up to eight pages of 256 ns per channel, fine accumulation on the selected pages with fold bins per run,
  processing in 11-bit time bins with runs as separate ranges, the fine-shot count in the records and the page
  masks in DUMP mode.
- Coincidence filtering (`lrp_coinc`, COINC_CFG, CNT_COINC_DROP): every candidate over the threshold, up to eight
  per channel, is measured and calibrated with its strength rank. The filter counts the support of each candidate
  from the channels beside it and the same and neighbouring channels of the previous point (a store of 64 rows),
  passes it on support or signal, flags or removes it, and then cuts to ECHOES in rank order. The support and the
  decision are written into the TIME word of each echo.
- Shot coding (`lrp_code`, CODE_CFG): the delay of every shot in bins of 2 ns, a permutation of 0 to 2^SPAN - 1
  within each epoch of 2^SPAN tags chosen by the epoch and SEED, answered four cycles after the request with one
  request per cycle. The permutations π_1 to π_8 are generated constant tables of LFSRs. Timestamps still count
  from the block's own fire, so the data path is unchanged.
- A local threshold (DET_CFG.LOCAL, CNT_LOCAL_REJECT): every candidate is tested against the threshold of the
  larger of B and the local sums of its own block and the blocks beside it, with one more root per candidate
  through the lane's root. A block cut by the gate or a fold bin counts when it has at least 16 valid bins, its
  sum scaled to 64 bins by a constant reciprocal table.
- The Cartesian transform (`lrp_xyz`, `lrp_cordic`, XYZ_CFG, ANGLE_STATUS): the scan angle `i_scan_angle` is
  sampled at the marker before the point's first accumulating shot (the guard marker in zoom points) and at its
  close, and α is their midpoint through any wrap. An ANGLE descriptor loads a table of elevation and azimuth
  offset per receive channel into a shadow copy in flops, which is swapped in at the transform's first item of a
  point. Two pipelined rotations of 24 micro-rotations each, with the gain removed by constant multiplies in byte
  slices, give x, y and z of every reported echo within a unit of 1/16 LSB of the exact value. With XYZ_CFG.ENABLE
  a record is 128 bytes, its second half holding the coordinates, α, the table's swap count and NO_ANGLE. The side
  fields of the items in flight (181 bits) wait in a delay line of 64 words on `lrp_ram_2p`, a one-write one-read
  RAM wrapper that builds arrays over 4,096 bits from the platform's 64 x 64 register files (three here).
- A registered reset: the port reset is registered once and again per unit, and the handshake outputs are gated by
  registers.
- A C register header, `sw/lrp_regs.h`.

## Measured results

Each figure names the make target that measured it, at seed 1 unless another seed is named. The targets are the
requirements' figures. The tests of release 1.0 passed at seeds 2 to 10 on that release (`make test SEED=n`), the
tests of zoom points and of the reset at seeds 1 to 3 on release 1.1, the tests of the coincidence filter at seeds
1 to 3 on release 1.2, the tests of shot coding and the local threshold at seeds 1 to 3 on release 1.3, the tests
that release 1.3.1 changed at seeds 1 to 3 (the interference tests at seeds 1 to 5) on release 1.3.1, and the tests
of the transform at seeds 1 to 3 on release 1.4. Since release 1.4.1 the testbench draws every value from a
generator of its own component, so every scene differs from the one a figure below was read from. On release 1.4.1
every test of `dv/tests.txt` passes at seed 1 except `code_interferer_coded_dark_256` (`known:1,5`), the eight
interference parts, `code_zoom` and `track_drift` were run at seeds 1 to 5, and the tests that the release changed
at seeds 1 to 3. The figures of rows that name no later run were not read again on the new scenes.
`code_cal` takes the plant, factory runs and ranging scenes of `cal_accuracy` with coding on every shot and the local
threshold on in every point, over 50 ranging points where `cal_accuracy` runs more, so it shows that coding and
LOCAL leave the calibration intact but does not repeat the wider sweep.

| item | figure | target | measured by |
|---|---|---|---|
| throughput, four events per cycle over all channels | ready on 99.998% of cycles, no event lost | 99.5% | `make test TEST=throughput` |
| the same in zoom points | ready on 99.996% of cycles, every event accumulated or counted | 99.5% | `make test TEST=zoom_throughput` |
| record latency at 32 shots and four echoes | 16.28 us from the last shot's marker | 25 us | `make test TEST=latency` |
| record latency of zoom points at 32 shots and four echoes | 20.39 us from the last shot's fire | 25 us | `make test TEST=zoom_latency` |
| record latency with the coincidence filter on, 32 shots and four echoes | 16.26 us from the last marker, 20.37 us from the last fire in zoom points | 25 us | `make test TEST=coinc_latency` |
| false echoes under bright sun with DROP and NEED = 2 | 2,654 of 2,698 echoes on no surface removed (98.4%), none of 372 echoes on surfaces of three channels or more | 90% removed, none on such surfaces | `make test TEST=coinc_noise` |
| echo time with the filter in DROP mode at WINDOW = 3 against the double-precision model, decisions from the design's integer ranges | 524 of 524 reported echoes within 1/4 LSB | 99.9% | `make test TEST=coinc_accuracy` |
| echo time against the double-precision model | 100% of 1,210 MULTI_EVENT and 1,680 COATES echoes within 1/4 LSB | 99.9% | `make test TEST=accuracy` |
| echo time of zoom points to 590 m against the double-precision model | 100% of 506 MULTI_EVENT, 461 COATES and 141 FIRST_PHOTON without correction within 1/4 LSB, no model echo unmatched | 99.9% | `make test TEST=zoom_long_range` |
| Coates arithmetic of the specification (integer model) against the double-precision value | worst 0.131 of the bound (0.5% or half a count) | 0.5% or half a count | `make test TEST=accuracy` |
| Coates-corrected counts at the lane outputs against the double-precision value of the same raw histogram | all 283,832 corrected bins of six bright-sun points within the bound (30,360 with h > 0), worst 0.081 of it (fine count 0.022) | 0.5% or half a count | `make test TEST=coates_bins` |
| the same in zoom points with a cover-glass return and surfaces to 550 m | all 256,645 bins within the bound (3,016 with h > 0), worst 0.068 of it (fine count 0.015) | 0.5% or half a count | `make test TEST=zoom_first_photon` |
| calibration bias after factory calibration | worst channel mean 11.1 ps over 50 temperatures | 30 ps | `make test TEST=cal_accuracy` |
| calibration bias of zoom points to 590 m, tracking on at its reset values | worst channel mean 14.6 ps over 50 temperatures (12,800 echoes of at least 200 counts) | 30 ps | `make test TEST=zoom_cal` |
| calibration bias with drift tracking over a temperature sweep in random order | worst channel mean 9.2 ps over 50 temperatures and 150 points at seed 1 (14.6 ps at seed 11 on release 1.0, not run again) | 30 ps | `make test TEST=cal_temp_sweep SEED=n` |
| shot code answers against the model's d(T) | every tag at SPAN 1 to 7 for all 256 seeds with ENABLE 1 and 0 (917,504 requests back to back), CODE_CFG changed during requests, resets with requests in flight, none wrong at seeds 1 to 3; on the model's values, every epoch a permutation, each delay at most twice in 2^SPAN consecutive tags and 2^(8 - SPAN) times in 256, and 256 orders per epoch at SPAN 4 to 7 (2, 4 and 64 at SPAN 1 to 3) | every answer and property | `make test TEST=code_unit` |
| the same at the top level, one request per cycle and with gaps | 4,096 requests answered four cycles later with the model's delay, six CODE_CFG writes in mid-stream | every answer | `make test TEST=code_port` |
| interferer at detection probability 1 on 24 channels, SHOTS 32 and 256, dark and sunlight, at a phase in the range and with its stretch at GATE_LO = 24, K chosen for the point (`doc/known_issues.rst`) | without coding 24 of 24 lit channels report it in every run; with SPAN 7 and LOCAL within the limit in every run at seeds 1 to 5 on this release (release 1.4 missed by 2 of 24 in one run at seed 4, dark SHOTS 256, and at seed 5, sunlight SHOTS 256, with its earlier draws); every surface of at least 200·SHOTS/256 counts two blocks from the stretch found, 123 to 672 per part and seed | 9 of 10 reported without coding, at most 1 of 20 with it, every surface found | `make test TEST=code_interferer_LIGHT_SHOTS SEED=n` (LIGHT dark or sun, SHOTS 32 or 256) |
| the same with the interferer coded under another SEED, also SEED xor 0x80 at a tag offset of 128 | within the limit in every run at seeds 1 to 5 on this release except 2 of 24 at seed 1 and 4 of 24 at seed 5 (dark, SHOTS 256, `known:1,5`); every surface found | as above | `make test TEST=code_interferer_coded_LIGHT_SHOTS SEED=n` |
| the same scenes at the reset K of 5.0, not enforced | up to 22 of 48 false channels at SHOTS 32 with a coded interferer and 5 of 24 with a fixed one in sunlight, up to 4 of 24 at SHOTS 256 | none | the same tests |
| echo time with coding and LOCAL on against the double-precision model | 2,311 of 2,311 matched echoes within 1/4 LSB (3 of 2,312 model echoes unmatched, all near ties) | 99.9% | `make test TEST=code_accuracy` |
| the same in zoom points with a surface from 572 to 590 m | 100% within 1/4 LSB, 263 echoes beyond 570 m, no model echo of 844 unmatched; the far surface found in 63 or 64 of 64 channels in every point at seeds 1 to 5, in both simulators | 99.9%; 90% of channels | `make test TEST=code_zoom SEED=n`, `make coverage` |
| drift of the reference path beyond the table, tracking on | DRIFT raised in 4 or 5 of 10 points at seeds 1 to 5 in both simulators, the filtered deviation from 16 to 152 against TRACK_MARGIN 48 | DRIFT raised | `make test TEST=track_drift SEED=n` |
| a factory run and shot-coded points (MULTI_EVENT with and without LOCAL, FIRST_PHOTON with COATES, zoom) with the transform on | 640 long records of 10 points each equal to the model at seeds 1 to 3, 2,203 to 2,231 echoes with coordinates, the written table row equal to the model | every record | `make test TEST=xyz_factory_code SEED=n` |
| the same scene in both simulators | equal scene digests of `code_zoom` and `track_drift` at seeds 1 to 5, and of `xyz_accuracy`, `coinc_noise` and `reset_midtraffic` at seeds 1 to 3 | equal | `make test TEST=name SEED=n` beside `make coverage` |
| Coates-corrected bins with coding and LOCAL under bright sun | all 287,375 bins within the bound, worst 0.081 of it (fine count 0.023), no missing reference pulse | 0.5% or half a count, none missing | `make test TEST=code_first_photon` |
| throughput with coding and LOCAL on | ready on 99.998% of cycles, no event lost | 99.5% | `make test TEST=code_throughput` |
| record latency with coding and LOCAL on, 32 shots and four echoes | 16.31 us from the last shot's fire | 25 us | `make test TEST=code_latency` |
| calibration bias with coding and LOCAL on, after factory calibration at 16 breakpoints | worst channel mean 12.4 ps over 50 temperatures (200 echoes of at least 200 counts per channel) | 30 ps | `make test TEST=code_cal` |
| weak echo in the block beside a much stronger one, LOCAL off and on | kept with LOCAL off; with LOCAL on 3 of 64 kept, exactly those the rule predicts, and CNT_LOCAL_REJECT as the model counts | as the rule predicts | `make test TEST=code_local_mask` |
| smallest echo in one bin that passes the local threshold on a flat floor | the model's smallest passing count n and n + 1 reported, n - 1 rejected and counted, in six cases per seed at seeds 1 to 3, with a stretch from GATE_LO = 24 and a zoom run after a fold bin; n lies 0.3 to 1.0 counts above the closed form of the specification | as the rule predicts | `make test TEST=lanes_peak_local SEED=n` |
| echoes beside an interferer's stretch whose maxima fill the candidate list (SHOTS 256, SPAN 7) | an echo above the maxima reported in every channel; a weak echo below them reported in 2, 3 and 9 of 64 channels at seeds 1 to 3 (57 to 62 of 64 without the stretch), each exactly as the model predicts | the stronger echo always, the weaker as the model | `make test TEST=code_local_mask SEED=n` |
| coordinates of every transformed echo against the double-precision model, from the design's integer range, the table's angles and α, with the scan wrapping through zero and reversing, zoom points to 590 m, ε at ±90 degrees and az on the quadrant edges | 1,875 echoes, worst error 0.58 of 1/16 LSB (0.58 and 0.57 at seeds 2 and 3); every record bit for bit as the reference model | 4 units (1/4 LSB) | `make test TEST=xyz_accuracy` |
| transform unit against the bit-exact model, quadrant edges, ±90 degrees, r from 0 and negative to beyond the saturation, swaps and resets | 248,317 checks, none wrong (seeds 2 and 3 alike); the model within 0.74 of 1/16 LSB of the double-precision value | every coordinate exact | `make test TEST=xyz_unit` |
| throughput with the transform on | ready on 99.998% of cycles, every event accumulated or counted | 99.5% | `make test TEST=xyz_throughput` |
| record latency with the transform on, 32 shots and four echoes | 16.66 us from the last marker, 20.76 us from the last fire in zoom points | 25 us | `make test TEST=xyz_latency` |
| single-bit upsets in every class (histogram words in use, table, coefficient and dump words), flips at random words and times | records equal to the model's bit for bit, every count, status bit and interrupt exact; at seed 1 325, 401, 1,683 and 132 corrected reads of HIST, TABLE, COEF and DUMP; passes at seeds 1 to 3 | records unchanged, counts exact | `make test TEST=ecc_single SEED=n` |
| double-bit upsets in histogram, table, coefficient and dump words | only the records and dump words the specification names flagged (181, 232 and 342 records at seeds 1 to 3), every other record equal to the model's, counts, log and interrupt exact | as the specification names | `make test TEST=ecc_double SEED=n` |
| ECC_INJECT in every class, single and double | the write the specification names takes it, ACTED, INSTANCE and WORD as predicted, the next read of the word counted; seeds 1 to 3 | exact | `make test TEST=ecc_inject SEED=n` |
| table scrubber | single flips in idle table words corrected and rewritten within one pass at INTERVAL 2 and at the reset INTERVAL of 6 (137,216 cycles per pass), double flips logged and left, a load raced by scrub write-backs read back whole; seeds 1 to 3 | within one pass, no newer word overwritten | `make test TEST=ecc_table_scrub`, `ecc_table_scrub_6` |
| histogram scrubber while disarmed | 80 flips in idle buffers give 80 corrected reads and clean words, and no scrub read follows the access cycle of the ARM write in mid-pass; seeds 1 to 3 | every flip corrected, stop at ARM | `make test TEST=ecc_disarmed_scrub SEED=n` |
| reference peaks, all-channel table words and a factory run with double flips (E1, E2) | later points unflagged, their mean range bias -5.22 ps over 256 echoes at seed 1; table rows unchanged by a flagged factory point | within 30 ps | `make test TEST=ecc_ref` |
| double flips inside a wall under DROP (E3) | 30 records with HIST_ECC at seed 1, exactly those that differ from the run without flips | only the named records differ | `make test TEST=ecc_coinc` |
| throughput and latency with both scrubbers on and single flips | ready on 99.998% of cycles with 398 flips, nothing lost; worst record latency 16.63 us at 32 shots and four echoes with 272 flips | 99.5%; 25 us | `make test TEST=ecc_throughput`, `make test TEST=ecc_latency` |
| a write of DMA_BASE or DMA_SIZE one to three cycles after a DESC_HEAD write, the R beat two to four cycles after the AR of the posted descriptor | 18 points, each taking the descriptor in memory after the write, with its write-back there, the old buffer and slot untouched; a write took effect between AR and R for both registers; passes at seeds 1 to 3 | no descriptor of the old ring taken up or written back | `make test TEST=ring_move_fetch SEED=n` |
| line and branch coverage of `rtl/`, top-level tests | 99.0% of lines (7,327 of 7,404), 98.1% of branches (2,774 of 2,829), 123 of 124 cover points (`c_forward_over_corrected_read` not hit, known), from all 83 coverage runs of a CI run on a clean clone of commit 14c4ab3 (`doc/coverage.rst`) | 90% and every point | `make coverage` |
| wall and CPU time of the CI run on a clean clone | 1,649 s on 8 cores and 11,284 CPU s (user and system) on a clean clone of commit 14c4ab3 (release 1.4.1: 1,414 s, 10,162 CPU s) | half an hour (the requirements' aim); 9,000 CPU s, to fit two cores (the project's aim) | `make ci` |
| whole design at the slow corner, 1.876 ns | 921,237 cells, 245,742 registers, 372,175 um2 (release 1.4.1: 870,544 cells, 236,932 registers); worst netlist slack +12.0 ps, no endpoint failing, the worst path inside `lrp_peak`; the layout estimate met with 2 ps to spare. Measured on the RTL of commit dc32486 | no negative slack | `make synth` |
| synthesized netlist against the RTL | equivalent, whole design in one proof, the 101 macros compared at their pins (309 s on three threads), on the netlist of the `make synth` row (commit dc32486) | equivalent | `make equiv-synth` |
| first_call on the synthesized netlist, from unknown values | passes in 556 s on three threads, on the netlist of the `make synth` row (commit dc32486) | passes | `make gls` |
| control outputs after a reset from unknown values | all twelve known in each of 3,000 cycles after a reset of 20 cycles and after one of a single cycle, low in reset where the port table says so, on the netlist of the `make synth` row and on the RTL | known in every cycle | `make gls-reset`, `make test TEST=reset_x` |
| proof of the update pipeline, two banks of 16 bins fed through the merge, behind the ECC wrappers with a free flipped bit on every read | undecided: the induction over 6 cycles had not ended after 3,600 s (`dv/formal/hist/hist_prove.sby`, not in `make formal`); `make formal` runs a bounded check of 10 cycles, which passes (259 s) and ends before the first update is written, and every cover point is reached within 20 cycles | no lost or duplicated increment | `make formal` |
| proof that a table scrub write-back never overwrites a newer word, 8 words per copy with free loads, factory accesses, snapshots, read-backs and injections | holds without a bound (k-induction over 8 cycles), every cover point reached | holds | `make formal` |
| proof of the shot code unit against d(T), with each π_k stepped from its LFSR in the proof | holds without a bound (k-induction over 10 cycles), every cover point reached | every answer right and in time | `make formal` |
| planted faults | 44 killed, 7 equivalent, 2 waived of 53 in a CI run on a clean clone of commit 14c4ab3. Four rows (136 to 139) were drawn over the lines changed for the ring write strobe and the walk tables, all killed. Seventeen rows were drawn over the lines changed since release 1.4.1, five of them (125 and 129 to 133) retired when the reset port of the ECC wrapper moved their lines after they had been killed or proved; thirteen older rows retired because the ECC work moved their lines; row 112 is proved within the mutant time limit of 2,400 s; 111 and 127 waived as equivalent by construction and by reading | each caught or proved equivalent, at most two waived | `make mutants` |
| layout of seventeen units, 1.876 ns at the slow (WC) and fast (BC) corners | 17 of 17 routed, every net routed, no router violation; worst setup slack +235.2 ps (`lrp_hist_bank`, WC), worst hold slack +13.8 ps (`lrp_cal`, BC) | no negative slack, no violation | `make pnr` |
| routed netlists against their RTL | 17 of 17 proved equal, 6 with unknown RTL values taken as don't-care | each proved | `make pnr` |
| whole-design layout | not finished: stopped by the out-of-memory killer after the clock tree, with setup slack -94.7 ps at `o_rready` before routing | routed, no negative slack | `make pnr PNR_UNITS=lrp_top` |

The known-issues list says what these figures do not cover.

### Layout of the units

Each unit is laid out alone on ASAP7 at 40% core utilization and checked at 1.876 ns (`make pnr`, described in
`pnr/README.rst`). Slacks are the worst of each corner in picoseconds. Cells exclude fill and tap cells, and the area
includes the macros. The rows of `lrp_hist_bank`, `lrp_cal`, `lrp_dma` and `lrp_regs` were measured on the RTL of
commit dc32486, `lrp_hist_bank` from a checkout of b27b82a and `lrp_cal` from one of 8ac648e, which hold the same RTL
of these two units. The rows of `lrp_coinc`, `lrp_ref`, `lrp_peak`, `lrp_pileup`, `lrp_merge`, `lrp_interp` and
`lrp_xyz` were run on release 1.5, the row of `lrp_health` on release 1.1, the row of `lrp_bg` on release 1.3.1 and
the rows of `lrp_ingress`, `lrp_reset`, `lrp_zoom` and `lrp_code` on release 1.4; no later change touched their RTL
or the types they use.

| unit | cells | macros | area (um2) | utilization (%) | setup WC | hold WC | setup BC | hold BC | router violations | routed nets | equivalence |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `lrp_pileup` | 9,151 | 0 | 1,393.1 | 42.8 | 556.9 | 48.4 | 1,236.7 | 19.8 | 0 | 9,852 of 9,852 | proved |
| `lrp_bg` | 8,494 | 0 | 1,199.3 | 43.6 | 620.6 | 45.9 | 1,234.5 | 20.0 | 0 | 9,160 of 9,160 | proved |
| `lrp_peak` | 41,602 | 0 | 5,734.9 | 43.9 | 614.1 | 50.9 | 866.5 | 20.7 | 0 | 43,551 of 43,551 | proved, x as don't-care |
| `lrp_hist_bank` | 17,551 | 8 | 29,406.5 | 40.6 | 235.2 | 51.0 | 715.5 | 16.9 | 0 | 18,118 of 18,118 | proved, x as don't-care |
| `lrp_cal` | 76,696 | 10 | 20,882.0 | 41.8 | 263.0 | 40.6 | 913.9 | 13.8 | 0 | 79,632 of 79,632 | proved, x as don't-care |
| `lrp_dma` | 51,011 | 8 | 9,965.7 | 44.5 | 296.9 | 55.9 | 933.3 | 17.2 | 0 | 52,471 of 52,471 | proved, unique case and x as don't-care |
| `lrp_ingress` | 11,021 | 0 | 1,345.6 | 47.4 | 475.4 | 32.0 | 980.8 | 16.1 | 0 | 11,560 of 11,560 | proved |
| `lrp_regs` | 15,621 | 0 | 1,978.1 | 47.7 | 642.8 | 31.4 | 965.8 | 22.1 | 0 | 16,443 of 16,443 | proved, x as don't-care |
| `lrp_merge` | 38,684 | 0 | 5,146.4 | 46.8 | 801.6 | 38.6 | 1,202.7 | 14.2 | 0 | 41,748 of 41,748 | proved, x as don't-care |
| `lrp_interp` | 50,326 | 0 | 7,863.6 | 42.9 | 660.9 | 46.9 | 1,283.1 | 17.6 | 0 | 54,445 of 54,445 | proved |
| `lrp_ref` | 11,918 | 0 | 1,792.1 | 43.3 | 718.6 | 47.1 | 1,155.1 | 16.7 | 0 | 12,817 of 12,817 | proved |
| `lrp_health` | 13,350 | 0 | 1,777.0 | 43.4 | 805.7 | 41.6 | 986.8 | 18.4 | 0 | 13,938 of 13,938 | proved |
| `lrp_reset` | 127 | 0 | 17.5 | 52.4 | 1,334.4 | 23.5 | 1,420.1 | 27.4 | 0 | 129 of 129 | proved |
| `lrp_zoom` | 59,629 | 0 | 8,126.5 | 42.1 | 250.8 | 56.2 | 777.6 | 21.2 | 0 | 64,335 of 64,335 | proved |
| `lrp_coinc` | 72,719 | 0 | 10,529.7 | 42.9 | 524.7 | 45.8 | 1,193.0 | 17.8 | 0 | 73,871 of 73,871 | proved |
| `lrp_code` | 1,778 | 0 | 191.5 | 42.0 | 1,070.2 | 30.7 | 1,384.1 | 26.5 | 0 | 1,803 of 1,803 | proved |
| `lrp_xyz` | 52,857 | 3 | 8,115.3 | 43.4 | 467.1 | 48.5 | 1,055.3 | 17.8 | 0 | 56,570 of 56,570 | proved |

## Change history

| release | changes |
|---|---|
| 1.0 | every feature of the requirements built and tested at the top level, with the figures above |
| 1.1 | long-range zoom points to 600 m (`lrp_zoom`, ZOOM_CFG, CNT_ZOOM_GUARD, CNT_ZOOM_OUT, FINE_SHOTS and ZOOM_SHORT in the records, the mask block in DUMP mode); updates pushed into the bank FIFOs one cycle later in every point; the reset registered at the port and once per unit, so the logic sees it two cycles late, and the handshake outputs gated by registers instead of by `i_rst_n`; `o_bready` high from cycle 0; a ring flush that waits for held histogram data and writes in flight after a halt |
| 1.2 | coincidence filtering (`lrp_coinc`, COINC_CFG, CNT_COINC_DROP, COINC_DROP and the support and pass bits of TIME in the records); every candidate over the threshold, up to eight, measured and calibrated with its rank, and the ECHOES cut made after the filter; ID 0x4C520102; records of a point complete about 150 cycles later in every point, because a channel held by the filter keeps a record credit; the whole-design netlist meets the clock after timing fixes in `lrp_cal`, `lrp_interp`, `lrp_peak`, `lrp_pileup`, `lrp_bg`, `lrp_merge` and `lrp_seq`; `lrp_ingress`, `lrp_regs` and `lrp_interp` split into modules of their own; a snapshot of the coefficients takes 159 cycles from the point start instead of 158, and a factory run ends 4 cycles later |
| 1.3 | shot coding (`lrp_code`, the code port, CODE_CFG) and the local threshold (DET_CFG.LOCAL, CNT_LOCAL_REJECT); `lrp_bg` keeps the block sums of each channel and serves one root per candidate, `lrp_peak` carries each candidate's block, and `lrp_peak_post` ranks the candidates among those that pass; ID 0x4C520103; a channel with LOCAL set leaves its lane 33 cycles later; a fourth group of port enables for the code port; the proof of the code unit in `make formal` and the check of the generated tables in `make lint` |
| 1.3.1 | the shot code takes every delay once in each epoch of 2^SPAN tags, d(T) = π_n(π_n(x) xor a) xor b with π_1 to π_8 generated from LFSRs and a and b from π_8(π_8(e) xor SEED), at the same port latency; the local level is the largest local sum of the entry's own block and the blocks beside it, where a block with at least 16 valid bins counts, its sum scaled to 64 bins, formed in `lrp_bg` and selected per entry in request order in `lrp_peak_post` instead of eight parallel copies; ID 0x4C520131; the interference tests split into eight parts by light, shot count and interferer; one job pool across the stages of `make ci` |
| 1.5 | ECC with scrubbing: a Hsiao SECDED code (25, 21 and 32 data bits, check matrices from the generator `rtl/gen/lrp_ecc_gen.py`, checked in `make lint`) on all 98 SRAM macros behind the new wrapper `lrp_ram_ecc`, whose read latency is three cycles; the update pipeline one stage longer with forwarding over five updates, marks per buffer and channel, the histogram scrubber while disarmed, the table clear after reset (the table reads as zeros until the first load) and the table scrubber; HIST_ECC and CAL_ECC in byte 7 of the records, bit 31 of a dump word; a marked reference channel without a time, all-channel ECC points kept out of the drift filter and the factory sums, a factory write left out on an uncorrectable read, marked channels as absent neighbours in the coincidence filter; TABLE descriptors held during the table clear; ECC_CFG, ECC_STATUS, ECC_COUNT_*, ECC_LOG, ECC_INJECT, interrupt causes ECC_CE and ECC_UE; ID 0x4C520150; a snapshot takes 160 cycles, records pass calibration one cycle later, TBL_DATA answers one cycle later, the pick ends two cycles later; the upset injector of the testbench and twelve ECC tests; the table scrub proof in `make formal`, and the histogram proof as a bounded check |
| 1.5.1 | an accepted write of DMA_BASE or DMA_SIZE drops the descriptor the DMA holds and any descriptor read under way, which is read again, so no descriptor of the old ring is taken up or written back into the new one (a strobe from `lrp_regs` to `lrp_dma`); the walk tables of `lrp_cal_coef` written and read at separate addresses, so that the whole-design netlist meets the clock; `make synth` fails on negative slack or a missed layout estimate; the test `ring_move_fetch`; no change at the ports or registers, so the ID stays 0x4C520150 |
| 1.4.1 | the side queue of `lrp_xyz` in three register-file macros behind the new wrapper `lrp_ram_2p` (a delay line instead of three flop FIFOs; 53,105 cells in layout instead of 94,911), with no change at the ports or registers, so the ID stays 0x4C520140; every random draw of the top-level testbench from a generator of its own component, so a seed gives one scene in both simulators and a change of design timing moves no other draw, and a scene digest in every top-level test; the scenes of `code_zoom` and `track_drift` made robust, and both back in coverage; known failures named by seed (`known:1,5`); 23 assertions over several cycles made right across a one-cycle reset, and one-cycle resets in `xyz_reset` and `reset_midtraffic`; `xyz_factory_code`; in `make ci` the top-level tests run once, under coverage, the testbench is built without coverage points, and the run gives its CPU time |
| 1.4 | the Cartesian transform (`lrp_xyz`, `lrp_cordic`, the port `i_scan_angle`, XYZ_CFG, ANGLE_STATUS, the ANGLE descriptor, long records of 128 bytes with NO_ANGLE in FLAGS bit 15, the dump behind 8 KB of records); α sampled at the marker before the first accumulating shot and at the close into the point context, the guard marker signalled by ingress; records pass the transform in 60 cycles in every point; a reset leaf for `lrp_xyz`; ID 0x4C520140; timing fixes in `lrp_zoom_pick` and `lrp_code` (register copies against fanout) after the larger design moved their paths; the counter assertion of `lrp_regs_count` made safe across a one-cycle reset |

## Known issues

The list is in `doc/known_issues.rst`.
