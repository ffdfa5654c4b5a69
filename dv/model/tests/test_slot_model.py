"""Checks of the slot model against the interface rules."""

import numpy as np
import pytest

from dv.model import slot_model as sm
from dv.model.channel import llr_from_bits
from dv.model.decoder import decode
from dv.model.polar import DCI, encode_dci, encode_pbch

RNTI = 0x4601


def unit_llrs(bits, al, rng, magnitude=20):
    """Noiseless LLRs of the coded bits, padded with random LLRs to whole units."""
    llrs = np.zeros(al * sm.UNIT_LLRS, dtype=np.int64)
    llrs[:len(bits)] = llr_from_bits(bits, magnitude)
    llrs[len(bits):] = rng.integers(-31, 32, al * sm.UNIT_LLRS - len(bits))
    return llrs.reshape(al, sm.UNIT_LLRS)


def load(model, region, first_unit, tag, units):
    return [model.packet(sm.demod_user(region, first_unit + i, tag), llrs) for i, llrs in enumerate(units)]


def fresh(regions=((0, 64), (64, 64))):
    model = sm.SlotModel(fast_nodes=False)
    for region, (base, count) in enumerate(regions):
        model.set_region(region, base, count)
    return model


def run(model, descriptors):
    for index, value in enumerate(descriptors):
        model.write_descriptor(index, value)
    model.publish(len(descriptors))


def record(model, index):
    expect = model.expects[index]
    assert len(expect.alternatives) == 1
    return expect.alternatives[0]


def field(value, bits):
    return sm.get(value, *bits)


@pytest.fixture
def rng():
    return np.random.default_rng(7)


def test_single_candidate_reports_payload(rng):
    model = fresh()
    payload = rng.integers(0, 2, 57)
    load(model, 0, 4, 3, unit_llrs(encode_dci(payload, RNTI, 432), 4, rng))
    run(model, [sm.slot_open_desc(3, sm.DEADLINE_NEVER, 1),
                sm.dci_desc(9, 0, 4, 4, [57], [RNTI]),
                sm.slot_close_desc(3)])
    value, mask = record(model, 1)
    assert field(value, sm.F_STATUS) == sm.OK
    assert field(value, sm.F_RNTI) == RNTI and field(value, sm.F_A) == 57
    assert field(value, sm.F_TAG) == 9 and field(value, sm.F_SLOT) == 3
    bits = [(value >> (112 + k)) & 1 for k in range(57)]
    assert bits == list(payload)
    assert mask & sm.field_mask(sm.F_CYCLES) == 0
    done, _ = record(model, 2)
    assert field(done, sm.F_KIND) == sm.REC_SLOT_DONE
    assert field(done, (64, 8)) == 1 and field(done, (72, 8)) == 0
    assert model.expects[2].members == [1]


def test_identical_candidates_share_one_decode(rng):
    model = fresh()
    payload = rng.integers(0, 2, 39)
    load(model, 0, 0, 5, unit_llrs(encode_dci(payload, 0xFFFF, 216), 2, rng))
    run(model, [sm.slot_open_desc(5, sm.DEADLINE_NEVER, 1),
                sm.dci_desc(1, 0, 0, 2, [39], [0xFFFF]),
                sm.dci_desc(2, 0, 0, 2, [39], [0xFFFE]),
                sm.slot_close_desc(5)])
    assert len(model.decodes) == 1
    assert model.decodes[0].rntis == [0xFFFF, 0xFFFE]
    assert model.counters == {"decodes": 1, "shared": 1, "late": 0, "dropped": 0, "second": 0}
    assert field(record(model, 1)[0], sm.F_STATUS) == sm.OK
    assert field(record(model, 2)[0], sm.F_STATUS) == sm.NODCI


def test_rnti_union_past_four_gets_own_decode(rng):
    model = fresh()
    load(model, 0, 0, 1, unit_llrs(encode_dci(rng.integers(0, 2, 39), RNTI, 108), 1, rng))
    run(model, [sm.slot_open_desc(1, sm.DEADLINE_NEVER, 1),
                sm.dci_desc(1, 0, 0, 1, [39], [1, 2, 3]),
                sm.dci_desc(2, 0, 0, 1, [39], [4, 5]),
                sm.dci_desc(3, 0, 0, 1, [39], [3, 4]),
                sm.slot_close_desc(1)])
    assert [item.rntis for item in model.decodes] == [[1, 2, 3, 4], [4, 5]]
    assert model.counters["shared"] == 1


