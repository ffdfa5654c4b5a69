"""PBCH soft combining: difference code words, the history pass and the firmware's SFN hypotheses."""

from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np

from .decoder import LLR_MAX
from .polar import DL_CRC, attach_crc, downlink_code, input_interleaver, place_bits, polar_transform
from .tables import PBCH_A, PBCH_E, PBCH_MIB_BITS, pbch_payload_layout

HISTORY_ENTRIES = 4
TAG_LIMIT = 1 << 8
WORD_BITS = PBCH_A
ROW_LLRS = 32
SFN_LIMIT = 1 << 10


# Constants of the PBCH code

def pbch_code():
    return downlink_code(PBCH_A, PBCH_E)


def pbch_interleaver():
    """Pi of section 5.3.1.1 at K = 56: information position k carries original bit Pi(k)."""
    return input_interleaver(pbch_code().K)


def pbch_info_positions():
    """The 56 information positions of K = 56, E = 864, N = 512, in decoding (buffer index) order."""
    return pbch_code().info.copy()


# Difference code word

def word_bits(word):
    """Bits d(0) to d(31) of a difference word, d(k) in bit k."""
    return (int(word) >> np.arange(WORD_BITS)) & 1


def bits_word(bits):
    return int(sum(int(bit) << k for k, bit in enumerate(bits)))


@lru_cache(maxsize=64)
def _code_word(word):
    code = pbch_code()
    mask = polar_transform(place_bits(attach_crc(word_bits(word), DL_CRC), code)).astype(np.int8)
    mask.setflags(write=False)
    return mask


def difference_code_word(word):
    """512-bit flip mask, in mother-buffer index order, of a 32-bit difference word."""
    if not 0 <= int(word) < 1 << WORD_BITS:
        raise ValueError("difference word is 32 bits")
    return _code_word(int(word)).copy()


# Firmware side: payloads and hypotheses

def scrambled_payload(cell, sfn, half_frame, mib=None, lmax=8):
    """a''(0) to a''(31) of one burst (section 7.1.1 and 7.1.2).

    mib holds the 24 MIB bits in the order they enter section 7.1.1; its
    six SFN bits (1 to 6) are replaced by the MSBs of sfn.
    """
    if not 0 <= sfn < SFN_LIMIT or lmax not in (4, 8, 64):
        raise ValueError("SFN is 10 bits and Lmax is 4, 8 or 64")
    layout = pbch_payload_layout()
    mib = np.zeros(PBCH_MIB_BITS, dtype=np.int64) if mib is None else np.array(mib, dtype=np.int64)
    mib[1:7] = (sfn >> np.arange(9, 3, -1)) & 1
    a = np.zeros(PBCH_A, dtype=np.int64)
    a[layout["mib"]] = mib
    a[layout["sfn"][6:]] = (sfn >> np.arange(3, -1, -1)) & 1
    a[layout["half_frame"]] = half_frame & 1

    # The 2nd and 3rd LSB of the SFN pick the phase v and are sent unscrambled, as is the half-frame bit
    unscrambled = {int(layout["sfn"][7]), int(layout["sfn"][8]), layout["half_frame"]}
    if lmax == 64:
        unscrambled |= set(layout["spare"].tolist())
    return a ^ scrambling_bits(cell, (sfn >> 1) & 3, tuple(sorted(unscrambled)))


@lru_cache(maxsize=256)
def scrambling_bits(cell, phase, unscrambled):
    """Section 7.1.2: c(j + v M) on the scrambled positions in increasing order, 0 elsewhere."""
    from py3gpp import nrPBCHPRBS

    # M is A - 3 for Lmax of 4 or 8 and A - 6 for 64, one less for each unscrambled bit
    step = PBCH_A - len(unscrambled)
    sequence = nrPBCHPRBS(cell, 0, phase * step + PBCH_A)[phase * step:]
    positions = [i for i in range(PBCH_A) if i not in unscrambled]
    bits = np.zeros(PBCH_A, dtype=np.int64)
    bits[positions] = sequence[:len(positions)]
    bits.setflags(write=False)
    return bits


def sfn_bits(sfn):
    """Expected a''(6) and a''(24): the 3rd and the 2nd LSB of the SFN."""
    return (sfn >> 2) & 1, (sfn >> 1) & 1


@dataclass(frozen=True)
class Hypothesis:
    sfn: int
    kept_sfn: int
    word: int
    sfn_bits: tuple


