#!/usr/bin/env python3
"""Prove a planted-fault copy of a unit sequentially equivalent to the original unit.

Every named register except the mutated one is cut, and the original copy drives its
readers in both copies. The harness asserts that the outputs and the cut registers of
the two copies agree in every cycle after reset, which makes the cut exact.
"""
import argparse
import json
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE.parent))

from run_mutants import apply, read_rows  # noqa: E402


def read_config(path):
    config = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            key, _, value = line.partition("=")
            config[key.strip()] = value.strip()
    config["files"] = config["files"].split()
    config["defines"] = config.get("defines", "").split()
    config["depth"] = int(config.get("depth", "2"))
    config["engine"] = config.get("engine", "smtbmc yices")
    config["expect"] = config.get("expect", "PASS")
    return config


def run(command, cwd, log):
    result = subprocess.run(command, cwd=cwd, capture_output=True, text=True)
    (cwd / log).write_text(result.stdout + result.stderr)
    return result.returncode


def flatten(tree, config, name, work):
    defines = " ".join(f"-D{define}" for define in config["defines"])
    files = " ".join(str(tree / "rtl" / file) for file in config["files"])
    script = "\n".join([
        f"read_slang {defines} {files} --top {config['top']}",
        f"hierarchy -top {config['top']}",
        "proc",
        "flatten",
        "memory -nomap",
        "memory_map",
        "chtype -map $shiftx $shift",
        "setundef -zero",
        "opt_clean",
        f"hierarchy -top {config['top']}",
        f"rename {config['top']} {name}",
        f"write_rtlil {name}.il",
    ])
    (work / f"{name}.ys").write_text(script + "\n")
    return run(["yosys", "-q", "-s", f"{name}.ys"], work, f"{name}.log")


def ports(path, module):
    data = json.loads(path.read_text())["modules"][module]["ports"]
    return {name: (port["direction"], len(port["bits"])) for name, port in data.items()}


def original_wires(path, module):
    return set(json.loads(path.read_text())["modules"][module]["netnames"])


def escaped(name):
    return "\\" + name + " "


def harness(original, exposed):
    lines = ["module imb_equiv_harness ("]
    inputs = [(name, width) for name, (direction, width) in original.items() if direction == "input"]
    lines.append(",\n".join(f"  input wire [{width - 1}:0] {escaped(name)}" for name, width in inputs))
    lines.append(");")

    outputs = [(name, width) for name, (direction, width) in exposed.items() if direction == "output"]
    registers = [name for name, _ in outputs if name not in original]
    for index, (name, width) in enumerate(outputs):
        lines.append(f"  wire [{width - 1}:0] gold_{index};")
        lines.append(f"  wire [{width - 1}:0] gate_{index};")
    signals = {name: index for index, (name, _) in enumerate(outputs)}

    for copy in ("gold", "gate"):
        connections = [f"    .{escaped(name)}({escaped(name)})" for name, _ in inputs]
        connections += [f"    .{escaped(name)}({copy}_{signals[name]})" for name, _ in outputs]
        connections += [f"    .{escaped(name + '.i')}(gold_{signals[name]})" for name in registers]
        lines.append(f"  {copy} u_{copy} (")
        lines.append(",\n".join(connections))
        lines.append("  );")

    lines.append("  always @* begin")
    lines.append("    if ($initstate) begin")
    lines.append(f"      assume (!{escaped('rst_ni')});")
    for name in registers:
        lines.append(f"      assume (gold_{signals[name]} == gate_{signals[name]});")
    lines.append("    end")
    for name, _ in outputs:
        lines.append(f"    assert (gold_{signals[name]} == gate_{signals[name]});")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n", len(registers), len(outputs)


def prove(config, rows, build):
    row = dict(rows.get(config["row"], {}))
    row.update({key: config[key] for key in ("file", "line", "old", "new") if key in config})
    row.setdefault("line", "0")
    work = build / config["row"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)

    for name in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", work / name / "rtl")
    if not apply(row, work / "gate"):
        return "line gone", 0.0, ""
    diff = subprocess.run(["diff", str(work / "gold" / row["file"]), str(work / "gate" / row["file"])],
                          capture_output=True, text=True).stdout
    (work / "mutation.diff").write_text(diff)

    start = time.monotonic()
    for name in ("gold", "gate"):
        if flatten(work / name, config, name, work) != 0:
            return "build error", time.monotonic() - start, ""

    # the mutated register, and where a copy of it has no enable, the registers that copy it
    held = config["register"].split()
    register = " ".join(held)
    kept = " ".join(f"gold/w:{name} gate/w:{name} %u" for name in held) + " %u" * (len(held) - 1)
    script = "\n".join([
        "read_rtlil gold.il",
        "read_rtlil gate.il",
        "write_json original.json",
        f"expose -dff -cut -shared gold/* gate/* %u {kept} %d",
        "write_rtlil parts.il",
        "write_json exposed.json",
    ])
    (work / "expose.ys").write_text(script + "\n")
    if run(["yosys", "-q", "-s", "expose.ys"], work, "expose.log") != 0:
        return "build error", time.monotonic() - start, ""

    original = ports(work / "original.json", "gold")
    exposed = ports(work / "exposed.json", "gold")
    wires = original_wires(work / "original.json", "gold")
    for name in held:
        if name not in wires or name in exposed:
            return f"register {name} not found", time.monotonic() - start, ""
    text, matched, asserted = harness(original, exposed)
    (work / "harness.v").write_text(text)

    sby = "\n".join([
        "[options]",
        "mode prove",
        f"depth {config['depth']}",
        "",
        "[engines]",
        config["engine"],
        "",
        "[script]",
        "read_rtlil parts.il",
        "read_verilog -formal harness.v",
        "hierarchy -top imb_equiv_harness",
        "flatten",
        "prep -top imb_equiv_harness",
        "",
        "[files]",
        "parts.il",
        "harness.v",
    ])
    (work / "prove.sby").write_text(sby + "\n")
    run(["sby", "-f", "prove.sby"], work, "sby.log")
    elapsed = time.monotonic() - start
    status = (work / "prove" / "status")
    result = status.read_text().split()[0] if status.exists() else "ERROR"
    detail = f"{matched} registers matched, {asserted} pairs asserted, {register} held back"
    return result, elapsed, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("rows", nargs="*")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_rows()}
    configs = sorted(HERE.glob("*.cfg"))
    if args.rows:
        configs = [Path(row) if row.endswith(".cfg") else HERE / f"{row}.cfg" for row in args.rows]

    failed = False
    for path in configs:
        config = read_config(path)
        result, elapsed, detail = prove(config, rows, args.build.resolve())
        print(f"{config['row']}\t{config['top']}\t{result} (expected {config['expect']})\t{elapsed:.1f} s\t{detail}")
        failed = failed or result != config["expect"]
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
