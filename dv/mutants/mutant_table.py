# Mutant table, copies and results

import os
import shutil
import subprocess
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
BUILD = Path(os.environ.get("MUTANT_DIR", ROOT / "build/mutants")).resolve()
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status", "note"]
PREAMBLE = [
    "# Deliberate test bugs. dv/mutants/run applies each row to its own copy of the tree in the",
    "# build folder and never to rtl/ itself, and no row is a switch in the product.",
]
SKIPPED = ("equivalent", "waived")
LINT = ["verilator", "--lint-only", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "rtl/lint/verilator.vlt",
        "--top-module", "bzd_top", "-f", "rtl/bzd_sim.f", "-f", "rtl/bzd.f", "-f", "rtl/bzd_chk.f"]


def read_table(path=TABLE):
    lines = [line for line in Path(path).read_text().splitlines() if line.strip() and not line.startswith("#")]
    return [dict(zip(COLUMNS, line.split("\t") + [""] * len(COLUMNS))) for line in lines if not line.startswith("id\t")]


def read_header(path=TABLE):
    return [line for line in Path(path).read_text().splitlines() if line.startswith(("# draw", "# removed"))]


def write_table(path, header, rows):
    lines = PREAMBLE + header + ["\t".join(COLUMNS)] + ["\t".join(row[c] for c in COLUMNS) for row in rows]
    Path(path).write_text("\n".join(lines) + "\n")


def make_copy(tree):
    """Copy the tracked and unignored files of the working tree."""
    shutil.rmtree(tree, ignore_errors=True)
    listed = subprocess.run(["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
                            cwd=ROOT, capture_output=True, check=True).stdout.decode().split("\0")
    for name in filter(None, listed):
        if (ROOT / name).is_file():
            (tree / name).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(ROOT / name, tree / name)


def find_line(row, tree):
    """The lines of the row's file and the index of its old line, at the recorded line or the nearest equal one,
    or the reason that it is gone."""
    path = tree / row["file"]
    lines = path.read_text().split("\n") if path.is_file() else []
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return lines, f"line {row['line']} of {row['file']} is gone"
    return lines, min(matches, key=lambda match: abs(match - int(row["line"]) + 1))


def line_gone(row):
    """Whether the row's old line is missing from the working tree."""
    return isinstance(find_line(row, ROOT)[1], str)


def apply_row(row, tree):
    """Replace the old line in the copy. Returns the reason that it failed, or None."""
    lines, index = find_line(row, tree)
    if isinstance(index, str):
        return index
    lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
    (tree / row["file"]).write_text("\n".join(lines))
    return None


def check_row(row):
    """Apply a row to a fresh copy and lint it. Returns (ok, message)."""
    tree = BUILD / ("draw" if row["id"].startswith("draw-") else "check") / row["id"]
    make_copy(tree)
    problem = apply_row(row, tree)
    if problem:
        return False, problem
    try:
        lint = subprocess.run(LINT, cwd=tree, capture_output=True, text=True, timeout=600)
        errors = [line for line in (lint.stdout + lint.stderr).splitlines() if line.startswith("%Error")]
        ok, message = lint.returncode == 0, (errors or ["lint failed"])[0]
    except subprocess.TimeoutExpired:
        ok, message = False, "lint ran past 600 s"
    shutil.rmtree(tree)
    return ok, "applies and lints" if ok else message


def check(rows, jobs):
    """Apply and lint every row, and return whether every one lints."""
    BUILD.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=max(jobs, 1)) as pool:
        results = list(pool.map(check_row, rows))
    for row, (passed, message) in zip(rows, results):
        print(f"{'OK  ' if passed else 'FAIL'} {row['id']} {row['file']}:{row['line']} {row['operator']}: {message}")
    return all(passed for passed, _ in results)


def last_result(name):
    path = BUILD / f"{name}.result"
    fields = path.read_text().strip().split("\t") + ["", ""] if path.is_file() else ["not-run", "no result", ""]
    return fields[0], fields[1], int(fields[2]) if fields[2].isdigit() else None


def summary(rows, wall=None, jobs=None):
    """Print every row's last result against the table, and return whether the rows pass."""
    issues = ROOT / "dv/known_issues.txt"
    listed = dict(line[len("mutant-"):].split("\t", 1) for line in issues.read_text().splitlines()
                  if line.startswith("mutant-") and "\t" in line) if issues.is_file() else {}
    counts, failures, row_seconds = {}, [], 0
    print(f"{'id':4} {'unit':9} {'class':8} {'operator':13} {'test':16} {'table':10} {'time':>6} result")
    for row in rows:
        skipped = row["status"] in SKIPPED and not line_gone(row)
        verdict, detail, seconds = (row["status"], row["note"], None) if skipped else last_result(row["id"])
        row_seconds += seconds or 0
        counts[verdict] = counts.get(verdict, 0) + 1
        print(f"{row['id']:4} {row['unit']:9} {row['class']:8} {row['operator']:13} {row['test']:16} "
              f"{row['status']:10} {'-' if seconds is None else f'{seconds} s':>6} {verdict} ({detail})")
        if verdict == "survived" and row["id"] in listed and row["status"] != "killed":
            print(f"KNOWN ISSUE {row['id']} survives {row['test']}: {listed[row['id']]}")
        elif verdict == "survived":
            failures.append(f"{row['id']} survives {row['test']}" + (
                ", and was killed before" if row["status"] == "killed" else ", so it needs a test or a proof"))
        elif verdict != "killed" and not skipped:
            failures.append(f"{row['id']} is {verdict}: {detail}")
    waived = [row["id"] for row in rows if row["status"] == "waived"]
    if len(waived) > 2:
        failures.append(f"{len(waived)} rows are waived ({', '.join(waived)}), and at most two may be")
    print(", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())))
    print(f"{row_seconds} s of row time" + (f", {wall:.0f} s wall-clock time with {jobs} rows at once" if wall else ""))
    for failure in failures:
        print(f"FAIL {failure}")
    print("MUTANTS PASSED" if not failures else f"MUTANTS FAILED: {len(failures)} rows")
    return not failures


def record(rows, table):
    """Write the last results into the status column, and drop the rows that no longer build or whose line is gone."""
    chosen = {row["id"] for row in rows}
    header, kept = read_header(table), []
    for row in read_table(table):
        verdict, detail, _ = last_result(row["id"])
        if row["id"] not in chosen or (row["status"] in SKIPPED and verdict != "line-gone"):
            kept.append(row)
        elif verdict in ("no-build", "line-gone"):
            print(f"{row['id']}: {verdict} ({detail}), so the row leaves the table")
            header.append(f"# removed\t{row['id']}\t{verdict}\t{row['file']}:{row['line']}\t{detail}")
        else:
            row["status"] = verdict if verdict in ("killed", "survived", "timeout") else row["status"]
            print(f"{row['id']}: {row['status']} ({verdict})")
            kept.append(row)
    write_table(table, header, kept)
    return True
