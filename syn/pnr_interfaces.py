#!/usr/bin/env python3
import argparse
import collections
import json
import os
import pathlib
import re
import subprocess
import sys

TOP = "htd_turbo_decoder"
REPO = pathlib.Path(__file__).resolve().parent.parent
VARIANT = re.compile(r"^s(\d+)_w(\d+)_l(\d+)$")

# Units laid out as a shared part and the instances cut out of it (syn/config.mk).
CUT_MODULES = {"htd_siso_array": "htd_siso", "htd_ext_mem": "htd_ram_1r1w"}

# One layout stands for every instance with the same parameters, and a block laid out with
# other than its default parameters carries them in its name.
LAYOUTS = [
    (re.compile(r"^u_reset_sync$"), "htd_reset_sync_NUM_PORTS_2"),
    (re.compile(r"^u_siso_array\.g_lane\[\d+\]\.u_siso$"), "htd_siso"),
    (re.compile(r"^u_ext_mem\.g_hd_buf\[\d+\]\.u_hd_ram_(even|odd)$"),
     "htd_ram_1r1w_DEPTH_24_WIDTH_128"),
    (re.compile(r"^u_ext_mem\.u_ext_ram_(even|odd)$"), "htd_ram_1r1w_DEPTH_768_WIDTH_60"),
]

NUMBER = r"(-?\d+\.\d+|none)"
OUTPUT_LINE = re.compile(rf"^output (\S+) {NUMBER} {NUMBER}$")
INPUT_LINE = re.compile(rf"^input (\S+) {NUMBER} {NUMBER} {NUMBER} {NUMBER} ([01])$")
HEADER_LINE = re.compile(r"^(design|period_ps) (\S+)$")

Pin = collections.namedtuple("Pin", "instance port")


class CheckError(Exception):
    pass


# CONNECTIVITY
def read_rtl(variant, work):
    match = VARIANT.match(variant)
    if not match:
        raise CheckError(f"cannot read the build parameters from {variant}")
    defines = [f"-DHTD_{name}={value}" for name, value in
               zip(("NUM_SISO", "WINDOW_LEN", "LLR_WIDTH"), match.groups())]
    if "FLOW_HOME" not in os.environ:
        raise CheckError("FLOW_HOME is not set")
    platform_libs = pathlib.Path(os.environ["FLOW_HOME"]) / "platforms/asap7/lib/NLDM"
    macro_libs = sorted(platform_libs.glob("fake*.lib"))
    if not macro_libs:
        raise CheckError("no macro Liberty files in the platform")

    # Every block is a black box, so only the wiring between blocks is left.
    netlist = work / "connectivity.json"
    script = [f"read_liberty -lib {lib}" for lib in macro_libs]
    script.append(" ".join(["read_slang -D SYNTHESIS", *defines, "-DHTD_ASAP7_MACROS",
                            "--keep-hierarchy --compat=vcs --ignore-assertions --top", TOP,
                            "-f rtl/htd.f -f syn/macros.f"]))
    script.append(f"hierarchy -top {TOP}")
    split = " ".join(f"{parent}$* %d" for parent in CUT_MODULES)
    script.append(f"blackbox {TOP}/c:* %M {split}")
    for parent, cut in CUT_MODULES.items():
        script.append(f"blackbox {parent}$*/t:{cut}$* %M")
    script.append(f"hierarchy -top {TOP}")
    script.append(f"write_json {netlist}")
    log = work / "connectivity.log"
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", "; ".join(script)], cwd=REPO,
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise CheckError(f"yosys failed, see {log}")
    return json.loads(netlist.read_text())["modules"]


def bit_names(port, width, wire):
    if width == 1:
        return [port]
    offset = wire.get("offset", 0)
    indices = range(offset, offset + width)
    return [f"{port}[{index}]" for index in (reversed(indices) if wire.get("upto") else indices)]


def cut_port(instance, port):
    return re.sub(r"[^A-Za-z0-9]+", "_", f"{instance}.{port}").strip("_")


