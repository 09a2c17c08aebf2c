# Lahnstein-LRP

Lahnstein-LRP is the digital half of an automotive lidar receiver. It takes TDC timestamps from 64 receive
channels and two internal reference channels on four event lanes, histograms them per point, finds up to four
echoes per channel, calibrates them over temperature and writes 64-byte records to memory over AXI4. It runs on
one 533 MHz clock on ASAP7 with the platform's SRAM macros. The specification is `doc/interface.rst`.

This is release 1.0 with the changes listed under Change history. Every feature of the requirements is built and tested at the top level. The
known-issues list gives the targets it misses, among them the whole-design netlist timing and a whole-design
layout, and the sign-off steps that were not run.

```
 4 event lanes --+                     +-- 8 receive banks -- 8 processing lanes -- merge -- interp -- cal -- dma -- AXI4
 shot markers ---+-- lrp_ingress ------+     (lrp_hist)       pileup, bg, peak                         ^
 temperature ----+    bank FIFOs       +-- 2 reference banks -- lrp_ref -------------- reference time --+
                                                                        lrp_regs, lrp_health -- APB4, irq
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
make lint test elab coverage formal mutants
```

`make test TEST=name SEED=n` runs one test. `make synth` synthesizes the whole design at the slow corner, and
`make pnr` lays out the design unit by unit on ASAP7 with OpenROAD-flow-scripts, checks each layout and proves
each routed netlist equal to its RTL (`pnr/README.rst`). The synthesized netlist has its own checks:
`make equiv-synth` (equivalence with the RTL), `make gls` (first_call on the netlist) and `make gls-reset`
(control outputs after a reset from unknown values). None of these is part of CI. `make help` lists the targets.
The simulator, synthesis, router and equivalence tools are named only in `tools/` (see `tools/README.rst`);
lint, coverage and proofs use Verilator, slang and SymbiYosys. The accuracy tests need
Python 3 with NumPy.

## Features

All eleven units are built and wired into `lrp_top`, and top-level tests run every one of them.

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
- A C register header, `sw/lrp_regs.h`.

## Measured results

Each figure names the make target that measured it, at seed 1 unless another seed is named. The targets are the
requirements' figures. Every test of `dv/tests.txt` also passes at seeds 2 to 10 (`make test SEED=n`).

| item | figure | target | measured by |
|---|---|---|---|
| throughput, four events per cycle over all channels | ready on 99.998% of cycles, no event lost | 99.5% | `make test TEST=throughput` |
| record latency at 32 shots and four echoes | 15.96 us from the last shot's marker | 25 us | `make test TEST=latency` |
| echo time against the double-precision model | 100% of 1,358 MULTI_EVENT and 1,737 COATES echoes within 1/4 LSB | 99.9% | `make test TEST=accuracy` |
| Coates arithmetic of the specification (integer model) against the double-precision value | worst 0.131 of the bound (0.5% or half a count) | 0.5% or half a count | `make test TEST=accuracy` |
| Coates-corrected counts at the lane outputs against the double-precision value of the same raw histogram | all 292,645 corrected bins of six bright-sun points within the bound (29,807 with h > 0), worst 0.081 of it (fine count 0.022) | 0.5% or half a count | `make test TEST=coates_bins` |
| calibration bias after factory calibration | worst channel mean 16.7 ps over 50 temperatures | 30 ps | `make test TEST=cal_accuracy` |
| calibration bias with drift tracking over a temperature sweep in random order | worst channel mean 13.9 ps over 50 temperatures and 150 points at seed 1 (14.6 ps at seed 11) | 30 ps | `make test TEST=cal_temp_sweep SEED=n` |
| line and branch coverage of `rtl/`, top-level tests | 99.2% of lines, 97.4% of branches, 32 of 33 cover points (every receive channel stuck at once is not reached, listed) | 90% and every point | `make coverage` |
| whole design at the slow corner, 1.876 ns | 589,907 cells, 167,818 registers; met by the layout estimate (+12 ps), netlist slack -121.0 ps | no negative slack | `make synth` |
| synthesized netlist against the RTL | equivalent, whole design in one proof (26 minutes on two threads) | equivalent | `make equiv-synth` |
| first_call on the synthesized netlist, from unknown values | passes: 4 points, 256 records, 13,832 checks, 183,093 cycles in 26 minutes on one thread | passes | `make gls` |
| control outputs after a reset from unknown values | all ten known in each of 3,000 cycles after reset, on the netlist and on the RTL | known in every cycle | `make gls-reset`, `make test TEST=reset_x` |
| proof of the update pipeline, two banks of 16 bins fed through the merge | holds without a bound (k-induction over 6 cycles), 12 of 12 cover points reached | no lost or duplicated increment | `make formal` |
| planted faults | 25 killed, 3 equivalent, 2 waived of 30 | each caught or proved equivalent, at most two waived | `make mutants` |
| layout of thirteen units, 1.876 ns at the slow (WC) and fast (BC) corners | 13 of 13 routed, every net routed, no router violation; worst setup slack +146.2 ps (`lrp_cal`, WC), worst hold slack +11.4 ps (`lrp_pileup`, BC) | no negative slack, no violation | `make pnr` |
| routed netlists against their RTL | 13 of 13 proved equal, 6 with unknown RTL values taken as don't-care | each proved | `make pnr` |
| whole-design layout | not finished: stopped by the out-of-memory killer after the clock tree, with setup slack -94.7 ps at `o_rready` before routing | routed, no negative slack | `make pnr PNR_UNITS=lrp_top` |

