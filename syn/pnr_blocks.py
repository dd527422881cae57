#!/usr/bin/env python3
"""Lays out several blocks with make pnr BLOCK=..., as many at a time as the memory budget allows."""
import argparse
import os
import pathlib
import re
import subprocess
import sys
import time

# Peak resident memory of each layout in GiB, from the flow logs of its last layout with a margin.
# A block that is not listed runs alone.
PEAK_GIB = {
    "htd_llr_loader": 16.5,
    "htd_siso": 11.5,
    "htd_siso_array": 8.0,
    "htd_ram_1r1w_DEPTH_24_WIDTH_128": 7.5,
    "htd_regs": 7.5,
    "htd_crc": 7.0,
    "htd_perm_net": 6.0,
    "htd_ext_mem": 5.0,
    "htd_output": 2.5,
    "htd_ram_1r1w_DEPTH_768_WIDTH_60": 2.0,
    "htd_qpp_agu": 1.5,
    "htd_iter_ctrl": 1.5,
    "htd_reset_sync_NUM_PORTS_2": 1.0,
}


def make_args(name):
    """BLOCK and BLOCK_PARAMS of a layout name such as htd_ram_1r1w_DEPTH_24_WIDTH_128."""
    match = re.fullmatch(r"(htd_[a-z0-9_]*?[a-z0-9])((?:_[A-Z][A-Z_]*_[0-9]+)*)", name)
    if not match:
        sys.exit(f"pnr_blocks: cannot split {name} into a module and its parameters")
    params = re.findall(r"_([A-Z][A-Z_]*)_([0-9]+)", match.group(2))
    return [f"BLOCK={match.group(1)}",
            "BLOCK_PARAMS=" + " ".join(f"{key} {value}" for key, value in params)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=pathlib.Path, required=True, help="layout tree")
    parser.add_argument("--memory", type=float, required=True, help="budget in GiB")
    parser.add_argument("--make-arg", action="append", default=[], help="passed to each make")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    args.work.mkdir(parents=True, exist_ok=True)
    pending = list(args.blocks)
    running = {}
    failed = []
    while pending or running:
        used = sum(PEAK_GIB.get(name, args.memory) for name, _ in running.values())
        for name in list(pending):
            peak = PEAK_GIB.get(name, args.memory)
            if running and used + peak > args.memory:
                continue
            log = args.work / f"htd_pnr_{name}.log"
            command = ["make", "--no-print-directory", "pnr", *make_args(name), *args.make_arg]
            print(f"{time.strftime('%H:%M:%S')} start {name} ({peak} GiB), log {log}", flush=True)
            with log.open("w") as output:
                process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT)
            running[process.pid] = (name, log)
            pending.remove(name)
            used += peak
        pid, status = os.wait()
        name, log = running.pop(pid)
        code = os.waitstatus_to_exitcode(status)
        print(f"{time.strftime('%H:%M:%S')} {'done' if code == 0 else 'FAILED'} {name}", flush=True)
        if code != 0:
            failed.append(name)
            tail = log.read_text(errors="replace").splitlines()
            print("\n".join(f"  {line}" for line in tail[-15:]), flush=True)

    if failed:
        print(f"pnr_blocks: {len(failed)} of {len(args.blocks)} layouts failed: {' '.join(failed)}")
        return 1
    print(f"pnr_blocks: {len(args.blocks)} layouts passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
