import numpy as np
import pytest
import py3gpp

from dv.model.decoder import recover_float
from dv.model.polar import (PUNCTURING, REPETITION, SHORTENING, attach_crc, coded_bit_interleave,
                            downlink_code, encode_dci, encode_pbch, encode_uci, encode_uci_job,
                            encode_uci_segment, mother_exponent, place_bits, polar_transform,
                            row_weight, uci_code, uci_job_valid, uci_segment_code, uci_segments)


def py3gpp_chain(block, E, n_max, interleaved):
    codeword = py3gpp.nrPolarEncode(np.asarray(block), E, nmax=n_max, iil=interleaved)
    return py3gpp.nrRateMatchPolar(codeword, len(block), E)


@pytest.mark.parametrize("E", [864, 1728])
def test_dci_levels_8_and_16_match_py3gpp(E):
    rng = np.random.default_rng(E)
    for A in list(range(9, 141, 3)) + [140]:
        payload = rng.integers(0, 2, A)
        rnti = int(rng.integers(0, 0x10000))
        assert downlink_code(A, E).N == 512
        block = py3gpp.nrCRCEncode(np.concatenate([np.ones(24, dtype=int), payload]), "24C", rnti)[24:, 0]
        assert np.array_equal(encode_dci(payload, rnti, E), py3gpp_chain(block, E, 9, True)), A


def test_pbch_matches_py3gpp():
    rng = np.random.default_rng(32)
    for _ in range(5):
        payload = rng.integers(0, 2, 32)
        block = py3gpp.nrCRCEncode(payload, "24C")[:, 0]
        assert np.array_equal(encode_pbch(payload), py3gpp_chain(block, 864, 9, True))


def test_uci_without_parity_matches_py3gpp():
    rng = np.random.default_rng(11)
    points = [(54, 1024), (100, 1200), (200, 2048), (359, 4000), (360, 1087), (1012, 1050), (77, 8192)]
    for A, E in points:
        code = uci_code(A, E)
        assert code.N == 1024 and code.n_pc == 0
        payload = rng.integers(0, 2, A)
        block = py3gpp.nrCRCEncode(payload, "11")[:, 0]
        assert np.array_equal(encode_uci(payload, E, interleave_coded_bits=False),
                              py3gpp_chain(block, E, 10, False)), (A, E)


def test_rate_recovery_matches_py3gpp():
    rng = np.random.default_rng(3)
    for A, E in [(32, 864), (57, 1728), (100, 864)]:
        code = downlink_code(A, E)
        llrs = rng.normal(0, 3, E)
        reference = py3gpp.nrRateRecoverPolar(llrs, code.K, code.N, discardRepetition=False)
        assert np.allclose(recover_float(llrs[None, :], code)[0], reference)


def test_mother_code_length():
    # K = 56, E = 864 (PBCH), K = 36, E = 108 (level 1), the 9/8 rule and n_min
    assert mother_exponent(56, 864, 9) == 9
    assert mother_exponent(36, 108, 9) == 7
    assert mother_exponent(30, 70, 9) == 6
    assert mother_exponent(40, 140, 9) == 7
    assert mother_exponent(40, 150, 9) == 8
    assert mother_exponent(25, 25, 9) == 5
    assert mother_exponent(100, 8000, 10) == 10


def test_selection_modes_and_shortened_bits_are_zero():
    rng = np.random.default_rng(5)
    seen = set()
    for A in [1, 12, 39, 57, 140]:
        K = A + 24
        for E in sorted(set(range(K, 1729, 37)) | {64, 70, 128, 140, 256, 280, 512, 560}):
            if E < K:
                continue
            code = downlink_code(A, E)
            seen.add((code.N, code.mode))
            if code.mode != SHORTENING:
                continue
            block = attach_crc(rng.integers(0, 2, A), "24C")
            x = polar_transform(place_bits(block, code))
            assert not x[code.J[E:]].any()
    for N in [64, 128, 256, 512]:
        assert (N, PUNCTURING) in seen and (N, SHORTENING) in seen and (N, REPETITION) in seen


def test_coded_bit_interleaver_small_example():
    # T = 3: rows e0 e1 e2 / e3 e4 / e5, read by columns
    assert coded_bit_interleave(np.arange(6)).tolist() == [0, 3, 5, 1, 4, 2]
    # T = 4 with two empty cells: rows 0 1 2 3 / 4 5 6 / 7 / -
    assert coded_bit_interleave(np.arange(8)).tolist() == [0, 4, 7, 1, 5, 2, 6, 3]
    out = coded_bit_interleave(np.arange(180))
    assert sorted(out.tolist()) == list(range(180))


