#!/usr/bin/env python3
"""Formal bench of the arbiter pair: one sby run per proof or cover set, then the results table.

Proofs of !stuck with every assertion (abc pdr, k-induction) and two cover runs per corner, the
request-to-grant proofs and covers of the bound reached; --extra runs only the latency runs kept
outside. Exits non-zero on any failure, undecided proof, timeout or missing log."""
import argparse
import concurrent.futures
import functools
import json
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
SOURCES = ["rtl/zdma_defs.vh", "rtl/zdma_arb.v", "rtl/zdma_req_hs.v", "tb/zdma_arb_pair.v",
           "sva/zdma_arb_chk.sv", "sva/zdma_req_hs_chk.sv", "sva/zdma_pair_chk.sv",
           "formal/arb/zdma_arb_pair_bind.sv", "formal/arb/zdma_arb_env.sv"]
CORNERS = [(n, d) for n in (1, 4, 16) for d in (1, 2, 8)]
COVER_DEPTH = 40
KIND_DEPTH = 8
TIMEOUT = 900
# The default latency proof takes 6 to 12 minutes on a loaded machine.
LATENCY_TIMEOUT = 1800
EXTRA_TIMEOUT = 900
# (NREQ, GATE_DIV, BURST_MAX) of the latency proofs: the defaults, NREQ 1, short bursts, where
# the 3D term of L_RG dominates, and NREQ 2 and 3, where the first round changes with GATE_DIV.
LATENCY_CORNERS = [(4, 2, 16), (4, 8, 1), (16, 1, 1), (4, 1, 16), (4, 2, 4), (4, 2, 1),
                   (1, 1, 16), (1, 2, 16), (1, 8, 16), (2, 2, 16), (3, 1, 16), (3, 2, 16)]
# Latency proofs that abc pdr decides only with the pair checker's lemmas on the wait counts.
LATENCY_INV_CORNERS = [(4, 8, 16)]
# Latency runs outside formal-arb, undecided within the limit: abc pdr at these corners (with
# and without the lemmas as listed), and k-induction at the defaults.
EXTRA_LATENCY_CORNERS = [(4, 8, 16, False), (16, 2, 16, False), (16, 2, 16, True), (16, 1, 16, True),
                         (16, 8, 16, True)]
EXTRA_KIND_DEPTH = 30
# Covers of the bound reached, at the latency corners whose L_RG a cover run reaches in time,
# and at the defaults outside formal-arb; the depth leaves room for the set-up of the worst case
# before the request.
REACH_MAX = 60
REACH_CORNERS = [c for c in LATENCY_CORNERS if c[0] < 16]
EXTRA_REACH_CORNERS = [(4, 2, 16)]
REACH_TIMEOUT = 1200
RUN_TITLE = {"prove": "proof", "stuck": "cover(stuck)", "fsm": "covers", "latency": "latency",
             "reach": "cover(L_RG)"}
STUCK = {"c_stuck"}
ACTIVITY = {"c_grant_given", "c_abort_taken", "c_burst_done"}
REACH = {"c_latency_rg_reached"}

# State and branch covers that cannot be reached at some corners, each with the proven checker
# assertions that rule it out there.
ALWAYS_STEP = "a_phase_div1, a_step_phase: phase is 0, so step_en is high in every cycle"
UNREACHABLE = [
    ("c_arb_hold_idle", lambda n, d: d == 1, ALWAYS_STEP),
    ("c_arb_hold_sample", lambda n, d: d == 1, ALWAYS_STEP),
    ("c_arb_hold_grant", lambda n, d: d == 1, ALWAYS_STEP),
    ("c_abort_step_low", lambda n, d: d == 1, ALWAYS_STEP),
    ("c_phase_restart", lambda n, d: d == 1, "a_phase_div1: phase is always 0"),
    ("c_rr_wrap", lambda n, d: n == 1, "a_pointer_range: pointer is always 0"),
    ("c_arb_grant_grant", lambda n, d: n == 1,
     "a_taken_rule, a_winner_range, a_own_not_taken, a_state_next: in GRANT the only requester "
     "is taken, so nobody owns and GRANT always steps to IDLE"),
]

# Covers generated only at some corners.
CONDITIONAL = {"c_pending_left_req": lambda n, d: d > 1}

