#!/usr/bin/env python3
import argparse
import collections
import json
import math
import os
import pathlib
import re
import subprocess
import sys

TOP = "htd_turbo_decoder"
REPO = pathlib.Path(__file__).resolve().parent.parent
VARIANT = re.compile(r"^s(\d+)_w(\d+)_l(\d+)$")
BUILD_PARAMETERS = ("NUM_SISO", "WINDOW_LEN", "LLR_WIDTH")
LAYOUT_FILES = ("6_final.odb", "6_final.sdc", "6_final.spef")

# Units laid out as a shared part and the instances cut out of it (syn/config.mk).
CUT_MODULES = {"htd_siso_array": "htd_siso", "htd_ext_mem": "htd_ram_1r1w"}

NUMBER = r"(-?\d+\.\d+|none)"
SLEW = r"(\d+\.\d+)"
OUTPUT_LINE = re.compile(rf"^output (\S+) {NUMBER} {NUMBER} {SLEW} {SLEW}$")
INPUT_LINE = re.compile(rf"^input (\S+) {NUMBER} {NUMBER} {NUMBER} {NUMBER} ([01]) {SLEW} {SLEW}$")
UNTIMED_LINE = re.compile(r"^(output) (\S+) (constant)$|^(input) (\S+) (unused)$")
HEADER_LINE = re.compile(r"^(design|period_ps) (\S+)$")
LITERAL = re.compile(r"^(\d+)'s?([bodh])([0-9a-fA-F_]+)$")
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}

Pin = collections.namedtuple("Pin", "instance port")
Output = collections.namedtuple("Output", "latest earliest slowest fastest")
Input = collections.namedtuple("Input", "late_budget latest early_budget earliest through "
                                        "slowest fastest")


class CheckError(Exception):
    pass


def build_defines(variant):
    match = VARIANT.match(variant)
    if not match:
        raise CheckError(f"cannot read the build parameters from {variant}")
    return [f"-DHTD_{name}={value}" for name, value in zip(BUILD_PARAMETERS, match.groups())]


# CONNECTIVITY
def read_rtl(variant, work):
    defines = build_defines(variant)
    platform_libs = flow_home() / "platforms/asap7/lib/NLDM"
    macro_libs = sorted(platform_libs.glob("fake*.lib"))
    if not macro_libs:
        raise CheckError("no macro Liberty files in the platform")

    # Every block is a black box, so only the wiring between blocks is left. The front end turns
    # a top-level assign into a $buf cell, which opt_clean removes once every other cell of the
    # top is kept. A plain opt_clean would also remove a block instance that has only inputs.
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
    script.append(f"setattr -set keep 1 {TOP}/c:* t:$buf %d")
    script.append(f"opt_clean {TOP}")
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
    # Pins of every block instance with its module, and the connections between them as
    # (driver, receiver) pairs.
    top = modules[TOP]
    instances = {}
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
        instances[name] = base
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
            instances[path] = CUT_MODULES[base]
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
    return instances, pins, connections, misfits


def bus_name(port):
    return port.split("[")[0]


def pin_name(pin):
    return f"{pin.instance}/{pin.port}"


# LAYOUT NAMES
# A block laid out with other than its default parameters carries them in its name, in the order
# of declaration (htd_ram_1r1w_DEPTH_24_WIDTH_128), as DESIGN_NICKNAME in syn/config.mk. The
# parameters of each instance come from slang, against those of its module elaborated on its own.
def layout_names(variant, work, instances):
    modules = sorted(set(instances.values()))
    ast = work / "parameters.json"
    command = ["slang", "--quiet", "-DSYNTHESIS", *build_defines(variant), "-DHTD_ASAP7_MACROS",
               "--compat", "vcs", "--ignore-unknown-modules", "-f", "rtl/htd.f",
               "-f", "syn/macros.f", "--top", TOP, *[arg for module in modules
                                                      for arg in ("--top", module)],
               "--ast-json", str(ast)]
    result = subprocess.run(command, cwd=REPO, capture_output=True, text=True)
    if result.returncode != 0:
        raise CheckError(f"slang failed: {result.stdout}{result.stderr}")
    design = json.loads(ast.read_text())["design"]
    roots = {member["name"]: member for member in design["members"]
             if member.get("kind") == "Instance"}

    # Instances with the same parameters share one body, which is written out once and
    # referred to by its address after that.
    bodies = {}
    nodes = [design]
    while nodes:
        node = nodes.pop()
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                bodies[str(node["addr"])] = node
            nodes += node.values()
        elif isinstance(node, list):
            nodes += node

    def body(instance):
        if isinstance(instance["body"], dict):
            return instance["body"]
        address, _ = instance["body"].split()
        return bodies[address]

    layouts = {}
    for path, module in instances.items():
        instance = body(find_instance(roots[TOP], path, body))
        default = roots.get(module)
        if default is None or instance["name"] != module:
            raise CheckError(f"{path}: slang elaborated no {module} for it")
        values = parameters(path, instance)
        defaults = parameters(module, body(default))
        if values.keys() != defaults.keys():
            raise CheckError(f"{path}: parameters differ from those of {module}")
        name = module
        for parameter, value in values.items():
            if value != defaults[parameter]:
                name += f"_{parameter}_{literal(path, parameter, value)}"
        layouts[path] = name
    return layouts


