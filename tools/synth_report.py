#!/usr/bin/env python3
# ============================================================================
# synth_report.py : summary of gatesyn timing and area reports
# ============================================================================
"""Read the reports that tools/synth.tcl writes for one or more builds.

Every report and section must be present and every line must parse, or the
script exits with status 1. With --fail-on-negative-slack it also exits with
status 2 when a build misses the clock.
"""

import argparse
import collections
import os
import re
import sys

# ============================================================================
# Report formats
# ============================================================================
RESULT_KEYS = ("cells", "registers", "area", "worst slack",
               "total negative slack", "cpu", "peak memory")
RE_RESULT = re.compile(r"^(cells|registers|area|worst slack|total negative slack"
                       r"|cpu|peak memory) (-?[0-9.]+|none)(?: (s|MB))?$")
RE_WORST = re.compile(r"^worst slack (-?[0-9.]+|none)$")
RE_AREA = re.compile(r"^area ([0-9.]+)$")
RE_CELL_TOTAL = re.compile(r"^ +([0-9]+) +([0-9.]+) +cells$")
RE_CELL = re.compile(r"^ +([0-9]+) +([0-9.]+) +(\S+)$")
RE_CELL_PORTS = re.compile(r"^ +[0-9]+ +- port(?: bit)?s$")
RE_CHIP_AREA = re.compile(r"^ +Chip area for module '\\?(\S+)': ([0-9.]+)$")
RE_SEQ_AREA = re.compile(r"^ +of which used for sequential elements: [0-9.]+ \([0-9.]+%\)$")
RE_MEMORY = re.compile(r"^(\S+) (\S+): ([0-9]+) x ([0-9]+) = ([0-9]+) bits, "
                       r"([0-9]+) read and ([0-9]+) write ports$")
RE_ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+|none)(?:, from (\S+))?$")
RE_STARTPOINT = re.compile(r"^Startpoint (\S+), (.+)$")
RE_STAGE = re.compile(r"^ +(-?[0-9.]+) +(-?[0-9.]+) ([v^]) +([0-9]+) +([0-9.]+) +([0-9.]+) +"
                      r"(\S+) -> (\S+) \((\S+)\) (\S+)$")
RE_PORT_STAGE = re.compile(r"^ +(-?[0-9.]+) +(-?[0-9.]+) ([v^]) +([0-9]+) +([0-9.]+) +([0-9.]+) +"
                           r"(\S+)(?: \((\S+)\))?(?: (\S+))?$")
RE_ARRIVAL = re.compile(r"^ +([0-9.]+) +arrival at (\S+) \((\S+)\)$")
RE_REQUIRED = re.compile(r"^ +(-?[0-9.]+) +required$")
RE_INPUT_DELAY = re.compile(r"^ +([0-9.]+) +([0-9.]+) +input delay and latency$")
RE_SLACK = re.compile(r"^ +(-?[0-9.]+) +slack \((met|violated)\)$")
RE_HEADER = re.compile(r"^ +delay +time +fanout +load +slew +pins \(cell\) net$")
RE_ESTIMATE = re.compile(r"\[FLOW-040\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+); "
                         r"(.*)$")
RE_ELAPSED = re.compile(r"^elapsed_s ([0-9]+)$")
RE_SELF_CHECK = re.compile(r"^self-check (proved|simulated|open)$")
RE_CHECK_ROW = re.compile(r"^(part +proved +simulated +open| *[a-z][a-z0-9 -]*? +[0-9]+ +[0-9]+ +[0-9]+)$")
LATCH_CELL = re.compile(r"^D[HL]Lx")
REGISTER_CELL = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
MACRO_CELL = re.compile(r"^fake")


class ReportError(Exception):
    pass


def read_lines(folder, name):
    path = os.path.join(folder, name)
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    body = [line for line in lines if line.strip() and not line.startswith("# generated-by")]
    if not body:
        raise ReportError(f"{path}: empty")
    return path, body


def unparsed(path, line):
    raise ReportError(f"{path}: line does not parse: {line!r}")


