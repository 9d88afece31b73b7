# Unit synthesis flow

## 1. Design of the flow

Every unit is synthesized on its own with the OpenROAD-flow-scripts synthesis step for ASAP7 and then timed with OpenSTA at the slow corner. Yosys reads the RTL through the slang front end with `--allow-toplevel-iface-ports`, so the unit keeps its interface ports and each interface member becomes a flat port named after it (for example `cpr.step`). The design is flattened and mapped with ABC against the RVT libraries. The RAM wrappers place an ASAP7 macro for every array over 4,096 bits (section 5), and the macros enter the flow as library cells. Arrays outside the wrappers are built from flops up to 16,384 bits, and a larger one is cut to one row and listed in `synth_mocked_memories.txt`, so its cells and paths are missing from the results.

The files are listed in the following table.

| File                 | Contents                                                      |
|----------------------|---------------------------------------------------------------|
| `common.mk`          | Settings shared by every unit: platform, corner, front end    |
| `macros.mk`          | RAM macros placed by the wrappers, their LEF and Liberty files |
| `<unit>/config.mk`   | Design name, file lists and kept submodules of one unit       |
| `<module>/config.mk` | One cross-lane structure at full size (`frame_slip`, `cpr_min`, `cpr_unwrap`, `cpr_slide`, `grad_tree`, `demap_pack`, `frame_search`, `interp_gbx`) |
| `<part>/config.mk`   | One part of dl_cpr for the bottom-up build (`cpr_window`, `cpr_bps`, `cpr_unwrap`, `cordic_vec`, `sincos`, `derotate`) |
| `constraints.sdc`    | Clock, boundary delays and the reset and step exceptions      |
| `run_unit.sh`        | Synthesis with a time limit, timing and a summary line        |
| `peak_rss.sh`        | Peak resident memory of a run's whole process tree            |
| `sta.tcl`            | Worst path, endpoint list, worst and total negative slack     |
| `unit_outputs.ys`    | Unit outputs driven by logic or straight from an input        |
| `synth.mk`           | The `synth`, `synth-check`, `synth-<unit>`, `synth-top`, `synth-cpr-parts`, `synth-summary` and `unit-outputs` targets |
| `top/run_top.sh`     | Bottom-up dl_top or dl_cpr: glue synthesis over part stubs, flat timing |
| `top/parts.sh`, `cpr/parts.sh` | Parts, file lists and constraints of each bottom-up design |
| `top/synth_top.tcl`  | Yosys script of the glue with the parts as black boxes        |
| `top/sta_top.tcl`    | Flat timing of a linked design and its paths between parts    |
| `top/constraints.sdc`| Block constraints of the flat timing of dl_top                |
| `pnr.mk`             | The `pnr`, `pnr-unit`, `pnr-report`, `gate` and `gate-units` targets |
| `pnr/config.mk`      | Layout configuration of a unit of the reduced build           |
| `pnr/constraints.sdc`| Layout constraints with minimum and maximum boundary delays   |
| `pnr/cts_hold.tcl`   | Hold repair allowance after CTS                               |
| `pnr/corners.tcl`    | Setup and hold slack, power and area of a layout per corner   |
| `pnr/report.py`      | Layout summary and verdict, failing on a miss or on a missing or unparsed report |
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

The pattern `*step` also matches `form.step` and `stat.demap_step` of dl_csr and `regs.form_step` of dl_mon. The last two are derived in another unit and are not step replicas, but the unit runs do not time paths from them.

The boundary delays compose only if every unit output leaves a flop, so that its arrival is a clock-to-output and not a share of the period. `make unit-outputs` checks this on the RTL. Each unit is read with the RAM models and the latch model of the clock gate, flattened, its arrays turned into flops, and `unit_outputs.ys` lists every output bit whose driver is not a flop, together with the unit inputs that reach such a bit without a flop. A constant output is not listed. The target writes `logic_outputs.txt`, `logic_sources.txt` and `yosys.log` per unit and a line per unit in `summary.txt` under `$(BUILD)/syn/outputs/<build>/`, and it fails if any unit has such an output or could not be read. Until the listed outputs are registered, the worst slack of a unit does not bound a path that leaves one unit through a listed output and ends in another, because each side is charged only 555 ps for the other. The results are in section 8.

## 3. Running

