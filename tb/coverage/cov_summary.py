#!/usr/bin/env python3
"""Sums verilator_coverage's merged counts per RTL file (line and branch points), reads the plan's
cover points, checks the line-text guards of the exclusions, and exits non-zero on any shortfall."""
import argparse
import collections
import re
import sys

DECISION_ARMS = {"if", "else", "elsif", "case"}


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--merged", required=True)
    ap.add_argument("--vlt", required=True)
    ap.add_argument("--plan", required=True, nargs="+")
    ap.add_argument("--min", type=float, required=True)
    ap.add_argument("rtl", nargs="+")
    args = ap.parse_args()
    failures = []

    # Points keyed by source position and kind; instances and parameter corners are summed.
    points = collections.defaultdict(int)
    user = collections.defaultdict(int)
    outside = set()
    with open(args.merged, encoding="utf-8") as merged:
        for number, text in enumerate(merged, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            found = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not found:
                failures.append(f"{args.merged}:{number}: unparsed line: {text[:80]}")
                continue
            fields = dict(item.split("\x02", 1) for item in found[1].split("\x01")[1:])
            if not {"f", "l", "n", "t", "o"} <= fields.keys():
                failures.append(f"{args.merged}:{number}: point without f, l, n, t or o")
                continue
            count = int(found[2])
            if fields["t"] == "user":
                if fields["f"] in args.plan:
                    user[fields["o"]] += count
            elif fields["f"] in args.rtl:
                key = (fields["f"], int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])
                points[key] += count
            else:
                outside.add(fields["f"])

    # Line: every t=line point (one per block: statement blocks, case items, the arms of
    # if / else-if chains). Branch: every arm of a decision: the t=branch points (both arms of
    # a two-way if and of ?:) and the t=line points that are an arm of an if chain or a case.
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for (name, line, col, kind, what), count in sorted(points.items()):
        row = table[name]
        is_line = kind == "line"
        is_branch = kind == "branch" or (kind == "line" and what in DECISION_ARMS)
        if kind not in ("line", "branch"):
            failures.append(f"{name}:{line}: point of unknown type {kind}")
        row[0] += is_line and count > 0
        row[1] += is_line
        row[2] += is_branch and count > 0
        row[3] += is_branch
        if count == 0:
            missed.append(f"  {name}:{line}.{col} {kind} {what}")

    def pct(hit, total):
        return 100.0 * hit / total if total else 0.0

    # Files declared in the exclusions as having no points, or no branch points, at all.
    with open(args.vlt, encoding="utf-8") as vlt:
        vlt_text = vlt.read()
    no_points = dict(re.findall(r"^// no points: (\S+): (.+)$", vlt_text, re.M))
    no_branch = dict(re.findall(r"^// no branch points: (\S+): (.+)$", vlt_text, re.M))
    print(f"{'file':28} {'line':>16}   branch")
    total = [0, 0, 0, 0]
    for name in args.rtl:
        row = table.get(name, [0, 0, 0, 0])
        if (row[1] == 0 and row[3] == 0) != (name in no_points):
            failures.append(f"{name}: {row[1]} line points, declared as none: {name in no_points}")
        if (row[1] > 0 and row[3] == 0) != (name in no_branch):
            failures.append(f"{name}: {row[3]} branch points, declared as none: {name in no_branch}")
        total = [a + b for a, b in zip(total, row)]
        cells = [f"{row[0]:4}/{row[1]:4} {pct(row[0], row[1]):5.1f}%",
                 f"{row[2]:4}/{row[3]:4} {pct(row[2], row[3]):5.1f}%"]
        if name in no_points:
            cells = ["none", "none: " + no_points[name]]
        elif name in no_branch:
            cells[1] = "none: " + no_branch[name]
        print(f"{name:28} {cells[0]:>16}   {cells[1]}")
        for label, hit, all_ in (("line", row[0], row[1]), ("branch", row[2], row[3])):
            if all_ and pct(hit, all_) < args.min:
                failures.append(f"{name}: {label} {pct(hit, all_):.1f}% below {args.min:g}%")
    print(f"{'total':28} {total[0]:4}/{total[1]:4} {pct(total[0], total[1]):5.1f}% "
          f"{total[2]:4}/{total[3]:4} {pct(total[2], total[3]):5.1f}%")
    for label, hit, all_ in (("line", total[0], total[1]), ("branch", total[2], total[3])):
        if pct(hit, all_) < args.min:
            failures.append(f"total: {label} {pct(hit, all_):.1f}% below {args.min:g}%")
    print("not counted (outside rtl/): " + " ".join(sorted(outside)))
    print("points never reached (file:line.column type kind):")
    print("\n".join(missed) if missed else "  none")

    # Every cover of the plan's files must be in the merged coverage and reached.
    labels = []
    for name in args.plan:
        with open(name, encoding="utf-8") as plan:
            labels += re.findall(r"^\s*(c_\w+)\s*:\s*$", plan.read(), re.M)
    if len(labels) != len(set(labels)):
        failures.append("a cover name stands twice in the plan's files")
    print("plan cover points (count, name):")
    for label in labels:
        print(f"  {user.get(label, 0):10} {label}")
        if user.get(label, 0) == 0:
            failures.append(f"cover point {label} not reached")
    for label in sorted(set(user) - set(labels)):
        failures.append(f"cover point {label} in the coverage but not in the plan's files")

    # Each coverage_off by line carries "// line N: <text>" guards; the RTL must still read so.
    guards = []
    for text in vlt_text.split("\n"):
        guard = re.match(r"\s*// line (\d+): (.*\S)\s*$", text)
        off = re.match(r'\s*coverage_off\s+-file\s+"([^"]+)"\s+-lines\s+(\d+)(?:\s*-\s*(\d+))?',
                       text)
        if guard:
            guards.append((int(guard[1]), guard[2]))
        elif off:
            lines = set(range(int(off[2]), int(off[3] or off[2]) + 1))
            if {number for number, _ in guards} != lines:
                failures.append(f"{args.vlt}: {text.strip()}: each line needs one guard")
            with open(off[1], encoding="utf-8") as source:
                body = source.read().split("\n")
            for number, want in guards:
                have = body[number - 1].strip() if number <= len(body) else ""
                if have != want:
                    failures.append(f"{off[1]}:{number} reads '{have}', excluded as '{want}'")
            guards = []
        elif text.strip().startswith("coverage_off"):
            failures.append(f"{args.vlt}: unparsed exclusion: {text.strip()}")

    for failure in failures:
        print("FAIL " + failure)
    print("coverage " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