def connectivity(modules):
    # Pins of every block instance, with the layout that stands for it, and the connections
    # between them as (driver, receiver) pairs.
    top = modules[TOP]
    layouts = {}
    pins = {}
    connections = []
    misfits = []
    nets = collections.defaultdict(lambda: ([], []))

    for name, port in top["ports"].items():
        bits = port["bits"]
        for bit, net in zip(bit_names(name, len(bits), top["netnames"][name]), bits):
            nets[net][0 if port["direction"] == "input" else 1].append(Pin(TOP, bit))

    for name, cell in top["cells"].items():
        module = modules.get(cell["type"])
        base = cell["type"].split("$")[0]
        if module is None or (not module["attributes"].get("blackbox") and base not in CUT_MODULES):
            misfits.append(f"{name} ({cell['type']})")
            continue
        named = [layout for pattern, layout in LAYOUTS if pattern.match(name)]
        layouts[name] = named[0] if named else base
        # Every block's clock pin is taken to see the same edge, so clock pins are no connection.
        for port, bits in cell["connections"].items():
            if port == "clk":
                continue
            direction = cell["port_directions"][port]
            for bit, net in zip(bit_names(port, len(bits), module["netnames"].get(port, {})), bits):
                pins[Pin(name, bit)] = direction
                nets[net][0 if direction == "output" else 1].append(Pin(name, bit))

        # A cut instance's ports are ports of the shared part, named after the instance and port,
        # and its clock is the block's own.
        if base not in CUT_MODULES:
            continue
        for local, cut in module["cells"].items():
            if cut["type"].split("$")[0] != CUT_MODULES[base]:
                continue
            path = f"{name}.{local}"
            matches = [layout for pattern, layout in LAYOUTS if pattern.match(path)]
            if len(matches) != 1:
                raise CheckError(f"no single layout for the cut instance {path}")
            layouts[path] = matches[0]
            cut_module = modules[cut["type"]]
            for port, bits in cut["connections"].items():
                if port == "clk":
                    continue
                direction = cut["port_directions"][port]
                own = bit_names(port, len(bits), cut_module["netnames"].get(port, {}))
                shared = bit_names(cut_port(local, port), len(bits), {})
                for own_bit, shared_bit in zip(own, shared):
                    pins[Pin(path, own_bit)] = direction
                    pins[Pin(name, shared_bit)] = "output" if direction == "input" else "input"
                    if direction == "input":
                        connections.append((Pin(name, shared_bit), Pin(path, own_bit)))
                    else:
                        connections.append((Pin(path, own_bit), Pin(name, shared_bit)))

    for net, (drivers, receivers) in nets.items():
        if isinstance(net, str):
            continue
        blocks = [pin for pin in drivers if pin.instance != TOP]
        if len(drivers) > 1:
            misfits.append(f"net {net} has drivers {', '.join(map(pin_name, drivers))}")
        if len(blocks) != 1 or len(drivers) != 1:
            continue
        connections += [(blocks[0], pin) for pin in receivers if pin.instance != TOP]
    return layouts, pins, connections, misfits


def bus_name(port):
    return port.split("[")[0]


def pin_name(pin):
    return f"{pin.instance}/{pin.port}"


# PORT TIMES
def read_ports(path, block):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    header = {}
    ports = {}
    ended = False
    for line in path.read_text().splitlines():
        if ended:
            raise CheckError(f"{path}: text after end")
        if line == "end":
            ended = True
            continue
        match = HEADER_LINE.match(line) or OUTPUT_LINE.match(line) or INPUT_LINE.match(line)
        if not match:
            raise CheckError(f"{path}: cannot parse line: {line}")
        values = [None if value == "none" else value for value in match.groups()[1:]]
        if line.startswith("output"):
            ports[match[1]] = ("output", *map(number, values))
        elif line.startswith("input"):
            ports[match[1]] = ("input", *map(number, values[:4]), values[4] == "1")
        else:
            header[match[1]] = match[2]
    if not ended:
        raise CheckError(f"{path}: no end line, the report is cut short")
    for key in ("design", "period_ps"):
        if key not in header:
            raise CheckError(f"{path}: no {key} line")
    if block != header["design"] and not block.startswith(header["design"] + "_"):
        raise CheckError(f"{path}: report is for {header['design']}")
    return header["period_ps"], ports


def number(value):
    return None if value is None else float(value)


