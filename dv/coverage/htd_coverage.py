#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
RTL_FILE = re.compile(r"^rtl/[^/]+\.sv$")
COVER_FILE = "dv/coverage/htd_cover_points.sv"


# TEST LIST

def read_list(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                words = line.split()
                tests.append((words[0], words[1:]))
    return tests


def read_known(path):
    known = set()
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                name = line.split("#", 1)[0].strip()
                if name:
                    known.add(name)
    return known


def run_dir(runs, name):
    return os.path.join(runs, name.replace(":", "_"))


# RUN

def run_one(binary, runs, timeout, name, plusargs):
    directory = run_dir(runs, name)
    os.makedirs(directory, exist_ok=True)
    for stale in ("coverage.dat", "result.txt"):
        if os.path.exists(os.path.join(directory, stale)):
            os.remove(os.path.join(directory, stale))
    arguments = [binary, "+test=" + name.split(":")[0]] + plusargs
    if not any(arg.startswith("+seed=") for arg in plusargs):
        arguments.append("+seed=1")

    # Each test runs in its own directory, where the cover module writes coverage.dat.
    start = time.time()
    try:
        result = subprocess.run(arguments, cwd=directory, capture_output=True, text=True,
                                timeout=timeout)
        output = result.stdout + result.stderr
        passed = result.returncode == 0 and "\nPASS " in "\n" + output
    except subprocess.TimeoutExpired:
        output = "FAIL wall-clock time-out after %.0f s" % timeout
        passed = False
    with open(os.path.join(directory, "output.log"), "w") as handle:
        handle.write(output)
    verdict = "PASS" if passed else "FAIL"
    with open(os.path.join(directory, "result.txt"), "w") as handle:
        handle.write(verdict + "\n")
    return name, verdict, time.time() - start, output


def run(args):
    tests = read_list(args.list)
    known = read_known(args.known)
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, args.binary, args.runs, args.timeout, name, plusargs)
                   for name, plusargs in tests]
        for future in concurrent.futures.as_completed(futures):
            name, verdict, elapsed, output = future.result()
            label = verdict if verdict == "PASS" or name not in known else "KNOWN"
            print("%-5s  %-28s %6.1fs" % (label, name, elapsed))
            if label == "FAIL":
                failed.append(name)
                for line in output.strip().splitlines()[-4:]:
                    print("       " + line)
            sys.stdout.flush()
    print("%d tests, %d unexpected failures" % (len(tests), len(failed)))
    return 1 if failed else 0


# COVERAGE DATA

