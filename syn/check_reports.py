#!/usr/bin/env python3
"""Reads the flow's reports of one synthesis or layout run and fails on a missing report
or section, an unparsed line or any violation."""

import argparse
import json
import re
import sys
from pathlib import Path

SYNTH_CLOCKS = ["core_clk", "rx_clk0", "rx_clk1", "rx_clk2"]
LINK_CLOCKS = {"ldr_top": SYNTH_CLOCKS, "ldr_link_pnr": ["core_clk", "rx_clk0"]}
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
def read_slack(check, path, checks, corners):
    """Parses lines written by synth_timing.tcl or layout_timing.tcl."""
    text = check.read(path)
    if text is None:
        return {}, []
    slack = {}
    notes = []
    ended = False
    for line in text.splitlines():
        fields = line.split()
        if ended or not fields:
            check.fail(f"{path}: unexpected line {line!r}")
        elif fields == ["end"]:
            ended = True
        elif fields[0] in checks and corners and len(fields) in (4, 6) and fields[1] in corners:
            key = (fields[0], fields[1], fields[2])
            slack[key] = None if fields[3] == "none" else float(fields[3])
            if len(fields) == 6:
                notes.append(f"{' '.join(key)} {fields[3]} ps from {fields[4]} to {fields[5]}")
        elif fields[0] in checks and not corners and len(fields) in (3, 5):
            key = (fields[0], "WC", fields[1])
            slack[key] = None if fields[2] == "none" else float(fields[2])
            if len(fields) == 5:
                notes.append(f"{' '.join(key)} {fields[2]} ps from {fields[3]} to {fields[4]}")
        elif fields[0] == "check":
            check.fail(f"{path}: {line[6:]}")
        elif fields[0] == "unrouted" and len(fields) == 2 and fields[1].isdigit():
            slack[("unrouted",)] = int(fields[1])
        else:
            check.fail(f"{path}: unparsed line {line!r}")
    if not ended:
        check.fail(f"{path}: report ends early")
    return slack, notes


def expect_slack(check, slack, keys):
    for key in keys:
        if key not in slack:
            check.fail(f"no {' '.join(key)} slack in the report")
        elif slack[key] is None:
            check.fail(f"no path for {' '.join(key)}")
        elif slack[key] < 0:
            check.fail(f"negative {' '.join(key)} slack {slack[key]} ps")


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
    slack, notes = read_slack(check, root / "synth_timing.txt", {"setup"}, None)
    expect_slack(check, slack, [("setup", "WC", clock) for clock in SYNTH_CLOCKS])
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

    slack, notes = read_slack(check, root / "layout_timing.txt", {"setup", "hold"}, {"WC", "BC"})
    clocks = LINK_CLOCKS.get(design, ["core_clk"])
    expect_slack(check, slack, [(kind, corner, clock) for kind in ("setup", "hold")
                                for corner in ("WC", "BC") for clock in clocks])
    if slack.get(("unrouted",)) != 0:
        check.fail(f"unrouted nets: {slack.get(('unrouted',), 'not reported')}")

    check_port_delays(check, results / "6_final.sdc", port_bits(check, results / "6_final.v", design))

    worst = {}
    for (kind, corner, _), value in ((k, v) for k, v in slack.items() if len(k) == 3):
        if value is not None:
            worst[(kind, corner)] = min(value, worst.get((kind, corner), value))
    figures = " ".join(f"{kind} {corner} {worst.get((kind, corner), 'none')}"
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
