#!/usr/bin/env python3
"""Start-time sweep of the frame clock testbench over seeds, bands, scenarios and link edges."""

import argparse
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

SYNC = re.compile(r"synchronized at frame \d+, ([0-9.]+) frames after the last reset release")
JOIN = re.compile(r"rejoined at frame \d+, ([0-9.]+) frames after its reset release")
BANDS = {
    "wide": ["+narrow=0", "+bound=4", "+phase3=-1"],
    "narrow": ["+narrow=1", "+bound=3", "+phase3=0.09375"],
}
LIMIT = 8.0


def run(binary, frames, band, scenario, edges, seed):
    # Odd seeds draw each rate from ±100 ppm, even seeds take one of the 16 sign combinations.
    args = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", *BANDS[band],
            f"+scenario={scenario}", f"+seed={seed}", f"+frames={frames}",
            f"+name={scenario}:{band}:{seed}:{edges}"]
    if edges == "exact":
        args.append("+exact")
    if seed % 2 == 0:
        args.append(f"+signs={(seed // 2) % 16}")
    result = subprocess.run(args, capture_output=True, text=True, check=False)
    text = result.stdout + result.stderr
    sync = SYNC.search(text)
    join = JOIN.search(text)
    passed = result.returncode == 0 and "PASS" in text
    failure = ""
    if not passed:
        failure = next((line for line in text.splitlines() if line.startswith("FAIL")),
                       f"exit status {result.returncode}")
    return (band, scenario, edges, seed, float(sync.group(1)) if sync else None,
            float(join.group(1)) if join else None, failure)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("binary")
    parser.add_argument("--seeds", type=int, default=2000)
    parser.add_argument("--first", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--frames", type=int, default=12)
    parser.add_argument("--bands", default="wide,narrow")
    parser.add_argument("--scenarios", default="twofaced,silent,latejoin_twofaced")
    parser.add_argument("--edges", default="rounded,exact")
    options = parser.parse_args()

    # Seeds run in the outer loop, so that an interrupted sweep has covered every case alike.
    cases = [(band, scenario, edges, seed)
             for seed in range(options.first, options.first + options.seeds)
             for band in options.bands.split(",")
             for scenario in options.scenarios.split(",")
             for edges in options.edges.split(",")]
    groups = {}
    bad = 0
    done = 0
    with ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for band, scenario, edges, seed, sync, join, failure in pool.map(
                lambda case: run(options.binary, options.frames, *case), cases):
            group = groups.setdefault((band, scenario, edges), {
                "sync": (-1.0, 0), "join": (-1.0, 0), "runs": 0, "failed": 0})
            group["runs"] += 1
            if sync is not None and sync > group["sync"][0]:
                group["sync"] = (sync, seed)
            if join is not None and join > group["join"][0]:
                group["join"] = (join, seed)
            if failure or sync is None or sync > LIMIT:
                group["failed"] += 1
                bad += 1
                print(f"FAIL {scenario}:{band}:{seed}:{edges}: {failure or 'no start'}",
                      flush=True)
            done += 1
            if done % (len(groups) * 100) == 0:
                summary(groups, f"after {done} runs")

    summary(groups, "final")
    if bad:
        print(f"FAIL frame-start-sweep: {bad} of {len(cases)} runs")
        return 1
    print(f"PASS frame-start-sweep: {len(cases)} runs, every start within {LIMIT:.0f} frames")
    return 0


def summary(groups, title):
    print(title, flush=True)
    for (band, scenario, edges), group in sorted(groups.items()):
        line = (f"{scenario:18} {band:6} {edges:7} runs {group['runs']:5} failed "
                f"{group['failed']:4} worst start {group['sync'][0]:.2f} frames (seed "
                f"{group['sync'][1]})")
        if group["join"][0] >= 0:
            line += f", worst join {group['join'][0]:.2f} frames (seed {group['join'][1]})"
        print(line, flush=True)


if __name__ == "__main__":
    sys.exit(main())