def difference_word(cell, half_frame, kept_sfn, sfn, lmax=8):
    """The difference of a'' between a burst at sfn and the kept one, with equal MIB bits otherwise."""
    return bits_word(scrambled_payload(cell, sfn, half_frame, lmax=lmax)
                     ^ scrambled_payload(cell, kept_sfn, half_frame, lmax=lmax))


def hypotheses(cell, half_frame, kept_sfn, sfns, lmax=8):
    """One descriptor's difference word and expected SFN bits for each hypothesis of the current SFN."""
    return [Hypothesis(sfn=sfn, kept_sfn=kept_sfn, word=difference_word(cell, half_frame, kept_sfn, sfn, lmax),
                       sfn_bits=sfn_bits(sfn))
            for sfn in sfns]


def offset_hypotheses(cell, half_frame, offset, sfns, lmax=8):
    """Hypotheses for a kept burst a fixed number of frames before the current one."""
    return [hypotheses(cell, half_frame, (sfn - offset) % SFN_LIMIT, [sfn], lmax)[0] for sfn in sfns]


# Combining

def flipped_sum(own, entries, code_words, fixed=True):
    """own plus every entry, each negated where its code word is 1.

    In fixed point the exact sum is saturated once to +-127, so the result
    does not depend on the order of the entries. In floating point nothing
    is saturated.
    """
    total = np.array(own, dtype=np.int64 if fixed else np.float64)
    for llrs, flips in zip(entries, code_words):
        total = total + np.where(np.asarray(flips) == 1, -np.asarray(llrs), np.asarray(llrs))
    if fixed:
        return np.clip(total, -LLR_MAX, LLR_MAX)
    return total


@dataclass
class History:
    llrs: np.ndarray = field(default_factory=lambda: np.zeros((HISTORY_ENTRIES, 512), dtype=np.int64))
    valid: np.ndarray = field(default_factory=lambda: np.zeros(HISTORY_ENTRIES, dtype=bool))
    tags: np.ndarray = field(default_factory=lambda: np.zeros(HISTORY_ENTRIES, dtype=np.int64))

    def reset(self):
        self.valid[:] = False

    def holds(self, entry, tag):
        return bool(self.valid[entry]) and int(self.tags[entry]) == tag


@dataclass
class PassResult:
    llrs: np.ndarray = field(default=None, repr=False)
    keep: int = -1
    kept: bool = False
    mask: int = 0
    aborted: bool = False


def descriptor_error(mask, keep=None):
    """A pbch whose keep entry is in its own combine mask is answered with error at admission."""
    return keep is not None and bool((mask >> keep) & 1)


def combine_pass(history, own, mask=0, words=(0,) * HISTORY_ENTRIES, tags=(0,) * HISTORY_ENTRIES,
                 keep=None, keep_tag=0, abort_row=None):
    """One history candidate's pass over its mother-code buffer.

    own is the burst's own 512 mother-code LLRs after rate recovery. Entry k
    of the mask is combined when it is valid and holds tags[k] at the start
    of the pass, flipped by the code word of words[k]. With abort_row the
    pass stops before that row of 32 LLRs and gives no LLRs.
    """
    own = np.asarray(own, dtype=np.int64)
    if own.shape != (512,) or np.abs(own).max(initial=0) > LLR_MAX:
        raise ValueError("512 mother-code LLRs within +-127")
    if descriptor_error(mask, keep):
        raise ValueError("keep entry in its own combine mask")
    if keep is not None and not 0 <= keep < HISTORY_ENTRIES:
        raise ValueError("no such entry")

    # Combined set and keep decision at the start of the pass
    used = [k for k in range(HISTORY_ENTRIES) if (mask >> k) & 1 and history.holds(k, int(tags[k]) % TAG_LIMIT)]
    writes = keep is not None and not history.holds(keep, keep_tag % TAG_LIMIT)
    if writes:
        history.valid[keep] = False
    entries = [history.llrs[k].copy() for k in used]
    flips = [difference_code_word(words[k]) for k in used]

    # Rows
    rows = len(own) // ROW_LLRS
    stop = rows if abort_row is None else min(abort_row, rows)
    for row in range(stop):
        if writes:
            span = slice(row * ROW_LLRS, (row + 1) * ROW_LLRS)
            history.llrs[keep, span] = own[span]
    used_mask = sum(1 << k for k in used)
    if stop < rows:
        return PassResult(keep=-1 if keep is None else keep, kept=False, mask=used_mask, aborted=True)

    if writes:
        history.valid[keep] = True
        history.tags[keep] = keep_tag % TAG_LIMIT
    return PassResult(llrs=flipped_sum(own, entries, flips), keep=-1 if keep is None else keep,
                      kept=keep is not None, mask=used_mask)