A unit is built from the repository root as shown below. `SYN_BUILD` selects `reduced` (the default, with `DL_REDUCED`), `slice` (with `DL_SLICE`, 16 lanes and the full build's 24 taps, for synthesis only) or `full`, and `ABC_AREA=1` selects the shorter area mapping script of the flow, which gives slower logic than the default speed script. The slice is the smallest build that holds the full tap count, because the equalizer window needs `MAX_TAPS / 2 + 1` lanes.

```
make synth-err SYN_BUILD=reduced
make synth SYN_BUILD=reduced
make synth-summary
```

The reports of a unit are placed in `$(BUILD)/syn/reports/asap7/dl_<unit>/<build>/`. They contain `synth_stat.txt` (cells and area), `sta_worst.rpt` (the worst path), `sta_endpoints.rpt` (the worst path to each endpoint) and `summary.txt`, whose line gives the cell count, the worst slack in picoseconds, the number of failing endpoints, the number of cut memories and the start and end of the worst path.

`make synth` runs the eleven units other than dl_cpr with `run_unit.sh` and builds dl_cpr bottom up from its parts (section 4), because the whole unit does not map within the limit. It then checks every unit with `make synth-check` and fails if a unit has no summary line, a failing endpoint or a negative worst slack. Its unit netlists are the input of `make pnr`.

A full-size run of the largest units needs more memory than a 24 GB host holds, and the units are therefore run one after another with a time limit (`SYN_LIMIT`, one hour by default). Every synthesis and layout target holds `/tmp/dl_synth.lock`, so one such run is on the host at a time, and every process of a run is limited to `SYN_MEM_GB` (synthesis, 12 GB by default) or `PNR_MEM_GB` (layout, 20 GB by default) of address space. The wall time and peak memory close `flow.log` of each unit and `pnr_run.log` of each layout, and the summary line of a unit gives both (`synth_s`, `peak_mb`). The peak memory of a synthesis run is the larger of the timer's figure and the peak of the summed resident sizes of the run's process tree, which `peak_rss.sh` samples every two seconds, because the timer misses the processes of a run that is stopped. A unit that fails or times out leaves `failed.txt` with the same two figures.

In the reduced build the main submodules of each unit are kept whole (`SYNTH_KEEP_MODULES` in the unit config, named by instance path as the slang front end names them), and `synth_breakdown.txt` gives the cells and area of each module without its kept submodules. A structure that spans the lanes is synthesized at full size on its own, for example `make synth-frame_slip SYN_BUILD=full`.

## 4. Bottom-up builds

dl_top and dl_cpr are too large to synthesize whole on the build host, so `make synth-top` and `make synth-cpr-parts` build them bottom up with `top/run_top.sh` and time them flat. The parts of each design are listed in `parts.sh` in its folder. The parts of dl_top are the twelve units of `make synth` of the same build. The parts of dl_cpr are its repeated modules and its fourth-power window (dl_cpr_window, dl_cpr_bps_lane, dl_cpr_slide_group, dl_cpr_min, dl_cpr_unwrap, dl_cordic_vec, dl_sincos and dl_derotate), and the rest of dl_cpr, dl_cpr_bps and dl_cpr_slide is the glue. `make synth-cpr-parts` first synthesizes each part once as a design of its own with `run_unit.sh` and the `config.mk` in its folder, and links it for every instance. Each part run takes the lock on its own, so other runs can go in between. `SYN_REUSE_PARTS=1` links the part netlists already in the work folder without synthesizing them again.

The glue of the design is synthesized over stubs that hold only the part headers. For dl_top the glue is the datapath reset flop, the reset flop of the step replicators, the two step replicators and the interface wiring, and for dl_cpr it is everything outside the parts. The flops of the dl_top glue carry the `keep` attribute, because Yosys otherwise merges flops with the same input, which would fold the step copies into one flop and the step reset back into the datapath reset net. The slang front end cannot take a black box with interface ports, so the empty parts are elaborated and then turned into black boxes. The glue is mapped by the generic Yosys script and ABC against the same RVT libraries. OpenSTA then links the glue with the part netlists and times the whole design at the slow corner. dl_top is timed with `top/constraints.sdc`, which carries the unit constraints over to the block ports and cuts the resets and steps at the unit pins. dl_cpr is timed with the unit constraints. The linked netlist is written to `1_2_yosys.v` in the results folder of the design, where `make synth-top` finds the netlist of dl_cpr.

The reports are placed in `$(BUILD)/syn/reports/asap7/<design>/<build>/` and are listed in the following table.

| File                                                      | Contents                                                                 |
|-----------------------------------------------------------|--------------------------------------------------------------------------|
| `sta_worst.rpt`, `sta_endpoints.rpt`                      | Worst path of the design and the worst path to each endpoint            |
| `sta_between_parts.rpt`, `sta_between_parts_endpoints.rpt`| The same for the paths that leave one part and enter another            |
| `sta_through.rpt`, `sta_through_endpoints.rpt`           | The same for the paths that enter a part and leave it without a flop    |
| `sta_through.txt`                                         | Worst slack of each part instance among the 1,000 worst such paths, one per endpoint |
| `glue_stat.txt`                                           | Cells and area of the glue                                               |
| `summary.txt`                                             | Cells, glue cells, worst slack, failing endpoints, worst slack between parts and through one part, wall time, peak memory of the glue synthesis and of the timing, black boxes and the worst path |

The cell count is the glue plus the cells of each part netlist times its instances. A part without a netlist is linked as a black box and named in the summary, and the target then fails.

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

`make pnr` lays out the reduced build unit by unit with the stock flow, from one configuration (`pnr/config.mk`) and one constraint file (`pnr/constraints.sdc`). It must follow `make synth`, because each unit is laid out whole from its synthesis netlist (`$(BUILD)/syn/results/asap7/dl_<unit>/reduced/1_2_yosys.v`), which the flow's synthesis step only copies. A unit whose netlist is missing or older than any RTL file fails without a run. The units run one after another, smallest first, and every unit is laid out and judged even when an earlier one fails. `make pnr UNIT=<unit>` lays out one unit (for example `UNIT=csr` for dl_csr).

Each run holds the synthesis lock, uses one thread per core (`PNR_CORES`), caps the address space of every process at `PNR_MEM_GB` (20 GB) and is stopped after `PNR_LIMIT` seconds (twelve hours). When it ends, or at any time with `make pnr-report UNIT=<unit>`, the latest layout database is timed at both corners and summarized in `pnr_summary.txt` in the reports folder, and the verdict line goes to `pnr_verdict.txt`. A unit passes only if the flow finished and its routed database has every net routed, no route DRC violation, no negative setup or hold slack and no slew or capacitance violation at WC and BC. `make pnr` collects the verdicts in `$(BUILD)/pnr/summary.txt` and fails if any unit misses. A layout that stopped before extraction is timed on placement estimates, and the summary names the parasitics used. A stopped run resumes from global route with `PNR_TARGETS='$(PNR_RESUME_ROUTE)'`, which runs the flow's stage targets from detailed routing on.

The twelve units of the reduced build hold about 2.9 million cells after synthesis, so dl_top is not laid out whole, and its glue (the reset flops and step replicators) is not laid out. A unit whose boundary pins set the die gets its own utilization, core margin and placement density in `pnr/config.mk` (`PNR_UTILIZATION_<unit>`, `PNR_MARGIN_<unit>`, `PNR_DENSITY_<unit>`). The pins are two tracks apart, horizontal ones on M4 and vertical ones on M5 and M7. CTS may add hold buffers up to 40 % of the instance count, because inputs that load a gated bank see the gate's insertion delay. Detailed routing takes most of the run and most of the memory. dl_ted peaked at 15.7 GB with eight threads in detailed routing, against 1.9 GB in every earlier stage.

The layout constraints differ from the synthesis ones in the following items.

| Item                 | Value                                                         |
|----------------------|---------------------------------------------------------------|
| Corners              | WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C)              |
| Clock uncertainty    | 50 ps setup, 10 ps hold                                       |
| Input delay          | 20 % of the period maximum, 30 ps minimum, from the reference pin |
| Output delay         | 20 % of the period maximum, 0 ps minimum, to the reference pin    |
| Reference pin        | Clock pin of one flop on the ungated clock net of the design  |
| Input drive          | `BUFx2_ASAP7_75t_R`                                           |
| Output load          | 2 fF                                                          |
| Exceptions           | None. Resets and steps are buffered in placement and timed    |

