#!/usr/bin/env python3
"""Run the top-level tests and judge each from its log."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

DV = Path(__file__).resolve().parent
ROOT = DV.parent
TOP = "nat_tb"


class Test:
    """One line of a test list: name, seeds, options and the bench it runs on."""

    def __init__(self, name, seeds, random_init=False, top=TOP, filelist="dv/tb.f"):
        self.name = name
        self.seeds = seeds
        self.random_init = random_init
        self.top = top
        self.filelist = filelist

    @property
    def unit(self):
        return self.top != TOP


def read_list(path):
    # name seed [seed...] [random-init] [@ top filelist]
    tests = []
    for line in path.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        bench = []
        if "@" in words:
            at = words.index("@")
            words, bench = words[:at], words[at + 1:]
            if len(bench) != 2:
                raise SystemExit(f"{path}: expected '@ top filelist' in: {line}")
        random_init = "random-init" in words
        words = [word for word in words if word != "random-init"]
        seeds = [int(word) for word in words[1:]] or [1]
        tests.append(Test(words[0], seeds, random_init, *bench))
    return tests


def read_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split("#", 1)[0].split(None, 1)
            if words:
                known[words[0]] = words[1].strip() if len(words) > 1 else "no reason given"
    return known


def expand(template, fields):
    # Only the named fields are replaced, so shell braces in the template survive
    for name, value in fields.items():
        template = template.replace("{" + name + "}", value)
    return template


def run_one(test, seed, build, timeout):
    name = test.name
    logs = build / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    log = logs / f"{name}_{seed}.log"
    rates = logs / f"{name}_{seed}.rates"
    for stale in logs.glob(f"{name}_{seed}.rates*"):
        stale.unlink()

    plusargs = f"+TEST={name} +SEED={seed} +RATE_LOG={rates}"
    options = ""
    if test.random_init:
        options = expand(os.environ.get("NAT_SIM_RANDOM_INIT", ""), {"seed": str(seed)})
        if not options:
            return False, "random-init asked for, but NAT_SIM_RANDOM_INIT is not set", log, 0.0
    fields = {
        "filelist": str(ROOT / test.filelist),
        "top": test.top,
        "seed": str(seed),
        "plusargs": plusargs,
        "build": str(build / test.top),
        "options": options,
    }
    c_template = os.environ.get("NAT_SIM_C_ARGS", "")
    c_args = expand(c_template, {"cfile": str(DV / "fw" / "nat_fw.c"), "swdir": str(ROOT / "sw")})
    fields["cargs"] = c_args
    command = expand(os.environ["NAT_SIM_CMD"], fields)
    if c_args and "{cargs}" not in os.environ["NAT_SIM_CMD"]:
        command += " " + c_args

    started = time.time()
    try:
        with open(log, "w") as out:
            out.write(f"# {command}\n")
            out.flush()
            result = subprocess.run(command, shell=True, cwd=ROOT, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        return False, f"timed out after {timeout} s", log, time.time() - started
    elapsed = time.time() - started

    text = log.read_text(errors="replace")
    failed = re.search(rf"^TEST FAILED {re.escape(name)}\b.*$", text, re.M)
    passed = re.search(rf"^TEST PASSED {re.escape(name)}\s*$", text, re.M)
    if failed:
        return False, failed.group(0), log, elapsed
    if code != 0:
        errors = re.findall(r"^(?:ERROR|%Error|MODEL ERROR|TB ERROR).*$", text, re.M)
        detail = f": {errors[0]}" if errors else ""
        return False, f"exit code {code}{detail}", log, elapsed
    if not passed:
        return False, "no TEST PASSED line", log, elapsed
    if test.unit:
        return True, "", log, elapsed

    # Rate conformance of every stream the test offered, one log per reset
    checker = DV / "checkers" / "nat_rate_check.py"
    if not rates.exists():
        return False, "no rate log written", log, elapsed
    if not checker.exists():
        return False, "rate checker missing", log, elapsed
    for part in sorted(logs.glob(f"{name}_{seed}.rates*")):
        check = subprocess.run([sys.executable, str(checker), "--allow-empty", str(part)],
                               cwd=ROOT, capture_output=True, text=True)
        with open(log, "a") as out:
            out.write(f"# rate check of {part.name}\n")
            out.write(check.stdout)
            out.write(check.stderr)
        if check.returncode != 0:
            lines = [line for line in (check.stdout + check.stderr).splitlines()
                     if "VIOLATION" in line or "ERROR" in line]
            first = lines[0] if lines else f"exit code {check.returncode}"
            return False, f"rate check of {part.name}: {first}", log, elapsed
    return True, "", log, elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", help="run only this test")
    parser.add_argument("--seed", type=int, help="run only this seed")
    parser.add_argument("--build", default=str(ROOT / "build" / "test"),
                        help="build and log folder")
    parser.add_argument("--list", nargs="*", help="test lists (default: dv/tests/test_list*.txt)")
    parser.add_argument("--known", nargs="*", help="known issues (default: dv/tests/known_issues*.txt)")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per run")
    parser.add_argument("--jobs", type=int, default=1, help="runs at once")
    args = parser.parse_args()

    if "NAT_SIM_CMD" not in os.environ:
        print("NAT_SIM_CMD is not set, so no test can run")
        print("0 passed, 1 failed")
        return 1

    lists = args.list or sorted(str(path) for path in (DV / "tests").glob("test_list*.txt"))
    known_files = args.known or sorted(str(path) for path in (DV / "tests").glob("known_issues*.txt"))
    tests = [test for path in lists for test in read_list(Path(path))]
    known = {}
    for path in known_files:
        known.update(read_known(Path(path)))
    if args.test:
        listed = {test.name: test for test in tests}
        if args.test not in listed and args.seed is None:
            print(f"test {args.test} is not in the test list")
            print("0 passed, 1 failed")
            return 1
        test = listed.get(args.test, Test(args.test, []))
        if args.seed is not None:
            test.seeds = [args.seed]
        tests = [test]
    elif args.seed is not None:
        for test in tests:
            test.seeds = [args.seed]

    build = Path(args.build).resolve()
    runs = [(test, seed) for test in tests for seed in test.seeds]
    passed = 0
    failed = 0
    known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, test, seed, build, args.timeout) for test, seed in runs]
        for (test, seed), future in zip(runs, futures):
            name = test.name
            ok, reason, log, elapsed = future.result()
            if ok:
                passed += 1
                note = f"  (listed as known issue: {known[name]})" if name in known else ""
                print(f"PASS  {name} seed {seed}  {elapsed:.0f} s{note}", flush=True)
            elif name in known:
                known_failed += 1
                print(f"KNOWN {name} seed {seed}: {reason}  (known issue: {known[name]}; "
                      f"log {log})", flush=True)
            else:
                failed += 1
                print(f"FAIL  {name} seed {seed}: {reason}  (log {log})", flush=True)

    if known_failed:
        print(f"{known_failed} known issues failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
