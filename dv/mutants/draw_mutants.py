#!/usr/bin/env python3
"""Draw the planted-fault lines once and write the mutant table.

Run once; later draws only append rows (--append). The drawing uses shuf with a
fixed random source, so a rerun on the same tree draws the same lines.
"""
import argparse
import difflib
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")

UNITS = {
    "shifter": ["imb_shifter.sv", "imb_shifter_net.sv"],
    "posterior": ["imb_posterior.sv"],
    "cn_array": ["imb_cnp*.sv", "imb_cn_array.sv", "imb_check_state.sv"],
    "scheduler": ["imb_scheduler.sv"],
    "convergence": ["imb_convergence.sv"],
    "core": ["imb_core*.sv"],
    "ingest": ["imb_ingest*.sv"],
    "regfile": ["imb_regfile.sv"],
    "code_store": ["imb_code_store.sv", "imb_commit_check.sv", "imb_store_*.sv"],
    "confidence": ["imb_confidence.sv"],
    "decision": ["imb_decision*.sv"],
    "stats": ["imb_stats.sv"],
    "osd": ["imb_osd*.sv"],
    "network": ["imb_benes.sv"],
}

# tests run against each unit's mutants, in order, until one fails
UNIT_TESTS = {
    "shifter": "unit_shifter,replay_random_bb",
    "posterior": "replay_random_bb,replay_self_hazard",
    "cn_array": "unit_cn_array,replay_random_bb",
    "scheduler": "replay_self_hazard,replay_random_bb",
    "convergence": "replay_converge_1_to_6,replay_random_bb",
    "core": "replay_random_bb,replay_converge_1_to_6,timeout",
    "ingest": "framing,replay_framing",
    "regfile": "replay_regs,smoke",
    "code_store": "replay_commit_errors,replay_code_switch",
    "confidence": "replay_random_bb,replay_outcome_map",
    "decision": "replay_outcome_map,backpressure",
    "stats": "smoke,replay_random_bb",
    "osd": "replay_osd_fail,replay_osd_sliding,osd_expiry,osd_deadline_setting,replay_osd_solved,"
           "replay_osd_dependent,replay_osd_ties,replay_osd_k,replay_osd_order",
    "network": "unit_benes",
}

# fault operators, tried in this order from the row's starting point
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!-]) > (?!=)", " >= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
    (r"!(?=[a-z(])", ""),
    (r"~(?=[a-z(])", ""),
]

CONTROL = re.compile(
    r"state|valid|ready|busy|enable|_en\b|count|ptr|done|start|commit|flush|"
    r"expired|squash|issue|last|first|error|pending|window|release|bind|gap|"
    r"converged|verdict|iteration|snapshot|clear|drain|copy|admit|open|discard",
    re.IGNORECASE,
)
SKIP = re.compile(r"^\s*(//|localparam|parameter|typedef|input|output|logic|import|module|"
                  r"endmodule|assert|assume|cover|`)")
RESET = re.compile(r"rst_ni")
# a line whose names are all constants is settled at elaboration, so no test can reach its fault
NAME = re.compile(r"\b[A-Za-z_][A-Za-z0-9_]*\b")
KEYWORDS = {"if", "else", "begin", "end", "for", "assign", "genvar", "int", "unsigned", "signed"}


def elaboration_only(text):
    names = [n for n in NAME.findall(re.sub(r"\d+'[bdhBDH]\w+", "", text)) if n not in KEYWORDS]
    return "$" in text or not names or all(n.isupper() or n[0].isdigit() for n in names)


def changed_lines(path, since):
    """Line numbers of path that are new or changed since the given commit."""
    out = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=ROOT,
                         capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out, re.MULTILINE):
        first, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(first, first + count))
    return numbers


