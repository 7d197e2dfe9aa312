#!/usr/bin/env python3
"""Line and branch coverage of the RTL from the Verilator runs of the testbench."""

import argparse
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RUNNER = "dv/run_tests.py"
RTL_DIR = "rtl"
SVA_DIR = "dv/sva"
WAIVERS = "dv/coverage_waivers.txt"
TARGET = 90.0

# an if/else or case arm with its own statements is a line point, not a branch point
ARM_LABELS = ("if", "else", "elsif", "case")

COVER_STATEMENT = re.compile(r"(?:\b(\w+)\s*:\s*)?\b(cover)\s+property\b")
RUN_LINE = re.compile(r"^(PASS|FAIL|KNOWN)\s+(\S+)\[verilator\]")


class CoverageError(Exception):
    pass


class Point:
    def __init__(self, path, line, column, kind, label, lines):
        self.path = path
        self.line = line
        self.column = column
        self.kind = kind
        self.label = label
        self.lines = lines
        self.count = 0
        self.instances = 0
        self.instances_hit = 0


def line_spec(text):
    lines = set()
    for part in text.split(","):
        part = part.strip()
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def source_path(name):
    path = Path(name)
    if path.is_absolute():
        try:
            path = path.resolve().relative_to(ROOT)
        except ValueError:
            return str(path)
    return path.as_posix()


def read_points(dat):
    """Coverage points of one data file, merged over instances of the same source point."""
    points = {}
    records = dat.read_text(errors="replace").splitlines()
    if not records or not records[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{dat}: not a coverage data file")
    for number, raw in enumerate(records[1:], start=2):
        if not raw.startswith("C "):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", raw)
        if not match:
            raise CoverageError(f"{dat}:{number}: cannot parse the coverage record")
        keys = {}
        for field in match.group(1).split("\x01"):
            if field:
                key, _, value = field.partition("\x02")
                keys[key] = value
        try:
            path = source_path(keys["f"])
            line = int(keys["l"])
            column = int(keys.get("n", "0"))
            kind = keys["t"]
            label = keys.get("o", "")
        except (KeyError, ValueError) as error:
            raise CoverageError(f"{dat}:{number}: missing or bad field {error}") from error
        lines = line_spec(keys["S"]) if keys.get("S") else {line}
        key = (path, line, column, kind, label)
        point = points.get(key)
        if point is None:
            point = points[key] = Point(path, line, column, kind, label, lines)
        count = int(match.group(2))
        point.count += count
        point.instances += 1
        point.instances_hit += count > 0
    return points


def read_waivers(path):
    waivers = []
    if not path.exists():
        return waivers
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", fields[1]) if len(fields) > 1 else None
        if len(fields) < 3 or not match:
            raise CoverageError(f"{path}:{number}: expected a file, a line or range, and a reason")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        waivers.append({"file": fields[0], "lines": set(range(first, last + 1)), "text": fields[1],
                         "reason": fields[2], "where": f"{path.name}:{number}"})
    return waivers


def run_tests(args, data_dir):
    for old in data_dir.glob("*.dat"):
        old.unlink()
    command = [sys.executable, str(ROOT / RUNNER), "--build", str(args.build), "--sim", "verilator",
               "--coverage", "--seed", str(args.seed), "--verilator-size", args.verilator_size]
    if args.vectors:
        command += ["--vectors", str(Path(args.vectors).resolve())]
    if args.random_vectors:
        command += ["--random-vectors", str(Path(args.random_vectors).resolve())]
    if args.timeout:
        command += ["--timeout", str(args.timeout)]
    if args.tests:
        command += ["--tests", args.tests]
    if args.jobs:
        command += ["--jobs", str(args.jobs)]
    print("$ " + " ".join(command), flush=True)
    runs = []
    with subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True) as process:
        for line in process.stdout:
            print(line, end="", flush=True)
            match = RUN_LINE.match(line)
            if match:
                runs.append(match.group(2))
    return process.returncode, runs


