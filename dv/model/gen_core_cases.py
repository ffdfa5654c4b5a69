"""Write the decoder-core test cases (dv/tests/cases/core/<set>.txt) from the reference model."""

import argparse
import collections
import pathlib

import numpy as np

from . import fast as nodes
from .channel import llr_from_bits, qpsk_soft, quantise
from .decoder import LIST_SIZE, LLR_MAX, ListDecoder, decode, decode_batch, link_llrs
from .polar import (DCI, PBCH, attach_crc, attach_crc_dci, downlink_code, encode_block, encode_dci,
                    encode_pbch)

ROOT = pathlib.Path(__file__).resolve().parents[2]
OUT_DIR = ROOT / "dv" / "tests" / "cases" / "core"
LEVEL_E = (108, 216, 432, 864, 1728)
SWEEP_A = (1, 5, 8, 12, 16, 24, 32, 39, 44, 57, 64, 77, 90, 100, 120, 140)
PBCH_A = 32
PBCH_E = 864


def boundary_e(A):
    """Smallest E that punctures rather than shortens, 16K <= 7E."""
    K = A + 24
    return -((-16 * K) // 7)


def sweep_points():
    """(A, E) pairs of the noiseless sweep."""
    points = []
    for A in SWEEP_A:
        K = A + 24
        edges = {K, boundary_e(A), boundary_e(A) - 1, 2 * K + 1}
        edges.update(e for e in LEVEL_E if e >= K)
        for E in sorted(edges):
            if K <= E <= 1728:
                points.append((A, E))
    points += [(1, 32), (3, 28), (8, 32)]
    return sorted(set(points))


def make_case(llrs, A, E, kind, rntis, et, linked, fast=False, adaptive=False, sfn=None):
    """sfn gives a PBCH decode's expected a''(6) and a''(24), or None for no SFN check."""
    return {"A": A, "E": E, "kind": kind, "rntis": list(rntis) if kind == DCI else [0],
            "et": int(et), "linked": int(linked), "llrs": np.asarray(llrs, dtype=np.int64), "fast": int(fast),
            "adaptive": int(adaptive), "sfn": None if sfn is None else tuple(int(bit) for bit in sfn)}


def pick_rntis(rng, true_rnti, count):
    slots = [true_rnti]
    while len(slots) < count:
        other = int(rng.integers(1, 0x10000))
        if other not in slots:
            slots.append(other)
    rng.shuffle(slots)
    return slots


def noiseless_llrs(rng, bits, style):
    if style == "pinned":
        return llr_from_bits(bits, 31)
    if style == "linked":
        return link_llrs(llr_from_bits(bits, rng.integers(1, 32, len(bits))),
                         llr_from_bits(bits, rng.integers(1, 32, len(bits))))
    return llr_from_bits(bits, rng.integers(1, 32, len(bits)))


def noiseless_set(rng):
    cases = []
    styles = ("pinned", "random", "linked")
    for index, (A, E) in enumerate(sweep_points()):
        style = styles[index % 3]
        rnti = int(rng.integers(0, 0x10000))
        payload = rng.integers(0, 2, A)
        bits = encode_dci(payload, rnti, E)
        rntis = pick_rntis(rng, rnti, int(rng.integers(1, 5)))
        cases.append(make_case(noiseless_llrs(rng, bits, style), A, E, DCI, rntis,
                               rng.integers(0, 2), style == "linked"))
    payload = rng.integers(0, 2, PBCH_A)
    for style in styles:
        bits = encode_pbch(payload, PBCH_E)
        cases.append(make_case(noiseless_llrs(rng, bits, style), PBCH_A, PBCH_E, PBCH, [0],
                               style == "random", style == "linked"))
    return cases


def threshold_db(A, E):
    """Rough Es/N0 of the waterfall, used only to centre the noisy sweep."""
    return 10.0 * np.log10(2.0 * (A + 24) / E) + 1.0


def noisy_llrs(rng, bits, esn0_db, linked, signal=True):
    first = quantise(qpsk_soft(bits, esn0_db, rng, signal))
    if not linked:
        return first
    return link_llrs(first, quantise(qpsk_soft(bits, esn0_db, rng, signal)))


NOISY_POINTS = ((12, 108), (39, 108), (39, 216), (57, 216), (39, 432), (57, 432), (57, 864),
                (100, 864), (140, 1728), (20, 70), (64, 128))


def noisy_set(rng):
    cases = []
    for A, E in NOISY_POINTS:
        for offset in (-3.0, -1.5, 0.0, 1.5):
            for linked in (0, 1):
                rnti = int(rng.integers(0, 0x10000))
                payload = rng.integers(0, 2, A)
                bits = encode_dci(payload, rnti, E)
                esn0 = threshold_db(A, E) + offset - (3.0 if linked else 0.0)
                rntis = pick_rntis(rng, rnti, int(rng.integers(1, 5)))
                et = (len(cases) // 2) % 2
                cases.append(make_case(noisy_llrs(rng, bits, esn0, linked), A, E, DCI, rntis, et, linked))
    for offset in (-2.0, 0.0):
        payload = rng.integers(0, 2, PBCH_A)
        bits = encode_pbch(payload, PBCH_E)
        esn0 = threshold_db(PBCH_A, PBCH_E) + offset
        cases.append(make_case(noisy_llrs(rng, bits, esn0, False), PBCH_A, PBCH_E, PBCH, [0], offset < 0, 0))
    for A, E in ((39, 216), (57, 432), (140, 1728), (39, 108)):
        for et in (0, 1):
            bits = np.zeros(E, dtype=np.int64)
            rntis = pick_rntis(rng, int(rng.integers(0, 0x10000)), 2)
            cases.append(make_case(noisy_llrs(rng, bits, 0.0, False, signal=False), A, E, DCI, rntis, et, 0))
    cases += later_winners(rng, 10)
    return cases


def later_winners(rng, count):
    """Noisy decodes won by a path other than path 0, so with a nonzero metric."""
    found = []
    points = ((39, 216), (57, 432), (100, 864), (24, 64))
    attempt = 0
    while len(found) < count:
        A, E = points[attempt % len(points)]
        attempt += 1
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, A), rnti, E)
        llrs = noisy_llrs(rng, bits, threshold_db(A, E) - 1.0, False)
        rntis = pick_rntis(rng, rnti, 2)
        outcome = decode(llrs, A, E, DCI, rntis)
        if outcome.winner > 0:
            found.append(make_case(llrs, A, E, DCI, rntis, len(found) % 2, 0))
    return found


