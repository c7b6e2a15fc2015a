#!/usr/bin/env python3
# Runs every test registered in a tests.list file under dv/.
#
# tests.list holds one test a line as whitespace-separated key=value fields,
# with '#' starting a comment and double quotes around values with blanks:
#   name=NAME top=MODULE files=PATH.f seed=N dut=MODULE
#   [args="+plusarg .."] [defines="NAME[=VALUE] .."] [params="NAME=VALUE .."] [timeout=SECONDS]
# files is relative to the repository root. seed (1 or more) seeds the simulator
# and the random initial state of every register of the dut module. A test
# passes when the simulator exits with 0 and its log holds the line TEST PASSED.
# Tests named in the known-issues table of doc/verification.rst (column Test)
# may fail without failing the run. --plusargs adds plusargs to the selected
# tests, in place of their own of the same name, and --timeout replaces their
# time limit. --mixes runs each selected test once per frame mix of a list
# such as 1-40 or 2,7, with +MIX=N, under the name NAME_mixN.

import argparse
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

import jobs

ROOT = Path(__file__).resolve().parent.parent
REQUIRED = ("name", "top", "files", "seed", "dut")
OPTIONAL = ("args", "defines", "params", "timeout")
DEFAULT_TIMEOUT = 300
BUILD_TIMEOUT = 1800
PASS_LINE = "TEST PASSED"

VERILATOR_BUILD = (
    "verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style"
    " --x-assign unique --x-initial unique -Mdir {workdir}/obj --top-module {top}"
    " -F {files} {params} {defines} " + os.environ.get("LUB_VERILATOR_FLAGS", "")
)
# line buffering, so that the log of a run stopped at its time limit shows how far it got
VERILATOR_RUN = "stdbuf -oL {workdir}/obj/V{top} +verilator+seed+{seed} +verilator+rand+reset+2 {plusargs}"


def read_tests(errors):
    tests = []
    for listing in sorted(ROOT.glob("dv/**/tests.list")):
        where = listing.relative_to(ROOT)
        for number, line in enumerate(listing.read_text().splitlines(), 1):
            try:
                words = shlex.split(line, comments=True)
            except ValueError as error:
                errors.append(f"{where}:{number}: {error}")
                continue
            if not words:
                continue
            fields = dict(word.partition("=")[::2] for word in words)
            unknown = set(fields) - set(REQUIRED) - set(OPTIONAL)
            missing = [key for key in REQUIRED if not fields.get(key)]
            if unknown or missing or not fields["seed"].isdigit() or int(fields["seed"]) < 1:
                errors.append(f"{where}:{number}: bad test line (missing {missing}, unknown {sorted(unknown)})")
                continue
            tests.append(fields)
    names = [test["name"] for test in tests]
    for name in sorted({name for name in names if names.count(name) > 1}):
        errors.append(f"test {name} is registered twice")
    return tests


def table_column(lines, heading):
    # cells under a heading in the list-tables and grid tables among these lines
    tables, rows, kind, edges = [], None, None, []
    for line in lines:
        text = line.strip()
        if text.startswith(".. list-table"):
            rows, kind = [], "list"
            tables.append(rows)
        elif kind == "list" and (not text or line.startswith(" ")):
            if text.startswith("* -"):
                rows.append([text[3:].strip()])
            elif text.startswith("-") and rows:
                rows[-1].append(text[1:].strip())
            elif text and not text.startswith(":") and rows:
                rows[-1][-1] += " " + text
        elif re.fullmatch(r"\+([-=]+\+)+", text):
            if kind != "grid":
                rows, kind = [], "grid"
                tables.append(rows)
                edges = [index for index, char in enumerate(text) if char == "+"]
            rows.append(None)
        elif kind == "grid" and text.startswith("|"):
            cells = [text[left + 1:right].strip() for left, right in zip(edges, edges[1:])]
            if rows[-1] is None:
                rows[-1] = cells
            else:
                rows[-1] = [f"{old} {new}".strip() for old, new in zip(rows[-1], cells)]
        else:
            rows, kind = None, None
    cells = []
    for table in tables:
        table = [row for row in table if row]
        for index, row in enumerate(table):
            if heading in row:
                column = row.index(heading)
                cells += [later[column] for later in table[index + 1:] if column < len(later)]
                break
    return cells


