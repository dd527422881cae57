#!/usr/bin/env python3
"""Draws one-line RTL faults and runs each against its catching test."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(REPO, "dv", "mutants", "mutants.tsv")
SEED = "20261220"

# unit: (files, kind, count, test)
UNITS = {
    "regs": (["rtl/htd_regs.sv", "rtl/htd_job_ring.sv"], "control", 4, "unit:regs"),
    "loader_control": (["rtl/htd_llr_place.sv"], "control", 4, "unit:loader"),
    "iter_ctrl": (["rtl/htd_iter_ctrl.sv"], "control", 4, "top:smoke"),
    "output": (["rtl/htd_output.sv"], "control", 3, "unit:ext_output"),
    "siso": (["rtl/htd_siso.sv", "rtl/htd_siso_acs.sv", "rtl/htd_siso_llr.sv",
              "rtl/htd_siso_array.sv", "rtl/htd_tail_metric.sv", "rtl/htd_nii_store.sv"],
             "datapath", 5, "unit:siso"),
    "agu_perm": (["rtl/htd_qpp_agu.sv", "rtl/htd_perm_net.sv", "rtl/htd_xbar.sv"],
                 "datapath", 3, "unit:agu_perm"),
    "crc": (["rtl/htd_crc.sv", "rtl/htd_crc_lane.sv", "rtl/htd_crc_setup.sv",
             "rtl/htd_crc_second_pass.sv", "rtl/htd_crc_gf_mul.sv"], "datapath", 3, "unit:crc"),
    "ext_mem": (["rtl/htd_ext_mem.sv"], "datapath", 2, "unit:ext_output"),
    "loader_data": (["rtl/htd_llr_rows.sv", "rtl/htd_llr_walker.sv", "rtl/htd_chan_buf.sv"],
                    "datapath", 2, "unit:loader"),
}

# Fixed operator list, tried in order; the first that applies to a line is used.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (">>", "<<"),
    ("<<", ">>"),
    (" ^ ", " | "),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

SKIP = re.compile(r"^\s*(//|\*|/\*|import|module|endmodule|localparam|parameter|typedef|input|"
                  r"output|assert|assume|cover|`)")


def mutate(text):
    for old, new in OPERATORS:
        if old == "!" and "!=" in text:
            continue
        if old in text:
            return old, new, text.replace(old, new, 1)
    return None


def candidates(files):
    rows = []
    for path in files:
        with open(os.path.join(REPO, path)) as handle:
            for number, line in enumerate(handle, 1):
                code = line.split("//")[0]
                if not code.strip() or SKIP.match(line) or "rst_n" in code or "always" in code:
                    continue
                if mutate(code.rstrip("\n")):
                    rows.append(f"{path}:{number}")
    return rows


def shuffle(items, count):
    source = subprocess.run(["bash", "-c", f"yes {SEED} | head -c 65536"], capture_output=True,
                            check=True).stdout
    seed_file = os.path.join(REPO, "build", "mutants", "seed.bin")
    os.makedirs(os.path.dirname(seed_file), exist_ok=True)
    with open(seed_file, "wb") as handle:
        handle.write(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    existing = read_table()
    drawn_units = {row["unit"] for row in existing}
    rows = list(existing)
    for unit, (files, kind, count, test) in UNITS.items():
        if unit in drawn_units or unit not in args.units:
            continue
        for place in shuffle(candidates(files), count):
            path, number = place.rsplit(":", 1)
            with open(os.path.join(REPO, path)) as handle:
                line = handle.readlines()[int(number) - 1].rstrip("\n")
            code = line.split("//")[0].rstrip()
            old, new, mutated = mutate(code)
            rows.append({"id": f"M{len(rows) + 1:02d}", "unit": unit, "kind": kind, "file": path,
                         "line": number, "old": code.strip(), "new": mutated.strip(),
                         "test": test})
    write_table(rows)


def draw_more(args):
    """Adds rows for a unit whose earlier rows left the table."""
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    files, kind, _, test = UNITS[args.unit]
    places = [place for place in candidates(files)
              if tuple(place.rsplit(":", 1)) not in taken]
    for place in shuffle(places, args.count):
        path, number = place.rsplit(":", 1)
        with open(os.path.join(REPO, path)) as handle:
            line = handle.readlines()[int(number) - 1].rstrip("\n")
        code = line.split("//")[0].rstrip()
        old, new, mutated = mutate(code)
        next_id = max(int(row["id"][1:]) for row in rows) + 1
        rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "kind": kind, "file": path,
                     "line": number, "old": code.strip(), "new": mutated.strip(), "test": test})
    write_table(rows)


def drop(args):
    """Removes rows that did not build or whose line is gone."""
    rows = [row for row in read_table() if row["id"] not in args.ids]
    write_table(rows)


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    fields = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


# One configuration of each unit testbench is enough to judge a mutant.
UNIT_ARGS = {
    "siso": ["CONFIGS=16_32_6"],
    "crc": ["CONFIGS=s16_w32"],
    "agu_perm": ["LANE_COUNTS=16"],
    "ext_output": ["SISO_COUNTS=16"],
}


def make_commands(test, root, build):
    """Returns the build command and the test command of a catching test."""
    kind, name = test.split(":")
    if kind == "unit":
        unit = ["make", "-C", os.path.join(root, "dv", "units", name), f"BUILD={build}"] + \
            UNIT_ARGS.get(name, [])
        return unit + ["build"], unit + ["test"]
    top = ["make", "-C", os.path.join(root, "dv", "tb"), f"BUILD_DIR={build}"]
    return top + ["build"], top + ["run", f"TEST={name}"]


# A mutant whose test runs past this is not judged, so the run fails. The testbench's own cycle
# watchdog ends a hung test long before it.
TEST_TIMEOUT_S = 1800


def run_one(row, build_root):
    root = os.path.join(build_root, row["id"], "src")
    shutil.rmtree(os.path.join(build_root, row["id"]), ignore_errors=True)
    for part in ["rtl", "dv", "include", "Makefile"]:
        source = os.path.join(REPO, part)
        target = os.path.join(root, part)
        if os.path.isdir(source):
            shutil.copytree(source, target, ignore=shutil.ignore_patterns("mutants.tsv"))
        else:
            shutil.copy(source, target)
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        # A line that moved is still the same line when its text is unique.
        matches = [number for number, line in enumerate(lines) if row["old"] in line]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)

    # The build must pass on its own, so a mutant that does not compile is never a kill.
    build_command, run_command = make_commands(row["test"], root,
                                               os.path.join(build_root, row["id"], "build"))
    with open(os.path.join(build_root, row["id"], "build.log"), "w") as handle:
        if subprocess.run(build_command, stdout=handle, stderr=subprocess.STDOUT).returncode:
            return "no build"
    with open(os.path.join(build_root, row["id"], "test.log"), "w") as handle:
        try:
            result = subprocess.run(run_command, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=TEST_TIMEOUT_S)
        except subprocess.TimeoutExpired:
            return "timed out"
    return "survived" if result.returncode == 0 else "killed"


# The sat strategy is not used. Its -set-init-undef and -set-def-formal conflict in a partition that
# holds a gate flip-flop, so the base case is unsatisfiable and a non-equivalent mutant passes.
# Joining the bits of each net cuts htd_siso_array to about 1,500 partitions for k-induction.
EQY_TEMPLATE = """[gold]
read_slang -DHTD_NUM_SISO=4 -DHTD_WINDOW_LEN=16 -f {gold}/rtl/htd.f --top {top}
prep -top {top}
memory -nomap