def first_crc_leaf(A, E):
    code = downlink_code(A, E)
    return int(min(leaf for k, leaf in enumerate(code.info) if code.order[k] >= A))


def first_bit_failures(rng, count):
    """Noise-only decodes in which every path fails at the first CRC bit in decoding order."""
    found = []
    points = ((39, 216), (57, 432), (12, 108), (39, 432))
    attempt = 0
    while len(found) < count and attempt < 20000:
        A, E = points[attempt % len(points)]
        attempt += 1
        llrs = quantise(qpsk_soft(np.zeros(E, dtype=np.int64), 0.0, rng, signal=False))
        rnti = [int(rng.integers(0, 0x10000))]
        outcome = decode(llrs, A, E, DCI, rnti, et=True, trace=True)
        infos = [event for event in outcome.trace if event["event"] == "info"]
        first = first_crc_leaf(A, E)
        full = [event for event in infos if event["leaf"] == first][0]["bits"].size == 8
        if outcome.et_leaf == first and full:
            found.append(make_case(llrs, A, E, DCI, rnti, 1, 0))
            found.append(make_case(llrs, A, E, DCI, rnti, 0, 0))
    return found


def rate0_overflow(rng, count):
    """A = 39, E = 512 with +-31 and 10 % flipped signs, kept when a rate-0 penalty exceeds 1,023."""
    A, E = 39, 512
    found = []
    while len(found) < count:
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, A), rnti, E)
        llrs = llr_from_bits(bits, 31) * np.where(rng.random(E) < 0.1, -1, 1)
        outcome = decode(llrs, A, E, DCI, [rnti], trace=True)
        worst = max(int(event["cost"].max()) for event in outcome.trace if event["event"] == "rate0")
        if worst > 1023:
            found.append(make_case(llrs, A, E, DCI, [rnti], len(found) % 2, 0))
    return found


def metric_clamp(rng, count):
    """Decodes in which a survivor metric reaches the 1,023 ceiling."""
    found = []
    A, E = 100, 864
    while len(found) < count:
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, A), rnti, E)
        llrs = link_llrs(llr_from_bits(bits, 31), llr_from_bits(bits, 31))
        llrs = llrs * np.where(rng.random(E) < 0.05, -1, 1)
        outcome = decode(llrs, A, E, DCI, [rnti], trace=True)
        if any(event["metrics"].max(initial=0) >= 1023 for event in outcome.trace):
            found.append(make_case(llrs, A, E, DCI, [rnti], 0, 1))
    return found


def clip_but(values, side):
    """Saturation to +-127, except that one side wraps in 8 bits as if its check were missing."""
    wrapped = (values + 128) % 256 - 128
    out = np.clip(values, -LLR_MAX, LLR_MAX)
    if side == "high":
        out = np.where(values > LLR_MAX, wrapped, out)
    elif side == "low":
        out = np.where(values < -LLR_MAX, wrapped, out)
    return out


