#!/usr/bin/env python3
"""Layout summary"""

import argparse
import re
import sys
from pathlib import Path

SECTIONS = ("cells", "timing", "nets", "end")
CELL_KEYS = ("cells", "macros", "physical_cells", "cell_area_um2", "macro_area_um2", "core_area_um2",
             "utilization_pct", "die_um")
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def read_figures(path):
    sections = {}
    current = None
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "section" and len(words) == 2:
            current = words[1]
            sections[current] = {}
        elif current is None or len(words) < 2:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        elif words[0] in ("setup", "hold"):
            match = re.fullmatch(r"(setup|hold) (\w+) worst_slack_ps (\S+) tns_ps (\S+)", line.strip())
            if not match:
                raise ReportError(f"{path}:{number}: cannot read '{line}'")
            sections[current][(match[1], match[2])] = (float(match[3]), float(match[4]))
        elif words[0] == "port_clock":
            match = re.fullmatch(r"port_clock (\w+) early_ps (\S+) late_ps (\S+)", line.strip())
            if not match:
                raise ReportError(f"{path}:{number}: cannot read '{line}'")
            sections[current][("port_clock", match[1])] = (float(match[2]), float(match[3]))
        elif words[0] == "unrouted_net":
            sections[current].setdefault("unrouted_names", []).append(words[1])
        else:
            sections[current][words[0]] = words[1:]
    for section in SECTIONS:
        if section not in sections:
            raise ReportError(f"{path}: section {section} is missing")
    for key in CELL_KEYS:
        if key not in sections["cells"]:
            raise ReportError(f"{path}: {key} is missing from section cells")
    for corner in CORNERS:
        for check in ("port_clock", "setup", "hold"):
            if (check, corner) not in sections["timing"]:
                raise ReportError(f"{path}: {check} at {corner} is missing from section timing")
    for key in ("signal_nets", "unrouted_nets"):
        if key not in sections["nets"]:
            raise ReportError(f"{path}: {key} is missing from section nets")
    return sections


def count_drc(path):
    text = read_text(path)
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def read_pairs(path, keys):
    values = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if len(words) != 2:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        values[words[0]] = words[1]
    for key in keys:
        if key not in values:
            raise ReportError(f"{path}: {key} is missing")
    return values


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True, type=Path, help="reports folder of the layout flow")
    parser.add_argument("--runtime", required=True, type=Path, help="seconds per step, one 'step seconds' a line")
    parser.add_argument("--equivalence", required=True, type=Path, help="result of the equivalence check")
    parser.add_argument("--summary", required=True, type=Path, help="summary written here")
    args = parser.parse_args()

    print(f"REPORT reading {args.reports}")
    try:
        figures = read_figures(args.reports / "6_layout_figures.rpt")
        drc = count_drc(args.reports / "5_route_drc.rpt")
        runtime = read_pairs(args.runtime, ("synthesis", "layout"))
        equivalence = read_pairs(args.equivalence, ("status", "exit"))
    except (ReportError, ValueError) as error:
        print(f"REPORT failed: {error}")
        return 1

    cells = figures["cells"]
    timing = figures["timing"]
    nets = figures["nets"]
    rows = [
        ("Standard cells", cells["cells"][0], ""),
        ("Macros", cells["macros"][0], ""),
        ("Physical-only cells", cells["physical_cells"][0], ""),
        ("Standard-cell area (um2)", cells["cell_area_um2"][0], ""),
        ("Macro area (um2)", cells["macro_area_um2"][0], ""),
        ("Core area (um2)", cells["core_area_um2"][0], ""),
        ("Utilization (%)", cells["utilization_pct"][0], ""),
        ("Die (um)", " x ".join(cells["die_um"]), ""),
    ]
    failures = []
    for corner in CORNERS:
        early, late = timing[("port_clock", corner)]
        rows.append((f"Port clock, {corner} (ps)", f"{early:.2f} to {late:.2f}", ""))
        for check in ("setup", "hold"):
            worst, total = timing[(check, corner)]
            passed = worst >= 0
            verdict = "pass" if passed else "FAIL"
            rows.append((f"{check.capitalize()} worst slack, {corner} (ps)", f"{worst:.2f}", verdict))
            rows.append((f"{check.capitalize()} TNS, {corner} (ps)", f"{total:.2f}", ""))
            if not passed:
                failures.append(f"{check} slack at {corner} is {worst:.2f} ps")
    unrouted = int(nets["unrouted_nets"][0])
    rows.append(("Signal nets", nets["signal_nets"][0], ""))
    rows.append(("Unrouted nets", str(unrouted), "pass" if unrouted == 0 else "FAIL"))
    if unrouted:
        failures.append(f"{unrouted} nets are unrouted")
    rows.append(("Router DRC violations", str(drc), "pass" if drc == 0 else "FAIL"))
    if drc:
        failures.append(f"{drc} router DRC violations")
    equivalent = equivalence["status"] == "equivalent" and equivalence["exit"] == "0"
    rows.append(("Routed netlist equivalence", f"{equivalence['status']} (exit {equivalence['exit']})",
                 "pass" if equivalent else "FAIL"))
    if not equivalent:
        failures.append(f"equivalence check ended {equivalence['status']} (exit {equivalence['exit']})")
    for step in ("synthesis", "layout", "equivalence"):
        if step in runtime:
            rows.append((f"Runtime, {step} (s)", runtime[step], ""))

    lines = [f"{name:<30} {value:>20}  {verdict}".rstrip() for name, value, verdict in rows]
    lines.append("Layout passed" if not failures else "Layout failed: " + "; ".join(failures))
    text = "\n".join(lines) + "\n"
    args.summary.write_text(text)
    print(text, end="")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
