# Unit synthesis flow

## 1. Design of the flow

Every unit is synthesized on its own with the OpenROAD-flow-scripts synthesis step for ASAP7 and then timed with OpenSTA at the slow corner. Yosys reads the RTL through the slang front end with `--allow-toplevel-iface-ports`, so the unit keeps its interface ports and each interface member becomes a flat port named after it (for example `cpr.step`). The design is flattened and mapped with ABC against the RVT libraries. The RAM wrappers place an ASAP7 macro for every array over 4,096 bits (section 5), and the macros enter the flow as library cells. Arrays outside the wrappers are built from flops up to 16,384 bits, and a larger one is cut to one row and listed in `synth_mocked_memories.txt`, so its cells and paths are missing from the results.

The files are listed in the following table.

| File                 | Contents                                                      |
|----------------------|---------------------------------------------------------------|
| `common.mk`          | Settings shared by every unit: platform, corner, front end    |
| `macros.mk`          | RAM macros placed by the wrappers, their LEF and Liberty files |
| `<unit>/config.mk`   | Design name and file lists of one unit                        |
| `constraints.sdc`    | Clock, boundary delays and the reset and step exceptions      |
| `run_unit.sh`        | Synthesis with a time limit, timing and a summary line        |
| `sta.tcl`            | Worst path, endpoint list, worst and total negative slack     |
| `synth.mk`           | The `synth`, `synth-<unit>`, `synth-top` and `synth-summary` targets |
| `top/run_top.sh`     | Bottom-up dl_top: glue synthesis over unit stubs, flat timing |
| `top/synth_top.tcl`  | Yosys script of the dl_top glue with the units as black boxes |
| `top/sta_top.tcl`    | Flat timing of the linked dl_top and its paths between units  |
| `top/constraints.sdc`| Block constraints of the flat timing                          |
| `pnr.mk`             | The `pnr`, `pnr-report` and `gate` targets                    |
| `pnr/config.mk`      | Layout configuration of the reduced build, dl_top or a unit   |
| `pnr/constraints.sdc`| Layout constraints with minimum and maximum boundary delays   |
| `pnr/corners.tcl`    | Setup and hold slack, power and area of a layout per corner   |
| `pnr/report.py`      | Layout summary, failing on a missing or unparsed report       |
| `gate/gen_gate_bench.py` | Boundary recorder and Icarus replay bench of a unit netlist |

## 2. Constraints

The constraints are the same for every unit. They are listed in the following table.

| Item                 | Value                                                         |
|----------------------|---------------------------------------------------------------|
| Clock                | `clk`, 2,777 ps (360 MHz), ideal                              |
| Corner               | WC (SS libraries), no wire load or parasitics                 |
| Input delay          | 20 % of the period on every input except `clk`               |
| Output delay         | 20 % of the period on every output                            |
| False paths          | From `rst_n`, `dp_rst_n` and every `*.step` port              |

Resets and the replicated step fan out to every flop of a unit and are buffered only in placement, so before placement they are excluded and the data pins alone are timed. The step replicas leave the top from a flop and are timed after placement against the full period.

## 3. Running

