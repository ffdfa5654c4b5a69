"""Write the engine test cases (dv/tests/cases/engine/<set>.txt) from the reference model.

Each case gives the engine what rate recovery and the code constructor would
hand it (mother-code LLRs, frozen mask, information order, CRC initial term)
and the outcome the decoding rules give for it. The flags field holds early
termination in bit 0, the fast-node mode in bit 1 and the adaptive list in
bit 2. An adaptive case gives the list size of the deciding pass after its
early-stop flag.
"""

import argparse
import collections
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))

from model import fast as nodes  # noqa: E402
from model.channel import qpsk_soft, quantise  # noqa: E402
from model.decoder import LIST_SIZE, ListDecoder, decode, initial_term, recover_fixed  # noqa: E402
from model.polar import (DCI, PBCH, attach_crc_dci, downlink_code, encode_dci, encode_pbch,  # noqa: E402
                         place_bits, polar_transform)

OUT_DIR = ROOT / "dv" / "tests" / "cases" / "engine"


def make_case(rng, A, E, kind, esn0_db, et, signal=True, rnti_count=1, list_size=LIST_SIZE, fast=False):
    rnti = int(rng.integers(0, 0x10000))
    payload = rng.integers(0, 2, A)
    bits = encode_pbch(payload, E) if kind == PBCH else encode_dci(payload, rnti, E)
    if esn0_db is None:
        llrs = np.where(bits == 1, -31, 31)
    else:
        llrs = quantise(qpsk_soft(bits, esn0_db, rng, signal))
    rntis = [rnti]
    while len(rntis) < rnti_count:
        rntis.append(int(rng.integers(0, 0x10000)))
    if kind == PBCH:
        rntis = [0]
    code = downlink_code(A, E)
    d = recover_fixed(llrs[None, :], code)
    decoder = ListDecoder(code, A, kind, rntis, list_size=list_size, fast=fast)
    result = decoder.run(d)
    any_alive = bool(result["winner"][0] >= 0)
    return {
        "A": A, "E": E, "kind": kind, "n": code.n, "K": code.K, "rntis": rntis, "et": int(et),
        "crc_init": initial_term(A, kind), "d": d[0], "frozen": code.frozen.astype(int),
        "order": code.order, "ok_mask": int(result["ok_mask"][0]),
        "metric": int(result["metric"][0]), "payload": result["payload"][0],
        "early_stop": int(et and not any_alive), "fast": int(fast),
    }


def format_case(case):
    rnti_valid = (1 << len(case["rntis"])) - 1
    rntis = case["rntis"] + [0] * (4 - len(case["rntis"]))
    flags = case["et"] | case.get("fast", 0) << 1 | case.get("adaptive", 0) << 2
    lines = [" ".join(str(v) for v in (case["A"], case["E"], case["kind"], case["n"], case["K"],
                                          rnti_valid, *rntis, flags, case["crc_init"]))]
    lines.append(" ".join(str(int(v)) for v in case["d"]))
    lines.append(" ".join(str(int(v)) for v in case["frozen"]))
    lines.append(" ".join(str(int(v)) for v in case["order"]))
    expected = f"{case['ok_mask']} {case['metric']} {case['early_stop']}"
    if case.get("adaptive"):
        expected += f" {case['list_size']}"
    lines.append(expected)
    lines.append(" ".join(str(int(v)) for v in case["payload"]))
    return "\n".join(lines)


def basic_set(rng):
    cases = []
    for A, E in ((8, 32), (12, 108), (39, 108), (57, 216), (39, 432), (32, 864), (100, 864),
                 (140, 1728), (20, 70), (64, 128), (1, 25), (140, 300)):
        kind = PBCH if (A, E) == (32, 864) else DCI
        cases.append(make_case(rng, A, E, kind, None, 0))
        cases.append(make_case(rng, A, E, kind, 10.0 * np.log10(2.0 * (A + 24) / E) + 1.0, 0,
                               rnti_count=int(rng.integers(1, 5))))
    for A, E in ((39, 216), (140, 1728)):
        cases.append(make_case(rng, A, E, DCI, 0.0, 1, signal=False, rnti_count=2))
        cases.append(make_case(rng, A, E, DCI, 0.0, 0, signal=False, rnti_count=2))
    return cases


# Chained sorts, saturation and shared path buffers

LLR_PEAK = 127
DENSE_CODES = ((8, 32), (40, 64), (104, 128), (102, 126), (140, 164), (140, 264))


def walk(code):
    """Path-memory writes and leaves in decoding order, as ("write", stage) and ("leaf", index)."""
    frozen = code.frozen

    def node(stage, first):
        if stage == 0:
            yield "leaf", first
            return
        half = 1 << (stage - 1)
        for child in (first, first + half):
            if stage - 1 >= 2 and frozen[child:child + half].all():
                continue
            if stage - 1 >= 1:
                yield "write", stage - 1
            yield from node(stage - 1, child)

    yield from node(code.n, 0)


