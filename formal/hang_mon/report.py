#!/usr/bin/env python3
# Prints property, corner, engine, result and time for each hang-monitor run; exits non-zero unless
# every assertion of the checker is proven in every prove run and every cover is reached.
import csv
import re
import subprocess
import sys

ENGINES = {"pdr": "abc pdr", "kind": "smtbmc yices k-induction", "cover": "smtbmc yices cover"}


def labels(checker, prefix):
    text = open(checker).read()
    return re.findall(r"^\s*(" + prefix + r"_\w+)\s*:\s*$", text, re.M)


def run_rows(workdir, task, asserts, covers):
    mode, corner, engine = task.split("_")[0], task.split("_")[1][1:], task.split("_")[-1]
    engine = ENGINES["cover" if mode == "cover" else engine]
    wanted = covers if mode == "cover" else asserts
    try:
        task_status = open(f"{workdir}/status").read().split()[0]
        lines = subprocess.run(["sby", "--status", "--statusfmt", "csv", "--latest", workdir],
                               capture_output=True, text=True, check=True).stdout.splitlines()
        header = next(index for index, line in enumerate(lines) if line.startswith("time,"))
    except (OSError, IndexError, StopIteration, subprocess.CalledProcessError):
        return [(name, corner, engine, "missing log", "-") for name in wanted]
    found = {}
    for row in csv.DictReader(lines[header:]):
        if row["task_name"] == task:
            found[row["name"].split(".")[-1]] = row
    rows = []
    for name in wanted:
        row = found.get(name)
        if row is None:
            rows.append((name, corner, engine, f"not reported (run {task_status})", "-"))
        elif task_status != "PASS" or row["status"] != "PASS":
            rows.append((name, corner, engine, f"{row['status']} (run {task_status})", row["time"]))
        elif mode == "cover":
            rows.append((name, corner, engine, f"reached step {row['depth']}", row["time"]))
        else:
            rows.append((name, corner, engine, "PROVEN", row["time"]))
    return rows


def main():
    builddir, checker, tasks = sys.argv[1], sys.argv[2], sys.argv[3:]
    asserts, covers = labels(checker, "a"), labels(checker, "c")
    rows = [("property", "HANG_CYC", "engine", "result", "time (s)")]
    for task in tasks:
        rows += run_rows(f"{builddir}/{task}", task, asserts, covers)
    widths = [max(len(str(row[col])) for row in rows) for col in range(5)]
    for row in rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    bad = [row for row in rows[1:] if not (row[3] == "PROVEN" or row[3].startswith("reached"))]
    print(f"{len(rows) - 1 - len(bad)} of {len(rows) - 1} passed" + (", FAILED" if bad else ""))
    return 1 if bad or not asserts or not covers else 0


if __name__ == "__main__":
    sys.exit(main())