def parameters(path, body):
    values = {}
    for member in body["members"]:
        if member.get("kind") not in ("Parameter", "TypeParameter") or member.get("isLocal"):
            continue
        if member["kind"] == "TypeParameter" or "value" not in member:
            raise CheckError(f"{path}: cannot compare parameter {member['name']}")
        values[member["name"]] = member["value"]
    return values


def literal(path, parameter, value):
    match = LITERAL.match(value or "")
    if not match:
        raise CheckError(f"{path}: cannot name a layout after {parameter} = {value}")
    return str(int(match[3].replace("_", ""), BASES[match[2]]))


def find_instance(root, path, body):
    scope = body(root)["members"]
    node = root
    for step in path.split("."):
        match = re.fullmatch(r"([^\[\]]+)(?:\[(\d+)\])?", step)
        if not match:
            raise CheckError(f"{path}: cannot follow {step}")
        name, index = match.groups()
        found = [member for member in scope if member.get("name") == name
                 and not member.get("isUninstantiated")]
        if index is not None:
            found = [block for array in found if array.get("kind") == "GenerateBlockArray"
                     for block in array["members"] if block.get("kind") == "GenerateBlock"
                     and loop_index(array, block) == index]
        if len(found) != 1:
            raise CheckError(f"{path}: {len(found)} scopes named {step} in the elaborated design")
        node = found[0]
        scope = body(node)["members"] if node.get("kind") == "Instance" else node["members"]
    if node.get("kind") != "Instance":
        raise CheckError(f"{path}: not an instance in the elaborated design")
    return node


def loop_index(array, block):
    genvar = array["loopVariable"].split()[-1]
    values = [member.get("value") for member in block["members"]
              if member.get("kind") == "Parameter" and member.get("name") == genvar]
    return values[0] if len(values) == 1 else None


# PORT REPORTS
def flow_home():
    if "FLOW_HOME" not in os.environ:
        raise CheckError("FLOW_HOME is not set")
    return pathlib.Path(os.environ["FLOW_HOME"])


def run_report(layout, module, variant, work, check, stem, input_slews=None):
    # The flow's run target creates its directories under WORK_HOME, so the layout is linked into
    # the check's own tree and the layout tree is never written.
    source = work / "results" / "asap7" / layout / variant
    missing = [name for name in LAYOUT_FILES if not (source / name).is_file()]
    if missing:
        raise CheckError(f"no final layout ({', '.join(missing)} missing in {source})")
    results = check / "results" / "asap7" / layout / variant
    results.mkdir(parents=True, exist_ok=True)
    for name in LAYOUT_FILES:
        if not (results / name).is_symlink():
            (results / name).symlink_to(source / name)

    report = check / "reports" / "asap7" / layout / variant / f"{stem}.rpt"
    log = check / f"{layout}.{stem}.log"
    environment = dict(os.environ, TMPDIR="/tmp", HTD_INTERFACE_REPORT=str(report))
    environment.pop("HTD_INPUT_SLEWS", None)
    if input_slews is not None:
        environment["HTD_INPUT_SLEWS"] = str(input_slews)
    sizes = dict(zip(BUILD_PARAMETERS, VARIANT.match(variant).groups()))
    command = ["/usr/bin/time", "-f", f"{layout} {stem}: %e s, peak %M KB", "-o",
               str(check / f"{layout}.{stem}.time"),
               "make", "-f", str(flow_home() / "Makefile"),
               f"DESIGN_CONFIG={REPO / 'syn/config.mk'}", "NUM_CORES=1",
               *[f"{name}={value}" for name, value in sizes.items()], f"BLOCK={module}",
               f"DESIGN_NICKNAME={layout}", f"WORK_HOME={check}", "run",
               f"RUN_SCRIPT={REPO / 'syn/pnr_interfaces.tcl'}", f"RUN_LOG_NAME_STEM={stem}"]
    report.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as output:
        result = subprocess.run(command, cwd=REPO, env=environment, stdout=output,
                                stderr=subprocess.STDOUT)
    print((check / f"{layout}.{stem}.time").read_text().strip().splitlines()[-1])
    if result.returncode != 0:
        raise CheckError(f"port report failed, see {log}")
    return read_ports(report, module)


