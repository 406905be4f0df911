#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : summary and pass check of a layout run
# =============================================================================
"""Summarize a layout run of the flow and check it against the layout targets.

Reads the flow's reports and logs of one run: 6_layout.rpt (written by the
final report hook of syn/layout), the power-grid checks of the grid stage and
of the final design (2_4_grid_check.rpt, 6_grid_check.rpt), the warnings of
2_4_floorplan_pdn.log, 5_route_drc.rpt, the violation count of the last
detailed route in 5_3_fillcell.log, the elapsed time of every stage log, and
the totals of the synthesized netlist (cells_per_instance.txt). Grid-stage
warnings fail the run unless tools/pnr_grid_warnings.tsv lists them with a
reason and their count is within the bound given there. The exit status is 1 when a report is missing, a line of it is not
understood, or a figure is out of bounds. With --grid-only, only the grid stage is checked,
for a run that stopped after the floorplan.
"""

import argparse
import pathlib
import re
import sys

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
STAGE_LOGS = (
    "1_synth",
    "2_1_floorplan",
    "2_2_floorplan_macro",
    "2_3_floorplan_tapcell",
    "2_4_floorplan_pdn",
    "3_1_place_gp_skip_io",
    "3_2_place_iop",
    "3_3_place_gp",
    "3_4_place_resized",
    "3_5_place_dp",
    "4_1_cts",
    "5_1_grt",
    "5_2_route",
    "5_3_fillcell",
    "6_report",
)


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Layout report
# -----------------------------------------------------------------------------
KEY_LINE = re.compile(r"^(\w+)((?:\s+-?[0-9.]+)+)$")
SECTION_LINE = re.compile(r"^== (worst|violating) (setup|hold) (\w+)$")
ENDPOINT_LINE = re.compile(
    r"^(\S+) \((\S+)\)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+) \((MET|VIOLATED)\)$"
)
GROUP_LINE = re.compile(r"^(max_delay/setup|min_delay/hold) group \S+$")
TABLE_LINES = (
    re.compile(r"^\[INFO [A-Z]+-\d+\] .*$"),
    re.compile(r"^Required\s+Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"),
    re.compile(r"^No paths found\.$"),
)
VALUE_KEYS = {
    "cells": 1,
    "cell_area_um2": 1,
    "macros": 1,
    "macro_area_um2": 1,
    "physical_cells": 1,
    "core_um": 2,
    "signal_nets": 1,
    "open_nets": 1,
}


