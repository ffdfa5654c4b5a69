"""UCI encoding of the model against py3gpp, one segment and two, and the constructor's UCI masks against the model."""

from pathlib import Path

import numpy as np
import py3gpp
import pytest

from dv.model.polar import (REPETITION, UL_N_MAX, coded_bit_interleave, encode_uci, encode_uci_job, uci_code,
                            uci_job_valid, uci_segment_code)
from dv.model.tables import RELIABILITY

ROOT = Path(__file__).resolve().parents[3]
MASKS = ROOT / "dv/tests/cases/construct/uci_masks.txt"
UNIT_CASES = sorted((ROOT / "dv/tests/cases/uci").glob("*.txt"))


def single_segment(A, E):
    return A < 1013 and (A < 360 or E < 1088)


def py3gpp_exponent(A, E):
    """The n that py3gpp's chain can be run with for this job, or None.

    py3gpp places no parity-check bits, so A must be 20 or more (CRC11), and
    its rate matcher only repeats, so E must be at least N.
    """
    code = uci_code(A, E)
    if code.n_pc or code.mode != REPETITION:
        return None
    return code.n


def py3gpp_uci(payload, E, n_max):
    block = py3gpp.nrCRCEncode(np.asarray(payload), "11")[:, 0]
    codeword = py3gpp.nrPolarEncode(block, E, nmax=n_max, iil=False)
    return py3gpp.nrRateMatchPolar(codeword, len(block), E)


def own_rule_sweep(rng):
    """Jobs where py3gpp's own N for UCI (2^10) is the N of section 5.3.1.

    That holds for K of 65 or more (A >= 54), which makes 8K exceed 512, with E of
    1,024 or more.
    """
    points = []
    for A in [54, 55, 100, 359, 360, 700, 1012]:
        for E in [1024, 1025, 1087, 1088, 2047, 4096, 8192]:
            if single_segment(A, E):
                points.append((A, E))
    while len(points) < 90:
        A = int(rng.integers(54, 1013))
        E = int(rng.integers(1024, 8193)) if A < 360 else int(rng.integers(1024, 1088))
        points.append((A, E))
    return points


def small_n_sweep(rng):
    """Repetition with N of 256 or 512, where py3gpp is run with the model's N.

    With CRC11, K is at least 31, so N is never below 256.
    """
    points = [(20, 256), (20, 8192), (21, 1023), (53, 512), (53, 1000), (60, 520), (100, 576),
              (40, 600)]
    while len(points) < 60:
        A = int(rng.integers(20, 360))
        E = int(rng.integers(A + 11, 1100))
        if py3gpp_exponent(A, E) in (8, 9):
            points.append((A, E))
    return points


def test_own_rule_region_edges():
    assert uci_code(54, 1024).N == 1024
    assert uci_code(53, 8192).N == 512
    assert uci_code(100, 1023).mode != REPETITION
    assert py3gpp_exponent(19, 8192) is None


def test_uci_matches_py3gpp_with_its_own_n():
    rng = np.random.default_rng(20)
    for A, E in own_rule_sweep(rng):
        assert py3gpp_exponent(A, E) == UL_N_MAX, (A, E)
        payload = rng.integers(0, 2, A)
        assert np.array_equal(encode_uci(payload, E, interleave_coded_bits=False),
                              py3gpp_uci(payload, E, UL_N_MAX)), (A, E)


def test_uci_matches_py3gpp_at_the_model_n():
    rng = np.random.default_rng(21)
    seen = set()
    for A, E in small_n_sweep(rng):
        n = py3gpp_exponent(A, E)
        seen.add(n)
        payload = rng.integers(0, 2, A)
        assert np.array_equal(encode_uci(payload, E, interleave_coded_bits=False),
                              py3gpp_uci(payload, E, n)), (A, E)
    assert seen == {8, 9}


# Two segments

def segment_blocks(payload):
    """Segment 0 is the filler (A odd) and the first half, segment 1 the rest."""
    A = len(payload)
    half = (A + 1) // 2
    filler = 2 * half - A
    return [np.concatenate([np.zeros(filler, dtype=int), payload[: half - filler]]), payload[half - filler:]]


