#!/usr/bin/env python3
"""Run the SymbiYosys proofs and print one line per proof."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))

# Proof name, sby file, task. Mode and depth come from the task's own configuration.
PROOFS = [
    ("desc_conservation", "nat_formal_desc.sby", "conservation"),
    ("desc_unique", "nat_formal_desc.sby", "unique"),
    ("desc_order", "nat_formal_desc.sby", "order"),
    ("egress_order_2x2", "nat_formal_egress.sby", "order_2x2"),
    ("egress_early_2x2", "nat_formal_egress.sby", "early_2x2"),
    ("egress_early_1x4", "nat_formal_egress.sby", "early_1x4"),
    ("egress_priority_2x2", "nat_formal_egress.sby", "priority_2x2"),
    ("egress_priority_1x4", "nat_formal_egress.sby", "priority_1x4"),
    ("egress_bound_1x4", "nat_formal_egress.sby", "bound_1x4"),
    ("egress_cover_2x2", "nat_formal_egress.sby", "cover_2x2"),
    ("egress_bound_cover_1x4", "nat_formal_egress.sby", "bound_cover_1x4"),
    ("egress_rearm_cover_2x2", "nat_formal_egress.sby", "rearm_cover_2x2"),
    ("egress_rearm_cover_1x4", "nat_formal_egress.sby", "rearm_cover_1x4"),
    ("sched_forwarding_2x2", "nat_formal_sched.sby", "forwarding"),
    ("sched_forwarding_cover_2x2", "nat_formal_sched.sby", "cover"),
]


def task_config(sby_file, task):
    dump = subprocess.run(
        ["sby", "--dumpcfg", sby_file, task], capture_output=True, text=True, check=True
    ).stdout
    # A task line overrides the common one, and comes later
    mode = re.findall(r"^mode\s+(\S+)", dump, re.M)
    depth = re.findall(r"^depth\s+(\d+)", dump, re.M)
    return (mode[-1] if mode else "?", depth[-1] if depth else "-")


def run_proof(name, sby_name, task, build, limit):
    sby_file = os.path.join(HERE, sby_name)
    work = os.path.join(build, name)
    shutil.rmtree(work, ignore_errors=True)
    log_path = os.path.join(build, name + ".log")
    mode, depth = task_config(sby_file, task)
    start = time.monotonic()
    verdict = "ERROR"
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            ["sby", "-f", "-d", work, sby_file, task],
            stdout=log,
            stderr=subprocess.STDOUT,
            cwd=HERE,
            start_new_session=True,
        )
        try:
            process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            verdict = "UNDECIDED (time limit)"
    elapsed = time.monotonic() - start
    if verdict == "ERROR":
        with open(log_path) as log:
            text = log.read()
        done = re.findall(r"DONE \((\w+), rc=\d+\)", text)
        status = done[-1] if done else "ERROR"
        verdict = {"PASS": "PASS", "FAIL": "FAIL", "UNKNOWN": "UNDECIDED"}.get(status, "ERROR")
    return name, mode, depth, elapsed, verdict


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--limit", type=int, default=330, help="seconds per proof")
    parser.add_argument("--proof", action="append", help="run only these proofs")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("formal: sby not found")
        return 1
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    selected = [p for p in PROOFS if not args.proof or p[0] in args.proof]
    if not selected:
        print("formal: no proof selected")
        return 1

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_proof, *p, build, args.limit) for p in selected]
        for future in concurrent.futures.as_completed(futures):
            name, mode, depth, elapsed, verdict = future.result()
            results.append(verdict)
            print(f"{name:32s} mode {mode:6s} depth {depth:>3s} {elapsed:6.0f} s  {verdict}",
                  flush=True)

    passed = sum(verdict == "PASS" for verdict in results)
    print(f"{passed} passed, {len(results) - passed} failed or undecided")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
