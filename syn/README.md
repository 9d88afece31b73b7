# Unit synthesis flow

## 1. Design of the flow

Every unit is synthesized on its own with the OpenROAD-flow-scripts synthesis step for ASAP7 and then timed with OpenSTA at the slow corner. Yosys reads the RTL through the slang front end with `--allow-toplevel-iface-ports`, so the unit keeps its interface ports and each interface member becomes a flat port named after it (for example `cpr.step`). The design is flattened and mapped with ABC against the RVT libraries. The RAM wrappers hold only a behavioral array. An array of up to 16,384 bits is built from flops, and a larger one is cut to one row and listed in `synth_mocked_memories.txt`, so its cells and paths are missing from the results.

The files are listed in the following table.

| File                 | Contents                                                      |
|----------------------|---------------------------------------------------------------|
| `common.mk`          | Settings shared by every unit: platform, corner, front end    |
| `<unit>/config.mk`   | Design name and file lists of one unit                        |
| `constraints.sdc`    | Clock, boundary delays and the reset and step exceptions      |
| `run_unit.sh`        | Synthesis with a time limit, timing and a summary line        |
| `sta.tcl`            | Worst path, endpoint list, worst and total negative slack     |
| `synth.mk`           | The `synth`, `synth-<unit>` and `synth-summary` targets       |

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

A unit is built from the repository root as shown below. `SYN_BUILD` selects `reduced` (the default, with `DL_REDUCED`) or `full`, and `ABC_AREA=1` selects the shorter area mapping script of the flow, which gives slower logic than the default speed script.

```
make synth-err SYN_BUILD=reduced
make synth SYN_BUILD=reduced
make synth-summary
```

The reports of a unit are placed in `$(BUILD)/syn/reports/asap7/dl_<unit>/<build>/`. They contain `synth_stat.txt` (cells and area), `sta_worst.rpt` (the worst path), `sta_endpoints.rpt` (the worst path to each endpoint) and `summary.txt`, whose line gives the cell count, the worst slack in picoseconds, the number of failing endpoints, the number of cut memories and the start and end of the worst path.

A full-size run of the largest units needs more memory than a 24 GB host holds, and the units are therefore run one after another with a time limit (`SYN_LIMIT`, one hour by default).