The port delays are given with `-reference_pin`, so that after CTS the launch of every input and the capture of every output carry the insertion delay of that flop at each corner, as the flops of the unit do. The maximum input arrival is thus 555 ps after the clock reaches a leaf of the unit's own tree. The minimum input delay is the clock-to-output of an x1 flop at BC (32 ps into one pin). Before CTS the clock is ideal and the reference pin adds nothing. The constraints were checked in OpenSTA on a small ASAP7 netlist with a four-buffer tree, where the input arrival moved from 555 ps to 645 ps and the output requirement by the same 90 ps once the clock was propagated, and `write_sdc` kept the reference pin. The first three dl_csr runs of section 8 were made with the earlier constraints (140 ps minimum input delay against the ideal clock), and the fourth and fifth with the present ones.

## 7. Netlist check

`make gate UNIT=<unit>` checks a unit netlist (`GATE_NETLIST`, the routed one by default). The top-level test `GATE_TEST` (`regs` by default) runs on the RTL with a recorder bound to the unit, and Icarus replays the recorded inputs into the netlist with the ASAP7 RVT cell models. Every output must be known on the first cycle after `rst_n` is released and must equal the recording on every cycle from then on.

The netlist starts from X and is replayed twice, with the output of every flop and latch forced to 0 through reset in the first replay and to 1 in the second. The forces are released on the first cycle after reset, and both replays must pass. Synthesis maps a synchronous reset into the next-state logic of a flop without a reset pin, and ABC can fold it into a form such as `(a | q) & (~q | b)`, which is 0 in reset for either value of the flop's own output `q` but stays X in simulation when `q` starts X. A flop that its reset does not set keeps the forced value or takes one computed from the forced outputs, so a missing reset shows in at least one of the two replays. A flop on a gated clock that is not clocked in reset stays X, as it would without the forces.

Block data that leaves datapath registers without reset is compared only on the cycles on which the recording flags the block live (`QUALIFIED` in `gen_gate_bench.py`, the most significant bit of the sideband port). The flag itself is compared on every cycle. This applies to `out.data` and `out.foe_phase` of dl_foe, which hold X from reset until the first block has passed the derotation stages. The outputs of dl_frame, dl_demap and dl_err that are listed under KI-200 are not qualified, because the qualification has not been added for these units.

`replay_hold0.log` and `replay_hold1.log` in the work folder of the unit give the cycle on which `rst_n` is released, the first cycle on which every output is known, the number of mismatching cycles, and the port, expected value and seen value of the first 19 mismatches. A progress line every 500 cycles shows how far a long replay has got.

A layout that stopped before the end has no routed netlist. The netlist of an earlier stage is written by the flow's `<stage>.odb.v` target, for example `5_1_grt.odb.v` after global route, and passed as `GATE_NETLIST`.

`make gate-units GATE_UNITS="<units>"` applies the same check to the synthesis netlists of several units (all twelve by default) from one recording. Each unit gets its own recorder, and one top-level build holds them all. The target runs in four steps that can also be run alone: `gate-units-bench` writes the recorders and the replay benches, `gate-units-build` compiles the top-level testbench (the only step that takes a build slot), `gate-units-record` runs `GATE_TEST` on the RTL and `gate-units-replay` replays every unit in Icarus. The RAM macro models of `rtl/common/asap7` are read with the cell models. The glue of dl_top (the reset flops and the step replicators) has no recorder and is not replayed.

## 8. Results

The figures are given per build in the tables below, and the Implementation chapter of the datasheet gives the worst paths, the area breakdowns and the reasons for the missing figures. A row is of the RTL of this release unless its target says otherwise.

The reduced build, synthesized and timed at WC before placement, is given in the following table.

