#!/usr/bin/env python3
"""Run the listed tests in the simulator and judge each from its log."""

import argparse
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from collections import deque, namedtuple
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

DV = Path(__file__).resolve().parent
ROOT = DV.parent
LOG_LIMIT = 64 << 20
LOG_TAIL = 200
JUDGING = re.compile(rb"(?:TEST |METRIC |INFO test |FATAL|%Fatal)")
Test = namedtuple("Test", "name seeds random_init top filelist", defaults=("nat_tb", "dv/tb.f"))


def bench_test(test):
    # A run of a test on a second file list of its bench is named test.variant
    return test.name.partition(".")[0]


def bench_name(test):
    return Path(test.filelist).stem


def read_list(path):
    # name seed [seed...] [random-init] [@ top filelist], where name may be test.variant
    tests = []
    for line in Path(path).read_text().splitlines():
        words, _, bench = line.split("#", 1)[0].partition("@")
        words, bench = words.split(), bench.split()
        if words:
            if bench and len(bench) != 2:
                raise SystemExit(f"{path}: expected '@ top filelist' in: {line}")
            seeds = [int(word) for word in words[1:] if word != "random-init"] or [1]
            tests.append(Test(words[0], seeds, "random-init" in words, *bench))
    return tests


def read_known(paths):
    known = {}
    for path in paths:
        for line in Path(path).read_text().splitlines():
            name, _, reason = line.split("#", 1)[0].strip().partition(" ")
            if name:
                known[name] = reason.strip() or "no reason given"
    return known


def copy_output(stream, out):
    # A failing run can print gigabytes of assertion messages. Past LOG_LIMIT bytes we
    # keep only the lines that judge a run and the last lines before it ends.
    written, tail = 0, deque(maxlen=LOG_TAIL)
    for line in iter(stream.readline, b""):
        if written < LOG_LIMIT:
            out.write(line)
            written += len(line)
            if written >= LOG_LIMIT:
                out.write(b"# log cut here, only the judging lines and the last lines follow\n")
        elif JUDGING.match(line):
            out.write(line)
        else:
            tail.append(line)
    if tail:
        out.write(b"# last lines\n" + b"".join(tail))


def run(template, log, timeout, **fields):
    # Only the named fields are replaced, so other braces in the template survive
    for name, value in fields.items():
        template = template.replace("{" + name + "}", str(value))
    with open(log, "ab") as out:
        out.write(f"# {template}\n".encode())
        out.flush()
        try:
            process = subprocess.Popen(shlex.split(template), cwd=ROOT, stdout=subprocess.PIPE,
                                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                       start_new_session=True)
        except OSError as error:
            out.write(f"ERROR {error}\n".encode())
            return 127
        copier = threading.Thread(target=copy_output, args=(process.stdout, out))
        copier.start()
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
        copier.join()
        return code


def build(test, folder, timeout):
    # Simulators that compile ahead (NAT_SIM_BUILD) build each bench once
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "build.log"
    log.unlink(missing_ok=True)
    if "NAT_SIM_BUILD" not in os.environ:
        return ""
    started = time.time()
    code = run(os.environ["NAT_SIM_BUILD"], log, timeout, build=folder, top=test.top,
               filelist=ROOT / test.filelist)
    print(f"BUILD {bench_name(test)} in {time.time() - started:.0f} s", flush=True)
    return "" if code == 0 else f"build of {bench_name(test)} failed (log {log})"


def scan(log, name, metrics=None):
    # The log is read a line at a time and only the lines that judge the run are kept
    failed, error, passed = "", [], False
    with open(log, errors="replace") as text:
        for line in text:
            if line.startswith("TEST "):
                if not failed and re.match(rf"TEST FAILED {re.escape(name)}\b", line):
                    failed = line.rstrip()
                passed = passed or line.rstrip() == f"TEST PASSED {name}"
            elif not error and re.match(r"(?:ERROR|%Error|MODEL ERROR|TB ERROR)", line):
                error = [line.rstrip()]
            elif metrics is not None and line.startswith("METRIC "):
                metrics.append(line.rstrip())
    return failed, error, passed


