#!/usr/bin/env python3
"""usage: equiv.py ID, for a row of mutants.tsv that has a row in equiv.tsv"""

import json
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
DEPTH = 2
TIMEOUT = 1200


def row(table, ident, fields):
    with open(os.path.join(ROOT, "dv", "mutants", table)) as handle:
        for line in handle:
            cols = line.rstrip("\n").split("\t")
            if cols[0] == ident:
                return dict(zip(fields, cols))
    sys.exit(f"equiv: no row {ident} in {table}")


def blanks(text):
    return re.sub(r"[ \t]+", " ", text.strip())


def main():
    ident = sys.argv[1]
    mutant = row("mutants.tsv", ident, ["id", "file", "line", "old", "new", "test", "waiver"])
    proof = row("equiv.tsv", ident, ["id", "top", "free", "condition"])
    top = proof["top"]
    work = os.path.join(ROOT, "build", "equiv", ident)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "gold"))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "gate"))

    # the mutant, on the one line that holds its old text
    target = os.path.join(work, "gate", os.path.relpath(mutant["file"], "rtl"))
    with open(target) as handle:
        lines = handle.read().split("\n")
    hits = [i for i, text in enumerate(lines) if blanks(re.sub(r"//.*$", "", text)) == blanks(mutant["old"])]
    at = int(mutant["line"]) - 1
    if at not in hits:
        if len(hits) != 1:
            sys.exit(f"equiv: the old text of {ident} is on {len(hits)} lines")
        at = hits[0]
    indent = re.match(r"[ \t]*", lines[at]).group(0)
    lines[at] = indent + mutant["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))

    # every module of the mutated copy gets its own name
    sources = []
    for base, _, names in os.walk(os.path.join(work, "gate")):
        sources += [os.path.join(base, name) for name in names if name.endswith(".sv")]
    modules = set()
    for path in sources:
        with open(path) as handle:
            modules |= set(re.findall(r"^\s*module\s+(\w+)", handle.read(), re.M))
    pattern = re.compile(r"\b(" + "|".join(sorted(modules)) + r")\b")
    for path in sources:
        with open(path) as handle:
            text = handle.read()
        with open(path, "w") as handle:
            handle.write(pattern.sub(r"\1_mutant", text))

    # ports and registers of the compared module
    with open(os.path.join(ROOT, "rtl", "lub.f")) as handle:
        listed = [entry.strip() for entry in handle if entry.strip() and not entry.startswith("+")]
    packages = [entry for entry in listed if entry.endswith("_pkg.sv")]
    designs = [entry for entry in listed if not entry.endswith("_pkg.sv")]
    include = "+incdir+" + os.path.join(work, "gold")
    with open(os.path.join(work, "files.f"), "w") as handle:
        handle.write(include + "\n")
        handle.writelines(os.path.join(work, "gold", entry) + "\n" for entry in packages + designs)
        handle.writelines(os.path.join(work, "gate", entry) + "\n" for entry in designs)
        handle.write(os.path.join(work, "harness.sv") + "\n")
    survey = (
        f"read_slang -D SYNTHESIS -F {work}/gold/lub.f --top {top}; hierarchy -top {top}; "
        f"write_json {work}/ports.json; proc; flatten; opt_clean; "
        f"tee -q -o {work}/registers.txt select -list w:*_q; "
        f"tee -q -o {work}/cone.txt select -list w:{proof['free']} %co*"
    )
    subprocess.run(["yosys", "-q", "-p", survey], cwd=os.path.join(work, "gold"), check=True)
    with open(os.path.join(work, "ports.json")) as handle:
        ports = json.load(handle)["modules"][top]["ports"]
    with open(os.path.join(work, "registers.txt")) as handle:
        registers = sorted(
            name.split("/", 1)[1]
            for name in handle.read().split()
            if "/" in name and not name.split("/", 1)[1].startswith("$")
        )
    # registers and outputs that the free register reaches; every other register has the same next
    # state in both copies and every other output the same value, so the registers are assumed equal
    # and the outputs left out
    with open(os.path.join(work, "cone.txt")) as handle:
        reached = [name.split("/", 1)[1].replace("$driver$", "") for name in handle.read().split() if "/" in name]
    cone = {
        register
        for register in registers
        if register == proof["free"]
        or any(name == register or name.startswith((register + ".", register + "[")) for name in reached)
    }
    if proof["free"] not in registers:
        sys.exit(f"equiv: register {proof['free']} of {ident} is not a register of {top}")

    # harness
    inputs = [(name, len(port["bits"])) for name, port in ports.items() if port["direction"] == "input"]
    outputs = [(name, len(port["bits"])) for name, port in ports.items() if port["direction"] == "output"]
    text = ["module equiv_top ("]
    text.append(",\n".join(f"    input logic [{width - 1}:0] {name}" for name, width in inputs))
    text.append(");")
    for name, width in outputs:
        text.append(f"  logic [{width - 1}:0] gold_{name};")
        text.append(f"  logic [{width - 1}:0] gate_{name};")
    for copy, module in (("gold", top), ("gate", top + "_mutant")):
        connections = [f"      .{name}({name})" for name, _ in inputs]
        connections += [f"      .{name}({copy}_{name})" for name, _ in outputs]
        text.append(f"  {module} {copy} (")
        text.append(",\n".join(connections))
        text.append("  );")
    text.append("  always_comb begin")
    for name, _ in outputs:
        if any(entry == name or entry.startswith((name + ".", name + "[")) for entry in reached):
            text.append(f"    assert (gold_{name} == gate_{name});")
    for name in registers:
        if name in cone and name != proof["free"]:
            text.append(f"    assert (gold.{name} == gate.{name});")
    text.append(f"    assert ({proof['condition']});")
    text.append("  end")
    text.append("endmodule")
    with open(os.path.join(work, "harness.sv"), "w") as handle:
        handle.write("\n".join(text) + "\n")

    # the mutated copy takes the registers outside the cone from the original, and the logic that
    # then has the same inputs in both copies is merged
    front = "hierarchy -top equiv_top; proc; flatten; opt_clean"
    subprocess.run(
        ["yosys", "-q", "-p", f"read_slang -D SYNTHESIS -F {work}/files.f --top equiv_top; {front}; "
         f"tee -q -o {work}/kept.txt select -list w:gate.*"],
        cwd=work,
        check=True,
    )
    with open(os.path.join(work, "kept.txt")) as handle:
        kept = {name.split("/", 1)[1] for name in handle.read().split() if "/" in name}
    shared = []
    for name in registers:
        if name not in cone and "gate." + name in kept:
            shared.append(f"delete w:gate.{name} %ci1:+[Q] w:* %d")
            shared.append(f"connect -set \\gate.{name} \\gold.{name}")

    # the proof starts from the state after a reset, and the reset stays a free input
    with open(os.path.join(work, "equiv.sby"), "w") as handle:
        handle.write(
            f"[options]\nmode prove\ndepth {DEPTH}\n\n[engines]\nsmtbmc yices\n\n[script]\n"
            f"read_slang -D SYNTHESIS -F {work}/files.f --top equiv_top\n"
            "hierarchy -top equiv_top\nproc\nflatten\nopt_clean\n"
            + "\n".join(shared)
            + "\nopt_clean\nopt -fast\nchformal -lower\n"
            "sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w equiv_top\nsetundef -zero -init\n"
            "prep -top equiv_top\n"
        )
    result = subprocess.run(
        ["sby", "-f", "equiv.sby"],
        cwd=work,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        timeout=TIMEOUT,
        check=False,
    )
    with open(os.path.join(work, "sby.log"), "w") as handle:
        handle.write(result.stdout)
    status = re.findall(r"DONE \((\w+), rc=", result.stdout)
    print(
        f"equiv {ident}: {status[-1] if status else 'no result'} "
        f"({top}, {len([r for r in registers if r in cone]) - 1} "
        f"registers proved and {len([r for r in registers if r not in cone])} shared outside the cone, depth {DEPTH})"
    )
    sys.exit(0 if status and status[-1] == "PASS" else 1)


if __name__ == "__main__":
    main()