PROVE_DEFINES = ["FORMAL", "ZDMA_CHK_NO_LATENCY", "ZDMA_CHK_NO_STUCK_COVER",
                 "ZDMA_CHK_NO_FSM_COVER"]
LATENCY_DEFINES = ["FORMAL", "ZDMA_FORMAL_TENURE_BOUND", "ZDMA_CHK_NO_STUCK_COVER",
                   "ZDMA_CHK_NO_FSM_COVER"]
# The strengthened latency runs: the pair checker's lemmas on the wait counts, each proven.
LATENCY_INV_DEFINES = LATENCY_DEFINES + ["ZDMA_CHK_LATENCY_INV"]
# Cover runs carry no assertions: an assertion would act as a constraint on the traces.
STUCK_DEFINES = ["FORMAL", "ZDMA_CHK_NO_ASSERT", "ZDMA_CHK_NO_FSM_COVER"]
FSM_DEFINES = ["FORMAL", "ZDMA_CHK_NO_ASSERT", "ZDMA_CHK_NO_STUCK_COVER"]
REACH_DEFINES = ["FORMAL", "ZDMA_FORMAL_TENURE_BOUND", "ZDMA_CHK_NO_ASSERT",
                 "ZDMA_CHK_NO_STUCK_COVER", "ZDMA_CHK_NO_FSM_COVER", "ZDMA_CHK_LATENCY_COVER"]


def latency_job(n, d, b, engine="abc pdr", depth=None, timeout=LATENCY_TIMEOUT, inv=False):
    tag = ("pdr" if depth is None else "kind") + ("_inv" if inv else "")
    return dict(name=f"latency_{tag}_n{n}_d{d}_b{b}", n=n, d=d, b=b, kind="latency",
                mode="prove", engine=engine, depth=depth, inv=inv, timeout=timeout,
                defines=LATENCY_INV_DEFINES if inv else LATENCY_DEFINES)


def jobs(extra):
    if extra:
        runs = [latency_job(n, d, b, timeout=EXTRA_TIMEOUT, inv=inv)
                for n, d, b, inv in EXTRA_LATENCY_CORNERS]
        runs += [reach_job(n, d, b) for n, d, b in EXTRA_REACH_CORNERS]
        return runs + [latency_job(4, 2, 16, "smtbmc yices", EXTRA_KIND_DEPTH, EXTRA_TIMEOUT)]
    out = []
    for n, d in CORNERS:
        corner = f"n{n}_d{d}"
        out.append(dict(name=f"prove_pdr_{corner}", n=n, d=d, b=16, kind="prove", mode="prove",
                        engine="abc pdr", depth=None, defines=PROVE_DEFINES, timeout=TIMEOUT))
        out.append(dict(name=f"prove_kind_{corner}", n=n, d=d, b=16, kind="prove", mode="prove",
                        engine="smtbmc yices", depth=KIND_DEPTH, defines=PROVE_DEFINES,
                        timeout=TIMEOUT))
        # bitwuzla decides the one unreachable cover far faster than yices at NREQ 16; yices
        # is the faster of the two on the many reachable state and branch covers.
        out.append(dict(name=f"cover_stuck_{corner}", n=n, d=d, b=16, kind="stuck", mode="cover",
                        engine="smtbmc bitwuzla", depth=COVER_DEPTH, defines=STUCK_DEFINES,
                        timeout=TIMEOUT))
        out.append(dict(name=f"cover_fsm_{corner}", n=n, d=d, b=16, kind="fsm", mode="cover",
                        engine="smtbmc yices", depth=COVER_DEPTH, defines=FSM_DEFINES,
                        timeout=TIMEOUT))
    out += [latency_job(n, d, b) for n, d, b in LATENCY_CORNERS]
    out += [latency_job(n, d, b, inv=True) for n, d, b in LATENCY_INV_CORNERS]
    return out + [reach_job(n, d, b) for n, d, b in REACH_CORNERS
                  if latency_bound(n, d, b) <= REACH_MAX]


def reach_job(n, d, b):
    return dict(name=f"reach_n{n}_d{d}_b{b}", n=n, d=d, b=b, kind="reach", mode="cover",
                engine="smtbmc yices", depth=latency_bound(n, d, b) + 4 * d + 8,
                defines=REACH_DEFINES, timeout=REACH_TIMEOUT)


