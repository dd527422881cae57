#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tb"))
from run_tests import state_of, test_arguments  # noqa: E402

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
COVER_FILE = "htd_cover_points.sv"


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
    arguments = [binary, "+test=" + name.split(":")[0]] + test_arguments(name, plusargs)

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
        handle.write(" ".join(arguments) + "\n" + output)
    verdict = "PASS" if passed else "FAIL"
    with open(os.path.join(directory, "result.txt"), "w") as handle:
        handle.write(verdict + "\n")
    return name, verdict, time.time() - start, output, state_of(arguments)


def run(args):
    tests = read_list(args.list)
    known = read_known(args.known)
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, args.binary, args.runs, args.timeout, name, plusargs)
                   for name, plusargs in tests]
        for future in concurrent.futures.as_completed(futures):
            name, verdict, elapsed, output, state = future.result()
            label = verdict if verdict == "PASS" or name not in known else "KNOWN"
            print("%-5s  %-28s %6.1fs  state=%s" % (label, name, elapsed, state))
            if label == "FAIL":
                failed.append(name)
                for line in output.strip().splitlines()[-4:]:
                    print("       " + line)
            sys.stdout.flush()
    print("%d tests, %d unexpected failures" % (len(tests), len(failed)))
    return 1 if failed else 0


# TOOL OUTPUT

def tool(arguments, problems):
    result = subprocess.run(["verilator_coverage"] + arguments, capture_output=True, text=True)
    output = result.stdout + result.stderr
    if result.returncode != 0 or "%Error" in output:
        problems.append("verilator_coverage %s failed (exit %d): %s" %
                        (arguments[0], result.returncode, output.strip()[-300:]))
    return output


def tool_summary(output, problems):
    summary = output.split("Coverage Summary:")[-1] if "Coverage Summary:" in output else ""
    totals = {}
    for kind in ("line", "branch", "user"):
        row = re.search(r"^\s*%s\s*:.*$" % kind, summary, re.M)
        match = row and re.match(r"^\s*%s\s*:\s*[\d.]+%% \(\s*(\d+)/\s*(\d+)\)\s*$" % kind,
                                 row.group(0))
        if not match:
            problems.append("no %s row in the verilator_coverage summary" % kind if not row else
                            "unparsed verilator_coverage row '%s'" % row.group(0).strip())
            continue
        totals[kind] = (int(match.group(1)), int(match.group(2)), row.group(0).strip())
    return totals


def read_config(path, built, problems):
    exclusions = []
    reason = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if line.startswith("//"):
                reason.append(line[2:].strip())
                continue
            match = re.match(r'^coverage_off\s+-file\s+"([^"]+)"\s+-lines\s+(\d+)-(\d+)'
                             r'\s*//\s*(.+)$', line)
            if line.startswith("coverage_off") and "-lines" in line and not match:
                problems.append("%s:%d: range without its source text" % (path, number))
            if match:
                pattern, first, last, text = match.groups()
                files = [name for name in built if fnmatch.fnmatch(name, pattern)]
                where = "%s:%s-%s" % (files[0] if len(files) == 1 else pattern, first, last)
                if len(files) != 1:
                    problems.append("%s:%d: '%s' names %d built files" %
                                    (path, number, pattern, len(files)))
                else:
                    source = open(files[0]).read().splitlines()
                    if int(first) > len(source) or text not in source[int(first) - 1]:
                        problems.append("exclusion %s: '%s' is no longer on its first line" %
                                        (where, text))
                exclusions.append((where, " ".join(reason)))
            reason = []
    return exclusions


def read_annotated(directory):
    marked = {}
    for name in sorted(os.listdir(directory)):
        with open(os.path.join(directory, name), encoding="latin-1") as handle:
            marked[name] = [(number, line.rstrip("\n")) for number, line in enumerate(handle)
                            if line[:1] in ("%", "~")]
    return marked


# REPORT

