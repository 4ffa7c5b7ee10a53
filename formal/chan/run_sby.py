#!/usr/bin/env python3
"""Runs SymbiYosys tasks in parallel and prints one row per property: property, corner, engine,
result, time. Passes only if every task ends PASS and every property in it is proven or reached;
a missing tool or status, a time-out, UNKNOWN or ERROR fails."""
import concurrent.futures
import os
import re
import shutil
import signal
import sqlite3
import subprocess
import sys
import time


def run_task(sby, outdir, timeout, task):
    workdir = os.path.join(outdir, task)
    start = time.time()
    # A session of its own, so that a time-out also stops the solvers sby started.
    proc = subprocess.Popen(["sby", "-f", "-d", workdir, sby, task], stdout=subprocess.DEVNULL,
                            stderr=subprocess.STDOUT, start_new_session=True)
    try:
        proc.wait(timeout=timeout)
        timed_out = False
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.wait()
        timed_out = True
    elapsed = time.time() - start
    status = "TIMEOUT" if timed_out else "MISSING"
    status_file = os.path.join(workdir, "status")
    if not timed_out and os.path.exists(status_file):
        words = open(status_file).read().split()
        status = words[0] if words else "MISSING"
    return task, status, elapsed


def task_engine(workdir):
    try:
        text = open(os.path.join(workdir, "config.sby")).read()
    except OSError:
        return "?"
    match = re.search(r"\[engines\]\n(.*?)\n", text)
    return match.group(1).strip() if match else "?"


def task_rows(workdir, task, status):
    """One row per asserted (prv) or covered (cov) property, from the task's status database."""
    kind = "COVER" if task.startswith("cov") else "ASSERT"
    db_file = os.path.join(workdir, "status.sqlite")
    if status in ("TIMEOUT", "MISSING") or not os.path.exists(db_file):
        return []
    db = sqlite3.connect(db_file)
    started = db.execute("select min(created) from task").fetchone()[0]
    rows = []
    for prop_id, name in db.execute(
            "select id, hdlname from task_property where kind = ? order by hdlname", (kind,)):
        last = db.execute("select status, created from task_property_status where task_property"
                          " = ? order by created desc limit 1", (prop_id,)).fetchone()
        result, when = last if last else ("UNKNOWN", started)
        if result == "PASS":
            result = "REACHED" if kind == "COVER" else "PROVEN"
        elif result == "FAIL":
            result = "UNREACHED" if kind == "COVER" else "FAIL"
        rows.append((name.replace("\\", "").split(".", 1)[-1], result, when - started))
    db.close()
    return rows


def main():
    name, sby, outdir, jobs, timeout = sys.argv[1:6]
    tasks = sys.argv[6:]
    if shutil.which("sby") is None:
        print(f"missing tool: sby\nFAIL {name}")
        return 1
    os.makedirs(outdir, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=int(jobs)) as pool:
        results = list(pool.map(lambda t: run_task(sby, outdir, int(timeout), t), tasks))
    ok = bool(results)
    print(f"{'property':<52} {'corner':<16} {'engine':<14} {'result':<10} time")
    for task, status, elapsed in results:
        workdir = os.path.join(outdir, task)
        group, _, corner = task.partition("_")
        engine = task_engine(workdir)
        rows = task_rows(workdir, task, status)
        if status != "PASS" or not rows:
            ok = False
        for prop, result, when in rows:
            if result not in ("PROVEN", "REACHED"):
                ok = False
            print(f"{prop:<52} {corner:<16} {engine:<14} {result:<10} {when:.0f} s")
        print(f"{'task ' + task + ' (' + group + ')':<52} {corner:<16} {engine:<14} "
              f"{status:<10} {elapsed:.0f} s")
    print(f"PASS {name}" if ok else f"FAIL {name}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