The known-issues list says what these figures do not cover.

### Layout of the units

Each unit is laid out alone on ASAP7 at 40% core utilization and checked at 1.876 ns (`make pnr`, described in
`pnr/README.rst`). Slacks are the worst of each corner in picoseconds. Cells exclude fill and tap cells, and the
area includes the macros. The rows of `lrp_dma` and `lrp_reset` were run after the reset and ring flush changes.
The other units have the same netlists as in their last run, because their logic did not change.

| unit | cells | macros | area (um2) | utilization (%) | setup WC | hold WC | setup BC | hold BC | router violations | routed nets | equivalence |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `lrp_pileup` | 6,027 | 0 | 1,143.4 | 42.8 | 404.0 | 35.7 | 1,169.4 | 11.4 | 0 | 6,637 of 6,637 | proved |
| `lrp_bg` | 2,386 | 0 | 370.0 | 44.2 | 626.8 | 22.8 | 1,267.1 | 19.0 | 0 | 2,740 of 2,740 | proved |
| `lrp_peak` | 35,067 | 0 | 4,975.0 | 43.3 | 408.2 | 53.6 | 814.7 | 22.1 | 0 | 36,604 of 36,604 | proved, x as don't-care |
| `lrp_hist_bank` | 13,245 | 8 | 28,853.9 | 40.6 | 396.7 | 46.2 | 994.8 | 18.0 | 0 | 13,692 of 13,692 | proved, x as don't-care |
| `lrp_cal` | 66,697 | 10 | 19,475.4 | 41.5 | 146.2 | 33.0 | 917.2 | 15.7 | 0 | 69,362 of 69,362 | proved, x as don't-care |
| `lrp_dma` | 29,864 | 8 | 7,019.5 | 44.1 | 377.7 | 63.4 | 973.1 | 25.4 | 0 | 30,912 of 30,912 | proved, unique case as don't-care |
| `lrp_ingress` | 7,908 | 0 | 1,075.7 | 48.1 | 689.3 | 29.3 | 1,122.4 | 19.6 | 0 | 8,291 of 8,291 | proved |
| `lrp_regs` | 10,470 | 0 | 1,323.0 | 47.1 | 664.7 | 40.4 | 955.5 | 20.8 | 0 | 10,905 of 10,905 | proved, x as don't-care |
| `lrp_merge` | 21,425 | 0 | 2,747.0 | 50.0 | 911.2 | 29.6 | 1,295.5 | 17.4 | 0 | 24,441 of 24,441 | proved, x as don't-care |
| `lrp_interp` | 38,232 | 0 | 7,142.9 | 42.8 | 266.5 | 35.0 | 1,082.7 | 12.0 | 0 | 42,327 of 42,327 | proved |
| `lrp_ref` | 9,928 | 0 | 1,697.9 | 43.2 | 680.8 | 41.4 | 1,184.1 | 15.2 | 0 | 10,826 of 10,826 | proved |
| `lrp_health` | 13,261 | 0 | 1,762.5 | 43.3 | 851.3 | 37.2 | 987.2 | 20.8 | 0 | 13,833 of 13,833 | proved |
| `lrp_reset` | 113 | 0 | 15.5 | 52.0 | 1,326.7 | 43.1 | 1,416.7 | 36.2 | 0 | 115 of 115 | proved |

## Change history

| release | changes |
|---|---|
| 1.0 | every feature of the requirements built and tested at the top level, with the figures above |
| after 1.0 | the reset is registered at the port and once per unit, so the logic sees it two cycles late, and the handshake outputs are gated by registers instead of by `i_rst_n` |

## Known issues

The list is in `doc/known_issues.rst`.
