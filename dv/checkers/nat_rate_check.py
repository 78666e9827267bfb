#!/usr/bin/env python3
"""Check offered eligibility times against the exact (b, r) curve of each stream.

Log lines: ``config STREAM GEN NS_PER_BIT_RAW BURST_BITS REQUESTED|-``, ``request STREAM GEN REQUESTED``,
``frame STREAM GEN CHARGE LENGTH_BYTES ARRIVAL ELIGIBILITY`` (unwrapped time LSB, REQUESTED in ns per bit)
and ``measure STREAM GEN FRAMES REQUESTED``. The curve is checked for every configuration. The long-term
rate is checked only where a test wrote a measure line, because the rate is defined only for a stream
kept backlogged with frames of one length (the interface specification, section Rate accuracy).
"""

import argparse
import sys
from dataclasses import dataclass, field
from fractions import Fraction

TIME_LSB_PER_NS = 1 << 16
RAW_PER_NS = 1 << 24


class LogError(Exception):
    pass


@dataclass
class Frame:
    charge: int
    length: int
    arrival: int
    eligibility: int


@dataclass
class Configuration:
    stream: int
    generation: int
    ns_per_bit_raw: int
    burst: int
    requested: Fraction | None
    frames: dict[int, Frame] = field(default_factory=dict)
    measure_frames: int | None = None
    measure_requested: Fraction | None = None


def parse_requested(text, line_number):
    try:
        requested = Fraction(text)
    except (ValueError, ZeroDivisionError):
        raise LogError(f"line {line_number}: bad requested rate {text!r}") from None
    if requested <= 0:
        raise LogError(f"line {line_number}: requested rate must be positive")
    return requested


def parse_int(text, line_number):
    try:
        return int(text, 0)
    except ValueError:
        raise LogError(f"line {line_number}: bad number {text!r}") from None