def test_only_the_oldest_match_is_tried(rng):
    model = fresh()
    load(model, 0, 0, 1, unit_llrs(encode_dci(rng.integers(0, 2, 39), 5, 108), 1, rng))
    run(model, [sm.slot_open_desc(1, sm.DEADLINE_NEVER, 1),
                sm.dci_desc(1, 0, 0, 1, [39], [1, 2, 3, 4]),
                sm.dci_desc(2, 0, 0, 1, [39], [5]),
                sm.dci_desc(3, 0, 0, 1, [39], [5]),
                sm.slot_close_desc(1)])
    assert [item.rntis for item in model.decodes] == [[1, 2, 3, 4], [5], [5]]
    assert model.counters["shared"] == 0
    assert [model.status_of(i) for i in (2, 3)] == [sm.OK, sm.OK]


def test_two_sizes_report_the_passing_size(rng):
    model = fresh()
    payload = rng.integers(0, 2, 57)
    load(model, 0, 0, 2, unit_llrs(encode_dci(payload, RNTI, 864), 8, rng))
    run(model, [sm.slot_open_desc(2, sm.DEADLINE_NEVER, 1),
                sm.dci_desc(1, 0, 0, 8, [39, 57], [0x1234, RNTI]),
                sm.slot_close_desc(2)])
    value, _ = record(model, 1)
    assert field(value, sm.F_STATUS) == sm.OK
    assert field(value, sm.F_A) == 57 and field(value, sm.F_RNTI) == RNTI


def test_nodci_names_first_rnti_and_size(rng):
    model = fresh()
    load(model, 0, 0, 2, rng.integers(-31, 32, (2, 108)))
    run(model, [sm.slot_open_desc(2, sm.DEADLINE_NEVER, 1),
                sm.dci_desc(1, 0, 0, 2, [40, 57], [0x1111, 0x2222]),
                sm.slot_close_desc(2)])
    value, mask = record(model, 1)
    assert field(value, sm.F_STATUS) == sm.NODCI
    assert field(value, sm.F_RNTI) == 0x1111 and field(value, sm.F_A) == 40
    assert value >> 72 == sm.LIST_SIZE << 12 and mask & sm.field_mask(sm.F_METRIC)


@pytest.mark.parametrize("E, al, sizes", [(0, 1, [100]), (90, 1, [70]), (0, 3, [39]),
                                          (500, 4, [39]), (0, 1, [0]), (0, 1, [39, 141])])
def test_bad_descriptor_is_error_and_next_decodes(rng, E, al, sizes):
    model = fresh()
    payload = rng.integers(0, 2, 39)
    load(model, 0, 8, 4, unit_llrs(encode_dci(payload, RNTI, 108), 1, rng))
    run(model, [sm.slot_open_desc(4, sm.DEADLINE_NEVER, 1),
                sm.dci_desc(1, 0, 0, al, sizes, [RNTI], E=E),
                sm.dci_desc(2, 0, 8, 1, [39], [RNTI]),
                sm.slot_close_desc(4)])
    bad, mask = record(model, 1)
    assert field(bad, sm.F_STATUS) == sm.ERROR and field(bad, sm.F_CYCLES) == 0
    assert mask & sm.field_mask(sm.F_CYCLES)
    assert field(record(model, 2)[0], sm.F_STATUS) == sm.OK
    assert field(record(model, 3)[0], (88, 8)) == 1


def test_candidate_outside_slot_is_uncounted_error():
    model = fresh()
    run(model, [sm.dci_desc(1, 0, 0, 1, [39], [RNTI]), sm.slot_close_desc(7), 0xF])
    for index in (0, 2):
        value, _ = record(model, index)
        assert field(value, sm.F_STATUS) == sm.ERROR and field(value, sm.F_SLOT) == 0
    assert 1 not in model.expects