def candidates(since=None, only=None):
    rows = []
    for unit, patterns in UNITS.items():
        files = sorted({p for pat in patterns for p in (ROOT / "rtl").glob(pat)})
        for path in files:
            if only and path.name not in only:
                continue
            allowed = changed_lines(path, since) if since else None
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if allowed is not None and number not in allowed:
                    continue
                if SKIP.match(text) or RESET.search(text) or "//" in text or elaboration_only(text):
                    continue
                if not any(re.search(op, text) for op, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                rows.append((unit, f"rtl/{path.name}", number, kind, text))
    return rows


def shuf(lines, count, seed):
    if not lines or count == 0:
        return []
    source = ROOT / "build" / "mutant_seed"
    source.parent.mkdir(exist_ok=True)
    source.write_bytes((seed * 4096).encode())
    out = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in out.stdout.splitlines() if line]


def mutate(text, start):
    for step in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        if re.search(pattern, text):
            return re.sub(pattern, replacement, text, count=1)
    return None


def git_text(commit, path):
    return subprocess.run(["git", "show", f"{commit}:{path}"], cwd=ROOT, capture_output=True, text=True,
                          check=True).stdout.splitlines()


def relocate(since):
    """Move every row to the line that its text moved to since the given commit, matching the two versions of
    the file line by line, so that a row never jumps to another line with the same text."""
    lines = TABLE.read_text().splitlines()
    names = lines[0].split("\t")
    out = [lines[0]]
    for line in lines[1:]:
        row = dict(zip(names, line.split("\t")))
        old = git_text(since, row["file"])
        new = (ROOT / row["file"]).read_text().splitlines()
        number = int(row["line"]) - 1
        matcher = difflib.SequenceMatcher(None, old, new, autojunk=False)
        for tag, first_old, last_old, first_new, _ in matcher.get_opcodes():
            if tag == "equal" and first_old <= number < last_old:
                row["line"] = str(first_new + number - first_old + 1)
                break
        else:
            print(f"{row['id']}: line {number + 1} of {row['file']} changed; left as it was")
        out.append("\t".join(row[name] for name in names))
    TABLE.write_text("\n".join(out) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="imb-mutants")
    parser.add_argument("--append", action="store_true")
    parser.add_argument("--since", help="draw only lines new or changed since this commit")
    parser.add_argument("--files", nargs="*", default=[], help="draw only from these RTL files")
    parser.add_argument("--tests", nargs="*", default=[],
                        help="UNIT=TESTS pairs that replace a unit's tests for this draw")
    parser.add_argument("--relocate", metavar="COMMIT",
                        help="only move the rows to where their lines went since this commit, and draw nothing")
    args = parser.parse_args()
    if args.relocate:
        relocate(args.relocate)
        return
    unit_tests = dict(UNIT_TESTS)
    unit_tests.update(pair.split("=", 1) for pair in args.tests)

    existing = []
    if TABLE.exists():
        if not args.append:
            raise SystemExit("table exists; later draws only append (--append)")
        existing = TABLE.read_text().splitlines()[1:]
    taken = {tuple(line.split("\t")[2:4]) for line in existing}

    pool = [r for r in candidates(args.since, args.files) if (r[1], str(r[2])) not in taken]
    keyed = {f"{r[1]}:{r[2]}": r for r in pool}

    # one control and one data line per unit first, then the rest from the whole pool
    drawn = []
    for unit in sorted({r[0] for r in pool}, key=list(UNITS).index):
        for kind in ("control", "data"):
            keys = [k for k, r in keyed.items() if r[0] == unit and r[3] == kind]
            drawn += shuf(keys, 1, f"{args.seed}-{unit}-{kind}")
    for kind in ("control", "data"):
        have = sum(1 for k in drawn if keyed[k][3] == kind)
        keys = [k for k, r in keyed.items() if r[3] == kind and k not in drawn]
        drawn += shuf(keys, max(0, args.count // 2 - have), f"{args.seed}-{kind}")

    rows = existing[:]
    next_id = len(existing) + 1
    for index, key in enumerate(drawn):
        unit, path, number, kind, text = keyed[key]
        new = mutate(text, index)
        rows.append("\t".join([f"M{next_id:02d}", unit, path, str(number), kind,
                               text.strip(), new.strip(), unit_tests[unit]]))
        next_id += 1

    header = "id\tunit\tfile\tline\tkind\told\tnew\ttest"
    TABLE.write_text("\n".join([header] + rows) + "\n")


if __name__ == "__main__":
    main()
