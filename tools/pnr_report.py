#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : summary of laypnr layout reports by block
# ============================================================================
"""Read the layout reports of one or more blocks and print one line each.

A block passes when every net is routed, check_wiring finds no fault in
the wiring, the router reports no DRC violation, no setup or hold slack is
negative or marked VIOLATED at either corner, the clocks are those of the
SDC with their periods, no endpoint is unconstrained and eqcheck proved the
routed netlist equal to the RTL (exit 0). A missing report or section, or a
line that does not parse, fails the block.
The script exits with status 1 when any block fails.
"""

import argparse
import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
PATH_COUNT = 3

# ============================================================================
# Report formats
# ============================================================================
RE_SECTION = re.compile(r"^section (.+)$")
RE_GROUP = re.compile(r"^(max_delay/setup|min_delay/hold) group (\S+)$")
RE_END_HEADER = re.compile(r"^ +Required +Actual$|^Endpoint +Delay +Delay +Slack$")
RE_RULE = re.compile(r"^-+$")
RE_END_ROW = re.compile(r"^(\S+) \(([^)]+)\) +(-?[0-9.]+) +(-?[0-9.]+) +(-?[0-9.]+) "
                        r"\((VIOLATED|MET)\)$")
RE_NO_PATHS = re.compile(r"^No paths found\.$")
RE_START = re.compile(r"^Startpoint: (\S+) \((.+)\)$")
RE_END = re.compile(r"^Endpoint: (\S+) \((.+)\)$")
RE_PATH_INFO = re.compile(r"^(Path Group|Path Type|Corner|Scene): \S+$")
RE_PATH_HEADER = re.compile(r"^ +Delay +Time +Description$")
RE_PATH_ROW = re.compile(r"^ *(-?[0-9.]+)? +(-?[0-9.]+) [v^ ] \S.*$")
RE_PATH_SLACK = re.compile(r"^ +(-?[0-9.]+) +slack \((VIOLATED|MET)\)$")
RE_UNROUTED_NET = re.compile(r"^unrouted net (\S+)$")
RE_ROUTING = re.compile(r"^(signal_nets|unrouted_nets|design_is_routed) ([0-9]+)$")
RE_CLOCK_HEADER = re.compile(r"^Clock +Period +Waveform$")
RE_CLOCK_ROW = re.compile(r"^(\S+) +(-?[0-9.]+) +(-?[0-9.]+) +(-?[0-9.]+)$")
RE_UNCONSTRAINED_COUNT = re.compile(r"^Warning: There (?:is|are) ([0-9]+) "
                                    r"unconstrained endpoints?\.$")
RE_UNCONSTRAINED_PIN = re.compile(r"^  (\S+)$")
RE_CHECK_SETUP = re.compile(r"^check_setup_clean ([01])$")
RE_UNCONSTRAINED_ROW = re.compile(r"^(\S+) \(([^)]+)\) +INF +(-?[0-9.]+) +INF \(MET\)$")
RE_SDC_SET = re.compile(r"^\s*set\s+(\w+)\s+(-?[0-9.]+)\s*$")
RE_SDC_CLOCK = re.compile(r"^\s*create_clock\s+(.*)$")
RE_WIRING = re.compile(r"^wiring_faults ([0-9]+)$")
RE_ELAPSED = re.compile(r"^elapsed_s ([0-9]+)$")
RE_RESULT = re.compile(r"^(cells|registers|area) ([0-9.]+)$")
RE_EQ_EXIT = re.compile(r"^eqcheck_exit ([0-9]+|none)\b.*$")
RE_EQ_RESET = re.compile(r"^eqcheck_reset (\S+)$")
RE_EQ_X = re.compile(r"^eqcheck_x any$")
RE_EQ_UNSET = re.compile(r"^eqcheck_unset (\S+)$")
RE_EQ_BOX = re.compile(r"^eqcheck_box (\S+)$")
RE_EQ_HINTS = re.compile(r"^eqcheck_hints (\S+)$")
RE_DRC_VIOLATION = re.compile(r"^violation type: (.+)$")
RE_DRC_DETAIL = re.compile(r"^\s+srcs:( \S+)*$"
                           r"|^\s+bbox = \( ?-?[0-9.]+, -?[0-9.]+ ?\) - \( ?-?[0-9.]+, -?[0-9.]+ ?\) "
                           r"on Layer \S+$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8") as handle:
        return handle.read().splitlines()