def chain_stats(code, trace):
    """Counts of chained sorts by kind and of stage writes among paths that share a buffer.

    A chained sort is the second bit of a leaf pair whose first bit is also an
    information bit. Buffer sharing follows the path memory's rule: a write
    gives every active path a buffer of its own, and a sort lets each survivor
    take its parent's buffers.
    """
    stats = collections.Counter()
    buffers = {stage: [0] * 8 for stage in range(1, code.n)}
    fresh = 1
    active = 1
    first_bits = None
    infos = iter(event for event in trace if event["event"] == "info")
    for kind, value in walk(code):
        if kind == "write":
            if len(set(buffers[value][:active])) < active:
                stats[f"shared_write_{value}"] += 1
            buffers[value][:active] = range(fresh, fresh + active)
            fresh += active
            continue
        if code.frozen[value]:
            continue
        event = next(infos)
        pairs = np.asarray(event["values"][:2 * active]).reshape(active, 2)
        if value % 2 == 1 and not code.frozen[value - 1]:
            metric = pairs.min(axis=1)
            magnitude = np.abs(pairs[:, 0] - pairs[:, 1])
            stats["chain"] += 1
            stats[f"chain_active_{active}"] += 1
            stats["chain_metric_1023"] += int(metric.max() >= 1023)
            stats["chain_over_1023"] += int(pairs.max() > 1023)
            stats["chain_llr_127"] += int(magnitude.max() >= LLR_PEAK)
            stats["chain_mixed_pick"] += int(first_bits is not None and len(set(first_bits[:active])) == 2)
        parents = event["parents"]
        stats["sort"] += 1
        stats["duplicate"] += int(np.bincount(parents, minlength=8).max() == 2)
        for stage, owner in buffers.items():
            buffers[stage] = [owner[p] for p in parents] + [0] * (8 - len(parents))
        first_bits = event["bits"]
        active = len(parents)
    return stats


def mother_case(code, A, kind, rntis, et, d):
    """A case from mother-code LLRs d given directly, as rate recovery would hand them over."""
    decoder = ListDecoder(code, A, kind, rntis)
    result = decoder.run(np.asarray(d, dtype=np.int64)[None, :], trace=True)
    any_alive = bool(result["winner"][0] >= 0)
    case = {
        "A": A, "E": code.E, "kind": kind, "n": code.n, "K": code.K, "rntis": rntis, "et": int(et),
        "crc_init": initial_term(A, kind), "d": np.asarray(d), "frozen": code.frozen.astype(int),
        "order": code.order, "ok_mask": int(result["ok_mask"][0]),
        "metric": int(result["metric"][0]), "payload": result["payload"][0],
        "early_stop": int(et and not any_alive),
    }
    return case, chain_stats(code, decoder.trace)


def codeword(rng, A, E, rnti):
    code = downlink_code(A, E)
    return code, polar_transform(place_bits(attach_crc_dci(rng.integers(0, 2, A), rnti), code))


def noisy_mother(rng, A, E, esn0_db, et, rnti_count):
    """Received LLRs through rate recovery, with the statistics of the model's trace."""
    code = downlink_code(A, E)
    rnti = int(rng.integers(0, 0x10000))
    bits = encode_dci(rng.integers(0, 2, A), rnti, E)
    llrs = quantise(qpsk_soft(bits, esn0_db, rng))
    rntis = [rnti] + [int(v) for v in rng.integers(0, 0x10000, rnti_count - 1)]
    return mother_case(code, A, DCI, rntis, et, recover_fixed(llrs[None, :], code)[0])


def pinned_mother(rng, A, E, flip, strength=(LLR_PEAK, LLR_PEAK)):
    """Mother-code LLRs of magnitude in strength, with a share flip of them of the wrong sign."""
    rnti = int(rng.integers(0, 0x10000))
    code, x = codeword(rng, A, E, rnti)
    magnitude = rng.integers(strength[0], strength[1] + 1, code.N)
    sign = np.where(x == 1, -1, 1) * np.where(rng.random(code.N) < flip, -1, 1)
    return mother_case(code, A, DCI, [rnti], 0, sign * magnitude)


def report(name, cases, stats):
    total = sum(stats, collections.Counter())
    print(f"{name}: " + ", ".join(f"{key} {total[key]}" for key in sorted(total)))
    return cases


def chain_set(rng, tries=400):
    """Dense codes, one decoded with a nonzero metric and one near or below its waterfall each."""
    cases, stats = [], []
    for index, (A, E) in enumerate(DENSE_CODES):
        threshold = 10.0 * np.log10(2.0 * (A + 24) / E)
        for want_ok, et in ((True, 0), (False, index % 2)):
            for _ in range(tries):
                esn0 = threshold + rng.uniform(1.0, 5.0) if want_ok else threshold + rng.uniform(-1.0, 1.0)
                case, counts = noisy_mother(rng, A, E, esn0, et, int(rng.integers(1, 5)))
                if want_ok == (case["ok_mask"] != 0 and case["metric"] > 0):
                    cases.append(case)
                    stats.append(counts)
                    break
            else:
                raise RuntimeError(f"chain set: no case for A={A} E={E}")
    total = sum(stats, collections.Counter())
    if not (total["chain_active_2"] and total["chain_active_4"] and total["chain_mixed_pick"]):
        raise RuntimeError("chain set: no chain with two or four paths, or none with mixed first bits")
    return report("chain", cases, stats)


SATURATE_CODES = ((9, 1728), (9, 600), (12, 1728), (14, 1728))


def saturate_set(rng, tries=100):
    """Pinned mother LLRs near 127, kept when a chain sees LLRs of 127 and, for the sparse codes,
    a metric at 1,023 and a candidate above it.

    The sparse codes have their first information bit long before the first
    pair of them, so the wrong path of that bit stays in the list, collects
    frozen penalties up to the ceiling and reaches the chain as a saturated metric.
    """
    cases, stats = [], []
    for A, E in SATURATE_CODES:
        for _ in range(tries):
            case, counts = pinned_mother(rng, A, E, rng.choice([0.0, 0.02]), (32, LLR_PEAK))
            if counts["chain_metric_1023"] and counts["chain_over_1023"] and counts["chain_llr_127"]:
                cases.append(case)
                stats.append(counts)
                break
        else:
            raise RuntimeError(f"saturate set: no saturated chain for A={A} E={E}")
    for index, (A, E) in enumerate(DENSE_CODES):
        case, counts = pinned_mother(rng, A, E, (0.0, 0.02)[index % 2])
        if not counts["chain_llr_127"]:
            raise RuntimeError(f"saturate set: no chain LLR of 127 for A={A} E={E}")
        cases.append(case)
        stats.append(counts)
    return report("saturate", cases, stats)


