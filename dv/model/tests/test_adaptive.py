import numpy as np
import pytest

from scalar_reference import PathList, frozen_block, reference_fast_decode
from test_decoder import random_case, sweep
from dv.model.channel import llr_from_bits, qpsk_soft, quantise
from dv.model.decoder import FIRST_PASS_LIST, ListDecoder, decode, decode_batch, link_llrs
from dv.model.polar import DCI, PBCH, downlink_code, encode_dci, encode_pbch


def reference_list2_decode(e, A, E, kind, rntis):
    """The standard rules path by path at a list of two."""
    decode_state = PathList(e, A, E, kind, rntis, list_size=FIRST_PASS_LIST)
    code = decode_state.code
    leaf = 0
    while leaf < code.N:
        stage = frozen_block(code, leaf) if code.frozen[leaf] else 0
        if stage >= 2:
            decode_state.normalise([sum(-x for x in decode_state.llrs(p, stage, leaf) if x < 0)
                                    for p in decode_state.paths])
            leaf += 1 << stage
            continue
        decode_state.leaf(leaf)
        leaf += 1
    return decode_state.result()


def same(outcome, result, index=0):
    return (outcome.ok_mask == result["ok_mask"][index] and outcome.metric == result["metric"][index]
            and outcome.winner == result["winner"][index]
            and np.array_equal(outcome.payload, result["payload"][index]))


def list2_node(metrics, alphas):
    """A first-pass decoder holding two paths, to run one node of 4 LLRs."""
    code = downlink_code(39, 432)
    decoder = ListDecoder(code, 39, DCI, [1], list_size=FIRST_PASS_LIST, fast=True)
    decoder.metric = np.array([metrics], dtype=np.int64)
    decoder.active = 2
    decoder.trace = None
    decoder.alpha = [None] * 10
    decoder.left = [None] * 10
    decoder.pending_g = [False] * 10
    decoder.history = np.zeros((1, 2, code.K), dtype=np.int8)
    decoder.acc = np.zeros((1, 2), dtype=np.int64)
    decoder.alive = np.ones((1, 2, 1), dtype=bool)
    decoder.node_bits = lambda stage, first, beta, event, splits: beta
    return decoder, np.array([alphas], dtype=np.int16)


# Worked examples of the rules page

def test_rate1_node_at_list_two():
    decoder, x = list2_node([0, 2], [[6, -3, 1, 4], [-5, 2, 2, -7]])
    beta = decoder.rate1_node(2, 0, x)
    assert decoder.active == 2
    assert decoder.metric[0].tolist() == [0, 1]
    assert beta[0].tolist() == [[0, 1, 0, 0], [0, 1, 1, 0]]


def test_spc_node_at_list_two():
    decoder, x = list2_node([0, 3], [[5, -2, 7, 1], [-4, -6, 3, 2]])
    beta = decoder.spc_node(2, 0, x)
    assert decoder.metric[0].tolist() == [0, 1]
    assert beta[0].tolist() == [[0, 1, 0, 1], [0, 0, 0, 0]]


def test_repetition_node_at_list_two():
    decoder, x = list2_node([0, 5], [[-100, 20, -3, 7], [10, 10, 10, -127]])
    beta = decoder.rep_node(2, 0, x)
    # common parts 27 and 30 leave metrics 0 and 8, and the one sort offers 76, 0, 105 and 8
    assert decoder.metric[0].tolist() == [0, 8]
    assert beta[0].tolist() == [[1, 1, 1, 1], [1, 1, 1, 1]]


def test_first_leaf_sorts_keep_two_paths():
    rng = np.random.default_rng(300)
    A, E, rntis, llrs = random_case(rng)
    outcome = decode(llrs, A, E, DCI, rntis, trace=True, adaptive=True)
    sorts = [t for t in outcome.first_pass.trace if t["event"] == "info"]
    assert len(sorts[0]["parents"]) == 2 and sorts[0]["parents"].tolist() == [0, 0]
    for event in sorts:
        values, chosen = event["values"], 2 * event["parents"] + event["bits"]
        assert len(chosen) == 2 and event["parents"].max() <= 1
        assert values[chosen].max() <= np.delete(values, chosen).min()


# Invariants

@pytest.mark.parametrize("fast", [False, True])
def test_first_pass_is_a_list_two_decode(fast):
    rng = np.random.default_rng(301 + fast)
    decided = 0
    for _ in range(12):
        A, E, rntis, llrs = random_case(rng)
        rntis = rntis[-1:]
        outcome = decode(llrs, A, E, DCI, rntis, fast=fast, adaptive=True)
        reference = (reference_fast_decode(llrs, A, E, DCI, rntis, list_size=FIRST_PASS_LIST) if fast
                     else reference_list2_decode(llrs, A, E, DCI, rntis))
        first = outcome.first_pass
        assert first.list_size == FIRST_PASS_LIST
        assert (first.ok_mask, first.metric, first.winner) == (
            reference["ok_mask"], reference["metric"], reference["winner"])
        assert np.array_equal(first.payload, reference["payload"])
        if first.winner >= 0:
            decided += 1
            assert outcome.list_size == 2 and not outcome.second_pass
            assert same(outcome, {key: [value] for key, value in reference.items()})
        else:
            assert outcome.list_size == 8 and outcome.second_pass
    assert 0 < decided < 12