def coverage_tool():
    """The verilator_coverage installed with the verilator that built the tests."""
    verilator = shutil.which("verilator")
    if verilator:
        beside = Path(verilator).parent / "verilator_coverage"
        if beside.exists():
            return str(beside)
    return "verilator_coverage"


def run_sizes(args, runs):
    """The build each Verilator run used, by the runner's rule: a test runs on its own size when that
    build is asked for, otherwise on the full build."""
    sys.path.insert(0, str(ROOT / "dv"))
    import run_tests as runner

    asked = [size.strip() for size in args.verilator_size.split(",") if size.strip()]
    declared = {name: size for name, size in runner.TESTS}
    declared.update({name: "small" for name, _, _ in runner.UNIT_TESTS})
    if args.vectors:
        for path in Path(args.vectors).resolve().glob("*.vec"):
            declared["replay_" + path.stem] = runner.vector_size(path)
    if args.random_vectors:
        for test in runner.random_tests(args.random_vectors):
            declared[test.name] = test.size
    sizes = {}
    for name in runs:
        if name not in declared:
            raise CoverageError(f"no build size known for the run {name}")
        sizes[name] = declared[name] if declared[name] in asked else "full"
    return sizes


def write_sizes(path, sizes):
    path.write_text("".join(f"{name} {size}\n" for name, size in sorted(sizes.items())))


def read_sizes(path):
    if not path.exists():
        raise CoverageError(f"{path} is missing, so the full-size runs are not known")
    sizes = {}
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        fields = raw.split()
        if len(fields) != 2:
            raise CoverageError(f"{path}:{number}: expected a run name and a size")
        sizes[fields[0]] = fields[1]
    return sizes