def share_set(rng, tries=50):
    """Long decodes, kept when every stage is written while paths share its buffers and at least
    12 sorts keep both children of a parent."""
    cases, stats = [], []
    for A, E in ((140, 264), (140, 300), (100, 260), (80, 200), (120, 150), (140, 1728), (57, 432)):
        code = downlink_code(A, E)
        for _ in range(tries):
            esn0 = 10.0 * np.log10(2.0 * (A + 24) / E) + rng.uniform(0.0, 3.0)
            case, counts = noisy_mother(rng, A, E, esn0, 0, 1)
            if counts["duplicate"] >= 12 and all(counts[f"shared_write_{stage}"] for stage in range(1, code.n)):
                cases.append(case)
                stats.append(counts)
                break
        else:
            raise RuntimeError(f"share set: no case for A={A} E={E}")
    return report("share", cases, stats)


# The engine build that is laid out, with a list of four and mother codes up to N = 128

REDUCED_LIST_SIZE = 4
REDUCED_LOG_N_MAX = 7


def outcome_differs(case, list_size):
    code = downlink_code(case["A"], case["E"])
    decoder = ListDecoder(code, case["A"], case["kind"], case["rntis"], list_size=list_size)
    result = decoder.run(np.asarray(case["d"])[None, :])
    return (int(result["ok_mask"][0]) != case["ok_mask"] or int(result["metric"][0]) != case["metric"]
            or not np.array_equal(result["payload"][0], case["payload"]))


def reduced_set(rng):
    """The basic mix on codes of N = 128 or less, decoded with a list of four.

    No real PBCH fits, so one case runs the PBCH CRC rules on A = 32 and E = 108.
    """
    cases = []
    for A, E in ((8, 32), (1, 25), (40, 64), (12, 108), (39, 108), (20, 70), (24, 96), (16, 128),
                 (64, 128), (104, 128), (32, 108)):
        kind = PBCH if (A, E) == (32, 108) else DCI
        cases.append(make_case(rng, A, E, kind, None, 0, list_size=REDUCED_LIST_SIZE))
        cases.append(make_case(rng, A, E, kind, 10.0 * np.log10(2.0 * (A + 24) / E) + 1.0, 0,
                               rnti_count=int(rng.integers(1, 5)), list_size=REDUCED_LIST_SIZE))
    for A, E in ((39, 108), (64, 128)):
        cases.append(make_case(rng, A, E, DCI, 0.0, 1, signal=False, rnti_count=2,
                               list_size=REDUCED_LIST_SIZE))
        cases.append(make_case(rng, A, E, DCI, 0.0, 0, signal=False, rnti_count=2,
                               list_size=REDUCED_LIST_SIZE))

    # Decodes near the waterfall whose winner has a nonzero metric
    for A, E in ((39, 108), (64, 128), (20, 70)):
        for _ in range(100):
            esn0 = 10.0 * np.log10(2.0 * (A + 24) / E) + rng.uniform(0.0, 1.0)
            case = make_case(rng, A, E, DCI, esn0, 0, list_size=REDUCED_LIST_SIZE)
            if case["ok_mask"] and case["metric"] > 0:
                cases.append(case)
                break
        else:
            raise RuntimeError(f"reduced set: no decode with a nonzero metric for A={A} E={E}")

    # Decodes whose outcome at list size 4 differs from that at 8 or at 2
    for A, E, other in ((39, 108, 8), (24, 96, 8), (12, 108, 2), (20, 70, 2)):
        for _ in range(200):
            esn0 = 10.0 * np.log10(2.0 * (A + 24) / E) + rng.uniform(-1.0, 1.0)
            case = make_case(rng, A, E, DCI, esn0, 0, list_size=REDUCED_LIST_SIZE)
            if outcome_differs(case, other):
                cases.append(case)
                break
        else:
            raise RuntimeError(f"reduced set: no decode for A={A} E={E} that list size {other} changes")

    if max(case["n"] for case in cases) > REDUCED_LOG_N_MAX:
        raise RuntimeError("reduced set: a code is larger than the reduced engine takes")
    return cases


# Fast-node mode

FAST_CODES = ((8, 32), (12, 108), (39, 108), (57, 216), (39, 432), (100, 864), (140, 1728), (20, 70),
              (64, 128), (1, 25), (140, 300), (9, 300))
LEVEL16 = (140, 1728)


def fast_case(code, A, rntis, et, d, list_size=LIST_SIZE, kind=DCI):
    """A fast-mode case from mother-code LLRs, with what its fast nodes exercise."""
    decoder = ListDecoder(code, A, kind, rntis, list_size=list_size, fast=True)
    result = decoder.run(np.asarray(d, dtype=np.int64)[None, :], trace=True)
    any_alive = bool(result["winner"][0] >= 0)
    case = {
        "A": A, "E": code.E, "kind": kind, "n": code.n, "K": code.K, "rntis": rntis, "et": int(et),
        "crc_init": initial_term(A, kind), "d": np.asarray(d), "frozen": code.frozen.astype(int),
        "order": code.order, "ok_mask": int(result["ok_mask"][0]),
        "metric": int(result["metric"][0]), "payload": result["payload"][0],
        "early_stop": int(et and not any_alive), "fast": 1,
    }
    return case, collections.Counter(nodes.node_coverage(decoder.trace, list_size))


