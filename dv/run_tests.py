#!/usr/bin/env python3
"""Runs the top-level testbench tests in Verilator and in the simulator of IMB_SIM_CMD."""

import argparse
import os
import shlex
import shutil
import subprocess
import sys
import threading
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
    ("discard_first_tag", "small"),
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
    ("port_admission_release", "small"),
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
    ("discard_first_tag_full", "full"),
    ("gaps_osd_sliding_flush", "small"),
    ("gaps_osd_sliding_reset", "small"),
    ("gaps_osd_sliding_expiry", "small"),
    ("gaps_osd_sliding_backpressure", "small"),
    ("gaps_osd_k_columns", "small"),
    ("erasure_latency", "full"),
    ("erasure_sliding_latency", "full"),
    ("erasure_latency_match", "small"),
    ("erasure_limit", "small"),
    ("erasure_frame_errors", "small"),
    ("erasure_reset_flush", "small"),
    ("erasure_off", "small"),
    ("erasure_code_switch", "small"),
    ("erasure_backpressure", "small"),
    ("erasure_first_cycle", "small"),
    ("erasure_more_commit_busy", "small"),
    ("erasure_more_rule_a", "small"),
    ("dem_latency", "full"),
    ("dem_period", "full"),
    ("dem_sliding_latency", "full"),
    ("dem_sliding_cap", "full"),
    ("dem_osd_expiry", "small"),
    ("dem_registers", "small"),
    ("dem_reset", "small"),
    ("dem_flush", "small"),
    ("dem_backpressure", "small"),
    ("dem_code_switch", "small"),
]

