import itertools

import numpy as np
import pytest
import py3gpp
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave

from dv.model.channel import llr_from_bits, qpsk_soft, quantise
from dv.model.decoder import SFN_CHECK_POSITIONS, decode, decode_batch, decode_mother, recover_fixed
from dv.model.pbch_combine import (History, bits_word, combine_pass, descriptor_error, difference_code_word,
                                   difference_word, flipped_sum, hypotheses, offset_hypotheses, pbch_code,
                                   pbch_info_positions, pbch_interleaver, scrambled_payload, word_bits)
from dv.model.polar import DCI, PBCH, attach_crc, bit_select, encode_pbch, place_bits, polar_transform
from dv.model.tables import pbch_payload_layout, py3gpp_pbch_payload

CELL = 321
HALF = 0


def mother(bits, magnitude=31):
    return recover_fixed(llr_from_bits(bits, magnitude)[None, :], pbch_code())[0]


def burst(sfn, mib, cell=CELL, magnitude=31):
    payload = scrambled_payload(cell, sfn, HALF, mib)
    return payload, mother(encode_pbch(payload), magnitude)


def py3gpp_burst(cell, sfn, half_frame, mib, lmax=8):
    block = np.array(mib)
    block[1:7] = [(sfn >> (9 - i)) & 1 for i in range(6)]
    return py3gpp.nrBCH(block, sfn, half_frame, lmax, 0, cell)


# Constants

def test_pbch_constants_match_py3gpp():
    interleaver = pbch_interleaver()
    reference = polar_precode_interleave(56)
    assert len(interleaver) == len(reference) == 56
    for k in range(56):
        assert interleaver[k] == reference[k], k

    positions = pbch_info_positions()
    _, info = generate_5g_ranking(56, 512)
    assert len(positions) == len(info) == 56
    for k in range(56):
        assert positions[k] == info[k], k

    # the checked bits are the 3rd and 2nd LSB of the SFN in py3gpp's payload layout
    layout = pbch_payload_layout()
    assert tuple(int(p) for p in layout["sfn"][7:9]) == SFN_CHECK_POSITIONS == (6, 24)


# Difference code word

def test_difference_code_word_is_linear():
    rng = np.random.default_rng(56)
    code = pbch_code()
    assert not difference_code_word(0).any()
    for _ in range(20):
        x, y = rng.integers(0, 2, 32), rng.integers(0, 2, 32)
        mask = difference_code_word(bits_word(x ^ y))
        assert mask.shape == (512,) and mask.any()
        assert np.array_equal(encode_pbch(x) ^ encode_pbch(y), bit_select(mask, code))
        mother_x = polar_transform(place_bits(attach_crc(x, "24C"), code))
        mother_y = polar_transform(place_bits(attach_crc(y, "24C"), code))
        assert np.array_equal(mother_x ^ mother_y, mask)
    assert np.array_equal(word_bits(bits_word(x)), x)


# Firmware helper

@pytest.mark.parametrize("cell, half_frame, kept_sfn, sfn, lmax", [
    (321, 0, 8 * 37 + 2, 8 * 37 + 4, 8),
    (0, 1, 8 * 5, 8 * 5 + 6, 8),
    (1007, 0, 8 * 9 + 6, 8 * 10, 8),        # across an 80 ms boundary
    (77, 1, 8 * 15 + 6, 8 * 16, 8),         # the SFN MSBs change too
    (502, 0, 1022, 0, 8),                   # SFN wraps
    (12, 1, 8 * 3 + 3, 8 * 3 + 5, 4),
    (900, 0, 8 * 60 + 2, 8 * 60 + 4, 64),
])
def test_hypothesis_matches_py3gpp_bursts(cell, half_frame, kept_sfn, sfn, lmax):
    rng = np.random.default_rng(cell + sfn)
    mib = rng.integers(0, 2, 24)
    coded_kept = py3gpp_burst(cell, kept_sfn, half_frame, mib, lmax)
    coded = py3gpp_burst(cell, sfn, half_frame, mib, lmax)
    payload_kept, payload = py3gpp_pbch_payload(coded_kept), py3gpp_pbch_payload(coded)
    assert np.array_equal(scrambled_payload(cell, sfn, half_frame, mib, lmax), payload)

    [hypothesis] = hypotheses(cell, half_frame, kept_sfn, [sfn], lmax)
    assert hypothesis.word == difference_word(cell, half_frame, kept_sfn, sfn, lmax)
    assert np.array_equal(word_bits(hypothesis.word), payload ^ payload_kept)
    assert hypothesis.sfn_bits == (payload[6], payload[24]) == ((sfn >> 2) & 1, (sfn >> 1) & 1)

    # py3gpp's two coded bursts differ by the difference code word, repeated by rate matching
    mask = difference_code_word(hypothesis.word)
    assert np.array_equal(coded ^ coded_kept, bit_select(mask, pbch_code()))
    mother_difference = py3gpp.nrRateRecoverPolar((coded ^ coded_kept).astype(float), 56, 512)
    assert np.array_equal(np.rint(mother_difference).astype(int), mask)


