#!/usr/bin/env python3

import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class MissingReport(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise MissingReport(f"missing {path}")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise MissingReport(f"no {key} in {path}")
    return metrics[key]


def read_signoff(path):
    if not path.is_file():
        raise MissingReport(f"missing {path}")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 4 and fields[0] == "slack":
            slack[(fields[1], fields[2])] = fields[3]
        elif len(fields) == 2 and fields[0] == "unrouted_nets":
            unrouted = int(fields[1])
        elif fields:
            raise MissingReport(f"unparsed line '{line}' in {path}")
    for corner in CORNERS:
        for check in CHECKS:
            value = slack.get((corner, check))
            if value is None:
                raise MissingReport(f"no {check} slack for corner {corner} in {path}")
            if value == "none":
                raise MissingReport(f"no constrained {check} path at corner {corner} in {path}")
    if unrouted is None:
        raise MissingReport(f"no unrouted net count in {path}")
    return {key: float(value) for key, value in slack.items()}, unrouted


def unit_figures(work, unit, variant):
    logs = work / "logs" / "asap7" / unit / variant
    reports = work / "reports" / "asap7" / unit / variant
    final_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    final = read_json(final_path)
    route = read_json(route_path)
    slack, unrouted = read_signoff(reports / "6_signoff.rpt")
    return {
        "cells": metric(final, "finish__design__instance__count__stdcell", final_path),
        "macros": metric(final, "finish__design__instance__count__macros", final_path),
        "area": metric(final, "finish__design__instance__area", final_path),
        "slack": slack,
        "drc": metric(route, "detailedroute__route__drc_errors", route_path),
        "unrouted": unrouted,
    }


def listed_layouts(path):
    layouts = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) < 3:
            raise SystemExit(f"pnr-report: unparsed line '{line}' in {path}")
        layouts.append((fields[0], fields[1]))
    return layouts


def main():
    work = Path(sys.argv[1] if len(sys.argv) > 1 else "build/pnr")
    units = Path(sys.argv[2] if len(sys.argv) > 2 else Path(__file__).parent / "pnr" / "units.txt")
    layouts = listed_layouts(units)
    found = sorted((run.parent.name, run.name) for run in work.glob("logs/asap7/*/*"))
    layouts += [run for run in found if run not in layouts]

    header = f"{'unit':<22} {'cells':>8} {'macros':>6} {'area_um2':>10}"
    for corner in CORNERS:
        header += f" {corner + '_setup':>9} {corner + '_hold':>9}"
    header += f" {'drc':>5} {'unrouted':>8}  result"
    print(header)

    failures = 0
    for unit, variant in layouts:
        name = unit if variant == "base" else f"{unit}/{variant}"
        if (unit, variant) not in found:
            print(f"{name:<22} FAIL no layout under {work}")
            failures += 1
            continue
        try:
            figures = unit_figures(work, unit, variant)
        except MissingReport as error:
            print(f"{name:<22} FAIL {error}")
            failures += 1
            continue
        line = f"{name:<22} {figures['cells']:>8} {figures['macros']:>6} {figures['area']:>10.0f}"
        for corner in CORNERS:
            for check in CHECKS:
                line += f" {figures['slack'][(corner, check)]:>9.1f}"
        met = (
            min(figures["slack"].values()) >= 0
            and figures["drc"] == 0
            and figures["unrouted"] == 0
        )
        line += f" {figures['drc']:>5} {figures['unrouted']:>8}  {'met' if met else 'FAIL'}"
        print(line)
        if not met:
            failures += 1

    print(f"pnr-report: {len(layouts) - failures} met, {failures} failed (slack in ps)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