def test_late_and_error_records_carry_rnti_and_a0(rng):
    model = fresh()
    run(model, [sm.dci_desc(1, 0, 0, 1, [45], [0x1234]),
                sm.slot_open_desc(6, 4, 1, tag=0x61),
                sm.dci_desc(2, 0, 0, 1, [39, 57], [RNTI + 1, RNTI]),
                sm.pbch_desc(3, 0, 8),
                sm.slot_close_desc(6, tag=0x62),
                sm.slot_open_desc(7, sm.DEADLINE_NEVER, 2),
                sm.dci_desc(4, 1, 0, 3, [20], [0x2222]),
                sm.dci_desc(5, 1, 0, 1, [30], [0x3333], rnti_count=0),
                sm.slot_close_desc(7),
                0xF])
    expected = {0: (sm.ERROR, 0x1234, 45), 2: (sm.LATE, RNTI + 1, 39), 3: (sm.LATE, 0, 32),
                6: (sm.ERROR, 0x2222, 20), 7: (sm.ERROR, 0x3333, 30)}
    for index, (status, rnti, size) in expected.items():
        value, mask = record(model, index)
        assert (field(value, sm.F_STATUS), field(value, sm.F_RNTI), field(value, sm.F_A)) == \
            (status, rnti, size)
        assert mask & sm.field_mask(sm.F_RNTI, sm.F_A, sm.F_METRIC, sm.F_PAYLOAD) == \
            sm.field_mask(sm.F_RNTI, sm.F_A, sm.F_METRIC, sm.F_PAYLOAD)
    # A descriptor of unknown kind has no RNTI or size to check
    assert record(model, 9)[1] & sm.field_mask(sm.F_RNTI, sm.F_A) == 0
    done, mask = record(model, 4)
    assert (field(done, sm.F_TAG), field(done, sm.F_STATUS)) == (0x62, 0)
    assert mask & sm.field_mask(sm.F_TAG, sm.F_STATUS) == sm.field_mask(sm.F_TAG, sm.F_STATUS)


def test_slot_done_of_a_slot_closed_by_open_has_the_open_tag():
    model = fresh()
    run(model, [sm.slot_open_desc(6, sm.DEADLINE_NEVER, 1, tag=0x11),
                sm.slot_open_desc(7, sm.DEADLINE_NEVER, 2, tag=0x12),
                sm.slot_close_desc(7, tag=0x13)])
    assert field(record(model, 1)[0], sm.F_TAG) == 0x12
    assert field(record(model, 2)[0], sm.F_TAG) == 0x13


def test_region_reuse_waits_and_drops_stale_packets(rng):
    model = fresh()
    old = unit_llrs(encode_dci(rng.integers(0, 2, 39), RNTI, 108), 1, rng)
    new_payload = rng.integers(0, 2, 39)
    new = unit_llrs(encode_dci(new_payload, RNTI, 108), 1, rng)
    run(model, [sm.slot_open_desc(10, sm.DEADLINE_NEVER, 1),
                sm.dci_desc(1, 0, 0, 1, [39], [RNTI]),
                sm.slot_close_desc(10),
                sm.slot_open_desc(11, sm.DEADLINE_NEVER, 1),
                sm.dci_desc(2, 0, 0, 1, [39], [RNTI]),
                sm.slot_close_desc(11)])
    assert model.job_cons == 3 and model.blocked == "held"
    assert load(model, 0, 0, 11, new) == [False]
    assert load(model, 0, 0, 10, old) == [True]
    assert 1 in model.expects and 2 in model.expects and model.job_cons == 6
    assert load(model, 0, 0, 10, old) == [False]
    assert load(model, 0, 0, 11, new) == [True]
    value, _ = record(model, 4)
    assert field(value, sm.F_STATUS) == sm.OK
    assert [(value >> (112 + k)) & 1 for k in range(39)] == list(new_payload)
    assert model.counters["dropped"] == 2
    # Once slot 11 is done the region is free again
    assert load(model, 0, 0, 12, new) == [True]
    assert load(model, 0, 0, 11, old) == [False]
    assert load(model, 0, 0, 13, old) == [True]


def test_early_packets_of_free_region_survive_open(rng):
    model = fresh()
    payload = rng.integers(0, 2, 39)
    load(model, 1, 2, 21, unit_llrs(encode_dci(payload, RNTI, 108), 1, rng))
    load(model, 1, 3, 20, unit_llrs(encode_dci(payload, RNTI, 108), 1, rng))
    assert len(model.units) == 2
    run(model, [sm.slot_open_desc(21, sm.DEADLINE_NEVER, 2)])
    assert list(model.units) == [66]


