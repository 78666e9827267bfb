#!/usr/bin/env python3
"""Merge the Verilator coverage of every listed run and judge it against the targets."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import Counter
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE.parent))
from run_tests import read_known, read_list  # noqa: E402


def read_points(path):
    # C '<key>\x02<value>\x01...' <count>, one point a line
    for line in path.read_text(errors="replace").splitlines():
        if line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ValueError(f"unparsed coverage line: {line[:120]}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        fields["f"] = os.path.relpath(os.path.normpath(ROOT / fields.get("f", "")), ROOT)
        yield fields, int(match.group(2))


def read_exclusions(path):
    # file glob | * or /regex/ on the first source line of a point | reason
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split(" | ", 2)]
        if len(parts) != 3 or not all(parts) or not re.fullmatch(r"\*|/.+/", parts[1]):
            raise ValueError(f"{path.name} line {number}: expected 'file | * or /regex/ | reason'")
        match = None if parts[1] == "*" else re.compile(parts[1][1:-1])
        rules.append([number, parts[0], match, 0])
    return rules


def spans(text):
    for part in text.split(","):
        low, _, high = part.partition("-")
        yield from range(int(low), int(high or low) + 1)


def figures(lines_hit, lines, branches_hit, branches):
    return " ".join(f"{hit:5}/{count:<5} {100.0 * hit / max(count, 1):5.1f} %"
                    for hit, count in ((lines_hit, lines), (branches_hit, branches)))


def report(points, rules, target, cover_file, rtl):
    sources = {}
    blocks = Counter()
    covers = Counter()
    for fields, count in points:
        name, kind, first = fields["f"], fields.get("t"), int(fields.get("l", 0))
        if name == cover_file and kind in ("user", "covergroup"):
            covers[fields["h"]] += count
            continue
        if kind not in ("line", "branch") or not any(fnmatch.fnmatch(name, glob) for glob in rtl):
            continue
        text = sources.setdefault(name, (ROOT / name).read_text().splitlines())
        line = text[first - 1] if 0 < first <= len(text) else ""
        rule = next((rule for rule in rules if fnmatch.fnmatch(name, rule[1])
                     and (rule[2] is None or rule[2].search(line))), None)
        if rule:
            rule[3] += 1
            continue
        # Each parameter set of a module has points of its own, summed here per source block
        blocks[name, kind, first, fields.get("n"), fields.get("o"), fields.get("S", "")] += count

    files = {}
    for (name, kind, first, _, _, span), count in blocks.items():
        lines, branches = files.setdefault(name, ({}, []))
        if kind == "branch":
            branches.append(count > 0)
            continue
        # A line is covered when every block on it ran
        for number in spans(span) if span else [first]:
            lines[number] = lines.get(number, True) and count > 0

    out = [f"{'file':40} {'lines':>19} {'branches':>19}"]
    totals = [0, 0, 0, 0]
    for name in sorted(files):
        lines, branches = files[name]
        row = [sum(lines.values()), len(lines), sum(branches), len(branches)]
        totals = [total + value for total, value in zip(totals, row)]
        out.append(f"{name:40} {figures(*row)}")
    out.append(f"{'total':40} {figures(*totals)}")
    line_percent = 100.0 * totals[0] / max(totals[1], 1)
    branch_percent = 100.0 * totals[2] / max(totals[3], 1)
    out.append(f"METRIC coverage_lines {line_percent:.1f} % target >= {target}")
    out.append(f"METRIC coverage_branches {branch_percent:.1f} % target >= {target}")
    ok = totals[1] > 0 and totals[3] > 0 and min(line_percent, branch_percent) >= target
    for number, pattern, _, used in rules:
        if not used:
            out.append(f"ERROR exclusion on line {number} matches nothing: {pattern}")
            ok = False

    if not covers:
        out.append("ERROR no cover point in the coverage data")
    missed = sorted(name for name, count in covers.items() if count == 0)
    out += [f"MISSED {name}" for name in missed]
    out.append(f"{len(covers) - len(missed)} of {len(covers)} cover points hit")
    out.append(f"METRIC cover_points_missed {len(missed)} points target == 0")
    return out, ok and bool(covers) and not missed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", help="folder of the coverage runs")
    parser.add_argument("--list", nargs="*", help="test lists (default: dv/tests/test_list*.txt)")
    parser.add_argument("--known", nargs="*", default=[], help="known issues")
    parser.add_argument("--target", type=float, default=90.0, help="line and branch target in %%")
    parser.add_argument("--cover-file", default="dv/tb/nat_cover.sv",
                        help="module of the block's cover points")
    parser.add_argument("--rtl", nargs="+", default=["rtl/*"], help="RTL files of the block (globs)")
    parser.add_argument("--exclusions", default="exclusions.txt",
                        help="exclusions of the block, in dv/coverage")
    parser.add_argument("--name", default="coverage", help="name of the merged data and report")
    args = parser.parse_args()

    folder = Path(args.build)
    known = read_known(args.known)
    ok = True
    datas = []
    lists = args.list or sorted((ROOT / "dv" / "tests").glob("test_list*.txt"))
    for path in lists:
        for test in read_list(path):
            for seed in test.seeds:
                data = folder / "logs" / f"{test.name}_{seed}.dat"
                if data.exists():
                    datas.append(str(data))
                elif test.name in known:
                    print(f"KNOWN {test.name} seed {seed}: no coverage data ({known[test.name]})")
                else:
                    print(f"ERROR {test.name} seed {seed}: no coverage data in {data}")
                    ok = False

    merged = folder / f"{args.name}.dat"
    merged.unlink(missing_ok=True)
    if not datas or subprocess.run(["verilator_coverage", "--write", str(merged), *datas]).returncode:
        print("ERROR the runs could not be merged")
        return 1
    annotated = folder / ("annotated" if args.name == "coverage" else f"annotated_{args.name}")
    subprocess.run(["verilator_coverage", "--annotate", str(annotated),
                    "--annotate-min", "1", str(merged)], stdout=subprocess.DEVNULL, check=True)
    try:
        out, passed = report(read_points(merged), read_exclusions(HERE / args.exclusions),
                             args.target, args.cover_file, args.rtl)
    except (OSError, ValueError) as error:
        print(f"ERROR {error}")
        return 1
    (folder / f"{args.name}_report.txt").write_text("\n".join(out) + "\n")
    print("\n".join(out))
    print(f"merged {len(datas)} runs, annotated sources in {annotated}")
    return 0 if ok and passed else 1


if __name__ == "__main__":
    sys.exit(main())