def report(args):
    os.makedirs(args.report, exist_ok=True)
    problems = []
    lines = []

    # Every test must leave its data, and only passed tests are merged.
    known = read_known(args.known)
    dats = []
    for name, _ in read_list(args.list):
        directory = run_dir(args.runs, name)
        result = os.path.join(directory, "result.txt")
        dat = os.path.join(directory, "coverage.dat")
        verdict = open(result).read().strip() if os.path.exists(result) else "NOT RUN"
        if not os.path.exists(dat):
            problems.append("test %s: %s, no coverage.dat" % (name, verdict))
        elif verdict == "PASS":
            dats.append(dat)
        elif name in known:
            lines.append("test %s: known failure, not merged" % name)
        else:
            problems.append("test %s: %s, not merged" % (name, verdict))
    if not dats:
        print("\n".join(problems + ["no coverage data", "coverage: FAIL"]))
        return 1

    # The tool skips lines it cannot read, so an empty or damaged file shows only in its rank.
    rank = tool(["--rank"] + dats, problems)
    with open(os.path.join(args.report, "rank.txt"), "w") as handle:
        handle.write(rank)
    covered = dict((path, int(count)) for count, path in
                   re.findall(r'^\s*(\d+),\s*\d+,\s*\d+,\s*"(.+)"\s*$', rank, re.M))
    for dat in dats:
        if covered.get(dat, 0) == 0:
            problems.append("test %s: no covered point in its coverage.dat (%s)" %
                            (os.path.basename(os.path.dirname(dat)),
                             "rank 0" if dat in covered else "not ranked"))

    # MERGE AND REPORT
    merged = os.path.join(args.report, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    tool(["--write", merged] + dats, problems)
    if not os.path.exists(merged):
        problems.append("verilator_coverage wrote no %s" % merged)
        print("\n".join(problems + ["coverage: FAIL"]))
        return 1
    summary = tool(["--report", "summary", merged], problems)
    hierarchy = tool(["--report", "hier", merged], problems)
    with open(os.path.join(args.report, "hierarchy.txt"), "w") as handle:
        handle.write(hierarchy)
    annotated = os.path.join(args.report, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    tool(["--annotate", annotated, "--annotate-all", "--annotate-min", "1", merged], problems)
    totals = tool_summary(summary, problems)

    units = hierarchy.partition("Design Unit Coverage Summary:")[2]
    if not units.strip():
        problems.append("no design unit summary from verilator_coverage --report hier")
    lines.append("design unit        (verilator_coverage --report hier)")
    lines += [line for line in units.splitlines() if line.strip()]
    lines.append("")
    lines.append("total              (verilator_coverage --report summary)")
    lines += ["  " + totals[kind][2] for kind in ("line", "branch", "user") if kind in totals]

    # FILES WITHOUT POINTS
    with open(args.rtl_list) as handle:
        built = [line.strip() for line in handle if line.strip().endswith(".sv")]
    marked = read_annotated(annotated) if os.path.isdir(annotated) else {}
    lines.append("")
    for path in built:
        has_points = os.path.basename(path) in marked
        if path in args.no_points:
            lines.append("%-28s no line or branch point, as expected" % path)
            if has_points:
                problems.append("%s has points but is listed without" % path)
        elif not has_points:
            problems.append("%s has no line or branch point" % path)
    for name in sorted(os.listdir("rtl")):
        if name.endswith(".sv") and "rtl/" + name not in built:
            lines.append("%-28s not in the default build, not measured" % ("rtl/" + name))

    exclusions = read_config(args.config, built, problems)
    lines.append("")
    lines.append("exclusions         (coverage_off in %s)" % os.path.relpath(args.config))
    for where, reason in exclusions:
        lines.append("  %s  %s" % (where, reason))

    # Lines the tool marks as missed ('%') or partly hit ('~'), cover points apart.
    with open(os.path.join(args.report, "uncovered.txt"), "w") as handle:
        for name in sorted(marked):
            if name != COVER_FILE:
                for number, line in marked[name]:
                    handle.write("%s:%d %s\n" % (name, number, line))
    covers = []
    if COVER_FILE in marked:
        with open(os.path.join(annotated, COVER_FILE), encoding="latin-1") as handle:
            source = handle.read().splitlines()
        for number, line in enumerate(source):
            label = re.match(r"^\s+(cp_\w+)\s*:", line)
            hits = re.match(r"^[ %~](\d+)\s+cover property", source[number + 1]) \
                if label and number + 1 < len(source) else None
            if label and hits:
                covers.append((label.group(1), int(hits.group(1))))
    if not covers:
        problems.append("no cover point in the annotated %s" % COVER_FILE)
    lines.append("")
    lines.append("cover point        hits (verilator_coverage --annotate)")
    for name, hits in covers:
        lines.append("  %-28s %8d%s" % (name, hits, "" if hits else "  MISSED"))

    # TARGETS
    for kind, target in (("line", LINE_TARGET), ("branch", BRANCH_TARGET)):
        if kind in totals:
            covered, total = totals[kind][:2]
            if total == 0:
                problems.append("%s coverage: no points" % kind)
            elif 100 * covered < target * total:
                problems.append("%s coverage below %.0f%%, the tool gives '%s'" %
                                (kind, target, " ".join(totals[kind][2].split())))
    if "user" in totals:
        covered, total = totals["user"][:2]
        if total == 0:
            problems.append("no cover point in the data")
        elif covered != total:
            problems.append("cover points missed, the tool gives '%s'" %
                            " ".join(totals["user"][2].split()))

    lines.append("")
    lines.append("tests merged: %d" % len(dats))
    lines += problems
    lines.append("coverage: %s" % ("FAIL" if problems else "PASS"))
    with open(os.path.join(args.report, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    print("annotated sources in %s, marked lines in %s" %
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
    report_parser.add_argument("--known", required=True)
    report_parser.add_argument("--config", required=True)
    report_parser.add_argument("--rtl-list", required=True)
    report_parser.add_argument("--no-points", nargs="*", default=[])
    args = parser.parse_args()
    try:
        return run(args) if args.command == "run" else report(args)
    except ValueError as error:
        print("coverage: %s" % error)
        return 1


if __name__ == "__main__":
    sys.exit(main())
