"""Reference code tables and mother-code buffers for the constructor and rate recovery tests."""

import numpy as np
from py3gpp.helper import frozen_pos_table, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

N_MAX_LOG2 = 9
N_MIN_LOG2 = 5
N_MAX = 1 << N_MAX_LOG2
K_MAX = 164
A_MAX = 140
E_MAX = 1728
PBCH_A = 32
PBCH_E = 864
CRC_BITS = 24
LLR_MAX = 127
FROZEN_NODE_STAGES = range(2, 9)

DCI = 0
PBCH = 1

# node_type_e of the shared package
NODE_MIXED = 0
NODE_RATE0 = 1
NODE_REP = 2
NODE_RATE1 = 3
NODE_SPC = 4
NODE_TYPE_BITS = 3

REPEAT = 0
PUNCTURE = 1
SHORTEN = 2

# Tables 5.3.1.2-1, 5.3.1.1-1 and 5.4.1.1-1
RELIABILITY = [int(x) for x in frozen_pos_table]
INTERLEAVER = [int(x) for x in polar_precode_interleave(K_MAX)]
SUBBLOCK_PATTERN = [int(x) for x in subblock_interleaving(np.arange(32))]

# CRC24C generator, bit d is the coefficient of x^d
CRC24C_POLY = sum(1 << d for d in (24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0))


def crc_row(r):
    """x^r mod g(x) as a 24-bit value."""
    value = 1
    for _ in range(r):
        value <<= 1
        if value >> CRC_BITS:
            value ^= CRC24C_POLY
    return value


def dci_crc_init(a):
    """Remainder of 24 ones followed by a zeros."""
    value = 0
    for i in range(CRC_BITS):
        value ^= crc_row(a + CRC_BITS + i)
    return value


def ceil_log2(value):
    return (value - 1).bit_length()


def mother_log2(k, e, n_max_log2=N_MAX_LOG2):
    n_e = ceil_log2(e)
    if 8 * e <= 9 * (1 << (n_e - 1)) and 16 * k < 9 * e:
        n1 = n_e - 1
    else:
        n1 = n_e
    n2 = ceil_log2(8 * k)
    return max(min(n1, n2, n_max_log2), N_MIN_LOG2)


def select_mode(n, k, e):
    if e >= n:
        return REPEAT
    if 16 * k <= 7 * e:
        return PUNCTURE
    return SHORTEN


