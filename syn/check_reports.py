#!/usr/bin/env python3
"""Reads the flow's reports of one synthesis or layout run and fails on a missing report
or section, an unparsed line or any violation."""

import argparse
import json
import re
import sys
from pathlib import Path

SYNTH_CLOCKS = ["core_clk", "rx_clk0", "rx_clk1", "rx_clk2"]
DESIGN_CLOCKS = {"ldr_top": SYNTH_CLOCKS, "ldr_link_lint": ["core_clk", "rx_clk0"]}
CLOCK_PORTS = re.compile(r"^(clk_i|rx_clk_i(\[\d+\])?)$")
LAYOUT_STEPS = [
    "1_2_yosys", "2_1_floorplan", "3_3_place_gp", "3_4_place_resized", "3_5_place_dp",
    "4_1_cts", "5_1_grt", "5_2_route", "6_report",
]
STEP_TIME = re.compile(
    r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB")


class Check:
    def __init__(self):
        self.errors = []

    def fail(self, text):
        self.errors.append(text)

    def read(self, path):
        if not path.is_file():
            self.fail(f"missing report {path}")
            return None
        return path.read_text()


def single_dir(check, root, what):
    matches = sorted(p for p in root.glob(f"{what}/asap7/*/*") if p.is_dir())
    if len(matches) != 1:
        check.fail(f"expected one {what} folder under {root}, found {len(matches)}")
        return None
    return matches[0]


# SLACK REPORTS
def read_slack(check, path, corners):
    """Parses the lines written by synth_timing.tcl (no corner) or layout_timing.tcl."""
    text = check.read(path)
    if text is None:
        return {}, []
    slack = {}
    notes = []
    ended = False
    for line in text.splitlines():
        fields = line.split()
        if corners is None and fields[:1] == ["setup"]:
            fields.insert(1, "WC")
        if ended or not fields:
            check.fail(f"{path}: unexpected line {line!r}")
        elif fields == ["end"]:
            ended = True
        elif (fields[0] in ("setup", "hold") and fields[1] in (corners or ["WC"])
              and (len(fields) == 5 and fields[4] == "none" or len(fields) == 7)):
            key = tuple(fields[:4])
            slack[key] = None if fields[4] == "none" else float(fields[4])
            if slack[key] is not None:
                notes.append(f"{' '.join(key)} {fields[4]} ps from {fields[5]} to {fields[6]}")
        elif fields[0] == "check":
            check.fail(f"{path}: {line[6:]}")
        elif fields[0] == "unrouted" and len(fields) == 2 and fields[1].isdigit():
            slack[("unrouted",)] = int(fields[1])
        else:
            check.fail(f"{path}: unparsed line {line!r}")
    if not ended:
        check.fail(f"{path}: report ends early")
    return slack, notes


def expect_slack(check, slack, checks, corners, clocks):
    """Every clock and every crossing with the core clock must have a path with no negative
    slack. Hold is not checked on crossings, and receive clocks never meet each other."""
    for kind in checks:
        for corner in corners:
            for launch in clocks:
                for capture in clocks:
                    key = (kind, corner, launch, capture)
                    crossing = launch != capture
                    wanted = not crossing or (kind == "setup" and "core_clk" in (launch, capture))
                    if key not in slack:
                        check.fail(f"no {' '.join(key)} line in the report")
                    elif wanted and slack[key] is None:
                        check.fail(f"no path for {' '.join(key)}")
                    elif not wanted and slack[key] is not None:
                        check.fail(f"unexpected path for {' '.join(key)}")
                    elif wanted and slack[key] < 0:
                        check.fail(f"negative {' '.join(key)} slack {slack[key]} ps")


def worst(slack, kind, corner):
    values = [v for k, v in slack.items() if k[:2] == (kind, corner) and v is not None]
    return min(values) if values else None


# SYNTHESIS
def synth_cells(check, reports):
    text = check.read(reports / "synth_stat.txt")
    if text is None:
        return None, None
    # a hierarchical netlist lists every module first and the whole design last
    cells = re.findall(r"^\s+(\d+)\s+\S+\s+cells$", text, re.M)
    area = re.findall(r"Chip area for (?:top )?module '\\?\S+': ([\d.]+)", text)
    if not cells or not area:
        check.fail("synth_stat.txt has no cell count or area")
        return None, None
    return int(cells[-1]), float(area[-1])


def check_synth(check, root):
    reports = single_dir(check, root, "reports")
    if reports is None:
        return
    cells, area = synth_cells(check, reports)
    slack, notes = read_slack(check, root / "synth_timing.txt", None)
    expect_slack(check, slack, ["setup"], ["WC"], SYNTH_CLOCKS)
    print(f"synth: {cells} cells, {area} um2")
    for note in notes:
        print(f"  {note}")


# LAYOUT
def step_figures(check, logs):
    elapsed = 0.0
    peak = 0
    for step in LAYOUT_STEPS:
        text = check.read(logs / f"{step}.log")
        if text is None:
            continue
        times = STEP_TIME.findall(text)
        if not times:
            check.fail(f"{step}.log has no elapsed time")
        for hours, minutes, seconds, memory in times:
            elapsed += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
            peak = max(peak, int(memory))
    return elapsed, peak


def metric(check, logs, step, name):
    path = logs / f"{step}.json"
    text = check.read(path)
    if text is None:
        return None
    values = json.loads(text)
    if name not in values:
        check.fail(f"{path} has no {name}")
        return None
    return values[name]


def port_bits(check, netlist, design):
    text = check.read(netlist)
    if text is None:
        return []
    module = re.search(rf"^module {re.escape(design)}\b.*?;(.*?)^endmodule", text, re.M | re.S)
    if not module:
        check.fail(f"{netlist} has no module {design}")
        return []
    bits = []
    for kind, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?(\S+);", module.group(1), re.M):
        if msb:
            low, high = sorted((int(msb), int(lsb)))
            bits += [(kind, f"{name}[{i}]") for i in range(low, high + 1)]
        else:
            bits.append((kind, name))
    return bits


def check_port_delays(check, sdc_path, bits):
    text = check.read(sdc_path)
    if text is None:
        return
    seen = set()
    # write_sdc puts one port and one of -min or -max on every delay command
    for kind, bound, port in re.findall(
            r"^set_(input|output)_delay .*?-(min|max) .*?\[get_ports \{(\S+)\}\]", text, re.M):
        seen.add((kind, bound, port))
    for kind, port in bits:
        if CLOCK_PORTS.match(port):
            continue
        for bound in ("min", "max"):
            if (kind, bound, port) not in seen:
                check.fail(f"{kind} port {port} has no {bound} delay")


def check_layout(check, root):
    reports = single_dir(check, root, "reports")
    logs = single_dir(check, root, "logs")
    results = single_dir(check, root, "results")
    if reports is None or logs is None or results is None:
        return
    design = results.parent.name
    elapsed, peak = step_figures(check, logs)

    drc = metric(check, logs, "5_2_route", "detailedroute__route__drc_errors")
    if drc is not None and drc != 0:
        check.fail(f"{drc} router DRC violations")
    drc_report = check.read(reports / "5_route_drc.rpt")
    if drc_report and drc_report.strip():
        check.fail("5_route_drc.rpt lists violations")
    cells = metric(check, logs, "6_report", "finish__design__instance__count")
    area = metric(check, logs, "6_report", "finish__design__instance__area")
    for name in ("finish__timing__drv__max_slew", "finish__timing__drv__max_cap",
                 "finish__timing__drv__max_fanout"):
        value = metric(check, logs, "6_report", name)
        if value:
            check.fail(f"{name} is {value}")

    slack, notes = read_slack(check, root / "layout_timing.txt", ["WC", "BC"])
    clocks = DESIGN_CLOCKS.get(design, ["core_clk"])
    expect_slack(check, slack, ["setup", "hold"], ["WC", "BC"], clocks)
    if slack.get(("unrouted",)) != 0:
        check.fail(f"unrouted nets: {slack.get(('unrouted',), 'not reported')}")

    check_port_delays(check, results / "6_final.sdc", port_bits(check, results / "6_final.v", design))

    figures = ", ".join(f"{kind} {corner} {worst(slack, kind, corner)}"
                        for kind in ("setup", "hold") for corner in ("WC", "BC"))
    print(f"{design}: {cells} cells, {area} um2, {figures} ps, DRC {drc}, "
          f"{elapsed / 60:.1f} min, peak {peak / 1048576:.1f} GB")
    for note in notes:
        print(f"  {note}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["synth", "pnr"])
    parser.add_argument("root", type=Path, help="WORK_HOME of the flow run")
    args = parser.parse_args()
    check = Check()
    if args.mode == "synth":
        check_synth(check, args.root)
    else:
        check_layout(check, args.root)
    for error in check.errors:
        print(f"FAIL {error}", file=sys.stderr)
    return 1 if check.errors else 0


if __name__ == "__main__":
    sys.exit(main())
