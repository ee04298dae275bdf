# Coreopsis-PSN

Version 1.1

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
- In-system test of idle tiles through drain, isolation and restore handshakes, so tiles that keep running never see scan enable or a shift pulse. Every test request is granted or refused within a bound. The drain, isolation, tile-reset and OCC timeouts are registers with a shared scale (up to 524,280 cycles, 1.3 ms at 400 MHz), and the core status shows the tile controller's phase (idle, in a test, restoring), a stray acknowledge and a refused capture apart from the restore timeout.
- Register access through an APB port and an IEEE 1149.1 TAP, with a C register header in `sw/`. Configuration can be staged in registers and launched into the stream at a packet boundary.
- Between 1 and 24 cores (`NumCores`), 16 by default.

## Field test scheduler

The field test scheduler, `cpn_sched_top`, is a companion block of its own. It runs the network's tests on idle tiles in the field, without a tester. It keeps a test period for every tile, picks a tile that is due and idle, reads the tile's test program from flash over AXI4, streams the program's stored packets into the network's ingress while it rewrites their epochs and node numbers, and checks the tile's result through an APB master on the network's registers. It shares only the packet format and the common units (FIFO, skid buffer, synchronizers, CRC-32) with the network.

```
              +------------------------------------------------------------+
 APB slave -->| registers: program, period, enable, results, log, irq      |--> irq_o
              |     |                                                      |
 tile_idle -->| scheduler: tick, countdowns, due, overdue, round-robin pick |
              |     |                                                      |
              | command unit: STREAM WRITE CHECK POLL WAIT END ------------+--> APB master
              |     |              |                                       |    (network registers)
 AXI4 read <--+ read DMA -----> rewriter: check, rewrite epochs and nodes,  +--> stream out
 (flash)      | (bursts, FIFO)    recompute check codes and CRC, filler    |    (network ingress)
              |                  return checker: frame, check, count <-----+--- stream in
              +------------------------------------------------------------+    (network egress)
```

- Per-tile program address, period and enable, a prescaled tick, a due flag and a grace time per tile, overdue flags and count, software run-now, and a round-robin pick of one due, idle tile that is not held off.
- Test programs of six commands (`STREAM`, `WRITE`, `CHECK`, `POLL`, `WAIT`, `END`) with tile-relative register addresses, and a verdict per check (FAIL or NOT RUN), so one program serves every identical tile.
- Every run starts and every run that ends in error ends with a SYNC word, a CONFIG packet with no records and an empty DATA packet, so whatever the network held before, the tile joins with a fresh layout.
- A rewriter that checks every stored check code and CRC as the words pass, gives each CONFIG a fresh epoch after the network's active and pending ones, maps DATA epochs, retargets record node numbers or rejects a record for another tile, never passes a bad stored CRC as a good one, and completes a packet cut by an error with zero words and inverted CRCs.
- A read DMA with INCR bursts of up to 16 beats, four bursts outstanding, 32 or 64-bit data, no burst across 4 KB and RREADY always high, and a return checker that frames the network's egress stream and counts the packets that come back, from the run's own marker on (a run number in the reset sequence), so late words of an earlier run are not counted.
- Per-tile results (PASS, FAIL, NOT RUN, ERROR) with an error code, six counters, a log of the first four entries with a count, an interrupt for failures, tests that could not run, errors and overdue tiles, and a hold-off of a tile whose run ended in error.
- Between 1 and 24 tiles (`NumTiles`), 16 by default. Registers in `sw/cpn_sched_regs.h`.

The specification starts at [doc/index.rst](doc/index.rst), and the scheduler's at [doc/sched_interface.rst](doc/sched_interface.rst). Open items and known weaknesses are listed in [doc/known_issues.rst](doc/known_issues.rst). The tools that run each step, and their versions, are listed in [tools/README.rst](tools/README.rst).

## Building and testing

The file list of the network is `rtl/cpn.f`, and its top module is `cpn_top`. The file list of the field test scheduler is `rtl/sched/cpn_sched.f`, and its top module is `cpn_sched_top`. The Python pattern tool needs the packages of `dv/pattern/requirements.txt` and Yosys.

`make test` is the test command. It builds each testbench once, runs every row of `dv/tests/regress.tsv` in parallel and ends with a line of the form `N passed, N failed`. A test that fails for a reason written in the known-issues list is reported apart and not counted as failed. `REGRESS_ARGS="--only top_smoke_c2 --jobs 2"` narrows a run.