| Unit       | Cells                  | Worst slack (ps) | Failing endpoints | Wall time    | Peak memory       | Target                                                                      |
|------------|------------------------|------------------|-------------------|--------------|-------------------|-----------------------------------------------------------------------------|
| dl_csr     | 22,117                 | +1,077           | 0                 | 30 s         | 261 MB            | `make synth-csr SYN_BUILD=reduced`, RTL 335e33a                             |
| dl_mon     | 26,909                 | +627             | 0                 | 3 min 19 s   | 343 MB            | `make synth-mon SYN_BUILD=reduced`, RTL before 0ff099e                      |
| dl_mon     | 26,930                 | +539             | 0                 | 1 min 14 s   | 342 MB            | `make synth-mon SYN_BUILD=reduced`, RTL fd435a1                             |
| dl_mon     | 44,964                 | +476             | 0                 | 2 min 5 s    | 446 MB            | `make synth-mon SYN_BUILD=reduced SYN_MEM_GB=8`, RTL 04e9b6d (with dl_mon_sep) |
| dl_ted     | 48,611                 | +1,444           | 0                 | 2 min 7 s    | 417 MB            | `make synth-ted SYN_BUILD=reduced`, RTL 335e33a                             |
| dl_frame   | 60,311                 | +799             | 0                 | 3 min 9 s    | 419 MB            | `make synth SYN_BUILD=reduced`, RTL before 82188a2                          |
| dl_frame   | 60,061                 | +814             | 0                 | 1 min 59 s   | 508 MB            | `make synth-frame SYN_BUILD=reduced`, RTL fd435a1                           |
| dl_demap   | 79,372                 | +1,608           | 0                 | 4 min 5 s    | 667 MB            | `make synth SYN_BUILD=reduced`                                              |
| dl_err     | 86,715                 | +1,085           | 0                 | 5 min 5 s    | 512 MB            | `make synth SYN_BUILD=reduced`, RTL before the error mode of each symbol     |
| dl_err     | 87,246                 | +1,147           | 0                 | 4 min 25 s   | 720 MB            | `make synth-err SYN_BUILD=reduced SYN_MEM_GB=8`                             |
| dl_ingress | 234,089                | +1,062           | 0                 | 16 min 13 s  | 1,152 MB          | `make synth SYN_BUILD=reduced`, RTL before b2bfb8a                          |
| dl_ingress | 235,144                | +1,184           | 0                 | 13 min 15 s  | 1,370 MB          | `make synth-ingress SYN_BUILD=reduced`, RTL fd435a1                         |
| dl_interp  | 183,374                | +546             | 0                 | 17 min 1 s   | 1,272 MB          | `make synth-interp SYN_BUILD=reduced`, RTL of the cubic Farrow kernel      |
| dl_interp  | 274,996                | +478             | 0                 | 27 min 46 s  | 2,328 MB          | `make synth-interp SYN_BUILD=reduced SYN_LIMIT=5400`, RTL of the six-tap kernel, 323084c |
| dl_foe     | 190,707                | +843             | 0                 | not recorded | not recorded      | `make synth-foe`, RTL before the clock gates and the header averaging, flat |
| dl_foe     | 200,482                | +825             | 0                 | 9 min 56 s   | 1,129 MB          | `make synth-foe SYN_BUILD=reduced`, RTL fd435a1, kept submodules            |
| dl_mimo    | 361,408                | +1,011           | 0                 | 30 min 26 s  | 1,432 MB          | `make synth-mimo`, RTL before the header averaging                          |
| dl_mimo    | 361,408                | +1,011           | 0                 | 19 min 30 s  | 1,984 MB          | `make synth-mimo SYN_LIMIT=5400`, RTL at d1e5963                            |
| dl_grad    | 445,257                | +763             | 0                 | 47 min 19 s  | 2,351 MB          | `make synth-grad`, RTL before dl_grad_corr and the header averaging         |
| dl_grad    | 443,490                | +785             | 0                 | 25 min 57 s  | 2,999 MB          | `make synth-grad SYN_LIMIT=5400`, RTL at d1e5963 (with dl_grad_corr)        |
| dl_grad    | 479,053                | +767             | 0                 | 37 min 16 s  | 3,532 MB          | `make synth-grad SYN_LIMIT=5400 SYN_MEM_GB=8`, RTL 04e9b6d (with dl_grad_kick) |
| dl_cpr     | 1,064,206, glue 24,809 | +897             | 0                 | parts 25 min | 4,151 MB (timing) | `SYN_REUSE_PARTS=1 make synth-cpr-parts`, bottom up                         |

The first dl_foe row is of an earlier RTL without clock gates or kept submodules. On RTL fd435a1 dl_foe has 24,204 µm² of cells and its worst path runs from the input `ctl.foe_run`, charged 555 ps, through the step sum of the loop filter of dl_foe_det to `u_det/word_step_q[29]` over 31 cells (+824.6 ps, no negative slack). Stage 7 of dl_foe_da multiplies each 21-bit header product by its 7-bit weight in the same cycle as the known-symbol turn and the mask. `foe/sta_paths.tcl` times the paths into its 448 registers (`u_da/z_re_q`, `u_da/z_im_q`) in the timing step of `make synth-foe`, which was run again on the netlist of that row. The worst of them has +1,305.9 ps over 28 cells, from `u_da/weight2_q[45]` through the Booth multiplier and the turn select to `u_da/z_re_q[55]`, so the stage meets 360 MHz before placement. The dl_frame run of RTL fd435a1 has its worst path from `u_path/in_rec_q[139]` through the slip decisions to `u_path/u_slip/tag_line[25]` over 39 cells, the dl_mon run from the input `err.e[7]` to `group_q[9]` over 38 cells, and the dl_ingress run from the input `form.start_seq[9]` to `u_sf/distance_q[11]` over 25 cells (30,294 µm²). The dl_interp run of the six-tap kernel (RTL 323084c) has 34,206 µm² of cells, 30,862 µm² of them in `u_farrow`, and its worst path runs from `u_gbx/u_req/eq_block[2]` through the gearbox block decode to `u_gbx/u_req/eq_shift[1]` over 47 cells after the launching flop (+477.8 ps, no negative slack). The earlier dl_mimo netlist and the first dl_grad netlist were made before the gradient stage of dl_grad moved into dl_grad_corr and before the header averaging of the coarse frequency estimate added three configuration bits. This was found by elaborating the RTL of this release with the same configuration and comparing it with the design each run had read. dl_grad then had no dl_grad_corr, and dl_mimo differed only in its configuration port (531 bits instead of 534) and in the names of generated multiplexers, so neither netlist links with this dl_top. The dl_mimo run of RTL d1e5963 gives the same cell count, worst slack and cell area (41,697 µm²) as the earlier run, and its worst path runs from a registered sample operand (`smp_op[735]`) to a group register (`part_k1[159]`). The dl_grad run of RTL d1e5963 has dl_grad_corr and the three configuration bits. It finished in 26 minutes, where an earlier run of this unit stopped at its 70-minute limit after ABC, and its cell area is 53,409 µm². Its worst path runs from the read port of a `fakeregfile_64x64` macro of the delay line (218 ps from clock to data) into a product sum of dl_grad_corr (`u_corr.g_out[0].g_in[0].g_tap[3].sum_k1[18]`). The dl_grad run of RTL 04e9b6d, with dl_grad_kick, has 57,408 µm² of cells and the same kind of worst path, into `u_corr.g_out[0].g_in[1].g_tap[5].sum_k1[18]` (+767.1 ps), and its singularity rebuild paths have +1,539.8 ps and +2,123.6 ps. The dl_mon run of RTL 04e9b6d, with dl_mon_sep, has 5,717 µm² of cells, and its worst path runs from the input `err.e[9]` to `group_q[10]` (+476.4 ps).

