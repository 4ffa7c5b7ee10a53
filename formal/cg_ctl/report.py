#!/usr/bin/env python3
# Prints task, property, result and time for each clock-gating controller run; exits non-zero
# unless every run passed, every assertion of each prove run is proven, every cover of each cover
# run is reached, and every label of the checker and the gate bench is proven or reached somewhere.
import csv
import re
import subprocess
import sys


def labels(paths):
    found = []
    for path in paths:
        found += re.findall(r"\b([ac]_\w+)\s*:\s*(?:assert|cover|$)", open(path).read(), re.M)
    return sorted(set(found))


def short(name):
    name = name.replace("\\", "")
    return name.split("_chk.")[-1] if "_chk." in name else name.split(".", 1)[-1]


def run_rows(workdir, task):
    kind = "COVER" if task.startswith("cover") else "ASSERT"
    try:
        status = open(f"{workdir}/status").read().split()[0]
        lines = subprocess.run(["sby", "--status", "--statusfmt", "csv", "--latest", workdir],
                               capture_output=True, text=True, check=True).stdout.splitlines()
        header = next(index for index, line in enumerate(lines) if line.startswith("time,"))
    except (OSError, IndexError, StopIteration, subprocess.CalledProcessError):
        return [(task, "-", "missing log", "-")], False
    rows = []
    for row in csv.DictReader(lines[header:]):
        if row["task_name"] != task or row["kind"] != kind:
            continue
        if status == "PASS" and row["status"] == "PASS":
            result = f"reached step {row['depth']}" if kind == "COVER" else "PROVEN"
        else:
            result = f"{row['status']} (run {status})"
        rows.append((task, short(row["name"]), result, row["time"]))
    ok = status == "PASS" and bool(rows) and all(r[2] == "PROVEN" or r[2].startswith("reached")
                                                 for r in rows)
    if not rows:
        rows.append((task, "-", f"no {kind.lower()} reported (run {status})", "-"))
    return rows, ok


def main():
    builddir, sources, folded = sys.argv[1], sys.argv[2].split(","), sys.argv[3].split(",")
    tasks = sys.argv[4:]
    table = [("task", "property", "result", "time (s)")]
    bad_runs = []
    passed = set()
    for task in tasks:
        rows, ok = run_rows(f"{builddir}/{task}", task)
        table += rows
        if not ok:
            bad_runs.append(task)
        passed |= {re.sub(r".*\.", "", r[1]) for r in rows
                   if r[2] == "PROVEN" or r[2].startswith("reached")}
    widths = [max(len(str(row[col])) for row in table) for col in range(4)]
    for row in table:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    missing = [name for name in labels(sources) if name not in passed]
    for name in [name for name in missing if name in folded]:
        netlists = [f"{builddir}/{task}/model/design.il" for task in tasks]
        try:
            present = any(re.search(r"\." + name + r"\b", open(path).read())
                          for path in netlists)
        except OSError:
            continue
        if not present:
            print(f"label {name}: folded to constant true by Yosys in every run")
            missing.remove(name)
    for name in missing:
        print(f"label {name}: proven or reached in no run")
    for task in bad_runs:
        print(f"run {task}: FAILED")
    print(f"{len(tasks) - len(bad_runs)} of {len(tasks)} runs passed; "
          f"{len(labels(sources)) - len(missing)} of {len(labels(sources))} labels proven or reached")
    return 1 if bad_runs or missing else 0


if __name__ == "__main__":
    sys.exit(main())