class BrokenDecoder(ListDecoder):
    """The fixed-point decoder with one saturation check of G missing, at the leaf or above it."""

    def __init__(self, code, A, rntis, place, side):
        super().__init__(code, A, DCI, rntis)
        self.place = place
        self.side = side

    def g(self, a, b, u):
        out = np.where(u.astype(bool), b - a, b + a)
        leaf = a.shape[-1] == 1
        broken = (self.place == "leaf") == leaf
        return clip_but(out, self.side if broken else None)


def broken_outcome(llrs, A, E, rntis, place, side):
    """What the core would report with one saturation check missing, as the fields the testbench compares."""
    code = downlink_code(A, E)
    y = np.zeros(code.N, dtype=np.int64)
    for start in range(0, E, code.N):
        chunk = llrs[start:start + code.N]
        y[:len(chunk)] = clip_but(y[:len(chunk)] + chunk, side if place == "rate" else None)
    d = np.empty_like(y)
    d[code.J] = y
    if place == "rate":
        decoder = ListDecoder(code, A, DCI, rntis)
    else:
        decoder = BrokenDecoder(code, A, rntis, place, side)
    result = decoder.run(d[None, :])
    ok = int(result["ok_mask"][0])
    return ok, int(result["metric"][0]) if ok else 0, tuple(result["payload"][0]) if ok else ()


def saturation_cases(rng, tries=100):
    """Strong linked LLRs at level 16 with small A, so that repetition sums and G saturate.

    A decode that passes is kept when it changes the compared outcome of at
    least one copy of the model with a saturation check missing (rate
    recovery, leaf G or PE G, each at +127 and -127), and the kept cases
    together must be caught by all six.
    """
    checks = {(place, side) for place in ("rate", "leaf", "pe") for side in ("high", "low")}
    missing = set(checks)
    found = []
    E = 1728
    for A in (1, 12, 20):
        for flip in (0.2, 0.38):
            for _ in range(tries):
                rnti = int(rng.integers(0, 0x10000))
                bits = encode_dci(rng.integers(0, 2, A), rnti, E)
                strength = rng.integers(20, 32, E)
                llrs = link_llrs(llr_from_bits(bits, strength), llr_from_bits(bits, strength))
                llrs = llrs * np.where(rng.random(E) < flip, -1, 1)
                outcome = decode(llrs, A, E, DCI, [rnti])
                if not outcome.ok_mask:
                    continue
                reference = (outcome.ok_mask, outcome.metric, tuple(outcome.payload))
                caught = {key for key in checks if broken_outcome(llrs, A, E, [rnti], *key) != reference}
                if caught:
                    missing -= caught
                    found.append(make_case(llrs, A, E, DCI, [rnti], 0, 1))
                    break
    if missing or len(found) != 6:
        raise RuntimeError(f"saturation cases: {len(found)} found, none for {sorted(missing)}")
    return found


def constructor_errors():
    """E below K, so the frozen-set rule leaves fewer than K positions and the decode ends in error."""
    cases = []
    for A, E in ((140, 108), (60, 80), (1, 24)):
        assert not downlink_code(A, E).usable
        cases.append(make_case(np.full(E, 31), A, E, DCI, [0x1234], 0, 0))
    return cases


