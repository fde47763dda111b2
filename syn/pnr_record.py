#!/usr/bin/env python3
# Copies the reports of one finished layout into syn/pnr/records, with digests of the design and
# constraints it was made from, so that make pnr-report can read it on any clone.

import hashlib
import re
import shutil
import sys
from pathlib import Path

from pnr_report import canonical


def digest(lines):
    return hashlib.sha256("\n".join(lines).encode()).hexdigest()


def main():
    if len(sys.argv) != 4:
        raise SystemExit("usage: pnr_record.py <flow work folder> <unit> <variant>")
    work, unit, variant = Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    root = Path(__file__).resolve().parent.parent
    logs = work / "logs" / "asap7" / unit / variant
    reports = work / "reports" / "asap7" / unit / variant
    results = work / "results" / "asap7" / unit / variant
    copies = {
        logs / "6_report.json": "6_report.json",
        logs / "5_2_route.json": "5_2_route.json",
        reports / "6_signoff.rpt": "6_signoff.rpt",
        reports / "6_corner_paths.rpt": "6_corner_paths.rpt",
        work / "source" / unit / f"{variant}.txt": "source.txt",
    }
    for path in copies:
        if not path.is_file():
            raise SystemExit(f"pnr-record: missing {path}")
    sdc = results / "1_2_yosys.sdc"
    if not sdc.is_file():
        raise SystemExit(f"pnr-record: missing {sdc}")

    record = root / "syn" / "pnr" / "records" / unit / variant
    if record.exists():
        shutil.rmtree(record)
    record.mkdir(parents=True)
    for path, name in copies.items():
        shutil.copyfile(path, record / name)

    # An ECO after routing is summed up from its log by the nets it rerouted and the router's last
    # violation count, which replaces the flow's routing count.
    eco_log = logs / "5_2_route_eco.log"
    if eco_log.is_file():
        text = eco_log.read_text()
        nets = re.findall(r"^eco: ripped up (\S+)$", text, re.MULTILINE)
        counts = re.findall(r"Number of violations = (\d+)\.", text)
        if not nets or not counts:
            raise SystemExit(f"pnr-record: no rerouted net or violation count in {eco_log}")
        (record / "eco.txt").write_text(f"nets {' '.join(nets)}\nviolations {counts[-1]}\n")
    rtlil = canonical(results / "1_1_yosys_canonicalize.rtlil")
    (record / "design.txt").write_text(
        f"rtlil {digest(rtlil)}\nsdc {digest(sdc.read_text().splitlines())}\n")
    print(f"pnr-record: {unit}/{variant} written to {record.relative_to(root)}")


if __name__ == "__main__":
    main()