dl_cpr is built bottom up with `make synth-cpr-parts` (section 4), after three whole-unit runs stopped and ABC did not map the window sums of all 256 channels as one module. The window sums are split into one dl_cpr_slide_group per group of eight test phases and polarization and the distance stages into one dl_cpr_bps_lane per symbol. Its parts are given in the following table, each timed alone with the unit constraints.

| Part               | Instances | Cells  | Worst slack alone (ps) | Failing endpoints | Wall time   | Peak memory | Target                 |
|--------------------|-----------|--------|------------------------|-------------------|-------------|-------------|------------------------|
| dl_cpr_window      | 1         | 97,890 | +819                   | 0                 | 11 min 21 s | 501 MB      | `make synth-cpr-parts` |
| dl_cpr_slide_group | 8         | 81,247 | +1,239                 | 0                 | 6 min 9 s   | 442 MB      | `make synth-cpr-parts` |
| dl_cpr_bps_lane    | 8         | 20,657 | +1,167                 | 0                 | 3 min 25 s  | 574 MB      | `make synth-cpr-parts` |
| dl_cpr_min         | 1         | 25,480 | +1,381                 | 0                 | 2 min 0 s   | 358 MB      | `make synth-cpr-parts` |
| dl_cpr_unwrap      | 1         | 867    | +1,887                 | 0                 | 14 s        | 206 MB      | `make synth-cpr-parts` |
| dl_cordic_vec      | 8         | 7,787  | +1,420                 | 0                 | 1 min 11 s  | 246 MB      | `make synth-cpr-parts` |
| dl_sincos          | 8         | 1,021  | +1,957                 | 0                 | 16 s        | 205 MB      | `make synth-cpr-parts` |
| dl_derotate        | 8         | 3,683  | +877                   | 0                 | 39 s        | 220 MB      | `make synth-cpr-parts` |

The linked dl_cpr (`SYN_REUSE_PARTS=1 make synth-cpr-parts`) has its worst path from a glue flop through the segment cut decision into a window-sum group, and the worst path between two parts has +2,294 ps. The through-part step found no path from an input to an output of one part. A walk of the eight part netlists from every data input, run by hand outside the flow with flops, latches and clock gates ending a path, found none either.

No unit has been synthesized in the slice build (16 lanes, 24 taps), as the following table shows.

| Unit       | Cells           | Worst slack (ps) | Failing endpoints | Target                              |
|------------|-----------------|------------------|-------------------|-------------------------------------|
| every unit | not synthesized |                  |                   | `make synth-<unit> SYN_BUILD=slice` |

The full build is synthesized by cross-lane structure and is given in the following table.

| Structure                                                 | Cells                                                | Worst slack (ps) | Failing endpoints | Wall time  | Peak memory  | Target                                   |
|-----------------------------------------------------------|------------------------------------------------------|------------------|-------------------|------------|--------------|------------------------------------------|
| dl_frame_slip, 32 lanes                                   | 36,726                                               | -209             | 627               | 5 min 23 s | 738 MB       | `make synth-frame_slip SYN_BUILD=full`   |
| dl_cpr_min, 32 symbols                                    | stopped at the 10 min limit in coarse synthesis      |                  |                   | 10 min     | about 0.4 GB | `make synth-cpr_min SYN_BUILD=full`      |
| dl_cpr_unwrap, 32 symbols                                 | 6,305                                                | +1,702           | 0                 | 40 s       | 205 MB       | `make synth-cpr_unwrap SYN_BUILD=full`   |
| gradient tree (dl_mimo_tree), 8 groups of 4               | 1,236                                                | +1,398           | 0                 | 15 s       | 171 MB       | `make synth-grad_tree SYN_BUILD=full`    |
| dl_demap_pack, 32 slots                                   | 90,172                                               | +1,801           | 0                 | 2 min 1 s  | 362 MB       | `make synth-demap_pack SYN_BUILD=full`   |
| dl_cpr_slide, 32 symbols                                  | stopped in elaboration, file list since corrected    |                  |                   |            |              | `make synth-cpr_slide SYN_BUILD=full`    |
| dl_frame_search, 32 lanes                                 | stopped in technology mapping at 7 min 46 s, 0.95 GB |                  |                   |            |              | `make synth-frame_search SYN_BUILD=full` |
| dl_interp_gbx, 66 lanes                                   | not run                                              |                  |                   |            |              | `make synth-interp_gbx SYN_BUILD=full`   |
| dl_frame, RTL before the slip decisions were restructured | 414,170                                              | -4,346           | 672               | 34 min     | not recorded | `make synth-frame SYN_BUILD=full`        |
| every other unit                                          | not run                                              |                  |                   |            |              | `make synth-<unit> SYN_BUILD=full`       |

dl_grad keeps `u_sing` whole, and `syn/grad/sta_paths.tcl` times its singularity rebuild path through the pins of `u_sing`. On RTL d1e5963 the path from the accumulators through the mirror back into the accumulators has +1,702 ps over 20 cells, and the path from the rebuild decision has +2,194 ps over 11 cells (`sta_paths.txt`, 8 tap positions). A first `make synth-mimo` run was stopped after 28 minutes in technology mapping, at about 1.9 GB, because the build host ran short of memory.

