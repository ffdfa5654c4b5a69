import collections

import numpy as np

from dv.model import fast
from dv.model.polar import downlink_code


def test_leaf_types():
    assert fast.leaf_type([1, 1, 1, 1]) == fast.NODE_RATE0
    assert fast.leaf_type([1, 1, 1, 0]) == fast.NODE_REP
    assert fast.leaf_type([0, 0, 0, 0]) == fast.NODE_RATE1
    assert fast.leaf_type([1, 0, 0, 0]) == fast.NODE_SPC
    assert fast.leaf_type([0, 1, 1, 1]) == fast.NODE_MIXED
    assert fast.leaf_type([1, 1, 0, 0]) == fast.NODE_MIXED
    assert fast.leaf_type([1, 0, 0, 1]) == fast.NODE_MIXED


def test_offsets_follow_the_package():
    assert [fast.node_offset(s) for s in range(2, 10)] == [0, 128, 192, 224, 240, 248, 252, 254]
    assert fast.NODE_COUNT == 254


def brute_force(frozen, stage, j):
    mask = np.ones(fast.N_MAX, dtype=bool)
    mask[:len(frozen)] = frozen
    leaves = mask[j << stage:(j + 1) << stage]
    if leaves.all():
        return fast.NODE_RATE0
    if not leaves.any():
        return fast.NODE_RATE1
    if leaves[:-1].all():
        return fast.NODE_REP
    if leaves[0] and not leaves[1:].any():
        return fast.NODE_SPC
    return fast.NODE_MIXED


def test_type_map_against_brute_force():
    for A, E in ((1, 25), (8, 32), (39, 108), (57, 216), (20, 70), (100, 864), (140, 1728)):
        code = downlink_code(A, E)
        types = fast.node_types(code.frozen)
        for stage in range(2, 9):
            for j in range(fast.N_MAX >> stage):
                assert types[fast.node_offset(stage) + j] == brute_force(code.frozen, stage, j), (A, E, stage, j)


def test_nodes_beyond_n_are_rate0():
    code = downlink_code(8, 32)
    types = fast.node_types(code.frozen)
    for stage in range(2, 9):
        for j in range(fast.N_MAX >> stage):
            if j << stage >= code.N:
                assert types[fast.node_offset(stage) + j] == fast.NODE_RATE0
    assert types[fast.node_offset(6)] == fast.NODE_MIXED


def test_level16_decomposition():
    code = downlink_code(140, 1728)
    walk = fast.fast_walk(code.frozen, code.n)
    counts = collections.Counter((fast.NODE_NAMES[kind], 1 << stage) for stage, _, kind in walk)
    assert len(walk) == 49
    assert sum(v for (name, _), v in counts.items() if name == "rate0") == 10
    assert sum(v for (name, _), v in counts.items() if name == "rep") == 12
    assert counts[("rep", 128)] == 1
    assert (counts[("spc", 4)], counts[("spc", 8)], counts[("spc", 16)]) == (7, 3, 2)
    assert (counts[("rate1", 4)], counts[("rate1", 8)], counts[("rate1", 16)]) == (2, 2, 3)
    assert sum(v for (name, _), v in counts.items() if name == "mixed") == 8
    leaves = sorted(first + offset for stage, first, _ in walk for offset in range(1 << stage))
    assert leaves == list(range(code.N))


from scalar_reference import reference_fast_decode
from test_decoder import random_case, sweep
from dv.model.channel import llr_from_bits, qpsk_soft, quantise
from dv.model.decoder import ListDecoder, decode, decode_batch, link_llrs
from dv.model.polar import DCI, PBCH, encode_dci, encode_pbch


def test_noiseless_sweep_decodes_in_fast_mode():
    rng = np.random.default_rng(200)
    for index, (A, E) in enumerate(sweep()):
        rnti = int(rng.integers(0, 0x10000))
        payload = rng.integers(0, 2, A)
        bits = encode_dci(payload, rnti, E)
        if index % 3 == 0:
            llrs = llr_from_bits(bits, 31)
        elif index % 3 == 1:
            llrs = llr_from_bits(bits, rng.integers(1, 32, E))
        else:
            llrs = link_llrs(llr_from_bits(bits, 31), llr_from_bits(bits, rng.integers(1, 32, E)))
        outcome = decode(llrs, A, E, DCI, [rnti ^ 0x8000, rnti], et=True, fast=True)
        assert outcome.ok_mask == 0b10, (A, E)
        assert outcome.metric == 0 and outcome.et_leaf == -1
        assert np.array_equal(outcome.payload, payload), (A, E)
    payload = rng.integers(0, 2, 32)
    outcome = decode(llr_from_bits(encode_pbch(payload), 31), 32, 864, PBCH, [], fast=True)
    assert outcome.ok_mask == 1 and np.array_equal(outcome.payload, payload)


def node_decoder(metrics, alphas):
    """A decoder holding active paths with the given metrics, to run one node of 4 LLRs."""
    code = downlink_code(39, 432)
    decoder = ListDecoder(code, 39, DCI, [1], fast=True)
    decoder.metric = np.zeros((1, 8), dtype=np.int64)
    decoder.metric[0, :len(metrics)] = metrics
    decoder.active = len(metrics)
    decoder.trace = None
    decoder.alpha = [None] * 10
    decoder.left = [None] * 10
    decoder.pending_g = [False] * 10
    decoder.history = np.zeros((1, 8, code.K), dtype=np.int8)
    decoder.acc = np.zeros((1, 8), dtype=np.int64)
    decoder.alive = np.ones((1, 8, 1), dtype=bool)
    decoder.node_bits = lambda stage, first, beta, event, splits: beta
    x = np.zeros((1, 8, 4), dtype=np.int16)
    x[0, :len(alphas)] = alphas
    return decoder, x