def parse_log(lines):
    configurations = {}
    violations = []
    for line_number, raw in enumerate(lines, 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split()
        if words[0] == "config" and len(words) == 6:
            stream, generation, ns_per_bit, burst = (
                parse_int(word, line_number) for word in words[1:5])
            requested = None if words[5] == "-" else parse_requested(words[5], line_number)
            if ns_per_bit <= 0 or burst < 0:
                raise LogError(f"line {line_number}: ns_per_bit must be positive")
            key = (stream, generation)
            if key in configurations:
                raise LogError(f"line {line_number}: stream {stream} generation {generation} configured twice")
            configurations[key] = Configuration(stream, generation, ns_per_bit, burst, requested)
        elif words[0] == "request" and len(words) == 4:
            key = (parse_int(words[1], line_number), parse_int(words[2], line_number))
            if key not in configurations:
                raise LogError(f"line {line_number}: request for stream {key[0]} generation {key[1]} before its config")
            configurations[key].requested = parse_requested(words[3], line_number)
        elif words[0] == "measure" and len(words) == 5:
            key = (parse_int(words[1], line_number), parse_int(words[2], line_number))
            if key not in configurations:
                raise LogError(f"line {line_number}: measure for stream {key[0]} generation {key[1]} before its config")
            configuration = configurations[key]
            if configuration.measure_frames is not None:
                raise LogError(f"line {line_number}: stream {key[0]} generation {key[1]} measured twice")
            configuration.measure_frames = parse_int(words[3], line_number)
            if configuration.measure_frames <= 0:
                raise LogError(f"line {line_number}: measurement needs at least one frame")
            configuration.measure_requested = parse_requested(words[4], line_number)
        elif words[0] == "frame" and len(words) == 7:
            stream, generation, charge, length, arrival, eligibility = (
                parse_int(word, line_number) for word in words[1:7])
            key = (stream, generation)
            if key not in configurations:
                raise LogError(f"line {line_number}: frame of stream {stream} generation {generation} before its config")
            if length < 0:
                raise LogError(f"line {line_number}: negative length")
            frame = Frame(charge, length, arrival, eligibility)
            frames = configurations[key].frames
            if charge in frames:
                if frames[charge] != frame:
                    violations.append(
                        f"stream {stream} charge {charge}: copies differ ({frames[charge]} and {frame})")
            else:
                frames[charge] = frame
        else:
            raise LogError(f"line {line_number}: cannot parse {line!r}")
    return configurations, violations


def curve_excess(configuration):
    """Largest bits over i..j minus (burst + r * (E[j] - E[i])) over all i <= j."""
    rate = Fraction(1 << 8, configuration.ns_per_bit_raw)
    frames = [configuration.frames[c] for c in sorted(configuration.frames)]
    worst = None
    before = 0
    smallest_start = None
    for frame in frames:
        start = before - rate * frame.eligibility
        if smallest_start is None or start < smallest_start:
            smallest_start = start
        before += 8 * frame.length
        excess = before - rate * frame.eligibility - smallest_start - configuration.burst
        if worst is None or excess > worst:
            worst = excess
    return worst


def measure_rate(configuration):
    """Long-term rate in bits per ns over the measured window, or a reason it cannot be taken.

    k0 is the first frame not eligible on arrival. The window is the next N frames, which must all
    be backlogged (not eligible on arrival) and as long as frame k0.
    """
    frames = [configuration.frames[c] for c in sorted(configuration.frames)]
    count = configuration.measure_frames
    first = next((k for k, f in enumerate(frames) if f.eligibility > f.arrival), None)
    if first is None:
        return None, "no frame was held back, so the stream was never backlogged"
    if first + count >= len(frames):
        return None, f"{len(frames) - first - 1} frames after the first held-back one, {count} needed"
    window = frames[first:first + count + 1]
    for frame in window:
        if frame.length != window[0].length:
            return None, f"charge {frame.charge} is {frame.length} bytes, the window started with {window[0].length}"
        if frame.eligibility <= frame.arrival:
            return None, f"charge {frame.charge} was eligible on arrival, so the stream was not backlogged"
    span = window[-1].eligibility - window[0].eligibility
    if span <= 0:
        return None, "the window spans no time"
    bits = sum(8 * frame.length for frame in window[1:])
    return Fraction(bits * TIME_LSB_PER_NS, span), ""


def check(configurations, violations, minimum_frames, out):
    checked = 0
    for key in sorted(configurations):
        configuration = configurations[key]
        stream, generation = key
        name = f"stream{stream}_g{generation}"
        frames = [configuration.frames[c] for c in sorted(configuration.frames)]
        if not frames:
            continue
        checked += len(frames)

        for previous, frame in zip(frames, frames[1:]):
            if frame.eligibility < previous.eligibility:
                violations.append(f"{name}: charge {frame.charge} eligible before charge {previous.charge}")

        excess = curve_excess(configuration)
        print(f"METRIC curve_excess_{name} {float(excess):.6f} bits target <= 0", file=out)
        if excess > 0:
            violations.append(f"{name}: {float(excess):.6f} bits above burst + r * t")

        if configuration.measure_frames is None:
            continue
        if configuration.measure_frames < minimum_frames:
            violations.append(f"{name}: rate measured over {configuration.measure_frames} frames, "
                              f"{minimum_frames} needed")
        rate, reason = measure_rate(configuration)
        if rate is None:
            violations.append(f"{name}: rate cannot be measured, {reason}")
            continue
        deviation = (rate * configuration.measure_requested - 1) * 10**6
        print(f"METRIC rate_frames_{name} {configuration.measure_frames} frames target >= {minimum_frames}", file=out)
        print(f"METRIC rate_error_ppm_{name} {float(deviation):.6f} ppm target <= 0", file=out)
        print(f"METRIC rate_error_ppm_{name} {float(deviation):.6f} ppm target >= -1", file=out)
        if deviation > 0:
            violations.append(f"{name}: released rate {float(deviation):.6f} ppm above the requested rate")
        if deviation < -1:
            violations.append(f"{name}: released rate {float(-deviation):.6f} ppm below the requested rate")
    return checked


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("log")
    parser.add_argument("--min-frames", type=int, default=100_000,
                        help="shortest rate measurement accepted, N of the specification")
    parser.add_argument("--allow-empty", action="store_true",
                        help="pass a log without offered frames")
    args = parser.parse_args(argv)

    try:
        with open(args.log, encoding="ascii") as handle:
            configurations, violations = parse_log(handle)
    except (OSError, UnicodeDecodeError, LogError) as error:
        print(f"RATE CHECK ERROR: {error}")
        return 2

    checked = check(configurations, violations, args.min_frames, sys.stdout)
    print(f"METRIC curve_frames {checked} frames target >= 1")
    if checked == 0 and not args.allow_empty:
        print("RATE CHECK ERROR: no offered frames in the log")
        return 2
    for violation in violations:
        print(f"RATE CHECK VIOLATION: {violation}")
    if violations:
        return 1
    print(f"RATE CHECK PASSED: {checked} frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())