def read_ports(path, module):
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
        if match := HEADER_LINE.match(line):
            header[match[1]] = match[2]
        elif match := UNTIMED_LINE.match(line):
            direction, name, kind = [group for group in match.groups() if group]
            ports[name] = (direction, kind)
        elif match := OUTPUT_LINE.match(line):
            ports[match[1]] = ("output", Output(*map(number, match.groups()[1:])))
        elif match := INPUT_LINE.match(line):
            values = list(map(number, match.groups()[1:]))
            values[4] = match[6] == "1"
            ports[match[1]] = ("input", Input(*values))
        else:
            raise CheckError(f"{path}: cannot parse line: {line}")
    if not ended:
        raise CheckError(f"{path}: no end line, the report is cut short")
    for key in ("design", "period_ps"):
        if key not in header:
            raise CheckError(f"{path}: no {key} line")
    if header["design"] != module:
        raise CheckError(f"{path}: report is for {header['design']}, not {module}")
    return header["period_ps"], ports


def number(value):
    return None if value == "none" else float(value)


# INPUT SLEWS
# Each input of a layout is timed at the slowest slew at WC and the fastest at BC of the outputs
# that drive it in any of its instances, rounded outwards to whole picoseconds. An output driven
# through logic from its block's inputs changes slew when the second pass retimes those inputs,
# by far more than the rounding, and the check then fails on that connection.
def input_slews(connections, layouts, reports):
    slews = collections.defaultdict(dict)
    for driver, receiver in connections:
        source = reports.get(layouts[driver.instance], {}).get(driver.port)
        if source is None or source[0] != "output" or not isinstance(source[1], Output):
            continue
        ports = slews[layouts[receiver.instance]]
        slowest, fastest = ports.get(receiver.port, (0.0, math.inf))
        ports[receiver.port] = (max(slowest, math.ceil(source[1].slowest)),
                                min(fastest, math.floor(source[1].fastest)))
    return slews


def write_slews(path, ports):
    with open(path, "w") as table:
        for port, (slowest, fastest) in sorted(ports.items()):
            table.write(f"{port} {slowest:.2f} {fastest:.2f}\n")


# CHECKS
def limits(port):
    # A feed-through input is held to its own budgets, because the arrivals at the outputs it
    # reaches were timed from those budgets.
    latest, earliest = port.latest, port.earliest
    if port.through:
        latest = None if None in (latest, port.late_budget) else min(latest, port.late_budget)
        earliest = None if None in (earliest, port.early_budget) else max(earliest,
                                                                          port.early_budget)
    return latest, earliest


