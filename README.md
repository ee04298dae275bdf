# Coreopsis-PSN

Coreopsis-PSN is a packetized scan network for a chip of up to 24 cores. One 32-bit test stream enters the bus port, passes one network node per core in a fixed ring order, and leaves through the bus port again. A configuration packet gives every active core a bit offset and a field width within a repeating payload frame, so the fields are packed densely whatever cores take part. Behind each node a core slice expands the core's compressed stimulus into 256 scan chains and compacts the responses, and a tile controller isolates the tile before any scan activity and restores it afterward.

```
              +----------------------------------------------------------------+
 stream in -->| ingress -> node 0 -> node 1 -> ... -> node N-1 -> egress        |--> stream out
 (8/16/32)    |              |         |                  |                    |    (8/16/32)
              |         core slice 0   core slice 1  ...  core slice N-1       |
              |         decompressor, compactor, sequencer, diagnosis          |
              |              |         |                  |                    |
              |         tile ctl 0     tile ctl 1    ...  tile ctl N-1 <-------+--> tile scan,
              |                                                                |    OCC, fabric
              |         registers <--- APB (pclk_i)      TAP (tck_i)           |    and power
              +----------------------------------------------------------------+
```

## Features

- Run-time bus width of 8, 16 or 32 bits, with a CRC over every frame, a check code on every header, SYNC search after every lane transfer, and error flags and counters.
- Per-core field offset and width within the payload frame, applied by epoch at a frame boundary on every node at once, with stale-epoch packets dropped and flagged.
- A configuration packet that is lost or rejected, and the SYNC that ends a search after a header error, retire the layout of that source at the same beat on every node, so no DATA packet runs under a layout its source meant to replace. Software sees the loss in `ERR` and `EPOCH`.
- An 8-channel continuous-flow decompressor per core, with a 48-bit ring generator and a phase shifter driving 256 chains of 32 flops.
- An X-masking compactor to 8 outputs, with on-chip compare, a sticky per-core fail and a first-fail log of four entries with a fail count.
- A shift and capture sequencer with scan-enable settle cycles and a synchronized launch-on-capture handshake to the core's clock controller.
- Logic BIST per core, with the ring generator as a seeded PRPG, a 64-bit MISR and a signature compare, under an owner register that keeps stream tests and LBIST apart.
- In-system test of idle tiles through drain, isolation and restore handshakes, so tiles that keep running never see scan enable or a shift pulse. Every test request is granted or refused within a bound, and a test that loses its isolation, permit or capture ends with an error and the fail flag.
- Register access through an APB port and an IEEE 1149.1 TAP, with a C register header in `sw/`.
- Configuration staged in registers and launched by software, inserted into the stream at a packet boundary and refused while a layout from the stream is pending.
- Between 1 and 24 cores (`NumCores`), 16 by default.

Open items and known weaknesses are listed in [doc/known_issues.rst](doc/known_issues.rst). The specification starts at [doc/index.rst](doc/index.rst).

## How to run

`make test` is the test command. It runs the regression list `dv/tests/regress.tsv` and ends with a line of the form `N passed, N failed`. Tests that fail for a reason written in the known-issues list are reported apart and not counted as failed.

CI runs `.ci/run`, which installs what it uses and runs `make lint`, `make elab`, `make test`, `make payload-share`, `make coverage`, `make formal` and `make mutants`, and ends with the combined `N passed, N failed`. `make pnr`, `make gls`, `make synth` and `make model` run outside CI.

| Command | What it does |
| --- | --- |
| `make test` | Builds each testbench once, runs every test of the list in parallel and prints the summary |
| `make lint` | Verilator `-Wall` and slang on the whole design at 2, 16 and 24 cores, with the waivers of `rtl/lint/waivers.vlt` |
| `make elab` | The elaboration check of synthesis at 2, 16 and 24 cores, which refuses latches, combinational loops, and undriven or multiply driven nets |
| `make encode-rate` | The pattern tool's encoding rate for random cubes |
| `make ring-table-check` | Compares the committed ring table package with its generator |
| `make mutants` | Runs the one-line faults of `dv/mutants/mutants.tsv` for the units listed in `dv/mutants/units_ready.txt` |
| `make synth` | Synthesis at 16 and 24 cores against the constraints in `syn/` |
| `make pnr` | Synthesis and layout of the top at 2 cores on ASAP7 with the OpenROAD flow and `pnr/config.mk`, the sign-off check of the routed layout at the slow and fast corners, equivalence of the routed netlist with the RTL, and `make gls` (not run in CI, see [doc/layout.rst](doc/layout.rst)) |
| `make gls` | The gate-level runs on the synthesized 2-core netlist: one top-level test and the reset check from an unknown state (not run in CI) |
| `make payload-share` | The 200-pattern payload-share runs at 16 tiles, in Verilator, with the measured shares printed |
| `make pattern-coverage` | Stuck-at coverage of a compare pattern set |
| `make coverage` | Verilator line and branch coverage of the RTL and the test plan's cover points, over the top level at 2 and 16 cores and the node, APB and TAP benches; fails below 90 % or on a cover point that is neither hit nor listed |
| `make formal` | The SymbiYosys proofs in `formal/`, one line each with its depth; fails on a proof that fails, times out or ends undecided |
| `make model` | The Murphi protocol models (needs the Debian package rumur, not run in CI) |