The slip decisions fail at full size only because every input is charged 555 ps. In dl_frame their inputs come from flops of dl_frame_path with a clock-to-output of 112 ps, and OpenSTA on the same netlist with that input delay gives +234 ps and no failing endpoint. The whole full-size dl_frame has not been synthesized after the slip decisions were restructured. dl_frame_slip has since changed only in a comment and dl_mimo_tree only in the form of its stage constants, so the four timed structures stand for this RTL.

`make synth-top` has not run on one RTL. The unit netlists of the table are of several RTL commits and lie in several work folders, so the paths between units are not timed and the input-to-output path of dl_csr is timed only against the unit budgets (+1,077 ps, `paddr` to `pslverr`). `make gate-units` replayed `top_smoke` into the synthesis netlists of dl_csr and dl_ted from before their outputs were registered and of the earlier dl_mon from X with every output known after reset and no mismatching cycle. dl_frame and dl_demap matched on every known bit but left their output data unknown while its valid flag was low (`out.r` and `out.dec` of dl_frame, the stream data, keep, last and user signals of dl_demap, KI-200). dl_err left `err.e` unknown after reset and mismatched on 105 cycles, which have not been analysed in the same way. The dl_grad netlist of RTL d1e5963 (`make gate-units GATE_UNITS=grad`) left its snapshot outputs `tap.snap_seq` and `tap.snap_taps`, which have no reset, unknown after reset, and every mismatch listed was an unknown value of these two ports. Its replay was stopped at cycle 1,500 of 5,775 after 29 minutes at 1.7 GB, so it has no count of mismatching cycles. The whole dl_top netlist has not been simulated. Icarus takes about 10 kB per cell in these replays, so the 2.2 million cells of the reduced dl_top would need about 22 GB.

`make unit-outputs SYN_BUILD=reduced` fails on the RTL of this release. Seven of the twelve units have outputs that are not driven from a flop, 24 ports with 900 bits in all, and dl_cpr, dl_err, dl_foe, dl_mimo and dl_ted have none. The outputs are listed in the following table, with the unit inputs that reach them without a flop, the units that read them and the reason each output of dl_csr and dl_demap keeps no flop.

| Unit      | Outputs not driven from a flop (bits)                                    | Inputs reaching them without a flop                                           | Read by                     | Reason                                              |
|-----------|--------------------------------------------------------------------------|-------------------------------------------------------------------------------|-----------------------------|-----------------------------------------------------|
| dl_csr    | `regs.commit_done`                                                       | `stat.demap_step`, `stat.demap_seq`                                           | dl_mon                      | Same cycle as the target block in dl_demap         |
| dl_csr    | `regs.snap_done`, `regs.load_done`                                       | `tap.snap_done`, `tap.load_done`                                              | dl_mon                      | Same cycle as the done flags of dl_grad            |
| dl_csr    | `regs.form_step`, `regs.start_seq` (16), `regs.start_cnt` (2)            | `form.step`, `form.start_seq`, `form.start_cnt`, wired through                | dl_mon                      | Wires, the reader's timing is in dl_mon            |
| dl_csr    | `pready`, `pslverr`                                                      | `rst_n`, and for `pslverr` the APB inputs, `form.rel_seq`, `form.rel_valid`, `pilot.foe_bank` | dl_top ports | Low from the first reset cycle, access-cycle error |
| dl_demap  | `stat.demap_step`, `stat.demap_seq` (16)                                 | `in.step`, `in.sb`                                                            | dl_csr                      | Same cycle as the input step                       |
| dl_demap  | `stat.fifo_drop`, `m_axis_tvalid`                                        | `rst_n`, `dp_rst_n`, `in.step`                                                | dl_mon, dl_top port         | Same cycle as the offered beat, low from the first reset cycle |
| dl_mon    | `ctl.nv` (16), `regs.nv` (16)                                            | none                                                                          | dl_demap, dl_csr            | Not reworked                                       |
| dl_frame  | `out.sb` (130), `out.ksb` (32)                                           | none                                                                          | dl_demap                    | Not reworked                                       |
| dl_frame  | `stat.frame_cslip` (2), `stat.frame_lock`, `stat.sf_valid`               | none                                                                          | dl_mon, dl_csr              | Not reworked                                       |
| dl_grad   | `coef.load`, `coef.tag` (16), `coef.taps` (640)                          | none                                                                          | dl_mimo                     | Not reworked                                       |
| dl_interp | `rel_next`                                                               | none                                                                          | step replicator of dl_top   | Not reworked                                       |
| dl_ingress| `stat.agc_settled`                                                       | none                                                                          | dl_mon, dl_csr              | Not reworked                                       |

`regs.status_clear` and `regs.count_clear` of dl_csr are decided in the APB setup phase and its wait cycles and leave flops in the access phase, because APB holds the address, data and strobes into the access phase and dl_csr adds no wait state after the first cycle out of reset. The snap and load cancels are registered from the pend flags and the datapath hold of the next cycle. The lock level and the clamp flag of dl_ted are registered beside the loop filter. Each of these ports carries the same value on every cycle as the logic it replaces, and `dl_csr_sva` checks the setup hold and every registered output of dl_csr against its access-phase form.

The outputs of dl_csr and dl_demap left in the table cannot take a flop without moving what the block shows by one cycle. A flop on `regs.commit_done`, `regs.snap_done`, `regs.load_done` or `stat.fifo_drop` would set its ERR_STATUS bit and raise the interrupt one cycle later, and one on `stat.demap_step` would also clear STATUS.PEND one cycle later. The sample step and start fields cross dl_csr as wires into the sample-side commit of dl_mon, which would move by a cycle unless dl_mon took them from the block wiring. `pready` and `m_axis_tvalid` are held low by `rst_n` from the first cycle of reset, and `pslverr` depends on `pilot.foe_bank` and the pend flags of the access cycle. The outputs of dl_mon, dl_frame, dl_grad, dl_interp and dl_ingress have not been reworked in this release, and `coef.load` and `coef.tag` of dl_grad were not listed on the RTL at d1e5963.

