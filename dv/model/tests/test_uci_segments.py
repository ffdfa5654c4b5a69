"""Bit order of two-segment UCI packets, decoded back to the payload apart from the model's encoder."""

import math

import numpy as np
import py3gpp
import pytest

from dv.model import slot_model as sm
from dv.model.polar import (PUNCTURING, REPETITION, SHORTENING, coded_bit_interleave, encode_uci_job,
                            encode_uci_segment, uci_segment_code)

# Two-segment jobs: filler and none, E odd and even, E_r on both sides of N,
# E_r mod 8 and mod 64 zero and not
CASES = [
    (1013, 2001), (1013, 2004), (1013, 2046), (1013, 2048), (1013, 2051), (1013, 2176),
    (1014, 2049), (1014, 4100), (1706, 1728), (1706, 1729), (1706, 3000), (1706, 16385),
    (360, 1088), (360, 1089), (361, 1088), (361, 1089), (360, 1200), (500, 1600), (700, 1500),
    (1012, 1088), (1012, 2112), (873, 2001), (400, 1403), (600, 1803), (360, 1150), (361, 1153),
    (360, 1154),
]


# Checks written apart from the model

def triangle_side(E):
    T = (math.isqrt(8 * E + 1) - 1) // 2
    return T if T * (T + 1) // 2 >= E else T + 1


def deinterleave(f):
    """Undo the triangular coded-bit interleaver of TS 38.212 section 5.4.1.3.

    Row i of the triangle starts at input bit i*T - i*(i - 1)/2, the output
    reads it by columns and skips the cells past E.
    """
    E = len(f)
    T = triangle_side(E)
    e = np.full(E, -1, dtype=np.int64)
    position = 0
    for column in range(T):
        for row in range(T - column):
            k = row * T - row * (row - 1) // 2 + column
            if k < E:
                e[k] = f[position]
                position += 1
    assert position == E
    return e


def mother_length(K, E):
    """N of TS 38.212 section 5.3.1 for UCI (n_max 10)."""
    n_e = math.ceil(math.log2(E))
    n1 = n_e - 1 if E <= 9 / 8 * 2 ** (n_e - 1) and K / E < 9 / 16 else n_e
    n2 = math.ceil(math.log2(8 * K))
    return 2 ** max(min(n1, n2, 10), 5)


def segment_blocks(payload):
    A = len(payload)
    half = (A + 1) // 2
    filler = 2 * half - A
    first = np.concatenate([np.zeros(filler, dtype=np.int64), payload[: half - filler]])
    return [first, np.asarray(payload[half - filler:], dtype=np.int64)]


def decode_segment(e, K, N):
    """Rate recovery and SC decoding of noiseless bits by py3gpp, returning the block and CRC remainder."""
    llrs = 1.0 - 2.0 * np.asarray(e, dtype=np.float64)
    recovered = py3gpp.nrRateRecoverPolar(llrs, K, N, ibil=False, discardRepetition=False)
    decoded = py3gpp.nrPolarDecode(recovered, K, len(e), 8, nmax=N.bit_length() - 1, iil=False, CRClen=11)
    block, remainder = py3gpp.nrCRCDecode(np.asarray(decoded), "11")
    return np.asarray(block)[:, 0], remainder


# Interleaver inverse

def test_deinterleaver_small_example():
    # T = 3: rows e0 e1 e2 / e3 e4 / e5, read by columns as e0 e3 e5 e1 e4 e2
    assert deinterleave(np.array([0, 3, 5, 1, 4, 2])).tolist() == list(range(6))
    assert deinterleave(np.array([0, 4, 7, 1, 5, 2, 6, 3])).tolist() == list(range(8))


def test_deinterleaver_undoes_the_model_interleaver():
    rng = np.random.default_rng(60)
    lengths = set(range(1, 300)) | {544, 864, 1000, 1023, 1024, 1025, 4096, 8128, 8191, 8192}
    lengths |= {int(E) for E in rng.integers(300, 8193, 150)}
    for E in sorted(lengths):
        data = rng.integers(0, 1 << 16, E)
        assert np.array_equal(deinterleave(coded_bit_interleave(data)), data), E


# Packets of two-segment jobs

