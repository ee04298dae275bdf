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

- Run-time bus width of 8, 16 or 32 bits, with a CRC over every frame and error flags.
- Per-core field offset and width within the payload frame, applied by epoch at a frame boundary on every node at once, with stale-epoch packets dropped and flagged.
- An 8-channel continuous-flow decompressor per core, with a 48-bit ring generator and a phase shifter driving 256 chains of 32 flops.
- An X-masking compactor to 8 outputs, with on-chip compare and a sticky per-core fail.
- A shift and capture sequencer with scan-enable settle cycles and a synchronized launch-on-capture handshake to the core's clock controller.
- In-system test of idle tiles through drain, isolation and restore handshakes, so tiles that keep running never see scan enable or a shift pulse.
- Configuration through an APB port and an IEEE 1149.1 TAP, staged in shadow registers.
- Between 1 and 24 cores (`NumCores`), 16 by default.

The features not yet built are listed in [doc/known_issues.rst](doc/known_issues.rst). The specification starts at [doc/index.rst](doc/index.rst).

## How to run

`make test` is the test command. It runs the regression list `dv/tests/regress.tsv` and ends with a line of the form `N passed, N failed`. Tests that fail for a reason written in the known-issues list are reported apart and not counted as failed.

| Command | What it does |
| --- | --- |
| `make test` | Builds each testbench once, runs every test of the list in parallel and prints the summary |
| `make lint` | Verilator `-Wall` and slang on the whole design at 2, 16 and 24 cores, with the waivers of `rtl/lint/waivers.vlt` |
| `make elab` | The elaboration check of synthesis at 2, 16 and 24 cores, which refuses latches, combinational loops, and undriven or multiply driven nets |
| `make encode-rate` | The pattern tool's encoding rate for random cubes |
| `make ring-table-check` | Compares the committed ring table package with its generator |
| `make mutants` | Runs the one-line faults of `dv/mutants/mutants.tsv` for the units listed in `dv/mutants/units_ready.txt` |

The Python pattern tool needs the packages of `dv/pattern/requirements.txt`. The file list of the design is `rtl/cpn.f`.

## Results

Only the encoding rate has been measured so far. The other targets of the specification have no measured figure yet.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Random cubes with 150 care bits that encode (1,000 cubes, seed 1) | at least 95% | 994 of 1,000 (99.4%) | `make encode-rate` |

See tools/ for the tools that run each step.
