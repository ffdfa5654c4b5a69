#!/usr/bin/env python3
"""Write the UCI encoder's unit test jobs with their expected uplink bytes from the model."""

import argparse
import random
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))
from dv.model.polar import (  # noqa: E402
    PUNCTURING, REPETITION, SHORTENING, attach_crc, build_code, coded_bit_interleave, encode_block,
    encode_uci_job, uci_code, uci_job_valid, uci_segment_code, uci_segments)

A_MIN = 12
A_MAX = 1012
A_TWO_MAX = 1706
E_MAX = 8192
E_TWO_MAX = 2 * E_MAX + 1
SEGMENT_A = 360
SEGMENT_E = 1088
SEGMENT_A_ALWAYS = 1013
BEAT_BITS = 128
PAYLOAD_BITS = 1024
PAYLOAD_TWO_BITS = 1792
CODED_TWO_BITS = 2 * E_MAX + 8
MODES = {REPETITION: 0, PUNCTURING: 1, SHORTENING: 2}
ERROR_PERCENT = 8
RUN_LENGTH = 4
TWO_RUNS = [(360, 1088), (1013, 1036), (400, 1600), (800, 1700), (1200, 2600), (1706, 16384),
            (1706, 16385), (361, 16385)]
MIXED = [(1013, 2000), (0, E_MAX), (400, 1100), (0, E_MAX), (1706, 16384), (0, E_MAX),
         (1300, 4097), (500, 1024), (0, E_MAX), (1706, 16385)]
ERROR_SHAPES = [(360, 1088), (1013, 2001), (1536, 3100), (1706, 16384)]
RUNS = [(12, 21), (20, 64), (40, 100), (19, 215), (60, 200), (100, 512), (200, 1024), (300, 4096),
        (12, E_MAX), (359, E_MAX), (1012, 1087)]


def crc_length(a):
    return 6 if a < 20 else 11


def two_segments(a, e):
    return a >= SEGMENT_A_ALWAYS or (a >= SEGMENT_A and e >= SEGMENT_E)


