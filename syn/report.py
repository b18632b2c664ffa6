#!/usr/bin/env python3
"""Usage: syn/report.py [--whole] SYNTH_DIR BUILD..

With --whole only the timing of the whole design from the log is given, as for a unit synthesized alone.

A missing report or section, or a line that is not understood, ends the run with status 1 and no table.
"""

import re
import sys
from pathlib import Path

UNITS = ["ctl", "axi", "bsdma", "hdr", "cabac", "ctu", "resid", "mvd", "inter", "itq", "intra", "dbf", "sao"]
MACRO = re.compile(r"^(fakeram|fakeregfile)")
NUMBER = r"-?[0-9]+(?:\.[0-9]+)?(?:e[-+]?[0-9]+)?"
PATHS_SHOWN = 3


class ReportError(Exception):
    pass


def lines_of(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    lines = path.read_text().splitlines()
    # a stamp of the tool's version may lead
    if lines and lines[0].startswith("#"):
        lines = lines[1:]
    if not any(line.strip() for line in lines):
        raise ReportError(f"{path}: empty")
    return lines


def fail(path, number, line):
    raise ReportError(f"{path}:{number}: not understood: {line!r}")


def read_results(path):
    wanted = {
        "cells": r"cells (\d+)",
        "registers": r"registers (\d+)",
        "area": rf"area ({NUMBER})",
        "worst": rf"worst slack ({NUMBER})",
        "tns": rf"total negative slack ({NUMBER})",
    }
    skipped = [r"slacks are by ideal clocks.*", rf"cpu {NUMBER} s", r"peak memory \d+ [KMG]B"]
    found = {}
    for number, line in enumerate(lines_of(path), 1):
        for key, pattern in wanted.items():
            match = re.fullmatch(pattern, line)
            if match:
                found[key] = match.group(1)
                break
        else:
            if not any(re.fullmatch(pattern, line) for pattern in skipped):
                fail(path, number, line)
    missing = set(wanted) - set(found)
    if missing:
        raise ReportError(f"{path}: no line for {', '.join(sorted(missing))}")
    return found


def read_area(path):
    """Cell and macro area of each module, from the cell usage report."""
    modules = {}
    module = None
    patterns = [
        (r"=== (.+) ===", "module"),
        (r"\s*(\d+)\s+-\s+ports", None),
        (r"\s*(\d+)\s+-\s+port bits", None),
        (rf"\s*(\d+)\s+({NUMBER})\s+cells", None),
        (r"\s*(\d+)\s+-\s+submodules", None),
        (r"\s*(\d+)\s+-\s+(\S+)", None),
        (rf"\s*(\d+)\s+({NUMBER})\s+(\S+)", "cell"),
        (rf"\s*Chip area for (?:top )?module '\\?(.+)': ({NUMBER})", "total"),
        (rf"\s*of which used for sequential elements: ({NUMBER}) \(.*\)", None),
        (r"\s*", None),
    ]
    for number, line in enumerate(lines_of(path), 1):
        for pattern, kind in patterns:
            match = re.fullmatch(pattern, line)
            if match:
                break
        else:
            fail(path, number, line)
        if kind == "module":
            module = match.group(1)
            modules[module] = {"cell_area": 0.0, "macros": 0, "macro_area": 0.0, "total": None}
        elif kind == "cell":
            if module is None:
                fail(path, number, line)
            count, area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
            if MACRO.match(cell):
                modules[module]["macros"] += count
                modules[module]["macro_area"] += area
            else:
                modules[module]["cell_area"] += area
        elif kind == "total":
            if module is None:
                fail(path, number, line)
            modules[module]["total"] = float(match.group(2))
    for name, figures in modules.items():
        if figures["total"] is None:
            raise ReportError(f"{path}: module {name} has no total")
    return modules


def unit_area(modules, unit, path):
    names = [name for name in modules if re.fullmatch(rf"nv_{unit}(?:__\w+|\$\w+)?", name)]
    if len(names) != 1:
        raise ReportError(f"{path}: {len(names)} modules for unit {unit}: {names}")
    return modules[names[0]]


def read_estimate(path):
    """The worst paths of each module by the estimate of the layout: slack, start, end and logic depth."""
    modules = {}
    paths = None
    current = None
    in_operators = False
    patterns = [
        (rf"Module (\S+): period ({NUMBER}), of which the aim leaves ({NUMBER}) unused", "module"),
        (r"Figures \(ps, fF\): .*", None),
        (r"Times count from the edge at the registers\. .*", None),
        (r"Cells have no names here: .*", None),
        (rf"Path from (\S+) to (\S+): starts at {NUMBER}, arrives at {NUMBER}, is needed at {NUMBER}, "
         rf"slack ({NUMBER})", "path"),
        (r"\s+arrival\s+load\s+slew\s+pins\s+cell", None),
        (rf"Operators that were built whole, .*", "operators"),
        (rf"\s*{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+\d+\s+\S+ \(.*\)", "cell"),
        (rf"\s*{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+\S.*", "operator"),
        (r"\s*", None),
    ]
    for number, line in enumerate(lines_of(path), 1):
        for pattern, kind in patterns:
            match = re.fullmatch(pattern, line)
            if match:
                break
        else:
            fail(path, number, line)
        if kind == "module":
            paths = modules.setdefault(match.group(1), [])
            current = None
            in_operators = False
        elif kind == "operators":
            in_operators = True
            current = None
        elif paths is None or (kind == "operator" and not in_operators):
            fail(path, number, line)
        elif kind == "path":
            current = {"start": match.group(1), "end": match.group(2), "slack": float(match.group(3)), "depth": -1}
            paths.append(current)
            in_operators = False
        elif kind == "cell":
            if current is None:
                fail(path, number, line)
            # the first row is the launching register or the buffer behind the input
            current["depth"] += 1
    for name, found in modules.items():
        found.sort(key=lambda item: item["slack"])
    return modules


def read_whole(path):
    """Cells and slack of the one timing of the whole design (note FLOW-040) and its latest path (FLOW-046)."""
    summary = None
    latest = None
    for line in lines_of(path):
        match = re.match(rf"Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area ({NUMBER}); the clock of "
                         rf"({NUMBER}) ps is (missed by|met with) ({NUMBER}) ps", line)
        if match:
            slack = float(match.group(6))
            summary = {"cells": match.group(1), "registers": match.group(2), "area": float(match.group(3)),
                       "slack": -slack if match.group(5) == "missed by" else slack}
        elif line.startswith("Note: [FLOW-040]"):
            raise ReportError(f"{path}: not understood: {line!r}")
        match = re.match(r"Note: \[FLOW-046\] the latest path runs from (\S+) to (\S+?)"
                         r"(?:[,;]| over borders \((\d+)\) )", line)
        if match:
            latest = (match.group(1), match.group(2), int(match.group(3) or 0))
        elif line.startswith("Note: [FLOW-046]"):
            raise ReportError(f"{path}: not understood: {line!r}")
    if summary is None or latest is None:
        raise ReportError(f"{path}: no note FLOW-040 with its latest path (FLOW-046)")
    summary["start"], summary["end"], summary["borders"] = latest
    return summary


def whole_line(build, whole):
    return (f"build {build}: {whole['cells']} cells, {whole['registers']} registers, area {whole['area']:.0f} um2, "
            f"slack {whole['slack']:.0f} ps, latest path {short(whole['start'])} -> {short(whole['end'])}"
            + (f" across {whole['borders']} unit ports" if whole["borders"] else ""))


def short(name):
    return re.sub(r"\$_\w+_$", "", re.sub(r"/(?:CLK|CK|clk|D|QN?|Y)$", "", name))


def distinct(paths):
    """The worst path of each pair of start and end words, bits and generate indices aside."""
    seen = set()
    kept = []
    for found in paths:
        key = tuple(re.sub(r"\[\d+\]", "[*]", short(found[name])) for name in ("start", "end"))
        if key not in seen:
            seen.add(key)
            kept.append(found)
    return kept


def build_report(root, build):
    folder = root / build
    results = read_results(folder / "results.txt")
    whole = read_whole(folder / "log.txt")
    modules = read_area(folder / "area.txt")
    estimate = read_estimate(folder / "estimate.txt")
    out = [f"{'unit':8} {'cell area':>10} {'macros':>7} {'macro area':>11} {'worst slack':>12}"]
    shown = []
    for unit in UNITS:
        area = unit_area(modules, unit, folder / "area.txt")
        name = f"nv_{unit}"
        if not estimate.get(name):
            raise ReportError(f"{folder / 'estimate.txt'}: no paths of {name}")
        paths = estimate[name]
        out.append(f"{unit:8} {area['cell_area']:10.0f} {area['macros']:7d} {area['macro_area']:11.0f} "
                   f"{paths[0]['slack']:12.0f}")
        shown.append((unit, paths))
    worst = min(paths[0]["slack"] for _, paths in shown)

    # the top level holds only the wires between the units and the buffers at the ports
    if not estimate.get("nv_vdec"):
        raise ReportError(f"{folder / 'estimate.txt'}: no paths of nv_vdec")
    top_paths = estimate["nv_vdec"]
    top_area = modules.get("nv_vdec")
    if top_area is None:
        raise ReportError(f"{folder / 'area.txt'}: no module nv_vdec")
    out.append(f"{'top':8} {top_area['cell_area']:10.0f} {top_area['macros']:7d} {top_area['macro_area']:11.0f} "
               f"{top_paths[0]['slack']:12.0f}")
    shown.append(("top", top_paths))

    if results["cells"] != whole["cells"]:
        raise ReportError(f"{folder}: {results['cells']} cells in results.txt, {whole['cells']} in log.txt")
    out[:0] = [whole_line(build, whole), "",
               f"diagnostic, each unit timed apart: worst slack of the units {worst:.0f} ps, "
               f"of the top level {top_paths[0]['slack']:.0f} ps", ""]
    out.append("")
    out.append("worst paths of each unit (slack in ps, logic depth in cells)")
    for unit, paths in shown:
        out.append(f"{unit}:")
        for found in distinct(paths)[:PATHS_SHOWN]:
            out.append(f"  {found['slack']:7.0f} {found['depth']:4d}  {short(found['start'])} -> {short(found['end'])}")
    return out


def main():
    words = sys.argv[1:]
    whole_only = words[:1] == ["--whole"]
    if whole_only:
        words = words[1:]
    if len(words) < 2:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    root = Path(words[0])
    lines = ["nv_vdec synthesis, ASAP7 slow corner (SS, 0.63 V, 100 C), clock 3125 ps (320 MHz)",
             "slack by the synthesis estimate of the layout (wires, clock tree, buffers), before placement,",
             "of one timing of the whole design with every path between registers across the units", ""]
    try:
        for build in words[1:]:
            if whole_only:
                lines += [whole_line(build, read_whole(root / build / "log.txt")), ""]
            else:
                lines += build_report(root, build) + [""]
    except ReportError as error:
        print(f"report.py: {error}", file=sys.stderr)
        return 1
    print("\n".join(lines).rstrip())
    return 0


if __name__ == "__main__":
    sys.exit(main())