def fast_noisy(rng, A, E, esn0_db, et=0, rnti_count=1, list_size=LIST_SIZE, signal=True):
    code = downlink_code(A, E)
    rnti = int(rng.integers(0, 0x10000))
    bits = encode_dci(rng.integers(0, 2, A), rnti, E)
    llrs = quantise(qpsk_soft(bits, esn0_db, rng, signal))
    rntis = [rnti] + [int(v) for v in rng.integers(0, 0x10000, rnti_count - 1)]
    return fast_case(code, A, rntis, et, recover_fixed(llrs[None, :], code)[0], list_size)


def fast_pinned(rng, A, E, flip, strength=(LLR_PEAK, LLR_PEAK), list_size=LIST_SIZE):
    rnti = int(rng.integers(0, 0x10000))
    code, x = codeword(rng, A, E, rnti)
    magnitude = rng.integers(strength[0], strength[1] + 1, code.N)
    sign = np.where(x == 1, -1, 1) * np.where(rng.random(code.N) < flip, -1, 1)
    return fast_case(code, A, [rnti], 0, sign * magnitude, list_size)


def threshold(A, E):
    return 10.0 * np.log10(2.0 * (A + 24) / E)


def outcome_of(result, frame):
    return (int(result["ok_mask"][frame]), int(result["metric"][frame]), tuple(result["payload"][frame]))


def differing(rng, A, E, count, list_size=LIST_SIZE, offsets=(0.0, 1.0, -1.0), batch=200, tries=30):
    """Noisy decodes whose fast-mode record differs from the standard one, so that an engine that
    ignores the mode fails them."""
    code = downlink_code(A, E)
    found = []
    for attempt in range(tries):
        rnti = int(rng.integers(0, 0x10000))
        bits = np.stack([encode_dci(rng.integers(0, 2, A), rnti, E) for _ in range(batch)])
        esn0 = threshold(A, E) + offsets[attempt % len(offsets)]
        d = recover_fixed(quantise(qpsk_soft(bits, esn0, rng)), code)
        standard = ListDecoder(code, A, DCI, [rnti], list_size=list_size).run(d)
        quick = ListDecoder(code, A, DCI, [rnti], list_size=list_size, fast=True).run(d)
        for frame in range(batch):
            if outcome_of(standard, frame) != outcome_of(quick, frame):
                found.append(fast_case(code, A, [rnti], 0, d[frame], list_size))
                if len(found) == count:
                    return found
    raise RuntimeError(f"no {count} decodes of A={A} E={E} that the mode changes")


def count_differing(cases, list_size=LIST_SIZE):
    """Fast cases whose record the standard rules would not give."""
    count = 0
    for case in cases:
        if not case.get("fast"):
            continue
        code = downlink_code(case["A"], case["E"])
        result = ListDecoder(code, case["A"], case["kind"], case["rntis"], list_size=list_size).run(
            np.asarray(case["d"])[None, :])
        count += outcome_of(result, 0) != (case["ok_mask"], case["metric"], tuple(case["payload"]))
    return count


def search(rng, name, make, want, tries):
    """First case from make() whose coverage has every key of want."""
    for _ in range(tries):
        case, counts = make()
        if all(counts[key] for key in want):
            return case, counts
    raise RuntimeError(f"{name}: no case with {want}")


def fast_required(rate0_top, rep_top):
    """Every node type at every stage the fast rules decode it at, and the corner cases.

    No downlink code visits a rate-0 node above stage 7 (above stage 5 for N up
    to 128) or a repetition node above stage 8 (5), so the tops are given.
    """
    keys = {("rate0", s) for s in range(2, rate0_top + 1)} | {("rep", s) for s in range(2, rep_top + 1)}
    keys |= {(name, s) for name in ("rate1", "spc") for s in range(2, 5)}
    return keys | {"not_full", "pinned", "zero", "spc_odd", "spc_even", "tied", "saturated"}


def check_fast(name, stats, required):
    total = sum(stats, collections.Counter())
    missing = sorted((key for key in required if not total[key]), key=str)
    if missing:
        raise RuntimeError(f"{name}: nothing exercises {missing}")
    print(f"{name}: " + ", ".join(f"{key} {total[key]}" for key in sorted(total, key=str)))


def fast_set(rng):
    """The basic codes in fast mode, clean and noisy, noise only, and decodes that the mode changes."""
    cases, stats = [], []
    for A, E in FAST_CODES:
        for pair in (fast_noisy(rng, A, E, threshold(A, E) + 8.0),
                     fast_noisy(rng, A, E, threshold(A, E) + 1.0, rnti_count=int(rng.integers(1, 5)))):
            cases.append(pair[0])
            stats.append(pair[1])
    for A, E in ((39, 216), LEVEL16):
        for et in (1, 0):
            pair = fast_noisy(rng, A, E, 0.0, et=et, rnti_count=2, signal=False)
            cases.append(pair[0])
            stats.append(pair[1])
    for A, E in ((8, 32), (39, 108), (20, 70), (64, 128)):
        for case, counts in differing(rng, A, E, 1):
            cases.append(case)
            stats.append(counts)
    required = fast_required(7, 8) - {"pinned", "saturated"}
    check_fast("fast", stats, required)
    print(f"fast: {count_differing(cases)} of {len(cases)} records differ from the standard decoder's")
    return cases