def test_deadline_at_once_makes_every_candidate_late(rng):
    model = fresh()
    load(model, 0, 0, 6, unit_llrs(encode_dci(rng.integers(0, 2, 39), RNTI, 108), 1, rng))
    run(model, [sm.slot_open_desc(6, 4, 1),
                sm.dci_desc(1, 0, 0, 1, [39], [RNTI]),
                sm.dci_desc(2, 0, 0, 1, [39], [RNTI + 1]),
                sm.slot_close_desc(6)])
    assert [field(record(model, i)[0], sm.F_STATUS) for i in (1, 2)] == [sm.LATE, sm.LATE]
    assert field(record(model, 3)[0], (80, 8)) == 2
    assert model.counters["decodes"] == 0


def test_racing_deadline_allows_outcome_or_late(rng):
    model = fresh()
    load(model, 0, 0, 6, unit_llrs(encode_dci(rng.integers(0, 2, 39), RNTI, 108), 1, rng))
    run(model, [sm.slot_open_desc(6, 2000, 1),
                sm.dci_desc(1, 0, 0, 1, [39], [RNTI]),
                sm.slot_close_desc(6)])
    statuses = {field(value, sm.F_STATUS) for value, _ in model.expects[1].alternatives}
    assert statuses == {sm.OK, sm.LATE}
    done_mask = model.expects[2].alternatives[0][1]
    assert done_mask & sm.field_mask(sm.F_COUNTS) == 0


def test_expiry_reports_late_once_and_keeps_finished_ok(rng):
    model = fresh()
    payload = rng.integers(0, 2, 39)
    load(model, 0, 0, 8, unit_llrs(encode_dci(payload, RNTI, 108), 1, rng))
    run(model, [sm.slot_open_desc(8, sm.DEADLINE_NEVER, 1),
                sm.dci_desc(1, 0, 0, 1, [39], [RNTI]),
                sm.dci_desc(2, 0, 1, 1, [39], [RNTI]),
                sm.slot_close_desc(8)])
    assert 1 in model.expects and 2 not in model.expects
    model.expire(model.slot_of(8))
    assert field(record(model, 2)[0], sm.F_STATUS) == sm.LATE
    assert field(record(model, 3)[0], (64, 8)) == 1 and field(record(model, 3)[0], (80, 8)) == 1
    with pytest.raises(RuntimeError):
        model.complete(model.candidates[1])


def test_table_full_lets_decodes_start_before_close(rng):
    model = fresh(((0, 64),))
    units = unit_llrs(encode_dci(rng.integers(0, 2, 39), RNTI, 108), 1, rng)
    descriptors = [sm.slot_open_desc(1, sm.DEADLINE_NEVER, 1)]
    descriptors += [sm.dci_desc(i & 0xFF, 0, i % 64, 1, [39], [RNTI]) for i in range(70)]
    run(model, descriptors + [sm.slot_close_desc(1)])
    assert model.job_cons == 65 and model.blocked == "full"
    for unit in range(64):
        model.packet(sm.demod_user(0, unit, 1), units[0])
    assert model.job_cons == 72
    assert all(model.status_of(index) == sm.OK for index in range(1, 71))
    assert sm.get(record(model, 71)[0], 64, 8) == 70


def test_third_slot_waits_for_slot_done(rng):
    model = fresh(((0, 8), (8, 8), (16, 8)))
    run(model, [sm.slot_open_desc(1, sm.DEADLINE_NEVER, 1), sm.slot_close_desc(1),
                sm.slot_open_desc(2, sm.DEADLINE_NEVER, 2), sm.slot_close_desc(2),
                sm.slot_open_desc(3, sm.DEADLINE_NEVER, 4)])
    # Empty slots finish at once, so the third opens
    assert model.job_cons == 5
    model = fresh(((0, 8), (8, 8), (16, 8)))
    run(model, [sm.slot_open_desc(1, sm.DEADLINE_NEVER, 1), sm.dci_desc(1, 0, 0, 1, [39], [1]),
                sm.slot_open_desc(2, sm.DEADLINE_NEVER, 2), sm.dci_desc(2, 1, 0, 1, [39], [1]),
                sm.slot_open_desc(3, sm.DEADLINE_NEVER, 4)])
    assert model.job_cons == 4 and model.blocked == "third"


def test_job_read_error_halts_before_the_burst(rng):
    model = fresh()
    load(model, 0, 0, 1, unit_llrs(encode_dci(rng.integers(0, 2, 39), RNTI, 108), 1, rng))
    model.fail_job_read(2)
    run(model, [sm.slot_open_desc(1, sm.DEADLINE_NEVER, 1), sm.dci_desc(1, 0, 0, 1, [39], [RNTI]),
                sm.slot_close_desc(1)])
    assert model.job_cons == 2 and model.halted
    assert field(record(model, 1)[0], sm.F_STATUS) == sm.OK
    assert 2 not in model.expects


