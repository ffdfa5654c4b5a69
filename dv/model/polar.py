"""Code construction and encoding chains of TS 38.212 for the downlink and UCI."""

from dataclasses import dataclass, field, fields, replace
from functools import lru_cache

import numpy as np

from .tables import CRC_LENGTH, CRC_POLY, INTERLEAVER_MAX, K_IL_MAX, RELIABILITY, SUBBLOCK_PATTERN

DCI = 0
PBCH = 1

DL_CRC = "24C"
DL_N_MAX = 9
UL_N_MAX = 10
N_MIN = 5

# UCI job limits and segmentation thresholds
UCI_A_MIN = 12
UCI_A_MAX = 1706
UCI_E_MAX = 8192
UCI_SEGMENT_A = 360
UCI_SEGMENT_E = 1088
UCI_SEGMENT_A_ALWAYS = 1013

REPETITION = "repetition"
PUNCTURING = "puncturing"
SHORTENING = "shortening"


def ceil_log2(value):
    return int(value - 1).bit_length()


def mother_exponent(K, E, n_max):
    """Section 5.3.1, with R_min = 1/8."""
    n_e = ceil_log2(E)
    if 8 * E <= 9 * (1 << (n_e - 1)) and 16 * K < 9 * E:
        n1 = n_e - 1
    else:
        n1 = n_e
    n2 = ceil_log2(8 * K)
    return max(min(n1, n2, n_max), N_MIN)


