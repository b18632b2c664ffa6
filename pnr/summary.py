#!/usr/bin/env python3
"""Usage: pnr/summary.py PNR_DIR UNIT..

Prints one line for each unit and exits with status 1 where a unit fails a criterion or a report, a field or a
step's status is missing or not understood.
"""

import json
import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
NUMBER = r"-?[0-9]+(?:\.[0-9]+)?"
FIELDS = ["cells", "cell_area", "macros", "macro_area", "nets", "unrouted"] + [
    f"{kind}_{corner}" for corner in CORNERS for kind in ("setup", "hold")
]


class ReportError(Exception):
    pass


def status_of(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    text = path.read_text().strip()
    if not re.fullmatch(r"\d+", text):
        raise ReportError(f"{path}: not understood: {text!r}")
    return int(text)


def read_report(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    found = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(rf"(\w+) ({NUMBER})", line)
        if not match or match.group(1) not in FIELDS:
            raise ReportError(f"{path}:{number}: not understood: {line!r}")
        found[match.group(1)] = float(match.group(2))
    missing = [field for field in FIELDS if field not in found]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return found


def read_sizes(path):
    """large, or small where the unit ran at the small build's parameters."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    text = path.read_text().strip()
    if text == "large":
        return text
    if text and all(re.fullmatch(r"[A-Z_]+=\d+", word) for word in text.split()):
        return "small"
    raise ReportError(f"{path}: not understood: {text!r}")


def read_drc(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    metrics = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return int(metrics[key])


def unit_line(folder, unit):
    """The unit's figures and the list of criteria it fails."""
    base = folder / unit
    for step, status in [("synthesis", base / "synth/status"), ("layout", base / "flow_status"),
                         ("report", base / "report_status")]:
        if status_of(status) != 0:
            raise ReportError(f"{unit}: {step} ended with status {status_of(status)}")
    sizes = read_sizes(base / "sizes")
    figures = read_report(base / "report.txt")
    drc = read_drc(base / f"flow/logs/asap7/nv_{unit}/base/5_2_route.json")
    equivalence = status_of(base / "eq/status")

    failed = []
    if figures["unrouted"] != 0:
        failed.append("unrouted nets")
    if drc != 0:
        failed.append("router DRC")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if figures[f"{kind}_{corner}"] < 0:
                failed.append(f"{kind} at {corner}")
    if equivalence != 0:
        failed.append(f"equivalence (status {equivalence})")

    cells = [unit, sizes, f"{figures['cells']:.0f}", f"{figures['cell_area']:.0f}", f"{figures['macros']:.0f}",
             f"{figures['macro_area']:.0f}", f"{figures['unrouted']:.0f}/{figures['nets']:.0f}", str(drc)]
    cells += [f"{figures[f'{kind}_{corner}']:.0f}" for corner in CORNERS for kind in ("setup", "hold")]
    cells += ["pass" if equivalence == 0 else "fail", "pass" if not failed else "FAIL: " + ", ".join(failed)]
    return cells, failed


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__.strip())
    folder = Path(sys.argv[1])
    head = ["unit", "sizes", "cells", "cell um2", "macros", "macro um2", "unrouted", "DRC",
            "WC setup", "WC hold", "BC setup", "BC hold", "equivalence", "result"]
    rows = []
    failures = 0
    for unit in sys.argv[2:]:
        try:
            cells, failed = unit_line(folder, unit)
        except (ReportError, ValueError) as error:
            cells, failed = [unit] + ["-"] * 12 + [f"FAIL: {error}"], [str(error)]
        rows.append(cells)
        failures += bool(failed)

    widths = [max(len(row[column]) for row in [head] + rows) for column in range(len(head))]
    print("slacks in ps at the slow (WC) and fast (BC) corners; unrouted is unrouted nets of all signal nets")
    for row in [head] + rows:
        print("  ".join(cell.rjust(width) if column else cell.ljust(width)
                        for column, (cell, width) in enumerate(zip(row, widths))).rstrip())
    print(f"{len(rows) - failures} of {len(rows)} units pass")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
