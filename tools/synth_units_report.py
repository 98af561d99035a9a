#!/usr/bin/env python3
# ============================================================================
# synth_units_report.py : cells by unit from gatesyn cell usage
# ============================================================================
"""Sum the cells of each kept module of a hierarchical gatesyn build.

Reads FOLDER/unit_cells.rpt (report_cell_usage with kept modules). Exits with
status 1 when the report is missing, a line does not parse or a module is
used without a section of its own.
"""

import argparse
import re
import sys

RE_SECTION = re.compile(r"^=== (.+) ===$")
RE_PORTS = re.compile(r"^ +[0-9]+ +- port(?: bit)?s$")
RE_TOTAL = re.compile(r"^ +([0-9]+) +([0-9.]+) +cells$")
RE_CELL = re.compile(r"^ +([0-9]+) +([0-9.]+) +(\S+)$")
RE_SUBMODULES = re.compile(r"^ +[0-9]+ +- submodules$")
RE_SUBMODULE = re.compile(r"^ +([0-9]+) +- +(\S+)$")
RE_CHIP_AREA = re.compile(r"^ +Chip area for (?:top )?module '\\?(\S+)': ([0-9.]+)$")
RE_SEQ_AREA = re.compile(r"^ +of which used for sequential elements: [0-9.]+ \([0-9.]+%\)$")

# Cells above which the layout runs unit by unit
LAYOUT_LIMIT = 40000


class ReportError(Exception):
    pass


def parse(path):
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"{path}: {error}") from error
    modules = {}
    current = None
    design_total = None
    for line in lines:
        if not line.strip() or line.startswith("# generated-by"):
            continue
        match = RE_SECTION.match(line)
        if match:
            name = match.group(1)
            if name == "design hierarchy":
                current = {"own": None, "area": 0.0, "subs": {}, "whole": True}
                design_total = current
            else:
                current = {"own": None, "area": 0.0, "subs": {}, "whole": False}
                modules[name] = current
            continue
        if current is None:
            raise ReportError(f"{path}: line before any module: {line!r}")
        if RE_PORTS.match(line) or RE_SUBMODULES.match(line) or RE_SEQ_AREA.match(line) \
                or RE_CHIP_AREA.match(line):
            continue
        match = RE_TOTAL.match(line)
        if match:
            current["own"] = int(match.group(1))
            current["area"] = float(match.group(2))
            continue
        match = RE_SUBMODULE.match(line)
        if match:
            current["subs"][match.group(2)] = int(match.group(1))
            continue
        if RE_CELL.match(line):
            continue
        raise ReportError(f"{path}: line does not parse: {line!r}")
    if not modules or design_total is None or design_total["own"] is None:
        raise ReportError(f"{path}: no modules or no design total")
    for name, module in modules.items():
        if module["own"] is None:
            raise ReportError(f"{path}: module {name} has no cell total")
        for sub in module["subs"]:
            if sub not in modules:
                raise ReportError(f"{path}: module {sub} used in {name} has no section")
    return modules, design_total


def totals(modules):
    memo = {}

    def total(name):
        if name not in memo:
            module = modules[name]
            cells = module["own"]
            area = module["area"]
            for sub, count in module["subs"].items():
                sub_cells, sub_area = total(sub)
                cells += count * sub_cells
                area += count * sub_area
            memo[name] = (cells, area)
        return memo[name]

    for name in modules:
        total(name)
    return memo


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    parser.add_argument("--top", default="evn_top")
    parser.add_argument("--output")
    args = parser.parse_args()

    try:
        modules, design_total = parse(f"{args.folder}/unit_cells.rpt")
        if args.top not in modules:
            raise ReportError(f"top {args.top} has no section")
        sums = totals(modules)
        if sums[args.top][0] != design_total["own"]:
            raise ReportError(f"unit sums ({sums[args.top][0]}) differ from the design "
                              f"total ({design_total['own']})")
    except ReportError as error:
        print(f"synth_units_report: {error}", file=sys.stderr)
        return 1

    # Instances of each module in the whole design
    places = {args.top: 1}
    order = [args.top]
    for name in order:
        for sub, count in modules[name]["subs"].items():
            if sub not in places:
                order.append(sub)
                places[sub] = 0
            places[sub] += places[name] * count

    out = [f"{'module':<32} {'places':>6} {'own cells':>10} {'cells':>10} {'area um2':>11}  layout"]
    for name in order:
        cells, area = sums[name]
        alone = "alone" if cells > LAYOUT_LIMIT else ""
        out.append(f"{name:<32} {places[name]:>6} {modules[name]['own']:>10} {cells:>10} "
                   f"{area:>11.1f}  {alone}")
    out.append(f"design total {design_total['own']} cells, {design_total['area']:.1f} um2; "
               f"units over {LAYOUT_LIMIT} cells are marked alone")
    text = "\n".join(out)
    print(text)
    if args.output:
        with open(args.output, "w", encoding="utf-8") as handle:
            handle.write(text + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