def subblock_map(n):
    """J(i) for i below n."""
    block = n // 32
    return [SUBBLOCK_PATTERN[i // block] * block + i % block for i in range(n)]


def prefrozen(n, k, e):
    mode = select_mode(n, k, e)
    j = subblock_map(n)
    frozen = [False] * n
    if mode == PUNCTURE:
        for i in range(n - e):
            frozen[j[i]] = True
        if 4 * e >= 3 * n:
            low = -((2 * e - 3 * n) // 4)
        else:
            low = -((4 * e - 9 * n) // 16)
        for i in range(min(low, n)):
            frozen[i] = True
    elif mode == SHORTEN:
        for i in range(e, n):
            frozen[j[i]] = True
    return frozen


def interleaver_pattern(k):
    return [v - (K_MAX - k) for v in INTERLEAVER if v >= K_MAX - k]


def code_tables(a, e, kind):
    """Every field of one constructor entry as plain integers.

    Positions at or above N are frozen. When fewer than K positions are usable,
    error is set and every usable position is an information position.
    """
    k = a + CRC_BITS
    n_log2 = mother_log2(k, e)
    n = 1 << n_log2
    pre = prefrozen(n, k, e)

    usable = [q for q in reversed(RELIABILITY) if q < n and not pre[q]]
    error = len(usable) < k
    info = set(usable[:k])

    frozen = [True] * N_MAX
    for q in info:
        frozen[q] = False

    nodes = []
    for stage in FROZEN_NODE_STAGES:
        size = 1 << stage
        for node in range(N_MAX // size):
            nodes.append(all(frozen[node * size:(node + 1) * size]))

    info_index = interleaver_pattern(k) + [0] * (K_MAX - k)
    types = node_types(frozen)
    return {
        "error": int(error),
        "n_log2": n_log2,
        "k": k,
        "a": a,
        "kind": kind,
        "crc_init": dci_crc_init(a) if kind == DCI else 0,
        "frozen": bits_to_int(frozen),
        "frozen_node": bits_to_int(nodes),
        "info_index": sum(v << (8 * i) for i, v in enumerate(info_index)),
        "node_type": sum(t << (NODE_TYPE_BITS * i) for i, t in enumerate(types)),
        "node_types": types,
    }


def leaf_type(leaves):
    """Type of one node from the frozen flags of its leaves, read directly."""
    if all(leaves):
        return NODE_RATE0
    if all(leaves[:-1]) and not leaves[-1]:
        return NODE_REP
    if not any(leaves):
        return NODE_RATE1
    if leaves[0] and not any(leaves[1:]):
        return NODE_SPC
    return NODE_MIXED


def node_types(frozen):
    """Types of the nodes of stages 2 to 8 over the 512-entry mask, in frozen_node order.

    Nodes at or above N see frozen positions only and are rate-0, as their
    all-frozen flags are set.
    """
    types = []
    for stage in FROZEN_NODE_STAGES:
        size = 1 << stage
        for node in range(N_MAX // size):
            types.append(leaf_type(frozen[node * size:(node + 1) * size]))
    return types


def bits_to_int(bits):
    return sum(1 << i for i, b in enumerate(bits) if b)


def saturate(value):
    return max(-LLR_MAX, min(LLR_MAX, value))


def mother_buffer(a, e, llrs):
    """d(0) to d(511) after rate recovery; entries at or above N stay 0."""
    k = a + CRC_BITS
    n_log2 = mother_log2(k, e)
    n = 1 << n_log2
    mode = select_mode(n, k, e)
    y = [0] * n
    if mode == REPEAT:
        for i, llr in enumerate(llrs):
            y[i % n] = saturate(y[i % n] + llr)
    elif mode == PUNCTURE:
        for i, llr in enumerate(llrs):
            y[i + n - e] = llr
    else:
        y[:e] = list(llrs)
        y[e:] = [LLR_MAX] * (n - e)
    j = subblock_map(n)
    d = [0] * N_MAX
    for i in range(n):
        d[j[i]] = y[i]
    return d


UCI_N_MAX_LOG2 = 10
UCI_PC_BITS = 3


def uci_masks(a, e):
    """Frozen and parity-check masks of a single-segment UCI code (n_max = 10, no interleaver).

    Parity-check bits follow section 5.3.1.2: n_PC - n_PC^wm of them on the least
    reliable of the K + n_PC kept positions, and n_PC^wm on the lightest row among
    the K most reliable, the more reliable one on a tie.
    """
    crc = 6 if a < 20 else 11
    k = a + crc
    n_pc = UCI_PC_BITS if a < 20 else 0
    n_wm = 1 if n_pc and e - k + 3 > 192 else 0
    n_log2 = mother_log2(k, e, UCI_N_MAX_LOG2)
    n = 1 << n_log2
    pre = prefrozen(n, k, e)

    usable = [q for q in reversed(RELIABILITY) if q < n and not pre[q]]
    target = k + n_pc
    kept = usable[:target]
    parity = set(kept[k + n_wm:target])
    if n_wm:
        lightest = min(kept[:k], key=lambda q: bin(q).count("1"))
        parity.add(lightest)
    frozen = [True] * (1 << UCI_N_MAX_LOG2)
    for q in kept:
        frozen[q] = False
    return {
        "k": k,
        "pc": int(n_pc > 0),
        "wm": n_wm,
        "n_log2": n_log2,
        "error": int(len(usable) < target),
        "frozen": bits_to_int(frozen),
        "parity": sum(1 << q for q in parity),
    }
