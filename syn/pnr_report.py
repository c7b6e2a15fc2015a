#!/usr/bin/env python3
"""Print the figures of each unit's layout from the reports of make pnr."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
CROSSINGS = (("apb_clk", "core_clk"), ("core_clk", "apb_clk"))


def blocks(text):
    found = {}
    for match in re.finditer(r"^begin (.+?)\n(.*?)^end \1$", text, re.M | re.S):
        found[match.group(1)] = match.group(2)
    return found


def row_slacks(lines):
    # rows of the end format: endpoint, required, arrival, slack
    slacks = []
    for line in lines:
        words = [word for word in line.split() if word not in ("(VIOLATED)", "(MET)")]
        try:
            numbers = [float(word) for word in words[-3:]]
        except ValueError:
            continue
        if len(words) >= 4:
            slacks.append(numbers[-1])
    return slacks


def worst_slack(block):
    slacks = row_slacks(block.splitlines())
    if slacks:
        return f"{min(slacks):.1f}"
    if "No paths found" in block:
        return "no path"
    return None


def crossing_slack(found):
    # late checks between the two clocks at both corners; an early one is a fault of the constraints
    if "clocks" not in found:
        return None
    if "apb_clk" not in found["clocks"].split():
        return "one clock"
    slacks = []
    for corner in CORNERS:
        for source, target in CROSSINGS:
            block = found.get(f"corner {corner} {source} to {target}")
            if block is None:
                return None
            late = []
            early = []
            rows = late
            for line in block.splitlines():
                if line.startswith("max_delay/"):
                    rows = late
                elif line.startswith("min_delay/"):
                    rows = early
                rows.append(line)
            if row_slacks(early):
                return "hold checked"
            late_slacks = row_slacks(late)
            if not late_slacks:
                return "no path"
            slacks.extend(late_slacks)
    return f"{min(slacks):.1f}"


def route_faults(unit_dir, unit):
    # a job is a unit, or a unit and a suffix for another parameter set
    module = unit.split("-")[0]
    report = unit_dir / "reports" / "asap7" / module / "base" / "5_route_drc.rpt"
    if report.exists():
        return str(len(re.findall(r"^\s*violation type", report.read_text(), re.M)))
    log = unit_dir / "flow.log"
    if log.exists():
        counts = re.findall(r"Number of violations = (\d+)", log.read_text())
        if counts:
            return counts[-1]
    return None


def equivalence(unit_dir):
    # proof of the routed netlist, one key and its value on each line
    result_file = unit_dir / "equivalence" / "result.txt"
    if not result_file.exists():
        return None, None
    result = {}
    for line in result_file.read_text().splitlines():
        key, _, value = line.partition(" ")
        result[key] = value.strip()
    if result.get("result") == "proved" and result.get("exit") == "0":
        verdict = "proved"
    elif result.get("result") in ("proved", "failed"):
        verdict = f"failed, {result.get('reason') or 'no reason given'}"
    else:
        return None, None
    return verdict, result.get("seconds")


def unit_row(pnr_dir, unit):
    unit_dir = pnr_dir / unit
    corners_log = unit_dir / "corners.log"
    row = {"unit": unit}
    found = blocks(corners_log.read_text()) if corners_log.exists() else {}
    for corner in CORNERS:
        for check in CHECKS:
            row[f"{corner} {check}"] = worst_slack(found.get(f"corner {corner} {check}", ""))
    row["crossing"] = crossing_slack(found)
    area = re.search(r"Design area ([\d.]+) \S+ ([\d.]+)% utilization", found.get("area", ""))
    row["area"] = area.group(1) if area else None
    row["utilization"] = f"{area.group(2)} %" if area else None
    row["route faults"] = route_faults(unit_dir, unit)
    row["equivalence"], row["proof s"] = equivalence(unit_dir)
    if corners_log.exists() and "parasitics estimated" in corners_log.read_text():
        row["parasitics"] = "estimated"
    elif found:
        row["parasitics"] = "extracted"
    else:
        row["parasitics"] = None
    return row


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py PNR_DIR JOB ..")
    pnr_dir = Path(sys.argv[1])
    columns = ["unit"] + [f"{c} {k}" for c in CORNERS for k in CHECKS]
    columns += ["crossing", "area", "utilization", "route faults", "parasitics", "equivalence", "proof s"]
    rows = [unit_row(pnr_dir, unit) for unit in sys.argv[2:]]
    widths = [max(len(column), *(len(row[column] or "missing") for row in rows)) for column in columns]
    print("  ".join(column.ljust(width) for column, width in zip(columns, widths)))
    complete = True
    proved = True
    met = True
    resets = True
    crossings = True
    for row in rows:
        print("  ".join((row[column] or "missing").ljust(width) for column, width in zip(columns, widths)))
        complete = complete and all(row[column] is not None for column in columns)
        proved = proved and row["equivalence"] == "proved"
        for corner in CORNERS:
            for check in CHECKS:
                slack = row[f"{corner} {check}"]
                if slack not in (None, "no path") and float(slack) < 0:
                    met = False
                # every unit releases the clears of its registers from its reset input
                if check in ("recovery", "removal") and slack == "no path":
                    resets = False
        crossing = row["crossing"]
        if crossing in ("no path", "hold checked"):
            crossings = False
        elif crossing not in (None, "one clock") and float(crossing) < 0:
            met = False
    print("slack in ps, area in um2 (cells and macros, fillers aside), proof time in s")
    if not complete:
        print("pnr report: a figure is missing, so a layout or its report did not run to the end")
    if not proved:
        print("pnr report: a routed netlist is not proved equal to its source")
    if not met:
        print("pnr report: a layout misses setup, hold, recovery or removal")
    if not resets:
        print("pnr report: a layout does not time the release of its reset")
    if not crossings:
        print("pnr report: a crossing between the clocks is not bounded, or is checked for hold")
    sys.exit(0 if complete and proved and met and resets and crossings else 1)


if __name__ == "__main__":
    main()