def is_tool_banner(line):
    return line.startswith("generated-by: ") or line.startswith("wrote ")


def is_end_filler(line):
    """A blank, group, header, rule or banner line of a -format end report."""
    return (not line.strip() or RE_GROUP.match(line) or RE_END_HEADER.match(line)
            or RE_RULE.match(line) or RE_NO_PATHS.match(line) or is_tool_banner(line))


# ============================================================================
# Corner checks
# ============================================================================
def parse_end_section(name, lines):
    """Endpoint rows of a -format end report: list of (endpoint, slack, violated)."""
    rows = []
    for line in lines:
        if is_end_filler(line):
            continue
        match = RE_END_ROW.match(line)
        if not match:
            raise ReportError(f"section {name}: unparsed line: {line!r}")
        rows.append((match.group(1), float(match.group(5)), match.group(6) == "VIOLATED"))
    return rows


def parse_path_section(name, lines):
    """Full paths: list of (startpoint, endpoint, slack, violated)."""
    paths = []
    start = end = None
    for line in lines:
        if (not line.strip() or RE_RULE.match(line) or RE_PATH_INFO.match(line)
                or RE_PATH_HEADER.match(line) or RE_NO_PATHS.match(line)
                or is_tool_banner(line)):
            continue
        match = RE_START.match(line)
        if match:
            start = match.group(1)
            continue
        match = RE_END.match(line)
        if match:
            end = match.group(1)
            continue
        match = RE_PATH_SLACK.match(line)
        if match:
            if start is None or end is None:
                raise ReportError(f"section {name}: slack without start or end point")
            paths.append((start, end, float(match.group(1)), match.group(2) == "VIOLATED"))
            start = end = None
            continue
        if RE_PATH_ROW.match(line):
            continue
        raise ReportError(f"section {name}: unparsed line: {line!r}")
    return paths


# ============================================================================
# Clocks and unconstrained endpoints
# ============================================================================
def read_sdc_clocks(path):
    """Clocks that the SDC creates: {name: period}."""
    values = {}
    clocks = {}
    for line in read_lines(path):
        match = RE_SDC_SET.match(line)
        if match:
            values[match.group(1)] = float(match.group(2))
            continue
        match = RE_SDC_CLOCK.match(line)
        if not match:
            continue
        words = match.group(1).split()
        if (line.rstrip().endswith("\\") or "-name" not in words[:-1]
                or "-period" not in words[:-1]):
            raise ReportError(f"{path}: create_clock without -name and -period on one line")
        name = words[words.index("-name") + 1]
        period = words[words.index("-period") + 1]
        if period.startswith("$"):
            if period[1:] not in values:
                raise ReportError(f"{path}: no numeric set of {period[1:]} before create_clock")
            clocks[name] = values[period[1:]]
        else:
            clocks[name] = float(period)
    if not clocks:
        raise ReportError(f"{path}: no create_clock")
    return clocks


def parse_clock_section(name, lines):
    """Clocks of report_clock_properties: {name: period}."""
    clocks = {}
    for line in lines:
        if (not line.strip() or RE_CLOCK_HEADER.match(line) or RE_RULE.match(line)
                or is_tool_banner(line)):
            continue
        match = RE_CLOCK_ROW.match(line)
        if not match or match.group(1) in clocks:
            raise ReportError(f"section {name}: unparsed line: {line!r}")
        clocks[match.group(1)] = float(match.group(2))
    if not clocks:
        raise ReportError(f"section {name}: no clock")
    return clocks


def parse_check_setup(name, lines):
    """Count of the endpoints that check_setup finds unconstrained."""
    count = None
    pins = 0
    clean = None
    for line in lines:
        if not line.strip() or is_tool_banner(line):
            continue
        match = RE_UNCONSTRAINED_COUNT.match(line)
        if match and count is None:
            count = int(match.group(1))
            continue
        match = RE_CHECK_SETUP.match(line)
        if match and clean is None:
            clean = match.group(1) == "1"
            continue
        if count is not None and clean is None and RE_UNCONSTRAINED_PIN.match(line):
            pins += 1
            continue
        raise ReportError(f"section {name}: unparsed line: {line!r}")
    if clean is None:
        raise ReportError(f"section {name}: no check_setup_clean line")
    if count is None and not clean:
        raise ReportError(f"section {name}: check_setup failed without a count")
    if count is not None and (clean or pins != count):
        raise ReportError(f"section {name}: {count} unconstrained endpoints, "
                          f"{pins} listed, check_setup_clean {int(clean)}")
    return count or 0


