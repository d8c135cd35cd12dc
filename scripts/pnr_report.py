#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : routed nets, DRC and slack of each layout run
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
METRICS = {
    "cells": "finish__design__instance__count__stdcell",
    "macros": "finish__design__instance__count__macros",
    "area": "finish__design__instance__area",
}


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


# -----------------------------------------------------------------------------
# Flow reports
# -----------------------------------------------------------------------------

def read_summary(path):
    figures = {}
    slacks = []
    for line in read_text(path).splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "slack" and len(words) == 5:
            check, corner, clock, value = words[1:]
            if value == "none":
                raise ReportError(f"{path}: no {check} path is timed on {clock} at {corner}")
            slacks.append((check, corner, clock, float(value)))
        elif len(words) == 2 and words[1].isdigit():
            figures[words[0]] = int(words[1])
        else:
            raise ReportError(f"{path}: unexpected line '{line}'")
    for name in ("signal_nets", "routed_nets", "wiring_faults"):
        if name not in figures:
            raise ReportError(f"{path}: no {name} line")
    if not slacks:
        raise ReportError(f"{path}: no slack lines")
    return figures, slacks


def read_drc(report, metrics_path):
    listed = len(re.findall(r"^\s*violation type:", read_text(report), re.MULTILINE))
    metrics = read_json(metrics_path)
    if "detailedroute__route__drc_errors" not in metrics:
        raise ReportError(f"{metrics_path}: no detailedroute__route__drc_errors")
    return max(listed, metrics["detailedroute__route__drc_errors"])


def read_json(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}")


def read_metrics(path):
    metrics = read_json(path)
    figures = {}
    for name, key in METRICS.items():
        if key not in metrics:
            raise ReportError(f"{path}: no {key}")
        figures[name] = metrics[key]
    return figures


def read_unit(work):
    reports = work / "reports" / PLATFORM
    logs = work / "logs" / PLATFORM
    units = [path.name for path in reports.iterdir()] if reports.is_dir() else []
    if len(units) != 1:
        raise ReportError(f"{work}: expected the reports of one design, found {units}")
    reports = reports / units[0] / VARIANT
    logs = logs / units[0] / VARIANT

    figures, slacks = read_summary(reports / "6_pnr_summary.rpt")
    figures["drc"] = read_drc(reports / "5_route_drc.rpt", logs / "5_2_route.json")
    figures.update(read_metrics(logs / "6_report.json"))
    return figures, slacks


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", required=True, metavar="NAME=WORK_DIR")
    args = parser.parse_args()

    failed = []
    for unit in args.unit:
        name, _, work = unit.partition("=")
        try:
            figures, slacks = read_unit(Path(work))
        except (ReportError, OSError) as error:
            print(f"{name}: {error}")
            failed.append(name)
            continue

        print(f"{name}: {figures['cells']} cells, {figures['macros']} macros, "
              f"area {figures['area']:.0f} um2")
        print(f"{name}: routed nets {figures['routed_nets']} of {figures['signal_nets']}, "
              f"wiring faults {figures['wiring_faults']}, DRC violations {figures['drc']}")
        for check, corner, clock, slack in slacks:
            print(f"{name}: worst {check} slack {corner} {clock} {slack:+.1f} ps")

        misses = []
        if figures["routed_nets"] != figures["signal_nets"]:
            misses.append("unrouted nets")
        if figures["wiring_faults"] or figures["drc"]:
            misses.append("DRC or wiring faults")
        if any(slack < 0 for *_, slack in slacks):
            misses.append("negative slack")
        if misses:
            print(f"{name}: FAILED ({', '.join(misses)})")
            failed.append(name)
        else:
            print(f"{name}: passed")

    if failed:
        print(f"layout failed: {' '.join(failed)}")
        return 1
    print("layout passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
