"""TS 38.212 polar tables, read from py3gpp at import time."""

from functools import lru_cache

import numpy as np
from py3gpp import nrCRCEncode
from py3gpp.helper import frozen_pos_table, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

K_IL_MAX = 164

# Table 5.3.1.2-1, least reliable index first
RELIABILITY = np.asarray(frozen_pos_table, dtype=np.int64)

# Table 5.3.1.1-1
INTERLEAVER_MAX = np.asarray(polar_precode_interleave(K_IL_MAX), dtype=np.int64)

# Table 5.4.1.1-1: for N = 32 the sub-block interleaver index J(n) is P(n)
SUBBLOCK_PATTERN = np.asarray(subblock_interleaving(np.arange(32)), dtype=np.int64)


def _generator(name, length):
    # The register of a one-bit message [1] ends at x^L mod g(x), which is g(x) without its top term.
    bits = nrCRCEncode(np.array([1]), name)[1:, 0]
    low = 0
    for bit in bits:
        low = (low << 1) | int(bit)
    return (1 << length) | low


CRC_LENGTH = {"24C": 24, "11": 11, "6": 6}
CRC_POLY = {name: _generator(name, length) for name, length in CRC_LENGTH.items()}


# PBCH payload layout of section 7.1.1, read back from py3gpp's nrBCH

PBCH_A = 32
PBCH_E = 864
PBCH_N = 512
PBCH_MIB_BITS = 24
PROBE_CELL = 321
PROBE_CELLS = range(0, 1008, 127)


def py3gpp_pbch_payload(coded):
    """The scrambled payload a'' carried by 864 coded PBCH bits, undone with py3gpp's own tables."""
    from py3gpp import nrRateRecoverPolar
    from py3gpp.helper import generate_5g_ranking

    x = np.rint(nrRateRecoverPolar(np.asarray(coded, dtype=float), PBCH_A + 24, PBCH_N)).astype(np.int64)
    half = 1
    while half < PBCH_N:
        blocks = x.reshape(-1, 2, half)
        blocks[:, 0, :] ^= blocks[:, 1, :]
        half *= 2
    _, info = generate_5g_ranking(PBCH_A + 24, PBCH_N)
    block = np.zeros(PBCH_A + 24, dtype=np.int64)
    block[polar_precode_interleave(PBCH_A + 24)] = x[info]
    return block[:PBCH_A]


def _probe(mib=None, sfn=0, half_frame=0, cell=PROBE_CELL):
    from py3gpp import nrBCH

    mib = np.zeros(PBCH_MIB_BITS, dtype=np.int64) if mib is None else mib
    return py3gpp_pbch_payload(nrBCH(mib, sfn, half_frame, 8, 0, cell))


def _single(difference):
    positions = np.flatnonzero(difference)
    if len(positions) != 1:
        raise RuntimeError("py3gpp's PBCH payload layout is not what the model expects")
    return int(positions[0])


@lru_cache(maxsize=1)
def pbch_payload_layout():
    """Positions in a'' of the MIB bits, the SFN bits (MSB first), the half-frame bit and the spare bits.

    Each position is found by flipping one input of py3gpp's nrBCH. The SFN
    bits that select the scrambling phase (2nd and 3rd LSB) are unscrambled,
    so they are found among the positions that no cell's sequence touches.
    """
    base = _probe()

    # MIB bit i is flipped in probe k when bit k of i + 1 is set, so each position names its bit
    codes = np.zeros(PBCH_A, dtype=np.int64)
    for k in range(5):
        word = (((np.arange(PBCH_MIB_BITS) + 1) >> k) & 1).astype(np.int64)
        codes |= (_probe(mib=word) ^ base) << k
    mib = [_single(codes == index + 1) for index in range(PBCH_MIB_BITS)]
    half_frame = _single(_probe(half_frame=1) ^ base)

    untouched = np.ones(PBCH_A, dtype=bool)
    for cell in PROBE_CELLS:
        untouched &= _probe(cell=cell) == 0
    sfn_low = {}
    for bit in range(4):
        difference = _probe(sfn=1 << bit) ^ base
        sfn_low[bit] = _single(difference & untouched if bit in (1, 2) else difference)

    # the MIB carries the six SFN MSBs in bits 1 to 6
    sfn = mib[1:7] + [sfn_low[3], sfn_low[2], sfn_low[1], sfn_low[0]]
    spare = sorted(set(range(PBCH_A)) - set(mib) - set(sfn_low.values()) - {half_frame})
    unscrambled = sorted(np.flatnonzero(untouched).tolist())
    if len(spare) != 3 or unscrambled != sorted([sfn_low[1], sfn_low[2], half_frame]):
        raise RuntimeError("py3gpp's PBCH payload layout is not what the model expects")
    return {"mib": np.array(mib), "sfn": np.array(sfn), "half_frame": half_frame, "spare": np.array(spare)}
