#!/usr/bin/env python3

import hashlib
import json
import os
import re
import shlex
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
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


def unit_figures(record):
    final_path = record / "6_report.json"
    route_path = record / "5_2_route.json"
    final = read_json(final_path)
    route = read_json(route_path)
    slack, unrouted = read_signoff(record / "6_signoff.rpt")
    drc = metric(route, "detailedroute__route__drc_errors", route_path)
    eco_path = record / "eco.txt"
    if eco_path.is_file():
        violations = read_fields(eco_path).get("violations")
        if violations is None or not violations.isdigit():
            raise MissingReport(f"no violation count in {eco_path}")
        drc = int(violations)
    return {
        "cells": metric(final, "finish__design__instance__count__stdcell", final_path),
        "macros": metric(final, "finish__design__instance__count__macros", final_path),
        "area": metric(final, "finish__design__instance__area", final_path),
        "slack": slack,
        "drc": drc,
        "unrouted": unrouted,
    }


def canonical(path):
    if not path.is_file():
        raise MissingReport(f"missing {path}")
    return [line for line in path.read_text().splitlines() if not line.lstrip().startswith("attribute \\src ")]


def digest(lines):
    return hashlib.sha256("\n".join(lines).encode()).hexdigest()


def read_fields(path):
    if not path.is_file():
        raise MissingReport(f"missing {path}")
    fields = {}
    for line in path.read_text().splitlines():
        if line.strip():
            key, _, value = line.partition(" ")
            fields[key] = value.strip()
    return fields


def source_state(record, root, scratch, unit, variant, args):
    # A layout is current when the flow reads the same design and constraints from the RTL as it is.
    commit = read_fields(record / "source.txt").get("commit", "-")[:7]
    design = read_fields(record / "design.txt")
    for key in ("rtlil", "sdc"):
        if key not in design:
            raise MissingReport(f"no {key} digest in {record / 'design.txt'}")

    flow = os.environ.get("FLOW_HOME")
    if not flow:
        raise MissingReport("FLOW_HOME is not set, so the layout cannot be compared with the RTL")
    overrides = [arg for arg in args if "=" in arg and not arg.startswith(("IO_PLACER", "PLACE_PINS"))]
    command = ["make", "-C", flow, f"DESIGN_CONFIG={root}/syn/pnr/config.mk", f"WORK_HOME={scratch}",
               *overrides, "do-yosys-canonicalize"]
    run = subprocess.run(command, capture_output=True, text=True)
    if run.returncode != 0:
        raise MissingReport(f"the flow could not read the current RTL of {unit}/{variant}")
    current = scratch / "results" / "asap7" / unit / variant / "1_1_yosys_canonicalize.rtlil"
    if design["rtlil"] != digest(canonical(current)):
        raise MissingReport(f"stale, laid out at {commit} from RTL that has changed since")
    if design["sdc"] != digest((root / "syn" / "pnr" / "constraint.sdc").read_text().splitlines()):
        raise MissingReport(f"stale, laid out at {commit} with constraints that have changed since")
    return commit


def listed_layouts(path):
    layouts = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) < 3:
            raise SystemExit(f"pnr-report: unparsed line '{line}' in {path}")
        layouts.append((fields[0], fields[1], shlex.split(line)[2:]))
    return layouts


def main():
    root = Path(__file__).resolve().parent.parent
    records = Path(sys.argv[1]) if len(sys.argv) > 1 else root / "syn" / "pnr" / "records"
    units = Path(sys.argv[2] if len(sys.argv) > 2 else Path(__file__).parent / "pnr" / "units.txt")
    layouts = listed_layouts(units)
    found = sorted((run.parent.name, run.name) for run in records.glob("*/*") if run.is_dir())
    listed = [(unit, variant) for unit, variant, _ in layouts]
    layouts += [(unit, variant, None) for unit, variant in found if (unit, variant) not in listed]

    def check(layout):
        unit, variant, args = layout
        if (unit, variant) not in found:
            return f"FAIL no layout recorded under {records}", None
        record = records / unit / variant
        try:
            figures = unit_figures(record)
            if args is None:
                raise MissingReport("not in syn/pnr/units.txt, so not compared with the RTL")
            with tempfile.TemporaryDirectory() as scratch:
                figures["commit"] = source_state(record, root, Path(scratch), unit, variant, args)
        except MissingReport as error:
            return f"FAIL {error}", None
        return None, figures

    with ThreadPoolExecutor(max_workers=int(os.environ.get("NUM_CORES", "4"))) as pool:
        outcomes = list(pool.map(check, layouts))

    header = f"{'unit':<22} {'cells':>8} {'macros':>6} {'area_um2':>10}"
    for corner in CORNERS:
        header += f" {corner + '_setup':>9} {corner + '_hold':>9}"
    header += f" {'drc':>5} {'unrouted':>8} {'commit':>7}  result"
    print(header)

    failures = 0
    for (unit, variant, _), (error, figures) in zip(layouts, outcomes):
        name = unit if variant == "base" else f"{unit}/{variant}"
        if error:
            print(f"{name:<22} {error}")
            failures += 1
            continue
        line = f"{name:<22} {figures['cells']:>8} {figures['macros']:>6} {figures['area']:>10.0f}"
        for corner in CORNERS:
            for check_name in CHECKS:
                line += f" {figures['slack'][(corner, check_name)]:>9.1f}"
        met = (
            min(figures["slack"].values()) >= 0
            and figures["drc"] == 0
            and figures["unrouted"] == 0
        )
        line += f" {figures['drc']:>5} {figures['unrouted']:>8} {figures['commit']:>7}  {'met' if met else 'FAIL'}"
        print(line)
        if not met:
            failures += 1

    print(f"pnr-report: {len(layouts) - failures} met, {failures} failed (slack in ps)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
