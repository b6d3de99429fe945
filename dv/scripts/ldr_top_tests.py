#!/usr/bin/env python3
"""Run the four-channel top-level tests, apply the known-failure list, print the figures."""

import argparse
import glob
import concurrent.futures
import os
import re
import subprocess
import sys
import time

# name, build folder, seed, wall-clock limit in seconds, and the test the binary runs
# when the name is not the test's own
TESTS = [
    ("top_rw_basic", "frame512", 1, 900, None),
    ("top_fresh_byte_write", "frame512", 2, 900, None),
    ("top_rw_random", "frame512", 3, 900, None),
    ("top_order", "frame512", 4, 900, None),
    ("top_illegal_bursts", "frame512", 5, 900, None),
    ("top_burst_split", "frame512", 6, 900, None),
    ("top_fault_crc", "frame512", 7, 900, None),
    ("top_fault_two_faced_share", "frame512", 8, 900, None),
    ("top_fault_share", "frame512", 9, 900, None),
    ("top_fault_skew_share", "frame512", 10, 900, None),
    ("top_rx_reset", "frame512", 11, 900, None),
    ("top_core_reset", "frame512", 12, 900, None),
    ("top_sync_clean", "frame512", 13, 900, None),
    ("top_sync_silent", "frame512", 14, 900, None),
    ("top_sync_two_faced", "frame512", 15, 900, None),
    ("top_skew_two_faced", "frame512", 16, 900, None),
    ("top_skew_early_late", "frame512", 17, 900, None),
    ("top_throughput", "frame512", 18, 900, None),
    ("top_throughput_full", "frame4096", 19, 900, "top_throughput"),
]

SIM_ARGS = ["+verilator+rand+reset+2"]

# Wall-clock seconds of each test at frame 512 in a coverage run, to start the longest
# first when the build folder has no times of its own. The frame-4096 tests are not
# listed and take a tenth of their limit, which puts them first.
SECONDS = {"top_uncorr_rebuild": 86, "top_rejoin_cycle": 51, "top_reint_scrub": 46,
           "top_regs_reset": 45, "top_scrub_cover": 36, "top_regs_commit": 27,
           "top_scrub_repair": 22, "top_uncorr_scrub": 19, "top_rejoin_excluded": 18,
           "top_erasure_second": 17, "top_self_distrust": 16, "top_stream_all": 16,
           "top_skew_early_late": 14, "top_restart_read": 14, "top_scx_crc": 14,
           "top_ctrl_crc": 14, "top_skew_two_faced": 13, "top_restart_write": 13,
           "top_regs_lockstep": 13, "top_scx_two_faced": 12, "top_core_reset_short": 12,
           "top_irq_excluded": 11, "top_burst_split_stream": 10, "top_regs_slverr": 9,
           "top_sync_clean": 8, "top_rw_random": 7, "top_burst_split": 7, "top_rx_reset": 6,
           "top_core_reset": 6, "top_sync_two_faced": 6, "top_throughput": 6,
           "top_partial_excluded": 6, "top_fresh_partial_faulty": 6, "top_fault_crc": 5,
           "top_fault_two_faced_share": 5, "top_sync_silent": 5, "top_start_dead": 5,
           "top_illegal_bursts": 4, "top_rw_basic": 3, "top_order": 3, "top_fault_share": 3,
           "top_fault_skew_share": 3, "top_fresh_byte_write": 2}


def load_lists(folder):
    """Further tests from dv/top/tests_*.lst, one 'name build seed limit [test]' line each.

    The build is a folder under the build directory, or a bare frame length for the
    one-group build of that length.
    """
    tests = []
    for path in sorted(glob.glob(os.path.join(folder, "tests_*.lst"))):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if not fields:
                    continue
                if len(fields) not in (4, 5):
                    raise SystemExit(f"{path}: cannot parse '{line.strip()}'")
                build = f"frame{fields[1]}" if fields[1].isdigit() else fields[1]
                test = fields[4] if len(fields) == 5 else None
                tests.append((fields[0], build, int(fields[2]), int(fields[3]), test))
    return tests


def load_seconds(path):
    seconds = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                name, _, value = line.partition("\t")
                seconds[name] = float(value)
    return seconds


def load_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name.rstrip(":")] = reason.strip()
    return known


