# Coreopsis-PSN

Version 1.0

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
- Per-core field offset and width within the payload frame, applied by epoch at a frame boundary on every node at once. Stale-epoch packets are dropped and flagged.
- A configuration packet that is lost or rejected, and the SYNC that ends a search after a header error, retire the layout of that source at the same beat on every node, so no DATA packet runs under a layout its source meant to replace. Software sees the loss in `ERR` and `EPOCH`.
- An 8-channel continuous-flow decompressor per core, with a 48-bit ring generator and a phase shifter driving 256 chains of 32 flops.
- An X-masking compactor to 8 outputs, with on-chip compare, a sticky per-core fail and a first-fail log of four entries with a fail count.
- A shift and capture sequencer with scan-enable settle cycles and a synchronized launch-on-capture handshake to the core's clock controller.
- Logic BIST per core, with the ring generator as a seeded PRPG, a 64-bit MISR and a signature compare, under an owner register that keeps stream tests and LBIST apart.
- In-system test of idle tiles through drain, isolation and restore handshakes, so tiles that keep running never see scan enable or a shift pulse. Every test request is granted or refused within a bound.
- Register access through an APB port and an IEEE 1149.1 TAP, with a C register header in `sw/`. Configuration can be staged in registers and launched into the stream at a packet boundary.
- Between 1 and 24 cores (`NumCores`), 16 by default.

The specification starts at [doc/index.rst](doc/index.rst). Open items and known weaknesses are listed in [doc/known_issues.rst](doc/known_issues.rst). The tools that run each step, and their versions, are listed in [tools/README.rst](tools/README.rst).

## Building and testing

The file list of the design is `rtl/cpn.f`, and the top module is `cpn_top`. The Python pattern tool needs the packages of `dv/pattern/requirements.txt` and Yosys.

`make test` is the test command. It builds each testbench once, runs every row of `dv/tests/regress.tsv` in parallel and ends with a line of the form `N passed, N failed`. A test that fails for a reason written in the known-issues list is reported apart and not counted as failed. `REGRESS_ARGS="--only top_smoke_c2 --jobs 2"` narrows a run.

CI calls `.ci/run`, which installs the packages it uses, builds the pattern sets and then runs the steps below. The regression builds every Verilator bench once, with coverage, and the payload-share and coverage steps reuse those builds and the regression's passed runs. On six cores or more, lint runs beside elaboration, the tests beside the proofs and the mutants, and the payload-share runs beside coverage. On fewer cores every step runs alone. Every test, proof and mutant row counts once, as do lint, elaboration and coverage, and the run ends with the combined `N passed, N failed`. The times below are from one run pinned to two cores (`taskset -c 0,1`) and one pinned to six cores of the same shared 8-core machine, both on a clean clone with an empty home folder. The six-core run is of the present tree. The two-core run is of the tree before the last mending of the mutant table and runner, where the mutant step reported `M013` to `M015` as lines gone, because a port added to the sequencer had moved them past what the runner could follow; the other steps are the same.

| Step | Make target | What it does | Time, 2 cores | Time, 6 cores | Result |
| --- | --- | --- | --- | --- | --- |
| Lint | `make lint` | Verilator `-Wall` and slang at 2, 16 and 24 cores, with the waivers of `rtl/lint/waivers.vlt` | 39 s | 37 s | passed |
| Elaboration | `make elab` | The elaboration check of synthesis at 2, 16 and 24 cores, which refuses latches, combinational loops, and undriven or multiply driven nets | 1 s | 1 s | passed |
| Tests | `make test` | The regression list: top level at 2, 16 and 24 cores, node, sequencer, APB and TAP benches, Verilator runs, formal harnesses in simulation, pattern tool and register header checks | 883 s | 489 s | 220 passed, 0 failed, none listed |
| Mutants | `make mutants` | The one-line faults of `dv/mutants/mutants.tsv` (deliberate test bugs), each on a copy of the RTL against its named test | 56 s | 83 s | 29 killed, `M029` waived and listed (see below) |
| Formal | `make formal` | The SymbiYosys proofs in `formal/`, one line each with its depth. A proof that fails, times out or ends undecided fails the step | 339 s | 349 s | 23 of 23 proofs |
| Payload share | `make payload-share` | The two 200-pattern payload-share runs at 16 tiles, in Verilator, with the shares printed | 126 s | 115 s | 2 passed, 0 failed |
| Coverage | `make coverage` | Verilator line and branch coverage of the RTL and the test plan's cover points. Fails below 90 %, on an exclusion without a reason, or on a cover point that is neither hit nor listed | 118 s | 77 s | 96.1 % of lines, 92.8 % of branches, 58 of 58 cover points hit |
| Whole run | `.ci/run` | All of the above | 1,648 s | 698 s | 278 passed, 0 failed |

