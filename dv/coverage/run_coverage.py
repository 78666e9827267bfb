#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the top-level tests in Verilator."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parent
ROOT = DV.parent
sys.path.insert(0, str(DV))
import run_tests  # noqa: E402

TOP = "nat_tb"
COVER_FILE = "dv/tb/nat_cover.sv"
# The testbench compiles into one very large coroutine, which takes gcc several
# times longer at -Os than at -O0, so the C++ is built unoptimized.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal",
    "--coverage-line", "--coverage-user", "-CFLAGS", "-O0",
]


def build(obj, jobs):
    log = obj.parent / "verilator_build.log"
    command = ["verilator", *VERILATOR_FLAGS, "--build-jobs", str(jobs), "-j", str(jobs),
               str(HERE / "coverage.vlt"), "-F", str(DV / "tb.f"), "--top-module", TOP,
               "-Mdir", str(obj)]
    print("build:", shlex.join(command), flush=True)
    started = time.time()
    with open(log, "w") as out:
        result = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    binary = obj / f"V{TOP}"
    if result.returncode != 0 or not binary.exists():
        print(f"build failed with exit code {result.returncode}, see {log}")
        return None
    print(f"build done in {time.time() - started:.0f} s", flush=True)
    return binary


def run_all(binary, runs, jobs, timeout):
    # The runner expands {build} per run, so each run writes its own coverage file
    os.environ["NAT_SIM_CMD"] = (f"{shlex.quote(str(binary))} +verilator+seed+{{seed}} "
                                 "+verilator+coverage+file+{build}/coverage.dat {options} {plusargs}")
    os.environ["NAT_SIM_C_ARGS"] = ""
    os.environ["NAT_SIM_RANDOM_INIT"] = "+verilator+rand+reset+2"
    lists = sorted((DV / "tests").glob("test_list*.txt"))
    known = {}
    for path in sorted((DV / "tests").glob("known_issues*.txt")):
        known.update(run_tests.read_known(path))
    tests = []
    for path in lists:
        for test in run_tests.read_list(path):
            # Unit benches are other tops, measured by their own tests and not by this build
            if test.top != TOP:
                print(f"SKIP  {test.name}: unit bench {test.top}, not in this build")
                continue
            tests.extend((test, seed) for seed in test.seeds)
    if not tests:
        print("no test found in the test lists")
        return [], 1

    def one(entry):
        test, seed = entry
        folder = runs / f"{test.name}_{seed}"
        data = folder / TOP / "coverage.dat"
        if data.exists():
            data.unlink()
        data.parent.mkdir(parents=True, exist_ok=True)
        ok, reason, log, elapsed = run_tests.run_one(test, seed, folder, timeout)
        return test.name, seed, ok, reason, log, elapsed, data

    merged = []
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for name, seed, ok, reason, log, elapsed, data in pool.map(one, tests):
            if ok:
                status = "PASS "
            elif name in known:
                status = "KNOWN"
            else:
                status = "FAIL "
                failed += 1
            note = f": {reason}" if reason else ""
            print(f"{status} {name} seed {seed}  {elapsed:.0f} s{note}", flush=True)
            # Failed runs stop at $fatal and leave no coverage file
            if data.exists():
                merged.append(data)
            elif ok:
                print(f"FAIL  {name} seed {seed}: passed but wrote no coverage file ({log})")
                failed += 1
    return merged, failed