def fast_codes_standard_set(rng):
    """The decodes of the fast set in the standard mode, with the standard outcomes."""
    cases = []
    for case in fast_set(rng):
        code = downlink_code(case["A"], case["E"])
        result = ListDecoder(code, case["A"], case["kind"], case["rntis"]).run(np.asarray(case["d"])[None, :])
        standard = dict(case, fast=0, ok_mask=int(result["ok_mask"][0]), metric=int(result["metric"][0]),
                        payload=result["payload"][0],
                        early_stop=int(case["et"] and result["winner"][0] < 0))
        cases.append(standard)
    return cases


# The A = 1, E = 25 pair, one of which once got no outcome, then the pairs on
# either side of it
REFILL_CASES = (18, 19, 16, 17, 20, 21)


def refill_set(rng):
    """Decodes of the standard-mode fast set, in pairs for the run that loads the second of each
    pair into buffer 0 in the cycle after its release."""
    cases = fast_codes_standard_set(rng)
    return [cases[index] for index in REFILL_CASES]


def fast_corner_set(rng):
    """The level-16 code's 128-LLR repetition node clean, noisy and pinned at 127, punctured codes with
    LLRs of 0, pinned LLRs, metric saturation, and decodes that the mode changes."""
    cases, stats = [], []

    def add(pair):
        cases.append(pair[0])
        stats.append(pair[1])

    add(fast_noisy(rng, *LEVEL16, threshold(*LEVEL16) + 8.0))
    add(fast_noisy(rng, *LEVEL16, threshold(*LEVEL16) + 0.5))
    add(fast_pinned(rng, *LEVEL16, 0.0))
    add(fast_pinned(rng, *LEVEL16, 0.02))
    add(search(rng, "fast_corner rep_capped", lambda: fast_pinned(rng, *LEVEL16, 0.1, (100, LLR_PEAK)),
               ("rep_capped", ("rep", 7)), 50))
    add(search(rng, "fast_corner zero", lambda: fast_noisy(rng, 39, 140, threshold(39, 140) + 2.0),
               ("zero",), 50))
    add(search(rng, "fast_corner zero", lambda: fast_noisy(rng, 20, 70, threshold(20, 70) + 2.0),
               ("zero",), 50))
    add(search(rng, "fast_corner saturated", lambda: fast_pinned(rng, 9, 1728, 0.02, (32, LLR_PEAK)),
               ("saturated",), 100))
    add(search(rng, "fast_corner saturated", lambda: fast_pinned(rng, 12, 1728, 0.05, (32, LLR_PEAK)),
               ("saturated",), 100))
    for A, E in ((39, 216), (20, 70), (64, 128)):
        add(fast_pinned(rng, A, E, 0.02))
    for A, E in ((8, 32), (57, 216), (140, 1728), (12, 108), (100, 864), (64, 128)):
        for pair in differing(rng, A, E, 1):
            add(pair)
    check_fast("fast_corner", stats, {("rep", 7), "pinned", "zero", "saturated", "rep_capped", "spc_odd",
                                      "spc_even", "not_full"})
    print(f"fast_corner: {count_differing(cases)} of {len(cases)} records differ from the standard decoder's")
    return cases


def fast_two_frames_set(rng):
    """Pairs of decodes of one code, started together so that both frames reach the same nodes in the
    same cycles. The last two pairs put a standard decode beside a fast one."""
    cases, stats = [], []
    for A, E in ((140, 1728), (57, 216), (20, 70), (64, 128), (39, 108), (100, 864)):
        for case, counts in differing(rng, A, E, 2):
            cases.append(case)
            stats.append(counts)
    for A, E in ((57, 216), (140, 1728)):
        cases.append(fast_noisy(rng, A, E, threshold(A, E) + 1.5)[0])
        cases.append(make_case(rng, A, E, DCI, threshold(A, E) + 1.5, 0))
    check_fast("fast_two_frames", stats, {("spc", 2), ("spc", 3), ("spc", 4), ("rate1", 2), ("rate1", 4)})
    print(f"fast_two_frames: {count_differing(cases)} of {len(cases)} records differ from the standard decoder's")
    return cases


def fast_abort_set(rng):
    """Short codes whose first node is a rate-1 or SPC node a few tree operations from the root, so
    that aborts early in a decode land in its split chain or in its CRC work."""
    cases, stats = [], []
    for A, E in ((8, 32), (1, 25), (12, 36), (20, 64), (40, 64), (16, 128)):
        for case, counts in [fast_noisy(rng, A, E, threshold(A, E) + 8.0)] + differing(rng, A, E, 1):
            cases.append(case)
            stats.append(counts)
    check_fast("fast_abort", stats, {("rate1", 4), ("spc", 2)})
    print(f"fast_abort: {count_differing(cases)} of {len(cases)} records differ from the standard decoder's")
    return cases