def subblock_index(N):
    """J(n) of section 5.4.1.1: interleaver output n takes mother-code bit J(n)."""
    n = np.arange(N)
    return SUBBLOCK_PATTERN[(32 * n) // N] * (N // 32) + n % (N // 32)


def selection_mode(K, E, N):
    if E >= N:
        return REPETITION
    if 16 * K <= 7 * E:
        return PUNCTURING
    return SHORTENING


def prefrozen_mask(K, E, N, J):
    """Section 5.3.1.2: indices frozen by puncturing or shortening."""
    mask = np.zeros(N, dtype=bool)
    mode = selection_mode(K, E, N)
    if mode == PUNCTURING:
        mask[J[: N - E]] = True
        if 4 * E >= 3 * N:
            limit = -((-(3 * N - 2 * E)) // 4)
        else:
            limit = -((-(9 * N - 4 * E)) // 16)
        mask[:limit] = True
    elif mode == SHORTENING:
        mask[J[E:]] = True
    return mask


def input_interleaver(K):
    """Pi of section 5.3.1.1 for K of 164 or less."""
    keep = INTERLEAVER_MAX[INTERLEAVER_MAX >= K_IL_MAX - K]
    return keep - (K_IL_MAX - K)


def row_weight(index):
    return 1 << bin(int(index)).count("1")


@dataclass
class PolarCode:
    A: int
    K: int
    E: int
    N: int
    mode: str
    crc: str
    interleaved: bool
    n_pc: int = 0
    n_pc_wm: int = 0
    J: np.ndarray = field(default=None, repr=False)
    info: np.ndarray = field(default=None, repr=False)
    parity: np.ndarray = field(default=None, repr=False)
    frozen: np.ndarray = field(default=None, repr=False)
    order: np.ndarray = field(default=None, repr=False)
    usable: bool = True

    @property
    def n(self):
        return self.N.bit_length() - 1

    @property
    def crc_length(self):
        return CRC_LENGTH[self.crc]


def build_code(A, E, crc, n_max, interleaved, n_pc=0, n_pc_wm=0):
    """Construct the code for payload A, CRC name crc and E rate-matched bits.

    code.info holds the K + n_pc information and parity positions in increasing
    index order, code.parity the parity positions among them, and code.order the
    original bit index c(order[k]) carried by the k-th non-parity position.
    """
    # Each caller gets its own arrays, so that no caller can change the cached construction.
    code = construct(A, E, crc, n_max, interleaved, n_pc, n_pc_wm)
    arrays = {item.name: getattr(code, item.name).copy() for item in fields(code)
              if isinstance(getattr(code, item.name), np.ndarray)}
    return replace(code, **arrays)


@lru_cache(maxsize=1024, typed=True)
def construct(A, E, crc, n_max, interleaved, n_pc, n_pc_wm):
    K = A + CRC_LENGTH[crc]
    N = 1 << mother_exponent(K, E, n_max)
    J = subblock_index(N)
    mode = selection_mode(K, E, N)
    pre = prefrozen_mask(K, E, N, J)

    by_reliability = RELIABILITY[RELIABILITY < N]
    candidates = by_reliability[~pre[by_reliability]]
    usable = len(candidates) >= K + n_pc
    code = PolarCode(A=A, K=K, E=E, N=N, mode=mode, crc=crc, interleaved=interleaved,
                     n_pc=n_pc, n_pc_wm=n_pc_wm, J=J, usable=usable)
    if not usable:
        return code

    chosen = candidates[len(candidates) - (K + n_pc):]
    parity = []
    if n_pc:
        # chosen runs from least to most reliable
        parity = list(chosen[: n_pc - n_pc_wm])
        if n_pc_wm:
            reliable = chosen[len(chosen) - K:]
            lightest = min(row_weight(i) for i in reliable)
            heavy_first = [i for i in reliable if row_weight(i) == lightest]
            parity += heavy_first[len(heavy_first) - n_pc_wm:]
    code.info = np.sort(chosen)
    code.parity = np.sort(np.array(parity, dtype=np.int64))
    code.frozen = np.ones(N, dtype=bool)
    code.frozen[code.info] = False
    code.order = input_interleaver(K) if interleaved else np.arange(K)
    return code


def downlink_code(A, E):
    return build_code(A, E, DL_CRC, DL_N_MAX, True)


def uci_code(A, E):
    """Single-segment UCI (sections 6.3.1.2 to 6.3.1.4) with A from 12 to 1,012."""
    if not 12 <= A <= 1012:
        raise ValueError("UCI payload must be 12 to 1012 bits")
    if A >= 360 and E >= 1088:
        raise ValueError("payload needs two segments")
    if A >= 20:
        return build_code(A, E, "11", UL_N_MAX, False)
    K = A + 6
    wm = 1 if E - K + 3 > 192 else 0
    return build_code(A, E, "6", UL_N_MAX, False, n_pc=3, n_pc_wm=wm)


def uci_segment_code(A_r, E_r):
    """One segment of a two-segment UCI job: CRC11, no parity-check bits, no input interleaver."""
    return build_code(A_r, E_r, "11", UL_N_MAX, False)


@dataclass(frozen=True)
class UciSegments:
    """Section 6.3.1.2.1 split of a UCI job.

    A one-segment job has A_prime = s = A, F = 0, K_r its K (CRC6 codes
    without their parity-check bits) and E_r = E.
    """
    two: bool
    A_prime: int
    F: int
    s: int
    K_r: int
    E_r: int


def uci_two_segments(A, E):
    return A >= UCI_SEGMENT_A_ALWAYS or (A >= UCI_SEGMENT_A and E >= UCI_SEGMENT_E)


def uci_segments(A, E):
    if not uci_two_segments(A, E):
        return UciSegments(two=False, A_prime=A, F=0, s=A, K_r=A + (11 if A >= 20 else 6), E_r=E)
    A_prime = A + A % 2
    F = A_prime - A
    return UciSegments(two=True, A_prime=A_prime, F=F, s=A_prime // 2 - F, K_r=A_prime // 2 + 11,
                       E_r=E // 2)


def uci_job_valid(A, E):
    """Admission of a UCI job's A and E (the address is checked apart)."""
    if not UCI_A_MIN <= A <= UCI_A_MAX:
        return False
    plan = uci_segments(A, E)
    if not plan.two:
        # Three parity-check bits ride with the CRC6 codes
        needed = plan.K_r + (3 if A < 20 else 0)
        return needed <= E <= UCI_E_MAX
    return plan.K_r <= plan.E_r <= UCI_E_MAX


def uci_job_blocks(payload, E):
    """The payload of each segment, filler first in segment 0 (one block for a one-segment job)."""
    payload = np.asarray(payload, dtype=np.int64)
    plan = uci_segments(len(payload), E)
    if not plan.two:
        return [payload]
    first = np.concatenate([np.zeros(plan.F, dtype=np.int64), payload[: plan.s]])
    return [first, payload[plan.s:]]


# CRC

def crc_register(bits, name, register=0):
    """Shift bits through the CRC of the given name, returning the register (x^(L-1) in the top bit)."""
    length = CRC_LENGTH[name]
    poly = CRC_POLY[name]
    top = 1 << (length - 1)
    for bit in bits:
        feedback = ((register & top) != 0) ^ bool(bit)
        register = (register << 1) & ((1 << length) - 1)
        if feedback:
            register ^= poly & ((1 << length) - 1)
    return register


def register_bits(register, length):
    return np.array([(register >> (length - 1 - j)) & 1 for j in range(length)], dtype=np.int64)


def attach_crc_dci(payload, rnti):
    """Section 7.3.2: CRC over 24 ones and the payload, last 16 bits masked by the RNTI."""
    register = crc_register(np.concatenate([np.ones(24, dtype=np.int64), payload]), DL_CRC)
    register ^= rnti & 0xFFFF
    return np.concatenate([payload, register_bits(register, 24)])


def attach_crc(payload, name):
    register = crc_register(payload, name)
    return np.concatenate([payload, register_bits(register, CRC_LENGTH[name])])


# Polar encoding and rate matching

def polar_transform(u):
    x = np.array(u, dtype=np.int64) & 1
    N = len(x)
    half = 1
    while half < N:
        blocks = x.reshape(-1, 2, half)
        blocks[:, 0, :] ^= blocks[:, 1, :]
        half *= 2
    return x


def place_bits(c, code):
    """Map the block c (payload and CRC) onto u, with parity bits where the code has them."""
    u = np.zeros(code.N, dtype=np.int64)
    c_prime = np.asarray(c, dtype=np.int64)[code.order]
    if not code.n_pc:
        u[code.info] = c_prime
        return u
    info = np.zeros(code.N, dtype=bool)
    info[code.info] = True
    parity = np.zeros(code.N, dtype=bool)
    parity[code.parity] = True
    shift = [0] * 5
    k = 0
    for index in range(code.N):
        shift = shift[1:] + shift[:1]
        if not info[index]:
            continue
        if parity[index]:
            u[index] = shift[0]
        else:
            u[index] = c_prime[k]
            k += 1
            shift[0] ^= u[index]
    return u


def bit_select(x, code):
    """Sections 5.4.1.1 and 5.4.1.2."""
    y = x[code.J]
    N, E = code.N, code.E
    if code.mode == REPETITION:
        return y[np.arange(E) % N]
    if code.mode == PUNCTURING:
        return y[N - E:]
    return y[:E]


def coded_bit_interleave(e):
    """Section 5.4.1.3, triangular interleaver."""
    return np.asarray(e)[interleaver_order(len(e))]


@lru_cache(maxsize=256)
def interleaver_order(E):
    """Input index of each output bit of the triangular interleaver, read-only."""
    T = 0
    while T * (T + 1) // 2 < E:
        T += 1
    table = -np.ones((T, T), dtype=np.int64)
    k = 0
    for i in range(T):
        for j in range(T - i):
            if k < E:
                table[i, j] = k
            k += 1
    order = np.array([table[i, j] for j in range(T) for i in range(T - j) if table[i, j] >= 0], dtype=np.int64)
    order.setflags(write=False)
    return order


def encode_block(c, code):
    """Encode the block c (payload followed by CRC) and rate-match it to E bits."""
    if not code.usable:
        raise ValueError("frozen-set rule leaves fewer than K positions")
    return bit_select(polar_transform(place_bits(c, code)), code)


def encode_dci(payload, rnti, E):
    payload = np.asarray(payload, dtype=np.int64)
    code = downlink_code(len(payload), E)
    return encode_block(attach_crc_dci(payload, rnti), code)


def encode_pbch(payload, E=864):
    payload = np.asarray(payload, dtype=np.int64)
    code = downlink_code(len(payload), E)
    return encode_block(attach_crc(payload, DL_CRC), code)


def encode_uci(payload, E, interleave_coded_bits=True):
    payload = np.asarray(payload, dtype=np.int64)
    code = uci_code(len(payload), E)
    e = encode_block(attach_crc(payload, code.crc), code)
    return coded_bit_interleave(e) if interleave_coded_bits else e



def encode_uci_segment(block, E_r, interleave_coded_bits=True):
    block = np.asarray(block, dtype=np.int64)
    code = uci_segment_code(len(block), E_r)
    e = encode_block(attach_crc(block, code.crc), code)
    return coded_bit_interleave(e) if interleave_coded_bits else e


def encode_uci_job(payload, E):
    """The E bits of a UCI job's uplink packet.

    A two-segment job sends segment 0's E_r bits, then segment 1's, and one
    zero bit when E is odd.
    """
    payload = np.asarray(payload, dtype=np.int64)
    A = len(payload)
    if not uci_job_valid(A, E):
        raise ValueError(f"UCI job with A = {A} and E = {E} is refused at admission")
    plan = uci_segments(A, E)
    if not plan.two:
        return encode_uci(payload, E).astype(np.uint8)
    halves = [encode_uci_segment(block, plan.E_r) for block in uci_job_blocks(payload, E)]
    tail = np.zeros(E % 2, dtype=np.int64)
    return np.concatenate(halves + [tail]).astype(np.uint8)
