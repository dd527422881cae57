#!/usr/bin/env python3
import argparse
import math
import pathlib
import re
import sys

CORNERS = ("wc", "bc")


class ReportError(Exception):
    pass


def read_report(path):
    """Lines of a report written by one of the flow's Tcl scripts, which ends it with an end line."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    lines = path.read_text().splitlines()
    if "end" not in lines:
        raise ReportError(f"{path}: no end line, the report is cut short")
    if lines.index("end") != len(lines) - 1:
        raise ReportError(f"{path}: text after end")
    return lines[:-1]


def number(path, key, value):
    try:
        return float(value)
    except ValueError:
        raise ReportError(f"{path}: {key} is not a number: {value}") from None


# OpenSTA gives a check without a path the slack INF (1e30 s), which reaches a report as 1e+30,
# 1e+42 or inf depending on the unit, so a slack beyond one second stands for no path.
NO_PATH_SLACK_PS = 1e12


def slack_number(path, key, value):
    result = number(path, key, value)
    if not math.isfinite(result) or abs(result) >= NO_PATH_SLACK_PS:
        raise ReportError(f"{path}: {key} is {value}, the slack of a check with no path")
    return result


# CHECK_SETUP SECTION
CHECK_SETUP_BEGIN = "check_setup begin"
CHECK_SETUP_END = re.compile(r"^check_setup end (clean|failed)$")


def split_check_setup(path, lines):
    """The other lines of a report and the problems listed in its check_setup section."""
    begins = [index for index, line in enumerate(lines) if line == CHECK_SETUP_BEGIN]
    ends = [index for index, line in enumerate(lines) if CHECK_SETUP_END.match(line)]
    if not begins and not ends:
        raise ReportError(f"{path}: no check_setup section")
    if len(begins) != 1 or len(ends) != 1 or ends[0] < begins[0]:
        raise ReportError(f"{path}: the check_setup section has no single begin and end line")
    begin, end = begins[0], ends[0]
    problems = lines[begin + 1:end]
    if CHECK_SETUP_END.match(lines[end])[1] != "clean" and not problems:
        problems = ["check_setup failed without a message"]
    return lines[:begin] + lines[end + 1:], problems


def print_table(header, rows):
    widths = [max(len(str(line[column])) for line in [header] + rows)
              for column in range(len(header))]
    for line in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(line, widths)).rstrip())


def slack(value):
    return "-" if value is None else f"{value:.1f}"


# SYNTHESIS
FLOP = re.compile(r"^(DFF|SDF)")
LATCH = re.compile(r"^(DHL|DLL)")
MACRO = re.compile(r"^fake")
STAT_CELLS = re.compile(r"^\s*(\d+)\s+(?:[\d.E+-]+\s+)?cells\s*$")
STAT_TYPE = re.compile(r"^\s*(\d+)\s+(?:[\d.E+-]+\s+)?(\S+)\s*$")
SYNTH_NUMBERS = ("corner", "period_ps", "instances", "macros", "flops", "latches",
                 "reset_data_endpoints", "worst_setup_slack_ps", "tns_ps", "failing_endpoints")
SYNTH_NUMBER = re.compile(rf"^({'|'.join(SYNTH_NUMBERS)}) (\S+)$")
SYNTH_PATH = re.compile(
    r"^(path \d+|unit \S+) slack (\S+) arrival (\S+) levels (\d+) from (\S+) to (\S+)$")
SYNTH_NO_PATH = re.compile(r"^unit (\S+) none$")
SYNTH_BLOCK = re.compile(r"^block (\S+) flops (\d+) macros (\d+)$")


def read_stat(path):
    """Cell total and per-type counts of the top module from a Yosys stat report."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    total = None
    types = {}
    in_types = False
    for line in path.read_text().splitlines():
        match = STAT_CELLS.match(line)
        if match:
            if total is not None:
                raise ReportError(f"{path}: more than one cell total")
            total = int(match.group(1))
            in_types = True
            continue
        if in_types:
            if not line.strip():
                if types:
                    in_types = False
                continue
            match = STAT_TYPE.match(line)
            if not match:
                raise ReportError(f"{path}: cannot parse cell line: {line.strip()}")
            types[match.group(2)] = int(match.group(1))
    if total is None or not types:
        raise ReportError(f"{path}: no cell section")
    if sum(types.values()) != total:
        raise ReportError(f"{path}: cell types add up to {sum(types.values())}, not {total}")
    return total, types


