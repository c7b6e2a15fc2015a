#!/usr/bin/env python3

import argparse
import collections
import fnmatch
import os
import re
import resource
import shlex
import shutil
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT / "dv"))
import jobs  # noqa: E402
import run_tests  # noqa: E402

COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
# compile at -O1, because -Os took over 15 minutes on the top-level testbench and -O0 runs seven times slower
MAKE_FLAGS = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1"]
ARM_KINDS = ("if", "else", "elsif", "case")
# an automatic bin set this large splits a whole 32-bit range, which is what
# Verilator gives a coverpoint of an int-based enum instead of a bin per value
RANGE_BINS = 64
TARGET = 90.0


def unit_of(path):
    stem = Path(path).stem
    if path.startswith("rtl/common/"):
        return "common"
    if stem == "lub_pkg":
        return "pkg"
    return stem.split("_")[1] if stem.count("_") else stem


def build_fields(test, workdir):
    return {
        "files": str(ROOT / test["files"]), "top": test["top"], "seed": test["seed"], "dut": test["dut"],
        "workdir": str(workdir), "plusargs": shlex.split(test.get("args", "")),
        "params": ["-G" + value for value in shlex.split(test.get("params", ""))],
        "defines": ["-D" + value for value in shlex.split(test.get("defines", ""))],
    }


def testbench_off(test, build_dir):
    # a Verilator configuration that leaves the testbench's own files uninstrumented
    rtl = {path.name for path in (ROOT / "rtl").rglob("*.sv*")}
    folders = {path.resolve().parent for path in run_tests.sources(ROOT / test["files"])}
    names = {path.name for folder in folders if not folder.is_relative_to(ROOT / "rtl")
             for path in folder.glob("*.sv*")} - rtl
    config = build_dir / "testbench.vlt"
    config.write_text("`verilator_config\n" + "".join(f'coverage_off -file "*/{name}"\n' for name in sorted(names)))
    return str(config)


def read_points(path):
    # one record per coverage point: its key fields and count
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(path.read_text(encoding="latin-1").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = pattern.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed coverage line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path, errors):
    rules, where = [], os.path.relpath(path.resolve(), ROOT)
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split(" | ")]
        if len(parts) != 3 or not all(parts):
            errors.append(f"{where}:{number}: expected 'files | source line | reason'")
            continue
        rules.append({"where": f"{where}:{number}", "glob": parts[0], "text": parts[1],
                      "reason": parts[2], "points": set()})
    return rules


def excluded_lines(rules, files, errors):
    # per file, the excluded line numbers and the rule of each
    table = collections.defaultdict(dict)
    closers = {"`ifdef": "`endif", "`ifndef": "`endif", "function": "endfunction", "task": "endtask"}
    for rule in rules:
        pattern, _, at = rule["glob"].partition(":")
        matched = False
        for name in files:
            if not fnmatch.fnmatch(name, pattern):
                continue
            lines = (ROOT / name).read_text(errors="replace").splitlines()
            hits = [index for index, line in enumerate(lines) if " ".join(line.split()) == " ".join(rule["text"].split())]
            if at and int(at) - 1 in hits:
                hits = [int(at) - 1]
            if len(hits) > 1:
                errors.append(f"{rule['where']}: '{rule['text']}' stands on several lines of {name}, give the line")
                continue
            for index in hits:
                matched = True
                first = lines[index].split()[0]
                last, depth = index, 0
                if first in closers:
                    for last in range(index, len(lines)):
                        word = (lines[last].split() or [""])[0]
                        depth += word == first or (first.startswith("`if") and word in ("`ifdef", "`ifndef"))
                        depth -= word == closers[first]
                        if depth == 0:
                            break
                for number in range(index + 1, last + 2):
                    table[name].setdefault(number, rule)
        if not matched:
            errors.append(f"{rule['where']}: no line of {rule['glob']} reads '{rule['text']}'")
    return table


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def analyse(merged, rules, errors):
    lines, branches, user = {}, {}, {}
    bins = collections.defaultdict(lambda: collections.defaultdict(dict))
    for fields, count in read_points(merged):
        kind = fields.get("t")
        if kind == "covergroup":
            group = fields.get("page", "").rpartition("/")[2].replace("__vlAnonCG_", "")
            point = fields["h"].split(".")[1]
            bins[group][point][fields.get("bin")] = bins[group][point].get(fields.get("bin"), 0) + count
            continue
        name = os.path.relpath(os.path.normpath(fields.get("f", "")), ROOT)
        if not name.startswith("rtl/"):
            continue
        key = (name, int(fields["l"]), int(fields["n"]), kind, fields.get("o", ""))
        for table, wanted in ((lines, kind == "line"), (user, kind == "user"),
                              (branches, kind == "branch" or (kind == "line" and key[4] in ARM_KINDS))):
            if wanted:
                table[key] = table.get(key, 0) + count
    files = sorted({key[0] for key in lines} | {key[0] for key in branches})
    excluded = excluded_lines(rules, files, errors)
    for table in (lines, branches):
        for key in list(table):
            rule = excluded.get(key[0], {}).get(key[1])
            if rule:
                rule["points"].add(key)
                del table[key]
    for rule in rules:
        if not rule["points"] and not any(error.startswith(rule["where"]) for error in errors):
            errors.append(f"{rule['where']}: excludes no coverage point")
    return lines, branches, user, bins, excluded