# unit testbenches: name, file list, top
UNIT_TESTS = [
    ("unit_shifter", "dv/unit/shifter/tb.f", "tb_shifter"),
    ("unit_benes", "dv/unit/benes/tb.f", "tb_benes"),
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


# a session that checks register widths of the reduced build says so in a note, and the simulator then runs it on
# that build instead of the full one
REDUCED_ONLY_NOTE = "# reduced build only"


def reduced_only(path):
    return REDUCED_ONLY_NOTE in path.read_text().splitlines()[:4]


def vector_size(path):
    """The build a vector file needs, from the geometry and table writes in it."""
    if reduced_only(path):
        return "small"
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
        elif address == 0x12C and fields[0] == "W":
            large = (data & 0x7F) > SMALL_LIMITS["z"]
        elif address in (0x134, 0x138):
            large = (data >> SMALL_LIMITS["z"] if address == 0x134 else data) != 0
        elif 0x800 <= address < 0xC00:
            row, offset = (address - 0x800) // 128, (address - 0x800) % 64
            large = row >= SMALL_LIMITS["mb"] or offset in (8, 16) or offset > 12
        elif 0x1800 <= address < 0x1840:
            large = address - 0x1800 >= SMALL_LIMITS["z"]
        elif 0x3000 <= address < 0x3080:
            large = (address - 0x3000) % 8 != 0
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


def sim_command(template, filelist, test, seed, folder, size="full", cache=None):
    options = ""
    if test.name == "random_init":
        options = os.environ["IMB_SIM_RANDOM_INIT"].replace("{seed}", str(seed))
    plusargs = " ".join(shlex.quote(arg) for arg in test_plusargs(test, seed))
    text = template.replace("{filelist}", shlex.quote(str(filelist)))
    text = text.replace("{top}", test.unit[1] if test.unit else TOP).replace("{seed}", str(seed)).replace("{build}", shlex.quote(str(folder)))
    if "{cache}" in text:
        text = text.replace("{cache}", shlex.quote(str(cache or folder / "sim-cache")))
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


class Job:
    def __init__(self, action, needs=()):
        self.action = action
        self.needs = list(needs)
        self.done = False
        self.result = None
        self.error = None


def schedule(jobs, slots, report):
    """Run the jobs on a number of slots, each as soon as the jobs it needs are done. A free slot takes the first
    job in list order that is ready, so a model's runs start while another model still builds."""
    waiting = list(jobs)
    condition = threading.Condition()

    def worker():
        while True:
            with condition:
                while True:
                    if not waiting:
                        return
                    job = next((job for job in waiting if all(need.done for need in job.needs)), None)
                    if job:
                        waiting.remove(job)
                        break
                    condition.wait()
            try:
                job.result = job.action(*[need.result for need in job.needs])
            except Exception as error:
                job.error = error
            with condition:
                job.done = True
                condition.notify_all()
            report(job)

    threads = [threading.Thread(target=worker) for _ in range(max(1, slots))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()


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
            test = Test("replay_" + path.stem, vector_size(path), [f"+VECTORS={path}"], "replay")
            test.reduced_only = reduced_only(path)
            tests.append(test)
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
            # the full-size model first, because its runs are the longest
            models = {}
            for size in sorted({size for test, size in chosen if not test.unit}):
                models[size] = Job(lambda size=size: build_verilator(build, size, args.filelist, args.coverage,
                                                                     args.jobs))
                builds.append((f"verilator-{size}", models[size]))
            for test, size in chosen:
                if test.unit:
                    model = Job(lambda test=test, size=size: build_verilator_unit(build, test, size, args.jobs,
                                                                                  args.coverage))
                    builds.append((f"verilator-{test.name}", model))
                    runs.append(("verilator", size, test, model))
                else:
                    runs.append(("verilator", size, test, models[size]))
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
                    size = "small" if getattr(test, "reduced_only", False) and not args.netlist else sim_size
                    runs.append(("sim", size, test, write_sim_filelist(build, size, args.filelist)))

    if not runs and not failures_to_build:
        print("no test to run")
        print("0 passed, 1 failed")
        return 1

    # The simulator keeps each compiled design in the cache folder. It is emptied first, so that an earlier
    # checkout's designs do not pile up there.
    cache = build / "sim-cache"
    shutil.rmtree(cache, ignore_errors=True)
    if "sim" in simulators:
        cache.mkdir()

    def execute(item, target=None):
        simulator, size, test, filelist = item
        label = f"{test.name}[{simulator}]"
        log = build / "logs" / f"{test.name}-{simulator}.log"
        if simulator == "verilator" and target is None:
            log.write_text("runner: the Verilator model was not built\n")
            return label, test, False, 0.0, log
        if simulator == "sim" and test.name == "random_init" and not os.environ.get("IMB_SIM_RANDOM_INIT"):
            log.write_text("sim: IMB_SIM_RANDOM_INIT is not set, so the random initial state cannot be applied\n")
            return label, test, False, 0.0, log
        if simulator == "verilator":
            command = verilator_command(target, test, args.seed, build, args.coverage, f"{test.name}-{simulator}")
        else:
            command = sim_command(os.environ["IMB_SIM_CMD"], filelist, test, args.seed, build / "logs", size, cache)
        code, seconds = run(command, log, args.timeout)
        return label, test, passed(code, log, bool(test.unit)), seconds, log

    # Every build goes first, then the first run of each design, then the runs longest first. A Verilator run
    # waits for its model. A simulator run waits for the first run of its design, the shortest expected, which
    # fills the cache, so that no two runs write one entry.
    order = start_order(runs)
    designs = {}
    for index in order:
        simulator, _, test, filelist = runs[index]
        if simulator == "sim" and test.name != "random_init":
            designs[index] = str(filelist)
    leads = {design: index for index, design in designs.items()}
    lead_jobs = {index: Job(lambda *_, item=runs[index]: execute(item)) for index in leads.values()}
    jobs = [job for _, job in builds] + [lead_jobs[index] for index in order if index in lead_jobs]
    run_jobs = {job: index for index, job in lead_jobs.items()}
    for index in order:
        if index in lead_jobs:
            continue
        simulator, _, _, target = runs[index]
        if simulator == "verilator":
            job = Job(lambda model, item=runs[index]: execute(item, model), [target])
        else:
            needs = [lead_jobs[leads[designs[index]]]] if index in designs else []
            job = Job(lambda *_, item=runs[index]: execute(item), needs)
        run_jobs[job] = index
        jobs.append(job)

    started = time.time()
    outcomes = [None] * len(runs)
    ended = []
    lock = threading.Lock()

    def report(job):
        if job not in run_jobs:
            return
        simulator, size, test, _ = runs[run_jobs[job]]
        outcome = job.result
        if job.error is not None:
            log = build / "logs" / f"{test.name}-{simulator}.log"
            with open(log, "a") as handle:
                handle.write(f"\nrunner: {job.error!r}\n")
            outcome = (f"{test.name}[{simulator}]", test, False, 0.0, log)
        with lock:
            outcomes[run_jobs[job]] = outcome
            ended.append(job)
            label, _, ok, seconds, _ = outcome
            print(f"ended {len(ended)}/{len(runs)}: {label} {'passed' if ok else 'did not pass'} "
                  f"({seconds:.0f} s, {time.time() - started:.0f} s from the start)", flush=True)

    # started longest first and reported as they end, then listed in the order of the run list
    schedule(jobs, args.jobs, report)
    failures_to_build = [name for name, job in builds if job.result is None] + failures_to_build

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