CI calls `.ci/run`, which installs the packages it uses, builds the pattern sets and the scheduler's flash images, and then runs the steps below for both blocks. The regression builds every Verilator bench once, with coverage, and the payload-share and coverage steps reuse those builds and the regression's passed runs. On six cores or more, lint runs beside elaboration, the tests beside the proofs and the mutants, and the payload-share runs beside coverage. On fewer cores every step runs alone. Every test, proof and mutant row counts once, as do lint, elaboration and coverage, and the run ends with the combined `N passed, N failed`. The times below are from runs on a clean clone with an empty home folder on an 8-core machine. The eight-core run is of the present tree, with no other heavy work beside it. The two-core run, pinned to two cores (`taskset -c 0,1`) while other work used the rest, is of the tree before the last testbench change, which moved the CONFIG packer of the top-level testbench into two shared functions and left every packet as it was.

| Step | Make target | What it does | Time, 2 cores | Time, 8 cores | Result |
| --- | --- | --- | --- | --- | --- |
| Lint | `make lint` | Verilator `-Wall` and slang on the network at 2, 16 and 24 cores and on the scheduler at 4, 16 and 24 tiles, with the waivers of `rtl/lint/waivers.vlt` | 26 s | 21 s | passed |
| Elaboration | `make elab` | The elaboration check of synthesis at the same sizes, which refuses latches, combinational loops, and undriven or multiply driven nets | 1 s | 0 s | passed |
| Tests | `make test` | The regression list: the network's top level at 2, 4, 16 and 24 cores, its node, sequencer, APB and TAP benches, the scheduler's standalone bench at 4, 16 and 24 tiles, its DMA, return checker and rewriter benches, the integration bench with the network at 4 tiles, Verilator runs, formal harnesses in simulation, pattern tool, flash image and register header checks | 782 s | 457 s | 507 passed, 0 failed, none listed |
| Mutants | `make mutants` | The one-line faults of `dv/mutants/mutants.tsv` (deliberate test bugs), each on a copy of the RTL against its named test, or proved equivalent when listed in `dv/mutants/equivalent.tsv` | 302 s | 302 s | 63 killed, 6 proved equivalent, `M036` and `M059` waived, none open |
| Formal | `make formal` | The SymbiYosys proofs in `formal/`, one line each with its depth. A proof that fails, times out or ends undecided fails the step | 216 s | 328 s | 37 of 37 proofs |
| Payload share | `make payload-share` | The two 200-pattern payload-share runs of the network at 16 tiles, in Verilator, with the shares printed | 70 s | 80 s | 2 passed, 0 failed |
| Coverage | `make coverage` | Verilator line and branch coverage of the network's RTL and of the scheduler's, and the cover points of both test plans. Fails below 90 %, on an exclusion without a reason, or on a cover point that is neither hit nor listed | 97 s | 69 s | network 97.2 % of lines, 93.5 % of branches, 60 of 60 cover points; scheduler 97.7 %, 96.1 %, 43 of 43 |
| Whole run | `.ci/run` | All of the above | 1,547 s | 590 s | 620 passed, 0 failed (both runs) |

These targets run outside CI:

| Make target | What it does |
| --- | --- |
| `make synth` | Synthesis of the network at 16 and 24 cores against `syn/cpn_top.sdc` and of the scheduler at 16 tiles against `syn/cpn_sched_top.sdc`, with the timing of the mapped netlists |
| `make pnr` | For each block (`make pnr-net`, `make pnr-sched`): synthesis and layout on ASAP7 with the OpenROAD flow (the network at 2 cores with `pnr/config.mk`, the scheduler at 16 tiles with `pnr/sched/config.mk`), the sign-off check of the routed layout at the slow and fast corners, equivalence of the routed netlist with the RTL, and the gate-level runs |
| `make gls` | The network's gate-level runs on the synthesized 2-core netlist: one top-level test, and the reset check from an unknown state |
| `make stream-rate` | The scheduler's stream share over a 10,000-word image with a zero-wait flash of 32 cycles' latency |
| `make encode-rate` | The pattern tool's encoding rate for 1,000 random cubes of 150 care bits, with every miss printed |
| `make pattern-coverage` | Stuck-at coverage of a 20-pattern compare set on the capture netlist |
| `make model` | The Murphi protocol models (needs the Debian package rumur) |
| `make ring-table-check` | Compares the committed ring table package with its generator (also a row of the regression list) |