def read_synth_sta(path):
    numbers = {}
    paths = []
    blocks = []
    lines, problems = split_check_setup(path, read_report(path))
    for line in lines:
        if match := SYNTH_NUMBER.match(line):
            numbers[match[1]] = match[2]
        elif match := SYNTH_PATH.match(line):
            label, value, arrival, levels, start, end = match.groups()
            path_slack = slack_number(path, f"{label} slack", value)
            paths.append((label, path_slack, float(arrival), int(levels), start, end))
        elif match := SYNTH_BLOCK.match(line):
            blocks.append((match[1], int(match[2]), int(match[3])))
        elif match := SYNTH_NO_PATH.match(line):
            raise ReportError(f"{path}: no timed path ends in unit {match[1]}")
        else:
            raise ReportError(f"{path}: cannot parse line: {line}")
    for key in SYNTH_NUMBERS:
        if key not in numbers:
            raise ReportError(f"{path}: no {key} line")
    if numbers["corner"] != "WC":
        raise ReportError(f"{path}: corner is {numbers['corner']}, not WC")
    if not any(label.startswith("path") for label, *_ in paths):
        raise ReportError(f"{path}: no path lines")
    if not blocks:
        raise ReportError(f"{path}: no block lines")
    slack_number(path, "worst_setup_slack_ps", numbers["worst_setup_slack_ps"])
    return numbers, paths, blocks, problems


def synth(args):
    reports = args.work / "reports" / "asap7" / "htd_turbo_decoder" / args.variant
    cells, types = read_stat(reports / "synth_stat.txt")
    numbers, paths, blocks, problems = read_synth_sta(reports / "htd_sta_wc.rpt")

    flops = sum(count for name, count in types.items() if FLOP.match(name))
    latches = sum(count for name, count in types.items() if LATCH.match(name))
    macros = sum(count for name, count in types.items() if MACRO.match(name))
    for key, value in (("flops", flops), ("macros", macros), ("latches", latches)):
        if int(numbers[key]) != value:
            raise ReportError(f"{key} differ between synthesis ({value}) and timing "
                              f"({numbers[key]})")

    worst = float(numbers["worst_setup_slack_ps"])
    print(f"variant             {args.variant}")
    print(f"cells               {cells}")
    print(f"flops               {flops}")
    print(f"latches             {latches}")
    print(f"macros              {macros}")
    for name in sorted(name for name in types if MACRO.match(name)):
        print(f"  {name:<19} {types[name]}")
    print(f"check_setup         {'failed' if problems else 'clean'}")
    for problem in problems:
        print(f"  {problem}")
    print(f"period_ps           {float(numbers['period_ps']):.0f}")
    print(f"worst_setup_slack   {worst:.1f} ps (WC, data pins)")
    print(f"reset_data_ends     {numbers['reset_data_endpoints']} (data pins reached from the reset synchronizer)")
    print(f"tns                 {float(numbers['tns_ps']):.1f} ps")
    print(f"failing_endpoints   {numbers['failing_endpoints']}")
    print("critical paths (slack, arrival, levels, start, end):")
    for label, path_slack, arrival, levels, start, end in paths:
        if label.startswith("path") and int(label.split()[1]) <= args.paths:
            print(f"  {path_slack:9.1f} {arrival:8.1f} {levels:4d}  {start} -> {end}")
    print("worst path per unit:")
    for label, path_slack, arrival, levels, start, end in paths:
        if label.startswith("unit"):
            print(f"  {label.split()[1]:<16}{path_slack:9.1f} {arrival:8.1f} {levels:4d}  {start} -> {end}")
    print("flops and macros per block:")
    for name, block_flops, block_macros in blocks:
        print(f"  {name:<40}{block_flops:8d} {block_macros:4d}")
    return 0 if worst >= 0 and not problems else 2


# BLOCK LAYOUTS
BLOCK_NUMBERS = ["period_ps", "cells", "macros", "area_um2", "unrouted_nets", "open_nets",
                 "setup_violations", "hold_violations", "max_slew_violations",
                 "max_cap_violations"]
BLOCK_NUMBERS += [f"{check}_tns_{corner}_ps" for corner in CORNERS for check in ("setup", "hold")]
BLOCK_SLACKS = [f"{check}_ws_{corner}_ps" for corner in CORNERS for check in ("setup", "hold")]
RESET_KEYS = ["reset_max_slack_ps", "reset_min_slack_ps"]
LATENCY_KEYS = [f"clock_latency_{corner}_ps" for corner in CORNERS]
LINE = re.compile(r"^(\S+) (.+)$")
DRC_VIOLATION = re.compile(r"^\s*violation type:")
ROUTE_VIOLATIONS = re.compile(r"Number of violations = (\d+)")
PEAK_MEMORY = re.compile(r"Peak memory: (\d+)KB")