These targets run outside CI:

| Make target | What it does |
| --- | --- |
| `make synth` | Synthesis at 16 and 24 cores against `syn/cpn_top.sdc`, with the timing of the mapped netlist |
| `make pnr` | Synthesis and layout of the top at 2 cores on ASAP7 with the OpenROAD flow and `pnr/config.mk`, the sign-off check of the routed layout at the slow and fast corners, equivalence of the routed netlist with the RTL, and `make gls` |
| `make gls` | The gate-level runs on the synthesized 2-core netlist: one top-level test, and the reset check from an unknown state |
| `make encode-rate` | The pattern tool's encoding rate for 1,000 random cubes of 150 care bits, with every miss printed |
| `make pattern-coverage` | Stuck-at coverage of a 20-pattern compare set on the capture netlist |
| `make model` | The Murphi protocol models (needs the Debian package rumur) |
| `make ring-table-check` | Compares the committed ring table package with its generator (also a row of the regression list) |

## Results

Every figure of the requirements is listed below with the make target that measures it. Where no target measures a figure, the row says so and why.

| Requirement | Target | Measured | Make target |
| --- | --- | --- | --- |
| Cores on the bus | up to 24 | lint, elaboration and synthesis at 24 cores pass, and the smoke test runs at 24 cores in the simulator. The other tests run at 2 and 16 cores | `make lint`, `make elab`, `make synth`, `make test` (`top_smoke_c24`) |
| Bus width | 32 bits, set at run time to 8, 16 or 32 | every egress word at each width matches the model | `make test` (`stream_widths`, `compare_widths`) |
| Decompressor | 8 channels, 48-bit ring, 256 chains of 32 flops, 6 init cycles a pattern | every chain at every capture matches the model | `make test` |
| Compactor | XOR to 8 outputs, per-chain X masks, sticky per-core fail in compare mode | every response word and the fail flag match the model | `make test` (`compare_widths`, `xheavy_compare`) |
| Logic BIST | 64-bit MISR, signature of the pattern tool | signatures equal the pattern tool's | `make test` (`lbist_signature`) |
| Payload share, 16 tiles, compare mode, 200 patterns, capture stalls up to 16 cycles a pattern excluded | at least 97 % | 98.819 % with mask reload and 98.818 % without, 0 stall cycles | `make payload-share` |
| First frame of a new layout after the last frame of the old one, 16 tiles, at 8, 16 and 32 bits | within 32 cycles, no misaligned bit | 9, 5 and 3 cycles, every egress word checked | `make test` (`reconfig_gap`) |
| Random cubes with 150 care bits that encode | at least 95 %, misses printed | 994 of 1,000 (seed 1) | `make encode-rate` |
| Responses and signatures | match the model and kyupy for every pattern | pass over the played pattern files (stream 6, compare 6, X-heavy compare 4, stream without mask reload 4) and 4 LBIST runs. The 200-pattern payload-share runs are checked against the model only | `make test` (`pattern_sets`, `lbist_signature`) |
| Stimulus bits | each in exactly one chain position of its core, in order, no response bit lost or duplicated | every chain position and response word checked against the model; the node proofs are bounded (depths 15 and 17) | `make test`, `make formal` |
| Layout changes | on all nodes at the same frame | every field bit of every frame checked | `make test` (`disagree_fault` and every stream test) |
| Isolation and running tiles | isolation never drops with scan enable high, a running tile sees no scan enable or shift | port assertions in every top-level test, none fails | `make test` (`width_change_excluded`, `lbist_mixed_c16`) |
| Stale-epoch packets | dropped and flagged, never shifted | dropped and flagged as the model expects | `make test` (`stale_config`, `stale_config_16`) |
| Corner cases of the requirements | one test each | each passes | `make test` (`width_change_excluded`, `split_fields`, `reset_bus_capture` with both sweeps, `stale_config`, `xheavy_compare`) |
| Resets | each alone, in mid-traffic, and an access in the first cycle after each | pass, with bus and tile-control resets in every tile-control step | `make test`, `make coverage` |
| RTL size | 6,000 to 10,000 lines | 8,362 lines under `rtl/`, counted with `wc -l` because no target counts lines | none |
| Lint | Verilator `-Wall` and slang clean on each build, every waiver with a reason | clean at 2, 16 and 24 cores | `make lint` |
| Elaboration | no unintended latch, loop, undriven or multiply driven net | clean at 2, 16 and 24 cores | `make elab` |
| Line coverage of the RTL | at least 90 % | 96.1 % | `make coverage` |
| Branch coverage of the RTL | at least 90 % | 92.8 % | `make coverage` |
| Cover points of the test plan | every one hit | 58 of 58 | `make coverage` |
| Formal proofs | every proof passes, a bounded one with its depth | 23 of 23 tasks: 13 full, 4 bounded (depths 15, 17, 32 and 72), 6 cover | `make formal` |
| Mutants | 30 one-line faults, each killed or proved equivalent, at most two waived | 29 killed, none proved equivalent, 1 waived (`M029`) | `make mutants` |
| Mutant lines in control logic | half of the 30 | 20 control and 10 datapath rows by the draw script's classes, counted in the table, not by a target. Not half, and listed in the known issues | none |
| Protocol models | each within 5 minutes, no error | epoch model 93 s and tile-control model under 1 s, no error, each of the 26 faulty variants caught | `make model` |
| CI run | about 30 minutes | 698 s pinned to 6 cores and 1,648 s pinned to 2 cores of a shared 8-core machine | `.ci/run` |
| Synthesis at 16 cores, ASAP7 slow corner, 400 MHz | no negative slack | 268,680 cells, worst setup slack +151.9 ps | `make synth` |
| Synthesis at 24 cores, same corner and clock | no negative slack | 393,373 cells, worst setup slack +165.5 ps | `make synth` |
| Cells in one layout | at most 40,000 | 38,343 after synthesis at 2 cores (46,777 logic cells after layout) | `make pnr` |
| Routing of the 2-core layout | every net routed, no router DRC violation | 47,499 nets, 0 unrouted, 0 violations | `make pnr` |
| Slack of the 2-core layout at 400 MHz, slow (WC) and fast (BC) corner | no negative setup or hold slack | setup +1,193.6 and +1,578.2 ps, hold +52.5 and +20.8 ps | `make pnr` |
| Port delays | a minimum and a maximum on every port | set on every port but the clocks in `syn/cpn_top.sdc`; 1,190 ports start or end a timed path at both delays, and 12 are untimed on purpose (see the Layout section) | `make pnr` |
| Routed 2-core netlist against the RTL | equivalent | equivalent | `make pnr` |
| Synthesized 2-core netlist, one top-level test (`pattern_sets`) | passes | passes, 646 egress words and 457 shifts checked | `make gls` |
| Control outputs of the synthesized netlist after reset from an unknown state | all known | all known on 200 edges | `make gls` |

One layout is limited to 40,000 cells, and the 16 and 24-core tops are far past it. `make pnr` therefore lays out the whole top at 2 cores, the largest size under the limit, rather than unit by unit. Every unit is in that layout. Layout, hold, the fast corner, reset timing and equivalence are measured at that size only (see the Layout section of the specification). The 16 and 24-core tops are timed by synthesis alone, before placement and with reset pins not timed.

These were not run: layout at 16 and 24 cores, tests at 24 cores other than the smoke test, gate-level simulation with cell delays or of the routed netlist, a design rule check other than the router's, an LVS, and the typical corner. The equivalence check does not look at glitches on clocks and resets or at the crossings between the clocks.
