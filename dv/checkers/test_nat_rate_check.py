"""Tests of the (b, r) rate checker on hand-made logs."""

import random
from fractions import Fraction
from pathlib import Path

import nat_rate_check

CASES = Path(__file__).resolve().parent.parent / "tests" / "cases"


def run(path, *options):
    return nat_rate_check.main([str(path), *options])


def brute_force_excess(frames, ns_per_bit, burst):
    # Every pair i <= j, straight from the definition
    worst = None
    for i in range(len(frames)):
        bits = 0
        for j in range(i, len(frames)):
            bits += 8 * frames[j][0]
            excess = bits - burst - Fraction(1 << 8, ns_per_bit) * (frames[j][1] - frames[i][1])
            worst = excess if worst is None else max(worst, excess)
    return worst


def write_log(path, ns_per_bit, burst, frames, requested="-"):
    lines = [f"config 1 1 {ns_per_bit} {burst} {requested}"]
    for charge, (length, eligibility) in enumerate(frames, 1):
        lines.append(f"frame 1 1 {charge} {length} {eligibility} {eligibility}")
    path.write_text("\n".join(lines) + "\n")


def test_conforming_log_passes(capsys):
    assert run(CASES / "rate_conforming.log", "--min-frames", "1000") == 0
    output = capsys.readouterr().out
    assert "METRIC rate_excess_stream3_g2 -0.238419 ppm" in output
    assert "RATE CHECK PASSED" in output


def test_violating_log_fails(capsys):
    assert run(CASES / "rate_violating.log", "--min-frames", "1000") == 1
    assert "RATE CHECK VIOLATION: stream3_g2" in capsys.readouterr().out


def test_fast_curve_check_matches_brute_force(tmp_path):
    generator = random.Random(7)
    for _ in range(200):
        ns_per_bit = generator.randint(1, 1 << 30)
        burst = generator.randint(0, 20000)
        eligibility = generator.randint(0, 1 << 40)
        frames = []
        for _ in range(generator.randint(1, 12)):
            eligibility += generator.randint(0, 1 << 28)
            frames.append((generator.randint(0, 1600), eligibility))
        path = tmp_path / "random.log"
        write_log(path, ns_per_bit, burst, frames)
        configurations, _ = nat_rate_check.parse_log(path.read_text().splitlines())
        fast = nat_rate_check.curve_excess(configurations[(1, 1)])
        assert fast == brute_force_excess(frames, ns_per_bit, burst)


def test_rate_above_request_fails(tmp_path, capsys):
    # Configured at exactly 1 ns per bit, but 1.000002 was requested (rounded down)
    lines = ["config 1 1 16777216 800 1.000002"]
    for k in range(1, 60):
        lines.append(f"frame 1 1 {k} 100 0 {k * 800 * 65536}")
    path = tmp_path / "fast.log"
    path.write_text("\n".join(lines) + "\n")
    assert run(path, "--min-frames", "10") == 1
    output = capsys.readouterr().out
    assert "above the requested rate" in output
    assert "RATE CHECK VIOLATION: stream1_g1: 0." not in output


def test_rate_below_request_fails(tmp_path, capsys):
    # 1 ns per bit requested, frames 2 ppm slower, all delayed past arrival
    spacing = 800 * 65536 * 1000002 // 1000000
    lines = ["config 1 1 16777216 800 1"]
    for k in range(1, 60):
        lines.append(f"frame 1 1 {k} 100 0 {k * spacing}")
    path = tmp_path / "slow.log"
    path.write_text("\n".join(lines) + "\n")
    assert run(path, "--min-frames", "10") == 1
    assert "below the requested rate" in capsys.readouterr().out


def test_copies_that_differ_fail(tmp_path, capsys):
    path = tmp_path / "copies.log"
    path.write_text("config 1 1 16777216 800 -\nframe 1 1 1 100 0 0\nframe 1 1 1 100 0 1\n")
    assert run(path) == 1
    assert "copies differ" in capsys.readouterr().out


def test_unparsable_and_empty_logs_fail(tmp_path):
    garbled = tmp_path / "garbled.log"
    garbled.write_text("config 1 1 16777216 800 -\nframe 1 1 1 100 0\n")
    assert run(garbled) == 2
    orphan = tmp_path / "orphan.log"
    orphan.write_text("frame 1 1 1 100 0 0\n")
    assert run(orphan) == 2
    early_request = tmp_path / "early_request.log"
    early_request.write_text("request 1 1 0.5\nconfig 1 1 16777216 800 -\nframe 1 1 1 100 0 0\n")
    assert run(early_request) == 2
    empty = tmp_path / "empty.log"
    empty.write_text("# nat rate log 1\n")
    assert run(empty) == 2
    assert run(tmp_path / "missing.log") == 2