def run_one(build, name, folder, seed, limit, test):
    binary = os.path.join(build, folder, "ldr_tb_top")
    test = test or name
    log_path = os.path.join(build, "logs", f"{name}.log")
    coverage = os.path.join(build, "logs", f"{name}.dat")
    args = [binary, f"+test={test}", f"+seed={seed}", f"+verilator+seed+{seed}",
            f"+verilator+coverage+file+{coverage}"] + SIM_ARGS
    start = time.time()
    try:
        result = subprocess.run(args, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, timeout=limit,
                                check=False, text=True, errors="replace")
        output = result.stdout
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or "") if isinstance(expired.stdout, str) else ""
        output += f"\ntime-out after {limit} s\n"
        code = -1
    except OSError as error:
        output = f"cannot run {binary}: {error}\n"
        code = -1
    with open(log_path, "w", encoding="utf-8") as handle:
        handle.write(output)
    passed = code == 0 and f"PASS {test}" in output
    metrics = {}
    for match in re.finditer(r"^METRIC (\S+) (\S+)$", output, re.M):
        metrics[match.group(1)] = float(match.group(2))
    reason = ""
    if not passed:
        errors = [line for line in output.splitlines() if "ERROR" in line or "Fatal" in line or "time-out" in line]
        reason = errors[0].strip() if errors else f"exit code {code}"
    return name, folder, passed, reason, metrics, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--builds", nargs="*", help="run only the tests of these build folders")
    options = parser.parse_args()

    TESTS.extend(load_lists(os.path.dirname(os.path.abspath(options.known))))
    os.makedirs(os.path.join(options.build, "logs"), exist_ok=True)
    known = load_known(options.known)
    selected = [t for t in TESTS if (not options.only or t[0] in options.only) and
                (not options.builds or t[1] in options.builds)]
    for name in known:
        if name not in [t[0] for t in TESTS]:
            print(f"known-failure list names no test {name}")
            return 1

    # longest first, by the last run's times where there are any
    history = load_seconds(os.path.join(options.build, "logs", "seconds.tsv"))
    selected.sort(key=lambda t: -history.get(t[0], SECONDS.get(t[0], t[3] / 10)))

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_one, options.build, *t) for t in selected]
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())
    order = [t[0] for t in TESTS]
    results.sort(key=lambda r: order.index(r[0]))
    with open(os.path.join(options.build, "logs", "seconds.tsv"), "w", encoding="utf-8") as handle:
        handle.writelines(f"{r[0]}\t{r[5]:.0f}\n" for r in results)

    passed = failed = known_failed = 0
    for name, _, ok, reason, _, seconds in results:
        if ok and name in known:
            print(f"UNEXPECTED PASS {name}")
            failed += 1
        elif ok:
            print(f"PASS {name} ({seconds:.0f} s)")
            passed += 1
        elif name in known:
            print(f"KNOWN FAIL {name}: {known[name]}")
            known_failed += 1
        else:
            print(f"FAIL {name}: {reason}")
            failed += 1

    # FIGURES
    latency_min = [r[4]["latency_min"] for r in results if "latency_min" in r[4]]
    latency_max = [r[4]["latency_max"] for r in results if "latency_max" in r[4]]
    latency_n = sum(r[4].get("latency_count", 0) for r in results)
    variance = max([r[4]["latency_variance"] for r in results if "latency_variance" in r[4]], default=None)
    print("Measured figures")
    if latency_n:
        print(f"  first-beat latency: {min(latency_min):.0f} to {max(latency_max):.0f} cluster cycles over "
              f"{latency_n:.0f} reads, largest per-test variance {variance:.6f} (target 32, variance 0)")
    else:
        print("  first-beat latency: not measured")
    for name, folder, _, _, metrics, _ in results:
        if "throughput" in metrics:
            print(f"  throughput ({name}, {folder}): {100 * metrics['throughput']:.2f}% of active cycles "
                  f"over {metrics.get('throughput_frames', 0):.0f} frames, schedule allows "
                  f"{100 * metrics.get('throughput_schedule', 0):.2f}% (target 97% at frame 4096)")
    # A test that names its own spread target is printed on its own line.
    spreads = [(r[0], r[4]["edge_spread"]) for r in results if "edge_spread" in r[4] and
               "edge_spread_target" not in r[4]]
    if spreads:
        worst = max(spreads, key=lambda s: s[1])
        print(f"  largest edge spread of fault-free channels: {worst[1]:.3f} cycles in {worst[0]} (target 3)")
    else:
        print("  edge spread: not measured")
    for name, _, _, _, metrics, _ in results:
        if "edge_spread" in metrics and "edge_spread_target" in metrics:
            print(f"  edge spread ({name}): {metrics['edge_spread']:.3f} cycles "
                  f"(target {metrics['edge_spread_target']:g})")
    for name, _, _, _, metrics, _ in results:
        if "frames_to_sync" in metrics:
            print(f"  frames to sync ({name}): {metrics['frames_to_sync']:.2f} (target 8)")

    print(f"{passed} passed, {failed} failed, {known_failed} known failures")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