def job_code(a, e):
    """The code of a one-segment job, or the code both segments of a two-segment job share."""
    if not two_segments(a, e):
        return uci_code(a, e)
    plan = uci_segments(a, e)
    return uci_segment_code(plan.A_prime // 2, plan.E_r)


def payload_reads(a, e):
    """First payload beat and beat count of each read of a job."""
    if not two_segments(a, e):
        return [(0, -(-a // BEAT_BITS))]
    s = uci_segments(a, e).s
    first = s // BEAT_BITS
    return [(0, -(-s // BEAT_BITS)), (first, (a - 1) // BEAT_BITS - first + 1)]


def valid_two(a, e):
    return A_MIN <= a <= A_TWO_MAX and two_segments(a, e) and uci_job_valid(a, e)


def random_two(rng, a_low=SEGMENT_A, a_high=A_TWO_MAX, e_high=E_TWO_MAX):
    while True:
        a = rng.randrange(a_low, a_high + 1)
        k_r = (a + a % 2) // 2 + 11
        low = 2 * k_r if a >= SEGMENT_A_ALWAYS else max(2 * k_r, SEGMENT_E)
        e = rng.randrange(low, max(low, min(e_high, 8 * low)) + 1)
        if valid_two(a, e):
            return a, e


def two_with_e_r(rng, e_r, odd):
    """A random two-segment job whose segments have E_r bits."""
    e = 2 * e_r + odd
    while True:
        a = rng.randrange(SEGMENT_A, A_TWO_MAX + 1)
        if valid_two(a, e):
            return a, e


def split_by_rule(payload, e):
    """A two-segment packet built from the segment rule alone, to check the model's job encoder."""
    a = len(payload)
    half = (a + 1) // 2
    filler = 2 * half - a
    s = half - filler
    blocks = [np.concatenate([np.zeros(filler, dtype=np.int64), payload[:s]]), payload[s:]]
    bits = []
    for block in blocks:
        assert len(block) == half
        code = build_code(half, e // 2, "11", 10, False)
        bits.append(coded_bit_interleave(encode_block(attach_crc(block, "11"), code)))
    bits.append(np.zeros(e % 2, dtype=np.int64))
    return np.concatenate(bits)


def valid_job(a, e):
    """Jobs that pass admission and leave the code its K + n_pc positions."""
    if not (A_MIN <= a <= A_MAX and a + crc_length(a) <= e <= E_MAX):
        return False
    if a >= SEGMENT_A and e >= SEGMENT_E:
        return False
    return uci_code(a, e).usable


def random_job(rng, e_high=E_MAX):
    while True:
        a = rng.randrange(A_MIN, A_MAX + 1)
        k = a + crc_length(a)
        if k > e_high:
            continue
        top = SEGMENT_E - 1 if a >= SEGMENT_A else min(E_MAX, 8 * k)
        top = min(top, e_high)
        e = rng.randrange(k, max(k, top) + 1)
        if valid_job(a, e):
            return a, e


def sweep(rng):
    points = []

    # Parity-check codes, with the minimum-row-weight bit absent and present
    for a in (12, 19) + tuple(rng.sample(range(13, 19), 2)):
        k = a + 6
        points += [(a, k + 3), (a, 189 + k), (a, 190 + k), (a, E_MAX)]
    points += [(19, 57), (19, 58), (12, 32), (12, 33)]

    # CRC11 at its smallest A and at the largest single-segment payload
    points += [(20, 31), (20, 256), (20, 257), (1012, 1023), (1012, 1024), (1012, 1087)]

    # E either side of N, and the puncturing and shortening boundary 16K = 7E
    for n_log2 in range(5, 11):
        n = 1 << n_log2
        while True:
            a = rng.randrange(A_MIN, min(n, SEGMENT_A))
            if all(valid_job(a, e) and uci_code(a, e).N == n for e in (n - 1, n)):
                break
        points += [(a, n - 1), (a, n), (a, n + 1)]
    for _ in range(8):
        a = rng.randrange(A_MIN, 200)
        k = a + crc_length(a)
        boundary = (16 * k + 6) // 7
        points += [(a, boundary - 1), (a, boundary)]

    # Repetition up to the largest E, and the 9/8 rule just above a power of two
    points += [(100, E_MAX), (359, E_MAX), (359, 4097), (200, 1100), (60, 520)]
    while len(points) < 96:
        points.append(random_job(rng))
    points = [(a, e) for a, e in points if valid_job(a, e)]

    codes = [uci_code(a, e) for a, e in points]
    assert {12, 19, 20, 1012} <= {a for a, _ in points}
    assert {c.n_pc_wm for c in codes if c.n_pc} == {0, 1}
    assert {c.mode for c in codes} == set(MODES)
    assert any(c.E == c.N for c in codes) and any(c.E == E_MAX for c in codes)
    return points


def two_segment_sweep(rng):
    # Either side of the two-segment rule, and the largest jobs
    points = [(359, 1087), (359, 1088), (360, 1087), (360, 1088), (361, 1088), (1012, 1087),
              (1012, 1088), (1013, 1036), (1013, 1037), (1013, 2001), (1706, 1728), (1706, 1729),
              (1706, 16384), (1706, 16385), (360, 16385), (361, 16384)]

    # Puncturing, shortening and repetition within a segment
    points += [(360, 2000), (401, 1601), (800, 1700), (1000, 2046), (1000, 2048), (500, 1100)]
    for mode in (PUNCTURING, PUNCTURING, PUNCTURING, SHORTENING, SHORTENING):
        while True:
            a, e = random_two(rng, e_high=2100)
            if job_code(a, e).mode == mode:
                points.append((a, e))
                break

    # Segment 1's read starting on a beat boundary or sharing segment 0's last beat
    for a in (1024, 1025, 1026, 1280, 1281, 1535, 1536, 1537, 1538, 1664):
        points.append((a, random_two(rng, a, a, 6000)[1]))

    # E_r a multiple of 64, of 8 only, and of neither, with even and odd E
    for e_r in (544, 520, 521, 1024, 1032, 1027, 4096, 4104, 4103, 8192, 8191):
        points.append(two_with_e_r(rng, e_r, rng.randrange(2)))
    while len(points) < 64:
        points.append(random_two(rng))
    points = [point for point in points if two_segments(*point) or valid_job(*point)]

    codes = [job_code(a, e) for a, e in points if two_segments(a, e)]
    assert sum(c.mode == PUNCTURING for c in codes) >= 4
    e_r = [e // 2 for a, e in points if two_segments(a, e)]
    assert {c.mode for c in codes} == set(MODES)
    assert {r % 8 == 0 for r in e_r} == {r % 64 == 0 for r in e_r} == {True, False}
    assert {a % 2 for a, e in points if two_segments(a, e)} == {0, 1}
    assert {e % 2 for a, e in points if two_segments(a, e)} == {0, 1}
    reads = [payload_reads(a, e) for a, e in points if two_segments(a, e)]
    assert {r[0][1] > r[1][0] for r in reads} == {True, False}

    # One- and two-segment jobs back to back in both orders
    mixed = []
    for index, point in enumerate(points):
        mixed.append(point)
        if index % 3 == 1:
            mixed.append(random_job(rng))
    return mixed


def pack_bits(bits):
    return sum(int(bit) << index for index, bit in enumerate(bits))


class Jobs:
    """Job lines. error_beat counts the beats of the job's reads in order, so
    for a two-segment job the beats of segment 1's read follow those of
    segment 0's."""

    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.addresses = set()
        self.ring_indices = set()
        self.tag = rng.randrange(256)

    def add(self, a, e, error=False, error_beat=None):
        rng = self.rng
        payload = np.array([rng.randrange(2) for _ in range(a)], dtype=np.int64)
        code = job_code(a, e)
        beats = sum(count for _, count in payload_reads(a, e))
        if error_beat is None:
            error_beat = rng.randrange(beats) if error else -1
        assert -1 <= error_beat < beats
        coded = 0
        if error_beat < 0:
            bits = encode_uci_job(payload, e)
            assert len(bits) == e
            if two_segments(a, e):
                assert np.array_equal(bits, split_by_rule(payload, e)), (a, e)
            coded = pack_bits(bits)
        while True:
            address = rng.randrange(1 << 36) << 4
            if address not in self.addresses:
                self.addresses.add(address)
                break
        self.tag = (self.tag + rng.randrange(1, 40)) % 256
        while True:
            ring_index = rng.randrange(1 << 16)
            if ring_index not in self.ring_indices:
                self.ring_indices.add(ring_index)
                break
        payload_digits = (PAYLOAD_BITS if a <= PAYLOAD_BITS else PAYLOAD_TWO_BITS) // 4
        coded_digits = (E_MAX if e <= E_MAX else CODED_TWO_BITS) // 4
        self.lines.append(
            f"{a} {e} {code.N} {MODES[code.mode]} {code.n_pc_wm} {self.tag} {ring_index} "
            f"{rng.randrange(1 << 32)} {address:010x} {error_beat} "
            f"{pack_bits(payload):0{payload_digits}x} {coded:0{coded_digits}x}")

    def write(self, path, header):
        text = [header, "# a e n mode wm tag ring_index admit_time address error_beat payload coded"]
        path.write_text("\n".join(text + self.lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, default=ROOT / "dv/tests/cases/uci")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)
    generated = f"# Generated by dv/unit/uci/gen_cases.py --seed {args.seed}, do not edit"

    jobs = Jobs(rng)
    for a, e in sweep(rng):
        jobs.add(a, e, error=rng.randrange(100) < ERROR_PERCENT)
    jobs.add(*random_job(rng), error=True)

    # A small job between two of E = 8,192 must not send the first one's words again
    for a, e in ((100, E_MAX), (12, 21), (100, E_MAX), (12, 21)):
        jobs.add(a, e)
    jobs.write(args.out / "sweep.txt", generated)

    # Runs of four equal jobs for the gap between back-to-back packets
    jobs = Jobs(rng)
    for a, e in RUNS:
        for _ in range(RUN_LENGTH):
            jobs.add(a, e)
    jobs.write(args.out / "runs.txt", generated)

    # Each reset round takes five jobs: a short one, one of E = 8,192 that is
    # cut by the reset, two queued behind it, and the first job after the reset.
    # The second queued job has the largest payload, and the job after the reset
    # has K above 128 ceil(A/128), so c bits left over from a cut payload read
    # would land on its CRC.
    jobs = Jobs(rng)
    for _ in range(6):
        jobs.add(*random_job(rng))
        jobs.add(rng.choice((12, 19, 100, 359)), E_MAX)
        jobs.add(*random_job(rng), error=rng.randrange(4) == 0)
        jobs.add(1012, rng.randrange(1023, SEGMENT_E))
        jobs.add(rng.randrange(118, 129), rng.randrange(300, 2000))
    jobs.write(args.out / "resets.txt", generated)

    jobs = Jobs(rng)
    for a, e in two_segment_sweep(rng):
        jobs.add(a, e, error=rng.randrange(100) < ERROR_PERCENT)
    jobs.add(*random_two(rng), error=True)
    jobs.write(args.out / "two_segment.txt", generated)

    jobs = Jobs(rng)
    for a, e in TWO_RUNS:
        for _ in range(RUN_LENGTH):
            jobs.add(a, e)
    jobs.write(args.out / "two_runs.txt", generated)

    # Read errors on the first and last beat of each segment's read, each
    # error job between one- and two-segment jobs
    jobs = Jobs(rng)
    for a, e in ERROR_SHAPES:
        reads = [count for _, count in payload_reads(a, e)]
        for error_beat in (0, reads[0] - 1, reads[0], reads[0] + reads[1] - 1):
            jobs.add(*random_job(rng, 200))
            jobs.add(*random_two(rng, e_high=3000))
            jobs.add(a, e, error_beat=error_beat)
            jobs.add(*random_two(rng, e_high=3000))
            jobs.add(*random_job(rng, 200))
    for _ in range(2):
        jobs.add(*random_two(rng, e_high=3000))
        jobs.add(*random_job(rng), error=True)
        jobs.add(*random_two(rng, e_high=3000))
    jobs.write(args.out / "errors.txt", generated)

    # A short job that fills the completion queue, then two-segment jobs
    # ending with read errors in segment 0 and in segment 1
    jobs = Jobs(rng)
    jobs.add(12, 21)
    held = (1013, 2001)
    reads = [count for _, count in payload_reads(*held)]
    jobs.add(*held)
    jobs.add(*held, error_beat=0)
    jobs.add(*held, error_beat=reads[0] + reads[1] - 1)
    jobs.add(360, 1088)
    jobs.write(args.out / "held.txt", generated)

    # Reset rounds as above with two-segment jobs, the cut job being the second
    jobs = Jobs(rng)
    for round_index in range(6):
        jobs.add(*(random_job(rng, 1024) if round_index % 2 == 0 else random_two(rng, e_high=3000)))
        jobs.add(*((1706, 16385) if round_index == 0 else random_two(rng, e_high=E_TWO_MAX)))
        jobs.add(*random_two(rng, e_high=4000), error=rng.randrange(4) == 0)
        jobs.add(1706, rng.randrange(1728, 4000))
        if round_index % 2 == 0:
            jobs.add(rng.randrange(118, 129), rng.randrange(300, 2000))
        else:
            jobs.add(*random_two(rng, e_high=3000))
    jobs.write(args.out / "resets_two.txt", generated)

    # One- and two-segment jobs in turn, each gap next to a two-segment packet
    # having its own rule. The one-segment packets are long, so that the next
    # job's two codes are taken by their TLAST.
    jobs = Jobs(rng)
    for a, e in MIXED:
        jobs.add(a if a else rng.randrange(A_MIN, SEGMENT_A), e)
    jobs.write(args.out / "mixed.txt", generated)


if __name__ == "__main__":
    main()
