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
    assert "METRIC rate_error_ppm_stream3_g2 -0.238419 ppm target <= 0" in output
    assert "METRIC rate_error_ppm_stream3_g2 -0.238419 ppm target >= -1" in output
    assert "RATE CHECK PASSED" in output


def test_curve_violation_fails(capsys):
    # One frame one LSB early, outside the rate window, so only the curve is broken
    assert run(CASES / "rate_violating.log", "--min-frames", "1000") == 1
    output = capsys.readouterr().out
    assert "RATE CHECK VIOLATION: stream3_g2: 0.000153 bits above burst + r * t" in output
    assert "requested rate" not in output


def test_rate_violation_fails(capsys):
    # On the curve of its own ns_per_bit, which was rounded down below the request
    assert run(CASES / "rate_above_request.log", "--min-frames", "1000") == 1
    output = capsys.readouterr().out
    assert "RATE CHECK VIOLATION: stream3_g2: released rate 0.357628 ppm above the requested rate" in output
    assert "bits above burst" not in output


def test_short_measurement_fails(capsys):
    # The specification asks for 100,000 frames, and the default holds a test to it
    assert run(CASES / "rate_conforming.log") == 1
    assert "rate measured over 1000 frames, 100000 needed" in capsys.readouterr().out


def test_unmeasured_run_has_no_rate_bound(tmp_path, capsys):
    # Three frames held back by their group to one time: faster than r over a short run,
    # but on the (b, r) curve, and no test claimed a backlogged measurement
    lines = ["config 1 1 16777216 2400 -", "request 1 1 1.0"]
    for charge in range(1, 4):
        lines.append(f"frame 1 1 {charge} 100 0 {1000 * 65536}")
    path = tmp_path / "group.log"
    path.write_text("\n".join(lines) + "\n")
    assert run(path) == 0
    assert "rate_error_ppm" not in capsys.readouterr().out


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


def measured_log(path, spacing, lengths=None, arrivals=None, frames=60, measured=50):
    # 1 ns per bit requested and configured, one 100-byte frame of burst, all but the first held back
    lines = ["config 1 1 16777216 800 -", f"measure 1 1 {measured} 1"]
    for k in range(1, frames):
        length = lengths[k] if lengths and k in lengths else 100
        arrival = arrivals[k] if arrivals and k in arrivals else 0
        lines.append(f"frame 1 1 {k} {length} {arrival} {(k - 1) * spacing}")
    path.write_text("\n".join(lines) + "\n")
    return path


def test_rate_above_request_fails(tmp_path, capsys):
    # 1.000002 ns per bit requested, 1 ns per bit configured (rounded down)
    lines = ["config 1 1 16777216 800 -", "measure 1 1 50 1.000002"]
    for k in range(1, 60):
        lines.append(f"frame 1 1 {k} 100 0 {k * 800 * 65536}")
    path = tmp_path / "fast.log"
    path.write_text("\n".join(lines) + "\n")
    assert run(path, "--min-frames", "10") == 1
    output = capsys.readouterr().out
    assert "above the requested rate" in output
    assert "bits above burst" not in output


def test_rate_below_request_fails(tmp_path, capsys):
    # 1 ns per bit requested, frames 2 ppm slower
    path = measured_log(tmp_path / "slow.log", 800 * 65536 * 1000002 // 1000000)
    assert run(path, "--min-frames", "10") == 1
    assert "below the requested rate" in capsys.readouterr().out


def test_rate_at_request_passes(tmp_path, capsys):
    path = measured_log(tmp_path / "exact.log", 800 * 65536)
    assert run(path, "--min-frames", "10") == 0
    assert "METRIC rate_error_ppm_stream1_g1 0.000000 ppm target <= 0" in capsys.readouterr().out


def test_measurement_that_cannot_run_fails(tmp_path, capsys):
    spacing = 800 * 65536
    short = measured_log(tmp_path / "short.log", spacing, measured=100)
    assert run(short, "--min-frames", "10") == 1
    assert "57 frames after the first held-back one, 100 needed" in capsys.readouterr().out
    mixed = measured_log(tmp_path / "mixed.log", spacing, lengths={30: 101})
    assert run(mixed, "--min-frames", "10") == 1
    assert "charge 30 is 101 bytes" in capsys.readouterr().out
    idle = measured_log(tmp_path / "idle.log", spacing, arrivals={30: 29 * spacing})
    assert run(idle, "--min-frames", "10") == 1
    assert "charge 30 was eligible on arrival" in capsys.readouterr().out
    never = measured_log(tmp_path / "never.log", 0, frames=3, measured=1)
    assert run(never, "--min-frames", "1") == 1
    assert "never backlogged" in capsys.readouterr().out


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
    early_measure = tmp_path / "early_measure.log"
    early_measure.write_text("measure 1 1 10 1\nconfig 1 1 16777216 800 -\nframe 1 1 1 100 0 0\n")
    assert run(early_measure) == 2
    bad_measure = tmp_path / "bad_measure.log"
    bad_measure.write_text("config 1 1 16777216 800 -\nmeasure 1 1 10 0\nframe 1 1 1 100 0 0\n")
    assert run(bad_measure) == 2
    empty = tmp_path / "empty.log"
    empty.write_text("# nat rate log 1\n")
    assert run(empty) == 2
    assert run(tmp_path / "missing.log") == 2
