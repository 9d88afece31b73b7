#!/usr/bin/env python3
# =============================================================================
# report.py : summary of one layout run
# =============================================================================

import argparse
import pathlib
import re
import shlex
import subprocess
import sys

# -----------------------------------------------------------------------------
# Stages, latest first
# -----------------------------------------------------------------------------
STAGES = [
    ("finish", "6_final.odb"),
    ("route", "5_route.odb"),
    ("global route", "5_1_grt.odb"),
    ("cts", "4_cts.odb"),
    ("place", "3_place.odb"),
    ("floorplan", "2_floorplan.odb"),
]
CORNERS = ("WC", "BC")
ROUTED = ("finish", "route")


class ReportError(Exception):
    pass


def stage_reached(results):
    for name, odb in STAGES:
        if (results / odb).is_file():
            return name, odb
    raise ReportError(f"no layout database in {results}")


def run_corners(flow, odb, script):
    command = shlex.split(flow) + [
        "run",
        f"RUN_SCRIPT={script}",
        f"PNR_ODB={odb}",
        "RUN_LOG_NAME_STEM=pnr_corners",
    ]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise ReportError(f"corner timing failed:\n{result.stdout[-2000:]}{result.stderr[-2000:]}")
    return result.stdout


def sections(text):
    found = {}
    for match in re.finditer(r"^pnr_begin (.+?)\n(.*?)^pnr_end \1$", text, re.S | re.M):
        found[match.group(1)] = match.group(2)
    return found


def need(found, key):
    if key not in found:
        raise ReportError(f"section '{key}' missing from the corner report")
    return found[key]


# -----------------------------------------------------------------------------
# Parsers
# -----------------------------------------------------------------------------
def parse_slack(text, key):
    match = re.search(r"^\s*core_clock\s+(-?[0-9.]+)\s*$", text, re.M)
    if not match:
        raise ReportError(f"no clock slack in section '{key}'")
    return float(match.group(1))


def parse_power(text, key):
    match = re.search(r"^Total\s+\S+\s+\S+\s+\S+\s+(\S+)", text, re.M)
    if not match:
        raise ReportError(f"no total power in section '{key}'")
    return float(match.group(1))


def parse_area(text):
    match = re.search(r"Design area\s+([0-9.]+)\s+\S+\s+([0-9.]+)% utilization", text)
    if not match:
        raise ReportError("no design area line")
    return float(match.group(1)), float(match.group(2))


def parse_cells(text):
    cells = re.search(r"^cells (\d+)$", text, re.M)
    unrouted = re.search(r"^nets_without_wires (\d+)$", text, re.M)
    if not cells or not unrouted:
        raise ReportError("no cell or net count")
    return int(cells.group(1)), int(unrouted.group(1))


def parse_electrical(text, key):
    slew = re.search(r"^max_slew_violations (\d+)$", text, re.M)
    cap = re.search(r"^max_cap_violations (\d+)$", text, re.M)
    if not slew or not cap:
        raise ReportError(f"no violation counts in section '{key}'")
    return int(slew.group(1)), int(cap.group(1))


def parse_gates(text):
    gates = [(int(flops), int(loads), name)
             for name, loads, flops in re.findall(r"^gate (\S+) loads (\d+) flops (\d+)$", text, re.M)]
    return max(gates) if gates else None


