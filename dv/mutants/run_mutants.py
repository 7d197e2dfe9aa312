#!/usr/bin/env python3
"""Apply each planted fault of the enabled units to a copy of the tree and run its catching tests in order.

A row is killed when one of its tests started and then failed a check or an assertion, or reached the testbench's cycle
watchdog. A build error, a run that never started or that ended without such a failure, and a wall-clock time-out
of the runner are no kill. Rows expected to survive (equivalent or waived) run every listed test.
"""
import argparse
import concurrent.futures
import os
import re
import shlex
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

# the testbench's first line of a run, before the reset
START_LINE = re.compile(r"^INFO: \d+: test (\S+), seed \d+$", re.M)
# failures that the testbench reports: a failed check, the end of a failed test and the cycle watchdog
TESTBENCH_FAILURE = re.compile(r"^(ERROR: \d+: |TEST FAILED|FAIL checks=)", re.M)

sys.path.insert(0, str(ROOT / "dv"))
import run_tests as runner  # noqa: E402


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


def misplaced(rows):
    """Rows whose recorded line no longer holds their text, white space folded."""
    found = []
    for row in rows:
        lines = (ROOT / row["file"]).read_text().splitlines()
        number = int(row["line"]) - 1
        if not (0 <= number < len(lines) and folded(lines[number]) == folded(row["old"])):
            found.append(row)
    return found


def designs(tests):
    """File lists and top of every design that the tests compile in the simulator."""
    units = {name: ([filelist], top) for name, filelist, top in runner.UNIT_TESTS}
    found = []
    for test in tests:
        design = units.get(test, (runner.file_lists("full", []), runner.TOP))
        if design not in found:
            found.append(design)
    return found


def build_check(tests, tree, work):
    """Elaborate the mutated copy of every design the tests compile. A failure here is a build error, never a kill."""
    template = os.environ["IMB_SIM_ELAB_CMD"]
    for number, (lists, top) in enumerate(designs(tests)):
        filelist = work / f"elab{number}.f"
        filelist.write_text("".join(f"-f {name}\n" for name in lists))
        command = template.replace("{filelist}", shlex.quote(str(filelist))).replace("{top}", top)
        result = subprocess.run(["bash", "-c", command], cwd=tree, capture_output=True, text=True)
        if result.returncode != 0:
            (work / "build.log").write_text(f"$ {command}\n{result.stdout}{result.stderr}")
            return False
    return True


def test_argument(test):
    return "replay" if test.startswith("replay_") else test


def failure(test, text):
    """How a failed run ended: killed only when the test started and then failed a check or an assertion."""
    if "runner: timed out after" in text:
        return "time-out"
    start = next((match for match in START_LINE.finditer(text) if match.group(1) == test_argument(test)), None)
    if start is None:
        return "no build"
    rest = text[start.end():]
    if TESTBENCH_FAILURE.search(rest) or re.search(os.environ["IMB_SIM_ERROR_PATTERN"], rest, re.M):
        return "killed"
    return "no failure"


def run_row(row, build, vectors, every_test):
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

    tests = row["test"].split(",")
    if not build_check(tests, tree, work):
        return row, "no build", "-"

    # a row expected to be killed runs its tests in order until one kills it; the others run every test at once
    groups = [tests] if every_test else [[test] for test in tests]
    result = None
    for number, group in enumerate(groups):
        result = run_tests_on(row, work, tree, vectors, group, number)
        if result[1] != "survived":
            break

    # the tree and the compiled design are large, the logs stay
    shutil.rmtree(tree, ignore_errors=True)
    shutil.rmtree(work / "run" / "sim-cache", ignore_errors=True)
    return result


def run_tests_on(row, work, tree, vectors, tests, number):
    log = work / ("run.log" if number == 0 else f"run{number}.log")
    with open(log, "w") as handle:
        subprocess.run(
            [sys.executable, "-B", "dv/run_tests.py", "--build", str(work / "run"), "--sim", "sim",
             "--vectors", str(vectors), "--tests", ",".join(tests), "--jobs", "1", "--timeout", "900",
             "--known-issues", str(work / "none")],
            cwd=tree, stdout=handle, stderr=subprocess.STDOUT)
    text = log.read_text()

    if "IMB_SIM_CMD is not set" in text:
        return row, "no build", "-"
    states = dict((name, state) for state, name in re.findall(r"^(PASS|FAIL)\s+(\S+)\[sim\]", text, re.M))
    missing = [test for test in tests if test not in states]
    if missing:
        return row, "no result", missing[0]
    for test in tests:
        if states[test] == "FAIL":
            test_log = (work / "run" / "logs" / f"{test}-sim.log").read_text(errors="replace")
            return row, failure(test, test_log), test
    return row, "survived", "-"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build")
    parser.add_argument("--vectors")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", help="comma-separated row ids")
    parser.add_argument("--check-lines", action="store_true",
                        help="only check that every row's line holds its text, and run nothing")
    args = parser.parse_args()

    if args.check_lines:
        rows = read_rows()
        for row in misplaced(rows):
            print(f"{row['id']}  {row['file']}:{row['line']} does not hold its text")
        print(f"mutants: {len(rows) - len(misplaced(rows))} of {len(rows)} rows at their lines")
        return 1 if misplaced(rows) else 0
    if not args.build or not args.vectors:
        parser.error("--build and --vectors are needed to run rows")

    for name in ("IMB_SIM_CMD", "IMB_SIM_ELAB_CMD", "IMB_SIM_ERROR_PATTERN"):
        if not os.environ.get(name):
            print(f"mutants: {name} is not set, so no row can run")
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

    # rows expected to survive run every one of their tests, so they start first
    rows.sort(key=lambda row: row["id"] not in equivalent and row["id"] not in waivers)

    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        expected = {row["id"]: row["id"] in equivalent or row["id"] in waivers for row in rows}
        for row, state, test in pool.map(lambda row: run_row(row, build, vectors, expected[row["id"]]), rows):
            if state == "survived" and row["id"] in equivalent:
                state = "equivalent"
            elif state == "survived" and row["id"] in waivers:
                state = "waived"
            elif state == "killed" and expected[row["id"]]:
                state = "unexpected"
            print(f"{row['id']}  {row['unit']:12} {state:9} {test:24} {row['file']}:{row['line']}",
                  flush=True)
            outcomes.append(state)

    counts = {state: outcomes.count(state) for state in
              ("killed", "equivalent", "survived", "waived", "unexpected", "no build", "line gone", "time-out",
               "no failure", "no result")}
    print("mutants: " + ", ".join(f"{count} {state}" for state, count in counts.items()))
    # an equivalent or waived row that a test kills contradicts its proof or its reason
    bad = sum(counts[state] for state in ("survived", "unexpected", "no build", "line gone", "time-out", "no failure",
                                          "no result"))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