def cover_points(bins):
    # hit and total bins per covergroup, leaving out range-binned enums and their crosses
    summary, unmeasured, missed = {}, [], []
    for group in sorted(bins):
        hit = total = 0
        for point, counts in sorted(bins[group].items()):
            names = list(counts)
            parts = [set(part) for part in zip(*(name.split("_x_") for name in names))] if names else []
            if len(parts) > 1 and all(len(name.split("_x_")) == len(parts) for name in names):
                columns = parts
            else:
                columns = [set(names)]
            if any(len(column) == RANGE_BINS and all(re.fullmatch(r"auto_\d+", b) for b in column)
                   for column in columns):
                unmeasured.append(f"{group}.{point}")
                continue
            total += len(counts)
            hit += sum(1 for value in counts.values() if value)
            missed += [f"{group}.{point}.{name}" for name, value in sorted(counts.items()) if not value]
        summary[group] = (hit, total)
    return summary, unmeasured, missed


def report(lines, branches, user, bins, out_dir):
    text = []
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    files = collections.defaultdict(lambda: [0, 0, 0, 0])
    for offset, table in ((0, lines), (2, branches)):
        for key, count in table.items():
            for bucket in (units[unit_of(key[0])], files[key[0]]):
                bucket[offset] += count > 0
                bucket[offset + 1] += 1
    header = f"{'':<28}{'lines':>18}{'branches':>18}"
    rows = lambda table: [f"{name:<28}{percent(v[0], v[1]):>7.1f}% {v[0]:>4}/{v[1]:<4}"
                          f"{percent(v[2], v[3]):>7.1f}% {v[2]:>4}/{v[3]:<4}" for name, v in sorted(table.items())]
    text += ["per unit", header] + rows(units) + ["", "per file", header] + rows(files)

    groups, unmeasured, missed = cover_points(bins)
    text += ["", "cover points (bins hit)"]
    text += [f"  {group:<26}{hit:>4}/{total}" for group, (hit, total) in groups.items()]
    text += [f"  not hit: {name}" for name in missed]
    text += [f"  not measured: {name}" for name in unmeasured]
    if user:
        text += ["", "cover properties in rtl/"]
        text += [f"  {key[0]}:{key[1]}  {'hit' if count else 'not hit'}" for key, count in sorted(user.items())]

    text += ["", "not covered (file:line kind source)"]
    sources = {}
    for table, label in ((lines, "line"), (branches, "branch")):
        for key, count in sorted(table.items()):
            if count or (table is branches and key in lines):
                continue
            source = sources.setdefault(key[0], (ROOT / key[0]).read_text(errors="replace").splitlines())
            code = " ".join(source[key[1] - 1].split()) if key[1] <= len(source) else ""
            text.append(f"  {key[0]}:{key[1]} {label} {key[4]}  {code}")
    (out_dir / "report.txt").write_text("\n".join(text) + "\n")
    return units, groups, unmeasured


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point coverage under Verilator.")
    parser.add_argument("-j", type=int, default=2, help="builds and tests run in parallel")
    parser.add_argument("--skip", nargs="*", default=[], help="names of tests to leave out")
    parser.add_argument("--exclusions", default=str(ROOT / "dv/coverage/exclusions.txt"))
    parser.add_argument("--out", default=str(ROOT / "build/coverage"))
    parser.add_argument("--report-only", action="store_true", help="report the merged data of the last run again")
    options = parser.parse_args()
    start = time.monotonic()
    out_dir = Path(options.out)
    errors = []

    for tool in ("verilator", "verilator_coverage"):
        if not shutil.which(tool):
            print(f"coverage: failed, {tool} is not on PATH")
            return 1
    tests = run_tests.read_tests(errors)
    known = run_tests.known_failures()
    chosen, left_out = [], []
    for test in tests:
        if test["name"] in known:
            left_out.append(f"{test['name']} (known issue)")
        elif test["name"] in options.skip:
            left_out.append(f"{test['name']} (skipped)")
        else:
            chosen.append(test)
    rules = read_exclusions(Path(options.exclusions), errors) if Path(options.exclusions).exists() else []
    if not Path(options.exclusions).exists():
        errors.append(f"no exclusion file {options.exclusions}")
    names = {test["name"] for test in tests}
    errors += [f"no test {name} is registered" for name in options.skip if name not in names]
    if errors or not chosen:
        for error in errors or ["no test chosen"]:
            print(f"coverage: {error}")
        print("coverage: failed, the tests or exclusions cannot be read")
        return 1

    failures, data, lock = [], [], threading.Lock()
    if options.report_only:
        left_out = []
    else:
        run_all(chosen, out_dir, options, failures, data, lock)
        merge(out_dir, data, failures)
    summary = report_figures(out_dir, rules, failures)

    print()
    for name in left_out:
        print(f"not run: {name}")
    for failure in failures:
        print(f"coverage: {failure}")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"details in {os.path.relpath(out_dir / 'report.txt', Path.cwd())}, "
          f"{time.monotonic() - start:.0f} s with -j {options.j}, {usage.ru_utime + usage.ru_stime:.0f} s of processor time")
    print(summary or "coverage: failed, no figures")
    return 1 if failures or not summary else 0