def report_lines(path):
    """Yield the place, raw text and stripped text of each line ahead of the end mark."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    ended = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        where = f"{path}:{number}"
        if ended:
            raise ReportError(f"{where}: line after the end mark: {raw!r}")
        if not line:
            continue
        if line == "== end":
            ended = True
            continue
        yield where, raw, line
    if not ended:
        raise ReportError(f"{path}: no end mark, the report was cut short")


def read_layout(path):
    """Return the key figures and the endpoint slacks per section."""
    values = {}
    slacks = {}
    section = None
    for where, raw, line in report_lines(path):
        match = SECTION_LINE.match(line)
        if match:
            section = match.groups()
            if section in slacks:
                raise ReportError(f"{where}: section given twice")
            slacks[section] = []
            continue
        if section is None:
            match = KEY_LINE.match(line)
            if not match or match.group(1) not in VALUE_KEYS:
                raise ReportError(f"{where}: unparsed line {raw!r}")
            numbers = [float(text) for text in match.group(2).split()]
            if len(numbers) != VALUE_KEYS[match.group(1)]:
                raise ReportError(f"{where}: wrong count of values in {raw!r}")
            values[match.group(1)] = numbers
            continue
        match = ENDPOINT_LINE.match(line)
        if match:
            slacks[section].append(float(match.group(5)))
            continue
        if GROUP_LINE.match(line) or any(rule.match(line) for rule in TABLE_LINES):
            continue
        raise ReportError(f"{where}: unparsed line {raw!r}")
    for key in VALUE_KEYS:
        if key not in values:
            raise ReportError(f"{path}: no '{key}' line")
    for kind in ("worst", "violating"):
        for check in CHECKS:
            for corner in CORNERS:
                if (kind, check, corner) not in slacks:
                    raise ReportError(f"{path}: no section '{kind} {check} {corner}'")
    return values, slacks


# -----------------------------------------------------------------------------
# Power grid
# -----------------------------------------------------------------------------
GRID_NETS = {"VDD": ("VDD!", "VDDARRAY!"), "VSS": ("VSS!",)}
GRID_CHECK_LINE = re.compile(r"^check_power_grid (\w+) (\w+) (pass|fail) (\d+)$")
GRID_RAILS_LINE = re.compile(r"^rails (\w+) (\w+) (\d+) (\d+)$")
GRID_PIN_LINE = re.compile(r"^macro_pin (\w+) (\w+) (\S+) (\d+) (\d+) (\d+)$")


def read_grid(path, stage, macros):
    """Return the figures of one grid check and the faults it shows."""
    checks = {}
    rails = {}
    pins = {}
    for where, raw, line in report_lines(path):
        for rule, table in ((GRID_CHECK_LINE, checks), (GRID_RAILS_LINE, rails), (GRID_PIN_LINE, pins)):
            match = rule.match(line)
            if match:
                break
        else:
            raise ReportError(f"{where}: unparsed line {raw!r}")
        if match.group(1) != stage:
            raise ReportError(f"{where}: stage '{match.group(1)}', expected '{stage}'")
        if table is pins:
            key, figures = (match.group(2), match.group(3)), match.groups()[3:]
        else:
            key, figures = match.group(2), match.groups()[2:]
        if key in table:
            raise ReportError(f"{where}: {key} given twice")
        table[key] = figures

    faults = []
    figures = {}
    for net, net_pins in GRID_NETS.items():
        if net not in checks:
            raise ReportError(f"{path}: no check_power_grid line for {net}")
        if net not in rails:
            raise ReportError(f"{path}: no rails line for {net}")
        status, count = checks[net]
        if status != "pass" or int(count) != 0:
            faults.append(f"check_power_grid on {net} at the {stage} stage: {status}, {count} faults")
        rows, bare = (int(value) for value in rails[net])
        if rows == 0:
            faults.append(f"no rows at the {stage} stage")
        if bare != 0:
            faults.append(f"{bare} of {rows} rows without a {net} rail at the {stage} stage")
        figures[(net, "rows")] = rows
        for pin in net_pins:
            if (net, pin) not in pins:
                raise ReportError(f"{path}: no macro_pin line for {net} {pin}")
            ports, unjoined, grazed = (int(value) for value in pins[(net, pin)])
            if ports < macros:
                faults.append(f"{ports} {pin} ports checked at the {stage} stage, for {macros} macros")
            if unjoined != 0:
                faults.append(f"{unjoined} of {ports} {pin} ports not joined at the {stage} stage")
            if grazed != 0:
                faults.append(f"{grazed} of {ports} {pin} ports grazed at the {stage} stage")
            figures[(net, pin)] = ports
    for net, pin in pins:
        if net not in GRID_NETS or pin not in GRID_NETS[net]:
            faults.append(f"macro pin {pin} on net {net} at the {stage} stage")
    return figures, faults


PDN_WARNING = re.compile(r"\[WARNING (PDN-\d+)\]")
PDN_VIA_LAYERS = re.compile(r"No via inserted between (\S+) and (\S+) ")
PDN_ACCEPTED_FILE = pathlib.Path(__file__).resolve().parent.parent / "tools" / "pnr_grid_warnings.tsv"


def read_accepted(path):
    """Return the bound and reason of each kind of grid-stage warning that does not fail the run."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    accepted = {}
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if (len(fields) != 4 or not re.fullmatch(r"PDN-\d+", fields[0])
                or not re.fullmatch(r"\d+", fields[2]) or not fields[3].strip()):
            raise ReportError(f"{path}:{number}: unparsed line {raw!r}")
        kind = fields[0] if fields[1] == "-" else f"{fields[0]} {fields[1]}"
        accepted[kind] = (int(fields[2]), fields[3].strip())
    return accepted


def read_pdn_warnings(path):
    """Return the count of each kind of warning of the grid stage."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    counts = {}
    for line in path.read_text(errors="replace").splitlines():
        match = PDN_WARNING.search(line)
        if not match:
            continue
        kind = match.group(1)
        layers = PDN_VIA_LAYERS.search(line)
        if kind == "PDN-0110":
            if not layers:
                raise ReportError(f"{path}: unparsed line {line!r}")
            kind += f" {layers.group(1)}-{layers.group(2)}"
        counts[kind] = counts.get(kind, 0) + 1
    return counts


# -----------------------------------------------------------------------------
# Router DRC report
# -----------------------------------------------------------------------------
DRC_LINES = (
    re.compile(r"^srcs:.*$"),
    re.compile(r"^bbox = .*$"),
    re.compile(r"^congestion information:.*$"),
    re.compile(r"^comment:.*$"),
)


def read_drc(path):
    """Return the number of violations in the router's DRC report."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    count = 0
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line:
            continue
        if line.startswith("violation type:"):
            count += 1
        elif not any(rule.match(line) for rule in DRC_LINES):
            raise ReportError(f"{path}:{number}: unparsed line {raw!r}")
    return count