def limits(port):
    # A feed-through input is held to its own budgets, because the arrivals at the outputs it
    # reaches were timed from those budgets.
    _, late_budget, latest, early_budget, earliest, through = port
    if through and latest is not None and late_budget is not None:
        latest = min(latest, late_budget)
    if through and earliest is not None and early_budget is not None:
        earliest = max(earliest, early_budget)
    return latest, earliest


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=pathlib.Path, help="flow WORK_HOME of the layouts")
    parser.add_argument("check", type=pathlib.Path, help="WORK_HOME of the port reports")
    parser.add_argument("variant")
    parser.add_argument("--worst", type=int, default=10, help="connections listed per check")
    args = parser.parse_args()
    failed = False
    args.check.mkdir(parents=True, exist_ok=True)

    try:
        layouts, pins, connections, misfits = connectivity(read_rtl(args.variant, args.check))
    except CheckError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    if misfits:
        failed = True
        for misfit in misfits:
            print(f"error: logic between blocks: {misfit}", file=sys.stderr)

    # LAYOUT REPORTS
    reports = {}
    periods = set()
    for block in sorted(set(layouts.values())):
        results = args.work / "results" / "asap7" / block / args.variant
        missing = [name for name in ("6_final.odb", "6_final.sdc", "6_final.spef")
                   if not (results / name).is_file()]
        try:
            if missing:
                raise CheckError(f"no final layout ({', '.join(missing)} missing in {results})")
            reports_dir = args.check / "reports" / "asap7" / block / args.variant
            report = reports_dir / "htd_pnr_interfaces.rpt"
            period, reports[block] = read_ports(report, block)
            periods.add(period)
        except CheckError as error:
            print(f"error: {block}: {error}", file=sys.stderr)
            failed = True
    if len(periods) > 1:
        print(f"error: the layouts have different periods: {sorted(periods)}", file=sys.stderr)
        failed = True

    # PORTS
    # Every pin of an instance must be a port of its layout, and every port of a layout a pin.
    expected = collections.defaultdict(set)
    mismatches = collections.Counter()
    for pin, direction in pins.items():
        if pin.instance == TOP or layouts[pin.instance] not in reports:
            continue
        block = layouts[pin.instance]
        expected[block].add(pin.port)
        port = reports[block].get(pin.port)
        if port is None or port[0] != direction:
            what = f"{direction} {bus_name(pin.port)} of {pin.instance}"
            mismatches[(what, f"an {direction} of layout {block}")] += 1
    for block, ports in reports.items():
        for name in set(ports) - expected[block]:
            what = f"{ports[name][0]} {bus_name(name)} of layout {block}"
            mismatches[(what, "a pin of its instances")] += 1
    for (what, where), count in sorted(mismatches.items()):
        print(f"error: {what}: {count} bit{'s' if count > 1 else ''} not {where}", file=sys.stderr)
        failed = True

    # CONNECTIONS
    checked = []
    untimed = []
    unchecked = collections.Counter()
    for driver, receiver in connections:
        pair = (driver.instance, receiver.instance)
        source = reports.get(layouts[driver.instance], {}).get(driver.port)
        sink = reports.get(layouts[receiver.instance], {}).get(receiver.port)
        if source is None or sink is None or source[0] != "output" or sink[0] != "input":
            unchecked[pair] += 1
            continue
        _, latest, earliest = source
        tolerated_late, tolerated_early = limits(sink)
        if None in (latest, earliest, tolerated_late, tolerated_early):
            untimed.append((driver, receiver))
            continue
        checked.append((driver, receiver, tolerated_late - latest, earliest - tolerated_early))

    with open(args.check / "connections.tsv", "w") as table:
        table.write("driver\treceiver\tsetup_ps\thold_ps\n")
        for driver, receiver, setup, hold in checked:
            table.write(f"{pin_name(driver)}\t{pin_name(receiver)}\t{setup:.2f}\t{hold:.2f}\n")
        for driver, receiver in untimed:
            table.write(f"{pin_name(driver)}\t{pin_name(receiver)}\tuntimed\tuntimed\n")

    print(f"connections {len(connections)}, checked {len(checked)}, untimed {len(untimed)} "
          f"(a constant output or an input that reaches no timed path), "
          f"not checked {sum(unchecked.values())}")
    for column, label in ((2, "setup"), (3, "hold")):
        print(f"\nworst {label} margins (ps)")
        for row in sorted(checked, key=lambda row: row[column])[:args.worst]:
            print(f"  {row[column]:9.2f}  {pin_name(row[0])} -> {pin_name(row[1])}")

    pairs = {}
    for driver, receiver, setup, hold in checked:
        pair = (driver.instance, receiver.instance)
        count, worst_setup, worst_hold = pairs.get(pair, (0, setup, hold))
        pairs[pair] = (count + 1, min(worst_setup, setup), min(worst_hold, hold))
    header = ("driver", "receiver", "connections", "setup_ps", "hold_ps")
    rows = [(driver, receiver, str(count), f"{setup:.2f}", f"{hold:.2f}")
            for (driver, receiver), (count, setup, hold) in sorted(pairs.items())]
    rows += [(driver, receiver, str(count), "not checked", "not checked")
             for (driver, receiver), count in sorted(unchecked.items())]
    widths = [max(len(line[column]) for line in [header] + rows) for column in range(len(header))]
    print()
    for line in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())

    worst_setup = min((row[2] for row in checked), default=None)
    worst_hold = min((row[3] for row in checked), default=None)
    print()
    print("worst setup margin " + ("none" if worst_setup is None else f"{worst_setup:.2f} ps"))
    print("worst hold margin " + ("none" if worst_hold is None else f"{worst_hold:.2f} ps"))
    if unchecked:
        print(f"error: {sum(unchecked.values())} connections not checked, their layouts or ports "
              "are missing", file=sys.stderr)
        failed = True
    if not checked:
        print("error: no connection was checked", file=sys.stderr)
        failed = True
    for label, margin in (("setup", worst_setup), ("hold", worst_hold)):
        if margin is not None and margin < 0:
            print(f"error: negative {label} margin between blocks", file=sys.stderr)
            failed = True
    print("result " + ("missed" if failed else "met"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