def known_failures():
    document = ROOT / "doc" / "verification.rst"
    if not document.exists():
        return set()
    lines = document.read_text().splitlines()
    section, inside = [], False
    for index, line in enumerate(lines):
        underline = index + 1 < len(lines) and re.fullmatch(r"([=\-~^\"'`#*+])\1{2,}", lines[index + 1].strip())
        if underline and line.strip():
            inside = line.strip().lower() == "known issues"
        elif inside:
            section.append(line)
    names = {cell.strip("` ") for cell in table_column(section, "Test")}
    return {name for name in names if re.fullmatch(r"\w[\w.-]*", name)}


def sources(list_file):
    # the files that a -F list names, for the missing-file and dut checks
    words = shlex.split(re.sub(r"//.*", "", list_file.read_text()), comments=True)
    paths, nested = [], None
    for word in words:
        if nested in ("-F", "-f"):
            path = list_file.parent / word if nested == "-F" else Path(word)
            paths += sources(path) if path.exists() else [path]
        if nested:
            nested = None
        elif word in ("-F", "-f", "-G", "-D", "-I", "-U", "-y"):
            nested = word
        elif not word.startswith(("-", "+")):
            paths.append(list_file.parent / word)
    return paths


def expand(template, fields):
    words = []
    for word in shlex.split(template):
        if word in ("{params}", "{defines}", "{plusargs}"):
            words += fields[word[1:-1]]
        else:
            words.append(word.format(**{k: v for k, v in fields.items() if isinstance(v, str)}))
    return words


def run_stage(command, cwd, log, timeout):
    log.write(f"$ {shlex.join(command)}\n")
    log.flush()
    try:
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
    except OSError as error:
        log.write(f"{error}\n")
        return "cannot run"
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return "timeout"


def merge_plusargs(own, extra):
    # an extra plusarg replaces the test's own of the same name
    names = {word.partition("=")[0] for word in extra}
    return [word for word in own if word.partition("=")[0] not in names] + extra


def run_test(test, templates, out_dir, extra_plusargs=(), timeout_override=None):
    name = test["name"]
    list_file = ROOT / test["files"]
    log_path = out_dir / f"{name}.log"
    workdir = out_dir / name
    workdir.mkdir(parents=True, exist_ok=True)
    missing = None if list_file.exists() else test["files"]
    files = sources(list_file) if not missing else []
    absent = [os.path.relpath(path, ROOT) for path in files if not path.exists()]
    missing = missing or (absent[0] if absent else None)
    dut = re.compile(rf"^\s*module\s+{re.escape(test['dut'])}\b", re.M)
    if not missing and not any(dut.search(path.read_text(errors="replace")) for path in files):
        missing = f"dut module {test['dut']}"
    if missing:
        log_path.write_text(f"missing {missing}\n")
        return "FAIL", f"missing {missing}", 0.0
    fields = {
        "files": str(list_file), "top": test["top"], "seed": test["seed"], "dut": test["dut"],
        "workdir": str(workdir),
        "plusargs": merge_plusargs(shlex.split(test.get("args", "")), list(extra_plusargs)),
        "params": ["-G" + value for value in shlex.split(test.get("params", ""))],
        "defines": ["-D" + value for value in shlex.split(test.get("defines", ""))],
    }
    timeout = timeout_override or int(test.get("timeout", DEFAULT_TIMEOUT))
    start = time.monotonic()
    with open(log_path, "w") as log:
        result = run_stage(expand(templates[0], fields), workdir, log, BUILD_TIMEOUT)
        if result == 0:
            result = run_stage(expand(templates[1], fields), workdir, log, timeout)
        elif result in ("timeout", "cannot run"):
            result = f"build stage {result}"
        else:
            result = "build error"
    seconds = time.monotonic() - start
    if isinstance(result, str) and result.startswith("build"):
        return "FAIL", result, seconds
    if result == "timeout":
        return "FAIL", f"timeout after {timeout} s", seconds
    if result != 0:
        return "FAIL", f"exit {result}" if isinstance(result, int) else result, seconds
    if not any(line.strip() == PASS_LINE for line in log_path.read_text(errors="replace").splitlines()):
        return "FAIL", "no pass line", seconds
    return "PASS", "", seconds


