#!/usr/bin/env python3
import argparse
import hashlib
import shlex
import subprocess
import sys
import time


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
    known = {}
    try:
        with open(path) as handle:
            for line in handle:
                name, _, reason = line.partition("#")
                name = name.strip()
                if name and not reason.strip():
                    sys.exit("known failure %s has no reason" % name)
                if name:
                    known[name] = reason.strip()
    except FileNotFoundError:
        pass
    return known


# RANDOM INITIAL STATE
# Every flop and RAM word starts from a random value. Its seed follows from the test name and the
# testbench seed, so that a run repeats exactly, and dv/random_state.mk derives it the same way.
STATE_RESET = "+verilator+rand+reset+2"


def state_seed(text):
    return int(hashlib.sha256(text.encode()).hexdigest()[:8], 16) % 2147483646 + 1


def test_arguments(name, plusargs):
    """Returns the plusargs of a list entry with its testbench seed and initial state added."""
    arguments = list(plusargs)
    seeds = [arg for arg in arguments if arg.startswith("+seed=")]
    if not seeds:
        seeds = ["+seed=1"]
        arguments += seeds
    if not any(arg.startswith("+verilator+seed+") for arg in arguments):
        seed = seeds[0].split("=", 1)[1]
        arguments.append("+verilator+seed+%d" % state_seed("%s %s" % (name, seed)))
    if STATE_RESET not in arguments:
        arguments.append(STATE_RESET)
    return arguments


def state_of(arguments):
    return [arg for arg in arguments if arg.startswith("+verilator+seed+")][-1].rpartition("+")[2]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("list")
    parser.add_argument("--binary", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--timeout", type=float, default=900)
    args = parser.parse_args()

    known = read_known(args.known)
    passed = failed = unexpected = 0
    for name, plusargs in read_list(args.list):
        test = name.split(":")[0]
        arguments = [args.binary, "+test=" + test] + test_arguments(name, plusargs)
        state = "state=" + state_of(arguments)
        start = time.time()
        try:
            result = subprocess.run(arguments, capture_output=True, text=True,
                                    timeout=args.timeout)
            output = result.stdout + result.stderr
            ok = result.returncode == 0 and "\nPASS " in "\n" + output
        except subprocess.TimeoutExpired:
            output = "FAIL wall-clock time-out after %.0f s" % args.timeout
            ok = False
        elapsed = time.time() - start
        verdict = [line for line in output.splitlines()
                   if line.startswith("PASS ") or line.startswith("FAIL ")]
        summary = verdict[-1] if verdict else (output.strip().splitlines() or ["no output"])[-1]
        # A known failure counts only when the test itself reported it, never on a crash or
        # a time-out.
        reported = bool(verdict) and verdict[-1].startswith("FAIL ")
        if ok:
            passed += 1
            extra = "  (listed as known failure, now passes)" if name in known else ""
            print("PASS   %-28s %6.1fs  %s%s" % (name, elapsed, state, extra))
        else:
            failed += 1
            if name in known and reported:
                print("KNOWN  %-28s %6.1fs  %s  %s  [%s]" % (name, elapsed, state, summary,
                                                             known[name]))
            else:
                unexpected += 1
                print("FAIL   %-28s %6.1fs  %s  %s" % (name, elapsed, state, summary))
                details = [line.strip() for line in output.splitlines()
                           if line.startswith("  ")]
                for line in details[:6]:
                    print("       " + line)
                print("       rerun: " + " ".join(shlex.quote(arg) for arg in arguments))
        sys.stdout.flush()
    if failed != unexpected:
        print("known failures: %d" % (failed - unexpected))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if unexpected or passed + failed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