def test_uci_parity_bits():
    # A = 19, E = 180: CRC6, three parity bits, none by minimum row weight
    code = uci_code(19, 180)
    assert (code.K, code.n_pc, code.n_pc_wm) == (25, 3, 0)
    assert len(code.info) == 28 and set(code.parity) <= set(code.info)
    by_reliability = [int(i) for i in code_order(code)]
    assert sorted(code.parity.tolist()) == sorted(by_reliability[:3])

    # E - K + 3 > 192 puts one parity bit on the lightest row among the K most reliable
    code = uci_code(12, 300)
    assert (code.K, code.n_pc_wm) == (18, 1)
    ranked = code_order(code)
    reliable = ranked[len(ranked) - code.K:]
    lightest = min(row_weight(i) for i in reliable)
    extra = [i for i in code.parity if i not in ranked[:2]]
    assert len(extra) == 1 and row_weight(extra[0]) == lightest


def code_order(code):
    from dv.model.tables import RELIABILITY
    return [int(i) for i in RELIABILITY if i < code.N and i in set(code.info.tolist())]


def test_uci_parity_shift_register():
    # Each parity bit equals the XOR of the earlier information bits whose index is congruent mod 5.
    rng = np.random.default_rng(19)
    code = uci_code(19, 180)
    block = attach_crc(rng.integers(0, 2, 19), "6")
    u = place_bits(block, code)
    info = [int(i) for i in code.info if i not in set(code.parity.tolist())]
    for p in code.parity:
        expected = 0
        for i in info:
            if i < p and (p - i) % 5 == 0:
                expected ^= int(u[i])
        assert u[p] == expected
    assert np.array_equal(u[info], block)


def test_uci_example_from_requirements():
    rng = np.random.default_rng(2)
    e = encode_uci(rng.integers(0, 2, 19), 180)
    assert e.shape == (180,) and set(np.unique(e)) <= {0, 1}


# Two-segment UCI

def test_segment_split_of_the_interface_example():
    plan = uci_segments(1013, 2001)
    assert plan.two
    assert (plan.A_prime, plan.F, plan.s, plan.K_r, plan.E_r) == (1014, 1, 506, 518, 1000)
    plan = uci_segments(360, 1088)
    assert plan.two and (plan.F, plan.s, plan.K_r, plan.E_r) == (0, 180, 191, 544)
    assert uci_segments(1706, 1728).K_r == 864


@pytest.mark.parametrize("A, E, two", [(1012, 8192, True), (1013, 2100, True), (359, 8192, False),
                                       (360, 1087, False), (360, 1088, True), (1012, 1087, False),
                                       (1706, 1728, True), (12, 18, False)])
def test_segment_thresholds(A, E, two):
    assert uci_segments(A, E).two == two


@pytest.mark.parametrize("A, E, valid", [
    # one segment as before, K plus three parity-check bits below A = 20
    (11, 100, False), (12, 20, False), (12, 21, True), (19, 27, False), (19, 28, True),
    (20, 30, False), (20, 31, True), (1012, 1022, False), (1012, 1023, True), (359, 8192, True),
    (359, 8193, False),
    # two segments, E_r against K_r and the 8,192 limit
    (360, 1088, True), (1706, 1727, False), (1706, 1728, True), (1706, 16385, True),
    (1706, 16386, False), (1013, 1035, False), (1013, 1036, True), (1707, 4000, False)])
def test_uci_admission_limits(A, E, valid):
    assert uci_job_valid(A, E) == valid


def test_one_segment_job_is_the_single_segment_encoding():
    rng = np.random.default_rng(40)
    for A, E in [(12, 21), (19, 180), (20, 31), (100, 500), (359, 8192), (360, 1087), (1012, 1050)]:
        payload = rng.integers(0, 2, A)
        packet = encode_uci_job(payload, E)
        assert packet.dtype == np.uint8
        assert np.array_equal(packet, encode_uci(payload, E)), (A, E)


@pytest.mark.parametrize("A, E", [(1013, 2001), (1014, 2048), (360, 1089), (361, 1088), (1706, 1728),
                                  (1706, 16385), (500, 1601)])
def test_two_segment_packet_layout(A, E):
    rng = np.random.default_rng(A + E)
    payload = rng.integers(0, 2, A)
    packet = encode_uci_job(payload, E)
    assert packet.shape == (E,) and packet.dtype == np.uint8

    # Segments built here from the rule, filler first
    half = (A + 1) // 2
    filler = 2 * half - A
    first = np.concatenate([np.zeros(filler, dtype=np.int64), payload[: half - filler]])
    second = payload[half - filler:]
    assert len(first) == len(second) == half
    E_r = E // 2
    assert np.array_equal(packet[:E_r], encode_uci_segment(first, E_r))
    assert np.array_equal(packet[E_r: 2 * E_r], encode_uci_segment(second, E_r))
    assert not packet[2 * E_r:].any()


def test_segments_share_one_code():
    for A, E in [(1013, 2001), (1706, 1728), (360, 1088), (700, 1500), (360, 1200)]:
        plan = uci_segments(A, E)
        code = uci_segment_code(plan.K_r - 11, plan.E_r)
        assert code.K == plan.K_r and code.n_pc == 0 and code.crc == "11" and code.usable
        assert not code.interleaved


def test_refused_job_cannot_be_encoded():
    with pytest.raises(ValueError):
        encode_uci_job(np.zeros(1706, dtype=np.int64), 1727)