def test_cases_cover_every_mode_on_both_sides_of_n():
    modes = set()
    for A, E in CASES:
        E_r = E // 2
        K_r = (A + 1) // 2 + 11
        N = mother_length(K_r, E_r)
        mode = uci_segment_code(K_r - 11, E_r).mode
        modes.add(mode)
        assert (mode == REPETITION) == (E_r >= N), (A, E)
    assert modes == {REPETITION, PUNCTURING, SHORTENING}
    residues = {(E // 2) % 8 == 0 for _, E in CASES} | {2 + ((E // 2) % 64 == 0) for _, E in CASES}
    assert residues == {False, True, 2, 3}
    assert {A % 2 for A, _ in CASES} == {0, 1} and {E % 2 for _, E in CASES} == {0, 1}


@pytest.mark.parametrize("A, E", CASES)
def test_packet_halves_decode_to_the_segments(A, E):
    rng = np.random.default_rng(A * 7 + E)
    payload = rng.integers(0, 2, A)
    packet = encode_uci_job(payload, E)
    assert packet.shape == (E,)

    E_r = E // 2
    K_r = (A + 1) // 2 + 11
    N = mother_length(K_r, E_r)
    code = uci_segment_code(K_r - 11, E_r)
    assert (code.K, code.N) == (K_r, N)
    if E % 2:
        assert packet[-1] == 0

    blocks = segment_blocks(payload)
    assert np.array_equal(np.concatenate(blocks)[A % 2:], payload)
    for segment, block in enumerate(blocks):
        e = deinterleave(packet[segment * E_r:(segment + 1) * E_r])
        if E_r >= N:
            decoded, remainder = decode_segment(e, K_r, N)
            assert remainder == 0, (A, E, segment)
            assert np.array_equal(decoded, block), (A, E, segment)
        else:
            # py3gpp neither punctures nor shortens, so the check ends at bit selection
            assert np.array_equal(e, encode_uci_segment(block, E_r, interleave_coded_bits=False)), \
                (A, E, segment)


def test_decoding_catches_a_swapped_segment():
    rng = np.random.default_rng(61)
    A, E = 1013, 2051
    payload = rng.integers(0, 2, A)
    packet = encode_uci_job(payload, E)
    E_r = E // 2
    first = deinterleave(packet[E_r: 2 * E_r])
    decoded, remainder = decode_segment(first, (A + 1) // 2 + 11, 1024)
    assert remainder == 0
    assert not np.array_equal(decoded, segment_blocks(payload)[0])


# Admission, payload reads and read errors in the slot model

def admit(jobs, errors=()):
    model = sm.SlotModel(fast_nodes=False)
    for low, high in errors:
        model.fail_payload_read(low, high)
    for index, (A, E, address) in enumerate(jobs):
        model.write_descriptor(index, sm.uci_desc(index, A, E, address))
    model.publish(len(jobs))
    return model


def status(model, index):
    value, mask = model.expects[index].alternatives[0]
    return sm.get(value, *sm.F_STATUS)


def test_descriptor_fields_reach_bit_94():
    value = sm.uci_desc(1, 1706, 16385, 0x10)
    assert sm.get(value, 64, 11) == 1706 and sm.get(value, 80, 15) == 16385
    with pytest.raises(ValueError):
        sm.uci_desc(1, 2048, 100, 0)


@pytest.mark.parametrize("A, E, address, ok", [
    (1706, 16385, 0x1000, True), (1706, 16386, 0x1000, False), (1706, 1727, 0x1000, False),
    (1706, 1728, 0x1000, True), (1013, 1035, 0x1000, False), (1013, 1036, 0x1000, True),
    (360, 1088, 0x1008, False), (360, 1088, 0x1010, True), (1012, 8192, 0x1000, True),
    (1707, 4000, 0x1000, False), (359, 8193, 0x1000, False), (19, 27, 0x1000, False)])
def test_admission(A, E, address, ok):
    model = admit([(A, E, address)])
    assert status(model, 0) == (sm.OK if ok else sm.ERROR)
    job = model.uci_jobs[0]
    assert job.bad != ok
    assert (model.expects[0].uplink_bits is not None) == ok
    if ok:
        assert model.expects[0].uplink_beats == -(-E // 8)
        assert len(model.expects[0].uplink_bits) == E
    else:
        assert job.reads == []


@pytest.mark.parametrize("A, E, reads", [
    (100, 300, [(0x1000, 1)]),
    (1012, 1087, [(0x1000, 8)]),
    # s = 506, so beat 3 holds a(505) and a(506) and is read twice
    (1013, 2001, [(0x1000, 4), (0x1030, 5)]),
    # s = 640 starts segment 1 on a beat of its own
    (1280, 4000, [(0x1000, 5), (0x1050, 5)]),
    (1706, 1728, [(0x1000, 7), (0x1060, 8)]),
    (360, 1088, [(0x1000, 2), (0x1010, 2)]),
    (361, 1088, [(0x1000, 2), (0x1010, 2)]),
    (385, 1088, [(0x1000, 2), (0x1010, 3)])])
def test_payload_reads(A, E, reads):
    assert sm.uci_payload_reads(0x1000, A, E) == reads
    assert admit([(A, E, 0x1000)]).uci_jobs[0].reads == reads


def test_read_error_in_either_segment_fails_the_whole_job():
    rng = np.random.default_rng(62)
    # Reads at 0x1000 (4 beats) and 0x1030 (5 beats)
    for low, high, failed in [(0x1000, 0x1010, True), (0x1030, 0x1040, True), (0x1070, 0x1080, True),
                              (0x1080, 0x1090, False), (0x0FF0, 0x1000, False)]:
        model = sm.SlotModel(fast_nodes=False)
        for line in range(0x1000, 0x1080, 16):
            model.write_memory(line, int(rng.integers(0, 1 << 62)) << 64 | int(rng.integers(0, 1 << 62)))
        model.fail_payload_read(low, high)
        model.write_descriptor(0, sm.uci_desc(1, 1013, 2001, 0x1000))
        model.write_descriptor(1, sm.uci_desc(2, 100, 300, 0x2000))
        model.publish(2)
        job = model.uci_jobs[0]
        assert job.read_error == failed and not job.bad
        assert status(model, 0) == (sm.ERROR if failed else sm.OK)
        assert (model.expects[0].uplink_bits is None) == failed
        assert status(model, 1) == sm.OK


def test_uplink_bits_follow_memory_byte_order():
    rng = np.random.default_rng(63)
    A, E = 1013, 2001
    payload = rng.integers(0, 2, A)
    model = sm.SlotModel(fast_nodes=False)
    for line in range(8):
        bits = payload[128 * line: 128 * (line + 1)]
        model.write_memory(0x1000 + 16 * line, sum(int(bit) << k for k, bit in enumerate(bits)))
    model.write_descriptor(0, sm.uci_desc(1, A, E, 0x1000))
    model.publish(1)
    assert np.array_equal(model.expects[0].uplink_bits, encode_uci_job(payload, E))
