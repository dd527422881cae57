#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

FLOP = re.compile(r"^(DFF|SDF)")
LATCH = re.compile(r"^(DHL|DLL)")
MACRO = re.compile(r"^fake")

STAT_CELLS = re.compile(r"^\s*(\d+)\s+(?:[\d.E+-]+\s+)?cells\s*$")
STAT_TYPE = re.compile(r"^\s*(\d+)\s+(?:[\d.E+-]+\s+)?(\S+)\s*$")

STA_NUMBER = re.compile(
    r"^(corner|period_ps|instances|macros|flops|latches|reset_data_endpoints|"
    r"worst_setup_slack_ps|tns_ps|failing_endpoints) (\S+)$")
STA_PATH = re.compile(
    r"^(path \d+|unit \S+) slack (\S+) arrival (\S+) levels (\d+) from (\S+) to (\S+)$")
STA_NO_PATH = re.compile(r"^unit \S+ none$")
STA_BLOCK = re.compile(r"^block (\S+) flops (\d+) macros (\d+)$")


class ReportError(Exception):
    pass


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


def read_sta(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    numbers = {}
    paths = []
    blocks = []
    ended = False
    for line in path.read_text().splitlines():
        if ended:
            raise ReportError(f"{path}: text after end")
        if line == "end":
            ended = True
            continue
        match = STA_NUMBER.match(line)
        if match:
            numbers[match.group(1)] = match.group(2)
            continue
        match = STA_PATH.match(line)
        if match:
            label, slack, arrival, levels, start, end = match.groups()
            paths.append((label, float(slack), float(arrival), int(levels), start, end))
            continue
        if STA_NO_PATH.match(line):
            continue
        match = STA_BLOCK.match(line)
        if match:
            blocks.append((match.group(1), *(int(value) for value in match.groups()[1:])))
            continue
        raise ReportError(f"{path}: cannot parse line: {line}")
    if not ended:
        raise ReportError(f"{path}: report is incomplete")
    for key in ("corner", "period_ps", "instances", "macros", "flops", "latches",
                "reset_data_endpoints", "worst_setup_slack_ps", "tns_ps",
                "failing_endpoints"):
        if key not in numbers:
            raise ReportError(f"{path}: no {key} line")
    if numbers["corner"] != "WC":
        raise ReportError(f"{path}: corner is {numbers['corner']}, not WC")
    if not any(label.startswith("path") for label, *_ in paths):
        raise ReportError(f"{path}: no path lines")
    if not blocks:
        raise ReportError(f"{path}: no block lines")
    return numbers, paths, blocks


def main():
    parser = argparse.ArgumentParser(
        description="Cell, flop and macro counts and slow-corner setup slack of a synthesis run.")
    parser.add_argument("work", type=pathlib.Path, help="flow work folder (build/syn)")
    parser.add_argument("variant", help="flow variant, for example s16_w32_l6")
    parser.add_argument("--paths", type=int, default=10, help="critical paths to print")
    args = parser.parse_args()

    reports = args.work / "reports" / "asap7" / "htd_turbo_decoder" / args.variant
    try:
        cells, types = read_stat(reports / "synth_stat.txt")
        numbers, paths, blocks = read_sta(reports / "htd_sta_wc.rpt")
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 1

    flops = sum(count for name, count in types.items() if FLOP.match(name))
    latches = sum(count for name, count in types.items() if LATCH.match(name))
    macros = sum(count for name, count in types.items() if MACRO.match(name))
    for key, value in (("flops", flops), ("macros", macros), ("latches", latches)):
        if int(numbers[key]) != value:
            print(f"report: {key} differ between synthesis ({value}) and timing ({numbers[key]})",
                  file=sys.stderr)
            return 1

    period = float(numbers["period_ps"])
    slack = float(numbers["worst_setup_slack_ps"])
    print(f"variant             {args.variant}")
    print(f"cells               {cells}")
    print(f"flops               {flops}")
    print(f"latches             {latches}")
    print(f"macros              {macros}")
    for name in sorted(name for name in types if MACRO.match(name)):
        print(f"  {name:<19} {types[name]}")
    print(f"period_ps           {period:.0f}")
    print(f"worst_setup_slack   {slack:.1f} ps (WC, data pins)")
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
    return 0 if slack >= 0 else 2


if __name__ == "__main__":
    sys.exit(main())