The worst slack of a unit in the tables above does not bound a path that leaves it through one of these outputs and ends in another unit. A path through an output with inputs in its cone can hold up to about 1.4 periods of logic between the two flops, because the sending unit is timed with 555 ps before the input and after the output and the receiving unit with 555 ps before its input. The chain from `in.step` of dl_demap through `stat.demap_step` and `regs.commit_done` into the status register of dl_mon crosses three units and can hold up to two periods by the same count. An output behind logic after a flop can take up to 80 % of the period where the reader assumes 20 %. These paths are timed only by `make synth-top`, which has not run on one RTL.

The dl_csr layout (reduced build, `make pnr UNIT=csr`) took five runs. The first, at 14 % utilization with a 158 µm die, stopped in CTS when hold repair reached its default buffer limit with -138 ps open. The second stopped in CTS on an error in the hook that raises that limit. The third, at 25 % utilization with a 120 µm die and the earlier port constraints, repaired hold with 4,843 buffers and finished global route, and its detailed route was stopped at 30 % of the first iteration with 1,487 open violations after 13 minutes at 8.4 GB. The fourth, with the present floorplan (25 % utilization, 12 µm core margin, density 0.45) and the present port constraints, repaired hold with 98 buffers and reached global route after 18 minutes. Its detailed route ended in the first iteration at 80 % with 4,016 violations open and 10.2 GB, without an error message in its log, while the host was short of memory. The fifth, on RTL 3bee085 with the floorplan and constraints of the fourth, was made in two steps with the address space of every process capped at 13 GB (`PNR_MEM_GB=13`) and four threads. It repeated the figures of the fourth up to global route and then finished, and detailed routing went from 6,518 violations after the first iteration to none after the fifth. The steps of the fifth run are given in the following table.

| Step                        | Target                                                 | RTL     | Stage reached | Wall time   | Peak memory | Route DRC violations |
|-----------------------------|--------------------------------------------------------|---------|---------------|-------------|-------------|----------------------|
| Synthesis to global route   | `make pnr UNIT=csr PNR_MEM_GB=13 PNR_TARGETS=grt`      | 3bee085 | global route  | 7 min 0 s   | 1,055 MB    | not routed           |
| Detailed routing to finish  | `make pnr UNIT=csr PNR_MEM_GB=13 'PNR_TARGETS=$(PNR_RESUME_ROUTE)'` | 3bee085 | finish | 40 min 59 s | 11,482 MB | 0 |

Detailed routing took 39 min 27 s of the second step. The figures of the global-route databases of the third and fourth runs and of the routed fifth run are given in the following table. The fifth run is timed on the extracted parasitics (SPEF), the others on placement parasitics.

| Figure, dl_csr                          | Third run, WC   | Third run, BC | Fourth run, WC  | Fourth run, BC | Fifth run, WC     | Fifth run, BC | Target                     |
|-----------------------------------------|-----------------|---------------|-----------------|----------------|-------------------|---------------|----------------------------|
| Stage timed                             | global route    |               | global route    |                | finish            |               | `make pnr-report UNIT=csr` |
| Worst setup slack                       | +346 ps         | +997 ps       | +392 ps         | +981 ps        | +344.1 ps         | +969.0 ps     | `make pnr-report UNIT=csr` |
| Total negative setup slack              |                 |               |                 |                | 0                 |               | `make pnr UNIT=csr` (`6_finish.rpt`) |
| Worst hold slack                        | +0.1 ps         | +0.3 ps       | +24.8 ps        | +1.7 ps        | +51.3 ps          | +14.4 ps      | `make pnr-report UNIT=csr` |
| Setup and hold violation counts         |                 |               |                 |                | 0, 0              |               | `make pnr UNIT=csr` (`6_finish.rpt`) |
| Maximum slew and capacitance violations | 0               | 0             | 0               | 0              | 0                 | 0             | `make pnr-report UNIT=csr` |
| Total power                             | 2.28 mW         | 3.67 mW       | 2.18 mW         | 3.51 mW        | 2.16 mW           | 3.37 mW       | `make pnr-report UNIT=csr` |
| Hold buffers added after CTS            | 4,843           |               | 98              |                | 98                |               | `make pnr UNIT=csr`        |
| Cells without fill and tap cells        | 30,134          |               | 25,369          |                | 25,369            |               | `make pnr-report UNIT=csr` |
| Cell area, utilization                  | 3,941 µm², 31 % |               | 3,587 µm², 29 % |                | 3,587 µm², 29 %   |               | `make pnr-report UNIT=csr` |
| Route DRC violations, nets without wires |                |               |                 |                | 0, 0              |               | `make pnr-report UNIT=csr` |
| Wire length, vias                       |                 |               |                 |                | 254,077 µm, 262,646 |             | `make pnr UNIT=csr` (`5_2_route.log`) |
| Peak memory, wall time of the run       | 8.8 GB, 47 min  |               | not finished    |                | 11.5 GB, 48 min   |               | `make pnr UNIT=csr`        |

Each clock gate of dl_csr drives one CTS buffer. The x1 gate of each 768-flop pilot bank shows an output slew of 45 ps at WC in the third run. The dl_csr netlist of the third run after global route, started from X in Icarus, left reset with every output known and matched the RTL on all 1,058 cycles of `top_regs` after reset (`make gate UNIT=csr GATE_NETLIST=<results>/5_1_grt.odb.v`). The routed netlist of the fifth run, recorded in a worktree of RTL 3bee085 because the dl_csr RTL has changed since, did the same on all 1,058 compared cycles (`make gate UNIT=csr GATE_NETLIST=<results>/6_final.v JOBS=2`, 11 min 8 s and 4,902 MB for the top-level build and the replay). The same build recorded `top_smoke` (`+test=smoke +mu=11 +frames=40`), and the routed netlist matched it on all 5,768 compared cycles with every output known after reset. The netlist of the fourth run has not been replayed.