def test_pbch_from_its_region(rng):
    model = fresh()
    payload = rng.integers(0, 2, 32)
    units = unit_llrs(encode_pbch(payload), 8, rng)
    load(model, 1, 16, 30, units)
    run(model, [sm.slot_open_desc(30, sm.DEADLINE_NEVER, 3), sm.pbch_desc(4, 1, 16),
                sm.pbch_desc(5, 1, 60), sm.slot_close_desc(30)])
    value, _ = record(model, 1)
    assert field(value, sm.F_STATUS) == sm.OK and field(value, sm.F_RNTI) == 0
    assert field(value, sm.F_A) == 32
    assert [(value >> (112 + k)) & 1 for k in range(32)] == list(payload)
    assert field(record(model, 2)[0], sm.F_STATUS) == sm.ERROR


def test_linked_pair_sums_both_copies(rng):
    model = fresh()
    payload = rng.integers(0, 2, 57)
    bits = encode_dci(payload, RNTI, 432)
    weak = np.where(bits == 1, -1, 1) * rng.integers(0, 3, len(bits))
    flip = rng.random(len(bits)) < 0.3
    own = np.where(flip, -weak, weak)
    partner = np.where(flip, 3 * weak, weak)
    load(model, 0, 0, 12, own.reshape(4, 108))
    load(model, 1, 0, 12, partner.reshape(4, 108))
    run(model, [sm.slot_open_desc(12, sm.DEADLINE_NEVER, 3),
                sm.dci_desc(1, 0, 0, 4, [57], [RNTI], link=(1, 0)),
                sm.slot_close_desc(12)])
    assert np.array_equal(model.decodes[0].llrs, own + partner)
    assert model.status_of(1) == sm.OK


def test_uci_is_not_counted_by_slot_done(rng):
    model = fresh()
    run(model, [sm.slot_open_desc(1, sm.DEADLINE_NEVER, 1), sm.uci_desc(3, 19, 180, 0x1000),
                sm.uci_desc(4, 19, 180, 0x1008), sm.slot_close_desc(1)])
    assert model.expects[1].uplink_beats == 23
    assert field(record(model, 2)[0], sm.F_STATUS) == sm.ERROR
    assert model.expects[3].members == []


def test_mode_is_latched_at_slot_open():
    """Error and late records only, so no decode runs in either mode."""
    model = fresh()
    assert sm.SlotModel().fast_nodes
    model.set_fast_nodes(True)
    first = [sm.slot_open_desc(5, sm.DEADLINE_NEVER, 1), sm.dci_desc(1, 0, 0, 3, [39], [RNTI])]
    second = [sm.dci_desc(2, 0, 0, 3, [39], [RNTI]), sm.slot_close_desc(5),
              sm.dci_desc(3, 0, 0, 2, [39], [RNTI]),
              sm.slot_open_desc(6, 0, 2), sm.dci_desc(4, 1, 0, 2, [39], [RNTI]),
              sm.slot_close_desc(6)]
    for index, value in enumerate(first + second):
        model.write_descriptor(index, value)
    model.publish(len(first))
    model.set_fast_nodes(False)
    model.publish(len(first) + len(second))
    assert [slot.fast_nodes for slot in model.slots] == [True, False]
    for index, mode in ((1, 1), (2, 1), (4, 0), (6, 0)):
        value, mask = record(model, index)
        assert field(value, sm.F_KIND) == sm.REC_RESULT
        assert field(value, sm.F_MODE) == mode and field(mask, sm.F_MODE) == 1
    for index, mode in ((3, 1), (7, 0)):
        value, mask = record(model, index)
        assert field(value, sm.F_KIND) == sm.REC_SLOT_DONE
        assert field(value, sm.F_DONE_MODE) == mode and field(mask, sm.F_DONE_MODE) == 1
    assert field(record(model, 4)[0], sm.F_SLOT) == 0
    assert field(record(model, 6)[0], sm.F_STATUS) == sm.LATE


