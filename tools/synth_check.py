#!/usr/bin/env python3
# Synthesis report summary and check

import argparse
import re
import sys
from pathlib import Path

SEQUENTIAL = re.compile(r"^(DFF|SDF|ICG|DHL|DLL|fakeram|fakeregfile)")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise Missing(f"{path.name} is missing or empty")
    return path.read_text()


def logic_depth(cells):
    return sum(1 for cell in cells if not SEQUENTIAL.match(cell))


# Read the overall figures and the estimate's slack from FLOW-040
def synthesis_note(directory):
    log = read(directory / "gatesyn.log")
    note = re.search(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); (.*)", log)
    if not note:
        raise Missing("gatesyn.log has no FLOW-040 note")
    text = note.group(4)
    met = re.search(r"the clock of ([\d.]+) ps is met with ([\d.]+) ps to spare", text)
    missed = re.search(r"the clock of ([\d.]+) ps is missed by ([\d.]+) ps", text)
    reached = re.search(r"the period comes to ([\d.]+) ps under a clock of ([\d.]+) ps", text)
    if met:
        period, slack = float(met.group(1)), float(met.group(2))
    elif missed:
        period, slack = float(missed.group(1)), -float(missed.group(2))
    elif reached:
        period, slack = float(reached.group(2)), float(reached.group(2)) - float(reached.group(1))
    else:
        raise Missing(f"FLOW-040 gives no slack for a given clock: {text}")
    return {
        "cells": int(note.group(1)),
        "registers": int(note.group(2)),
        "area": float(note.group(3)),
        "period": period,
        "slack": slack,
        "out_of_reach": "[FLOW-042]" in log,
    }