A unit is built from the repository root as shown below. `SYN_BUILD` selects `reduced` (the default, with `DL_REDUCED`), `slice` (with `DL_SLICE`, 16 lanes and the full build's 24 taps, for synthesis only) or `full`, and `ABC_AREA=1` selects the shorter area mapping script of the flow, which gives slower logic than the default speed script. The slice is the smallest build that holds the full tap count, because the equalizer window needs `MAX_TAPS / 2 + 1` lanes.

```
make synth-err SYN_BUILD=reduced
make synth SYN_BUILD=reduced
make synth-summary
```

The reports of a unit are placed in `$(BUILD)/syn/reports/asap7/dl_<unit>/<build>/`. They contain `synth_stat.txt` (cells and area), `sta_worst.rpt` (the worst path), `sta_endpoints.rpt` (the worst path to each endpoint) and `summary.txt`, whose line gives the cell count, the worst slack in picoseconds, the number of failing endpoints, the number of cut memories and the start and end of the worst path.

A full-size run of the largest units needs more memory than a 24 GB host holds, and the units are therefore run one after another with a time limit (`SYN_LIMIT`, one hour by default).

## 4. Whole-block timing

dl_top is too large to synthesize flat, so `make synth-top SYN_BUILD=<build>` builds it bottom up and times it flat. The glue of dl_top (the reset flop, the two step replicators and the interface wiring) is synthesized over stubs that hold only the unit headers. The slang front end cannot take a black box with interface ports, so the empty units are elaborated and then turned into black boxes. The glue is mapped by the generic Yosys script and ABC against the same RVT libraries. OpenSTA then links the glue with the twelve unit netlists of the same build from `make synth` and times the whole block at the slow corner with `top/constraints.sdc`. These carry the unit constraints over to the block ports and cut the resets and steps at the unit pins, so only data pins are timed, including every path from one unit to another.

The reports are placed in `$(BUILD)/syn/reports/asap7/dl_top/<build>/`. `sta_worst.rpt` and `sta_endpoints.rpt` cover the whole block, `sta_inter_unit.rpt` and `sta_inter_unit_endpoints.rpt` the paths that leave one unit and enter another, and `summary.txt` gives the glue cell count, the worst slack, the number of failing endpoints, the worst slack between units and the peak memory of the timing run. A unit without a netlist is linked as a black box and named in the summary, and the target then fails.

## 5. RAM macros

`dl_ram_1r1w` and `dl_ram_1p` keep an array of up to 4,096 bits in flops and place ASAP7 macros for a larger one. The macro is chosen by depth, and as many are placed side by side as the width needs, with the fill bits of the last one unused. The choice is listed in the following table.

| Wrapper       | Depth       | Macro                |
|---------------|-------------|----------------------|
| `dl_ram_1r1w` | up to 32    | `fakeregfile_32x46`  |
| `dl_ram_1r1w` | 33 to 64    | `fakeregfile_64x64`  |
| `dl_ram_1r1w` | 65 to 128   | `fakeregfile_128x64` |
| `dl_ram_1p`   | up to 64    | `fakeram7_64x256`    |
| `dl_ram_1p`   | 65 to 128   | `fakeram7_128x64`    |
| `dl_ram_1p`   | 129 to 256  | `fakeram7_256x32`    |
| `dl_ram_1p`   | 257 to 2048 | `fakeram7_2048x39`   |

A deeper array stops elaboration with an error. The platform ships no simulation model for these macros, so `rtl/common/asap7` holds one per macro, listed in `rtl/dl_common.f` for simulation and filtered out of every synthesis file list. In both branches the read is registered, a read of the address being written returns the old word, and `rdata` holds while no read is made. `make unit-ram` checks both wrappers on each side of the limit against a reference array.

## 6. Layout

`make pnr` runs the stock flow to the end on dl_top of the reduced build, and `make pnr UNIT=<unit>` runs one unit (for example `UNIT=csr` for dl_csr) with the same configuration and constraints. The run holds `/tmp/dl_pnr.lock` and uses three cores. A stopped run resumes from global route with `PNR_TARGETS='$(PNR_RESUME_ROUTE)'`, which runs the flow's stage targets from detailed routing on. When it ends, or at any time with `make pnr-report UNIT=<unit>`, the latest layout database is timed at both corners and summarized in `pnr_summary.txt` in the reports folder. A layout that stopped before extraction is timed on placement estimates, and the summary names the parasitics used.

The reduced dl_top holds about 2.2 million cells, and about 30,000 cells route in an hour on the build host, so the reduced build is laid out unit by unit.

The layout constraints differ from the synthesis ones in the following items.

| Item                 | Value                                                         |
|----------------------|---------------------------------------------------------------|
| Corners              | WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C)              |
| Clock uncertainty    | 50 ps setup, 10 ps hold                                       |
| Input delay          | 20 % of the period maximum, 140 ps minimum                    |
| Output delay         | 20 % of the period maximum, 0 ps minimum                      |
| Input drive          | `BUFx2_ASAP7_75t_R`                                           |
| Output load          | 2 fF                                                          |
| Exceptions           | None. Resets and steps are buffered in placement and timed    |