def test_spc_example_of_the_rules_page():
    decoder, x = node_decoder([0, 3], [[5, -2, 7, 1], [-4, -6, 3, 2]])
    beta = decoder.spc_node(2, 0, x)
    assert decoder.active == 8
    assert decoder.metric[0].tolist() == [0, 1, 2, 4, 6, 7, 7, 8]
    assert beta[0].tolist() == [[0, 1, 0, 1], [0, 0, 0, 0], [1, 1, 0, 0], [1, 1, 0, 0],
                                [0, 1, 1, 0], [1, 0, 0, 1], [1, 1, 1, 1], [0, 1, 0, 1]]
    assert (beta[0].sum(axis=1) % 2 == 0).all()


def test_rate1_example_of_the_rules_page():
    decoder, x = node_decoder([0, 2], [[6, -3, 1, 4], [-5, 2, 2, -7]])
    beta = decoder.rate1_node(2, 0, x)
    assert decoder.metric[0].tolist() == [0, 1, 2, 3, 4, 4, 4, 4]
    assert beta[0].tolist() == [[0, 1, 0, 0], [0, 1, 1, 0], [1, 0, 0, 1], [0, 0, 0, 0],
                                [0, 1, 0, 1], [0, 0, 1, 0], [1, 0, 1, 1], [1, 1, 0, 1]]
    assert fast.transform(beta[0, 0]).tolist() == [1, 1, 0, 0]


def test_repetition_costs_split_and_saturate():
    decoder, x = node_decoder([0, 5], [[-100, 20, -3, 7], [10, 10, 10, -127]])
    decoder.rep_node(2, 0, x)
    # s0, s1 = 103, 27 and 127, 30: common parts 27 and 30 leave metrics 0 and 8
    assert decoder.metric[0, :4].tolist() == [0, 8, 76, 105]


def compare_with_scalar(llrs, A, E, rntis, kind=DCI):
    ours = decode(llrs, A, E, kind, rntis, fast=True)
    theirs = reference_fast_decode(llrs, A, E, kind, rntis)
    assert (ours.ok_mask, ours.metric, ours.winner) == (theirs["ok_mask"], theirs["metric"], theirs["winner"])
    assert np.array_equal(ours.payload, theirs["payload"])
    return ours


def test_fast_mode_matches_scalar_reference():
    outcomes = []
    for seed in (210, 213):
        rng = np.random.default_rng(seed)
        for _ in range(10):
            A, E, rntis, llrs = random_case(rng)
            outcomes.append(compare_with_scalar(llrs, A, E, rntis))
    assert {o.status for o in outcomes} == {"ok", "nodci"}
    assert any(o.winner > 0 for o in outcomes)


def test_fast_mode_pinned_matches_scalar_reference():
    rng = np.random.default_rng(202)
    for A, E, flips in ((12, 1728, 0.3), (39, 216, 0.08), (20, 70, 0.05)):
        rnti = int(rng.integers(0, 0x10000))
        bits = encode_dci(rng.integers(0, 2, A), rnti, E)
        signs = np.where(rng.random(E) < flips, -1, 1)
        compare_with_scalar(signs * link_llrs(llr_from_bits(bits, 31), llr_from_bits(bits, 31)), A, E, [rnti])


def test_fast_mode_early_termination_changes_only_the_stop_leaf():
    rng = np.random.default_rng(203)
    stopped = 0
    for trial in range(20):
        A, E, rntis, llrs = random_case(rng, small=False)
        if trial % 3 == 0:
            llrs = quantise(qpsk_soft(np.zeros(E), 0.0, rng, signal=False))
        on = decode(llrs, A, E, DCI, rntis, et=True, fast=True)
        off = decode(llrs, A, E, DCI, rntis, fast=True)
        assert (on.ok_mask, on.metric, on.winner) == (off.ok_mask, off.metric, off.winner)
        assert np.array_equal(on.payload, off.payload)
        assert (on.et_leaf >= 0) == (on.ok_mask == 0)
        stopped += on.et_leaf >= 0
    assert stopped > 0


def test_fast_splits_keep_the_smallest_candidates():
    rng = np.random.default_rng(204)
    for _ in range(6):
        A, E, rntis, llrs = random_case(rng, small=False)
        outcome = decode(llrs, A, E, DCI, rntis, trace=True, fast=True)
        for event in outcome.trace:
            for split in event.get("splits", []):
                values, chosen = split["values"], 2 * split["parents"] + split["bits"]
                rest = np.setdiff1d(np.arange(16), chosen)
                assert np.isfinite(values[chosen]).all() and values[chosen].max() <= 2046
                assert values[chosen].max() <= values[rest].min()
                assert np.array_equal(split["metrics"], np.minimum(1023, values[chosen] - values[chosen[0]]))


def test_float_fast_rules_track_float_list_8():
    rng = np.random.default_rng(205)
    A, E, frames = 39, 432, 400
    payloads = rng.integers(0, 2, (frames, A))
    bits = np.stack([encode_dci(p, 0x4601, E) for p in payloads])
    soft = qpsk_soft(bits, -4.5, rng)
    _, plain = decode_batch(soft, A, E, DCI, [0x4601], fixed=False)
    _, quick = decode_batch(soft, A, E, DCI, [0x4601], fixed=False, fast=True)
    same = (plain["ok_mask"] == quick["ok_mask"]) & (plain["payload"] == quick["payload"]).all(axis=1)
    assert same.mean() > 0.95
    # With min-sum and the hard-decision metric these frames end with the very same list
    assert np.allclose(plain["metrics"], quick["metrics"])
    assert np.array_equal(plain["bits"], quick["bits"])