def corner_set(rng):
    cases = []

    # pinned at saturation
    for A, E in ((140, 1728), (39, 864), (12, 108), (1, 32)):
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, A), rnti, E)
        cases.append(make_case(llr_from_bits(bits, 31), A, E, DCI, [rnti], 0, 0))
    for A, E in ((140, 1728), (57, 864), (39, 216)):
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, A), rnti, E)
        cases.append(make_case(llr_from_bits(bits, 62), A, E, DCI, [rnti], 1, 1))
    for et in (0, 1):
        signs = rng.integers(0, 2, 432)
        cases.append(make_case(llr_from_bits(signs, 31), 39, 432, DCI, [0x4601, 0xFFFF], et, 0))
        cases.append(make_case(llr_from_bits(signs, 62)[:216], 57, 216, DCI, [0x1234], et, 1))

    # all paths failing at the first CRC bit
    cases += first_bit_failures(rng, 3)

    # one winner per decode (near-identical RNTIs)
    for pair in ((0xFFFF, 0xFFFE), (0x4601, 0x4600)):
        for A, E in ((39, 432), (57, 216), (12, 108)):
            for true_slot in (0, 1):
                payload = rng.integers(0, 2, A)
                bits = encode_dci(payload, pair[true_slot], E)
                cases.append(make_case(llr_from_bits(bits, 31), A, E, DCI, list(pair), 0, 0))
            bits = encode_dci(rng.integers(0, 2, A), pair[0], E)
            cases.append(make_case(noisy_llrs(rng, bits, threshold_db(A, E), False), A, E, DCI, list(pair), 1, 0))

    # PBCH with the list full before the midpoint
    payload = rng.integers(0, 2, PBCH_A)
    bits = encode_pbch(payload, PBCH_E)
    cases.append(make_case(llr_from_bits(bits, 31), PBCH_A, PBCH_E, PBCH, [0], 0, 0))
    for offset in (-1.0, 1.0):
        cases.append(make_case(noisy_llrs(rng, bits, threshold_db(PBCH_A, PBCH_E) + offset, False),
                               PBCH_A, PBCH_E, PBCH, [0], 0, 0))

    # rate-0 penalty over 1,023 and metric ceiling
    cases += rate0_overflow(rng, 3)
    cases += metric_clamp(rng, 2)

    # level 16 with 140 bits
    for style in ("pinned", "random", "linked"):
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, 140), rnti, 1728)
        cases.append(make_case(noiseless_llrs(rng, bits, style), 140, 1728, DCI, [rnti], 1, style == "linked"))
    for offset in (-1.0, 0.0, 1.0):
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, 140), rnti, 1728)
        cases.append(make_case(noisy_llrs(rng, bits, threshold_db(140, 1728) + offset, False),
                               140, 1728, DCI, pick_rntis(rng, rnti, 4), 1, 0))

    # a DCI with a CRC bit flipped before encoding
    A, E = 39, 432
    code = downlink_code(A, E)
    block = attach_crc_dci(rng.integers(0, 2, A), 0x4601)
    block[A + 20] ^= 1
    cases.append(make_case(llr_from_bits(encode_block(block, code), 31), A, E, DCI, [0x4601], 1, 0))

    # PBCH CRC sent with a DCI
    block = attach_crc(rng.integers(0, 2, 32), "24C")
    cases.append(make_case(llr_from_bits(encode_block(block, downlink_code(32, 864)), 31),
                           32, 864, DCI, [0], 0, 0))

    # one RNTI in two slots
    bits = encode_dci(rng.integers(0, 2, 57), 0x2222, 432)
    cases.append(make_case(llr_from_bits(bits, 31), 57, 432, DCI, [0x2222, 0x1111, 0x2222], 0, 0))

    # saturated repetition sums and G, and constructor errors
    cases += saturation_cases(rng)
    cases += constructor_errors()
    return cases


CHAIN_CODES = ((8, 32), (40, 64), (104, 128), (102, 126), (103, 127), (140, 164), (140, 166))


def chain_set(rng):
    """Codes whose leaf pairs are mostly two information bits, so most sorts come in chained pairs.

    The largest code is also the longest passing case, so the testbench's aborts
    and its clear land in a decode made of chained pairs.
    """
    cases = []
    for A, E in CHAIN_CODES:
        threshold = threshold_db(A, E)
        for offset, linked, et in ((4.0, 0, 0), (6.0, 0, 1), (0.0, 0, 1), (3.0, 1, 0)):
            rnti = int(rng.integers(0, 0x10000))
            bits = encode_dci(rng.integers(0, 2, A), rnti, E)
            llrs = noisy_llrs(rng, bits, threshold + offset - (3.0 if linked else 0.0), linked)
            cases.append(make_case(llrs, A, E, DCI, pick_rntis(rng, rnti, int(rng.integers(1, 5))), et, linked))
        for magnitude, linked in ((31, 0), (62, 1)):
            rnti = int(rng.integers(0, 0x10000))
            bits = encode_dci(rng.integers(0, 2, A), rnti, E)
            llrs = llr_from_bits(bits, magnitude) * np.where(rng.random(E) < 0.01, -1, 1)
            cases.append(make_case(llrs, A, E, DCI, [rnti], 0, linked))
    return cases


def fast_coverage(case):
    outcome = decode(case["llrs"], case["A"], case["E"], case["kind"], case["rntis"], trace=True, fast=True)
    return collections.Counter(nodes.node_coverage(outcome.trace, LIST_SIZE)), outcome


def record_of(outcome):
    return outcome.ok_mask, outcome.metric, tuple(outcome.payload)


