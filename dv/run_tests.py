#!/usr/bin/env python3
"""Runs the top-level testbench tests in Verilator and in the simulator of IMB_SIM_CMD."""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RTL_LISTS = {"full": "rtl/imb.f", "small": "rtl/imb_small.f"}
TB_LIST = "dv/tb/tb.f"
SVA_DIR = "dv/sva"
KNOWN_ISSUES = "dv/known_issues.txt"
TOP = "tb_top"

# limits of the small build, from the package
SMALL_LIMITS = {"mb": 3, "nb": 6, "z": 4, "slots": 4, "k": 6}

# self-contained tests and the build they need
TESTS = [
    ("smoke", "small"),
    ("random_init", "small"),
    ("backpressure", "small"),
    ("deadline", "small"),
    ("late_arrival", "small"),
    ("framing", "small"),
    ("reset", "small"),
    ("flush", "small"),
    ("disable_commit", "small"),
    ("commit_stall", "small"),
    ("resync", "small"),
    ("table_access", "small"),
    ("timeout", "small"),
    ("latency", "full"),
    ("throughput", "full"),
    ("port_burst", "small"),
    ("port_toggle", "small"),
    ("port_slice_full", "small"),
    ("port_admission", "small"),
    ("port_rule_a", "small"),
    ("port_flush", "small"),
    ("port_reset", "small"),
    ("port_first_cycle", "small"),
    ("apb_waits", "small"),
    ("apb_errors", "small"),
    ("timing_covers", "small"),
    ("bank_switch", "small"),
    ("stats_lag", "small"),
    ("port_reset_one_edge", "small"),
    ("port_first_cycle_one_edge", "small"),
    ("sliding_latency", "full"),
    ("sliding_period", "full"),
    ("sliding_flush", "small"),
    ("sliding_reset", "small"),
    ("sliding_overrun", "small"),
    ("sliding_backpressure", "small"),
    ("sliding_disable", "small"),
    ("sliding_code_switch", "small"),
    ("sliding_first_cycle", "small"),
    ("sliding_expiry", "small"),
    ("osd_latency", "full"),
    ("osd_period", "full"),
    ("osd_sliding_latency", "full"),
    ("osd_iteration", "full"),
    ("osd_expiry", "small"),
    ("osd_deadline_setting", "small"),
    ("osd_flush", "small"),
    ("osd_reset", "small"),
    ("osd_code_switch", "small"),
    ("osd_enable_change", "small"),
    ("osd_backpressure", "small"),
    ("osd_first_cycle", "small"),
    ("sliding_carry_beat", "small"),
    ("osd_flush_full", "full"),
    ("osd_reset_full", "full"),
    ("osd_expiry_full", "full"),
    ("gaps_osd_sliding_flush", "small"),
    ("gaps_osd_sliding_reset", "small"),
    ("gaps_osd_sliding_expiry", "small"),
    ("gaps_osd_sliding_backpressure", "small"),
    ("gaps_osd_k_columns", "small"),
]

# unit testbenches: name, file list, top
UNIT_TESTS = [
    ("unit_shifter", "dv/unit/shifter/tb.f", "tb_shifter"),
    ("unit_cn_array", "dv/unit/cn_array/tb.f", "tb_cn_array"),
]

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "--output-split", "3000",
]
# every model at -O1; -O2 does not pay, because the design's evaluation functions of up to 150,000 lines
# compile far slower at -O2 and the reduced runs take under a second each
VERILATOR_MAKEFLAGS = "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"
FULL_MAKEFLAGS = ["OPT_FAST=-O1", "OPT_SLOW=-O1", "OPT_GLOBAL=-O1"]

# random-geometry regression: replayed at full size in Verilator only, with random backpressure and stalls
RANDOM_PLUSARGS = ["+BP=75", "+GAPS=2", "+STALLS=30", "+STALL_MAX=3000", "+WATCHDOG=200000000"]


