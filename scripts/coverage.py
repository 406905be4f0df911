#!/usr/bin/env python3
# =============================================================================
# coverage.py : merge and judge Verilator coverage data
# =============================================================================
"""Merges the coverage data files of a run of scripts/run_verilator.sh and
judges line and branch coverage of rtl/ for each build, and the cover points
of the test plan.

Usage: coverage.py RUN_DIR WAIVER_FILE [--limit PERCENT] [--report FILE]
"""
import argparse
import collections
import glob
import os
import re
import sys

BUILDS = {"default": "dv/tb/tb.f", "noopt": "dv/tb/tb_noopt.f"}
INFO_BUILDS = {"layout": "dv/tb/tb_layout.f"}
PLAN_GROUPS = ("cg_ports", "cg_plan")
FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
TIME = re.compile(r"time: ([\d.]+) s user, ([\d.]+) s system")


# -----------------------------------------------------------------------------
# Data files
# -----------------------------------------------------------------------------
def read_dat(path):
    """Yields the fields and count of each point of one data file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                raise ValueError(f"{path}:{number}: cannot parse line")
            yield dict(FIELD.findall(match.group(1))), int(match.group(2))


def span_lines(fields):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


class Data:
    """Points of rtl/ by source position, with counts summed over instances."""

    def __init__(self):
        self.lines = collections.defaultdict(int)
        self.branches = collections.defaultdict(int)
        self.user = collections.defaultdict(int)

    def add(self, path):
        for fields, count in read_dat(path):
            page = fields.get("page", "")
            source = fields.get("f", "")
            if page.startswith("v_covergroup"):
                group = re.search(r"cg_\w+", page)
                name = fields.get("h", "").split(".", 1)[-1]
                self.user[(group.group(0) if group else page, name)] += count
                continue
            if not source.startswith("rtl/") or source.startswith("rtl/macros/"):
                continue
            if page.startswith("v_line") or page.startswith("v_branch"):
                for line in span_lines(fields):
                    self.lines[(source, line)] = max(self.lines.get((source, line), 0), count)
            if page.startswith("v_branch"):
                key = (source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
                self.branches[key] += count

    def merge(self, other):
        for key, count in other.lines.items():
            self.lines[key] = max(self.lines.get(key, 0), count)
        for key, count in other.branches.items():
            self.branches[key] += count
        for key, count in other.user.items():
            self.user[key] += count


# -----------------------------------------------------------------------------
# Waivers
# -----------------------------------------------------------------------------
def read_waivers(path):
    """Returns the waived (file, line) pairs by kind, and a list of errors.

    Each line is FILE | KIND | TEXT | REASON, where KIND is line, branch or
    both, and TEXT is found in the stripped source lines it waives.
    """
    waived = {"line": set(), "branch": set()}
    errors = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            if not raw.strip() or raw.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in raw.split("|")]
            if len(parts) != 4 or parts[1] not in ("line", "branch", "both") or not all(parts):
                errors.append(f"{path}:{number}: expected FILE | line/branch/both | TEXT | REASON")
                continue
            source, kind, text, _ = parts
            if not os.path.isfile(source):
                errors.append(f"{path}:{number}: {source} is missing")
                continue
            with open(source, encoding="utf-8") as rtl:
                found = [n for n, line in enumerate(rtl, 1) if text in line.strip()]
            if not found:
                errors.append(f"{path}:{number}: no line of {source} holds '{text}'")
            for kind_one in ("line", "branch"):
                if kind in (kind_one, "both"):
                    waived[kind_one].update((source, n) for n in found)
    return waived, errors


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def unit_of(source):
    parts = source.split("/")
    return parts[1] if len(parts) > 2 else "top"


def figures(points, merged, waived, holes):
    """Per-unit [hit lines, lines, hit branches, branches] of one build."""
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for key in points.lines:
        if key in waived["line"]:
            continue
        row = table[unit_of(key[0])]
        row[1] += 1
        if merged.lines.get(key, 0) > 0:
            row[0] += 1
        else:
            holes.append(f"line {key[0]}:{key[1]}")
    for key in points.branches:
        if (key[0], key[1]) in waived["branch"]:
            continue
        row = table[unit_of(key[0])]
        row[3] += 1
        if merged.branches.get(key, 0) > 0:
            row[2] += 1
        else:
            holes.append(f"branch {key[0]}:{key[1]} {key[3]}")
    return table


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("run_dir")
    parser.add_argument("waivers")
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--report", default=None)
    args = parser.parse_args()

    failures = []
    out = []
    waived, errors = read_waivers(args.waivers)
    failures += errors

    # Data files by build; every test but tb_top's counts in every build
    common = Data()
    per_build = {name: (Data(), 0) for name in list(BUILDS) + list(INFO_BUILDS)}
    filelists = {**BUILDS, **INFO_BUILDS}
    jobs = sorted(glob.glob(os.path.join(args.run_dir, "**", "*.job"), recursive=True))
    if not jobs:
        failures.append(f"no test jobs under {args.run_dir}")
    for job in jobs:
        with open(job, encoding="utf-8") as handle:
            known = handle.readline().strip()
            fields = handle.readline().split()
        dat = job[:-4] + ".dat"
        name = os.path.relpath(job[:-4], args.run_dir)
        if not os.path.isfile(dat):
            if known:
                out.append(f"note: {name} has no data file (known issue: {known})")
            else:
                failures.append(f"{name}: data file {dat} is missing")
            continue
        target = common
        if fields[0] == "tb_top":
            for build, filelist in filelists.items():
                if fields[1] == filelist:
                    data, count = per_build[build]
                    per_build[build] = (data, count + 1)
                    target = data
        try:
            target.add(dat)
        except ValueError as error:
            failures.append(str(error))

    # Line and branch coverage of each build
    for build in list(BUILDS) + list(INFO_BUILDS):
        points, count = per_build[build]
        judged = build in BUILDS
        if count == 0:
            if judged:
                failures.append(f"build {build}: no tb_top data file")
            continue
        merged = Data()
        merged.merge(common)
        merged.merge(points)
        holes = []
        table = figures(points, merged, waived, holes)
        title = f"Build {build}: {count} tb_top tests and the unit tests" + ("" if judged else ", not judged")
        out += ["", title, f"{'unit':<10} {'lines':>17} {'branches':>17}"]
        total = [0, 0, 0, 0]
        for unit in sorted(table):
            row = table[unit]
            total = [a + b for a, b in zip(total, row)]
            out.append(f"{unit:<10} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):5.1f}% "
                       f"{row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):5.1f}%")
        line_pc, branch_pc = percent(total[0], total[1]), percent(total[2], total[3])
        out.append(f"{'all':<10} {total[0]:>6}/{total[1]:<6} {line_pc:5.1f}% "
                   f"{total[2]:>6}/{total[3]:<6} {branch_pc:5.1f}%")
        if judged:
            for kind, value in (("lines", line_pc), ("branches", branch_pc)):
                if value < args.limit:
                    failures.append(f"build {build}: {kind} {value:.1f}% below {args.limit:.0f}%")
            with open(os.path.join(args.run_dir, f"holes_{build}.txt"), "w", encoding="utf-8") as handle:
                handle.write("\n".join(sorted(holes)) + "\n")
            out.append(f"holes listed in {os.path.join(args.run_dir, f'holes_{build}.txt')}")

    # Cover points: the test plan's groups must be hit, the others are shown
    merged = Data()
    merged.merge(common)
    for build in per_build:
        merged.merge(per_build[build][0])
    groups = collections.defaultdict(lambda: [0, 0])
    out += ["", "Cover points of the test plan"]
    plan_points = 0
    for (group, name), count in sorted(merged.user.items()):
        if group in PLAN_GROUPS:
            plan_points += 1
            out.append(f"  {'hit ' if count else 'MISS'} {group}.{name} ({count})")
            if not count:
                failures.append(f"cover point {group}.{name} not hit")
        else:
            groups[group][1] += 1
            groups[group][0] += count > 0
    if plan_points == 0:
        failures.append("no cover point of the test plan in the data")
    out += ["", "Bins of the random test's groups (shown, not judged)"]
    for group, (hit, total) in sorted(groups.items()):
        out.append(f"  {group:<10} {hit:>4}/{total:<4} {percent(hit, total):5.1f}%")

    # CPU time of the builds and tests, where the runner recorded it
    out += ["", "CPU time (user and system)"]
    slowest = []
    for label, pattern in (("builds", os.path.join(args.run_dir, "..", "obj", "*", "build.log")),
                           ("tests", os.path.join(args.run_dir, "**", "*.time"))):
        costs = []
        files = glob.glob(pattern, recursive=True)
        for path in files:
            with open(path, encoding="utf-8") as handle:
                found = TIME.findall(handle.read())
            if found:
                name = os.path.basename(os.path.dirname(path)) if label == "builds" else \
                    os.path.relpath(path[:-5], args.run_dir)
                costs.append((sum(float(user) + float(system) for user, system in found), name))
        if costs:
            total = sum(seconds for seconds, _ in costs)
            out.append(f"  {label:<7} {total / 60:6.1f} min over {len(costs)} of {len(files)} files")
            slowest += ["", f"Slowest {label} (CPU seconds)"]
            slowest += [f"  {seconds:8.0f}  {name}" for seconds, name in sorted(costs, reverse=True)[:8]]
        else:
            out.append(f"  {label:<7} not recorded (no GNU time)")
    out += slowest

    out.append("")
    out += [f"FAIL {text}" for text in failures]
    out.append("coverage: " + ("FAILED" if failures else "passed"))
    text = "\n".join(out) + "\n"
    sys.stdout.write(text)
    if args.report:
        with open(args.report, "w", encoding="utf-8") as handle:
            handle.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
