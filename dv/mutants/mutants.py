#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table, and run them against their tests.

  mutants.py draw UNIT COUNT CONTROL
                               add COUNT rows for UNIT, CONTROL of them on control
                               lines (lines drawn with shuf)
  mutants.py run [--jobs N] [ID ...]
                               apply each row to a copy of the tree and run its test
"""
import hashlib
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
REMOVED = ROOT / "dv" / "mutants" / "removed.tsv"
SEED_TEXT = b"ladder-ccdl mutant draw"
HEADER = ["id", "unit", "class", "file", "line", "old", "new", "test", "waiver"]

# Units, their RTL files and the test that must kill their mutants.
UNITS = {
    "codec": (["rtl/ldr_enc.sv", "rtl/ldr_dec*.sv"], "test-codec"),
    "share": (["rtl/ldr_share*.sv", "rtl/ldr_sram.sv"], "test-share"),
    "axi": (["rtl/ldr_axi*.sv"], "test-axi"),
    "arb": (["rtl/ldr_arb*.sv"], "test-arb"),
    "link": (["rtl/ldr_link*.sv"], "test-link"),
    "xsched": (["rtl/ldr_xsched*.sv"], "test-xsched"),
    "frame": (["rtl/ldr_frame*.sv"], "test-frame"),
    "scx": (["rtl/ldr_scx*.sv"], "test-scx"),
    "fault": (["rtl/ldr_fault*.sv"], "test-fault"),
    "scrub": (["rtl/ldr_scrub*.sv"], "test-scrub"),
    "regs": (["rtl/ldr_regs*.sv"], "test-regs"),
    "t2": (["rtl/ldr_t2*.sv"], "test-t2"),
}

# Fixed operator list, tried in this order on the drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])>(?!=)", ">="),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|~^])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"\^", "|"),
    (r"~(?=[A-Za-z_(])", ""),
    (r"!(?=[A-Za-z_(])", ""),
]

# A survivor whose waiver starts with "eqy" passes only if eqy proves its module, at its
# default parameters, equal to the original.
EQY_SOURCES = ["rtl/ldr_pkg.sv", "rtl/ldr_gf_pkg.sv", "rtl/ldr_enc.sv"]
EQY_TEMPLATE = """[gold]
read_slang {sources} {gold} --top {top}
prep -top {top}

[gate]
read_slang {sources} {gate} --top {top}
prep -top {top}