def run_all(chosen, out_dir, options, failures, data, lock):
    if out_dir.exists():
        shutil.rmtree(out_dir)
    groups = collections.OrderedDict()
    for test in chosen:
        key = (test["top"], test["files"], test.get("params", ""), test.get("defines", ""))
        groups.setdefault(key, []).append(test)
    scheduler = jobs.Scheduler(options.j)

    def run_one(test, build_dir):
        name = test["name"]
        workdir = out_dir / "runs" / name
        workdir.mkdir(parents=True, exist_ok=True)
        data_file = workdir / "coverage.dat"
        command = run_tests.expand(run_tests.VERILATOR_RUN, build_fields(test, build_dir))
        command.append(f"+verilator+coverage+file+{data_file}")
        began = time.monotonic()
        with open(out_dir / "logs" / f"{name}.log", "w") as log:
            result = run_tests.run_stage(command, workdir, log, int(test.get("timeout", run_tests.DEFAULT_TIMEOUT)))
        passed = result == 0 and any(line.strip() == run_tests.PASS_LINE for line in
                                     (out_dir / "logs" / f"{name}.log").read_text(errors="replace").splitlines())
        with lock:
            if passed and data_file.exists():
                data.append(data_file)
            else:
                reason = "no coverage data" if passed else f"{result}" if isinstance(result, str) else "failed"
                failures.append(f"test {name}: {reason} (build/coverage/logs/{name}.log)")
            print(f"{'PASS' if passed else 'FAIL':<5} {name}  {time.monotonic() - began:.0f} s", flush=True)

    def build_one(tests_of_build, build_dir):
        # verilate, then compile without --build, whose make would take -j 1 and leave the jobserver
        def job():
            build_dir.mkdir(parents=True, exist_ok=True)
            template = run_tests.VERILATOR_BUILD.replace("--binary", "--main --exe")
            command = run_tests.expand(template, build_fields(tests_of_build[0], build_dir))
            command += COVERAGE_FLAGS + [testbench_off(tests_of_build[0], build_dir)]
            compile_command = ["make", "-C", str(build_dir / "obj"), "-f", f"V{tests_of_build[0]['top']}.mk"] + MAKE_FLAGS
            began = time.monotonic()
            with open(out_dir / "logs" / f"build-{build_dir.name}.log", "w") as log:
                result = run_tests.run_stage(command, build_dir, log, run_tests.BUILD_TIMEOUT)
                if result == 0:
                    result = run_tests.run_stage(compile_command, build_dir, log,
                                                 run_tests.BUILD_TIMEOUT - (time.monotonic() - began))
            names = " ".join(test["name"] for test in tests_of_build)
            print(f"{'BUILT' if result == 0 else 'FAIL':<5} {build_dir.name}  {time.monotonic() - began:.0f} s"
                  f"  ({names})", flush=True)
            if result != 0:
                with lock:
                    failures.append(f"build {build_dir.name}: {result} (build/coverage/logs/build-{build_dir.name}.log)")
                return
            for test in tests_of_build:
                scheduler.add((0, -int(test.get("timeout", run_tests.DEFAULT_TIMEOUT))),
                              lambda test=test: run_one(test, build_dir))
        return job

    (out_dir / "logs").mkdir(parents=True)
    # the top-level testbench first, then the larger unit builds
    ordered = sorted(groups.items(), key=lambda item: (item[0][0] != "tb", -len(item[1])))
    for rank, (key, tests_of_build) in enumerate(ordered):
        build_dir = out_dir / "builds" / tests_of_build[0]["name"]
        scheduler.add((1, rank), build_one(tests_of_build, build_dir))
    scheduler.run()


