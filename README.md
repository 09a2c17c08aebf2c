# Lahnstein-LRP

Lahnstein-LRP is the digital half of an automotive lidar receiver. It takes TDC timestamps from 64 receive
channels and two internal reference channels on four event lanes, histograms them per point, finds up to four
echoes per channel, calibrates them over temperature and writes 64-byte records to memory over AXI4. It runs on
one 533 MHz clock on ASAP7 with the platform's SRAM macros. The specification is `doc/interface.rst`.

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
each routed netlist equal to its RTL (`pnr/README.rst`). Neither is part of CI. `make help` lists the targets.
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
  an 8-tap matched filter, top-eight candidate capture with merge, and up to four echoes per channel.
- Background-corrected centroid, signal count and width; reference time with lone-channel alignment and REF_LOST.
- Calibration: active and shadow tables swapped at point start, a coefficient snapshot per point, temperature
  interpolation with clamping, gain as a deviation, amplitude walk, drift tracking and factory calibration.
- AXI4 DMA with a descriptor ring, 64-byte records, histogram dump, table loads, whole-point drop, error halt and
  ring flush.
- APB4 registers, a point sequencer with four contexts, interrupts and a health monitor.
- A C register header, `sw/lrp_regs.h`.

## Measured results

Each figure names the make target that measured it, at seed 1. The targets are the requirements' figures.

| item | figure | target | measured by |
|---|---|---|---|
| throughput, four events per cycle over all channels | ready on 99.998% of cycles, no event lost | 99.5% | `make test TEST=throughput` |
| record latency at 32 shots and four echoes | 15.96 us from the last shot's marker | 25 us | `make test TEST=latency` |
| echo time against the double-precision model | 100% of 1,358 MULTI_EVENT and 1,737 COATES echoes within 1/4 LSB | 99.9% | `make test TEST=accuracy` |
| Coates-corrected counts against the double-precision value | worst 0.131 of the bound (0.5% or half a count), bit-exact model of the specification | 0.5% or half a count | `make test TEST=accuracy` |
| calibration bias after factory calibration | worst channel mean 16.7 ps over 50 temperatures | 30 ps | `make test TEST=cal_accuracy` |
| line and branch coverage of `rtl/`, top-level tests | 99.0% of lines, 96.9% of branches, 25 of 25 cover points | 90% and every point | `make coverage` |
| whole design at the slow corner, 1.876 ns | 558,975 cells, 166,800 registers; met by the layout estimate (+6 ps), netlist slack -88.6 ps | no negative slack | `make synth` |
| bounded proof of the update pipeline | passes at depths 20 and 15 | no lost or duplicated increment | `make formal` |
| planted faults | 26 killed, 2 equivalent, 1 waived of 29 | each caught or proved equivalent, at most two waived | `make mutants` |

The known-issues list says what these figures do not cover.

## Known issues

The list is in `doc/known_issues.rst`.