def time_connections(connections, layouts, reports):
    # Setup and hold margins of every connection, each checked on its own. A value that is
    # missing while the port is neither tied nor unused, or a driver whose slew is outside the
    # slews its receiver was timed at, is an error.
    margins = {"setup": [], "hold": []}
    untimed = collections.Counter()
    errors = collections.defaultdict(list)
    unchecked = collections.Counter()
    for driver, receiver in connections:
        pair = (driver.instance, receiver.instance)
        source = reports.get(layouts[driver.instance], {}).get(driver.port)
        sink = reports.get(layouts[receiver.instance], {}).get(receiver.port)
        if source is None or sink is None or source[0] != "output" or sink[0] != "input":
            unchecked[pair] += 1
            continue
        if source[1] == "constant" or sink[1] == "unused":
            untimed["constant driver" if source[1] == "constant" else "unused receiver"] += 1
            continue
        output, port = source[1], sink[1]
        tolerated_late, tolerated_early = limits(port)
        setup = hold = None
        if None not in (tolerated_late, output.latest):
            setup = tolerated_late - output.latest
        if None not in (tolerated_early, output.earliest):
            hold = output.earliest - tolerated_early
        for label, margin in (("setup", setup), ("hold", hold)):
            if margin is None:
                errors[f"no {label} time"].append((driver, receiver))
            else:
                margins[label].append((driver, receiver, margin))
        if output.slowest > port.slowest:
            errors["driver slew at WC above the receiver's"].append((driver, receiver))
        if output.fastest < port.fastest:
            errors["driver slew at BC below the receiver's"].append((driver, receiver))
    return margins, untimed, errors, unchecked


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=pathlib.Path, help="flow WORK_HOME of the layouts")
    parser.add_argument("check", type=pathlib.Path, help="WORK_HOME of the port reports")
    parser.add_argument("variant")
    parser.add_argument("--worst", type=int, default=10, help="connections listed per check")
    args = parser.parse_args()
    args.work, args.check = args.work.resolve(), args.check.resolve()
    failed = False
    args.check.mkdir(parents=True, exist_ok=True)

    try:
        instances, pins, connections, misfits = connectivity(read_rtl(args.variant, args.check))
        layouts = layout_names(args.variant, args.check, instances)
    except CheckError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    if misfits:
        failed = True
        for misfit in misfits:
            print(f"error: logic between blocks: {misfit}", file=sys.stderr)
    modules = {layouts[path]: module for path, module in instances.items()}
    print("layouts: " + ", ".join(sorted(modules)))

    # LAYOUT REPORTS
    # The first pass times every input at the driving cell of the SDC and gives the slews of the
    # outputs, and the second times the inputs at those slews.
    drive = {}
    for layout, module in sorted(modules.items()):
        try:
            _, drive[layout] = run_report(layout, module, args.variant, args.work, args.check,
                                          "htd_pnr_interfaces_drive")
        except CheckError as error:
            print(f"error: {layout}: {error}", file=sys.stderr)
            failed = True
    slews = input_slews(connections, layouts, drive)
    reports = {}
    periods = set()
    for layout in sorted(drive):
        table = args.check / f"{layout}.input_slews"
        write_slews(table, slews.get(layout, {}))
        try:
            period, reports[layout] = run_report(layout, modules[layout], args.variant, args.work,
                                                 args.check, "htd_pnr_interfaces", table)
            periods.add(period)
        except CheckError as error:
            print(f"error: {layout}: {error}", file=sys.stderr)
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
        layout = layouts[pin.instance]
        expected[layout].add(pin.port)
        port = reports[layout].get(pin.port)
        if port is None or port[0] != direction:
            what = f"{direction} {bus_name(pin.port)} of {pin.instance}"
            mismatches[(what, f"an {direction} of layout {layout}")] += 1
    for layout, ports in reports.items():
        for name in set(ports) - expected[layout]:
            what = f"{ports[name][0]} {bus_name(name)} of layout {layout}"
            mismatches[(what, "a pin of its instances")] += 1
    for (what, where), count in sorted(mismatches.items()):
        print(f"error: {what}: {count} bit{'s' if count > 1 else ''} not {where}", file=sys.stderr)
        failed = True

    # CONNECTIONS
    margins, untimed, errors, unchecked = time_connections(connections, layouts, reports)
    with open(args.check / "connections.tsv", "w") as table:
        table.write("driver\treceiver\tcheck\tmargin_ps\n")
        for label, rows in margins.items():
            for driver, receiver, margin in rows:
                table.write(f"{pin_name(driver)}\t{pin_name(receiver)}\t{label}\t{margin:.2f}\n")

    print(f"connections {len(connections)}, setup checked {len(margins['setup'])}, "
          f"hold checked {len(margins['hold'])}, "
          f"from a constant output {untimed['constant driver']}, "
          f"to an unused input {untimed['unused receiver']}, "
          f"not checked {sum(unchecked.values())}")
    for label, rows in margins.items():
        print(f"\nworst {label} margins (ps)")
        for driver, receiver, margin in sorted(rows, key=lambda row: row[2])[:args.worst]:
            print(f"  {margin:9.2f}  {pin_name(driver)} -> {pin_name(receiver)}")

    pairs = collections.defaultdict(dict)
    for label, rows in margins.items():
        for driver, receiver, margin in rows:
            pair = pairs[(driver.instance, receiver.instance)]
            count, worst = pair.get(label, (0, margin))
            pair[label] = (count + 1, min(worst, margin))
    header = ("driver", "receiver", "setup", "setup_ps", "hold", "hold_ps")
    rows = []
    for (driver, receiver), pair in sorted(pairs.items()):
        row = [driver, receiver]
        for label in margins:
            count, worst = pair.get(label, (0, None))
            row += [str(count), "none" if worst is None else f"{worst:.2f}"]
        rows.append(tuple(row))
    rows += [(driver, receiver, str(count), "not checked", str(count), "not checked")
             for (driver, receiver), count in sorted(unchecked.items())]
    widths = [max(len(line[column]) for line in [header] + rows) for column in range(len(header))]
    print()
    for line in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())

    print()
    worst = {label: min((row[2] for row in rows), default=None) for label, rows in margins.items()}
    for label, margin in worst.items():
        print(f"worst {label} margin " + ("none" if margin is None else f"{margin:.2f} ps"))
    for what, pairs_with_error in sorted(errors.items()):
        examples = ", ".join(f"{pin_name(driver)} -> {pin_name(receiver)}"
                             for driver, receiver in pairs_with_error[:3])
        print(f"error: {what}: {len(pairs_with_error)} connections ({examples})", file=sys.stderr)
        failed = True
    if unchecked:
        print(f"error: {sum(unchecked.values())} connections not checked, their layouts or ports "
              "are missing", file=sys.stderr)
        failed = True
    for label, margin in worst.items():
        if margin is None:
            print(f"error: no connection was checked for {label}", file=sys.stderr)
            failed = True
        elif margin < 0:
            print(f"error: negative {label} margin between blocks", file=sys.stderr)
            failed = True
    print("result " + ("missed" if failed else "met"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