[strategy sby]
use sby
depth 10
engine smtbmc yices
"""

# Every mutant build runs on one core and shares one compiler cache, since a mutant changes
# a single line and most of its testbench compiles to the same objects.
ENV = dict(os.environ)
ENV.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
if shutil.which("ccache"):
    ENV.setdefault("OBJCACHE", "ccache")

# Make settings that cut a unit's tests to the first seed of its first build
FIRST_RUN = {
    "test-fault": ["FAULT_CONFIGS=f512:512:8:1", "FAULT_PAIR_SEEDS=1"],
    "test-regs": ["REGS_CONFIGS=f512:512:40:1"],
    "test-scrub": ["SCRUB_CONFIGS=w10_f512:512:10:1"],
    "test-scx": ["SCX_CONFIGS=f512:512:64:1"],
    "test-share": ["SHARE_CONFIGS=w10:10::1"],
    "test-xsched": ["XSCHED_CONFIGS=f512:512:48:1"],
}

# CPU seconds of each unit's tests, to start the slow ones first
TEST_SECONDS = {"test-share": 279, "test-frame": 171, "test-fault": 158, "test-scx": 146,
                "test-xsched": 136, "test-scrub": 116, "test-regs": 102, "test-link": 91,
                "test-codec": 85, "test-axi": 75}

CONTROL = re.compile(r"\b(if|case|state|valid|ready|busy|en|full|empty|count|credit|lock)\w*")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|parameter|localparam|typedef|"
                  r"logic|assert|assume|cover|\)|\(|begin|end|`|function|endfunction|default:)")


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines()[1:]:
        if line.strip():
            rows.append(dict(zip(HEADER, line.split("\t"))))
    return rows


def read_removed():
    if not REMOVED.exists():
        return []
    return [line.split("\t") for line in REMOVED.read_text().splitlines()[1:] if line.strip()]


def write_table(rows):
    lines = ["\t".join(HEADER)]
    lines += ["\t".join(row[h] for h in HEADER) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def mutate(text):
    code, marker, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        new, count = re.subn(pattern, replacement, code, count=1)
        if count and new != code:
            return new + marker + comment
    return None


def candidates(unit):
    patterns, _ = UNITS[unit]
    files = sorted({p for pat in patterns for p in ROOT.glob(pat)})
    pool = {"control": [], "data": []}
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            # Lint sinks have no observable effect, so a fault there is equivalent.
            if SKIP.match(text) or "unused" in text or mutate(text) is None:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            pool[kind].append(f"{path.relative_to(ROOT)}:{number}")
    return pool


def shuf(items):
    # shuf reads its randomness from a fixed byte stream, so a draw can be repeated.
    source = ROOT / "build" / "mutants" / "random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    stream = b"".join(hashlib.sha256(SEED_TEXT + str(i).encode()).digest() for i in range(4096))
    source.write_bytes(stream)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items),
                            capture_output=True, text=True, check=True)
    return [item for item in result.stdout.splitlines() if item]


def draw(unit, count, control):
    rows = read_table()
    # Rows that left the table because they did not build are never drawn again.
    removed = read_removed()
    taken = {(row["file"], row["line"]) for row in rows}
    taken |= {(fields[1], fields[2]) for fields in removed}
    pool = candidates(unit)
    wanted = {"control": control, "data": count - control}
    ids = [int(row["id"]) for row in rows] + [int(fields[0]) for fields in removed]
    next_id = max(ids, default=0) + 1
    for kind in ("control", "data"):
        picked = 0
        for site in shuf(pool[kind]):
            if picked == wanted[kind]:
                break
            file, line = site.rsplit(":", 1)
            if (file, line) in taken:
                continue
            old = (ROOT / file).read_text().splitlines()[int(line) - 1]
            rows.append({"id": str(next_id), "unit": unit, "class": kind, "file": file,
                         "line": line, "old": old.strip(), "new": mutate(old).strip(),
                         "test": UNITS[unit][1], "waiver": "-"})
            taken.add((file, line))
            next_id += 1
            picked += 1
    write_table(rows)


def run_one(row):
    work = ROOT / "build" / "mutants" / row["id"]
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))
    path = work / row["file"]
    lines = path.read_text().splitlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "STALE"
    lines[index] = lines[index].replace(row["old"], row["new"])
    path.write_text("\n".join(lines) + "\n")
    # The first seed of the first build kills most mutants. Only a survivor runs the
    # whole target.
    log = work / "mutant.log"
    with log.open("w") as handle:
        for settings in (FIRST_RUN.get(row["test"]), []):
            if settings is None:
                continue
            result = subprocess.run(["make", "-C", str(work), "NPROC=1", row["test"]] + settings,
                                    env=ENV, stdout=handle, stderr=subprocess.STDOUT)
            if result.returncode:
                break
    text = log.read_text()
    if result.returncode and "Exiting due to" in text:
        # A build error is no kill.
        return row, "NOBUILD"
    if result.returncode:
        return row, "KILLED"
    if row["waiver"].startswith("eqy"):
        return row, equivalence(row, work, path)
    return row, "SURVIVED"


def equivalence(row, work, mutated):
    """Prove a surviving mutant's module equal to the original with eqy."""
    folder = work / "eqy"
    folder.mkdir()
    sources = " ".join(str(ROOT / f) for f in EQY_SOURCES)
    module = Path(row["file"]).stem
    config = EQY_TEMPLATE.format(sources=sources, gold=ROOT / row["file"], gate=mutated,
                                 top=module)
    (folder / "mutant.eqy").write_text(config)
    with (folder / "eqy.log").open("w") as handle:
        result = subprocess.run(["eqy", "-f", "mutant.eqy"], cwd=folder, stdout=handle,
                                stderr=subprocess.STDOUT)
    text = (folder / "eqy.log").read_text()
    return "EQUIVALENT" if result.returncode == 0 and "DONE (PASS" in text else "SURVIVED"


def run(ids, jobs):
    rows = [row for row in read_table() if not ids or row["id"] in ids]
    # slowest units first, so that the last workers finish together
    order = sorted(rows, key=lambda row: -TEST_SECONDS.get(row["test"], 0))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        verdicts = dict(zip((row["id"] for row in order), pool.map(run_one, order)))
    results = [verdicts[row["id"]] for row in rows]
    failed = 0
    for row, verdict in results:
        waived = row["waiver"] != "-" and not row["waiver"].startswith("eqy")
        print(f"mutant {row['id']:>2} {row['unit']:<6} {row['file']}:{row['line']} {verdict}"
              + (f" (waived: {row['waiver']})" if waived and verdict == "SURVIVED" else ""))
        if verdict in ("STALE", "NOBUILD") or (verdict == "SURVIVED" and not waived):
            failed += 1
    print(f"mutants: {len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) == 5 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), int(sys.argv[4]))
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        arguments = sys.argv[2:]
        workers = os.cpu_count() or 1
        if arguments[:1] == ["--jobs"]:
            workers, arguments = int(arguments[1]), arguments[2:]
        sys.exit(run(arguments, max(1, workers)))
    else:
        print(__doc__)
        sys.exit(2)