def fast_reduced_set(rng):
    """Fast mode in the build with a list of four and mother codes up to N = 128."""
    cases, stats = [], []

    def add(pair):
        cases.append(pair[0])
        stats.append(pair[1])

    for A, E in ((8, 32), (1, 25), (40, 64), (12, 108), (39, 108), (20, 70), (24, 96), (16, 128),
                 (64, 128), (104, 128)):
        add(fast_noisy(rng, A, E, threshold(A, E) + 8.0, list_size=REDUCED_LIST_SIZE))
        add(fast_noisy(rng, A, E, threshold(A, E) + 1.0, rnti_count=int(rng.integers(1, 5)),
                       list_size=REDUCED_LIST_SIZE))
    for A, E in ((39, 108), (64, 128)):
        add(fast_noisy(rng, A, E, 0.0, et=1, rnti_count=2, signal=False, list_size=REDUCED_LIST_SIZE))
    for A, E in ((39, 108), (20, 70), (104, 128)):
        add(fast_pinned(rng, A, E, 0.02, list_size=REDUCED_LIST_SIZE))
    add(search(rng, "fast_reduced saturated",
               lambda: fast_pinned(rng, 12, 108, 0.05, (32, LLR_PEAK), list_size=REDUCED_LIST_SIZE),
               ("saturated",), 200))
    for A, E in ((8, 32), (39, 108), (20, 70), (64, 128), (12, 108), (24, 96)):
        for pair in differing(rng, A, E, 1, list_size=REDUCED_LIST_SIZE):
            add(pair)
    if max(case["n"] for case in cases) > REDUCED_LOG_N_MAX:
        raise RuntimeError("fast_reduced set: a code is larger than the reduced engine takes")
    check_fast("fast_reduced", stats, fast_required(5, 5))
    print(f"fast_reduced: {count_differing(cases, REDUCED_LIST_SIZE)} of {len(cases)} records differ "
          "from the standard decoder's")
    return cases


# A node of 16 LLRs keeps its frame's CRC queue for 8 cycles. These codes
# reach another fast node soon after one, with no leaf pair between.

QUEUE_CODES = ((22, 46), (34, 64), (21, 46), (27, 64), (23, 53), (41, 74), (52, 116), (70, 214),
               (114, 319), (57, 108), (80, 216), (95, 216))
QUEUE_CODES_REDUCED = ((22, 46), (34, 64), (21, 46), (27, 64), (20, 49), (19, 49), (14, 49), (10, 34))
QUEUE_OPS_MAX = 4


def lowest_common_stage(first, other):
    stage = 0
    while (first >> stage) != (other >> stage):
        stage += 1
    return stage


def queue_followers(code):
    """The fast node that comes next after each rate-1 or SPC node of stage 4, where no leaf pair
    comes first, as its type name, its stage and the tree operations issued before its first row."""
    walk = nodes.fast_walk(code.frozen, code.n)
    followers = []
    for index, (stage, first, kind) in enumerate(walk):
        if stage != 4 or kind not in (nodes.NODE_RATE1, nodes.NODE_SPC):
            continue
        rest = [step for step in walk[index + 1:] if step[2] != nodes.NODE_RATE0]
        if not rest or rest[0][0] == 1:
            continue
        next_stage, next_first, next_kind = rest[0]
        ops = lowest_common_stage(first, next_first) - 1 - next_stage
        followers.append((nodes.NODE_NAMES[next_kind], next_stage, ops))
    return followers


def queue_pairs(rng, codes, list_size):
    """Two noisy decodes of each code, for the testbench's pairs, each code checked to have a
    fast node within QUEUE_OPS_MAX operations of a 16-LLR node."""
    cases, stats = [], []
    for A, E in codes:
        followers = queue_followers(downlink_code(A, E))
        if not any(ops <= QUEUE_OPS_MAX for _, _, ops in followers):
            raise RuntimeError(f"queue set: no fast node soon after a 16-LLR node for A={A} E={E}")
        for offset in (3.0, 1.0):
            case, counts = fast_noisy(rng, A, E, threshold(A, E) + offset, list_size=list_size)
            cases.append(case)
            stats.append(counts)
        print(f"A={A} E={E}: after a 16-LLR node " +
              ", ".join(f"{kind} {stage} at {ops} operations" for kind, stage, ops in followers))
    return cases, stats


def fast_queue_set(rng):
    """Codes that end a fast node soon after one of 16 LLRs, with a list of eight."""
    cases, stats = queue_pairs(rng, QUEUE_CODES, LIST_SIZE)
    check_fast("fast_queue", stats, {("rate1", 4), ("spc", 4), ("rate1", 2), ("rep", 2), ("rep", 4),
                                     "not_full"})
    return cases


def fast_queue_reduced_set(rng):
    """The same with a list of four, whose rate-1 node of 16 LLRs makes only three splits."""
    cases, stats = queue_pairs(rng, QUEUE_CODES_REDUCED, REDUCED_LIST_SIZE)
    if max(case["n"] for case in cases) > REDUCED_LOG_N_MAX:
        raise RuntimeError("fast_queue_reduced set: a code is larger than the reduced engine takes")
    check_fast("fast_queue_reduced", stats, {("rate1", 4), ("spc", 4), "not_full"})
    return cases


# Adaptive list: a first pass at a list of two, and the full list only when
# no path of it passes

ADAPTIVE_CODES = ((39, 108), (57, 216), (39, 432), (140, 1728), (20, 70), (64, 128))


def adaptive_case(rng, A, E, kind, esn0_db, et, signal=True, rnti_count=1, list_size=LIST_SIZE, fast=False):
    """One adaptive decode of received LLRs, with the model's outcome and its first pass."""
    rnti = int(rng.integers(0, 0x10000))
    payload = rng.integers(0, 2, A)
    bits = encode_pbch(payload, E) if kind == PBCH else encode_dci(payload, rnti, E)
    llrs = np.where(bits == 1, -31, 31) if esn0_db is None else quantise(qpsk_soft(bits, esn0_db, rng, signal))
    rntis = [0] if kind == PBCH else [rnti] + [int(v) for v in rng.integers(0, 0x10000, rnti_count - 1)]
    outcome = decode(llrs, A, E, kind, rntis, et=bool(et), fast=fast, adaptive=True, list_size=list_size)
    code = downlink_code(A, E)
    return {
        "A": A, "E": E, "kind": kind, "n": code.n, "K": code.K, "rntis": rntis, "et": int(et),
        "crc_init": initial_term(A, kind), "d": recover_fixed(llrs[None, :], code)[0],
        "frozen": code.frozen.astype(int), "order": code.order, "ok_mask": outcome.ok_mask,
        "metric": outcome.metric, "payload": outcome.payload,
        "early_stop": int(et and outcome.second_pass and outcome.winner < 0), "fast": int(fast),
        "adaptive": 1, "list_size": outcome.list_size, "second_pass": bool(outcome.second_pass),
        "first_stop": outcome.first_pass.et_leaf,
    }