def judge(test, seed, logs, timeout, metrics):
    stem = logs / f"{test.name}_{seed}"
    log = logs / f"{stem.name}.log"
    for stale in logs.glob(f"{stem.name}.*"):
        stale.unlink()
    options = os.environ.get("NAT_SIM_RANDOM_INIT", "") if test.random_init else ""
    if test.random_init and not options:
        return "random-init asked for, but NAT_SIM_RANDOM_INIT is not set"
    code = run(os.environ["NAT_SIM_CMD"], log, timeout, build=logs.parent / bench_name(test),
               run=stem, top=test.top, filelist=ROOT / test.filelist, seed=seed,
               options=options.replace("{seed}", str(seed)),
               plusargs=f"+TEST={bench_test(test)} +SEED={seed} +RATE_LOG={stem}.rates")
    failed, error, passed = scan(log, bench_test(test), metrics)
    if code is None:
        return f"timed out after {timeout} s"
    if failed or code != 0:
        return failed or " ".join([f"exit code {code}", *error])
    if not passed:
        return "no TEST PASSED line"
    if test.top != "nat_tb":
        return ""

    # Every stream the test offered against its (b, r) curve, one rate log per reset
    parts = sorted(logs.glob(f"{stem.name}.rates*"))
    if not parts:
        return "no rate log written"
    for part in parts:
        check = subprocess.run([sys.executable, DV / "checkers" / "nat_rate_check.py",
                                "--allow-empty", part], capture_output=True, text=True)
        with open(log, "a") as out:
            out.write(f"# rate check of {part.name}\n{check.stdout}{check.stderr}")
        metrics += re.findall(r"^METRIC .*$", check.stdout, re.M)
        if check.returncode != 0:
            lines = re.findall(r"^.*(?:VIOLATION|ERROR).*$", check.stdout + check.stderr, re.M)
            return f"rate check of {part.name}: {(lines or [check.returncode])[0]}"
    return ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", help="run only this test")
    parser.add_argument("--seed", type=int, help="run only this seed")
    parser.add_argument("--build", default="build/test", help="build and log folder")
    parser.add_argument("--list", nargs="*", help="test lists (default: dv/tests/test_list*.txt)")
    parser.add_argument("--known", nargs="*",
                        help="known issues (default: dv/tests/known_issues*.txt)")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per run")
    parser.add_argument("--jobs", type=int, default=1, help="runs at once")
    args = parser.parse_args()

    lists = args.list or sorted((DV / "tests").glob("test_list*.txt"))
    tests = [test for path in lists for test in read_list(path)]
    known = read_known(sorted((DV / "tests").glob("known_issues*.txt"))
                       if args.known is None else args.known)
    if args.test:
        tests = [test for test in tests if test.name == args.test]
        # An unlisted test runs on the top-level bench, but a variant only on its listed bench
        if not tests and args.seed is not None and "." not in args.test:
            tests = [Test(args.test, [], False)]
    if args.seed is not None:
        tests = [test._replace(seeds=[args.seed]) for test in tests]
    runs = [(test, seed) for test in tests for seed in test.seeds]
    if "NAT_SIM_CMD" not in os.environ or not runs:
        print("NAT_SIM_CMD is not set" if runs else "no listed test to run")
        print("0 passed, 1 failed")
        return 1

    folder = Path(args.build).resolve()
    logs = folder / "logs"
    logs.mkdir(parents=True, exist_ok=True)

    def one(test, seed, built):
        started = time.time()
        found = []
        reason = built or judge(test, seed, logs, args.timeout, found)
        return test, seed, reason, found, time.time() - started

    # The runs of a bench start as soon as its own build is done, so the runs of the
    # small benches fill the machine while the top-level bench still compiles
    counts = {"PASS ": 0, "FAIL ": 0, "KNOWN": 0}
    metrics = []
    benches = {}
    for test in tests:
        first = benches.setdefault(bench_name(test), test)
        if (first.top, first.filelist) != (test.top, test.filelist):
            raise SystemExit(f"two benches are named {bench_name(test)}, after their file lists")
    with ThreadPoolExecutor(max_workers=len(benches)) as builds, \
            ThreadPoolExecutor(max_workers=args.jobs) as pool:
        building = {builds.submit(build, test, folder / bench, args.timeout): bench
                    for bench, test in benches.items()}
        pending = set(building)
        while pending:
            done, pending = wait(pending, return_when=FIRST_COMPLETED)
            for future in done:
                if future in building:
                    built = future.result()
                    pending |= {pool.submit(one, test, seed, built) for test, seed in runs
                                if bench_name(test) == building[future]}
                    continue
                test, seed, reason, found, elapsed = future.result()
                log = logs / f"{test.name}_{seed}.log"
                note = f"  (known issue: {known[test.name]})" if test.name in known else ""
                status = "PASS " if not reason else "KNOWN" if note else "FAIL "
                counts[status] += 1
                detail = f"  {elapsed:.0f} s" if not reason else f": {reason}  (log {log})"
                print(f"{status} {test.name} seed {seed}{detail}{note}", flush=True)
                metrics += [f"{test.name} seed {seed}: {line}" for line in found]

    # Measured figures with their targets
    for line in metrics:
        print(line)
    if counts["KNOWN"]:
        print(f"{counts['KNOWN']} known issues failed")
    print(f"{counts['PASS ']} passed, {counts['FAIL ']} failed")
    return 1 if counts["FAIL "] else 0


if __name__ == "__main__":
    sys.exit(main())