def test_soft_reset_keeps_regions():
    model = fresh()
    model.early_term = True
    run(model, [sm.slot_open_desc(1, sm.DEADLINE_NEVER, 1)])
    model.soft_reset()
    assert model.regions[1] == (64, 64) and model.early_term and not model.fast_nodes
    assert model.job_cons == 0 and not model.slots


@pytest.mark.parametrize("name", ["dedup_rnti", "region_reuse", "bad_descriptors", "axi_errors",
                                  "result_full", "level16", "pbch_mix", "dci_levels_uci",
                                  "level16_standard", "fast_rnti_pair", "fast_crc_fail", "fast_pbch",
                                  "review_expiry_job_fast", "review_expiry_outcome_fast",
                                  "fast_differ", "fast_differ_standard", "hard_reset_at_record",
                                  "stall_hard_reset", "level16_adaptive", "level16_adaptive_standard",
                                  "adaptive_retry", "adaptive_pbch", "adaptive_rnti_pair",
                                  "adaptive_crc_fail", "adaptive_saturate", "adaptive_modes",
                                  "adaptive_resets", "pbch_search", "pbch_stale", "pbch_cell_change",
                                  "pbch_keep_expiry", "pbch_bad_keep", "pbch_start_order", "pbch_modes",
                                  "pbch_saturate", "pbch_resets", "soak_2_pbch"])
def test_committed_top_cases_are_current(name):
    from dv.model import gen_top_cases
    committed = (gen_top_cases.OUT_DIR / f"{name}.txt").read_text()
    assert gen_top_cases.CASES[name]().text() == committed


def adaptive_slot(model, mode=None):
    """A slot with a clean level-4 candidate, one that fails at a list of two and passes at eight,
    and noise, each under its own RNTI."""
    rng = np.random.default_rng(11)
    clean = rng.integers(0, 2, 57)
    load(model, 0, 0, 3, unit_llrs(encode_dci(clean, RNTI, 432), 4, rng))
    for _ in range(400):
        bits = encode_dci(rng.integers(0, 2, 57), RNTI + 1, 432)
        llrs = np.clip(np.rint(llr_from_bits(bits, 6) + rng.normal(0, 9, 432)), -31, 31).astype(np.int64)
        outcome = decode(llrs, 57, 432, DCI, [RNTI + 1], fast=True, adaptive=True)
        if outcome.second_pass and outcome.ok_mask:
            break
    else:
        raise AssertionError("no candidate needs the second pass")
    load(model, 0, 4, 3, llrs.reshape(4, sm.UNIT_LLRS))
    load(model, 0, 8, 3, rng.integers(-31, 32, (2, sm.UNIT_LLRS)))
    run(model, [sm.slot_open_desc(3, sm.DEADLINE_NEVER, 1, mode=mode),
                sm.dci_desc(1, 0, 0, 4, [57], [RNTI]),
                sm.dci_desc(2, 0, 4, 4, [57], [RNTI + 1]),
                sm.dci_desc(3, 0, 8, 2, [39], [RNTI + 2]),
                sm.slot_close_desc(3)])


def test_adaptive_records_carry_the_deciding_list_size():
    model = fresh()
    model.set_fast_nodes(True)
    model.set_adaptive_list(True)
    adaptive_slot(model)
    statuses = [field(record(model, index)[0], sm.F_STATUS) for index in (1, 2, 3)]
    sizes = [field(record(model, index)[0], sm.F_LIST) for index in (1, 2, 3)]
    assert statuses == [sm.OK, sm.OK, sm.NODCI] and sizes == [2, 8, 8]
    for index in (1, 2, 3):
        value, mask = record(model, index)
        assert field(value, sm.F_ADAPTIVE) == 1 and field(mask, sm.F_ADAPTIVE) == 1
        assert field(mask, sm.F_LIST) == 0xF
    value, mask = record(model, 4)
    assert field(value, sm.F_DONE_ADAPTIVE) == 1 and field(mask, sm.F_DONE_ADAPTIVE) == 1
    assert model.counters["second"] == 2 and model.counters["decodes"] == 3


def test_list_size_is_eight_outside_the_mode():
    model = fresh()
    model.set_fast_nodes(True)
    adaptive_slot(model)
    for index in (1, 2, 3):
        value, _ = record(model, index)
        assert field(value, sm.F_LIST) == 8 and field(value, sm.F_ADAPTIVE) == 0
    assert field(record(model, 4)[0], sm.F_DONE_ADAPTIVE) == 0
    assert model.counters["second"] == 0