## Results

Every figure of the requirements is listed below with the make target that measures it. Where no target measures a figure, the row says so and why.

### Network

| Requirement | Target | Measured | Make target |
| --- | --- | --- | --- |
| Cores on the bus | up to 24 | lint, elaboration and synthesis at 24 cores pass, and the smoke test runs at 24 cores in the simulator. The other tests run at 2 and 16 cores, and `config_rules` also at 4 cores in the simulator only | `make lint`, `make elab`, `make synth`, `make test` (`top_smoke_c24`) |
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
| RTL size | 6,000 to 10,000 lines | 8,706 lines under `rtl/` outside `rtl/sched/`, counted with `wc -l` because no target counts lines | none |
| Lint | Verilator `-Wall` and slang clean on each build, every waiver with a reason | clean at 2, 16 and 24 cores | `make lint` |
| Elaboration | no unintended latch, loop, undriven or multiply driven net | clean at 2, 16 and 24 cores | `make elab` |
| Line coverage of the RTL | at least 90 % | 97.2 % | `make coverage` |
| Branch coverage of the RTL | at least 90 % | 93.5 % | `make coverage` |
| Cover points of the test plan | every one hit | 60 of 60 | `make coverage` |
| Formal proofs | every proof passes, a bounded one with its depth | 23 of 23 tasks: 13 full, 4 bounded (depths 15, 17, 32 and 72), 6 cover | `make formal` |
| Mutants | 30 one-line faults, each killed or proved equivalent, at most two waived | 41 rows of the network, after a later draw of 10 and one row not drawn by the script (`M072`): 38 killed, 2 proved equivalent by EQY (`M029`, `M033`), 1 waived (`M036`), none open | `make mutants` |
| Mutant lines in control logic | half | 20 control and 21 datapath rows of the network by the draw script's classes, one under half: the 40 drawn rows are half and half, and `M072` is of the datapath. Counted in the table, not by a target. Not met | none |
| Protocol models | each within 5 minutes, no error | epoch model 93 s and tile-control model under 1 s, no error, each of the 26 faulty variants caught | `make model` |
| CI run | about 30 minutes | 590 s on 8 cores, and 1,547 s pinned to 2 cores | `.ci/run` |
| Synthesis at 16 cores, ASAP7 slow corner, `clk_i` and `pclk_i` at 400 MHz, `tck_i` at 100 MHz | no negative slack | 281,410 cells, worst setup slack +159.0 ps, reset to output +258.4 ps, +46 ps by the layout estimate | `make synth` |
| Synthesis at 24 cores, same corner and clocks | no negative slack | 413,039 cells, worst setup slack +78.0 ps, reset to output +152.7 ps, +8 ps by the layout estimate | `make synth` |
| Cells in one layout | at most 40,000 | 39,920 after synthesis at 2 cores (48,517 logic cells after layout) | `make pnr` |
| Routing of the 2-core layout | every net routed, no router DRC violation | 49,303 nets, 0 unrouted, 0 violations | `make pnr` |
| Slack of the 2-core layout, `clk_i` and `pclk_i` at 400 MHz, `tck_i` at 100 MHz, slow (WC) and fast (BC) corner | no negative setup or hold slack | setup +750.9 and +1,363.5 ps, hold +59.9 and +24.2 ps | `make pnr` |
| Port delays | a minimum and a maximum on every port | set on every port but the clocks in `syn/cpn_top.sdc`; 1,190 ports start or end a timed path at both delays, and 12 are untimed on purpose (see the Layout section) | `make pnr` |
| Routed 2-core netlist against the RTL | equivalent | equivalent | `make pnr` |
| Synthesized 2-core netlist, one top-level test (`pattern_sets`) | passes | passes, 646 egress words and 457 shifts checked | `make gls` |
| Control outputs of the synthesized netlist after reset from an unknown state | all known | all known on 200 edges | `make gls` |

One layout is limited to 40,000 cells, and the 16 and 24-core tops are far past it. `make pnr` therefore lays out the whole top at 2 cores, the largest size under the limit, rather than unit by unit. Every unit is in that layout. Layout, hold, the fast corner, reset timing and equivalence are measured at that size only (see the Layout section of the specification). The 16 and 24-core tops are timed by synthesis alone, before placement and with reset pins not timed.