def mode_changes(rng, A, E, count, batch=200, tries=30):
    """Noisy decodes whose fast-mode record differs from the standard one."""
    found = []
    for attempt in range(tries):
        rnti = int(rng.integers(0, 0x10000))
        bits = np.stack([encode_dci(rng.integers(0, 2, A), rnti, E) for _ in range(batch)])
        llrs = quantise(qpsk_soft(bits, threshold_db(A, E) - 1.0 + (attempt % 3), rng))
        _, standard = decode_batch(llrs, A, E, DCI, [rnti])
        _, quick = decode_batch(llrs, A, E, DCI, [rnti], fast=True)
        changed = ((standard["ok_mask"] != quick["ok_mask"]) | (standard["metric"] != quick["metric"])
                   | (standard["payload"] != quick["payload"]).any(axis=1))
        for frame in np.flatnonzero(changed)[:count - len(found)]:
            found.append(make_case(llrs[frame], A, E, DCI, [rnti], 0, 0, True))
        if len(found) == count:
            return found
    raise RuntimeError(f"no {count} decodes of A={A} E={E} that the mode changes")


def fast_set(rng):
    """Fast-mode decodes over the sweep, at the waterfall and in the corners, with standard decodes
    between them so that the two frames often hold decodes of different modes."""
    cases = []

    def add(llrs, A, E, kind, rntis, et, linked, fast=True):
        cases.append(make_case(llrs, A, E, kind, rntis, et, linked, fast))

    # The level-16 code first, so that the testbench's aborts and clears use it
    A, E = 140, 1728
    for style in ("pinned", "random", "linked"):
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, A), rnti, E)
        add(noiseless_llrs(rng, bits, style), A, E, DCI, [rnti], 0, style == "linked")
    bits = encode_dci(rng.integers(0, 2, A), 0x4601, E)
    add(link_llrs(llr_from_bits(bits, 31), llr_from_bits(bits, 31)), A, E, DCI, [0x4601], 1, 1)
    for offset in (-1.0, 0.0, 1.0):
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, A), rnti, E)
        add(noisy_llrs(rng, bits, threshold_db(A, E) + offset, False), A, E, DCI, pick_rntis(rng, rnti, 4), 1, 0)

    # Noiseless over every third point of the sweep, and PBCH
    styles = ("pinned", "random", "linked")
    for index, (A, E) in enumerate(sweep_points()[::3]):
        style = styles[index % 3]
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, A), rnti, E)
        add(noiseless_llrs(rng, bits, style), A, E, DCI, pick_rntis(rng, rnti, int(rng.integers(1, 5))),
            rng.integers(0, 2), style == "linked")
    bits = encode_pbch(rng.integers(0, 2, PBCH_A), PBCH_E)
    add(noiseless_llrs(rng, bits, "pinned"), PBCH_A, PBCH_E, PBCH, [0], 0, 0)
    add(noisy_llrs(rng, bits, threshold_db(PBCH_A, PBCH_E), False), PBCH_A, PBCH_E, PBCH, [0], 1, 0)

    # At the waterfall, with a standard decode of the same code after each
    for A, E in NOISY_POINTS:
        for offset, linked in ((-1.5, 0), (0.0, 1), (1.0, 0)):
            rnti = int(rng.integers(0, 0x10000))
            bits = encode_dci(rng.integers(0, 2, A), rnti, E)
            llrs = noisy_llrs(rng, bits, threshold_db(A, E) + offset - (3.0 if linked else 0.0), linked)
            rntis = pick_rntis(rng, rnti, int(rng.integers(1, 5)))
            add(llrs, A, E, DCI, rntis, offset > 0, linked)
        if E < 1728:
            add(llrs, A, E, DCI, rntis, 0, linked, fast=False)

    # Noise only, and punctured codes with LLRs of 0
    for A, E in ((39, 216), (57, 432), (12, 108)):
        rntis = pick_rntis(rng, int(rng.integers(0, 0x10000)), 2)
        llrs = noisy_llrs(rng, np.zeros(E, dtype=np.int64), 0.0, False, signal=False)
        add(llrs, A, E, DCI, rntis, 1, 0)
        add(llrs, A, E, DCI, rntis, 0, 0)
    for A, E in ((39, 140), (20, 70), (57, 200)):
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, A), rnti, E)
        add(noisy_llrs(rng, bits, threshold_db(A, E) + 1.0, False), A, E, DCI, [rnti], 0, 0)

    # Metric saturation in a node, and decodes won by a path other than path 0
    found = 0
    while found < 2:
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, 12), rnti, 1728)
        llrs = link_llrs(llr_from_bits(bits, 31), llr_from_bits(bits, 31)) * np.where(rng.random(1728) < 0.3, -1, 1)
        case = make_case(llrs, 12, 1728, DCI, [rnti], 0, 1, True)
        if fast_coverage(case)[0]["saturated"]:
            cases.append(case)
            found += 1
    found = 0
    while found < 6:
        A, E = ((39, 216), (57, 432), (100, 864), (24, 64))[found % 4]
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, A), rnti, E)
        case = make_case(noisy_llrs(rng, bits, threshold_db(A, E) - 1.0, False), A, E, DCI, [rnti], found % 2, 0, True)
        if fast_coverage(case)[1].winner > 0:
            cases.append(case)
            found += 1

    # Decodes that the mode changes, so that a core that ignores it fails them
    for A, E in ((8, 32), (39, 108), (20, 70), (57, 216), (140, 1728), (64, 128), (12, 108), (100, 864),
                 (39, 432), (57, 864)):
        cases += mode_changes(rng, A, E, 2 if E <= 216 else 1)

    total = collections.Counter()
    differ = 0
    for case in cases:
        if case["fast"] and downlink_code(case["A"], case["E"]).usable:
            counts, outcome = fast_coverage(case)
            total += counts
            standard = decode(case["llrs"], case["A"], case["E"], case["kind"], case["rntis"])
            differ += record_of(standard) != record_of(outcome)
    print(f"fast: {differ} fast records differ from the standard decoder's")
    if differ < 12:
        raise RuntimeError("fast set: too few records that the mode changes")
    required = {("rate0", s) for s in range(2, 8)} | {("rep", s) for s in range(2, 9)}
    required |= {(name, s) for name in ("rate1", "spc") for s in range(2, 5)}
    required |= {"not_full", "pinned", "zero", "spc_odd", "spc_even", "tied", "saturated"}
    missing = sorted((key for key in required if not total[key]), key=str)
    if missing:
        raise RuntimeError(f"fast set: nothing exercises {missing}")
    return cases