@functools.lru_cache(maxsize=None)
def latency_bound(n, d, b):
    """L_RG as the pair checker computes it, read from slang's elaborated parameters."""
    ast = subprocess.run(["slang", "-q", "--ast-json", "-", "-I", os.path.join(ROOT, "rtl"),
                          "-G", f"NREQ={n}", "-G", f"GATE_DIV={d}", "-G", f"BURST_MAX={b}",
                          "--top", "zdma_pair_chk", os.path.join(ROOT, "sva/zdma_pair_chk.sv")],
                         check=True, capture_output=True, text=True).stdout
    found = []

    def walk(node):
        if isinstance(node, dict):
            if node.get("kind") == "Parameter" and node.get("name") == "LAT_RG":
                found.append(int(node["value"]))
            for value in node.values():
                walk(value)
        elif isinstance(node, list):
            for value in node:
                walk(value)
    walk(json.loads(ast))
    if len(found) != 1:
        raise SystemExit(f"LAT_RG not found in the pair checker at N{n} D{d} B{b}")
    return found[0]


def write_sby(job, build):
    defines = " ".join(f"-D{x}" for x in job["defines"] + [f"ZDMA_BURST_MAX={job['b']}"])
    files = " ".join(os.path.basename(s) for s in SOURCES if not s.endswith(".vh"))
    lines = ["[options]", f"mode {job['mode']}", f"timeout {job['timeout']}"]
    if job["depth"]:
        lines.append(f"depth {job['depth']}")
    lines += ["", "[engines]", job["engine"], "", "[script]",
              f"read_slang {defines} -G NREQ={job['n']} -G GATE_DIV={job['d']} "
              f"--top zdma_arb_pair {files}",
              # Keep every property cell, so that a duplicate or constant cover is still reported.
              "setattr -set keep 1 t:$check", "prep -top zdma_arb_pair", "", "[files]"]
    lines += [os.path.join(ROOT, s) for s in SOURCES]
    path = os.path.join(build, job["name"] + ".sby")
    with open(path, "w") as sby:
        sby.write("\n".join(lines) + "\n")
    return path


def run(job, build):
    sby = write_sby(job, build)
    with open(os.path.join(build, job["name"] + ".out"), "w") as out:
        subprocess.run(["sby", "-f", sby], cwd=build, stdout=out, stderr=subprocess.STDOUT)
    return job


def parse(job, build):
    """Returns (status, seconds, reached {cover: step}, unreached {cover}) from the sby log."""
    log = os.path.join(build, job["name"], "logfile.txt")
    if not os.path.exists(log):
        return "MISSING LOG", None, {}, set()
    text = open(log).read()
    done = re.search(r"DONE \((\w+), rc=(\d+)\)", text)
    secs = re.search(r"summary: Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", text)
    reached, unreached = {}, set()
    for step, name in re.findall(r"Reached cover statement in step (\d+) at \S+ (\S+)", text):
        reached[name] = min(int(step), reached.get(name, int(step)))
    unreached = set(re.findall(r"Unreached cover statement at \S+ (\S+)", text))
    status = done.group(1) if done else "NO RESULT"
    return status, int(secs.group(1)) if secs else None, reached, unreached - set(reached)


def cover_labels():
    labels = set()
    for src in SOURCES:
        if src.startswith("sva/"):
            text = open(os.path.join(ROOT, src)).read()
            labels |= set(re.findall(r"^\s*(c_\w+)\s*:", text, re.M))
    return labels