def segment_exponent(A, E):
    """The n that py3gpp runs both segments with, or None where they are punctured or shortened."""
    code = uci_segment_code((A + 1) // 2, E // 2)
    return code.n if code.mode == REPETITION else None


def py3gpp_two_segments(payload, E):
    n = segment_exponent(len(payload), E)
    halves = [coded_bit_interleave(py3gpp_uci(block, E // 2, n)) for block in segment_blocks(payload)]
    return np.concatenate(halves + [np.zeros(E % 2, dtype=int)])


def two_segment_sweep(rng):
    points = [(360, 1088), (360, 1089), (361, 1152), (361, 1153), (500, 2048), (1012, 2048),
              (1012, 8192), (1013, 2048), (1013, 2049), (1014, 2050), (1706, 2048), (1706, 2049),
              (1706, 16384), (1706, 16385), (1100, 3001)]
    while len(points) < 60:
        A = int(rng.integers(360, 1707))
        E = int(rng.integers(1088, 16386))
        if uci_job_valid(A, E) and segment_exponent(A, E) is not None:
            points.append((A, E))
    return points


def test_two_segment_region_edges():
    assert segment_exponent(360, 1088) == 9
    assert segment_exponent(361, 1153) == 9
    assert segment_exponent(360, 1154) is None
    assert segment_exponent(1013, 2046) is None
    assert segment_exponent(1013, 2048) == 10


def test_two_segment_jobs_match_py3gpp_per_segment():
    rng = np.random.default_rng(22)
    seen = set()
    for A, E in two_segment_sweep(rng):
        seen.add(segment_exponent(A, E))
        payload = rng.integers(0, 2, A)
        assert np.array_equal(encode_uci_job(payload, E), py3gpp_two_segments(payload, E)), (A, E)
    assert seen == {9, 10}


def read_masks():
    for line in MASKS.read_text().splitlines():
        if line.startswith("#"):
            continue
        fields = line.split()
        yield int(fields[0]), int(fields[1]), int(fields[6]), int(fields[7], 16), int(fields[8], 16)


def test_constructor_masks_follow_the_model():
    checked = 0
    for A, E, error, frozen, parity in read_masks():
        if error:
            continue
        code = uci_code(A, E)
        expected_frozen = sum(1 << q for q in range(1 << UL_N_MAX) if q >= code.N or code.frozen[q])
        expected_parity = sum(1 << int(q) for q in code.parity)
        assert (frozen, parity) == (expected_frozen, expected_parity), (A, E)
        checked += 1
    assert checked > 300


@pytest.mark.parametrize("A, E", [(12, 300), (15, 220)])
def test_minimum_weight_parity_bit_is_among_the_k_most_reliable(A, E):
    # E - K + 3 > 192 places one parity bit by row weight. At A = 15, E = 220 the
    # lightest row among the K + 1 most reliable is the least reliable of them.
    code = uci_code(A, E)
    assert (code.n_pc, code.n_pc_wm) == (3, 1)
    ranked = [int(i) for i in RELIABILITY if i < code.N and i in set(code.info.tolist())]
    reliable = ranked[len(ranked) - code.K:]
    weights = [bin(i).count("1") for i in reliable]
    lightest = [i for i, w in zip(reliable, weights) if w == min(weights)]
    assert sorted(code.parity.tolist()) == sorted(ranked[:2] + [lightest[-1]])


def read_unit_cases(path):
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            continue
        fields = line.split()
        A, E, N, error_beat = int(fields[0]), int(fields[1]), int(fields[2]), int(fields[9])
        payload, coded = int(fields[10], 16), int(fields[11], 16)
        yield A, E, N, error_beat, [(payload >> k) & 1 for k in range(A)], coded


def pack(bits):
    return sum(int(bit) << j for j, bit in enumerate(bits))


def unit_case_reference(A, E, payload):
    """N, the model's packet and py3gpp's packet (None where it does not cover the job)."""
    payload = np.asarray(payload)
    if single_segment(A, E):
        n = py3gpp_exponent(A, E)
        covered = coded_bit_interleave(py3gpp_uci(payload, E, n)) if n is not None else None
        return uci_code(A, E).N, encode_uci(payload, E), covered
    n = segment_exponent(A, E)
    covered = py3gpp_two_segments(payload, E) if n is not None else None
    return uci_segment_code((A + 1) // 2, E // 2).N, encode_uci_job(payload, E), covered


@pytest.mark.parametrize("path", UNIT_CASES, ids=lambda path: path.name)
def test_encoder_unit_cases(path):
    """The unit test's expected bytes are the model's, and py3gpp's where it covers the job."""
    covered = 0
    for A, E, N, error_beat, payload, coded in read_unit_cases(path):
        if error_beat >= 0:
            assert coded == 0
            continue
        model_n, model_bits, py3gpp_bits = unit_case_reference(A, E, payload)
        assert model_n == N
        assert coded == pack(model_bits), (path.name, A, E)
        if py3gpp_bits is not None:
            assert coded == pack(py3gpp_bits), (path.name, A, E)
            covered += 1
    assert covered > 0
