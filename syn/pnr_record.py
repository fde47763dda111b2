#!/usr/bin/env python3
# Copies the reports of one finished layout into syn/pnr/records, with digests of the design and
# constraints it was made from, so that make pnr-report can read it on any clone.

import hashlib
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
    # An ECO after routing leaves its log, whose violation count replaces the flow's routing count.
    eco_log = logs / "5_2_route_eco.log"
    if eco_log.is_file():
        copies[eco_log] = "5_2_route_eco.log"
    for path, name in copies.items():
        shutil.copyfile(path, record / name)
    rtlil = canonical(results / "1_1_yosys_canonicalize.rtlil")
    (record / "design.txt").write_text(
        f"rtlil {digest(rtlil)}\nsdc {digest(sdc.read_text().splitlines())}\n")
    print(f"pnr-record: {unit}/{variant} written to {record.relative_to(root)}")


if __name__ == "__main__":
    main()