def parse_unconstrained_section(name, lines):
    """Endpoints of the unconstrained path group."""
    endpoints = []
    for line in lines:
        if is_end_filler(line):
            continue
        match = RE_UNCONSTRAINED_ROW.match(line)
        if not match:
            raise ReportError(f"section {name}: unparsed line: {line!r}")
        endpoints.append(match.group(1))
    return endpoints


def read_corner_checks(path):
    sections = {}
    current = None
    for line in read_lines(path):
        match = RE_SECTION.match(line)
        if match:
            current = match.group(1)
            if current in sections:
                raise ReportError(f"{path}: section {current} twice")
            sections[current] = []
            continue
        if current is None:
            if line.strip() and not is_tool_banner(line):
                raise ReportError(f"{path}: unparsed line before any section: {line!r}")
            continue
        sections[current].append(line)

    if "end" not in sections:
        raise ReportError(f"{path}: no end section, the report was cut short")

    timing = {}
    for corner in CORNERS:
        for check in CHECKS:
            names = [f"{check} {corner} {part}" for part in ("worst", "failing", "paths")]
            for name in names:
                if name not in sections:
                    raise ReportError(f"{path}: missing section {name}")
            worst = parse_end_section(names[0], sections[names[0]])
            failing = parse_end_section(names[1], sections[names[1]])
            paths = parse_path_section(names[2], sections[names[2]])
            if not worst:
                raise ReportError(f"{path}: section {names[0]} has no endpoint")
            wns = min(slack for _, slack, _ in worst)
            tns = sum(slack for _, slack, _ in failing)
            if wns < 0 and not failing:
                raise ReportError(f"{path}: {check} {corner} worst slack is negative "
                                  f"but no endpoint is listed as failing")

            # Slack is printed to two decimals, so a miss under 0.005 ps shows
            # as -0.00 and only its tag tells
            violated = ({end for end, _, tagged in worst + failing if tagged}
                        | {end for _, end, _, tagged in paths if tagged})
            timing[(check, corner)] = {
                "wns": wns,
                "tns": tns,
                "failing": len(failing),
                "violated": len(violated),
                "paths": [p for p in paths if p[2] < 0 or p[3]][:PATH_COUNT],
            }

    for name in ["clocks", "unconstrained"] + [f"unconstrained {check} {corner}"
                                               for corner in CORNERS for check in CHECKS]:
        if name not in sections:
            raise ReportError(f"{path}: missing section {name}")
    constraints = {
        "clocks": parse_clock_section("clocks", sections["clocks"]),
        "check_setup": parse_check_setup("unconstrained", sections["unconstrained"]),
    }
    for corner in CORNERS:
        for check in CHECKS:
            name = f"unconstrained {check} {corner}"
            constraints[(check, corner)] = len(parse_unconstrained_section(name, sections[name]))

    routing = {}
    unrouted_names = []
    if "routing" not in sections:
        raise ReportError(f"{path}: missing section routing")
    for line in sections["routing"]:
        match = RE_ROUTING.match(line)
        if match:
            routing[match.group(1)] = int(match.group(2))
            continue
        match = RE_UNROUTED_NET.match(line)
        if match:
            unrouted_names.append(match.group(1))
            continue
        if line.strip() and not is_tool_banner(line):
            raise ReportError(f"section routing: unparsed line: {line!r}")
    for key in ("signal_nets", "unrouted_nets", "design_is_routed"):
        if key not in routing:
            raise ReportError(f"{path}: section routing has no {key}")
    return timing, constraints, routing


# ============================================================================
# Router DRC report
# ============================================================================
def count_drc(path):
    count = 0
    for line in read_lines(path):
        if RE_DRC_VIOLATION.match(line):
            count += 1
        elif line.strip() and not RE_DRC_DETAIL.match(line):
            raise ReportError(f"{path}: unparsed line: {line!r}")
    return count


# ============================================================================
# Wiring check
# ============================================================================
def read_wiring(path):
    faults = None
    for line in read_lines(path):
        match = RE_WIRING.match(line)
        if match and faults is None:
            faults = int(match.group(1))
        elif line.strip() and not is_tool_banner(line):
            raise ReportError(f"{path}: unparsed line: {line!r}")
    if faults is None:
        raise ReportError(f"{path}: no wiring_faults line")
    return faults