def test_offset_hypotheses():
    sfns = [8 * 40 + 0, 8 * 40 + 2, 8 * 40 + 4, 8 * 40 + 6]
    for hypothesis, sfn in zip(offset_hypotheses(CELL, HALF, 2, sfns), sfns):
        assert hypothesis.kept_sfn == sfn - 2 and hypothesis.sfn == sfn
        assert hypothesis == hypotheses(CELL, HALF, sfn - 2, [sfn])[0]
    assert offset_hypotheses(CELL, HALF, 2, [0])[0].kept_sfn == 1022


# Combine rule

def test_sum_saturates_once_in_any_entry_order():
    own = np.full(512, 62)
    history = History()
    values = [62, 62, -62]
    results = set()
    for order in itertools.permutations(range(3)):
        for entry, value in zip(order, values):
            history.llrs[entry] = value
            history.valid[entry] = True
            history.tags[entry] = entry
        result = combine_pass(history, own, mask=0b0111, tags=(0, 1, 2, 0))
        results.add(tuple(result.llrs))
        assert result.mask == 0b0111
    assert results == {(124,) * 512}

    # pinned at +-127 in every entry, both signs, every order of the entries
    rng = np.random.default_rng(127)
    signs = rng.choice([-127, 127], (5, 512))
    words = [int(w) for w in rng.integers(0, 1 << 32, 4)]
    flips = [difference_code_word(w) for w in words]
    exact = signs[0] + sum(np.where(flips[k] == 1, -signs[k + 1], signs[k + 1]) for k in range(4))
    assert np.abs(exact).max() > 127 and (np.abs(exact) == 127).any()

    # saturating after every entry would depend on the order
    stepwise = signs[0]
    for k in range(4):
        stepwise = np.clip(stepwise + np.where(flips[k] == 1, -signs[k + 1], signs[k + 1]), -127, 127)
    assert not np.array_equal(stepwise, np.clip(exact, -127, 127))
    for order in itertools.permutations(range(4)):
        history = History()
        entry_words = [0] * 4
        for source, entry in enumerate(order):
            history.llrs[entry] = signs[source + 1]
            history.valid[entry] = True
            history.tags[entry] = 40 + entry
            entry_words[entry] = words[source]
        result = combine_pass(history, signs[0], mask=0b1111, words=entry_words, tags=(40, 41, 42, 43))
        assert np.array_equal(result.llrs, np.clip(exact, -127, 127))

    # the float sum is the same without saturation
    assert np.array_equal(flipped_sum(signs[0], signs[1:], flips, fixed=False), exact)


def test_invalid_and_mistagged_entries_are_skipped():
    rng = np.random.default_rng(3)
    history = History()
    history.llrs[:] = rng.integers(-62, 63, (4, 512))
    history.valid[:] = [True, False, True, True]
    history.tags[:] = [3, 4, 9, 6]
    own = rng.integers(-62, 63, 512)
    words = (0x12345678, 0x1, 0x2, 0xFFFFFFFF)
    result = combine_pass(history, own, mask=0b1111, words=words, tags=(3, 4, 5, 6))
    assert result.mask == 0b1001 and result.keep == -1 and not result.kept
    expected = flipped_sum(own, history.llrs[[0, 3]], [difference_code_word(words[0]),
                                                       difference_code_word(words[3])])
    assert np.array_equal(result.llrs, expected)

    # the tag is compared in 8 bits
    assert combine_pass(history, own, mask=0b0001, tags=(3 + 256, 0, 0, 0)).mask == 0b0001


def test_keep_rules():
    rng = np.random.default_rng(4)
    first, second, third = rng.integers(-62, 63, (3, 512))
    history = History()

    result = combine_pass(history, first, keep=2, keep_tag=5)
    assert result.kept and result.keep == 2 and result.mask == 0
    assert history.holds(2, 5) and np.array_equal(history.llrs[2], first)

    # same entry and tag: nothing is written
    result = combine_pass(history, second, keep=2, keep_tag=5)
    assert result.kept and np.array_equal(history.llrs[2], first)

    # new tag: the entry takes the own LLRs, not the combined ones
    result = combine_pass(history, third, mask=0b0100, words=(0, 0, 0x55, 0), tags=(0, 0, 5, 0), keep=1,
                          keep_tag=6)
    assert result.kept and result.mask == 0b0100
    assert history.holds(1, 6) and np.array_equal(history.llrs[1], third)
    assert not np.array_equal(result.llrs, third)

    # reset clears every valid bit
    history.reset()
    assert combine_pass(history, first, mask=0b0110, tags=(0, 6, 5, 0)).mask == 0

    assert descriptor_error(0b0010, keep=1) and not descriptor_error(0b0010, keep=0)
    with pytest.raises(ValueError):
        combine_pass(history, third, mask=0b0010, keep=1, keep_tag=7)