@pytest.mark.parametrize("fast", [False, True])
def test_second_pass_equals_the_full_list_decode(fast):
    rng = np.random.default_rng(310 + fast)
    second = 0
    for trial in range(16):
        A, E, rntis, llrs = random_case(rng, small=False)
        if trial % 4 == 0:
            llrs = quantise(qpsk_soft(np.zeros(E), 0.0, rng, signal=False))
        for et in (False, True):
            outcome = decode(llrs, A, E, DCI, rntis, et=et, fast=fast, adaptive=True)
            plain = decode(llrs, A, E, DCI, rntis, et=et, fast=fast)
            if not outcome.second_pass:
                assert outcome.status == "ok" and outcome.et_leaf == -1
                continue
            second += 1
            assert outcome.list_size == 8 and outcome.first_pass.winner == -1
            assert (outcome.ok_mask, outcome.metric, outcome.winner, outcome.et_leaf) == (
                plain.ok_mask, plain.metric, plain.winner, plain.et_leaf)
            assert np.array_equal(outcome.payload, plain.payload)
    assert second >= 8


@pytest.mark.parametrize("fast", [False, True])
def test_noiseless_sweep_passes_in_the_first_pass(fast):
    rng = np.random.default_rng(320 + fast)
    for index, (A, E) in enumerate(sweep()):
        rnti = int(rng.integers(0, 0x10000))
        payload = rng.integers(0, 2, A)
        bits = encode_dci(payload, rnti, E)
        if index % 2:
            llrs = llr_from_bits(bits, rng.integers(1, 32, E))
        else:
            llrs = link_llrs(llr_from_bits(bits, 31), llr_from_bits(bits, rng.integers(1, 32, E)))
        outcome = decode(llrs, A, E, DCI, [rnti ^ 0x8000, rnti], fast=fast, adaptive=True)
        assert (outcome.ok_mask, outcome.list_size, outcome.second_pass) == (0b10, 2, False), (A, E)
        assert outcome.metric == 0 and np.array_equal(outcome.payload, payload), (A, E)
    payload = rng.integers(0, 2, 32)
    outcome = decode(llr_from_bits(encode_pbch(payload), 31), 32, 864, PBCH, [], fast=fast, adaptive=True)
    assert (outcome.ok_mask, outcome.list_size) == (1, 2) and np.array_equal(outcome.payload, payload)


@pytest.mark.parametrize("fast", [False, True])
def test_first_pass_stops_whenever_it_fails(fast):
    rng = np.random.default_rng(330 + fast)
    stopped_before_end = 0
    for _ in range(12):
        E = int(rng.choice([108, 216, 432]))
        llrs = quantise(qpsk_soft(np.zeros(E), 0.0, rng, signal=False))
        rntis = [int(r) for r in rng.integers(0, 0x10000, 2)]
        outcome = decode(llrs, 39, E, DCI, rntis, fast=fast, adaptive=True)
        first = outcome.first_pass
        # The last information leaf always carries p(23), so a failed pass has always stopped
        assert (first.winner < 0) == (first.et_leaf >= 0) == outcome.second_pass
        assert outcome.et_leaf == -1
        stopped_before_end += 0 <= first.et_leaf < downlink_code(39, E).info[-1]
    assert stopped_before_end >= 6


def test_reduced_list_of_four():
    rng = np.random.default_rng(340)
    lists = set()
    for trial in range(12):
        A, E, rntis, llrs = random_case(rng, small=False)
        if trial % 3 == 0:
            llrs = quantise(qpsk_soft(np.zeros(E), 0.0, rng, signal=False))
        outcome = decode(llrs, A, E, DCI, rntis, fast=True, adaptive=True, list_size=4)
        lists.add(outcome.list_size)
        if outcome.second_pass:
            _, plain = decode_batch(llrs, A, E, DCI, rntis, fast=True, list_size=4)
            assert same(outcome, plain)
        else:
            _, plain = decode_batch(llrs, A, E, DCI, rntis, fast=True, list_size=2)
            assert same(outcome, plain)
    assert lists == {2, 4}
    assert decode(llrs, A, E, DCI, rntis, list_size=4).list_size == 4


def test_error_outcome_gives_the_full_list():
    outcome = decode(np.full(80, 31), 60, 80, DCI, [1], adaptive=True)
    assert outcome.error and outcome.list_size == 8 and not outcome.second_pass


# Batches, fixed and float

@pytest.mark.parametrize("fixed", [True, False])
def test_batch_matches_the_two_passes(fixed):
    rng = np.random.default_rng(350 + fixed)
    A, E, frames = 39, 432, 300
    payloads = rng.integers(0, 2, (frames, A))
    bits = np.stack([encode_dci(p, 0x4601, E) for p in payloads])
    soft = qpsk_soft(bits, -4.5, rng)
    soft[::10] = qpsk_soft(np.zeros((frames // 10, E)), 0.0, rng, signal=False)
    e = quantise(soft) if fixed else soft
    for fast in (False, True):
        _, adaptive = decode_batch(e, A, E, DCI, [0x4601], fixed=fixed, fast=fast, adaptive=True, et=True)
        _, short = decode_batch(e, A, E, DCI, [0x4601], fixed=fixed, fast=fast, list_size=2, et=True)
        _, full = decode_batch(e, A, E, DCI, [0x4601], fixed=fixed, fast=fast, et=True)
        second = adaptive["second_pass"]
        assert np.array_equal(second, short["winner"] < 0)
        assert np.array_equal(adaptive["list_size"], np.where(second, 8, 2))
        assert np.array_equal(adaptive["first_et_leaf"], np.where(second, short["et_leaf"], -1))
        for key in ("ok_mask", "metric", "winner", "payload", "et_leaf"):
            expected = np.where(second.reshape((-1,) + (1,) * (full[key].ndim - 1)), full[key],
                                short[key] if key != "et_leaf" else -1)
            assert np.array_equal(adaptive[key], expected), key
        assert 0 < second.sum() < frames
    _, plain = decode_batch(e, A, E, DCI, [0x4601], fixed=fixed)
    assert (plain["list_size"] == 8).all() and not plain["second_pass"].any()