# Read cells, area and flip-flops of each module
def cell_usage(directory):
    text = read(directory / "cells.rpt")
    modules = {}
    for block in re.split(r"^=== ", text, flags=re.M)[1:]:
        name = block.split(" ===", 1)[0].strip()
        total = re.search(r"^\s+(\d+)\s+([\d.]+) cells$", block, re.M)
        if not total:
            raise Missing(f"cells.rpt has no total for {name}")
        usage = {cell: int(count) for count, _, cell in re.findall(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$", block, re.M)}
        modules[name] = {
            "cells": int(total.group(1)),
            "area": float(total.group(2)),
            "registers": sum(count for cell, count in usage.items() if re.match(r"^(DFF|SDF|DHL|DLL)", cell)),
            "usage": usage,
        }
    if "design hierarchy" not in modules:
        raise Missing("cells.rpt has no design hierarchy total")
    return modules


# Read the latest paths of each kind by the layout estimate
def estimate_paths(directory):
    text = read(directory / "estimate.rpt")
    paths = []
    for start, end, slack in re.findall(r"^Path from (\S+) to (\S+): .*slack (-?[\d.]+)$", text, re.M):
        paths.append({"start": start, "end": end, "slack": float(slack)})
    if not paths:
        raise Missing("estimate.rpt lists no path")
    return paths


# Parse the full paths of a gatesyn report_checks
def gatesyn_paths(text):
    paths = []
    for block in re.split(r"^(?=Endpoint )", text, flags=re.M):
        end = re.match(r"Endpoint (\S+), slack (-?[\d.]+)", block)
        start = re.search(r"^Startpoint (\S+),", block, re.M)
        if not end or not start:
            continue
        cells = re.findall(r" -> \S+ \((\S+)\)", block)
        paths.append({
            "start": re.sub(r"/(CLK|CK|clk)$", "", start.group(1)),
            "end": end.group(1),
            "slack": float(end.group(2)),
            "depth": logic_depth(cells),
        })
    return paths


# Parse one full path of a laypnr report_checks
def laypnr_path(text):
    start = re.search(r"^Startpoint: (\S+)", text, re.M)
    end = re.search(r"^Endpoint: (\S+)", text, re.M)
    slack = re.search(r"^\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", text, re.M)
    if not start or not end or not slack:
        return None
    cells = re.findall(r"^\s+-?[\d.]+\s+-?[\d.]+ [v^] \S+ \((\S+)\)$", text, re.M)
    return {
        "start": start.group(1),
        "end": end.group(1),
        "slack": float(slack.group(1)),
        "depth": max(logic_depth(cells), 0),
    }


def one_path(directory, name, parse):
    path = parse(read(directory / name))
    if isinstance(path, list):
        path = path[0] if path else None
    if path is None:
        raise Missing(f"{name} has no timed path")
    return path


def main():
    parser = argparse.ArgumentParser(description="Summarize and check the synthesis reports")
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--units", required=True, help="INSTANCE=MODULE pairs")
    parser.add_argument("--macros", required=True, help="NAME=COUNT pairs")
    args = parser.parse_args()

    units = [pair.split("=") for pair in args.units.split()]
    macros = {name: int(count) for name, count in (pair.split("=") for pair in args.macros.split())}
    lines = []
    failures = []

    def say(text=""):
        print(text)
        lines.append(text)

    try:
        note = synthesis_note(args.dir)
        modules = cell_usage(args.dir)
        estimate = estimate_paths(args.dir)
        traced = gatesyn_paths(read(args.dir / "estimate_paths.rpt"))
        setup_units = {instance: one_path(args.dir, f"setup_{instance}.rpt", gatesyn_paths)
                       for instance, _ in units}
        setup_units["outputs"] = one_path(args.dir, "setup_outputs.rpt", gatesyn_paths)
        setup_worst = one_path(args.dir, "setup_worst.rpt", gatesyn_paths)
        hold_units = {instance: one_path(args.dir, f"hold_{instance}.rpt", laypnr_path)
                      for instance, _ in units}
        hold_units["outputs"] = one_path(args.dir, "hold_outputs.rpt", laypnr_path)
        hold_worst = one_path(args.dir, "hold_worst.rpt", laypnr_path)
    except Missing as error:
        print(f"SYNTH CHECK FAIL: {error}")
        sys.exit(1)

    # Area and cells per unit
    say(f"Synthesis at {note['period']:.0f} ps, slow corner")
    say()
    say("Units")
    say(f"  {'unit':<12} {'module':<14} {'cells':>9} {'area um2':>11} {'registers':>10}")
    for instance, module in units:
        if module not in modules:
            failures.append(f"cells.rpt has no module {module}")
            continue
        figures = modules[module]
        say(f"  {instance:<12} {module:<14} {figures['cells']:>9} {figures['area']:>11.1f} {figures['registers']:>10}")
    whole = modules["design hierarchy"]
    say(f"  {'total':<12} {'':<14} {whole['cells']:>9} {whole['area']:>11.1f} {whole['registers']:>10}")
    if whole["registers"] != note["registers"]:
        failures.append(f"flip-flops in cells.rpt ({whole['registers']}) differ from FLOW-040 ({note['registers']})")

    # Macros against the expected counts
    say()
    say("Macros")
    for name, expected in macros.items():
        found = whole["usage"].get(name, 0)
        say(f"  {name:<20} {found:>4} (expected {expected})")
        if found != expected:
            failures.append(f"{found} {name} macros, expected {expected}")
    extra = [cell for cell in whole["usage"] if cell.startswith("fake") and cell not in macros]
    for name in extra:
        failures.append(f"unexpected macro {name}")

    # Setup by the layout estimate, which the check holds to
    say()
    say(f"Setup, layout estimate: slack {note['slack']:.0f} ps")
    depth = {(path["start"], path["end"]): path["depth"] for path in traced}
    for path in estimate:
        start_cell = re.sub(r"/(QN?|rd_out\[\d+\]|rdata_out\[\d+\])$", "", path["start"])
        levels = depth.get((start_cell, path["end"]), "?")
        say(f"  {path['slack']:>8.1f} ps  depth {levels!s:>3}  {path['start']} -> {path['end']}")
        if path["slack"] < 0:
            failures.append(f"setup estimate slack {path['slack']:.1f} ps from {path['start']} to {path['end']}")
    if note["slack"] < 0:
        failures.append(f"setup estimate misses the clock by {-note['slack']:.0f} ps")
    if note["out_of_reach"]:
        failures.append("the clock is out of reach (FLOW-042)")

    # Setup by ideal clocks and unrepaired wires, for the paths per unit
    say()
    say("Setup per unit, ideal clocks, wires by fan-out before repair (not held to 0)")
    for instance, path in setup_units.items():
        say(f"  {instance:<12} {path['slack']:>8.1f} ps  depth {path['depth']:>3}  {path['start']} -> {path['end']}")
    say(f"  {'worst':<12} {setup_worst['slack']:>8.1f} ps  depth {setup_worst['depth']:>3}  "
        f"{setup_worst['start']} -> {setup_worst['end']}")

    # Hold at the fast corner
    say()
    say("Hold, fast corner, ideal clocks")
    for instance, path in hold_units.items():
        say(f"  {instance:<12} {path['slack']:>8.1f} ps  depth {path['depth']:>3}  {path['start']} -> {path['end']}")
        if path["slack"] < 0:
            failures.append(f"hold slack {path['slack']:.1f} ps in {instance}")
    say(f"  {'worst':<12} {hold_worst['slack']:>8.1f} ps  depth {hold_worst['depth']:>3}  "
        f"{hold_worst['start']} -> {hold_worst['end']}")
    if hold_worst["slack"] < 0:
        failures.append(f"hold slack {hold_worst['slack']:.1f} ps")

    say()
    for failure in failures:
        say(f"SYNTH CHECK FAIL: {failure}")
    if not failures:
        say("SYNTH CHECK PASS")
    (args.dir / "summary.txt").write_text("\n".join(lines) + "\n")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