## 7. Netlist check

`make gate UNIT=<unit>` checks a unit netlist (`GATE_NETLIST`, the routed one by default). The top-level test `GATE_TEST` (`regs` by default) runs on the RTL with a recorder bound to the unit, and Icarus replays the recorded inputs into the netlist with the ASAP7 RVT cell models. The netlist starts from X. Every output must be known on the first cycle after `rst_n` is released and must equal the recording on every cycle from then on.

A layout that stopped before the end has no routed netlist. The netlist of an earlier stage is written by the flow's `<stage>.odb.v` target, for example `5_1_grt.odb.v` after global route, and passed as `GATE_NETLIST`.

## 8. Results

The figures of the RTL of this release are listed in the following table. The Implementation chapter of the datasheet gives the worst paths and the reasons for the missing figures.

| Unit      | Build   | Cells   | Worst slack (ps) | Failing endpoints | Target                            |
|-----------|---------|---------|------------------|-------------------|-----------------------------------|
| dl_csr    | reduced | 23,850  | +854             | 0                 | `make synth SYN_BUILD=reduced`    |
| dl_mon    | reduced | 28,807  | +507             | 0                 | `make synth SYN_BUILD=reduced`    |
| dl_frame  | reduced | 68,907  | +864             | 0                 | `make synth SYN_BUILD=reduced`, before the slip decisions were restructured |
| dl_interp | reduced | 182,673 | +721             | 0                 | `make synth-interp`, after the multiplier changes |
| dl_foe    | reduced | 190,707 | +843             | 0                 | `make synth-foe`, after the multiplier changes |
| dl_demap  | reduced | none    | none             | none              | `make synth SYN_BUILD=reduced`, stopped on a `**` with a signal exponent, since fixed |
| dl_frame  | full    | 414,170 | -4,346           | 672               | `make synth-frame SYN_BUILD=full`, before the slip decisions were restructured |
| dl_frame_slip | full | 36,726 | -209          | 627               | `make synth-frame_slip SYN_BUILD=full`, after the restructure, inputs charged 555 ps |

dl_ingress, dl_ted, dl_mimo, dl_err, dl_grad, dl_cpr, dl_demap, the slice and `make synth-top` have no figures for this release. The unit runs share one synthesis slot on the build host and did not reach them.

The layout figures of dl_csr (reduced build) come from the global-route database, because detailed routing was stopped in its first iteration. They are listed in the following table.

| Figure             | WC       | BC         | Target                     |
|--------------------|----------|------------|----------------------------|
| Worst setup slack  | +488 ps  | +1,078 ps  | `make pnr-report UNIT=csr` |
| Worst hold slack   | +0.3 ps  | +0.3 ps    | `make pnr-report UNIT=csr` |
| Total power        | 3.20 mW  | 5.17 mW    | `make pnr-report UNIT=csr` |
| Cell area          | 3,830 µm², 41 % utilization | | `make pnr-report UNIT=csr` |

The dl_csr netlist after global route, started from X in Icarus, left reset with every output known and matched the RTL on all 1,058 cycles of `top_regs` after reset (`make gate UNIT=csr GATE_NETLIST=<results>/5_1_grt.odb.v`).

One attempt at the whole reduced dl_top (`make pnr UNIT=top` under `prlimit --as` of 12 GB) ran its synthesis step for 17 minutes to the resource-sharing pass, at a peak of 3.9 GB, and was stopped when the build host ran out of memory for the other jobs. It has no layout figure.