def parse_dat(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                raise ValueError("%s:%d: unparsed line" % (path, number))
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            for key in ("f", "l", "t", "o"):
                if key not in fields:
                    raise ValueError("%s:%d: point without '%s'" % (path, number, key))
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def relative(path, repo):
    if os.path.isabs(path):
        return os.path.relpath(path, repo)
    return path


def read_exclusions(path, problems):
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 3 or not all(fields):
                raise ValueError("%s:%d: expected 'where | source text | reason'" %
                                 (path, number))
            where, text, reason = fields
            rule = {"where": where, "text": text, "reason": reason, "used": 0}
            if where.startswith("cover:"):
                rule["cover"] = where[6:]
                exclusions.append(rule)
                continue
            match = re.match(r"^(rtl/[^:]+):(\d+)(?:-(\d+))?$", where)
            if not match:
                raise ValueError("%s:%d: cannot read '%s'" % (path, number, where))
            rule["file"] = match.group(1)
            rule["first"] = int(match.group(2))
            rule["last"] = int(match.group(3) or match.group(2))

            # A shifted line no longer holds the quoted text, and its exclusion is dropped.
            source = open(rule["file"]).read().splitlines()
            if rule["first"] > len(source) or text not in source[rule["first"] - 1]:
                problems.append("exclusion %s dropped, '%s' is no longer on its first line" %
                                (where, text))
                continue
            exclusions.append(rule)
    return exclusions


def tool_summary(merged):
    output = subprocess.run(["verilator_coverage", "--report", "summary", merged],
                            capture_output=True, text=True, check=True).stdout
    totals = {}
    for kind, covered, total in re.findall(r"^\s*(\w+)\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)",
                                           output, re.M):
        totals[kind] = (int(covered), int(total))
    return totals


def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


# REPORT

def report(args):
    repo = os.getcwd()
    os.makedirs(args.report, exist_ok=True)
    problems = []

    # Every test of the list must have passed and left its data.
    dats = []
    for name, _ in read_list(args.list):
        directory = run_dir(args.runs, name)
        result = os.path.join(directory, "result.txt")
        dat = os.path.join(directory, "coverage.dat")
        verdict = open(result).read().strip() if os.path.exists(result) else "NOT RUN"
        if verdict != "PASS":
            problems.append("test %s: %s, its coverage is not merged" % (name, verdict))
        elif not os.path.exists(dat):
            problems.append("test %s: passed but wrote no coverage.dat" % name)
        else:
            dats.append(dat)
    if not dats:
        print("coverage: no coverage data")
        return 1

    # MERGE AND ANNOTATE
    merged = os.path.join(args.report, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + dats, check=True)
    annotated = os.path.join(args.report, "annotated")
    subprocess.run(["verilator_coverage", "--annotate-all", "--annotate", annotated, merged],
                   check=True, stdout=subprocess.DEVNULL)

    points = parse_dat(merged)
    exclusions = read_exclusions(args.exclusions, problems)

    # The own parse must agree with the tool on every point.
    tool = tool_summary(merged)
    for kind in ("line", "branch", "user"):
        mine = [p for p in points if p["t"] == kind]
        counted = (sum(1 for p in mine if p["count"] > 0), len(mine))
        if tool.get(kind) != counted:
            problems.append("%s points: parsed %d/%d, verilator_coverage reports %s" %
                            (kind, counted[0], counted[1], tool.get(kind)))

    # LINE AND BRANCH PER RTL FILE
    files = {}
    uncovered = []
    for point in points:
        path = relative(point["f"], repo)
        if point["t"] not in ("line", "branch") or not RTL_FILE.match(path):
            continue
        line = int(point["l"])
        entry = files.setdefault(path, {"line": [0, 0, 0], "branch": [0, 0, 0]})
        tally = entry[point["t"]]
        if point["count"] > 0:
            tally[0] += 1
            tally[1] += 1
            continue
        rule = next((e for e in exclusions if e.get("file") == path
                     and e["first"] <= line <= e["last"]), None)
        if rule:
            rule["used"] += 1
            tally[2] += 1
        else:
            tally[1] += 1
            uncovered.append((path, point.get("S", point["l"]), line, point["t"], point["o"]))

    for rule in exclusions:
        if "file" in rule and not rule["used"]:
            problems.append("exclusion %s matches no uncovered point" % rule["where"])

    rows = []
    total = {"line": [0, 0, 0], "branch": [0, 0, 0]}
    for path in sorted(files):
        entry = files[path]
        for kind in total:
            for index in range(3):
                total[kind][index] += entry[kind][index]
        rows.append((path, entry))
    rows.append(("total", total))

    lines = ["%-28s %24s   %24s" % ("file", "line (excluded)", "branch (excluded)")]
    for path, entry in rows:
        cells = []
        for kind in ("line", "branch"):
            covered, counted, excluded = entry[kind]
            cells.append("%4d/%4d %6.1f%% %5s" % (covered, counted, percent(covered, counted),
                                                  "(%d)" % excluded if excluded else ""))
        lines.append("%-28s %s   %s" % (path, cells[0], cells[1]))

    # Files of the build without points, and RTL files outside the build.
    with open("rtl/htd.f") as handle:
        built = [line.strip() for line in handle if line.strip().endswith(".sv")]
    for path in built:
        if path not in files:
            lines.append("%-28s no line or branch point" % path)
    for name in sorted(os.listdir("rtl")):
        path = "rtl/" + name
        if name.endswith(".sv") and path not in built:
            lines.append("%-28s not in the default build, not measured" % path)

    if any(rule["used"] for rule in exclusions):
        lines.append("")
        lines.append("exclusions")
        for rule in exclusions:
            if "file" in rule and rule["used"]:
                lines.append("  %-34s %d point(s)  %s" % (rule["where"], rule["used"],
                                                         rule["reason"]))

    # COVER POINTS
    covers = [p for p in points if p["t"] == "user" and relative(p["f"], repo) == COVER_FILE]
    if not covers:
        problems.append("no cover point in the data")
    lines.append("")
    lines.append("%-28s %8s" % ("cover point", "hits"))
    for point in sorted(covers, key=lambda p: int(p["l"])):
        name = point["o"]
        note = ""
        if point["count"] == 0:
            rule = next((e for e in exclusions if e.get("cover") == name), None)
            if rule:
                rule["used"] += 1
                note = "  excluded: " + rule["reason"]
            else:
                problems.append("cover point %s never hit" % name)
                note = "  MISSED"
        lines.append("%-28s %8d%s" % (name, point["count"], note))
    for rule in exclusions:
        if "cover" in rule and not rule["used"]:
            problems.append("exclusion %s matches no missed cover point" % rule["where"])

    # TARGETS
    line_percent = percent(total["line"][0], total["line"][1])
    branch_percent = percent(total["branch"][0], total["branch"][1])
    if line_percent < LINE_TARGET:
        problems.append("line coverage %.1f%% below %.0f%%" % (line_percent, LINE_TARGET))
    if branch_percent < BRANCH_TARGET:
        problems.append("branch coverage %.1f%% below %.0f%%" % (branch_percent, BRANCH_TARGET))

    lines.append("")
    lines.append("tests merged: %d" % len(dats))
    lines += problems
    lines.append("coverage: %s" % ("FAIL" if problems else "PASS"))
    with open(os.path.join(args.report, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.report, "uncovered.txt"), "w") as handle:
        for path, span, line, kind, what in sorted(uncovered):
            source = open(path).read().splitlines()
            text = source[line - 1].strip() if line <= len(source) else ""
            handle.write("%-34s %-6s %-9s %s\n" % ("%s:%s" % (path, span), kind, what, text))
    print("\n".join(lines))
    print("annotated sources in %s, uncovered points in %s" %
          (annotated, os.path.join(args.report, "uncovered.txt")))
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--binary", required=True)
    run_parser.add_argument("--list", required=True)
    run_parser.add_argument("--known", required=True)
    run_parser.add_argument("--runs", required=True)
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--timeout", type=float, default=300)
    report_parser = commands.add_parser("report")
    report_parser.add_argument("--runs", required=True)
    report_parser.add_argument("--list", required=True)
    report_parser.add_argument("--report", required=True)
    report_parser.add_argument("--exclusions", required=True)
    args = parser.parse_args()
    try:
        return run(args) if args.command == "run" else report(args)
    except ValueError as error:
        print("coverage: %s" % error)
        return 1


if __name__ == "__main__":
    sys.exit(main())