These were not run: layout at 16 and 24 cores, tests at 24 cores other than the smoke test, gate-level simulation with cell delays or of the routed netlist, a design rule check other than the router's, an LVS, and the typical corner. The equivalence check does not look at glitches on clocks and resets or at the crossings between the clocks.

### Field test scheduler

| Requirement | Target | Measured | Make target |
| --- | --- | --- | --- |
| Tiles | 1 to 24 | lint and elaboration at 4, 16 and 24 tiles pass. The standalone tests run at 4 and 16 tiles (five of them also at 24), the integration tests at 4 | `make lint`, `make elab`, `make test` |
| Stream rate, zero-wait AXI slave of 32 cycles' latency, 32-bit data, 10,000-word image | a word in at least 95 % of cycles | 100.00 % of the cycles from the first image word, 99.60 % counted from the image's first read address | `make stream-rate` |
| Read DMA | INCR bursts of up to 16 beats, up to 4 outstanding, no burst across 4 KB, RREADY high | checked on every burst by the flash models of the benches, and proved at 32 and 64-bit data | `make test`, `make formal` |
| Outgoing stream, network accesses, results, log and interrupt | as the reference model predicts | every word, access and register compared with the model in every standalone test | `make test` (`sched_*`) |
| Review findings T1 to T5 | a test each | each passes | `make test` (`sched_integ_t1_header_c4`, `sched_integ_t1_boundary_c4`, `sched_integ_no_drain_c4`, `sched_integ_t3_reset_ack_c4`, `sched_t4_c4`, `sched_t5_c4`) |
| Integration with the network at 4 tiles | idle tiles tested while the others run and see no scan enable, drain, isolation or OCC activity | passes, checked cycle by cycle | `make test` (`sched_integ_*`) |
| Line and branch coverage of `rtl/sched/` | at least 90 % | 97.7 % of lines, 96.1 % of branches | `make coverage` |
| Cover points of the scheduler's test plan | every one hit | 43 of 43 | `make coverage` |
| Formal proofs | every proof passes, a bounded one with its depth | 14 of 14 tasks of the scheduler: 5 full (DMA burst rules at 32 and 64 bits, pick at 2, 3 and 4 tiles), 5 bounded (DMA word order at depths 13 and 12, rewriter at depths 12 and 15, rewriter epochs over two runs at depth 21), 4 cover | `make formal` |
| Mutants | 30 one-line faults, half in control logic, each killed or proved equivalent, at most two waived in the whole table | 30 rows: 25 killed, 4 proved equivalent by EQY (`M047`, `M054`, `M067`, `M071`), 1 waived (`M059`, whose proof takes longer than CI allows), none open. 17 rows are of control logic, not half. Not met | `make mutants` |
| Synthesis at 16 tiles, ASAP7 slow corner, 400 MHz | no negative slack | 34,860 cells, worst setup slack +64.2 ps, +36 ps by the layout estimate | `make pnr-sched` (its synthesis step) |
| Cells in one layout | at most 40,000 | 34,860 after synthesis at 16 tiles (40,223 logic cells after layout) | `make pnr` |
| Routing of the 16-tile layout | every net routed, no router DRC violation | 40,569 nets, 0 unrouted, 0 violations | `make pnr` |
| Slack of the 16-tile layout at 400 MHz, slow (WC) and fast (BC) corner | no negative setup or hold slack | setup +655.9 and +1,373.1 ps, hold +39.9 and +24.1 ps | `make pnr` |
| Port delays | a minimum and a maximum on every port | set on every port but the clock in `syn/cpn_sched_top.sdc`; 340 ports start or end a timed path at both delays, and 29 are untimed on purpose (the idle inputs and the reset, which enter synchronizers, and the AXI fields that are constants at 64-bit data) | `make pnr` |
| Routed 16-tile netlist against the RTL | equivalent | equivalent | `make pnr` |
| Synthesized 16-tile netlist, one standalone test (`smoke`) | passes | passes | `make pnr` (its gate-level step) |
| Control outputs of the synthesized netlist after reset from an unknown state | all known | all known on 200 edges | `make pnr` (its gate-level step) |

The scheduler is laid out whole at 16 tiles. These were not run for it: layout at 4 and 24 tiles, gate-level simulation with cell delays or of the routed netlist, a design rule check other than the router's, an LVS and the typical corner.