The Python pattern tool needs the packages of `dv/pattern/requirements.txt`. The file list of the design is `rtl/cpn.f`.

## Results

Each figure below was measured on this tree by the make target named with it.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Regression (top level at 2 and 16 cores, node, APB, TAP, Verilator runs, formal harnesses in simulation, pattern tool and register header checks) | every test passes | 169 passed, 0 failed, and the listed `vl_tap_tie_order` reported apart | `make test` |
| Random cubes with 150 care bits that encode (1,000 cubes, seed 1) | at least 95 % | 994 of 1,000 (99.4 %), misses printed | `make encode-rate` |
| Payload share of ingress cycles, 16 tiles, compare mode, 20 patterns, mask reload on and off, in Verilator | at least 97 % | 98.816 % and 98.813 %, no capture stall | `make test` (`payload_share`, `payload_share_noreload`) |
| Largest gap from the last frame of a layout to the first frame of the next, 16 tiles, at 8, 16 and 32-bit width | at most 32 cycles, no misaligned bit | 9, 5 and 3 cycles, every bit checked | `make test` (`reconfig_gap`) |
| Widest legal fields through 16 nodes in steady state | one word per cycle | no cycle lost over 6,652 words | `make test` (`full_rate_widest`) |
| Payload share over the 200-pattern set of the requirement, 16 tiles, compare mode, mask reload on and off, in Verilator | at least 97 % | 98.819 % and 98.818 %, no capture stall | `make payload-share` |
| Stuck-at coverage of a 20-pattern compare set on the capture netlist | none set | 94.45 % | `make pattern-coverage` |
| Formal proofs (FIFO, skid buffer, owner arbiter, handshake, tile controller with the sequencer, gearbox, egress lanes, node stages, whole node and stage B progress) | every proof passes, a bounded one with its depth | 23 of 23 tasks passed: 13 full proofs, 4 bounded (depths 15, 17, 32 and 72) and 6 cover tasks | `make formal` |
| Mutants, 30 one-line faults drawn across the units (deliberate test bugs, each on a copy) | every row killed, at most two waived | 28 killed (`M031`, drawn when the line of `M019` was removed, run alone), `M014` and `M029` waived with their reasons | `make mutants` |
| Line and branch coverage of the RTL, merged over the top level at 2 and 16 cores and the node, APB and TAP benches, in Verilator | at least 90 % each | 96.0 % of lines, 92.0 % of branches | `make coverage` |
| Cover points of the test plan | every one hit | 44 of 58 hit, the other 14 listed in the known-issues list | `make coverage` |
| The whole CI run (lint, elaboration, tests, payload share, coverage, formal, mutants) on 8 cores | about 30 minutes | 1,905 s, 227 passed, 0 failed | `bash .ci/run` |
| Synthesis at 16 cores, ASAP7 slow corner, 400 MHz (before layout) | no negative slack | 268,644 cells, worst setup slack +89.3 ps | `make synth` |
| Synthesis at 24 cores, same corner and clock | no negative slack | 394,055 cells, worst setup slack +90.5 ps | `make synth` |
| Layout of the top at 2 cores, ASAP7 (38,363 cells after synthesis, 47,425 after layout without fill and tap cells) | every net routed, no router DRC violation | 48,147 signal nets, 0 unrouted, 0 router DRC violations | `make pnr` |
| Setup and hold slack of the routed 2-core layout at 400 MHz, slow (WC) and fast (BC) corner, reset pins timed | no negative slack | setup +1,124.2 ps (WC) and +1,554.9 ps (BC), hold +55.3 ps (WC) and +22.4 ps (BC) | `make pnr` |
| Routed 2-core netlist against the RTL | equivalent | equivalent (crossings between the clocks and glitches are not checked by the equivalence checker) | `make pnr` |
| Top-level test `pattern_sets` (stream and compare, 6 patterns each) on the synthesized 2-core netlist with the kit's cell models, four-state, no cell delays | passes | passes, 646 egress words and 457 shifts checked | `make gls` |
| Control outputs of the synthesized 2-core netlist after reset from an unknown state (scan enable, shift, four tile requests, `in_ready_o`, `out_valid_o`, `pready_o`, `pslverr_o`, `irq_o`, `tdo_o`) | all known | all known, and all but `in_ready_o` and `tdo_o` low, on 200 edges after reset | `make gls` |

The regression runs the payload-share tests over 20 patterns and `make payload-share` runs the full 200-pattern set, both in Verilator, where each 200-pattern run takes two to three minutes. Synthesis timing is the synthesis tool's own, before placement, with reset pins not timed. The 16 and 24-core tops are over the 40,000-cell limit of one layout, so `make pnr` lays out the whole top at 2 cores (38,363 cells, the largest size under the limit, with 3 cores at about 53,000) rather than unit by unit, and layout, hold and the fast corner are measured at that size only (see [doc/layout.rst](doc/layout.rst)).

See tools/ for the tools that run each step.