def merge(out_dir, data, failures):
    merged = out_dir / "merged.dat"
    if data:
        with open(out_dir / "logs" / "merge.log", "w") as log:
            result = run_tests.run_stage(["verilator_coverage", "--write", str(merged)] + [str(path) for path in sorted(data)],
                               out_dir, log, 600)
            if result == 0:
                run_tests.run_stage(["verilator_coverage", "--write-info", str(out_dir / "coverage.info"), str(merged)],
                          out_dir, log, 600)
        if result != 0 or not merged.exists():
            failures.append(f"verilator_coverage could not merge the data (build/coverage/logs/merge.log)")
    else:
        failures.append("no coverage data was written")


def report_figures(out_dir, rules, failures):
    merged = out_dir / "merged.dat"
    summary = None
    if not merged.exists():
        failures.append("no merged coverage data")
    else:
        try:
            lines, branches, user, bins, _ = analyse(merged, rules, failures)
        except (ValueError, KeyError, OSError) as error:
            failures.append(f"the merged data cannot be read: {error}")
        else:
            units, groups_hit, unmeasured = report(lines, branches, user, bins, out_dir)
            print(f"\n{'':<10}{'lines':>18}{'branches':>18}")
            for name, v in sorted(units.items()):
                print(f"{name:<10}{percent(v[0], v[1]):>7.1f}% {v[0]:>4}/{v[1]:<4}"
                      f"{percent(v[2], v[3]):>7.1f}% {v[2]:>4}/{v[3]:<4}")
            line_pct = percent(sum(1 for c in lines.values() if c), len(lines))
            branch_pct = percent(sum(1 for c in branches.values() if c), len(branches))
            hit = sum(h for h, _ in groups_hit.values())
            total = sum(t for _, t in groups_hit.values())
            if not lines or not branches:
                failures.append("no line or branch point of rtl/ was found")
            if not groups_hit:
                failures.append("no cover point was found")
            for name in unmeasured:
                failures.append(f"cover point {name} has {RANGE_BINS} range bins instead of a bin per value")
            if line_pct < TARGET:
                failures.append(f"lines {line_pct:.1f}% below the target of {TARGET:.0f}%")
            if branch_pct < TARGET:
                failures.append(f"branches {branch_pct:.1f}% below the target of {TARGET:.0f}%")
            summary = f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, cover points {hit}/{total}"
            if unmeasured:
                summary += f", {len(unmeasured)} not measured"
    return summary


if __name__ == "__main__":
    sys.exit(main())