def adaptive_passes(rng, A, E, fast, et, want, batch=100, tries=20):
    """Noisy decodes in adaptive mode, as many as want asks of each kind: "first" (decided by the first
    pass), "second_ok" (first pass fails, second passes) and "second_fail" (both fail)."""
    found = {kind: [] for kind in want}
    for attempt in range(tries):
        rnti = int(rng.integers(0, 0x10000))
        bits = np.stack([encode_dci(rng.integers(0, 2, A), rnti, E) for _ in range(batch)])
        llrs = quantise(qpsk_soft(bits, threshold_db(A, E) - 1.5 + 0.5 * (attempt % 4), rng))
        _, result = decode_batch(llrs, A, E, DCI, [rnti], et=bool(et), fast=bool(fast), adaptive=True)
        kinds = {"first": ~result["second_pass"],
                 "second_ok": result["second_pass"] & (result["ok_mask"] != 0),
                 "second_fail": result["second_pass"] & (result["ok_mask"] == 0)}
        for kind, count in want.items():
            for frame in np.flatnonzero(kinds[kind])[:count - len(found[kind])]:
                found[kind].append(make_case(llrs[frame], A, E, DCI, [rnti], et, 0, fast, adaptive=True))
        if all(len(found[kind]) == count for kind, count in want.items()):
            return [case for kind in want for case in found[kind]]
    raise RuntimeError(f"adaptive: too few decodes of A={A} E={E} of the kinds {want}")


