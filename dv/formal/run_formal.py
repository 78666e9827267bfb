#!/usr/bin/env python3
"""Run every task of the SymbiYosys files here and print one line per proof."""

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))


def sby(*arguments):
    return subprocess.run(["sby", *arguments], capture_output=True, text=True, check=True,
                          cwd=HERE).stdout


def proofs():
    # Proof name is the harness name without its prefix, then the task. The
    # scheduler harnesses take longest, so they go first.
    for path in sorted(glob.glob(os.path.join(HERE, "nat_formal_*.sby")), reverse=True):
        harness = os.path.basename(path)[len("nat_formal_"):-len(".sby")]
        for task in sby("--dumptasks", path).split():
            config = sby("--dumpcfg", path, task)
            # A task line overrides the common one, and comes later
            mode = re.findall(r"^mode\s+(\S+)", config, re.M)
            depth = re.findall(r"^depth\s+(\d+)", config, re.M)
            yield f"{harness}_{task}", path, task, mode[-1], depth[-1] if depth else "-"


def run_proof(name, path, task, mode, depth, build, limit):
    work = os.path.join(build, name)
    shutil.rmtree(work, ignore_errors=True)
    start = time.monotonic()
    with open(os.path.join(build, name + ".log"), "w+") as log:
        process = subprocess.Popen(["sby", "-f", "-d", work, path, task], stdout=log,
                                   stderr=subprocess.STDOUT, cwd=HERE, start_new_session=True)
        try:
            process.wait(timeout=limit)
            log.seek(0)
            done = re.findall(r"DONE \((\w+), rc=\d+\)", log.read())
            verdict = done[-1] if done else "ERROR"
        except subprocess.TimeoutExpired:
            # The solvers run in the session of sby, so stop them all
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            verdict = "TIMEOUT"
    return f"{name:32s} mode {mode:6s} depth {depth:>3s} {time.monotonic() - start:6.0f} s  {verdict}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--limit", type=int, default=900, help="seconds per proof")
    parser.add_argument("--proof", action="append", help="run only these proofs")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("formal: sby not found")
        return 1
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    selected = [proof for proof in proofs() if not args.proof or proof[0] in args.proof]
    if not selected:
        print("formal: no proof selected")
        return 1

    passed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_proof, *proof, build, args.limit) for proof in selected]
        for future in concurrent.futures.as_completed(futures):
            line = future.result()
            passed += line.endswith("  PASS")
            print(line, flush=True)

    print(f"{passed} passed, {len(selected) - passed} failed, errored or out of time")
    return 0 if passed == len(selected) else 1


if __name__ == "__main__":
    sys.exit(main())
