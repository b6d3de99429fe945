#!/usr/bin/env python3
"""Check the flit coset constants of ldr_pkg against the delineation rules."""

import re
import sys
from pathlib import Path

PAYLOAD_W = 32
FLIT_W = 40
PRESYNC_FLITS = 4
STREAM_FLITS = 400


def crc8(payload):
    crc = 0
    for i in range(PAYLOAD_W - 1, -1, -1):
        if ((crc >> 7) & 1) ^ ((payload >> i) & 1):
            crc = ((crc << 1) & 0xFF) ^ 0x07
        else:
            crc = (crc << 1) & 0xFF
    return crc


def read_cosets(package):
    text = Path(package).read_text()
    ctrl = int(re.search(r"CrcCosetCtrl = 8'h([0-9A-Fa-f]{2})", text).group(1), 16)
    body = re.search(r"function automatic logic \[CrcW-1:0\] crc_coset_data.*?endfunction", text,
                     re.S).group(0)
    data = [int(value, 16) for value in re.findall(r": return 8'h([0-9A-Fa-f]{2})", body)]
    if len(data) != 4:
        raise SystemExit(f"{package}: expected four data cosets, found {len(data)}")
    return data, ctrl  # in slot order, the default arm last


# Longest run of windows at one wrong rotation that pass a check, for a line that carries
# the given payloads unscrambled, as a payload stream equal to the key would leave it.
def longest_false_run(cosets, accepted, payloads):
    line = 0
    for slot, payload in enumerate(payloads, start=1):
        coset = cosets[slot % len(cosets)]
        line = (line << FLIT_W) | (payload << 8) | (crc8(payload) ^ coset)
    count = len(payloads)
    longest = (0, 0)
    for rotation in range(1, FLIT_W):
        run = 0
        for k in range(count - 2):
            window = (line >> ((count - k - 2) * FLIT_W - rotation)) & ((1 << FLIT_W) - 1)
            syndrome = (window & 0xFF) ^ crc8(window >> 8)
            run = run + 1 if syndrome in accepted else 0
            longest = max(longest, (run, rotation))
    return longest


def main():
    root = Path(__file__).resolve().parents[2]
    data, ctrl = read_cosets(root / "rtl" / "ldr_pkg.sv")
    failures = []

    # single-bit syndromes
    single = {crc8(1 << i) for i in range(PAYLOAD_W)} | {1 << j for j in range(8)}
    every = data + [ctrl]
    for a in range(len(every)):
        for b in range(a + 1, len(every)):
            if every[a] == every[b] or every[a] ^ every[b] in single:
                failures.append(f"cosets {every[a]:02x} and {every[b]:02x} are one bit apart")
    for coset in every:
        if coset in (0, crc8(0xFFFFFFFF) ^ 0xFF):
            failures.append(f"coset {coset:02x} accepts an all-zero or all-one line")

    # regular line payloads
    n = STREAM_FLITS
    streams = {
        "zero": [0] * n,
        "ones": [0xFFFFFFFF] * n,
        "constant": [0x3C5AA5C3] * n,
        "counter": list(range(n)),
        "counter from 1000": list(range(1000, 1000 + n)),
        "down counter": [0xFFFFFFFF - i for i in range(n)],
        "walking one": [1 << (i % PAYLOAD_W) for i in range(n)],
        "alternating": [0 if i % 2 else 0xFFFFFFFF for i in range(n)],
    }
    for name, payloads in streams.items():
        run, rotation = longest_false_run(data, set(every), payloads)
        single_run, single_rotation = longest_false_run(data[:1], {data[0], ctrl}, payloads)
        print(f"{name:18s} longest false run {run} (rotation {rotation}), "
              f"{single_run} with one data coset (rotation {single_rotation})")
        if run >= PRESYNC_FLITS:
            failures.append(f"{name} passes {run} windows in a row at rotation {rotation}")

    for failure in failures:
        print("FAIL", failure)
    if failures:
        sys.exit(1)
    print("PASS flit cosets")


if __name__ == "__main__":
    main()