[gate]
read_slang -DHTD_NUM_SISO=4 -DHTD_WINDOW_LEN=16 -f {gate}/rtl/htd.f --top {top}
prep -top {top}
memory -nomap

[collect *]
join *

[strategy sby]
use sby
engine smtbmc yices
depth 10
"""


# A package holds no logic of its own, so its mutants are proved on the unit that contains every
# user of the changed function.
PROOF_TOPS = {"rtl/htd_siso_pkg.sv": "htd_siso_array"}


def prove(args):
    """Runs eqy between the design and one mutant at NUM_SISO=4, WINDOW_LEN=16."""
    row = next(row for row in read_table() if row["id"] == args.id)
    work = os.path.join(REPO, "build", "mutants", row["id"], "eqy")
    shutil.rmtree(work, ignore_errors=True)
    for side in ["gold", "gate"]:
        shutil.copytree(os.path.join(REPO, "rtl"), os.path.join(work, side, "rtl"))
    path = os.path.join(work, "gate", row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        print(f"{row['id']} equivalence not proved: its line is gone from {row['file']}")
        return 1
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    for side in ["gold", "gate"]:
        listing = os.path.join(work, side, "rtl", "htd.f")
        with open(listing) as handle:
            entries = [os.path.join(work, side, entry.strip()) for entry in handle if entry.strip()]
        with open(listing, "w") as handle:
            handle.write("\n".join(entries) + "\n")
    top = PROOF_TOPS.get(row["file"], os.path.splitext(os.path.basename(row["file"]))[0])
    config = os.path.join(work, "mutant.eqy")
    with open(config, "w") as handle:
        handle.write(EQY_TEMPLATE.format(gold=os.path.join(work, "gold"),
                                         gate=os.path.join(work, "gate"), top=top))
    result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", os.path.join(work, "run"),
                             config])
    print(f"{row['id']} equivalence {'proved' if result.returncode == 0 else 'not proved'}")
    return result.returncode


def read_listed(name):
    listed = {}
    path = os.path.join(REPO, "dv", "mutants", name)
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, reason = line.split(None, 1)
                    listed[ident] = reason.strip()
    return listed


def run(args):
    build_root = os.path.join(REPO, "build", "mutants")
    rows = [row for row in read_table() if not args.only or row["id"] in args.only]
    missing = sorted(set(args.only or []) - {row["id"] for row in rows})
    if missing or not rows:
        print(f"no such mutant: {' '.join(missing)}" if missing else "no mutant in the table")
        return 1
    waivers = read_listed("waivers.txt")
    equivalent = read_listed("equivalent.txt")
    if len(waivers) > 2:
        print("more than two waived mutants")
        return 1
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, row, build_root): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            result = future.result()
            if result == "survived" and row["id"] in waivers:
                result = "waived: " + waivers[row["id"]]
            elif result == "survived" and row["id"] in equivalent:
                result = "equivalent: " + equivalent[row["id"]]
            results[row["id"]] = result
            print(f"{row['id']} {row['unit']:15s} {row['test']:18s} {result}", flush=True)
    killed = sum(1 for value in results.values() if value == "killed")
    waived = sum(1 for value in results.values()
                 if value.startswith("waived") or value.startswith("equivalent"))
    unjudged = sum(1 for value in results.values()
                   if value in ("no build", "line gone", "timed out"))
    failed = len(results) - killed - waived - unjudged
    print(f"mutants: {killed} killed, {waived} waived or equivalent, {failed} survived, "
          f"{unjudged} not judged (no build, line gone or timed out)")
    print(f"{killed + waived} passed, {failed + unjudged} failed")
    return 1 if failed or unjudged else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("units", nargs="*", default=list(UNITS))
    more_parser = commands.add_parser("draw-more")
    more_parser.add_argument("unit", choices=list(UNITS))
    more_parser.add_argument("count", type=int)
    drop_parser = commands.add_parser("drop")
    drop_parser.add_argument("ids", nargs="+")
    prove_parser = commands.add_parser("prove")
    prove_parser.add_argument("id")
    prove_parser.add_argument("--jobs", type=int, default=3)
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--only", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    if args.command == "prove":
        return prove(args)
    if args.command == "draw-more":
        draw_more(args)
        return 0
    if args.command == "drop":
        drop(args)
        return 0
    if args.command == "draw":
        if not args.units:
            args.units = list(UNITS)
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
