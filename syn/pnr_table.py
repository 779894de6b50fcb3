#!/usr/bin/env python3
# =============================================================================
# pnr_table.py : layout results per unit from the flow's reports
# =============================================================================

import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
NICKNAME = "tenorite_reduced"

SIGNOFF_SLACK = re.compile(
    r"^(setup|hold)\s+(WC|BC)\s+worst_slack\s+(-?[\d.]+)\s+tns\s+(-?[\d.]+)$"
)
SIGNOFF_ROUTING = re.compile(r"^routing\s+nets\s+(\d+)\s+unrouted\s+(\d+)$")
SUMMARY_PATH = re.compile(r"^(\S+) \([^)]*\)\s+(\S+) \([^)]*\)\s+(-?[\d.]+)$")
DELAY = re.compile(r"^set_(input|output)_delay\b.*\s-(min|max)\b")


class ReportError(Exception):
    pass


def read_metrics(path, keys):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    metrics = json.loads(path.read_text())
    missing = [key for key in keys if key not in metrics]
    if missing:
        raise ReportError(f"{path.name} has no {', '.join(missing)}")
    return metrics


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    slack = {}
    routing = None
    worst_paths = {}
    section = None
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("Startpoint") or set(line) == {"-"}:
            continue
        if line.startswith("path "):
            section = tuple(line.split()[1:])
            continue
        if section:
            match = SUMMARY_PATH.match(line)
            if not match:
                raise ReportError(f"{path.name}: cannot parse '{line}'")
            worst_paths.setdefault(section, match.groups())
            continue
        match = SIGNOFF_SLACK.match(line)
        if match:
            slack[match.group(1), match.group(2)] = (float(match.group(3)), float(match.group(4)))
            continue
        match = SIGNOFF_ROUTING.match(line)
        if match:
            routing = int(match.group(2))
            continue
        raise ReportError(f"{path.name}: cannot parse '{line}'")
    for check in ("setup", "hold"):
        for corner in ("WC", "BC"):
            if (check, corner) not in slack:
                raise ReportError(f"{path.name} has no {check} slack at {corner}")
    if routing is None:
        raise ReportError(f"{path.name} has no routing line")
    return slack, routing, worst_paths


# Both bounds on inputs and outputs, as the flow wrote the constraints back
def check_port_delays(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    found = set()
    for line in path.read_text().splitlines():
        match = DELAY.match(line)
        if match:
            found.add(match.groups())
    missing = {(port, bound) for port in ("input", "output") for bound in ("min", "max")} - found
    if missing:
        names = ", ".join(f"{bound} {port}" for port, bound in sorted(missing))
        raise ReportError(f"{path.name} has no {names} delay")


def drc_count(reports, logs):
    report = reports / "5_route_drc.rpt"
    if not report.is_file():
        raise ReportError(f"missing report {report}")
    listed = sum(1 for line in report.read_text().splitlines() if "violation type" in line)
    metric = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    count = int(metric["detailedroute__route__drc_errors"])
    if count != listed:
        raise ReportError(f"router reports {count} violations and {report.name} lists {listed}")
    return count


def unit_row(work, unit):
    logs = work / "logs" / PLATFORM / NICKNAME / unit
    reports = work / "reports" / PLATFORM / NICKNAME / unit
    results = work / "results" / PLATFORM / NICKNAME / unit
    stages = sorted(path.name.split(".")[0] for path in logs.glob("[2-6]_*.log")) if logs.is_dir() else []
    if not stages:
        return None
    if not (logs / "6_report.json").is_file():
        raise ReportError(f"layout not finished, last stage {stages[-1]}")

    final = read_metrics(
        logs / "6_report.json",
        [
            "finish__design__instance__count__stdcell",
            "finish__design__instance__count__macros",
            "finish__design__instance__area",
            "finish__design__die__area",
        ],
    )
    slack, unrouted, worst_paths = read_signoff(reports / "6_signoff.rpt")
    drc = drc_count(reports, logs)
    check_port_delays(results / "6_final.sdc")

    row = {
        "cells": int(final["finish__design__instance__count__stdcell"]),
        "macros": int(final["finish__design__instance__count__macros"]),
        "area": float(final["finish__design__instance__area"]),
        "die": float(final["finish__design__die__area"]),
        "setup": slack["setup", "WC"],
        "hold": slack["hold", "BC"][0],
        "drc": drc,
        "unrouted": unrouted,
    }
    failures = [
        f"{check} {corner} {value[0]:.2f} ps"
        for (check, corner), value in sorted(slack.items())
        if value[0] < 0
    ]
    if drc:
        failures.append(f"{drc} DRC")
    if unrouted:
        failures.append(f"{unrouted} unrouted")
    row["failures"] = failures
    row["paths"] = {
        key: path
        for key, path in worst_paths.items()
        if (("setup" if key[0] == "max" else "hold"), key[1]) in slack
        and slack["setup" if key[0] == "max" else "hold", key[1]][0] < 0
    }
    return row


def main():
    if len(sys.argv) < 3:
        print(f"usage: {sys.argv[0]} WORK_DIR UNIT...", file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    units = sys.argv[2:]

    header = "{:<14} {:>8} {:>6} {:>10} {:>10} {:>10} {:>12} {:>10} {:>5} {:>8}  {}"
    line = "{:<14} {:>8} {:>6} {:>10.1f} {:>10.1f} {:>10.2f} {:>12.2f} {:>10.2f} {:>5} {:>8}  {}"
    print(
        header.format(
            "Unit", "Cells", "Macros", "Area um2", "Die um2", "WC setup",
            "WC TNS", "BC hold", "DRC", "Unrouted", "Result",
        )
    )
    failed = False
    notes = []
    for unit in units:
        try:
            row = unit_row(work, unit)
        except (ReportError, ValueError, KeyError, json.JSONDecodeError) as error:
            print(header.format(unit, *["-"] * 9, f"FAIL ({error})"))
            failed = True
            continue
        if row is None:
            print(header.format(unit, *["-"] * 9, "not run"))
            failed = True
            continue
        result = "pass" if not row["failures"] else "FAIL (" + ", ".join(row["failures"]) + ")"
        failed |= bool(row["failures"])
        print(
            line.format(
                unit, row["cells"], row["macros"], row["area"], row["die"],
                row["setup"][0], row["setup"][1], row["hold"], row["drc"],
                row["unrouted"], result,
            )
        )
        for (check, corner), (start, end, slack) in sorted(row["paths"].items()):
            notes.append(f"{unit} worst {check} path at {corner}: {start} to {end}, slack {slack} ps")
    if notes:
        print()
        print("\n".join(notes))
    print()
    print("Slack in ps after global-route parasitics, setup TNS at WC. Cells are standard-cell")
    print(f"instances after layout, taps and buffers included. Reports are under {work}.")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