def peak_memory(logs):
    peaks = []
    for log in sorted(logs.glob("[0-9]_*.log")):
        for match in re.finditer(r"Peak memory: (\d+)KB", log.read_text(errors="replace")):
            peaks.append((int(match.group(1)) // 1024, log.stem))
    return max(peaks) if peaks else None


def parse_drc(reports):
    report = reports / "5_route_drc.rpt"
    if not report.is_file():
        raise ReportError(f"{report} missing")
    text = report.read_text()
    count = len(re.findall(r"^\s*violation type", text, re.M | re.I))
    if count == 0 and text.strip():
        raise ReportError(f"{report} holds no violation the parser knows")
    return count


# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
# A unit passes only when the flow finished and the routed database has no
# unrouted net, no route DRC violation, no negative setup or hold slack and
# no slew or capacitance violation at either corner.
def misses(flow_status, stage, slacks, electrical, unrouted, drc):
    found = []
    if flow_status == 124:
        found.append("stopped at its time limit")
    elif flow_status != 0:
        found.append(f"flow exit status {flow_status}")
    if stage not in ROUTED:
        found.append(f"not routed, stopped after {stage}")
    for key, slack in slacks.items():
        if slack < 0:
            found.append(f"{key} slack {slack:.1f} ps")
    for corner, (slew, cap) in electrical.items():
        if slew or cap:
            found.append(f"{slew} slew and {cap} capacitance violations at {corner}")
    if unrouted:
        found.append(f"{unrouted} nets without wires")
    if drc:
        found.append(f"{drc} route DRC violations")
    return found


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flow", required=True)
    parser.add_argument("--design", required=True)
    parser.add_argument("--flow-status", type=int, default=0)
    parser.add_argument("--run", default="")
    parser.add_argument("--results", type=pathlib.Path, required=True)
    parser.add_argument("--reports", type=pathlib.Path, required=True)
    parser.add_argument("--logs", type=pathlib.Path, required=True)
    args = parser.parse_args()

    args.reports.mkdir(parents=True, exist_ok=True)
    verdict_file = args.reports / "pnr_verdict.txt"
    run = f" ({args.run})" if args.run else ""
    script = pathlib.Path(__file__).resolve().with_name("corners.tcl")
    try:
        stage, odb = stage_reached(args.results)
        output = run_corners(args.flow, odb, script)
        found = sections(output)
        parasitics = re.search(r"^pnr_parasitics (\w+)", output, re.M)
        if not parasitics:
            raise ReportError("parasitics source missing from the corner report")
        rows = [("stage reached", stage), ("parasitics", parasitics.group(1))]
        slacks = {}
        for corner in CORNERS:
            for check in ("setup", "hold"):
                key = f"{check} {corner}"
                slacks[key] = parse_slack(need(found, key), key)
                rows.append((f"worst {check} slack {corner} (ps)", f"{slacks[key]:.1f}"))
            key = f"power {corner}"
            rows.append((f"total power {corner} (W)", f"{parse_power(need(found, key), key):.3e}"))
        electrical = {}
        for corner in CORNERS:
            key = f"electrical {corner}"
            electrical[corner] = parse_electrical(need(found, key), key)
            rows.append((f"max slew / cap violations {corner}", "{} / {}".format(*electrical[corner])))
        cells, unrouted = parse_cells(need(found, "cells"))
        rows.append(("cells (no fill or tap)", str(cells)))
        gate = parse_gates(need(found, "clock gates"))
        if gate:
            rows.append(("widest gated bank", f"{gate[2]}: {gate[0]} flops, {gate[1]} loads on the gate output"))
        peak = peak_memory(args.logs)
        if peak:
            rows.append(("peak memory of a stage (MB)", f"{peak[0]} ({peak[1]})"))
        area, utilization = parse_area(need(found, "area"))
        rows.append(("cell area (um^2)", f"{area:.1f}"))
        rows.append(("utilization (%)", f"{utilization:.1f}"))
        drc = 0
        if stage in ROUTED:
            drc = parse_drc(args.reports)
            rows.append(("nets without wires", str(unrouted)))
            rows.append(("route DRC violations", str(drc)))
        else:
            unrouted = 0
            rows.append(("route DRC violations", "not routed"))
        failed = misses(args.flow_status, stage, slacks, electrical, unrouted, drc)
    except ReportError as error:
        print(f"pnr report: {error}", file=sys.stderr)
        reason = str(error).splitlines()[0]
        if args.flow_status:
            reason = f"flow exit status {args.flow_status}, {reason}"
        verdict_file.write_text(f"{args.design} fail: {reason}{run}\n")
        return 1

    figures = ", ".join(f"{key} {value:+.1f} ps" for key, value in slacks.items())
    if failed:
        verdict = f"{args.design} fail: {'; '.join(failed)}; {figures}{run}"
    else:
        verdict = f"{args.design} pass: routed, {drc} route DRC violations, {figures}{run}"
    rows.append(("verdict", "fail" if failed else "pass"))
    lines = [f"{name:<32} {value}" for name, value in rows]
    (args.reports / "pnr_summary.txt").write_text("\n".join(lines) + "\n")
    verdict_file.write_text(verdict + "\n")
    print("\n".join(lines))
    print(verdict)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