class Test:
    def __init__(self, name, size, plusargs=None, test_arg=None, unit=None):
        self.name = name
        self.size = size
        self.plusargs = plusargs or []
        self.test_arg = test_arg or name
        self.unit = unit


def read_known_issues(path):
    known = {}
    if not path.exists():
        return known
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        known[parts[0]] = parts[1] if len(parts) > 1 else ""
    return known


def vector_size(path):
    """The build a vector file needs, from the geometry and table writes in it."""
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) < 3 or fields[0] not in ("W", "X"):
            continue
        address, data = int(fields[1], 16), int(fields[2], 16)
        large = False
        if address == 0x100 and fields[0] == "W":
            mb, nb, z = data & 0xF, (data >> 4) & 0x1F, (data >> 9) & 0x7F
            large = mb > SMALL_LIMITS["mb"] or nb > SMALL_LIMITS["nb"] or z > SMALL_LIMITS["z"]
        elif address == 0x11C and fields[0] == "W":
            large = bool(data & 1) and ((data >> 8) & 0x3F) > SMALL_LIMITS["k"]
        elif 0x200 <= address < 0x400:
            row, slot = (address - 0x200) // 64, ((address - 0x200) // 4) % 16
            large = row >= SMALL_LIMITS["mb"] or slot >= SMALL_LIMITS["slots"]
        elif 0x1000 <= address < 0x2000:
            column, lane = (address - 0x1000) // 64, (address - 0x1000) % 64
            large = column >= SMALL_LIMITS["nb"] or lane >= SMALL_LIMITS["z"]
        elif 0x2000 <= address < 0x4000:
            column, half = (address - 0x2000) // 128, ((address - 0x2000) // 4) % 2
            large = column >= SMALL_LIMITS["nb"] or half != 0
        if large:
            return "full"
    return "small"


def random_tests(folder):
    tests = []
    for path in sorted(Path(folder).resolve().glob("random_*.vec")):
        test = Test(path.stem, "full", [f"+VECTORS={path}"] + RANDOM_PLUSARGS, "replay")
        test.verilator_only = True
        tests.append(test)
    return tests


def sva_lists():
    folder = ROOT / SVA_DIR
    if not folder.is_dir():
        return []
    return [str(path.relative_to(ROOT)) for path in sorted(folder.glob("*.f"))]


def file_lists(size, extra):
    checkers = [] if size == "netlist" else sva_lists()
    return [RTL_LISTS[size]] + checkers + list(extra) + [TB_LIST]


