#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

CORNERS = ("wc", "bc")
NUMBERS = ["period_ps", "cells", "macros", "area_um2", "signal_nets", "unrouted_nets",
           "setup_violations", "hold_violations", "max_slew_violations", "max_cap_violations"]
NUMBERS += [f"{check}_{kind}_{corner}_ps" for corner in CORNERS for check in ("setup", "hold")
            for kind in ("ws", "tns")]
RESET_KEYS = ["reset_max_slack_ps", "reset_min_slack_ps"]
LATENCY_KEYS = [f"clock_latency_{corner}_ps" for corner in CORNERS]

LINE = re.compile(r"^(\S+) (.+)$")
DRC_VIOLATION = re.compile(r"^\s*violation type:")
ROUTE_VIOLATIONS = re.compile(r"Number of violations = (\d+)")
PEAK_MEMORY = re.compile(r"Peak memory: (\d+)KB")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    values = {}
    ended = False
    for line in path.read_text().splitlines():
        if ended:
            raise ReportError(f"{path}: text after end")
        if line == "end":
            ended = True
            continue
        match = LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse line: {line}")
        key, value = match.groups()
        if key == "unrouted_net":
            continue
        values[key] = value
    if not ended:
        raise ReportError(f"{path}: no end line, the report is cut short")
    for key in ["design"] + NUMBERS + RESET_KEYS + LATENCY_KEYS:
        if key not in values:
            raise ReportError(f"{path}: no {key} line")
    numbers = {}
    for key in NUMBERS:
        try:
            numbers[key] = float(values[key])
        except ValueError:
            raise ReportError(f"{path}: {key} is not a number: {values[key]}") from None
    for key in RESET_KEYS:
        first = values[key].split()[0]
        if first == "none":
            numbers[key] = None
        else:
            try:
                numbers[key] = float(first)
            except ValueError:
                raise ReportError(f"{path}: {key} is not a number: {values[key]}") from None
    for key in LATENCY_KEYS:
        try:
            earliest, latest = (float(value) for value in values[key].split())
        except ValueError:
            raise ReportError(f"{path}: {key} is not two numbers: {values[key]}") from None
        numbers[key] = (earliest, latest)
    numbers["design"] = values["design"]
    return numbers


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
    logged = int(counts[-1])
    if listed != logged:
        raise ReportError(f"{report} lists {listed} violations, {route_log} counts {logged}")
    return logged


def read_peak_memory(logs):
    # Every step of the flow logs the peak resident memory of its process, and the block's peak is
    # the largest of them.
    peaks = []
    for log in sorted(logs.glob("*.log")):
        peaks += [int(kilobytes) for kilobytes in PEAK_MEMORY.findall(log.read_text())]
    if not peaks:
        raise ReportError(f"{logs}: no peak memory in the flow logs")
    return max(peaks) / 1024 / 1024


def verdict(row):
    misses = []
    if row["unrouted_nets"] > 0:
        misses.append("unrouted")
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=pathlib.Path, help="flow WORK_HOME")
    parser.add_argument("variant")
    parser.add_argument("blocks", nargs="+", help="block names, with _NAME_VALUE for parameters")
    args = parser.parse_args()

    header = ("block", "cells", "area_um2", "routed", "drc", "setup_wc", "hold_wc", "setup_bc",
              "hold_bc", "rst_max", "rst_min", "clk_bc_min", "peak_gib", "result")
    rows = []
    failed = False
    for block in args.blocks:
        reports = args.work / "reports" / "asap7" / block / args.variant
        logs = args.work / "logs" / "asap7" / block / args.variant
        try:
            row = read_signoff(reports / "htd_pnr_signoff.rpt")
            if block != row["design"] and not block.startswith(row["design"] + "_"):
                raise ReportError(f"{reports}: report is for {row['design']}")
            row["drc"] = read_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
            row["peak_gib"] = read_peak_memory(logs)
        except ReportError as error:
            print(f"error: {block}: {error}", file=sys.stderr)
            failed = True
            continue
        result = verdict(row)
        failed |= result != "met"

        def slack(value):
            return "-" if value is None else f"{value:.1f}"

        routed = f"{row['signal_nets'] - row['unrouted_nets']:.0f}/{row['signal_nets']:.0f}"
        rows.append((block, f"{row['cells']:.0f}", f"{row['area_um2']:.1f}", routed,
                     f"{row['drc']}", slack(row["setup_ws_wc_ps"]), slack(row["hold_ws_wc_ps"]),
                     slack(row["setup_ws_bc_ps"]), slack(row["hold_ws_bc_ps"]),
                     slack(row["reset_max_slack_ps"]), slack(row["reset_min_slack_ps"]),
                     f"{row['clock_latency_bc_ps'][0]:.2f}", f"{row['peak_gib']:.2f}", result))

    widths = [max(len(str(line[column])) for line in [header] + rows)
              for column in range(len(header))]
    for line in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(line, widths)).rstrip())
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