def parse_points(path):
    points = []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            raise ValueError(f"unparsed coverage line: {line[:120]}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def line_set(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in line.split(" | ", 2)]
        if len(parts) != 3 or not all(parts):
            raise ValueError(f"{path.name} line {number}: expected 'file | match | reason'")
        pattern, match, reason = parts
        if match != "*" and not (match.startswith("/") and match.endswith("/") and len(match) > 2):
            raise ValueError(f"{path.name} line {number}: match is * or /regex/")
        regex = None if match == "*" else re.compile(match[1:-1])
        rules.append({"line": number, "file": pattern, "regex": regex, "reason": reason,
                      "used": 0})
    return rules


def excluded(rules, relative, source_line):
    for rule in rules:
        if not fnmatch.fnmatch(relative, rule["file"]):
            continue
        if rule["regex"] is None or rule["regex"].search(source_line):
            rule["used"] += 1
            return True
    return False


def uncovered_blocks(lines):
    blocks = []
    for number in sorted(lines):
        if blocks and number == blocks[-1][1] + 1:
            blocks[-1][1] = number
        else:
            blocks.append([number, number])
    return sorted(blocks, key=lambda block: block[0] - block[1])


def report(points, rules, target, out):
    files = {}
    covers = []
    sources = {}
    for point in points:
        name = point.get("f", "")
        kind = point.get("t", "")
        path = Path(name)
        if not path.is_absolute():
            path = (ROOT / path).resolve()
        try:
            relative = str(path.resolve().relative_to(ROOT))
        except ValueError:
            continue
        if relative == COVER_FILE and kind in ("user", "covergroup"):
            covers.append(point)
            continue
        if kind not in ("line", "branch") or not relative.startswith("rtl/"):
            continue
        if relative not in sources:
            sources[relative] = path.read_text(errors="replace").splitlines()
        text = sources[relative]
        first = int(point.get("l", "0"))
        source_line = text[first - 1] if 0 < first <= len(text) else ""
        entry = files.setdefault(relative, {"lines": {}, "blocks": {}, "branches": {},
                                            "excluded": 0})
        if excluded(rules, relative, source_line):
            entry["excluded"] += 1
            continue
        # Each parameter set of a module has its own points, so counts are summed per source block
        key = (first, point.get("n", ""), point.get("o", ""), point.get("S", ""))
        group = entry["blocks"] if kind == "line" else entry["branches"]
        group[key] = group.get(key, 0) + point["count"]

    for entry in files.values():
        for (first, _, _, span), count in entry["blocks"].items():
            for number in line_set(span) or {first}:
                # A line counts as covered only when every block on it ran
                entry["lines"][number] = entry["lines"].get(number, True) and count > 0

    ok = True
    total_lines = [0, 0]
    total_branches = [0, 0]

    # A file without branches reads 100%, but an empty total is a failure
    def percent(hit, count):
        return 100.0 * hit / count if count else 100.0

    out.append("Line and branch coverage of the RTL")
    out.append(f"{'file':34} {'lines':>15} {'branches':>15} {'excluded':>9}")
    for relative in sorted(files):
        entry = files[relative]
        lines_hit = sum(entry["lines"].values())
        branches_hit = sum(1 for count in entry["branches"].values() if count > 0)
        total_lines[0] += lines_hit
        total_lines[1] += len(entry["lines"])
        total_branches[0] += branches_hit
        total_branches[1] += len(entry["branches"])
        out.append(f"{relative:34} {lines_hit:5}/{len(entry['lines']):<5} "
                   f"{percent(lines_hit, len(entry['lines'])):5.1f}% "
                   f"{branches_hit:5}/{len(entry['branches']):<5} "
                   f"{percent(branches_hit, len(entry['branches'])):5.1f}% "
                   f"{entry['excluded']:9}")
    line_total = percent(*total_lines) if total_lines[1] else 0.0
    branch_total = percent(*total_branches) if total_branches[1] else 0.0
    out.append(f"{'total':34} {total_lines[0]:5}/{total_lines[1]:<5} {line_total:5.1f}% "
               f"{total_branches[0]:5}/{total_branches[1]:<5} {branch_total:5.1f}%")
    out.append(f"METRIC coverage_lines {line_total:.1f} % target >= {target}")
    out.append(f"METRIC coverage_branches {branch_total:.1f} % target >= {target}")
    if not files:
        out.append("ERROR no RTL coverage point found")
        ok = False
    if line_total < target or branch_total < target:
        ok = False

    out.append("")
    out.append("Largest uncovered line ranges")
    for relative in sorted(files):
        entry = files[relative]
        missed = {number for number, hit in entry["lines"].items() if not hit}
        branch_lines = {key[0] for key, count in entry["branches"].items() if count == 0}
        for low, high in uncovered_blocks(missed)[:4]:
            text = sources[relative][low - 1].strip() if low <= len(sources[relative]) else ""
            out.append(f"  {relative}:{low}-{high}  {text[:70]}")
        if branch_lines:
            shown = ", ".join(str(number) for number in sorted(branch_lines)[:12])
            out.append(f"  {relative}: branches never taken on lines {shown}")

    for rule in rules:
        if rule["used"] == 0:
            out.append(f"ERROR exclusion on line {rule['line']} matches nothing: {rule['file']}")
            ok = False

    out.append("")
    out.append("Cover points of the test plan")
    covered = 0
    for point in sorted(covers, key=lambda point: point.get("h", "")):
        name = point.get("h", "?")
        if point["count"] > 0:
            covered += 1
        else:
            out.append(f"  MISSED {name}")
    out.append(f"  {covered} of {len(covers)} cover points hit")
    out.append(f"METRIC cover_points_missed {len(covers) - covered} points target == 0")
    if not covers:
        out.append("ERROR no cover point found in the coverage database")
        ok = False
    elif covered != len(covers):
        ok = False
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"),
                        help="build, run and report folder")
    parser.add_argument("--jobs", type=int, default=min(os.cpu_count() or 2, 8),
                        help="parallel compile and run jobs")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per run")
    parser.add_argument("--target", type=float, default=90.0, help="line and branch target in %%")
    parser.add_argument("--no-build", action="store_true",
                        help="run the binary of an earlier build")
    parser.add_argument("--report-only", action="store_true",
                        help="report on the merged database of an earlier run")
    args = parser.parse_args()

    started = time.time()
    folder = Path(args.build).resolve()
    folder.mkdir(parents=True, exist_ok=True)
    merged = folder / "coverage.dat"
    failed = 0
    try:
        rules = read_exclusions(HERE / "exclusions.txt")
    except (OSError, ValueError) as error:
        print(f"ERROR {error}")
        return 1

    if not args.report_only:
        if args.no_build:
            binary = folder / "obj" / f"V{TOP}"
            if not binary.exists():
                binary = None
                print(f"ERROR no earlier build in {folder / 'obj'}")
        else:
            binary = build(folder / "obj", args.jobs)
        if binary is None:
            return 1
        datas, failed = run_all(binary, folder / "runs", args.jobs, args.timeout)
        if not datas:
            print("ERROR no run wrote a coverage file")
            return 1
        if merged.exists():
            merged.unlink()
        command = ["verilator_coverage", "--write", str(merged), *map(str, datas)]
        if subprocess.run(command, cwd=ROOT).returncode != 0 or not merged.exists():
            print("ERROR verilator_coverage could not merge the runs")
            return 1
        annotate = folder / "annotate"
        subprocess.run(["verilator_coverage", "--annotate", str(annotate), "--annotate-min", "1",
                        str(merged)], cwd=ROOT, stdout=subprocess.DEVNULL)
        print(f"merged {len(datas)} runs into {merged}")

    if not merged.exists():
        print(f"ERROR {merged} does not exist")
        return 1
    out = []
    try:
        ok = report(parse_points(merged), rules, args.target, out)
    except (OSError, ValueError) as error:
        print(f"ERROR {error}")
        return 1
    text = "\n".join(out)
    print(text)
    (folder / "coverage_report.txt").write_text(text + "\n")
    if failed:
        print(f"{failed} runs failed")
        ok = False
    print(f"coverage {'passed' if ok else 'failed'} in {time.time() - started:.0f} s")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