def test_descriptor_modes_override_ctrl():
    model = fresh()
    model.set_fast_nodes(True)
    model.set_adaptive_list(False)
    adaptive_slot(model, mode=(False, True))
    assert (model.slots[0].fast_nodes, model.slots[0].adaptive_list) == (False, True)
    assert field(record(model, 1)[0], sm.F_MODE) == 0 and field(record(model, 1)[0], sm.F_ADAPTIVE) == 1


def test_error_late_and_slotless_records_carry_list_eight():
    model = fresh()
    model.set_adaptive_list(True)
    run(model, [sm.dci_desc(1, 0, 0, 1, [20], [RNTI]),
                sm.slot_open_desc(4, 0, 1), sm.dci_desc(2, 0, 0, 1, [20], [RNTI]),
                sm.dci_desc(3, 0, 0, 3, [20], [RNTI]), sm.slot_close_desc(4)])
    assert field(record(model, 0)[0], sm.F_ADAPTIVE) == 0
    for index, statuses in ((0, {sm.ERROR}), (2, {sm.LATE}), (3, {sm.ERROR, sm.LATE})):
        for value, mask in model.expects[index].alternatives:
            assert field(value, sm.F_STATUS) in statuses and field(value, sm.F_LIST) == 8
            assert field(mask, sm.F_LIST) == 0xF
    assert field(record(model, 2)[0], sm.F_ADAPTIVE) == 1


def test_candidate_behind_a_full_table_gets_a_decode_of_its_own(rng):
    """The reader stops at the table's 65th candidate, so the first decode may start before the
    slot_close. The identical candidate admitted after its record finds it dispatched."""
    model = fresh()
    payload = rng.integers(0, 2, 20)
    load(model, 0, 0, 3, unit_llrs(encode_dci(payload, RNTI, 108), 1, rng))
    waiting = [sm.dci_desc(2 + position, 1, position, 1, [20], [RNTI + position]) for position in range(63)]
    run(model, [sm.slot_open_desc(3, sm.DEADLINE_NEVER, 0b11), sm.dci_desc(1, 0, 0, 1, [20], [RNTI]),
                *waiting, sm.dci_desc(0x50, 0, 0, 1, [20], [RNTI + 0x100]), sm.slot_close_desc(3)])
    first, copy = (item for item in model.decodes if item.key[:2] == (0, 0))
    assert first.dispatched and first.rntis == [RNTI] and copy.rntis == [RNTI + 0x100]
    assert model.counters["shared"] == 0
    assert field(record(model, 1)[0], sm.F_STATUS) == sm.OK
    assert field(record(model, 65)[0], sm.F_STATUS) == sm.NODCI


# PBCH history

def burst_units(sfn, rng, magnitude=8):
    from dv.model.pbch_combine import scrambled_payload
    payload = scrambled_payload(321, sfn, 0, np.zeros(24, dtype=np.int64))
    return payload, unit_llrs(encode_pbch(payload), 8, rng, magnitude)


def combine(entry, tag, kept_sfn, sfn):
    from dv.model.pbch_combine import difference_word, sfn_bits
    tags, words = [0] * 4, [0] * 4
    tags[entry], words[entry] = tag, difference_word(321, 0, kept_sfn, sfn)
    return dict(mask=1 << entry, tags=tags, words=words, sfn=sfn_bits(sfn))


def history_fields(value):
    return field(value, sm.F_REC_KEEP_ENTRY), field(value, sm.F_REC_KEPT), field(value, sm.F_REC_MASK)


def test_plain_pbch_descriptor_is_unchanged():
    assert sm.pbch_desc(4, 1, 16) == sm.pbch_desc(4, 1, 16, keep=None, mask=0, sfn=None)
    assert sm.pbch_desc(4, 1, 16) >> 32 == (16 << 24 | 1 << 16) >> 32