# ============================================================================
# Readers
# ============================================================================
def read_results(folder):
    path, lines = read_lines(folder, "results.rpt")
    values = {}
    for line in lines:
        if line.startswith("slacks are by ideal clocks"):
            continue
        match = RE_RESULT.match(line)
        if not match:
            unparsed(path, line)
        values[match.group(1)] = None if match.group(2) == "none" else float(match.group(2))
    missing = [key for key in RESULT_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: missing fields {', '.join(missing)}")
    return values


def read_single(folder, name, pattern):
    path, lines = read_lines(folder, name)
    if len(lines) != 1:
        raise ReportError(f"{path}: expected one line, found {len(lines)}")
    match = pattern.match(lines[0])
    if not match:
        unparsed(path, lines[0])
    return match.group(1)


def read_cells(folder):
    path, lines = read_lines(folder, "cells.rpt")
    total = None
    chip_area = None
    usage = {}
    for line in lines:
        if line.startswith("=== "):
            continue
        if RE_CELL_PORTS.match(line) or RE_SEQ_AREA.match(line):
            continue
        match = RE_CELL_TOTAL.match(line)
        if match:
            total = (int(match.group(1)), float(match.group(2)))
            continue
        match = RE_CHIP_AREA.match(line)
        if match:
            chip_area = float(match.group(2))
            continue
        match = RE_CELL.match(line)
        if not match:
            unparsed(path, line)
        usage[match.group(3)] = (int(match.group(1)), float(match.group(2)))
    if total is None or chip_area is None:
        raise ReportError(f"{path}: missing cell total or chip area")
    if sum(count for count, _ in usage.values()) != total[0]:
        raise ReportError(f"{path}: cell counts do not add up to {total[0]}")
    return total, usage


def read_memories(folder):
    path = os.path.join(folder, "memories.rpt")
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    memories = []
    with open(path, encoding="utf-8") as handle:
        for line in handle.read().splitlines():
            if not line.strip() or line.startswith("# generated-by"):
                continue
            match = RE_MEMORY.match(line)
            if not match:
                unparsed(path, line)
            memories.append((match.group(2), int(match.group(5))))
    return memories


def read_endpoints(folder):
    path, lines = read_lines(folder, "endpoints.rpt")
    endpoints = []
    for line in lines:
        match = RE_ENDPOINT.match(line)
        if not match:
            unparsed(path, line)
        slack = None if match.group(2) == "none" else float(match.group(2))
        endpoints.append((match.group(1), slack, match.group(3) or "-"))
    return endpoints


def read_paths(folder):
    path, lines = read_lines(folder, "paths.rpt")
    paths = []
    current = None
    for line in lines:
        match = RE_ENDPOINT.match(line)
        if match:
            current = {"end": match.group(1), "start": None, "depth": 0,
                       "slack": None, "cells": []}
            paths.append(current)
            continue
        if current is None:
            unparsed(path, line)
        match = RE_STARTPOINT.match(line)
        if match:
            current["start"] = match.group(1)
            continue
        if (RE_HEADER.match(line) or RE_REQUIRED.match(line) or RE_ARRIVAL.match(line)
                or RE_INPUT_DELAY.match(line)):
            continue
        match = RE_STAGE.match(line)
        if match:
            current["cells"].append(match.group(9))
            continue
        match = RE_PORT_STAGE.match(line)
        if match:
            continue
        match = RE_SLACK.match(line)
        if match:
            current["slack"] = float(match.group(1))
            continue
        unparsed(path, line)
    for item in paths:
        if item["start"] is None or item["slack"] is None:
            raise ReportError(f"{path}: path to {item['end']} has no start point or slack")
        # Logic depth counts the cells after the launching register
        cells = item["cells"]
        launch = 1 if cells and REGISTER_CELL.match(cells[0]) else 0
        item["depth"] = len(cells) - launch
    return paths


def read_self_check(folder):
    path, lines = read_lines(folder, "self_check.rpt")
    match = RE_SELF_CHECK.match(lines[0])
    if not match:
        unparsed(path, lines[0])
    for line in lines[1:]:
        if not RE_CHECK_ROW.match(line):
            unparsed(path, line)
    return match.group(1)


def read_log(folder):
    path, lines = read_lines(folder, "synth.log")
    estimate = None
    notes = []
    for line in lines:
        match = RE_ESTIMATE.search(line)
        if match:
            estimate = match.group(4)
        if re.search(r"latch|loop", line, re.IGNORECASE) and "[" in line:
            notes.append(line)
    if estimate is None:
        raise ReportError(f"{path}: no FLOW-040 summary, so the run did not finish")
    return estimate, notes


def read_elapsed(folder):
    return int(read_single(folder, "runtime.rpt", RE_ELAPSED))


# ============================================================================
# Units
# ============================================================================
def unit_of(name):
    """Instance path of a register or pin, with loop indexes folded.

    Ports of the top map to '(top ports)'. Copies in generate loops share one
    unit (g_round[*]), and the inside of a RAM wrapper counts as the wrapper.
    """
    name = name.split("/")[0]
    if "." not in name:
        return "(top ports)"
    parts = re.findall(r"(?:[^.\[]|\[[^\]]*\])+", name)[:-1]
    kept = []
    for part in parts:
        if part.startswith(("g_macros", "g_flops")):
            break
        kept.append(re.sub(r"\[[0-9]+\]", "[*]", part))
    return ".".join(kept)


# ============================================================================
# Summary of one build
# ============================================================================
def summarize(name, folder, out):
    results = read_results(folder)
    worst = read_single(folder, "worst_slack.rpt", RE_WORST)
    area = float(read_single(folder, "area.rpt", RE_AREA))
    (cell_total, cell_area), usage = read_cells(folder)
    memories = read_memories(folder)
    endpoints = read_endpoints(folder)
    paths = read_paths(folder)
    estimate, log_notes = read_log(folder)
    elapsed = read_elapsed(folder)
    self_check = read_self_check(folder)

    if int(results["cells"]) != cell_total:
        raise ReportError(f"{name}: results and cell usage disagree on the cell count")

    macros = {cell: count for cell, (count, _) in usage.items() if MACRO_CELL.match(cell)}
    latches = sum(count for cell, (count, _) in usage.items() if LATCH_CELL.match(cell))
    failing = [item for item in endpoints if item[1] is not None and item[1] < 0]
    worst_slack = results["worst slack"]

    out.append(f"=== {name}")
    out.append(f"runtime            {elapsed} s wall, {results['cpu']:.0f} s cpu, "
               f"{results['peak memory']:.0f} MB peak")
    out.append(f"cells              {cell_total}")
    out.append(f"registers          {int(results['registers'])}")
    out.append(f"area               {area:.1f} um2 (cells {cell_area:.1f})")
    out.append("macros             " + (", ".join(f"{count} {cell}" for cell, count in
                                              sorted(macros.items())) or "none"))
    out.append(f"latches            {latches}")
    largest = max(memories, key=lambda item: item[1]) if memories else ("-", 0)
    out.append(f"flop memories      {len(memories)}, largest {largest[1]} bits ({largest[0]})")
    out.append(f"worst setup slack  {worst} ps (ideal clock, wires by fan-out)")
    out.append(f"total neg. slack   {results['total negative slack']:.0f} ps")
    out.append(f"layout estimate    {estimate}")
    out.append(f"self-check         {self_check}")
    for note in log_notes:
        out.append(f"log                {note}")

    capped = " (listing capped)" if len(failing) == len(endpoints) else ""
    out.append(f"failing endpoints  {len(failing)} of {len(endpoints)} listed{capped}")

    # Failing endpoints by unit, worst first
    by_unit = collections.OrderedDict()
    for end, slack, start in sorted(failing, key=lambda item: item[1]):
        by_unit.setdefault(unit_of(end), []).append((end, slack, start))
    detail = {item["end"]: item for item in paths}
    out.append("worst paths by unit (unit: endpoints, worst slack, start -> end, depth)")
    for unit, items in by_unit.items():
        end, slack, start = items[0]
        depth = detail[end]["depth"] if end in detail else None
        depth_text = f"{depth} cells" if depth is not None else "depth not listed"
        out.append(f"  {unit}: {len(items)}, {slack:.1f} ps, "
                   f"{start.split('/')[0]} -> {end.split('/')[0]}, {depth_text}")
    out.append("")
    return worst_slack


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("builds", nargs="+", help="NAME=FOLDER of each build")
    parser.add_argument("--fail-on-negative-slack", action="store_true")
    parser.add_argument("--output", help="also write the summary to this file")
    args = parser.parse_args()

    out = []
    negative = False
    try:
        for build in args.builds:
            name, _, folder = build.partition("=")
            if not folder:
                raise ReportError(f"{build}: expected NAME=FOLDER")
            worst = summarize(name, folder, out)
            if worst is None:
                raise ReportError(f"{name}: no timed path")
            negative = negative or worst < 0
    except ReportError as error:
        print("\n".join(out))
        print(f"synth_report: {error}", file=sys.stderr)
        return 1

    text = "\n".join(out)
    print(text)
    if args.output:
        with open(args.output, "w", encoding="utf-8") as handle:
            handle.write(text + "\n")
    if negative:
        print("synth_report: setup slack is negative", file=sys.stderr)
        if args.fail_on_negative_slack:
            return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
