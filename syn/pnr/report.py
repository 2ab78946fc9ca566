#!/usr/bin/env python3
import argparse
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_json(path, keys):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    metrics = json.loads(path.read_text())
    missing = [key for key in keys if key not in metrics]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return {key: metrics[key] for key in keys}


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    slacks = {}
    nets = None
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(r"slack (\w+) (setup|hold) (-?[0-9.eE+-]+)", line.strip())
        if match:
            slacks[(match[1], match[2])] = float(match[3])
            continue
        match = re.fullmatch(r"nets (\d+) unrouted (\d+)", line.strip())
        if match:
            nets = (int(match[1]), int(match[2]))
            continue
        raise ReportError(f"{path}: unparsed line '{line}'")
    missing = [f"{corner} {check}" for corner in CORNERS for check in CHECKS
               if (corner, check) not in slacks]
    if missing:
        raise ReportError(f"{path}: no slack for {', '.join(missing)}")
    if nets is None:
        raise ReportError(f"{path}: no net count")
    return slacks, nets


def summarize(folder, design):
    logs = folder / "logs" / "asap7" / design / "base"
    reports = folder / "reports" / "asap7" / design / "base"
    route = read_json(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    finish = read_json(logs / "6_report.json", [
        "finish__design__instance__count__stdcell",
        "finish__design__instance__area__stdcell",
        "finish__design__instance__count__macros",
        "finish__design__instance__area__macros",
        "finish__design__core__area",
    ])
    slacks, (nets, unrouted) = read_corners(reports / "6_corners.rpt")
    run_time = folder / "run_time_s"
    if not run_time.is_file():
        raise ReportError(f"{run_time}: missing")
    row = {
        "unit": design,
        "nets": nets,
        "unrouted": unrouted,
        "drc": int(route["detailedroute__route__drc_errors"]),
        "cells": int(finish["finish__design__instance__count__stdcell"]),
        "area_um2": float(finish["finish__design__instance__area__stdcell"]),
        "macros": int(finish["finish__design__instance__count__macros"]),
        "macro_um2": float(finish["finish__design__instance__area__macros"]),
        "core_um2": float(finish["finish__design__core__area"]),
        "time_s": int(run_time.read_text().strip()),
    }
    for corner in CORNERS:
        for check in CHECKS:
            row[f"{check}_{corner}_ps"] = slacks[(corner, check)]
    return row


def main():
    parser = argparse.ArgumentParser(description="Layout summary of one unit")
    parser.add_argument("folder", type=pathlib.Path, help="the unit's layout folder")
    parser.add_argument("design", help="design nickname of the flow, such as fg_rvt")
    args = parser.parse_args()

    try:
        row = summarize(args.folder, args.design)
    except (ReportError, ValueError, json.JSONDecodeError) as error:
        print(f"report: {error}", file=sys.stderr)
        return 1

    failures = []
    if row["unrouted"]:
        failures.append(f"{row['unrouted']} unrouted nets")
    if row["drc"]:
        failures.append(f"{row['drc']} router DRC violations")
    for corner in CORNERS:
        for check in CHECKS:
            if row[f"{check}_{corner}_ps"] < 0:
                failures.append(f"negative {check} slack at {corner}")
    row["result"] = "fail" if failures else "pass"

    columns = list(row)
    widths = [max(len(column), len(format_value(row[column]))) for column in columns]
    print(" ".join(column.rjust(width) for column, width in zip(columns, widths)))
    print(" ".join(format_value(row[column]).rjust(width) for column, width in zip(columns, widths)))
    for failure in failures:
        print(f"{row['unit']}: {failure}")
    return 1 if failures else 0


def format_value(value):
    if isinstance(value, float):
        return f"{value:.1f}"
    return str(value)


if __name__ == "__main__":
    sys.exit(main())