def test_keep_then_combine_reports_fields_and_valid_bits(rng):
    model = fresh()
    _, kept = burst_units(8 * 5, rng)
    payload, units = burst_units(8 * 5 + 2, rng)
    load(model, 0, 0, 7, kept)
    load(model, 0, 8, 7, units)
    run(model, [sm.slot_open_desc(7, sm.DEADLINE_NEVER, 1), sm.pbch_desc(1, 0, 0, keep=2, keep_tag=9),
                sm.pbch_desc(2, 0, 8, **combine(2, 9, 8 * 5, 8 * 5 + 2)),
                sm.pbch_desc(3, 0, 8, **combine(2, 8, 8 * 5, 8 * 5 + 2)),
                sm.slot_close_desc(7)])
    assert history_fields(record(model, 1)[0]) == (2, 1, 0)
    assert history_fields(record(model, 2)[0]) == (0, 0, 4)
    assert history_fields(record(model, 3)[0]) == (0, 0, 0)
    value = record(model, 2)[0]
    assert [(value >> (112 + k)) & 1 for k in range(32)] == list(payload)
    assert model.hist_valid() == [4]
    assert model.counters["shared"] == 0 and model.counters["decodes"] == 3


def test_keep_in_its_own_mask_is_an_error(rng):
    model = fresh()
    _, units = burst_units(8, rng)
    load(model, 0, 0, 7, units)
    run(model, [sm.slot_open_desc(7, sm.DEADLINE_NEVER, 1), sm.pbch_desc(1, 0, 0, keep=1, mask=2),
                sm.slot_close_desc(7)])
    value = record(model, 1)[0]
    assert field(value, sm.F_STATUS) == sm.ERROR and history_fields(value) == (0, 0, 0)
    assert model.hist_valid() == [0]


def test_sfn_checked_pbch_does_not_share(rng):
    model = fresh()
    _, units = burst_units(8 * 3 + 4, rng)
    load(model, 0, 0, 7, units)
    run(model, [sm.slot_open_desc(7, sm.DEADLINE_NEVER, 1), sm.pbch_desc(1, 0, 0), sm.pbch_desc(2, 0, 0),
                sm.pbch_desc(3, 0, 0, sfn=(1, 0)), sm.pbch_desc(4, 0, 0, sfn=(0, 1)), sm.slot_close_desc(7)])
    assert model.counters["shared"] == 1 and model.counters["decodes"] == 3
    assert [field(record(model, i)[0], sm.F_STATUS) for i in (1, 2, 3, 4)] == [sm.OK, sm.OK, sm.OK, sm.NODCI]


def test_history_candidates_start_in_admission_order_over_both_slots(rng):
    model = fresh()
    _, older = burst_units(8 * 9, rng)
    _, younger = burst_units(8 * 9 + 2, rng)
    load(model, 1, 0, 8, younger)
    run(model, [sm.slot_open_desc(7, sm.DEADLINE_NEVER, 1), sm.pbch_desc(1, 0, 0, keep=0, keep_tag=3),
                sm.slot_close_desc(7),
                sm.slot_open_desc(8, sm.DEADLINE_NEVER, 2), sm.pbch_desc(2, 1, 0),
                sm.pbch_desc(3, 1, 0, **combine(0, 3, 8 * 9, 8 * 9 + 2)), sm.slot_close_desc(8)])
    assert 4 in model.expects and 5 not in model.expects
    load(model, 0, 0, 7, older)
    assert history_fields(record(model, 5)[0]) == (0, 0, 1)


def test_racing_keep_allows_each_history_state(rng):
    model = fresh()
    _, first = burst_units(8 * 11, rng)
    _, second = burst_units(8 * 11 + 2, rng)
    load(model, 0, 0, 7, first)
    run(model, [sm.slot_open_desc(7, sm.DEADLINE_NEVER, 1), sm.pbch_desc(1, 0, 0, keep=1, keep_tag=1),
                sm.slot_close_desc(7)])
    load(model, 1, 0, 8, second)
    for index, value in enumerate([sm.slot_open_desc(8, 3000, 2), sm.pbch_desc(2, 1, 0, keep=1, keep_tag=2),
                                   sm.slot_close_desc(8)], start=3):
        model.write_descriptor(index, value)
    model.publish(6)
    assert model.hist_valid() == [0, 2]
    assert len(model.worlds) == 3
    statuses = {field(value, sm.F_STATUS) for value, _ in model.expects[4].alternatives}
    assert statuses == {sm.OK, sm.LATE}


def test_soft_reset_clears_the_history(rng):
    model = fresh()
    _, units = burst_units(8, rng)
    load(model, 0, 0, 7, units)
    run(model, [sm.slot_open_desc(7, sm.DEADLINE_NEVER, 1), sm.pbch_desc(1, 0, 0, keep=3, keep_tag=1),
                sm.slot_close_desc(7)])
    assert model.hist_valid() == [8]
    model.soft_reset()
    assert model.hist_valid() == [0]