# ============================================================================
# Block summary
# ============================================================================
def read_key_values(path, pattern):
    values = {}
    for line in read_lines(path):
        if not line.strip() or line.startswith("#"):
            continue
        match = pattern.match(line)
        if match:
            values[match.group(1)] = match.group(2)
    return values


def block_folders(folder):
    reports = glob.glob(os.path.join(folder, "flow", "reports", "asap7", "*", "base"))
    if len(reports) != 1:
        raise ReportError(f"{folder}: expected one layout, found {len(reports)}")
    top = os.path.basename(os.path.dirname(reports[0]))
    logs = os.path.join(folder, "flow", "logs", "asap7", top, "base")
    return top, reports[0], logs


def summarize(name, folder, sdc_clocks):
    failures = []
    top, reports, logs = block_folders(folder)

    synth = read_key_values(os.path.join(folder, "synth", "results.rpt"), RE_RESULT)
    for key in ("cells", "area"):
        if key not in synth:
            raise ReportError(f"{folder}/synth/results.rpt: no {key} line")
    flow_rpt = os.path.join(folder, "flow.rpt")
    runtime = None
    for line in read_lines(flow_rpt):
        match = RE_ELAPSED.match(line)
        if match:
            runtime = int(match.group(1))
        elif line.strip():
            raise ReportError(f"{flow_rpt}: unparsed line: {line!r}")
    if runtime is None:
        raise ReportError(f"{flow_rpt}: no elapsed_s line")

    metrics_path = os.path.join(logs, "6_report.json")
    if not os.path.isfile(metrics_path):
        raise ReportError(f"missing report {metrics_path}")
    with open(metrics_path, encoding="utf-8") as handle:
        metrics = json.load(handle)
    for key in ("finish__design__instance__count__stdcell",
                "finish__design__instance__area",
                "finish__design__instance__count__macros"):
        if key not in metrics:
            raise ReportError(f"{metrics_path}: no {key}")

    timing, constraints, routing = read_corner_checks(os.path.join(reports,
                                                                   "6_corner_checks.rpt"))

    wiring = read_wiring(os.path.join(reports, "6_wiring.rpt"))

    # The router's count and its report must agree
    drc = count_drc(os.path.join(reports, "5_route_drc.rpt"))
    route_path = os.path.join(logs, "5_2_route.json")
    if not os.path.isfile(route_path):
        raise ReportError(f"missing report {route_path}")
    with open(route_path, encoding="utf-8") as handle:
        route_metrics = json.load(handle)
    if "detailedroute__route__drc_errors" not in route_metrics:
        raise ReportError(f"{route_path}: no detailedroute__route__drc_errors")
    if route_metrics["detailedroute__route__drc_errors"] != drc:
        raise ReportError(f"{route_path}: {route_metrics['detailedroute__route__drc_errors']} "
                          f"DRC violations, but {drc} in 5_route_drc.rpt")

    # Only exit 0 of the equivalence checker is a proof
    eq_path = os.path.join(folder, "eq", "result.rpt")
    eq_exit = None
    eq_reset = None
    eq_x_any = False
    eq_unset = None
    eq_boxes = []
    eq_hints = None
    for line in read_lines(eq_path):
        match = RE_EQ_EXIT.match(line)
        reset_match = RE_EQ_RESET.match(line)
        if match:
            eq_exit = match.group(1)
        elif reset_match:
            eq_reset = reset_match.group(1)
        elif RE_EQ_X.match(line):
            eq_x_any = True
        elif RE_EQ_UNSET.match(line):
            eq_unset = RE_EQ_UNSET.match(line).group(1)
        elif RE_EQ_BOX.match(line):
            eq_boxes.append(RE_EQ_BOX.match(line).group(1))
        elif RE_EQ_HINTS.match(line):
            eq_hints = RE_EQ_HINTS.match(line).group(1)
        elif line.strip() and not RE_ELAPSED.match(line):
            raise ReportError(f"{eq_path}: unparsed line: {line!r}")
    if eq_exit is None:
        raise ReportError(f"{eq_path}: no eqcheck_exit line")
    if eq_exit != "0":
        failures.append("equivalence")

    for (check, corner), values in timing.items():
        if values["wns"] < 0 or values["violated"]:
            failures.append(f"{check} {corner}")
    # Periods as the report prints them, to two decimals
    clocks = constraints["clocks"]
    clock_faults = [clock for clock in sorted(set(clocks) | set(sdc_clocks))
                    if clock not in clocks or clock not in sdc_clocks
                    or f"{clocks[clock]:.2f}" != f"{sdc_clocks[clock]:.2f}"]
    if clock_faults:
        failures.append("clock")
    unconstrained = [constraints["check_setup"]] + [constraints[(check, corner)]
                                                    for corner in CORNERS for check in CHECKS]
    if any(unconstrained):
        failures.append("unconstrained")
    if drc:
        failures.append("drc")
    if routing["unrouted_nets"] or routing["design_is_routed"] != 1:
        failures.append("unrouted")
    if wiring:
        failures.append("wiring")

    fields = [
        name,
        top,
        f"cells {metrics['finish__design__instance__count__stdcell']}",
        f"macros {metrics['finish__design__instance__count__macros']}",
        f"area {metrics['finish__design__instance__area']:.0f}um2",
        f"synth_cells {synth['cells']}",
    ]
    for corner in CORNERS:
        setup = timing[("setup", corner)]
        hold = timing[("hold", corner)]
        fields.append(f"{corner} setup {setup['wns']:.1f}/{setup['tns']:.1f}"
                      f" hold {hold['wns']:.1f}/{hold['tns']:.1f}")
    fields.append("clock " + " ".join(f"{clock} {period:.2f}ps"
                                      for clock, period in sorted(clocks.items())))
    fields.append(f"unconstrained {constraints['check_setup']}"
                  + "".join(f" {corner} {constraints[('setup', corner)]}"
                            f"/{constraints[('hold', corner)]}" for corner in CORNERS))
    fields += [f"drc {drc}", f"unrouted {routing['unrouted_nets']}", f"wiring {wiring}",
               f"equivalence exit {eq_exit}"
               + (f" after reset {eq_reset}" if eq_reset else "")
               + (" x as any value" if eq_x_any else "")
               + (f" unset registers {eq_unset}" if eq_unset else "")
               + (f" blocks at pins {'/'.join(sorted(set(eq_boxes)))}" if eq_boxes else "")
               + (f" hints {eq_hints}" if eq_hints else ""),
               f"runtime {runtime}s"]
    verdict = "PASS" if not failures else "FAIL " + ",".join(failures)
    line = "  ".join(fields) + "  " + verdict

    details = []
    for clock in clock_faults:
        layout = f"{clocks[clock]:.2f}ps" if clock in clocks else "none"
        sdc = f"{sdc_clocks[clock]:.2f}ps" if clock in sdc_clocks else "none"
        details.append(f"    {name} clock {clock} period {layout}, in the SDC {sdc}")
    for (check, corner), values in timing.items():
        for start, end, slack, tagged in values["paths"]:
            details.append(f"    {name} {check} {corner} slack {slack:.1f}"
                           f"{' (VIOLATED)' if tagged else ''} from {start} to {end}")
    return line, details, not failures


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("blocks", nargs="+", help="NAME=FOLDER for each block")
    parser.add_argument("--sdc", required=True, help="SDC whose clocks every block must have")
    parser.add_argument("--output", required=True, help="summary file to write")
    args = parser.parse_args()

    lines = []
    passed = True
    try:
        sdc_clocks = read_sdc_clocks(args.sdc)
    except (ReportError, OSError, ValueError) as error:
        lines.append(f"sdc  FAIL report: {error}")
        sdc_clocks = None
        passed = False
    for block in args.blocks:
        if "=" not in block:
            parser.error(f"expected NAME=FOLDER, got {block}")
        name, folder = block.split("=", 1)
        if sdc_clocks is None:
            line, details, ok = f"{name}  FAIL report: no clocks from the SDC", [], False
        else:
            try:
                line, details, ok = summarize(name, folder, sdc_clocks)
            except (ReportError, OSError, ValueError, KeyError) as error:
                line, details, ok = f"{name}  FAIL report: {error}", [], False
        lines.append(line)
        lines += details
        passed = passed and ok

    text = "\n".join(lines) + "\n"
    os.makedirs(os.path.dirname(os.path.abspath(args.output)), exist_ok=True)
    with open(args.output, "w", encoding="utf-8") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