dl_mon (reduced build) was laid out once with `make pnr UNIT=mon PNR_MEM_GB=13` on RTL 335e33a, with the default floorplan (35 % utilization, 4 µm core margin, density 0.55) and four threads. CTS repaired hold at 98 endpoints with 106 buffers, and detailed routing went from 4,346 violations after the first iteration through 332 and 151 to none after the fourth, in 22 min 33 s. The run finished in 31 min 26 s with a peak of 9,292 MB. Its routed figures, on the extracted parasitics, are given in the following table.

| Figure, dl_mon routed                   | WC              | BC            | Target                               |
|-----------------------------------------|-----------------|---------------|--------------------------------------|
| Worst setup slack                       | +427.5 ps       | +1,379.6 ps   | `make pnr-report UNIT=mon`           |
| Total negative setup slack              | 0               |               | `make pnr UNIT=mon` (`6_finish.rpt`) |
| Worst hold slack                        | +29.1 ps        | +5.8 ps       | `make pnr-report UNIT=mon`           |
| Setup and hold violation counts         | 0, 0            |               | `make pnr UNIT=mon` (`6_finish.rpt`) |
| Maximum slew and capacitance violations | 0               | 0             | `make pnr-report UNIT=mon`           |
| Total power                             | 3.23 mW         | 5.30 mW       | `make pnr-report UNIT=mon`           |
| Cells without fill and tap cells        | 27,436          |               | `make pnr-report UNIT=mon`           |
| Cell area, utilization                  | 3,744 µm², 37 % |               | `make pnr-report UNIT=mon`           |
| Route DRC violations, nets without wires | 0, 0           |               | `make pnr-report UNIT=mon`           |
| Wire length, vias                       | 91,369 µm, 237,114 |            | `make pnr UNIT=mon` (`5_2_route.log`) |
| Widest gated bank                       | 688 flops (`u_snr.u_step_gate`) |  | `make pnr-report UNIT=mon`       |
| Peak memory, wall time of the run       | 9.3 GB, 31 min  |               | `make pnr UNIT=mon`                  |

The routed dl_mon netlist, recorded in a worktree of RTL 335e33a because the dl_mon RTL has changed since, left reset with every output known and matched the RTL on all 1,058 compared cycles of `top_regs` (`make gate UNIT=mon GATE_NETLIST=<results>/6_final.v JOBS=2`, 10 min 44 s and 4,903 MB), and all 5,768 compared cycles of `top_smoke` recorded with the same build. Both routed netlists are therefore checked against the RTL they were laid out from and not against this release.

The layouts of this release were made from the `make synth` netlists of RTL 0270b7b, one `make pnr UNIT=<unit>` run per unit, with eight threads unless the target says otherwise. dl_mon ran beside the dl_foe run, and dl_foe was stopped after global route. dl_frame ran out of its 22 GB cap in the second iteration of detailed routing, after a peak of 21.1 GB in the first. The figures of both are on placement parasitics after global route. A first run of dl_mon and dl_frame side by side, with four threads and a 12 GB cap each, ran out of memory in detailed routing after global route, which both had passed with no negative slack. The routed netlists were replayed from X against `top_smoke` with `make gate UNIT=<unit> GATE_TEST=smoke`, and in both replays (flops held at 0 and at 1 through reset) every output was known from the first cycle after reset and no compared cycle mismatched. The figures are given in the following table.

| Figure, RTL 0270b7b                      | dl_csr              | dl_mon              | dl_ted               | dl_frame (global route) | dl_foe (global route)   |
|------------------------------------------|---------------------|---------------------|----------------------|-------------------------|-------------------------|
| Target                                   | `make pnr UNIT=csr` | `make pnr UNIT=mon` | `make pnr UNIT=ted`  | `make pnr UNIT=frame PNR_MEM_GB=22` | `make pnr UNIT=foe PNR_CORES=4 PNR_TARGETS=grt` |
| Cells after synthesis, after layout      | 22,315, 25,487      | 45,089, 44,607      | 48,185, 46,856       | 60,544, not routed      | 203,541, 195,196        |
| Worst setup slack WC, BC                 | +636.1, +1,118.7 ps | +269.1, +1,311.5 ps | +1,207.9, +1,708.9 ps | +108.6, +1,436.6 ps     | +271.1, +1,262.9 ps     |
| Worst hold slack WC, BC                  | +45.5, +33.3 ps     | +12.0, +1.4 ps      | +63.9, +33.2 ps      | +0.7, +0.2 ps           | +29.6, +0.1 ps          |
| Slew and capacitance violations          | 0                   | 0                   | 0                    | 4 slew at WC, 4 at BC   | 0                       |
| Hold buffers added after CTS             | none needed         | 41                  | 35                   | not recorded            | 1,219                   |
| Violations after each routing iteration  | 6,463, 961, 494, 25, 6, 5, 5, 0 | 7,579, 656, 298, 4, 0 | 8,406, 758, 346, 3, 0 | 12,380 after the first, out of memory at 60 % of the second | not routed |
| Route DRC violations, nets without wires | 0, 0                | 0, 0                | 0, 0                 | not routed              | not routed              |
| Cell area, utilization                   | 3,613 µm², 28 %     | 5,886 µm², 36 %     | 6,214 µm², 35 %      | not recorded            | 24,618 µm², 35 %        |
| Total power WC, BC                       | 2.19, 3.41 mW       | 6.81, 11.3 mW       | 4.65, 7.52 mW        | not routed              | not routed              |
| Routed netlist replaying `top_smoke`     | equal, 6,284 cycles | equal, 6,284 cycles | equal, 6,271 cycles  | not replayed            | not replayed            |
| Wall time, peak memory                   | 52 min, 12.4 GB     | 68 min, 15.6 GB     | 50 min, 15.7 GB      | 73 min, 21.9 GB         | 95 min, 4.7 GB          |

The other units have not been laid out (KI-337). Plain `make pnr` has not been run over all twelve units.