def mix_list(text):
    mixes = []
    for part in text.split(","):
        first, _, last = part.strip().partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise argparse.ArgumentTypeError(f"bad frame mix list {text!r}")
        mixes += range(int(first), int(last or first) + 1)
    return sorted(set(mixes))


def with_mixes(tests, mixes):
    variants = []
    for test in tests:
        for mix in mixes:
            args = merge_plusargs(shlex.split(test.get("args", "")), [f"+MIX={mix}"])
            variants.append(dict(test, name=f"{test['name']}_mix{mix}", args=shlex.join(args)))
    return variants


def main():
    parser = argparse.ArgumentParser(description="Run the registered tests.")
    parser.add_argument("--filter", default="", help="run only tests whose name matches this regular expression")
    parser.add_argument("--sim", default="sim", choices=("sim", "verilator"), help="the simulator, or verilator")
    parser.add_argument("-j", type=int, default=len(os.sched_getaffinity(0)), help="tests run in parallel")
    parser.add_argument("--plusargs", default="", help="plusargs added to every selected test")
    parser.add_argument("--timeout", type=int, default=None, help="time limit of each run in seconds")
    parser.add_argument("--mixes", type=mix_list, default=None,
                        help="run each selected test once per frame mix, such as 1-40 or 2,7")
    options = parser.parse_args()
    extra_plusargs = shlex.split(options.plusargs)
    if any(not word.startswith("+") for word in extra_plusargs):
        parser.error("--plusargs takes words that start with +")

    if options.sim == "verilator":
        templates, out_dir = (VERILATOR_BUILD, VERILATOR_RUN), ROOT / "build" / "test-verilator"
    else:
        templates = (os.environ.get("LUB_SIM_BUILD"), os.environ.get("LUB_SIM_RUN"))
        if not all(templates):
            asked = subprocess.run(["make", "-s", "--no-print-directory", "-C", str(ROOT), "sim-templates"],
                                   capture_output=True, text=True)
            templates = tuple(asked.stdout.splitlines()[:2])
        out_dir = ROOT / "build" / "test"
        if len(templates) != 2 or not all(templates):
            print("the simulator commands are not set (LUB_SIM_BUILD and LUB_SIM_RUN in tools/tools.mk)")
            print("0 passed, 0 failed")
            return 1
    errors = []
    tests = [test for test in read_tests(errors) if re.search(options.filter, test["name"])]
    if options.mixes is not None:
        tests = with_mixes(tests, options.mixes)
    known = known_failures()
    out_dir.mkdir(parents=True, exist_ok=True)

    counts = {"passed": 0, "failed": len(errors), "known": 0}
    for error in errors:
        print(f"FAIL  {error}")
    lock = threading.Lock()

    def one(test):
        status, reason, seconds = run_test(test, templates, out_dir, extra_plusargs, options.timeout)
        name = test["name"]
        if name in known:
            status, reason = ("FIXED", "passes, take it off the known issues") if status == "PASS" else ("KNOWN", reason)
        with lock:
            counts["known" if status == "KNOWN" else "passed" if status in ("PASS", "FIXED") else "failed"] += 1
            detail = f"  {reason}" if reason else ""
            log = "" if status == "PASS" else f"  ({os.path.relpath(out_dir / (name + '.log'), Path.cwd())})"
            print(f"{status:<5} {name}  {seconds:.1f} s{detail}{log}", flush=True)

    # the tests with the longest time limits first
    scheduler = jobs.Scheduler(options.j)
    for test in tests:
        scheduler.add(-int(test.get("timeout", DEFAULT_TIMEOUT)), lambda test=test: one(test))
    scheduler.run()

    ran = counts["passed"] + counts["failed"] + counts["known"] - len(errors)
    if ran == 0:
        print("no test ran")
    print(f"{counts['known']} known")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] or ran == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