def test_abort_in_the_pass():
    rng = np.random.default_rng(5)
    old, new = rng.integers(-62, 63, (2, 512))
    history = History()
    combine_pass(history, old, keep=0, keep_tag=1)

    # a keep with another tag invalidates the entry at the start, and the abort leaves it so
    result = combine_pass(history, new, keep=0, keep_tag=2, abort_row=5)
    assert result.aborted and result.llrs is None and not result.kept
    assert not history.valid[0]
    assert np.array_equal(history.llrs[0, :160], new[:160]) and np.array_equal(history.llrs[0, 160:], old[160:])
    assert combine_pass(history, new, mask=0b0001, tags=(2, 0, 0, 0), keep=1, keep_tag=3).mask == 0
    assert combine_pass(history, new, mask=0b0001, tags=(1, 0, 0, 0)).mask == 0

    # an abort at the first row still leaves the entry invalid
    combine_pass(history, old, keep=3, keep_tag=8)
    combine_pass(history, new, keep=3, keep_tag=9, abort_row=0)
    assert not history.valid[3]


# SFN-bit check in the decoder

def test_sfn_check_is_off_by_default_and_pbch_only():
    rng = np.random.default_rng(6)
    payload = rng.integers(0, 2, 32)
    llrs = quantise(qpsk_soft(encode_pbch(payload), -6.0, rng))
    plain = decode(llrs, 32, 864, PBCH, [], et=True)
    right = decode(llrs, 32, 864, PBCH, [], et=True, sfn_check=(payload[6], payload[24]))
    wrong = decode(llrs, 32, 864, PBCH, [], et=True, sfn_check=(payload[6], 1 - payload[24]))
    assert plain.status == right.status == "ok"
    assert (plain.metric, plain.winner) == (right.metric, right.winner)
    assert np.array_equal(plain.payload, right.payload) and np.array_equal(plain.payload, payload)
    assert wrong.status == "nodci" and wrong.et_leaf >= 0
    with pytest.raises(ValueError):
        decode(np.zeros(432, dtype=int), 39, 432, DCI, [1], sfn_check=(0, 0))
    with pytest.raises(ValueError):
        decode(llrs, 32, 864, PBCH, [], sfn_check=(0,))


def combined_hypotheses(current, kept, magnitude_kept=31):
    """The four hypotheses of a current burst combined with one kept burst, two frames earlier."""
    rng = np.random.default_rng(current)
    mib = rng.integers(0, 2, 24)
    payload_kept, own_kept = burst(kept, mib, magnitude=magnitude_kept)
    payload, own = burst(current, mib)
    base = current - current % 8
    candidates = offset_hypotheses(CELL, HALF, current - kept, [base, base + 2, base + 4, base + 6])
    sums = []
    for hypothesis in candidates:
        history = History()
        combine_pass(history, own_kept, keep=0, keep_tag=7)
        result = combine_pass(history, own, mask=0b0001, words=(hypothesis.word, 0, 0, 0), tags=(7, 0, 0, 0))
        assert result.mask == 0b0001
        sums.append(result.llrs)
    return payload, candidates, np.array(sums)


@pytest.mark.parametrize("mode", ["standard", "fast", "adaptive", "adaptive fast", "float"])
def test_p1_only_the_right_hypothesis_passes(mode):
    current = 8 * 37 + 4
    payload, candidates, sums = combined_hypotheses(current, current - 2)
    right = [h.sfn for h in candidates].index(current)
    options = {"fast": "fast" in mode, "adaptive": "adaptive" in mode}
    if mode == "float":
        options = {"fixed": False}
        sums = sums.astype(float)
    bits = [np.array([h.sfn_bits[i] for h in candidates]) for i in range(2)]
    _, checked = decode_batch(sums, 32, 864, PBCH, [], et=True, recovered=True, sfn_check=bits, **options)
    _, unchecked = decode_batch(sums, 32, 864, PBCH, [], et=True, recovered=True, **options)
    passed = checked["ok_mask"] != 0
    assert passed.tolist() == [index == right for index in range(4)]
    assert np.array_equal(checked["payload"][right], payload)
    assert (unchecked["ok_mask"] != 0).sum() > 1

    # the single decode agrees with the batch
    if mode != "float":
        for index, hypothesis in enumerate(candidates):
            outcome = decode_mother(sums[index], 32, 864, PBCH, [], et=True, sfn_check=hypothesis.sfn_bits,
                                    fast=options["fast"], adaptive=options["adaptive"])
            assert outcome.ok_mask == checked["ok_mask"][index]