DRC_COUNT_LINE = re.compile(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.$")


def read_repair_drc(path):
    """Return the violations left by the last detailed route of a later step, or None."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    count = None
    for line in path.read_text(errors="replace").splitlines():
        if "DRT-0199" not in line:
            continue
        match = DRC_COUNT_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: unparsed line {line!r}")
        count = int(match.group(1))
    return count


# -----------------------------------------------------------------------------
# Run time
# -----------------------------------------------------------------------------
ELAPSED_LINE = re.compile(
    r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\. .*Peak memory: (\d+)KB\.$"
)


def read_elapsed(log_dir):
    """Return the summed run time of all stage logs in seconds and the largest peak in MB."""
    if not log_dir.is_dir():
        raise ReportError(f"{log_dir}: missing")
    unfinished = sorted(path.name for path in log_dir.glob("*.tmp.log"))
    if unfinished:
        raise ReportError(f"{log_dir}: unfinished stages {unfinished}")
    seconds = 0.0
    peak_kb = 0
    timed = set()
    for path in sorted(log_dir.glob("*.log")):
        for line in path.read_text(errors="replace").splitlines():
            if not line.startswith("Elapsed time:"):
                continue
            match = ELAPSED_LINE.match(line.strip())
            if not match:
                raise ReportError(f"{path}: unparsed line {line!r}")
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
            timed.add(path.stem)
    for stage in STAGE_LOGS:
        if stage not in timed:
            raise ReportError(f"{log_dir}/{stage}.log: missing or without its elapsed time")
    return seconds, peak_kb / 1024


# -----------------------------------------------------------------------------
# Netlist totals
# -----------------------------------------------------------------------------
TOTAL_LINE = re.compile(r"^total\s+(\d+)\s+(\d+)\s+(\d+)\s+([0-9.]+)$")


def read_netlist_totals(path):
    """Return the cells and SRAM macros of the synthesized netlist."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    for line in path.read_text().splitlines():
        match = TOTAL_LINE.match(line.strip())
        if match:
            return int(match.group(1)), int(match.group(3))
    raise ReportError(f"{path}: no total line")


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
GRID_REPORTS = (("floorplan", "2_4_grid_check.rpt"), ("final", "6_grid_check.rpt"))


def check_grid(reports, logs, macros, stages):
    """Return the grid figures of the given stages, the grid-stage warnings and the faults."""
    figures = {}
    faults = []
    for stage, name in GRID_REPORTS:
        if stage not in stages:
            continue
        figures[stage], stage_faults = read_grid(reports / name, stage, macros)
        faults += stage_faults
    warnings = read_pdn_warnings(logs / "2_4_floorplan_pdn.log")
    accepted = read_accepted(PDN_ACCEPTED_FILE)
    reasons = {}
    for code, count in sorted(warnings.items()):
        if code not in accepted:
            faults.append(f"{count} warnings {code} at the grid stage")
            continue
        bound, reasons[code] = accepted[code]
        if count > bound:
            faults.append(f"{count} warnings {code} at the grid stage, more than the {bound} accepted")
    return figures, {code: (count, reasons.get(code)) for code, count in warnings.items()}, faults


def print_grid(figures, warnings, faults):
    print(f"{'Grid check':<12}{'Rows':>8}{'VDD!':>8}{'VDDARRAY!':>11}{'VSS!':>8}")
    for stage, values in figures.items():
        print(f"{stage:<12}{values[('VDD', 'rows')]:>8}{values[('VDD', 'VDD!')]:>8}"
              f"{values[('VDD', 'VDDARRAY!')]:>11}{values[('VSS', 'VSS!')]:>8}")
    print(f"{'Grid-stage warnings':<28}{sum(count for count, _ in warnings.values()):>12}")
    for code, (count, reason) in sorted(warnings.items()):
        if reason is not None:
            print(f"  {count} {code} accepted: {reason}")
    print(f"{'Grid faults':<28}{len(faults):>12}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("reports", type=pathlib.Path, help="reports folder of the run")
    parser.add_argument("logs", type=pathlib.Path, help="logs folder of the run")
    parser.add_argument("totals", type=pathlib.Path, help="cells_per_instance.txt of the netlist")
    parser.add_argument("--grid-only", action="store_true",
                        help="check only the power grid of the grid stage")
    args = parser.parse_args()

    if args.grid_only:
        try:
            _, netlist_macros = read_netlist_totals(args.totals)
            figures, warnings, faults = check_grid(args.reports, args.logs, netlist_macros, ("floorplan",))
        except ReportError as error:
            print(f"pnr_report: error: {error}")
            return 1
        print_grid(figures, warnings, faults)
        for fault in faults:
            print(f"pnr_report: FAIL: {fault}")
        print("pnr_report: FAIL" if faults else "pnr_report: PASS (grid stage only)")
        return 1 if faults else 0

    try:
        netlist_cells, netlist_macros = read_netlist_totals(args.totals)
        values, slacks = read_layout(args.reports / "6_layout.rpt")
        grid_figures, grid_warnings, grid_faults = check_grid(
            args.reports, args.logs, netlist_macros, ("floorplan", "final"))
        route_drc = read_drc(args.reports / "5_route_drc.rpt")
        repair_drc = read_repair_drc(args.logs / "5_3_fillcell.log")
        seconds, peak_mb = read_elapsed(args.logs)
    except ReportError as error:
        print(f"pnr_report: error: {error}")
        return 1

    cells = int(values["cells"][0])
    macros = int(values["macros"][0])
    width, height = values["core_um"]
    core_area = width * height
    used_area = values["cell_area_um2"][0] + values["macro_area_um2"][0]
    utilisation = 100.0 * used_area / core_area if core_area > 0 else 0.0
    open_nets = int(values["open_nets"][0])

    # The routed design is repaired and routed again ahead of the fill cells,
    # so the last count of that step is the one of the final layout
    drc = route_drc if repair_drc is None else repair_drc

    failures = []
    if cells <= 0:
        failures.append("no standard cells")
    if macros != netlist_macros:
        failures.append(f"{macros} macros placed, the netlist has {netlist_macros}")
    if not 0.0 < utilisation <= 100.0:
        failures.append(f"utilisation {utilisation:.1f}% out of bounds")
    if values["signal_nets"][0] <= 0:
        failures.append("no signal nets")
    if open_nets != 0:
        failures.append(f"{open_nets} nets not routed")
    if drc != 0:
        failures.append(f"{drc} DRC violations")
    failures += grid_faults

    rows = []
    for corner in CORNERS:
        for check in CHECKS:
            worst = slacks[("worst", check, corner)]
            violating = slacks[("violating", check, corner)]
            if not worst:
                failures.append(f"no {check} path at the {corner} corner")
                continue
            slack = min(worst)
            if violating and min(violating) != slack:
                failures.append(f"{check} at {corner}: worst and violating lists disagree")
            tns = sum(violating)
            rows.append((corner, check, slack, tns, len(violating)))
            if slack < 0.0:
                failures.append(f"{check} slack {slack:.3f} ns at the {corner} corner")

    print("=" * 60)
    print("Layout of the layout build")
    print("=" * 60)
    print(f"{'Cells after synthesis':<28}{netlist_cells:>12,}")
    print(f"{'Cells after layout':<28}{cells:>12,}")
    print(f"{'SRAM macros':<28}{macros:>12}")
    print(f"{'Core (um)':<28}{width:>12.1f} x {height:.1f}")
    print(f"{'Core area (mm2)':<28}{core_area / 1e6:>12.2f}")
    print(f"{'Utilisation (%)':<28}{utilisation:>12.1f}")
    print(f"{'Signal nets not routed':<28}{open_nets:>12}")
    print(f"{'Router DRC, route stage':<28}{route_drc:>12}")
    print(f"{'Router DRC, final':<28}{drc:>12}")
    print(f"{'Run time (h:mm)':<28}{int(seconds // 3600):>9}:{int(seconds % 3600 // 60):02d}")
    print(f"{'Peak memory of a stage (GB)':<28}{peak_mb / 1024:>12.1f}")
    print()
    print_grid(grid_figures, grid_warnings, grid_faults)
    print()
    print(f"{'Corner':<8}{'Check':<8}{'Worst slack':>12}{'WNS (ns)':>10}{'TNS (ns)':>12}{'Failing ends':>14}")
    for corner, check, slack, tns, count in rows:
        print(f"{corner:<8}{check:<8}{slack:>12.3f}{min(slack, 0.0):>10.3f}{tns:>12.3f}{count:>14}")
    print()
    if failures:
        for failure in failures:
            print(f"pnr_report: FAIL: {failure}")
        return 1
    print("pnr_report: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