def read_signoff(path):
    values = {}
    lines, problems = split_check_setup(path, read_report(path))
    for line in lines:
        match = LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse line: {line}")
        if match[1] not in ("unrouted_net", "open_net"):
            values[match[1]] = match[2]
    for key in ["design"] + BLOCK_NUMBERS + BLOCK_SLACKS + RESET_KEYS + LATENCY_KEYS:
        if key not in values:
            raise ReportError(f"{path}: no {key} line")
    row = {key: number(path, key, values[key]) for key in BLOCK_NUMBERS}
    row.update({key: slack_number(path, key, values[key]) for key in BLOCK_SLACKS})
    for key in RESET_KEYS:
        first = values[key].split()[0]
        row[key] = None if first == "none" else slack_number(path, key, first)
    for key in LATENCY_KEYS:
        latencies = values[key].split()
        if len(latencies) != 2:
            raise ReportError(f"{path}: {key} is not two numbers: {values[key]}")
        row[key] = [number(path, key, value) for value in latencies]
    row["design"] = values["design"]
    row["check_setup"] = problems
    return row


def check_fresh(report, results):
    # A sign-off report older than the final layout belongs to an earlier run of the flow.
    if not report.is_file():
        raise ReportError(f"missing report {report}")
    for name in ("6_final.odb", "6_final.spef"):
        layout = results / name
        if not layout.is_file():
            raise ReportError(f"missing layout {layout}")
        if report.stat().st_mtime_ns < layout.stat().st_mtime_ns:
            raise ReportError(f"{report} is older than {layout}. Run the sign-off again.")


def read_drc(report, route_log):
    # The router writes its violation list to the report and the count of its last pass to the
    # log, and both must agree.
    if not report.is_file():
        raise ReportError(f"missing report {report}")
    if not route_log.is_file():
        raise ReportError(f"missing log {route_log}")
    listed = sum(1 for line in report.read_text().splitlines() if DRC_VIOLATION.match(line))
    counts = ROUTE_VIOLATIONS.findall(route_log.read_text())
    if not counts:
        raise ReportError(f"{route_log}: no violation count from the detailed router")
    if listed != int(counts[-1]):
        raise ReportError(f"{report} lists {listed} violations, {route_log} counts {counts[-1]}")
    return listed


def read_peak_memory(logs):
    # Every step of the flow logs the peak resident memory of its process, and the block's peak is
    # the largest of them.
    peaks = [int(kilobytes) for log in sorted(logs.glob("*.log"))
             for kilobytes in PEAK_MEMORY.findall(log.read_text())]
    if not peaks:
        raise ReportError(f"{logs}: no peak memory in the flow logs")
    return max(peaks) / 1024 / 1024


def block_verdict(row):
    misses = []
    if row["check_setup"]:
        misses.append("check_setup")
    if row["unrouted_nets"] > 0:
        misses.append("unrouted")
    if row["open_nets"] > 0:
        misses.append("open")
    if row["drc"] > 0:
        misses.append("drc")
    for key in RESET_KEYS:
        if row[key] is not None and row[key] < 0:
            misses.append(key.replace("_slack_ps", ""))
    if row["max_slew_violations"] > 0:
        misses.append("max_slew")
    if row["max_cap_violations"] > 0:
        misses.append("max_cap")
    for corner in CORNERS:
        if row[f"setup_ws_{corner}_ps"] < 0:
            misses.append(f"setup_{corner}")
        if row[f"hold_ws_{corner}_ps"] < 0:
            misses.append(f"hold_{corner}")
    return "met" if not misses else "missed " + ",".join(misses)