def adaptive_set(rng):
    """Adaptive decodes: clean ones that the first pass decides, noisy ones that need the second pass,
    with and without success, and noise alone, in both node modes and with early termination on and
    off. Long clean codes come first and in pairs, so that two frames hold first passes while the
    next decode is prepared."""
    cases = []
    styles = ("pinned", "random", "linked")
    clean = ((140, 1728), (140, 1728), (57, 864), (39, 432), (12, 108), (1, 25), (100, 216), (24, 60),
             (140, 1728), (77, 864), (39, 216), (8, 32))
    for index, (A, E) in enumerate(clean):
        style = styles[index % 3]
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, A), rnti, E)
        rntis = pick_rntis(rng, rnti, int(rng.integers(1, 5)))
        cases.append(make_case(noiseless_llrs(rng, bits, style), A, E, DCI, rntis, index % 2,
                               style == "linked", (index // 2) % 2, adaptive=True))
    payload = rng.integers(0, 2, PBCH_A)
    for fast in (0, 1):
        bits = encode_pbch(payload, PBCH_E)
        cases.append(make_case(noiseless_llrs(rng, bits, "random"), PBCH_A, PBCH_E, PBCH, [0], fast, 0, fast,
                               adaptive=True))
    for A, E in ((39, 216), (57, 432), (140, 1728), (12, 108)):
        for fast in (0, 1):
            for et in (0, 1):
                cases += adaptive_passes(rng, A, E, fast, et, {"first": 1, "second_ok": 1, "second_fail": 1})
    for A, E in ((39, 108), (140, 1728)):
        for fast in (0, 1):
            for et in (0, 1):
                bits = np.zeros(E, dtype=np.int64)
                rntis = pick_rntis(rng, int(rng.integers(0, 0x10000)), 2)
                cases.append(make_case(noisy_llrs(rng, bits, 0.0, False, signal=False), A, E, DCI, rntis, et, 0,
                                       fast, adaptive=True))
    for A, E in ((57, 432), (39, 216)):
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, A), rnti, E)
        cases.append(make_case(noisy_llrs(rng, bits, threshold_db(A, E) - 3.0, True), A, E, DCI, [rnti], 1, 1, 1,
                               adaptive=True))
    return cases


# Leaves of a''(24) and a''(6) in the PBCH code, which the SFN check makes stop points
PBCH_SFN_LEAVES = {24: 441, 6: 469}


def sfn_stops(rng, fast, adaptive, want, batch=400, tries=20):
    """Noisy or noise-only PBCH decodes with early termination that stop at the given leaves, one each."""
    found = {}
    for attempt in range(tries):
        if attempt % 2:
            bits = np.zeros((batch, PBCH_E), dtype=np.int64)
            llrs = quantise(qpsk_soft(bits, 0.0, rng, signal=False))
        else:
            bits = np.stack([encode_pbch(rng.integers(0, 2, PBCH_A), PBCH_E) for _ in range(batch)])
            llrs = quantise(qpsk_soft(bits, threshold_db(PBCH_A, PBCH_E) - 2.0, rng))
        expected_bits = rng.integers(0, 2, (2, batch))
        _, result = decode_batch(llrs, PBCH_A, PBCH_E, PBCH, [0], et=True, fast=bool(fast),
                                 adaptive=bool(adaptive), sfn_check=tuple(expected_bits))
        for leaf in want:
            hits = np.flatnonzero(result["et_leaf"] == leaf)
            if leaf not in found and hits.size:
                frame = hits[0]
                found[leaf] = make_case(llrs[frame], PBCH_A, PBCH_E, PBCH, [0], 1, 0, fast, adaptive,
                                        sfn=expected_bits[:, frame])
        if len(found) == len(want):
            return [found[leaf] for leaf in want]
    raise RuntimeError(f"SFN check: no early stops at leaves {sorted(set(want) - set(found))}")


def sfn_set(rng):
    """PBCH decodes with the SFN check in all four modes, with early termination on and off.

    A clean code word is decoded with the expected bits right, with a''(6)
    wrong, with a''(24) wrong and with both wrong, as a combined buffer under
    a wrong SFN hypothesis holds the code word of another SFN. Noisy decodes
    near the waterfall follow with right and wrong bits, then decodes that the
    check stops at the leaves of a''(24) and a''(6), two PBCH decodes with the
    check off and two DCIs, which the testbench's abort checks need.
    """
    cases = []
    styles = ("pinned", "random", "linked")
    for adaptive in (0, 1):
        for fast in (0, 1):
            for et in (0, 1):
                style = styles[len(cases) % 3]
                payload = rng.integers(0, 2, PBCH_A)
                bits = encode_pbch(payload, PBCH_E)
                right = np.array([payload[6], payload[24]])
                for flips in ((0, 0), (1, 0), (0, 1), (1, 1)):
                    cases.append(make_case(noiseless_llrs(rng, bits, style), PBCH_A, PBCH_E, PBCH, [0], et,
                                           style == "linked", fast, adaptive, sfn=right ^ np.array(flips)))
                for offset in (1.0, -1.0):
                    payload = rng.integers(0, 2, PBCH_A)
                    bits = encode_pbch(payload, PBCH_E)
                    llrs = noisy_llrs(rng, bits, threshold_db(PBCH_A, PBCH_E) + offset, False)
                    expected_bits = np.array([payload[6], payload[24]]) ^ rng.integers(0, 2, 2)
                    cases.append(make_case(llrs, PBCH_A, PBCH_E, PBCH, [0], et, 0, fast, adaptive,
                                           sfn=expected_bits))
    # A stop at a''(24) needs all eight paths to agree on it before the first
    # CRC bit, which about one decode in 10,000 does
    cases += sfn_stops(rng, 0, 0, [PBCH_SFN_LEAVES[24], PBCH_SFN_LEAVES[6]], batch=2000, tries=40)
    cases += sfn_stops(rng, 0, 1, [PBCH_SFN_LEAVES[6]])
    payload = rng.integers(0, 2, PBCH_A)
    bits = encode_pbch(payload, PBCH_E)
    cases.append(make_case(llr_from_bits(bits, 31), PBCH_A, PBCH_E, PBCH, [0], 1, 0))
    cases.append(make_case(noisy_llrs(rng, bits, threshold_db(PBCH_A, PBCH_E), False), PBCH_A, PBCH_E, PBCH,
                           [0], 0, 0, 1))
    for A, E in ((140, 1728), (39, 216)):
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, A), rnti, E)
        cases.append(make_case(llr_from_bits(bits, 31), A, E, DCI, [rnti], 0, 0))
    return cases