def merge(data_dir, files, name="merged.dat"):
    merged = data_dir / name
    command = [coverage_tool(), "--write", str(merged)] + [str(path) for path in files]
    result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not merged.exists():
        raise CoverageError("merging the coverage data failed:\n" + result.stdout)
    if name != "merged.dat":
        return merged
    annotated = data_dir.parent / "coverage_annotated"
    subprocess.run([coverage_tool(), "--annotate", str(annotated), "--annotate-min", "1", str(merged)],
                   cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    return merged


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def measure(points, waivers):
    rtl_files = sorted(source_path(path) for path in (ROOT / RTL_DIR).glob("*.sv"))
    line_points = defaultdict(lambda: defaultdict(list))
    branches = defaultdict(list)
    for point in points.values():
        if point.path not in rtl_files:
            continue
        if point.kind == "line":
            for line in point.lines:
                line_points[point.path][line].append(point)
        if point.kind == "branch" or (point.kind == "line" and point.label in ARM_LABELS):
            branches[point.path].append(point)

    # a waiver drops the lines and branches in its range that were not hit
    waived_lines = defaultdict(set)
    waived_ranges = defaultdict(set)
    for waiver in waivers:
        if waiver["file"] not in rtl_files:
            raise CoverageError(f"{waiver['where']}: {waiver['file']} is not an RTL file")
        known = set(line_points[waiver["file"]]) | {line for point in branches[waiver["file"]]
                                                    for line in point.lines}
        if not waiver["lines"] & known:
            raise CoverageError(f"{waiver['where']}: no coverage point on {waiver['file']} {waiver['text']}")
        waiver["hit"] = sorted(line for line in waiver["lines"]
                               if any(point.count for point in line_points[waiver["file"]].get(line, [])))
        waived_ranges[waiver["file"]] |= waiver["lines"]
        for line in waiver["lines"]:
            if line not in waiver["hit"]:
                waived_lines[waiver["file"]].add(line)

    table = []
    missed = defaultdict(list)
    for path in rtl_files:
        lines = {line: group for line, group in line_points[path].items() if line not in waived_lines[path]}
        lines_hit = sum(all(point.count for point in group) for group in lines.values())
        kept = [point for point in branches[path]
                if not (point.lines <= waived_ranges[path] and point.count == 0)]
        branches_hit = sum(point.count > 0 for point in kept)
        table.append((path, lines_hit, len(lines), branches_hit, len(kept)))
        for line in sorted(lines):
            if not all(point.count for point in lines[line]):
                missed[path].append(("line", line, ""))
        for point in sorted(kept, key=lambda item: (item.line, item.column)):
            if point.count == 0:
                missed[path].append(("branch", point.line, f"{point.label} at column {point.column}"))
    return table, missed


def cover_points(points):
    found = []
    for path in sorted((ROOT / SVA_DIR).glob("*.sv")):
        text = path.read_text(errors="replace")
        for match in COVER_STATEMENT.finditer(text):
            line = text.count("\n", 0, match.start(2)) + 1
            found.append((source_path(path), line, match.group(1) or ""))
    rows = []
    for path, line, label in found:
        matches = [point for point in points.values()
                   if point.kind == "user" and point.path == path and point.line == line]
        if not matches:
            rows.append((path, line, label, None, 0, 0))
            continue
        count = sum(point.count for point in matches)
        instances = sum(point.instances for point in matches)
        instances_hit = sum(point.instances_hit for point in matches)
        rows.append((path, line, label, count, instances_hit, instances))
    return rows


def write_report(path, table, missed, waivers, covers, header):
    out = list(header)
    out.append("")
    out.append(f"{'file':28} {'lines':>13} {'%':>6}   {'branches':>13} {'%':>6}")
    for name, lines_hit, lines, branches_hit, branches in table:
        out.append(f"{Path(name).name:28} {lines_hit:>6}/{lines:<6} {percent(lines_hit, lines):6.1f}   "
                   f"{branches_hit:>6}/{branches:<6} {percent(branches_hit, branches):6.1f}")
    lines_hit = sum(row[1] for row in table)
    lines = sum(row[2] for row in table)
    branches_hit = sum(row[3] for row in table)
    branches = sum(row[4] for row in table)
    out.append(f"{'total':28} {lines_hit:>6}/{lines:<6} {percent(lines_hit, lines):6.1f}   "
               f"{branches_hit:>6}/{branches:<6} {percent(branches_hit, branches):6.1f}")

    out.append("")
    out.append("exclusions")
    if not waivers:
        out.append("  none")
    for waiver in waivers:
        state = f" (hit on {', '.join(map(str, waiver['hit']))}, so still counted)" if waiver["hit"] else ""
        out.append(f"  {waiver['file']} {waiver['text']}: {waiver['reason']}{state}")

    out.append("")
    out.append("not hit")
    for name in sorted(missed):
        out.append(f"  {name}")
        for kind, line, detail in missed[name]:
            out.append(f"    {line:5} {kind} {detail}".rstrip())
    if not missed:
        out.append("  none")

    out.append("")
    out.append("cover properties")
    if not covers:
        out.append("  none in the checkers")
    for name, line, label, count, instances_hit, instances in covers:
        where = f"{Path(name).name}:{line}"
        title = label or "(unnamed)"
        if count is None:
            state = "no coverage data"
        else:
            state = f"{count} hits, {instances_hit}/{instances} instances hit"
        out.append(f"  {where:28} {title:28} {state}")
    path.write_text("\n".join(out) + "\n")
    return (lines_hit, lines, branches_hit, branches)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="build folder (outside the repository)")
    parser.add_argument("--vectors", help="folder of model vector files, replayed as tests")
    parser.add_argument("--random-vectors", help="folder of random regression vector files")
    parser.add_argument("--timeout", type=int, help="seconds per test")
    parser.add_argument("--tests", help="comma-separated test names (default: all)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int)
    parser.add_argument("--verilator-size", default="small", help="builds to run: small, full or both")
    parser.add_argument("--waivers", default=str(ROOT / WAIVERS), help="exclusions: file, line, reason")
    parser.add_argument("--target", type=float, default=TARGET, help="percent of lines and branches")
    parser.add_argument("--no-run", action="store_true", help="use the data already in the build folder")
    args = parser.parse_args()

    args.build = Path(args.build).resolve()
    data_dir = args.build / "coverage"
    report = args.build / "coverage_report.txt"
    started = time.time()
    failures = []
    try:
        waivers = read_waivers(Path(args.waivers))
        runs = None
        if not args.no_run:
            code, runs = run_tests(args, data_dir)
            if code != 0:
                failures.append("the test run failed")
            if not runs:
                raise CoverageError("the test run reported no Verilator run")
        files = sorted(path for path in data_dir.glob("*.dat") if not path.name.startswith("merged"))
        if not files:
            raise CoverageError(f"no coverage data in {data_dir}")
        if runs is not None:
            absent = [name for name in runs if not (data_dir / f"{name}-verilator.dat").exists()]
            if absent:
                failures.append("no coverage data from " + ", ".join(absent))
        if runs is not None:
            write_sizes(data_dir / "sizes.txt", run_sizes(args, runs))
        sizes = read_sizes(data_dir / "sizes.txt")
        full_files = [path for path in files if sizes.get(path.stem.rsplit("-", 1)[0]) == "full"]
        full_figure = None
        if "full" in args.verilator_size.split(","):
            if not full_files:
                raise CoverageError("no coverage data from the full-size build")
            full_table, _ = measure(read_points(merge(data_dir, full_files, "merged_full.dat")), waivers)
            full_figure = tuple(sum(row[index] for row in full_table) for index in (1, 2, 3, 4))
        points = read_points(merge(data_dir, files))
        if not any(point.path.startswith(RTL_DIR + "/") for point in points.values()):
            raise CoverageError("the coverage data holds no RTL point")
        table, missed = measure(points, waivers)
        covers = cover_points(points)
        version = subprocess.run(["verilator", "--version"], stdout=subprocess.PIPE, text=True).stdout.strip()
    except (CoverageError, OSError) as error:
        print(f"coverage: {error}")
        return 1

    header = [f"coverage of {RTL_DIR}/*.sv from {len(files)} runs, seed {args.seed}, "
              f"Verilator build {args.verilator_size}, {version}",
              "a line is hit when every line point on it was hit; a branch is an if, else-if or else arm, "
              "a ?: arm or a case item"]
    if full_figure:
        header.append(f"full-size build alone, {len(full_files)} runs: lines {full_figure[0]}/{full_figure[1]} "
                      f"({percent(full_figure[0], full_figure[1]):.1f}%), branches {full_figure[2]}/{full_figure[3]} "
                      f"({percent(full_figure[2], full_figure[3]):.1f}%)")
    lines_hit, lines, branches_hit, branches = write_report(report, table, missed, waivers, covers, header)
    line_percent = percent(lines_hit, lines)
    branch_percent = percent(branches_hit, branches)
    covers_missed = [row for row in covers if not row[3]]
    covers_unread = [row for row in covers if row[3] is None]
    print(f"report {report}")
    print(f"lines {lines_hit}/{lines} ({line_percent:.1f}%), branches {branches_hit}/{branches} "
          f"({branch_percent:.1f}%), target {args.target:g}%")
    if full_figure:
        print(f"full-size build alone: lines {full_figure[0]}/{full_figure[1]} "
              f"({percent(full_figure[0], full_figure[1]):.1f}%), branches {full_figure[2]}/{full_figure[3]} "
              f"({percent(full_figure[2], full_figure[3]):.1f}%)")
    print(f"cover properties {len(covers) - len(covers_missed)}/{len(covers)} hit")
    print(f"{time.time() - started:.0f} s")

    if line_percent < args.target:
        failures.append(f"line coverage below {args.target:g}%")
    if branch_percent < args.target:
        failures.append(f"branch coverage below {args.target:g}%")
    if not covers:
        failures.append(f"no cover property found in {SVA_DIR}")
    for name, line, label, count, _, _ in covers_missed:
        state = "has no coverage data" if count is None else "not hit"
        failures.append(f"cover property {Path(name).name}:{line} {label or '(unnamed)'} {state}")
    if covers_missed:
        failures.append(f"{len(covers_missed)} of {len(covers)} cover properties missed, "
                        f"{len(covers_unread)} of them without coverage data")
    for failure in failures:
        print(f"coverage: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