def adaptive_search(rng, name, make, want, tries=600):
    for _ in range(tries):
        case = make()
        if want(case):
            return case
    raise RuntimeError(f"{name}: no case found")


def passes_first(case):
    return not case["second_pass"]


def passes_second(case):
    return case["second_pass"] and case["ok_mask"] != 0


def fails_both(case):
    return case["second_pass"] and case["ok_mask"] == 0


def adaptive_summary(name, cases):
    kinds = collections.Counter()
    for case in cases:
        kind = "first" if passes_first(case) else ("second" if passes_second(case) else "none")
        kinds[f"{kind}_{'fast' if case['fast'] else 'standard'}_et{case['et']}"] += 1
    print(f"{name}: " + ", ".join(f"{key} {kinds[key]}" for key in sorted(kinds)))


def adaptive_set(rng, codes=ADAPTIVE_CODES, list_size=LIST_SIZE):
    """Per code and mode, a first pass that passes, one that fails and then passes at the full list
    (early termination on and off in turn), and one that fails in both passes. Then a PBCH, and a
    shared decode whose first pass passes for one RNTI slot of two."""
    cases = []
    for index, (A, E) in enumerate(codes):
        for fast in (False, True):
            et = (index + int(fast)) % 2
            cases.append(adaptive_search(rng, "adaptive first", lambda: adaptive_case(
                rng, A, E, DCI, threshold(A, E) + 6.0, et, fast=fast, list_size=list_size), passes_first))
            cases.append(adaptive_search(rng, f"adaptive second A={A} E={E}", lambda: adaptive_case(
                rng, A, E, DCI, threshold(A, E) + rng.uniform(-1.5, 1.5), et, fast=fast,
                rnti_count=int(rng.integers(1, 3)), list_size=list_size), passes_second))
            cases.append(adaptive_case(rng, A, E, DCI, 0.0, 1 - et, signal=False, rnti_count=2, fast=fast,
                                       list_size=list_size))
    if list_size == LIST_SIZE:
        cases.append(adaptive_case(rng, 32, 864, PBCH, None, 1, fast=True, list_size=list_size))
    cases.append(adaptive_search(rng, "adaptive shared", lambda: adaptive_case(
        rng, 39, 108, DCI, threshold(39, 108) + 6.0, 1, rnti_count=2, fast=True, list_size=list_size),
        lambda case: passes_first(case) and case["ok_mask"] == 1))
    if not all(any(want(case) and case["et"] == et for case in cases)
               for want in (passes_second, fails_both) for et in (0, 1)):
        raise RuntimeError("adaptive set: a second pass is missing with early termination on or off")
    adaptive_summary("adaptive", cases)
    return cases


def adaptive_isolation_set(rng):
    """First passes that stop early in the middle of the tree, in fast and standard mode, so that
    splits, node rows, leaf sorts and CRC work of the first pass are in flight at its end."""
    cases = []
    codes = ((39, 108), (57, 216), (20, 70), (64, 128), (12, 108), (40, 64), (22, 46), (34, 64),
             (57, 108), (80, 216), (39, 432), (100, 864))
    for index, (A, E) in enumerate(codes):
        for fast in (True, True, False):
            cases.append(adaptive_search(rng, "adaptive_isolation", lambda: adaptive_case(
                rng, A, E, DCI, threshold(A, E) + rng.uniform(-3.0, 0.0), index % 2, fast=fast,
                signal=bool(rng.integers(0, 2))),
                lambda case: case["second_pass"] and case["first_stop"] >= 0))

    # Fast first passes that stop at the last bit of a rate-1 or SPC node of 8 or 16 LLRs which a leaf
    # pair follows, so that the frame walks on toward the pair while the node's bits are still in the
    # CRC queue
    for A, E in ((21, 432), (24, 64), (36, 108), (36, 432), (39, 108), (39, 432), (51, 216), (54, 216),
                 (57, 432), (60, 432)):
        ends = node_ends_before_leaf(downlink_code(A, E))
        cases.append(adaptive_search(rng, f"adaptive_isolation leaf A={A} E={E}", lambda: adaptive_case(
            rng, A, E, DCI, threshold(A, E) + rng.uniform(-3.0, 0.0), 1, fast=True,
            signal=bool(rng.integers(0, 2))),
            lambda case: case["second_pass"] and case["first_stop"] in ends))

    # Last, a clean standard decode of a long code beside a noise decode whose first pass stops at the
    # first bit of a pair of information bits. The testbench starts the second at a sweep of offsets
    # (+stagger). Where the older frame takes the sorter in the cycle in which the younger frame's
    # first bit comes back, the chained sort of the second bit goes a cycle later and is still in
    # flight at the stop. This pair of codes did so at the most offsets of the pairs tried.
    cases.append(adaptive_search(rng, "adaptive_isolation older", lambda: adaptive_case(
        rng, 100, 864, DCI, threshold(100, 864) + 6.0, 1), passes_first))
    pairs = information_pairs(downlink_code(64, 128))
    cases.append(adaptive_search(rng, "adaptive_isolation pair", lambda: adaptive_case(
        rng, 64, 128, DCI, 0.0, 1, signal=False),
        lambda case: case["second_pass"] and case["first_stop"] in pairs))
    adaptive_summary("adaptive_isolation", cases)
    return cases