def evaluate(job, build, rows):
    """Appends table rows (run, property, corner, engine, result, time, verdict); returns the
    number of failed rows."""
    status, secs, reached, unreached = parse(job, build)
    corner = f"N{job['n']} D{job['d']}" + (f" B{job['b']}" if job["kind"] in ("latency", "reach")
                                           else "")
    engine = job["engine"]
    if job["depth"]:
        engine += f" k={job['depth']}" if job["mode"] == "prove" else f" depth {job['depth']}"
    time = f"{secs}s" if secs is not None else "-"
    fails = 0

    def row(prop, result, ok):
        nonlocal fails
        verdict = "PASS" if ok else "FAIL"
        rows.append((RUN_TITLE[job["kind"]], prop, corner, engine, result, time, verdict))
        fails += 0 if ok else 1

    if job["kind"] in ("prove", "latency"):
        prop = ("A1 !stuck, A2-A6, A8" if job["kind"] == "prove" else
                f"A7 L_RG = {latency_bound(job['n'], job['d'], job['b'])} (with A1-A6, A8"
                + (", lemmas)" if job.get("inv") else ")"))
        row(prop, status, status == "PASS")
        return fails
    # A cover run ends PASS (all reached) or FAIL (some unreached at full depth); else it broke.
    if status not in ("PASS", "FAIL"):
        row(f"cover run {job['name']}", status, False)
        return fails
    label = lambda name: name.split(".")[-1]
    points = set(reached) | unreached
    if job["kind"] == "reach":
        bound = latency_bound(job["n"], job["d"], job["b"])
        points = {p for p in points if label(p) in REACH}
        if not points:
            row("c_latency_rg_reached", "not in log", False)
        for point in sorted(points):
            row(f"{point} (L_RG {bound})", f"REACHED step {reached[point]}" if point in reached
                else "UNREACHED", point in reached)
        return fails
    wanted = (STUCK if job["kind"] == "stuck" else cover_labels() - STUCK - ACTIVITY - REACH) | ACTIVITY
    wanted = {w for w in wanted if CONDITIONAL.get(w, lambda n, d: True)(job["n"], job["d"])}
    for missing in sorted(wanted - {label(p) for p in points}):
        row(missing, "not in log", False)
    for point in sorted(p for p in points if label(p) in ACTIVITY):
        row(point, f"REACHED step {reached[point]}" if point in reached else "UNREACHED",
            point in reached)
    if job["kind"] == "stuck":
        for point in sorted(p for p in points if label(p) in STUCK):
            row(point, "UNREACHED" if point in unreached else
                f"REACHED step {reached[point]}", point in unreached)
        return fails
    allowed = {lab: why for lab, when, why in UNREACHABLE if when(job["n"], job["d"])}
    fsm = {p for p in points if label(p) not in ACTIVITY}
    hit = len(fsm & set(reached))
    row(f"state/branch covers ({len(fsm)} points)", f"{hit} reached, {len(fsm) - hit} unreached",
        True)
    # The invariants behind an unreachable cover count only when this corner's proofs passed.
    proven = all(parse(dict(job, name=f"prove_{e}_n{job['n']}_d{job['d']}"), build)[0] == "PASS"
                 for e in ("pdr", "kind"))
    for point in sorted(fsm & unreached):
        why = allowed.get(label(point))
        if why and not proven:
            row(point, "UNREACHED, invariant not proven at this corner", False)
        else:
            row(point, "UNREACHED, proven by " + why if why else "UNREACHED, no invariant",
                bool(why))
    for point in sorted(p for p in fsm & set(reached) if label(p) in allowed):
        row(point, f"REACHED step {reached[point]}, listed as unreachable", False)
    return fails


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--extra", action="store_true", help="the latency runs kept outside")
    parser.add_argument("only", nargs="*", help="only the runs whose names contain one of these")
    args = parser.parse_intermixed_args()
    os.makedirs(args.build, exist_ok=True)
    build = os.path.abspath(args.build)
    todo = [j for j in jobs(args.extra) if not args.only or any(o in j["name"] for o in args.only)]
    # Longest runs first.
    order = {"latency": 0, "reach": 1, "fsm": 2, "stuck": 3, "prove": 4}
    todo.sort(key=lambda j: (order[j["kind"]], -j["n"] * j["d"]))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(lambda j: run(j, build), todo))
    rows, fails = [], 0
    for job in sorted(todo, key=lambda j: (j["name"].split("_")[0], j["n"], j["d"], j["name"])):
        fails += evaluate(job, build, rows)
    head = ("run", "property", "corner", "engine", "result", "time", "verdict")
    widths = [max(len(str(r[i])) for r in rows + [head]) for i in range(len(head))]
    table = ["  ".join(str(c).ljust(w) for c, w in zip(r, widths)).rstrip() for r in [head] + rows]
    text = "\n".join(table) + f"\n{len(rows) - fails} rows passed, {fails} failed\n"
    open(os.path.join(build, "results.txt"), "w").write(text)
    print(text, end="")
    sys.exit(1 if fails or not rows else 0)


if __name__ == "__main__":
    main()
