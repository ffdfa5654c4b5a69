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