def test_p1_with_noise():
    rng = np.random.default_rng(11)
    current, kept = 8 * 50 + 6, 8 * 50 + 4
    mib = rng.integers(0, 2, 24)
    payload_kept = scrambled_payload(CELL, kept, HALF, mib)
    payload = scrambled_payload(CELL, current, HALF, mib)
    candidates = offset_hypotheses(CELL, HALF, 2, [8 * 50, 8 * 50 + 2, 8 * 50 + 4, 8 * 50 + 6])
    for _ in range(10):
        own_kept, own = (recover_fixed(quantise(qpsk_soft(encode_pbch(p), -6.0, rng))[None, :], pbch_code())[0]
                         for p in (payload_kept, payload))
        passed = []
        for hypothesis in candidates:
            history = History()
            combine_pass(history, own_kept, keep=2, keep_tag=1)
            result = combine_pass(history, own, mask=0b0100, words=(0, 0, hypothesis.word, 0), tags=(0, 0, 1, 0))
            outcome = decode_mother(result.llrs, 32, 864, PBCH, [], et=True, sfn_check=hypothesis.sfn_bits)
            if outcome.status == "ok":
                passed.append(hypothesis.sfn)
                assert np.array_equal(outcome.payload, payload)
        assert passed == [current]


# Scenarios of the design review

def test_p2_stale_entry_is_skipped():
    k = 20
    rng = np.random.default_rng(k)
    mib = rng.integers(0, 2, 24)
    _, stale = burst(8 * (k - 1) + 2, mib)
    payload, own = burst(8 * k + 4, mib, magnitude=8)
    history = History()
    combine_pass(history, stale, keep=0, keep_tag=1)

    # H1 (keep 0, tag 2, SFN 8k + 2) is answered late before its pass, so the entry keeps the old burst
    hypothesis = hypotheses(CELL, HALF, 8 * k + 2, [8 * k + 4])[0]
    result = combine_pass(history, own, mask=0b0001, words=(hypothesis.word, 0, 0, 0), tags=(2, 0, 0, 0))
    assert result.mask == 0
    outcome = decode_mother(result.llrs, 32, 864, PBCH, [], sfn_check=hypothesis.sfn_bits)
    assert outcome.status == "ok" and np.array_equal(outcome.payload, payload)

    # Without the tag the old burst would pass both checks with an SFN 80 ms off
    wrong = combine_pass(history, own, mask=0b0001, words=(hypothesis.word, 0, 0, 0), tags=(1, 0, 0, 0))
    outcome = decode_mother(wrong.llrs, 32, 864, PBCH, [], sfn_check=hypothesis.sfn_bits)
    assert outcome.status == "ok"
    assert np.array_equal(outcome.payload, scrambled_payload(CELL, 8 * (k - 1) + 4, HALF, mib))

    # H1 cut short in its pass leaves the entry invalid, and the combine skips it the same way
    combine_pass(history, own, keep=0, keep_tag=2, abort_row=9)
    assert combine_pass(history, own, mask=0b0001, words=(hypothesis.word, 0, 0, 0), tags=(2, 0, 0, 0)).mask == 0


def test_p5_keeps_of_one_burst_survive_an_abort():
    k = 31
    rng = np.random.default_rng(k)
    mib = rng.integers(0, 2, 24)
    _, own = burst(8 * k + 2, mib)
    history = History()
    results = []
    for index in range(4):
        abort = 3 if index == 1 else None
        results.append(combine_pass(history, own, keep=3, keep_tag=9, abort_row=abort))
    assert [r.kept for r in results] == [True, False, True, True]
    assert results[1].aborted and history.holds(3, 9) and np.array_equal(history.llrs[3], own)

    # a later burst names entry 3 with H0's tag and finds it
    payload, later = burst(8 * k + 4, mib, magnitude=8)
    hypothesis = hypotheses(CELL, HALF, 8 * k + 2, [8 * k + 4])[0]
    result = combine_pass(history, later, mask=0b1000, words=(0, 0, 0, hypothesis.word), tags=(0, 0, 0, 9))
    assert result.mask == 0b1000
    assert np.array_equal(result.llrs, flipped_sum(later, [own], [difference_code_word(hypothesis.word)]))
    outcome = decode_mother(result.llrs, 32, 864, PBCH, [], sfn_check=hypothesis.sfn_bits)
    assert outcome.status == "ok" and np.array_equal(outcome.payload, payload)