def run(command, log, timeout, cwd=ROOT):
    start = time.time()
    with open(log, "w") as handle:
        handle.write("$ " + " ".join(shlex.quote(part) for part in command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\nrunner: timed out after {timeout} s\n")
            code = -1
    return code, time.time() - start


def build_verilator(build, size, extra, coverage, jobs):
    folder = build / f"verilator-{size}"
    folder.mkdir(parents=True, exist_ok=True)
    command = ["verilator"] + VERILATOR_FLAGS
    if coverage:
        command += ["--coverage-line", "--coverage-user"]
    for name in file_lists(size, extra):
        command += ["-f", name]
    command += ["--top-module", TOP, "-Mdir", str(folder), "-o", "Vtb_top", "-j", str(jobs)]
    started = time.time()
    if size == "full":
        command = [flag for flag in command if flag != "--binary"] + ["--main", "--exe"]
        code, _ = run(command, folder / "build.log", timeout=3600)
        if code == 0:
            make = ["make", "-C", str(folder), "-f", "Vtb_top.mk", "-j", str(jobs)] + FULL_MAKEFLAGS
            code, _ = run(make, folder / "compile.log", timeout=3600)
    else:
        code, _ = run(command + ["-MAKEFLAGS", VERILATOR_MAKEFLAGS], folder / "build.log", timeout=3600)
    seconds = time.time() - started
    print(f"build verilator {size}: {'ok' if code == 0 else 'FAILED'} ({seconds:.0f} s)", flush=True)
    return folder / "Vtb_top" if code == 0 else None


def build_verilator_unit(build, test, size, jobs, coverage):
    filelist, top = test.unit
    folder = build / f"verilator-{test.name}-{size}"
    folder.mkdir(parents=True, exist_ok=True)
    command = ["verilator"] + VERILATOR_FLAGS + ["--unroll-count", "1"]
    if coverage:
        command += ["--coverage-line", "--coverage-user"]
    if size == "small":
        command.append("+define+IMB_SMALL")
    command += ["-f", filelist, "--top-module", top, "-Mdir", str(folder), "-o", f"V{top}",
                "-j", str(jobs), "-MAKEFLAGS", VERILATOR_MAKEFLAGS]
    code, seconds = run(command, folder / "build.log", timeout=3600)
    print(f"build verilator {test.name} {size}: {'ok' if code == 0 else 'FAILED'} ({seconds:.0f} s)", flush=True)
    return folder / f"V{top}" if code == 0 else None


def write_unit_filelist(build, test):
    folder = build / f"sim-{test.name}"
    folder.mkdir(parents=True, exist_ok=True)
    filelist = folder / "files.f"
    filelist.write_text(f"-f {test.unit[0]}\n")
    return filelist


def write_sim_filelist(build, size, extra):
    folder = build / f"sim-{size}"
    folder.mkdir(parents=True, exist_ok=True)
    filelist = folder / "files.f"
    filelist.write_text("".join(f"-f {name}\n" for name in file_lists(size, extra)))
    return filelist


def test_plusargs(test, seed):
    return [f"+TEST={test.test_arg}", f"+SEED={seed}"] + test.plusargs


def verilator_command(binary, test, seed, build, coverage, label):
    command = [str(binary)] + test_plusargs(test, seed) + [f"+verilator+seed+{seed}"]
    if test.name == "random_init":
        command.append("+verilator+rand+reset+2")
    if coverage:
        folder = build / "coverage"
        folder.mkdir(parents=True, exist_ok=True)
        command.append(f"+verilator+coverage+file+{folder / (label + '.dat')}")
    return command


def sim_command(template, filelist, test, seed, folder, size="full"):
    options = ""
    if test.name == "random_init":
        options = os.environ["IMB_SIM_RANDOM_INIT"].replace("{seed}", str(seed))
    plusargs = " ".join(shlex.quote(arg) for arg in test_plusargs(test, seed))
    text = template.replace("{filelist}", shlex.quote(str(filelist)))
    text = text.replace("{top}", test.unit[1] if test.unit else TOP).replace("{seed}", str(seed)).replace("{build}", shlex.quote(str(folder)))
    if size == "netlist":
        options = (options + " " + os.environ.get("IMB_SIM_NETLIST_OPTIONS", "")).strip()
    if "{options}" in text:
        text = text.replace("{options}", options)
    elif options:
        text += " " + options
    text = text.replace("{plusargs}", plusargs)
    return ["bash", "-c", text]


def vector_bytes(test):
    for arg in test.plusargs:
        if arg.startswith("+VECTORS="):
            path = Path(arg.split("=", 1)[1])
            return path.stat().st_size if path.exists() else 0
    return 0


def start_order(runs):
    """Indexes of the runs, the longest expected first: the random regression, then the full-size tests,
    then the rest. In each group the directed tests come before the replays, which go by vector file size."""
    def key(index):
        test = runs[index][2]
        if getattr(test, "verilator_only", False):
            group = 0
        elif test.size == "full":
            group = 1
        else:
            group = 2
        return group, test.test_arg == "replay", -vector_bytes(test), index
    return sorted(range(len(runs)), key=key)


def passed(code, log, unit=False):
    text = Path(log).read_text(errors="replace")
    if unit:
        lines = text.splitlines()
        return code == 0 and any(line.startswith("PASS") for line in lines) \
            and not any(line.startswith("FAIL") for line in lines)
    return code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build_dir", nargs="?", help="build folder (outside the repository)")
    parser.add_argument("--build", help="build folder, as an option")
    parser.add_argument("--sim", default="verilator,sim",
                        help="simulators, comma-separated: verilator, sim (the command in IMB_SIM_CMD)")
    parser.add_argument("--tests", help="comma-separated test names (default: all)")
    parser.add_argument("--vectors", help="folder of model vector files, one replay test each")
    parser.add_argument("--random-vectors", help="folder of random regression vector files, run in Verilator only")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--coverage", action="store_true", help="Verilator line and user coverage")
    parser.add_argument("--verilator-size", default="small",
                        help="builds the Verilator runs may use: small, full or both")
    parser.add_argument("--filelist", action="append", default=[], help="extra file list, before the testbench")
    parser.add_argument("--netlist", help="file list of a gate-level netlist, run in the simulator in place of the RTL and checkers")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test")
    parser.add_argument("--known-issues", default=str(ROOT / KNOWN_ISSUES),
                        help="tests that may fail, one name and a reason a line")
    args = parser.parse_args()

    build_arg = args.build or args.build_dir
    if not build_arg:
        parser.error("a build folder is required")
    build = Path(build_arg).resolve()
    build.mkdir(parents=True, exist_ok=True)
    (build / "logs").mkdir(exist_ok=True)
    simulators = [name.strip() for name in args.sim.split(",") if name.strip()]
    verilator_sizes = [name.strip() for name in args.verilator_size.split(",") if name.strip()]
    known = read_known_issues(Path(args.known_issues))
    sim_size = "netlist" if args.netlist else "full"
    if args.netlist and "verilator" in simulators:
        parser.error("--netlist runs in the event-driven simulator only (--sim sim)")
    if args.netlist:
        RTL_LISTS["netlist"] = args.netlist

    tests = [Test(name, size) for name, size in TESTS]
    # the timing tests read the model's job file from the vector folder
    if args.vectors:
        for test in tests:
            test.plusargs.append(f"+VECTOR_DIR={Path(args.vectors).resolve()}")
    tests += [Test(name, "small", unit=(filelist, top)) for name, filelist, top in UNIT_TESTS]
    if args.vectors:
        folder = Path(args.vectors).resolve()
        files = sorted(folder.glob("*.vec")) if folder.is_dir() else []
        if not files:
            print(f"no vector files in {folder}")
            print("0 passed, 1 failed")
            return 1
        for path in files:
            tests.append(Test("replay_" + path.stem, vector_size(path), [f"+VECTORS={path}"], "replay"))
    if args.random_vectors:
        chosen = random_tests(args.random_vectors)
        if not chosen:
            print(f"no random regression vectors in {args.random_vectors}")
            print("0 passed, 1 failed")
            return 1
        tests += chosen
    if args.tests:
        wanted = set(args.tests.split(","))
        tests = [test for test in tests if test.name in wanted]
        if not tests:
            print("no test matches --tests")
            print("0 passed, 1 failed")
            return 1

    unknown = [name for name in simulators if name not in ("verilator", "sim")]
    if unknown:
        parser.error(f"unknown simulator {unknown[0]}")

    # one run per simulator; Verilator takes the full-size tests only when that build is asked for
    runs = []
    failures_to_build = []
    builds = []
    builder = concurrent.futures.ThreadPoolExecutor(max_workers=1)
    for simulator in simulators:
        if simulator == "verilator":
            chosen = []
            for test in tests:
                if test.size in verilator_sizes:
                    chosen.append((test, test.size))
                elif test.size == "small" and "full" in verilator_sizes:
                    chosen.append((test, "full"))
            left = len(tests) - len(chosen)
            if left:
                print(f"verilator: {left} full-size tests not run (--verilator-size full runs them)")
            # one build at a time, the full-size model first, while the runs of the models already built go on
            binaries = {}
            for size in sorted({size for test, size in chosen if not test.unit}):
                binaries[size] = builder.submit(build_verilator, build, size, args.filelist, args.coverage, args.jobs)
                builds.append((f"verilator-{size}", binaries[size]))
            for test, size in chosen:
                if test.unit:
                    binary = builder.submit(build_verilator_unit, build, test, size, args.jobs, args.coverage)
                    builds.append((f"verilator-{test.name}", binary))
                    runs.append(("verilator", size, test, binary))
                else:
                    runs.append(("verilator", size, test, binaries[size]))
        elif simulator == "sim":
            template = os.environ.get("IMB_SIM_CMD")
            if not template:
                print("sim: IMB_SIM_CMD is not set")
                failures_to_build.append("sim")
                continue
            for test in tests:
                if getattr(test, "verilator_only", False):
                    continue
                if test.unit:
                    runs.append(("sim", "full", test, write_unit_filelist(build, test)))
                else:
                    runs.append(("sim", sim_size, test, write_sim_filelist(build, sim_size, args.filelist)))

    if not runs and not failures_to_build:
        print("no test to run")
        print("0 passed, 1 failed")
        return 1

    def execute(item):
        simulator, size, test, target = item
        label = f"{test.name}[{simulator}]"
        log = build / "logs" / f"{test.name}-{simulator}.log"
        if isinstance(target, concurrent.futures.Future):
            target = target.result()
        if target is None:
            return label, test, False, 0.0, log
        if simulator == "sim" and test.name == "random_init" and not os.environ.get("IMB_SIM_RANDOM_INIT"):
            log.write_text("sim: IMB_SIM_RANDOM_INIT is not set, so the random initial state cannot be applied\n")
            return label, test, False, 0.0, log
        if simulator == "verilator":
            command = verilator_command(target, test, args.seed, build, args.coverage, f"{test.name}-{simulator}")
        else:
            command = sim_command(os.environ["IMB_SIM_CMD"], target, test, args.seed, build / "logs", size)
        code, seconds = run(command, log, args.timeout)
        return label, test, passed(code, log, bool(test.unit)), seconds, log

    # started longest first and reported as they end, then listed in the order of the run list
    started = time.time()
    outcomes = [None] * len(runs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(execute, runs[index]): index for index in start_order(runs)}
        for count, future in enumerate(concurrent.futures.as_completed(futures), start=1):
            outcomes[futures[future]] = future.result()
            label, test, ok, seconds, log = outcomes[futures[future]]
            print(f"ended {count}/{len(runs)}: {label} {'passed' if ok else 'did not pass'} "
                  f"({seconds:.0f} s, {time.time() - started:.0f} s from the start)", flush=True)

    builder.shutdown()
    failures_to_build = [name for name, binary in builds if binary.result() is None] + failures_to_build

    results = []
    for label, test, ok, seconds, log in outcomes:
        known_reason = known.get(test.name) or known.get(label)
        if ok:
            state = "PASS"
        elif known_reason is not None:
            state = "KNOWN"
        else:
            state = "FAIL"
        detail = f" ({known_reason})" if state == "KNOWN" else ""
        if ok and known_reason is not None:
            detail = " (listed as a known issue, now passes)"
        where = f"  log {log}" if not ok else ""
        print(f"{state:5} {label:36} {seconds:6.1f} s{detail}{where}", flush=True)
        results.append(state)

    passed_count = results.count("PASS")
    failed_count = results.count("FAIL") + len(failures_to_build)
    known_count = results.count("KNOWN")
    print(f"{len(results)} runs in {time.time() - started:.0f} s")
    if failures_to_build:
        print("could not build: " + ", ".join(failures_to_build))
    if known_count:
        print(f"{known_count} known issues failed as listed")
    print(f"{passed_count} passed, {failed_count} failed")
    return 1 if failed_count else 0


if __name__ == "__main__":
    sys.exit(main())