def blocks(args):
    header = ("block", "cells", "area_um2", "unrouted", "open", "drc", "setup_wc", "hold_wc",
              "setup_bc", "hold_bc", "rst_max", "rst_min", "clk_bc_min", "peak_gib", "result")
    rows = []
    failed = False
    for block in args.blocks:
        reports = args.work / "reports" / "asap7" / block / args.variant
        results = args.work / "results" / "asap7" / block / args.variant
        logs = args.work / "logs" / "asap7" / block / args.variant
        try:
            check_fresh(reports / "htd_pnr_signoff.rpt", results)
            row = read_signoff(reports / "htd_pnr_signoff.rpt")
            if block != row["design"] and not block.startswith(row["design"] + "_"):
                raise ReportError(f"{reports}: report is for {row['design']}")
            row["drc"] = read_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
            row["peak_gib"] = read_peak_memory(logs)
        except ReportError as error:
            print(f"error: {block}: {error}", file=sys.stderr)
            failed = True
            continue
        for problem in row["check_setup"]:
            print(f"error: {block}: check_setup: {problem}", file=sys.stderr)
        result = block_verdict(row)
        failed |= result != "met"
        rows.append((block, f"{row['cells']:.0f}", f"{row['area_um2']:.1f}",
                     f"{row['unrouted_nets']:.0f}", f"{row['open_nets']:.0f}", f"{row['drc']}",
                     slack(row["setup_ws_wc_ps"]), slack(row["hold_ws_wc_ps"]),
                     slack(row["setup_ws_bc_ps"]), slack(row["hold_ws_bc_ps"]),
                     slack(row["reset_max_slack_ps"]), slack(row["reset_min_slack_ps"]),
                     f"{row['clock_latency_bc_ps'][0]:.2f}", f"{row['peak_gib']:.2f}", result))
    print_table(header, rows)
    return 1 if failed else 0


# ASSEMBLED TOP
ASSEMBLED_CHECKS = [f"{check}_{corner}_ps" for corner in CORNERS
                    for check in ("setup", "hold", "recovery", "removal")]
ASSEMBLED_LINE = re.compile(r"^(design|period_ps|check_setup) (\S+)$")
INSTANCE_LINE = re.compile(r"^instance (\S+) (\S+)$")
SLACK_LINE = re.compile(rf"^({'|'.join(ASSEMBLED_CHECKS)}) (?:(none)|(\S+) (\S+) (\S+))$")


def assembled(args):
    values = {}
    instances = []
    checks = {}
    for line in read_report(args.report):
        if match := ASSEMBLED_LINE.match(line):
            values[match[1]] = match[2]
        elif match := INSTANCE_LINE.match(line):
            instances.append(match.groups())
        elif match := SLACK_LINE.match(line):
            key, none, value, start, end = match.groups()
            checks[key] = None if none else (slack_number(args.report, key, value), start, end)
        else:
            raise ReportError(f"{args.report}: cannot parse line: {line}")
    for key in ["design", "period_ps", "check_setup"] + ASSEMBLED_CHECKS:
        if key not in values and key not in checks:
            raise ReportError(f"{args.report}: no {key} line")
    if not instances:
        raise ReportError(f"{args.report}: no instance lines")

    print(f"design       {values['design']}")
    print(f"period_ps    {values['period_ps']}")
    print(f"check_setup  {values['check_setup']}")
    print_table(("instance", "layout"), instances)
    print()
    print_table(("check", "slack_ps", "from", "to"),
                [(key, *(("none", "-", "-") if checks[key] is None
                         else (slack(checks[key][0]), *checks[key][1:])))
                 for key in ASSEMBLED_CHECKS])
    misses = [key for key in ASSEMBLED_CHECKS if checks[key] is None or checks[key][0] < 0]
    if values["check_setup"] != "clean":
        misses.insert(0, "check_setup")
    print("result " + ("met" if not misses else "missed " + ",".join(misses)))
    return 1 if misses else 0


def main():
    parser = argparse.ArgumentParser(description="Reads the synthesis, block layout and "
                                                 "assembled top reports and gives the verdict.")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("synth", help="cell counts and slow-corner setup slack")
    command.add_argument("work", type=pathlib.Path, help="flow work folder (build/syn)")
    command.add_argument("variant", help="flow variant, for example s16_w32_l6")
    command.add_argument("--paths", type=int, default=10, help="critical paths to print")
    command.set_defaults(run=synth)
    command = commands.add_parser("blocks", help="sign-off of each block layout")
    command.add_argument("work", type=pathlib.Path, help="flow work folder (build/syn)")
    command.add_argument("variant", help="flow variant, for example s4_w32_l6")
    command.add_argument("blocks", nargs="+", help="block names, with _NAME_VALUE for parameters")
    command.set_defaults(run=blocks)
    command = commands.add_parser("assembled", help="timing of the top linked from its layouts")
    command.add_argument("report", type=pathlib.Path, help="htd_pnr_interfaces.rpt")
    command.set_defaults(run=assembled)
    args = parser.parse_args()
    try:
        return args.run(args)
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