SETS = {"noiseless": (noiseless_set, 1), "noisy": (noisy_set, 2), "corner": (corner_set, 3),
        "chain": (chain_set, 4), "fast": (fast_set, 5)}
# Checked against the model in adaptive mode by their own test
ADAPTIVE_SETS = {"adaptive": (adaptive_set, 6)}
# PBCH decodes with the SFN check, in every mode, also checked by their own test
SFN_SETS = {"sfn": (sfn_set, 7)}


def expected(case):
    return decode(case["llrs"], case["A"], case["E"], case["kind"], case["rntis"], et=bool(case["et"]),
                  fast=bool(case.get("fast", 0)), adaptive=bool(case.get("adaptive", 0)),
                  sfn_check=case.get("sfn"))


def case_flags(case):
    """Early termination, fast nodes and adaptive list in bits 0 to 2, and the SFN check in bit 3 with
    the expected a''(6) and a''(24) in bits 4 and 5."""
    flags = case["et"] | case.get("fast", 0) << 1 | case.get("adaptive", 0) << 2
    if case.get("sfn") is not None:
        flags |= 1 << 3 | case["sfn"][0] << 4 | case["sfn"][1] << 5
    return flags


def format_case(case, outcome):
    rntis = (case["rntis"] + [0, 0, 0, 0])[:4]
    flags = case_flags(case)
    lines = [" ".join(str(v) for v in [case["A"], case["E"], case["kind"], len(case["rntis"]), *rntis,
                                        flags, case["linked"]])]
    llrs = case["llrs"]
    for start in range(0, len(llrs), 36):
        lines.append(" ".join(str(int(v)) for v in llrs[start:start + 36]))
    lines.append(f"{outcome.ok_mask} {outcome.metric} {outcome.winner} {outcome.et_leaf} {int(outcome.error)} "
                 f"{outcome.list_size}")
    lines.append(" ".join(str(int(v)) for v in outcome.payload))
    return "\n".join(lines)


def write_set(name, out_dir=OUT_DIR):
    builder, seed = {**SETS, **ADAPTIVE_SETS, **SFN_SETS}[name]
    cases = builder(np.random.default_rng(seed))
    outcomes = [expected(case) for case in cases]
    out_dir.mkdir(parents=True, exist_ok=True)
    path = out_dir / f"{name}.txt"
    body = ["# generated by dv/model/gen_core_cases.py from the reference model, do not edit",
            str(len(cases))]
    body += [format_case(case, outcome) for case, outcome in zip(cases, outcomes)]
    path.write_text("\n".join(body) + "\n")
    ok = sum(1 for outcome in outcomes if outcome.ok_mask)
    errors = sum(1 for outcome in outcomes if outcome.error)
    stopped = sum(1 for outcome in outcomes if outcome.et_leaf >= 0)
    second = sum(1 for outcome in outcomes if outcome.second_pass)
    print(f"{path}: {len(cases)} cases, {ok} ok, {len(cases) - ok - errors} nodci, {errors} error, "
          f"{stopped} stopped early, {second} second passes, {path.stat().st_size} bytes")
    return cases, outcomes


def read_set(path):
    """Parse a case file back into (case, record) pairs."""
    tokens = [line for line in pathlib.Path(path).read_text().splitlines() if not line.startswith("#")]
    values = iter(int(token) for token in " ".join(tokens).split())
    cases = []
    for _ in range(next(values)):
        A, E, kind, slots = next(values), next(values), next(values), next(values)
        rntis = [next(values) for _ in range(4)][:slots]
        flags, linked = next(values), next(values)
        llrs = np.array([next(values) for _ in range(E)], dtype=np.int64)
        record = {"ok_mask": next(values), "metric": next(values), "winner": next(values),
                  "et_leaf": next(values), "error": next(values), "list_size": next(values),
                  "payload": np.array([next(values) for _ in range(A)])}
        sfn = (flags >> 4 & 1, flags >> 5 & 1) if flags >> 3 & 1 else None
        cases.append((make_case(llrs, A, E, kind, rntis, flags & 1, linked, flags >> 1 & 1, flags >> 2 & 1, sfn),
                      record))
    if next(values, None) is not None:
        raise ValueError(f"{path}: trailing tokens")
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("sets", nargs="*", default=list(SETS) + list(ADAPTIVE_SETS) + list(SFN_SETS))
    parser.add_argument("--out", type=pathlib.Path, default=OUT_DIR)
    args = parser.parse_args()
    for name in args.sets:
        write_set(name, args.out)


if __name__ == "__main__":
    main()