def information_pairs(code):
    """First leaves of the stage-1 nodes whose two bits are both information bits."""
    return [leaf for leaf in range(0, code.N, 2) if not code.frozen[leaf] and not code.frozen[leaf + 1]]


def node_ends_before_leaf(code):
    """Last leaves of the rate-1 and SPC nodes of stage 3 or 4 that a leaf pair follows in fast mode."""
    walk = nodes.fast_walk(code.frozen, code.n)
    ends = []
    for index, (stage, first, kind) in enumerate(walk):
        if stage >= 3 and kind in (nodes.NODE_RATE1, nodes.NODE_SPC):
            rest = [step for step in walk[index + 1:] if step[2] != nodes.NODE_RATE0]
            if rest and rest[0][0] == 1:
                ends.append(first + (1 << stage) - 1)
    return ends


def adaptive_two_frames_set(rng):
    """Pairs of one code started together: one decided by its first pass beside one that restarts,
    both decided by first passes, and both restarting in the same cycle."""
    cases = []
    for A, E in ((57, 216), (140, 1728), (39, 108), (64, 128)):
        for fast in (True, False):
            first = adaptive_search(rng, "adaptive_two_frames first", lambda: adaptive_case(
                rng, A, E, DCI, threshold(A, E) + 6.0, 1, fast=fast), passes_first)
            second = adaptive_search(rng, "adaptive_two_frames second", lambda: adaptive_case(
                rng, A, E, DCI, threshold(A, E) + rng.uniform(-1.0, 1.0), 1, fast=fast), passes_second)
            cases += [first, second, second, first]
            cases.append(adaptive_search(rng, "adaptive_two_frames first", lambda: adaptive_case(
                rng, A, E, DCI, threshold(A, E) + 6.0, 0, fast=fast), passes_first))
            cases.append(first)
    # The same noise in both frames, so that both first passes stop in one cycle
    for A, E in ((39, 108), (57, 216)):
        noise = adaptive_case(rng, A, E, DCI, 0.0, 1, signal=False, fast=True)
        cases += [noise, noise]
    # Last, a long and a short noise decode, which the testbench starts at a
    # sweep of offsets. Frames that share the units restart mostly on cycles
    # of opposite parity, and these two are ready to restart in one cycle at
    # one offset of the sweep.
    cases.append(adaptive_case(rng, 57, 216, DCI, 0.0, 0, signal=False))
    cases.append(adaptive_case(rng, 8, 32, DCI, 0.0, 0, signal=False, fast=True))
    adaptive_summary("adaptive_two_frames", cases)
    return cases


def adaptive_abort_set(rng):
    """Short codes whose first pass fails, noise only or near the waterfall, for aborts in each
    pass and in the restart."""
    cases = []
    for A, E in ((8, 32), (12, 36), (20, 64), (39, 108), (1, 25), (16, 128)):
        for fast in (True, False):
            cases.append(adaptive_case(rng, A, E, DCI, 0.0, 0, signal=False, fast=fast))
            cases.append(adaptive_search(rng, "adaptive_abort", lambda: adaptive_case(
                rng, A, E, DCI, threshold(A, E) + rng.uniform(-1.0, 1.0), 1, fast=fast), passes_second))
    adaptive_summary("adaptive_abort", cases)
    return cases


def adaptive_reduced_set(rng):
    """The adaptive set in the build with a list of four and mother codes up to N = 128."""
    cases = adaptive_set(rng, ((39, 108), (20, 70), (64, 128), (24, 96)), REDUCED_LIST_SIZE)
    if max(case["n"] for case in cases) > REDUCED_LOG_N_MAX:
        raise RuntimeError("adaptive_reduced set: a code is larger than the reduced engine takes")
    return cases


SETS = {"basic": basic_set, "chain": chain_set, "saturate": saturate_set, "share": share_set,
        "reduced": reduced_set, "fast": fast_set, "fast_codes_standard": fast_codes_standard_set,
        "fast_corner": fast_corner_set, "refill": refill_set,
        "fast_two_frames": fast_two_frames_set,
        "fast_abort": fast_abort_set, "fast_reduced": fast_reduced_set, "fast_queue": fast_queue_set,
        "fast_queue_reduced": fast_queue_reduced_set, "adaptive": adaptive_set,
        "adaptive_isolation": adaptive_isolation_set, "adaptive_two_frames": adaptive_two_frames_set,
        "adaptive_abort": adaptive_abort_set, "adaptive_reduced": adaptive_reduced_set}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, default=OUT_DIR)
    parser.add_argument("sets", nargs="*", default=sorted(SETS))
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    for name in args.sets:
        rng = np.random.default_rng(args.seed)
        cases = SETS[name](rng)
        path = args.out / f"{name}.txt"
        with open(path, "w") as out:
            out.write(f"# Generated by dv/unit/engine/gen_engine_cases.py --seed {args.seed} {name}\n")
            out.write(f"{len(cases)}\n")
            for case in cases:
                out.write(format_case(case) + "\n")
        print(f"{path}: {len(cases)} cases")


if __name__ == "__main__":
    main()
