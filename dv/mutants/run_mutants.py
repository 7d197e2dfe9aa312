#!/usr/bin/env python3
"""Apply each planted fault of the enabled units to a copy of the tree and run its tests.

A row is killed when one of its tests fails, the testbench's cycle watchdog included.
A build error or a wall-clock time-out of the runner is no kill.
"""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "mutants.tsv"
ENABLED = HERE / "enabled_units.txt"
WAIVERS = HERE / "waivers.tsv"
EQUIVALENT = HERE / "equivalent.txt"
COPIED = ["rtl", "dv", "tools", "Makefile"]


def read_rows():
    lines = TABLE.read_text().splitlines()
    names = lines[0].split("\t")
    return [dict(zip(names, line.split("\t"))) for line in lines[1:] if line.strip()]


def read_list(path):
    if not path.exists():
        return {}
    entries = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            key, _, reason = line.partition("\t" if "\t" in line else " ")
            entries[key] = reason.strip()
    return entries


def folded(text):
    return " ".join(text.split())


def apply(row, tree):
    """Find the row's line by its text, white space folded, near its recorded number."""
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    old = folded(row["old"])
    if not (0 <= number < len(lines) and folded(lines[number]) == old):
        matches = [i for i, text in enumerate(lines) if folded(text) == old]
        if len(matches) != 1:
            return False
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_row(row, build, vectors):
    work = build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    tree = work / "tree"
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, tree / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            tree.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, tree / name)
    if not apply(row, tree):
        return row, "line gone", "-"

    # The build check stops loop unrolling, which finds no build error and took two thirds of its time.
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--unroll-count", "1",
                           "-f", "rtl/imb.f", "--top-module", "imb_top"],
                          cwd=tree, capture_output=True, text=True)
    if lint.returncode != 0:
        (work / "build.log").write_text(lint.stdout + lint.stderr)
        return row, "no build", "-"

    for test in row["test"].split(","):
        log = work / f"{test}.log"
        with open(log, "w") as handle:
            result = subprocess.run(
                [sys.executable, "dv/run_tests.py", "--build", str(work / "run"), "--sim", "sim",
                 "--vectors", str(vectors), "--tests", test, "--jobs", "1", "--timeout", "900",
                 "--known-issues", str(work / "none")],
                cwd=tree, stdout=handle, stderr=subprocess.STDOUT)
        text = log.read_text()
        if "no test matches" in text:
            continue
        if "could not build" in text or "IMB_SIM_CMD is not set" in text:
            return row, "no build", test
        if "timed out after" in text:
            return row, "time-out", test
        if result.returncode != 0:
            return row, "killed", test
    return row, "survived", "-"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--vectors", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", help="comma-separated row ids")
    args = parser.parse_args()

    if not os.environ.get("IMB_SIM_CMD"):
        print("mutants: IMB_SIM_CMD is not set, so no test can run")
        return 1

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    vectors = Path(args.vectors).resolve()
    enabled = read_list(ENABLED)
    waivers = read_list(WAIVERS)
    equivalent = read_list(EQUIVALENT)
    rows = [row for row in read_rows() if row["unit"] in enabled]
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("mutants: no row of an enabled unit")
        return 1

    # Rows expected to survive run every one of their tests, so they start first and do not end the run alone.
    rows.sort(key=lambda row: row["id"] not in equivalent and row["id"] not in waivers)

    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, state, test in pool.map(lambda row: run_row(row, build, vectors), rows):
            if state == "survived" and row["id"] in equivalent:
                state = "equivalent"
            elif state == "survived" and row["id"] in waivers:
                state = "waived"
            print(f"{row['id']}  {row['unit']:12} {state:9} {test:24} {row['file']}:{row['line']}",
                  flush=True)
            outcomes.append(state)

    counts = {state: outcomes.count(state) for state in
              ("killed", "equivalent", "survived", "waived", "no build", "line gone", "time-out")}
    print("mutants: " + ", ".join(f"{count} {state}" for state, count in counts.items()))
    bad = counts["survived"] + counts["time-out"] + counts["line gone"]
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
