"""Write the top-level test cases (dv/tests/cases/top/<name>.txt) from the slot model."""

import argparse
import copy
import functools
import pathlib

import numpy as np
import py3gpp

from . import slot_model as sm
from .channel import LLR_LIMIT, qpsk_soft, quantise, llr_from_bits
from .decoder import ListDecoder, clamp_input, decode, decode_batch, decode_mother, recover_fixed
from .fast import NODE_RATE1, NODE_SPC, fast_walk as fast_nodes_walk
from .pbch_combine import (SFN_LIMIT, History, combine_pass, difference_code_word, difference_word, flipped_sum,
                           scrambled_payload, sfn_bits)
from .polar import DCI, PBCH, downlink_code, encode_dci, encode_pbch
from .tables import py3gpp_pbch_payload

ROOT = pathlib.Path(__file__).resolve().parents[2]
OUT_DIR = ROOT / "dv" / "tests" / "cases" / "top"

JOB_BASE = 0x0000_1000
RES_BASE = 0x0004_0000
PAYLOAD_BASE = 0x0008_0000
JOB_SIZE = 256
RES_SIZE = 64

REG_CTRL = 0x004
REG_STATUS = 0x008
REG_IRQ_STATUS = 0x00C
REG_IRQ_ENABLE = 0x010
REG_ERR_CAUSE = 0x014
REG_JOB_BASE_LO = 0x020
REG_JOB_BASE_HI = 0x024
REG_JOB_SIZE = 0x028
REG_JOB_PROD = 0x02C
REG_JOB_CONS = 0x030
REG_RES_BASE_LO = 0x040
REG_RES_BASE_HI = 0x044
REG_RES_SIZE = 0x048
REG_RES_PROD = 0x04C
REG_RES_CONS = 0x050
REG_REGION0 = 0x080
REG_CNT_DECODES = 0x100
REG_CNT_SHARED = 0x104
REG_CNT_LATE = 0x108
REG_CNT_DROPPED = 0x10C
REG_CNT_SECOND = 0x110
REG_HIST_VALID = 0x114
ID_VALUE = 0x5253_4C01

CTRL_ENABLE = 1
CTRL_EARLY_TERM = 2
CTRL_FAST_NODES = 8
CTRL_ADAPTIVE_LIST = 16
ERR_JOB_READ = 1 << 0
ERR_RES_WRITE = 1 << 1
ERR_PAYLOAD_READ = 1 << 2
ERR_STREAM_DROP = (1 << 3, 1 << 4)
ERR_BAD_DESC = 1 << 5
STATUS_JOB_HALTED = 1 << 2
STATUS_RES_HALTED = 1 << 3

NEVER = sm.DEADLINE_NEVER

# Outcomes of a uci job in the case file
UCI_REFUSED = 0
UCI_READ_ERROR = 1
UCI_SENT = 2
NOISY_ESN0_DB = -2.0


def hex_of(value, bits):
    return f"{value:0{bits // 4}x}"


def pack_llrs(llrs):
    value = 0
    for i, llr in enumerate(llrs):
        value |= (int(llr) & 0x3F) << (6 * i)
    return value


class Case:
    """A case file under construction, with the model following every step."""

    def __init__(self, name, seed, early_term=False, deadline_never=NEVER, fast_nodes=True,
                 adaptive_list=False):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.early_term = early_term
        self.fast_nodes = fast_nodes
        self.adaptive_list = adaptive_list
        self.deadline_never = deadline_never
        self.model = sm.SlotModel(early_term=early_term, deadline_never=deadline_never)
        self.head = []
        self.epochs = []
        self.steps = []
        self.next_index = 0
        self.confirmed_cons = 0
        self.job_size = JOB_SIZE
        self.next_port = 0
        self.optional_epoch = False
        self.drops = [0, 0]
        self.notes = []

    # Plain steps

    def step(self, *fields):
        self.steps.append(" ".join(str(field) for field in fields))

    def knob(self, name, value):
        self.step("knob", name, value)

    def write(self, address, data):
        if address == REG_CTRL:
            self.mode_write(bool(data & CTRL_FAST_NODES), bool(data & CTRL_ADAPTIVE_LIST))
        self.step("write", hex_of(address, 12), hex_of(data & 0xFFFFFFFF, 32))

    def ctrl(self, bits):
        """A CTRL write that keeps the case's modes."""
        self.write(REG_CTRL, bits | (CTRL_FAST_NODES if self.fast_nodes else 0)
                   | (CTRL_ADAPTIVE_LIST if self.adaptive_list else 0))

    def set_mode(self, fast_nodes, adaptive_list=None):
        """Enables the ring in the given modes, with the case's early termination."""
        self.fast_nodes = fast_nodes
        if adaptive_list is not None:
            self.adaptive_list = adaptive_list
        self.ctrl(CTRL_ENABLE | (CTRL_EARLY_TERM if self.early_term else 0))

    def mode_write(self, fast_nodes, adaptive_list=False):
        """A slot without mode-valid takes the CTRL modes at its admission, so a change must not race it."""
        model = self.model
        if (fast_nodes, adaptive_list) != (model.fast_nodes, model.adaptive_list):
            unconfirmed = range(self.confirmed_cons, max(model.job_prod, model.job_cons))
            for index in unconfirmed:
                value = model.ring[index]
                if sm.get(value, 0, 4) == sm.DESC_SLOT_OPEN and not sm.get(value, *sm.F_OPEN_MODE_VALID):
                    raise RuntimeError(f"{self.name}: a CTRL mode changes before a slot_open is seen admitted")
        model.set_fast_nodes(fast_nodes)
        model.set_adaptive_list(adaptive_list)

    def read(self, address, value, mask=0xFFFFFFFF):
        self.step("read", hex_of(address, 12), hex_of(value & 0xFFFFFFFF, 32), hex_of(mask, 32))

    def wait(self, cycles):
        self.step("wait", cycles)

    def memory(self, address, line):
        self.model.write_memory(address, line)
        self.step("mem", hex_of(address, 40), hex_of(line, 128))

    def payload_error(self, low, high, decode_error=False):
        """Reads of [low, high) answer SLVERR, or DECERR."""
        self.model.fail_payload_read(low, high)
        self.step("axierr", 2 if decode_error else 0, hex_of(low, 40), hex_of(high, 40))

    def uci_payload(self, address, A):
        payload = self.rng.integers(0, 2, A)
        data = sum(int(bit) << k for k, bit in enumerate(payload))
        for line in range((A + 127) // 128):
            self.memory(address + 16 * line, (data >> (128 * line)) & ((1 << 128) - 1))

    # Configuration

    def setup(self, regions, job_size=JOB_SIZE, res_size=RES_SIZE, irq_enable=0,
              job_base=JOB_BASE, res_base=RES_BASE, enable=True):
        for region, (base, count) in enumerate(regions):
            self.write(REG_REGION0 + 4 * region, base | (count << 16))
            self.model.set_region(region, base, count)
        self.write(REG_JOB_BASE_LO, job_base)
        self.write(REG_JOB_BASE_HI, 0)
        self.write(REG_JOB_SIZE, job_size)
        self.job_size = job_size
        self.model.ring_size = job_size
        self.write(REG_RES_BASE_LO, res_base)
        self.write(REG_RES_BASE_HI, 0)
        self.write(REG_RES_SIZE, res_size)
        self.write(REG_IRQ_ENABLE, irq_enable)
        if enable:
            self.ctrl(CTRL_ENABLE | (CTRL_EARLY_TERM if self.early_term else 0))

    # Demodulator packets

    def packet(self, region, unit, tag, llrs, beats=sm.UNIT_BEATS, port=None):
        if port is None:
            port = self.next_port
            self.next_port ^= 1
        llrs = np.asarray(llrs, dtype=np.int64)
        user = sm.demod_user(region, unit, tag)
        stored = self.model.packet(user, llrs, beats)
        if not stored:
            self.drops[port] += 1
        self.step("pkt", port, hex_of(user, 20), beats, hex_of(pack_llrs(llrs), 648))
        return stored

    def units(self, region, first_unit, tag, unit_llrs):
        return [self.packet(region, first_unit + i, tag, llrs) for i, llrs in enumerate(unit_llrs)]

    # Job ring

    def entry(self, index):
        return index % self.job_size

    def ring(self, *descriptors):
        """Writes descriptors after the last one and returns their counts since the epoch began.

        The count is the model's index and the testbench's key; the ring
        entry is the count modulo the ring size.
        """
        indices = []
        for value in descriptors:
            index = self.next_index
            if index - self.job_size >= self.confirmed_cons:
                raise RuntimeError(f"{self.name}: descriptor {index} would overwrite one not yet admitted")
            self.model.write_descriptor(index, value)
            self.step("desc", self.entry(index), hex_of(value, 256))
            indices.append(index)
            self.next_index += 1
        return indices

    def publish(self, wait_admission=True):
        if self.next_index - self.confirmed_cons >= self.job_size:
            raise RuntimeError(f"{self.name}: more descriptors published than the ring holds")
        self.step("waitpkt")
        self.model.publish(self.next_index)
        self.step("prod", self.entry(self.next_index))
        if wait_admission:
            self.step("waitcons", self.entry(self.model.job_cons))
            self.confirmed_cons = self.model.job_cons

    def wait_record(self, index, limit=0):
        if index not in self.model.expects:
            raise RuntimeError(f"{self.name}: the model gives no record for ring index {index}")
        self.step("waitrec", index, limit)
        self.confirmed_cons = max(self.confirmed_cons, index + 1)

    # Epochs end at resets and at the end of the file

    def close_epoch(self, optional=False):
        expects = self.model.expects
        lines = []
        for index in sorted(expects):
            expect = expects[index]
            if len(expect.alternatives) > 8:
                raise RuntimeError(f"{self.name}: ring index {index} has more than 8 allowed records")
            lines.append(f"expect {index} {int(optional or expect.optional)} {expect.uplink_beats} "
                         f"{len(expect.alternatives)}")
            for value, mask in expect.alternatives:
                lines.append(f"  {hex_of(value, 256)} {hex_of(mask, 256)}")
            if expect.kind == sm.REC_SLOT_DONE:
                lines.append(f"member {index} {len(expect.members)} "
                             + " ".join(str(m) for m in expect.members))
        for job in self.model.uci_jobs:
            bits = expects[job.index].uplink_bits
            outcome = UCI_REFUSED if job.bad else UCI_READ_ERROR if job.read_error else UCI_SENT
            value = sum(int(bit) << j for j, bit in enumerate(bits)) if bits is not None else 0
            lines.append(f"uci {job.index} {job.A} {job.E} {outcome} {value:x}")
        self.epochs.append(lines + self.steps)
        self.steps = []

    def finish(self, idle=True):
        self.step("done")
        if idle:
            # Every admitted job has finished, so no entry or slot is in use
            self.read(REG_JOB_CONS, self.entry(self.model.job_cons))
            self.read(REG_STATUS, 0, 0x0003_7F00)
        self.close_epoch()

    def soft_reset(self, mid_traffic=True, held=0):
        if held:
            self.step("softresetheld", held)
        else:
            self.step("softreset")
        self.close_epoch(optional=mid_traffic)
        self.model.soft_reset()
        self.next_index = 0
        self.confirmed_cons = 0
        self.drops = [0, 0]

    def hard_reset(self, cycles=4, at_response=0):
        """With at_response, the reset starts at the edge of that record write response."""
        if at_response:
            self.step("hardresetrecord", at_response, cycles)
        else:
            self.step("hardreset", cycles)
        self.close_epoch(optional=True)
        memory, payload_errors = self.model.memory, self.model.payload_errors
        self.model = sm.SlotModel(early_term=self.early_term, deadline_never=self.deadline_never)
        self.model.memory, self.model.payload_errors = memory, payload_errors
        self.next_index = 0
        self.confirmed_cons = 0
        self.drops = [0, 0]

    def hist_valid(self):
        """HIST_VALID against every value the model allows now."""
        values = self.model.hist_valid()
        if len(values) == 1:
            self.read(REG_HIST_VALID, values[0], 0xF)
        else:
            self.step("readany", hex_of(REG_HIST_VALID, 12), hex_of(0xF, 32), len(values),
                      " ".join(hex_of(value, 32) for value in values))

    def check_counters(self):
        counters = self.model.counters
        self.read(REG_CNT_DECODES, counters["decodes"])
        self.read(REG_CNT_SHARED, counters["shared"])
        self.read(REG_CNT_LATE, counters["late"])
        self.read(REG_CNT_DROPPED, counters["dropped"])
        # Only adaptive cases read the second-pass counter, so older cases stay as they were
        if any(slot.adaptive_list for slot in self.model.slots):
            self.read(REG_CNT_SECOND, counters["second"])
        drop_bits = sum(bit for bit, count in zip(ERR_STREAM_DROP, self.drops) if count)
        self.read(REG_ERR_CAUSE, drop_bits, ERR_STREAM_DROP[0] | ERR_STREAM_DROP[1])

    def text(self):
        lines = [f"# generated by dv/model/gen_top_cases.py from the slot model, do not edit ({self.name})"]
        lines += self.head
        for epoch in self.epochs:
            lines += epoch
        return "\n".join(lines) + "\n"

    # Stimulus

    def coded_units(self, bits, al, noise=None, signal=True, magnitude=None):
        """LLRs of coded bits spread over al units; noise is Es/N0 in dB or None."""
        total = al * sm.UNIT_LLRS
        if noise is None:
            if magnitude is None:
                magnitude = self.rng.integers(4, 32, len(bits))
            coded = llr_from_bits(bits, magnitude)
        else:
            coded = quantise(qpsk_soft(bits, noise, self.rng, signal=signal))
        llrs = self.rng.integers(-31, 32, total)
        llrs[:len(coded)] = coded
        return llrs.reshape(al, sm.UNIT_LLRS)

    def dci_units(self, A, rnti, al, E=0, noise=None, signal=True):
        payload = self.rng.integers(0, 2, A)
        E = E or sm.UNIT_LLRS * al
        return payload, self.coded_units(encode_dci(payload, rnti, E), al, noise, signal)

    def noise_units(self, al, esn0_db=NOISY_ESN0_DB):
        bits = self.rng.integers(0, 2, al * sm.UNIT_LLRS)
        return self.coded_units(bits, al, esn0_db, signal=False)

    def pbch_units(self, noise=None):
        payload = self.rng.integers(0, 2, sm.PBCH_A)
        return payload, self.coded_units(encode_pbch(payload), sm.PBCH_UNITS, noise)

    def rnti(self):
        return int(self.rng.integers(0x0001, 0xFFF0))


class Allocator:
    """Hands out non-overlapping units of regions, first fit."""

    def __init__(self, counts):
        self.free = dict(counts)
        self.next = {region: 0 for region in counts}

    def take(self, size, regions=None):
        for region in regions or sorted(self.free):
            if self.free[region] >= size:
                unit = self.next[region]
                self.next[region] += size
                self.free[region] -= size
                return region, unit
        raise RuntimeError(f"no room for {size} units")


def slot48_mix(rng):
    """(AL, A) for the 48-candidate slot, largest first, half of each level at 39 and half at 57."""
    mix = []
    for al, count in ((16, 2), (8, 6), (4, 8), (2, 16), (1, 16)):
        sizes = [39] * (count // 2) + [57] * (count // 2)
        rng.shuffle(sizes)
        mix += [(al, A) for A in sizes]
    return mix


# Cases

def dci_levels(name="dci_levels", seed=1, uci=((), ()), fast_nodes=True, adaptive_list=False):
    """uci gives each slot's (A, E) jobs, placed one after each level's candidates."""
    case = Case(name, seed, fast_nodes=fast_nodes, adaptive_list=adaptive_list)
    regions = [(0, 128), (128, 64), (192, 16)]
    case.setup(regions)
    if any(uci):
        case.knob("uplink_ready", 0)
    addresses = iter(payload_addresses(sum(len(jobs) for jobs in uci)))
    uci_tag = 0x80
    indices = []
    for (number, noise), slot_jobs in zip(((101, None), (102, NOISY_ESN0_DB)), uci):
        tag = number & 0xFF
        slot_jobs = list(slot_jobs)
        allocator = Allocator({0: 128})
        descriptors = [sm.slot_open_desc(number, NEVER, 0b111)]
        packets = []
        for al in sm.LEVELS:
            for A in (39, 57, 140):
                if A + 24 > sm.UNIT_LLRS * al:
                    continue
                rnti = case.rnti()
                _, units = case.dci_units(A, rnti, al, noise=noise)
                region, unit = allocator.take(al)
                descriptors.append(sm.dci_desc(len(descriptors), region, unit, al, [A], [rnti]))
                packets.append((region, unit, units))
            if slot_jobs:
                descriptors += uci_jobs(case, [slot_jobs.pop(0)], uci_tag, [next(addresses)])
                uci_tag += 1
        # Linked repetition pair: both copies weak, their sum decodes
        rnti = case.rnti()
        payload = case.rng.integers(0, 2, 57)
        bits = encode_dci(payload, rnti, 432)
        own = case.coded_units(bits, 4, noise=-4.0 if noise is None else noise - 3.0)
        partner = case.coded_units(bits, 4, noise=-4.0 if noise is None else noise - 3.0)
        region, unit = allocator.take(4)
        descriptors.append(sm.dci_desc(len(descriptors), region, unit, 4, [57], [rnti], link=(1, 8)))
        packets += [(region, unit, own), (1, 8, partner)]
        # PBCH from its own region
        _, units = case.pbch_units(noise)
        descriptors.append(sm.pbch_desc(len(descriptors), 2, 4))
        packets.append((2, 4, units))
        descriptors.append(sm.slot_close_desc(number))
        indices.append((tag, packets, case.ring(*descriptors)))

    # The second slot holds the same regions, so it opens after the first is done
    first_tag, first_packets, first = indices[0]
    for region, unit, units in first_packets:
        case.units(region, unit, first_tag, units)
    case.publish(wait_admission=False)
    case.wait_record(first[-1])
    # The first slot resolves with its packets stalled, and the rest of the case sees a random TREADY
    if any(uci):
        case.knob("uplink_ready", 60)
    case.wait(16)
    second_tag, second_packets, second = indices[1]
    for region, unit, units in second_packets:
        case.units(region, unit, second_tag, units)
    case.step("waitpkt")
    case.wait_record(second[-1])
    case.check_counters()
    case.finish()
    return case


def dedup_rnti():
    case = Case("dedup_rnti", 2)
    case.setup([(0, 64)])
    number = 200
    tag = number & 0xFF
    allocator = Allocator({0: 64})
    descriptors = [sm.slot_open_desc(number, NEVER, 1)]

    # Two sizes and four RNTIs, a second candidate inside the set, a third past four
    rntis = [0x4601, 0x4602, 0x4603, 0x4604]
    _, units = case.dci_units(57, 0x4603, 4)
    region, unit = allocator.take(4)
    case.units(region, unit, tag, units)
    descriptors.append(sm.dci_desc(1, region, unit, 4, [39, 57], rntis))
    descriptors.append(sm.dci_desc(2, region, unit, 4, [39, 57], [0x4602]))
    descriptors.append(sm.dci_desc(3, region, unit, 4, [39, 57], [0x5000]))

    # The same CCEs under 0xFFFF and 0xFFFE, and two C-RNTIs differing in bit 0
    for first_rnti, second_rnti, A, al in ((0xFFFF, 0xFFFE, 39, 2), (0x4601, 0x4600, 57, 2),
                                          (0xFFFE, 0xFFFF, 57, 4)):
        for noise in (None, 1.0):
            _, units = case.dci_units(A, first_rnti, al, noise=noise)
            region, unit = allocator.take(al)
            case.units(region, unit, tag, units)
            descriptors.append(sm.dci_desc(4, region, unit, al, [A], [first_rnti]))
            descriptors.append(sm.dci_desc(5, region, unit, al, [A], [second_rnti]))

    # Second size passes, listed after a failing first size
    _, units = case.dci_units(39, 0x1234, 8)
    region, unit = allocator.take(8)
    case.units(region, unit, tag, units)
    descriptors.append(sm.dci_desc(6, region, unit, 8, [57, 39], [0x1234]))

    # Same key but a different E does not share
    _, units = case.dci_units(39, 0x2222, 2, E=180)
    region, unit = allocator.take(2)
    case.units(region, unit, tag, units)
    descriptors.append(sm.dci_desc(7, region, unit, 2, [39], [0x2222], E=180))
    descriptors.append(sm.dci_desc(8, region, unit, 2, [39], [0x2223]))

    descriptors.append(sm.slot_close_desc(number))
    indices = case.ring(*descriptors)
    case.publish()
    case.wait_record(indices[-1])
    case.check_counters()
    case.finish()
    for candidate in case.model.candidates:
        case.notes.append(f"ring {candidate.ring_index}: {sm.STATUS_NAMES[candidate.record[0]]}")
    return case


def region_reuse():
    case = Case("region_reuse", 3)
    case.setup([(0, 16), (16, 16)])
    slots = {}
    for name, number, region in (("A", 40, 0), ("B", 41, 1), ("C", 42, 0), ("D", 43, 1)):
        small = case.dci_units(39, 0x4601, 4)[1]
        large = case.dci_units(57, 0x4602, 8)[1]
        slots[name] = {"number": number, "tag": number, "region": region, "units": np.concatenate([small, large])}

    def descriptors(name, close=True):
        slot = slots[name]
        items = [sm.dci_desc(1, slot["region"], 0, 4, [39], [0x4601]),
                 sm.dci_desc(2, slot["region"], 4, 8, [57], [0x4602])]
        return items + ([sm.slot_close_desc(slot["number"])] if close else [])

    def send(name, first, count, tag=None):
        slot = slots[name]
        case.units(slot["region"], first, slot["tag"] if tag is None else tag,
                   slot["units"][first:first + count])

    # Short, long and out-of-range packets are dropped, a whole one is kept
    filler = case.rng.integers(-31, 32, (4, sm.UNIT_LLRS))
    case.packet(0, 12, 40, filler[0], beats=8)
    case.packet(0, 13, 40, filler[1], beats=10)
    case.packet(0, 16, 40, filler[2])
    case.packet(0, 12, 40, filler[3])

    # Slot A open with its data, B's data early into a free region
    send("A", 0, 12)
    send("B", 0, 12)
    case.ring(sm.slot_open_desc(40, NEVER, 1), *descriptors("A", close=False))
    case.publish()

    # C's data while A holds region 0 is dropped
    send("C", 0, 4)
    close_a = case.ring(sm.slot_close_desc(40))[0]
    case.publish()
    case.wait_record(close_a)
    case.wait(16)

    # Region 0 is free: C's early data is kept, A's late data only where C has none
    send("C", 0, 4)
    send("A", 0, 4)
    send("A", 4, 8)
    case.ring(sm.slot_open_desc(41, NEVER, 2), *descriptors("B", close=False))
    case.publish()

    # D's data while B holds region 1 is dropped
    send("D", 0, 4)
    close_b = case.ring(sm.slot_close_desc(41))[0]
    case.ring(sm.slot_open_desc(42, NEVER, 1), *descriptors("C", close=False))
    case.publish()

    # C has claimed region 0 and dropped A's units, so C's own data now lands
    send("C", 4, 8)
    send("A", 0, 2)
    case.wait_record(close_b)
    case.wait(16)
    # The same unit on both ports at once: one copy is kept
    for port in (0, 1):
        case.packet(1, 0, 43, slots["D"]["units"][0], port=port)
    send("D", 1, 11)
    close_c = case.ring(sm.slot_close_desc(42))[0]
    case.ring(sm.slot_open_desc(43, NEVER, 2), *descriptors("D"))
    case.publish()
    case.wait_record(close_c)
    case.wait_record(case.next_index - 1)
    case.check_counters()
    case.finish()
    return case


def bad_descriptors():
    case = Case("bad_descriptors", 4)
    case.setup([(0, 32), (32, 32), (64, 16)])
    number = 77
    allocator = Allocator({0: 28, 1: 32})
    descriptors = [sm.dci_desc(1, 0, 0, 1, [39], [1]), sm.slot_close_desc(5), 0x7 | (9 << 8),
                   sm.slot_open_desc(number, NEVER, 0b011)]
    bad = [
        sm.dci_desc(10, 0, 0, 1, [100], [0x4601]),
        sm.dci_desc(11, 0, 0, 2, [39], [0x4601], E=300),
        sm.dci_desc(12, 0, 0, 2, [80], [0x4601], E=100),
        sm.dci_desc(13, 0, 0, 3, [39], [0x4601]),
        sm.dci_desc(14, 0, 30, 4, [39], [0x4601]),
        sm.dci_desc(15, 2, 0, 1, [39], [0x4601]),
        sm.dci_desc(16, 0, 0, 4, [39], [0x4601], link=(2, 0)),
        sm.dci_desc(17, 0, 0, 1, [39], [0x4601], rnti_count=0),
        sm.dci_desc(18, 0, 0, 1, [39], [0x4601, 2, 3, 4], rnti_count=5),
        sm.dci_desc(19, 0, 0, 1, [0], [0x4601]),
        sm.dci_desc(20, 0, 0, 2, [141], [0x4601]),
        sm.dci_desc(21, 0, 0, 2, [39, 141], [0x4601]),
        sm.pbch_desc(22, 1, 28),
        sm.uci_desc(23, 5, 180, PAYLOAD_BASE),
        sm.uci_desc(24, 19, 180, PAYLOAD_BASE + 8),
        sm.uci_desc(25, 19, 20, PAYLOAD_BASE),
    ]
    for position, item in enumerate(bad):
        descriptors.append(item)
        rnti = case.rnti()
        al = (1, 2, 4)[position % 3]
        _, units = case.dci_units(39, rnti, al)
        region, unit = allocator.take(al)
        case.units(region, unit, number & 0xFF, units)
        descriptors.append(sm.dci_desc(100 + position, region, unit, al, [39], [rnti]))
    descriptors.append(sm.slot_close_desc(number))
    indices = case.ring(*descriptors)
    case.publish()
    case.wait_record(indices[-1])
    case.read(REG_ERR_CAUSE, ERR_BAD_DESC, ERR_BAD_DESC)
    case.finish()
    return case


def deadline_slot(case, number, region, deadline_value, mix, calibrated=None):
    """One slot of (AL, A) candidates in a 64-unit region, with its data sent first."""
    tag = number & 0xFF
    allocator = Allocator({region: 64})
    descriptors = [sm.slot_open_desc(number, deadline_value, 1 << region)]
    for al, A in mix:
        rnti = case.rnti()
        _, units = case.dci_units(A, rnti, al)
        reg, unit = allocator.take(al)
        case.units(reg, unit, tag, units)
        descriptors.append(sm.dci_desc(len(descriptors), reg, unit, al, [A], [rnti]))
    descriptors.append(sm.slot_close_desc(number))
    indices = case.ring(*descriptors)
    if calibrated is not None:
        # The deadline is set by the testbench from the calibration slot
        case.steps = [line for line in case.steps if not line.startswith(f"desc {indices[0]} ")]
        case.step("descd", case.entry(indices[0]), calibrated, hex_of(descriptors[0], 256))
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])
    case.wait(16)
    return indices


def deadline():
    case = Case("deadline", 5)
    case.setup([(0, 64), (64, 64)])
    case.knob("step_limit", 400000)

    def slot(number, region, deadline_value, mix, calibrated=None):
        return deadline_slot(case, number, region, deadline_value, mix, calibrated)

    # Expiry before anything can finish
    slot(300, 0, 8, [(4, 57), (8, 57), (2, 39)])
    # Expiry among two decodes in the engine and more waiting in gather
    slot(301, 1, 2500, [(16, 140), (16, 140), (8, 57), (8, 57), (4, 39), (2, 39)])
    # Calibrate on the level-16 record, then sweep the deadline coarsely
    # through gather and decoding and cycle by cycle across its outcome
    mix = [(2, 39), (4, 57), (16, 140)]
    calibration = slot(302, 0, NEVER, mix)
    case.step("calib", calibration[-2])
    number = 303
    for offset in list(range(-1500, -60, 120)) + list(range(-60, 4)):
        slot(number, number % 2, 5000, mix, calibrated=offset)
        number += 1
    case.step("cntlate")
    case.finish()
    return case


def uplink_stall():
    case = Case("uplink_stall", 6)
    case.setup([(0, 64)])
    case.knob("uplink_ready", 0)
    number = 400
    allocator = Allocator({0: 64})
    descriptors = [sm.slot_open_desc(number, NEVER, 1)]
    jobs = [(19, 180), (40, 300), (12, 64), (100, 500), (19, 180), (30, 96)]
    for position in range(8):
        al = (1, 2, 4, 8)[position % 4]
        rnti = case.rnti()
        _, units = case.dci_units(39, rnti, al)
        region, unit = allocator.take(al)
        case.units(region, unit, number & 0xFF, units)
        descriptors.append(sm.dci_desc(position, region, unit, al, [39], [rnti]))
        if position < len(jobs):
            A, E = jobs[position]
            address = PAYLOAD_BASE + 256 * position
            case.uci_payload(address, A)
            descriptors.append(sm.uci_desc(50 + position, A, E, address))
    descriptors.append(sm.slot_close_desc(number))
    indices = case.ring(*descriptors)
    case.publish(wait_admission=False)
    # The slot must resolve with the uplink stalled throughout
    case.wait_record(indices[-1], limit=40000)
    case.knob("uplink_ready", 60)
    case.finish()
    return case


def two_slots_full():
    case = Case("two_slots_full", 7)
    regions = [(42 * r, 42) for r in range(8)]
    case.setup(regions)
    case.knob("stall_limit", 16)
    case.knob("step_limit", 400000)
    loads = []
    for number, first_region in ((70, 0), (71, 4)):
        tag = number & 0xFF
        allocator = Allocator({first_region + r: 42 for r in range(4)})
        mix = slot48_mix(case.rng)
        mix.insert(8, ("pbch", 32))
        descriptors = [sm.slot_open_desc(number, NEVER, 0xF << first_region)]
        packets = []
        for al, A in mix:
            if al == "pbch":
                _, units = case.pbch_units()
                region, unit = allocator.take(8)
                descriptors.append(sm.pbch_desc(len(descriptors), region, unit))
            else:
                rnti = case.rnti()
                _, units = case.dci_units(A, rnti, al)
                region, unit = allocator.take(al)
                descriptors.append(sm.dci_desc(len(descriptors) & 0xFF, region, unit, al, [A], [rnti]))
            packets.append((region, unit, units))
        descriptors.append(sm.slot_close_desc(number))
        loads.append((tag, packets, descriptors))

    # Slot 70's data first, then both slots, then slot 71's data while 70 decodes
    tag, packets, descriptors = loads[0]
    for region, unit, units in packets:
        case.units(region, unit, tag, units)
    first = case.ring(*descriptors)
    second = case.ring(*loads[1][2])
    case.publish(wait_admission=False)
    tag, packets, _ = loads[1]
    for region, unit, units in packets:
        case.units(region, unit, tag, units)
    case.step("waitpkt")
    case.wait_record(first[-1])
    case.wait_record(second[-1])
    case.step("resolve", second[-1], 2)
    case.check_counters()
    case.finish()
    return case


def traffic_slot(case, number, region_count=64, candidates=10, publish=True, uci=0, uci_size=(19, 180)):
    """One slot of mixed candidates in region 0, its data sent first."""
    tag = number & 0xFF
    allocator = Allocator({0: region_count})
    descriptors = [sm.slot_open_desc(number, NEVER, 1)]
    for position in range(candidates):
        al = (1, 2, 4, 8, 2)[position % 5]
        A = (39, 57)[position % 2]
        rnti = case.rnti()
        noise = None if position % 3 else NOISY_ESN0_DB + 1.0
        _, units = case.dci_units(A, rnti, al, noise=noise)
        region, unit = allocator.take(al)
        case.units(region, unit, tag, units)
        descriptors.append(sm.dci_desc(position, region, unit, al, [A], [rnti]))
        if position < uci:
            descriptors.append(sm.uci_desc(60 + position, *uci_size, PAYLOAD_BASE + 256 * position))
    descriptors.append(sm.slot_close_desc(number))
    # A small job ring takes the slot in pieces and wraps
    chunk = case.job_size // 2
    indices = []
    for start in range(0, len(descriptors), chunk):
        indices += case.ring(*descriptors[start:start + chunk])
        if publish:
            case.publish(wait_admission=start + chunk < len(descriptors))
    return indices


def hard_reset():
    case = Case("hard_reset", 8)
    case.setup([(0, 64)])
    traffic_slot(case, 500, candidates=12)
    case.wait(300)
    case.hard_reset(4)
    # First access in the cycle after reset ends
    case.read(0x000, ID_VALUE)
    case.read(REG_CTRL, CTRL_FAST_NODES)
    for address in (REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERR_CAUSE, REG_JOB_BASE_LO,
                    REG_JOB_SIZE, REG_JOB_PROD, REG_JOB_CONS, REG_RES_PROD, REG_RES_CONS,
                    REG_REGION0, REG_CNT_DECODES, REG_CNT_DROPPED, REG_CNT_SECOND,
                    REG_HIST_VALID):
        case.read(address, 0)
    case.read(REG_STATUS, 0, 0x0003_7F0F)

    # Register rules: unmapped addresses, read-only fields, locked
    # configuration and out-of-range indices
    for address in (0x018, 0x034, 0x0A0, 0x0FC, 0x118, 0xFFC):
        case.step("readerr", hex_of(address, 12))
        case.step("writeerr", hex_of(address, 12), hex_of(0xFFFF_FFFF, 32))
    case.write(0x000, 0)
    case.read(0x000, ID_VALUE)
    case.write(REG_HIST_VALID, 0xF)
    case.read(REG_HIST_VALID, 0)
    case.setup([(0, 64)])
    case.write(REG_REGION0, 5 | (9 << 16))
    case.read(REG_REGION0, 64 << 16)
    case.write(REG_JOB_PROD, JOB_SIZE)
    case.read(REG_JOB_PROD, 0)
    case.write(REG_JOB_CONS, 7)
    case.read(REG_JOB_CONS, 0)
    indices = traffic_slot(case, 501, candidates=8)
    case.wait_record(indices[-1])
    case.finish()
    return case


def soft_reset():
    case = Case("soft_reset", 9, early_term=True)
    case.setup([(0, 64)], irq_enable=0xF)
    # Long uplink jobs through a slow sink, so the reset meets a packet
    case.knob("uplink_ready", 20)
    for position in range(4):
        case.uci_payload(PAYLOAD_BASE + 256 * position, 100)
    traffic_slot(case, 600, candidates=12, uci=4, uci_size=(100, 4000))
    case.wait(1500)
    case.soft_reset()
    # Configuration stays, job state and counters go
    case.read(REG_CTRL, CTRL_ENABLE | CTRL_EARLY_TERM | (CTRL_FAST_NODES if case.fast_nodes else 0))
    case.read(REG_IRQ_ENABLE, 0xF)
    case.read(REG_JOB_BASE_LO, JOB_BASE)
    case.read(REG_JOB_SIZE, JOB_SIZE)
    case.read(REG_RES_SIZE, RES_SIZE)
    case.read(REG_REGION0, 64 << 16)
    for address in (REG_IRQ_STATUS, REG_ERR_CAUSE, REG_JOB_PROD, REG_JOB_CONS, REG_RES_PROD,
                    REG_RES_CONS, REG_CNT_DECODES, REG_CNT_SHARED, REG_CNT_LATE, REG_CNT_DROPPED):
        case.read(address, 0)
    case.read(REG_STATUS, 0, 0x0003_7F0E)
    indices = traffic_slot(case, 601, candidates=8, uci=2, uci_size=(100, 4000))
    case.wait_record(indices[-1])
    case.step("irq", hex_of(0x3, 32))
    case.finish()
    return case


def backpressure():
    case = Case("backpressure", 11)
    case.setup([(0, 128)], job_size=16, irq_enable=0x3)
    for name, value in (("axi_ready", 30), ("axi_latency", 40), ("axi_gap", 30), ("demod_gap", 50),
                        ("uplink_ready", 30), ("consume_period", 200), ("step_limit", 600000)):
        case.knob(name, value)
    for position in range(3):
        case.uci_payload(PAYLOAD_BASE + 256 * position, 19)
    indices = traffic_slot(case, 700, region_count=128, candidates=24, uci=3)
    case.wait_record(indices[-1])
    case.step("irq", hex_of(0x3, 32))
    case.check_counters()
    case.finish()
    return case


def axi_errors():
    case = Case("axi_errors", 12)
    case.setup([(0, 64)])

    # A failed job read halts the ring before the failed descriptors
    number = 800
    rnti = case.rnti()
    _, units = case.dci_units(39, rnti, 2)
    case.units(0, 0, number & 0xFF, units)
    first = case.ring(sm.slot_open_desc(number, NEVER, 1), sm.dci_desc(1, 0, 0, 2, [39], [rnti]))
    case.publish()
    failed = case.next_index
    case.head.append(f"axierr 0 {hex_of(JOB_BASE + 32 * failed, 40)} {hex_of(JOB_BASE + 32 * failed + 32, 40)}")
    case.model.fail_job_read(failed)
    case.ring(sm.dci_desc(2, 0, 2, 1, [39], [rnti]), sm.slot_close_desc(number))
    case.publish(wait_admission=False)
    case.wait_record(first[-1])
    case.read(REG_STATUS, STATUS_JOB_HALTED, STATUS_JOB_HALTED)
    case.read(REG_JOB_CONS, failed)
    case.read(REG_ERR_CAUSE, ERR_JOB_READ, ERR_JOB_READ)
    case.step("norecords", 2000)
    case.soft_reset(mid_traffic=False)

    # Both rings move away from the failing job ring address
    case.ctrl(0)
    case.setup([(0, 64)], job_base=JOB_BASE + 0x2000)

    # A failed record write halts the result ring at that entry
    failed_entry = 2
    address = RES_BASE + 32 * failed_entry
    case.head.append(f"axierr 1 {hex_of(address, 40)} {hex_of(address + 32, 40)}")
    traffic_slot(case, 801, candidates=8)
    case.wait(6000)
    case.read(REG_STATUS, STATUS_RES_HALTED, STATUS_RES_HALTED)
    case.read(REG_RES_PROD, failed_entry)
    case.read(REG_ERR_CAUSE, ERR_RES_WRITE, ERR_RES_WRITE)
    case.step("norecords", 2000)
    case.soft_reset()

    # Move the result ring away from the failing address and run clean
    case.ctrl(0)
    case.setup([(0, 64)], job_base=JOB_BASE + 0x2000, res_base=RES_BASE + 0x1_0000)
    indices = traffic_slot(case, 802, candidates=6)
    case.wait_record(indices[-1])
    case.finish()
    return case


def result_full():
    # Every decode here is done long before the deadline of 8,000 cycles, so
    # records that wait in a full ring must still not turn late.
    case = Case("result_full", 13, deadline_never=8000)
    case.setup([(0, 64)], res_size=4)
    case.step("consumer", 0)
    tag = 0x90
    allocator = Allocator({0: 64})
    descriptors = [sm.slot_open_desc(0x390, 8000, 1)]
    for position in range(8):
        rnti = case.rnti()
        _, units = case.dci_units(39, rnti, 1 + position % 2)
        region, unit = allocator.take(1 + position % 2)
        case.units(region, unit, tag, units)
        descriptors.append(sm.dci_desc(position, region, unit, 1 + position % 2, [39], [rnti]))
    descriptors.append(sm.slot_close_desc(0x390))
    case.ring(*descriptors)
    case.publish(wait_admission=False)
    case.wait(20000)
    case.step("reccount", 3)
    case.read(REG_RES_PROD, 3)
    case.read(REG_STATUS, 0, STATUS_RES_HALTED)
    case.step("consumer", 1)
    case.finish()
    return case


# Measurement groups of the testbench
GROUP_FAST = 0
GROUP_STANDARD = 1
GROUP_SLOT48 = 0
GROUP_SLOT48_ET = 1
GROUP_STANDARD_REPEAT = 2


def modes_of(fast_nodes, adaptive_list=False):
    """(fast nodes, adaptive list) of each run of a target case, the mode under test first.

    A fast-mode target case runs its slot again with the mode cleared, and an
    adaptive fast one again in fast mode alone, for the comparison.
    """
    if adaptive_list:
        return ((True, True), (True, False)) if fast_nodes else ((False, True),)
    return ((True, False), (False, False)) if fast_nodes else ((False, False),)


def mode_suffix(fast_nodes, adaptive_list=False):
    return ("_adaptive" if adaptive_list else "") + ("" if fast_nodes else "_standard")


def mode_label(fast_nodes, adaptive_list=False):
    return ("adaptive-" if adaptive_list else "") + ("fast" if fast_nodes else "standard")


def level16(fast_nodes=True, adaptive_list=False):
    case = Case("level16" + mode_suffix(fast_nodes, adaptive_list), 14, fast_nodes=fast_nodes,
                adaptive_list=adaptive_list)
    case.setup([(0, 16)])
    rnti = case.rnti()
    _, units = case.dci_units(140, rnti, 16)
    modes = modes_of(fast_nodes, adaptive_list)
    for repeat, (number, mode) in enumerate(zip((0x1010, 0x1011), modes)):
        if mode != (case.fast_nodes, case.adaptive_list):
            case.set_mode(*mode)
        case.units(0, 0, number & 0xFF, units)
        indices = case.ring(sm.slot_open_desc(number, NEVER, 1), sm.dci_desc(1, 0, 0, 16, [140], [rnti]),
                            sm.slot_close_desc(number))
        case.publish(wait_admission=False)
        case.wait_record(indices[1])
        if repeat == 0:
            case.step("level16", indices[1], 1500)
        case.step("measure", indices[1], GROUP_FAST if repeat == 0 and fast_nodes else GROUP_STANDARD)
        case.wait_record(indices[-1])
    if len(modes) > 1:
        case.step("faster", GROUP_FAST, GROUP_STANDARD,
                  f"level16-record-cycles-{mode_label(*modes[0])}-against-{mode_label(*modes[1])}")
    case.finish()
    return case


def slot48(seeds=1, early_term=False, noisy=0, fast_nodes=True, adaptive_list=False):
    name = ("slot48_et" if early_term else "slot48") + mode_suffix(fast_nodes, adaptive_list)
    case = Case(name, 15 + int(early_term), early_term=early_term, fast_nodes=fast_nodes,
                adaptive_list=adaptive_list)
    case.setup([(0, 168)])
    case.knob("step_limit", 400000)
    group = GROUP_SLOT48_ET if early_term else GROUP_SLOT48
    for seed in range(seeds):
        allocator = Allocator({0: 168})
        mix = slot48_mix(case.rng)
        noise_only = set(case.rng.choice(len(mix), noisy, replace=False).tolist()) if noisy else set()
        body, packets = [], []
        for position, (al, A) in enumerate(mix):
            rnti = case.rnti()
            if position in noise_only:
                units = case.noise_units(al)
            else:
                _, units = case.dci_units(A, rnti, al)
            region, unit = allocator.take(al)
            packets.append((region, unit, units))
            body.append(sm.dci_desc(position, region, unit, al, [A], [rnti]))

        # The same slot in each mode, the second under its own slot number
        modes = modes_of(fast_nodes, adaptive_list)
        for repeat, mode in enumerate(modes):
            if mode != (case.fast_nodes, case.adaptive_list):
                case.set_mode(*mode)
            number = 0x4800 + 0x80 * repeat + seed
            for region, unit, units in packets:
                case.units(region, unit, number & 0xFF, units)
            indices = case.ring(sm.slot_open_desc(number, NEVER, 1), *body, sm.slot_close_desc(number))
            case.publish(wait_admission=False)
            case.wait_record(indices[-1])
            case.step("resolve", indices[-1], group + GROUP_STANDARD_REPEAT * repeat)
            case.wait(16)
    if early_term:
        case.step("target", group, 12000, "slot48-early-termination-mean")
    else:
        case.step("target", group, 24000, "slot48-last-LLR-to-slot_done")
    label = "slot48-early-termination-mean" if early_term else "slot48-last-LLR-to-slot_done"
    if adaptive_list and early_term and fast_nodes:
        # Every noise decode takes both passes here, so the fast mode alone is
        # measured beside it but need not be slower
        case.step("target", group + GROUP_STANDARD_REPEAT, 12000, f"{label}-fast")
    elif len(modes) > 1:
        case.step("faster", group, group + GROUP_STANDARD_REPEAT,
                  f"{label}-{mode_label(*modes[0])}-against-{mode_label(*modes[1])}")
    case.finish()
    return case


def uci_jobs(case, jobs, first_tag, addresses):
    """uci descriptors for (A, E) pairs, with a random payload at each given address."""
    descriptors = []
    for position, (A, E) in enumerate(jobs):
        address = addresses[position]
        if address % 16 == 0:
            case.uci_payload(address, A)
        descriptors.append(sm.uci_desc(first_tag + position, A, E, address))
    return descriptors


def payload_addresses(count, first=PAYLOAD_BASE + 0x2000):
    """Room for 1,012 bits each, well clear of the fixed addresses below PAYLOAD_BASE + 0x2000."""
    return [first + 128 * position for position in range(count)]


def mixed_slot(case, number, region, layout):
    """A slot of dci, pbch and uci items as (slot tag, packets, descriptors); a uci item is (A, E, address)."""
    mask = 0b101 if region == 0 else 0b010
    allocator = Allocator({region: 64})
    descriptors = [sm.slot_open_desc(number, NEVER, mask)]
    packets = []
    uci_tag = 0x80 if region == 0 else 0xA0
    for item in layout:
        if item[0] == "dci":
            _, al, A = item
            rnti = case.rnti()
            _, units = case.dci_units(A, rnti, al)
            place = allocator.take(al)
            descriptors.append(sm.dci_desc(len(descriptors), *place, al, [A], [rnti]))
            packets.append((*place, units))
        elif item[0] == "pbch":
            _, units = case.pbch_units()
            descriptors.append(sm.pbch_desc(len(descriptors), 2, 0))
            packets.append((2, 0, units))
        else:
            A, E, address = item
            descriptors += uci_jobs(case, [(A, E)], uci_tag, [address])
            uci_tag += 1
    descriptors.append(sm.slot_close_desc(number))
    return number & 0xFF, packets, descriptors


def run_two_slots(case, slots):
    """The first slot's data, both slots, then the second slot's data while the first drains."""
    tag, packets, descriptors = slots[0]
    for region, unit, units in packets:
        case.units(region, unit, tag, units)
    first = case.ring(*descriptors)
    second = case.ring(*slots[1][2])
    case.publish(wait_admission=False)
    tag, packets, _ = slots[1]
    for region, unit, units in packets:
        case.units(region, unit, tag, units)
    case.step("waitpkt")
    for index in first + second:
        if index in case.model.expects:
            case.wait_record(index)


def uci_mix():
    case = Case("uci_mix", 41)
    case.setup([(0, 64), (64, 64), (128, 16)])
    for name, value in (("axi_ready", 70), ("axi_latency", 30), ("axi_gap", 20),
                        ("uplink_ready", 60), ("step_limit", 400000)):
        case.knob(name, value)
    addresses = iter(payload_addresses(40))

    # Payload reads that fail: the only beat, the second of three, the last of eight
    single, middle, last = PAYLOAD_BASE + 0x400, PAYLOAD_BASE + 0x600, PAYLOAD_BASE + 0x800
    case.payload_error(single, single + 16)
    case.payload_error(middle + 16, middle + 32)
    case.payload_error(last + 112, last + 128, decode_error=True)
    # Eight beats across a 4 KB boundary, read in two bursts
    crossing = PAYLOAD_BASE + 0x1000 - 64

    def job(A, E, address=None):
        return (A, E, next(addresses) if address is None else address)

    # Refused by admission, apart from the second and fifth, which are two-segment jobs
    refused = [job(11, 180), job(1013, 1087), job(100, 8193), job(19, 24), job(360, 1088),
               job(100, 300, PAYLOAD_BASE + 0xA08), job(12, 20), job(19, 27), job(20, 30)]

    # Slot 0x510 in regions 0 and 2, slot 0x511 in region 1
    layouts = (
            (0x510, 0, [("dci", 4, 39), job(12, 21), job(100, 8192), ("dci", 2, 57), job(19, 400),
                        refused[0], ("pbch",), job(20, 100), refused[1], job(1012, 1024),
                        ("dci", 8, 57), job(100, 500, single), job(19, 28), job(100, 112),
                        refused[2], job(12, 8192), refused[6]]),
            (0x511, 1, [("dci", 1, 39), job(20, 32), job(1012, 1023), refused[3], ("dci", 2, 39),
                        job(300, 600, middle), job(100, 300), refused[4], job(19, 1000),
                        ("dci", 4, 57), refused[5], job(1012, 1087, last), job(20, 8192),
                        job(12, 100), refused[7], job(100, 160), refused[8],
                        job(1012, 1040, crossing)]))
    run_two_slots(case, [mixed_slot(case, *slot) for slot in layouts])
    case.read(REG_ERR_CAUSE, ERR_BAD_DESC | ERR_PAYLOAD_READ, ERR_BAD_DESC | ERR_PAYLOAD_READ)
    case.read(REG_STATUS, 0, STATUS_JOB_HALTED | STATUS_RES_HALTED)
    case.check_counters()

    # One job at a time into an idle encoder and an always ready sink, for the latency
    for name, value in (("axi_ready", 100), ("axi_latency", 0), ("axi_gap", 0), ("uplink_ready", 100)):
        case.knob(name, value)
    jobs = [(12, 21), (19, 180), (100, 1024), (1012, 1087), (100, 8192)]
    for position, address in enumerate(payload_addresses(len(jobs), PAYLOAD_BASE + 0x3800)):
        index = case.ring(*uci_jobs(case, [jobs[position]], 0xD0 + position, [address]))[0]
        case.publish(wait_admission=False)
        case.wait_record(index)

    # Back-to-back packets, for the gap figure
    jobs = [(100, 8192), (20, 4096), (12, 2048), (300, 8000), (19, 8192), (1012, 1087), (100, 2000)]
    indices = case.ring(*uci_jobs(case, jobs, 0xC0, payload_addresses(len(jobs), PAYLOAD_BASE + 0x3000)))
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])
    case.step("uplinkgap", len(indices), *indices)
    case.finish()
    return case


def uci_soft_reset():
    case = Case("uci_soft_reset", 42)
    case.setup([(0, 64)])
    case.knob("uplink_ready", 100)
    jobs = [(19, 180), (100, 8192), (20, 1000), (12, 500), (1012, 1050)]
    indices = case.ring(*uci_jobs(case, jobs, 0x90, payload_addresses(len(jobs))))
    case.publish(wait_admission=False)
    # Stall the long packet part-way, then reset with TREADY held low
    case.step("waitbeats", indices[1], 300)
    case.knob("uplink_ready", 0)
    case.wait(20)
    case.soft_reset(held=400)

    # A job in the first access after completion, into an always ready sink
    first = case.ring(*uci_jobs(case, [(100, 300)], 0xA0, payload_addresses(1, PAYLOAD_BASE + 0x3000)))
    case.publish(wait_admission=False)
    case.step("waituplink", first[0], 5000)
    case.wait_record(first[0])

    # Normal traffic afterwards
    case.knob("uplink_ready", 60)
    jobs = [(1012, 1087), (12, 8192), (20, 40)]
    indices = case.ring(*uci_jobs(case, jobs, 0xA1, payload_addresses(len(jobs), PAYLOAD_BASE + 0x3400)))
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])
    case.read(REG_ERR_CAUSE, 0)
    case.finish()
    return case


def uci_hard_reset():
    case = Case("uci_hard_reset", 43)
    case.setup([(0, 64)])
    case.knob("uplink_ready", 50)
    jobs = [(100, 8192), (19, 2000)]
    indices = case.ring(*uci_jobs(case, jobs, 0xB0, payload_addresses(len(jobs))))
    case.publish(wait_admission=False)
    case.step("waitbeats", indices[0], 400)
    case.knob("uplink_ready", 0)
    case.wait(30)
    case.hard_reset(4)
    case.step("cutcheck", 1)

    # First access in the cycle after reset ends, then the ring again
    case.knob("uplink_ready", 100)
    case.read(0x000, ID_VALUE)
    case.read(REG_JOB_PROD, 0)
    case.setup([(0, 64)])
    first = case.ring(*uci_jobs(case, [(100, 500)], 0xB8, payload_addresses(1, PAYLOAD_BASE + 0x3000)))
    case.publish(wait_admission=False)
    case.step("waituplink", first[0], 5000)
    case.wait_record(first[0])
    case.knob("uplink_ready", 70)
    jobs = [(19, 8192), (1012, 1024)]
    indices = case.ring(*uci_jobs(case, jobs, 0xB9, payload_addresses(len(jobs), PAYLOAD_BASE + 0x3400)))
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])
    case.step("cutcheck", 1)
    case.finish()
    return case


# Two-segment UCI jobs

def segment_addresses(count, first=PAYLOAD_BASE + 0x4000):
    """Room for 1,706 bits each, above the addresses of the one-segment cases."""
    return [first + 256 * position for position in range(count)]


def boundary_beat(A, E):
    """The beat that holds f(E_r), the first bit of segment 1."""
    from .polar import uci_segments
    plan = uci_segments(A, E)
    assert plan.two, (A, E)
    return plan.E_r // 8


def segment_shapes(jobs):
    """The bit selection modes and E_r residues that the two-segment jobs of a case reach."""
    from .polar import uci_job_valid, uci_segment_code, uci_segments
    shapes = set()
    for A, E in jobs:
        plan = uci_segments(A, E)
        if not plan.two or not uci_job_valid(A, E):
            continue
        shapes.add(uci_segment_code(plan.A_prime // 2, plan.E_r).mode)
        shapes.add("E_r mod 8 " + ("zero" if plan.E_r % 8 == 0 else "not zero"))
        shapes.add("E_r mod 64 " + ("zero" if plan.E_r % 64 == 0 else "not zero"))
        shapes.add("A " + ("odd" if A % 2 else "even"))
        shapes.add("E " + ("odd" if E % 2 else "even"))
    return shapes


SEGMENT_SHAPES = {"repetition", "puncturing", "shortening", "E_r mod 8 zero", "E_r mod 8 not zero",
                  "E_r mod 64 zero", "E_r mod 64 not zero", "A odd", "A even", "E odd", "E even"}

# The thresholds from both sides, the largest job, and every bit selection
# mode, in an order that puts one- and two-segment jobs behind each other
SEGMENT_JOBS = [(359, 1087), (360, 1088), (359, 1088), (360, 1087), (1012, 1088), (1012, 1087),
                (1013, 1036), (1013, 2001), (100, 500), (1706, 16384), (1706, 16385), (19, 180),
                (1706, 1728), (360, 1200), (361, 1999), (700, 1152), (400, 1280), (500, 2100),
                (1500, 4099), (1012, 8192), (800, 3333), (1013, 1087)]


def uci_segments_case():
    case = Case("uci_segments", 121)
    case.setup([(0, 64)])
    assert segment_shapes(SEGMENT_JOBS) == SEGMENT_SHAPES
    for name, value in (("axi_ready", 70), ("axi_latency", 30), ("axi_gap", 20),
                        ("uplink_ready", 60), ("step_limit", 400000)):
        case.knob(name, value)

    # Random TREADY, with the boundary beat of every two-segment job held
    # for a while as well
    indices = case.ring(*uci_jobs(case, SEGMENT_JOBS, 0x10, segment_addresses(len(SEGMENT_JOBS))))
    holds = 0
    for position, (index, (A, E)) in enumerate(zip(indices, SEGMENT_JOBS)):
        if A >= 1013 or (A >= 360 and E >= 1088):
            case.step("uplinkhold", index, boundary_beat(A, E), (1, 2, 5, 40)[position % 4])
            holds += 1
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])
    case.step("holdcount", holds)

    # An always ready sink, where every packet runs at one beat a cycle
    for name, value in (("axi_ready", 100), ("axi_latency", 0), ("axi_gap", 0), ("uplink_ready", 100)):
        case.knob(name, value)
    jobs = [(1013, 2001), (100, 300), (1706, 4000), (1500, 4099), (12, 21), (360, 1088), (1012, 1087),
            (800, 3333)]
    indices = case.ring(*uci_jobs(case, jobs, 0x40, segment_addresses(len(jobs), PAYLOAD_BASE + 0x6000)))
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])
    case.step("uplinkgap", len(indices), *indices)
    case.read(REG_ERR_CAUSE, 0)
    case.finish()
    return case


def uci_segments_slot():
    """Two-segment jobs among the candidates of two slots, with random memory and uplink timing."""
    case = Case("uci_segments_slot", 122)
    case.setup([(0, 64), (64, 64), (128, 16)])
    for name, value in (("axi_ready", 70), ("axi_latency", 30), ("axi_gap", 20),
                        ("uplink_ready", 60), ("step_limit", 400000)):
        case.knob(name, value)
    addresses = iter(segment_addresses(24))
    layouts = (
            (0x520, 0, [("dci", 4, 39), (1013, 2001), ("dci", 2, 57), (19, 400), (360, 1088), ("pbch",),
                        (1706, 3500), (100, 500), ("dci", 8, 57), (500, 2100), (1012, 1087),
                        (1706, 1720)]),
            (0x521, 1, [("dci", 1, 39), (1013, 1087), (20, 100), ("dci", 2, 39), (700, 1152),
                        (1500, 4099), ("dci", 4, 57), (12, 8192), (400, 1280), (1706, 16385)]))
    run_two_slots(case, [mixed_slot(case, number, region,
                                    [item if item[0] in ("dci", "pbch") else (*item, next(addresses))
                                     for item in layout])
                         for number, region, layout in layouts])
    case.read(REG_ERR_CAUSE, ERR_BAD_DESC, ERR_BAD_DESC | ERR_PAYLOAD_READ)
    case.check_counters()
    case.finish()
    return case


def uci_admission():
    """A and E at the admission limits of both job kinds, behind and between jobs that are sent."""
    case = Case("uci_admission", 123)
    case.setup([(0, 64)])
    case.knob("uplink_ready", 70)
    jobs = [(1707, 3000), (1706, 1728), (2047, 8000), (1706, 16386), (1706, 16385), (1706, 32767),
            (1706, 1720), (1706, 1727), (1013, 1035), (1013, 1036), (1013, 1037), (360, 1088),
            (1013, 1087), (100, 8193), (100, 16385), (359, 8193), (1012, 8193), (1012, 8192),
            (19, 27), (19, 28), (11, 500), (12, 20), (12, 21)]
    addresses = segment_addresses(len(jobs) + 1)
    descriptors = uci_jobs(case, jobs, 0x20, addresses[:-1])
    # A two-segment job whose address is not 16-byte aligned
    case.uci_payload(addresses[-1], 1013)
    descriptors.append(sm.uci_desc(0x20 + len(jobs), 1013, 2001, addresses[-1] + 8))
    descriptors += uci_jobs(case, [(1013, 2001)], 0x40, [addresses[-1]])
    indices = case.ring(*descriptors)
    case.publish()
    case.wait_record(indices[-1])
    case.read(REG_ERR_CAUSE, ERR_BAD_DESC)
    case.finish()
    return case


def read_error_job(case, A, E, beat, address, decode_error=False):
    """A job whose payload read answers an error for one beat, counted from the address."""
    case.payload_error(address + 16 * beat, address + 16 * (beat + 1), decode_error)
    return (A, E, address)


def uci_read_errors():
    """Payload read errors on the first and last beat of each segment's read, and a full result
    ring while two-segment jobs are encoded."""
    case = Case("uci_read_errors", 124)
    case.setup([(0, 64)], res_size=4)
    for name, value in (("axi_ready", 80), ("axi_latency", 20), ("axi_gap", 10), ("uplink_ready", 70)):
        case.knob(name, value)
    addresses = iter(segment_addresses(40, PAYLOAD_BASE + 0x8000))

    def ok(A, E):
        return (A, E, next(addresses))

    def bad(A, E, beat, decode_error=False):
        return read_error_job(case, A, E, beat, next(addresses), decode_error)

    # A = 512 reads beats 0 and 1, then 2 and 3. A = 1,000 reads beats 0 to 3, then 3 to 7,
    # and A = 1,706 beats 0 to 6, then 6 to 13.
    jobs = [bad(512, 1200, 0), ok(1013, 2001), bad(512, 1200, 1), ok(100, 300), bad(512, 1200, 2),
            bad(512, 1200, 3, True), ok(1706, 4000), ok(19, 180), bad(1000, 2000, 0), bad(1000, 2000, 3),
            ok(360, 1088), bad(1000, 2000, 7, True), bad(100, 500, 0), ok(1500, 4099),
            bad(1706, 4000, 6), bad(1706, 4000, 13), bad(1013, 2001, 4, True), ok(1012, 1087),
            ok(700, 1152), bad(1706, 16385, 12)]
    descriptors = []
    for position, (A, E, address) in enumerate(jobs):
        case.uci_payload(address, A)
        descriptors.append(sm.uci_desc(0x60 + position, A, E, address))
    indices = case.ring(*descriptors)
    case.publish(wait_admission=False)
    for index in indices:
        case.wait_record(index)
    case.read(REG_ERR_CAUSE, ERR_PAYLOAD_READ)
    case.read(REG_STATUS, 0, STATUS_JOB_HALTED | STATUS_RES_HALTED)

    # Across a 4 KB boundary: segment 0's read in two bursts, segment 1's in
    # two with an error in the second, and segment 1's in two
    page = PAYLOAD_BASE + 0xF000
    crossing = [(1706, 4000, page - 48), (1706, 2000, page + 0x1000 - 112), (1013, 2001, page + 0x2000 - 64)]
    case.payload_error(page + 0x1000 + 16, page + 0x1000 + 32)
    descriptors = []
    for position, (A, E, address) in enumerate(crossing):
        case.uci_payload(address, A)
        descriptors.append(sm.uci_desc(0x78 + position, A, E, address))
    indices = case.ring(*descriptors)
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])

    # The ring's three free entries take three records, and the rest wait with
    # the firmware not consuming, two-segment jobs among them
    case.wait(200)
    case.step("consumer", 0)
    case.wait(200)
    before = len(case.model.expects)
    jobs = [ok(1706, 3000), ok(1013, 2001), ok(100, 200), ok(1706, 2000), bad(1000, 2000, 5),
            ok(500, 2100), ok(1500, 4099), ok(12, 21), ok(1013, 1087), ok(360, 1088)]
    descriptors = []
    for position, (A, E, address) in enumerate(jobs):
        case.uci_payload(address, A)
        descriptors.append(sm.uci_desc(0x80 + position, A, E, address))
    indices = case.ring(*descriptors)
    case.publish(wait_admission=False)
    case.wait(30000)
    case.step("reccount", before + 3)
    case.step("consumer", 1)
    case.wait_record(indices[-1])
    case.finish()
    return case


def uci_segment_resets():
    """Soft resets between the segments and on the boundary beat, hard resets in and between
    them, and a job in the first cycle after every reset."""
    case = Case("uci_segment_resets", 125)
    case.setup([(0, 64)])
    case.knob("uplink_ready", 100)
    addresses = iter(segment_addresses(64, PAYLOAD_BASE + 0xA000))
    tag = 0x10

    def jobs(*items):
        nonlocal tag
        descriptors = uci_jobs(case, list(items), tag, [next(addresses) for _ in items])
        tag += len(items)
        return case.ring(*descriptors)

    # Soft resets from between the two payload reads to the first beats, each
    # followed at once by a job
    for reads, delay in ((1, 0), (2, 0), (2, 40), (2, 80), (2, 120), (2, 160), (2, 240), (2, 400)):
        first = jobs((1706, 4000), (100, 300))
        case.publish(wait_admission=False)
        case.step("waitread", first[0], reads)
        if delay:
            case.wait(delay)
        case.soft_reset()
        after = jobs((1013, 2001))
        case.publish(wait_admission=False)
        case.wait_record(after[0])

    # Soft resets with the packet stalled on the last beat of segment 0, the
    # boundary beat and the beat after it
    for A, E, offset in ((1500, 4099, -1), (1500, 4099, 0), (1013, 2001, 0), (1706, 4000, 1)):
        beat = boundary_beat(A, E) + offset
        first = jobs((A, E), (19, 180))
        case.step("uplinkhold", first[0], beat, 100000)
        case.publish(wait_admission=False)
        case.step("waitbeats", first[0], beat)
        case.wait(20)
        case.soft_reset(held=400)
        after = jobs((1706, 1728))
        case.publish(wait_admission=False)
        case.wait_record(after[0])

    # Hard resets between the reads, with the boundary beat stalled, and
    # after it, each followed at once by a register read
    cuts = 0
    beat = boundary_beat(1500, 4099)
    for where in ("reads", "boundary", "after"):
        first = jobs((1500, 4099), (100, 300))
        if where == "boundary":
            case.step("uplinkhold", first[0], beat, 100000)
        case.publish(wait_admission=False)
        if where == "reads":
            case.step("waitread", first[0], 2)
        else:
            case.step("waitbeats", first[0], beat if where == "boundary" else beat + 5)
            cuts += 1
        case.wait(10)
        case.hard_reset(1 if where == "boundary" else 4)
        case.read(0x000, ID_VALUE)
        case.setup([(0, 64)])
        after = jobs((1013, 2001), (12, 21))
        case.publish(wait_admission=False)
        case.wait_record(after[-1])
        case.step("cutcheck", cuts)
    after = jobs((360, 1088), (1706, 16385))
    case.publish(wait_admission=False)
    case.wait_record(after[-1])
    case.read(REG_ERR_CAUSE, 0)

    # Each reset once more while idle
    case.soft_reset(mid_traffic=False)
    after = jobs((1013, 2001))
    case.publish(wait_admission=False)
    case.wait_record(after[0])
    case.hard_reset(4)
    case.read(0x000, ID_VALUE)
    case.setup([(0, 64)])
    after = jobs((1706, 4000))
    case.publish(wait_admission=False)
    case.wait_record(after[0])
    case.finish()
    return case


# Soak: random slots back to back over several epochs

SOAK_REGIONS = [(0, 40), (40, 40), (80, 24), (104, 24), (128, 56), (184, 56), (240, 48), (288, 48)]
SOAK_GROUPS = ((0, 2, 4, 6), (1, 3, 5, 7))
SOAK_LEVEL_WEIGHTS = (0.35, 0.3, 0.2, 0.1, 0.05)
SOAK_SIZES = (12, 20, 39, 57, 140)
SOAK_ENDINGS = ("job_halt", "result_halt", "hard_reset")
STATUS_IDLE_MASK = 0x0003_7F0F


class SoakSlot:
    """A published slot and the records that free its regions and table entries."""

    def __init__(self, number, regions):
        self.number = number
        self.regions = regions
        self.done_index = None
        self.uci = []


class Soak:
    """Slots of random candidates, UCI jobs and faults, in epochs that end in a ring error or a reset.

    Slots alternate between two groups of regions, so the data of a slot can
    be sent while the slot before it still decodes. Everything whose outcome
    depends on timing is kept out of the checks or given every allowed outcome.
    """

    def __init__(self, seed, fast_nodes=True, adaptive_list=False, history=False, segments=False):
        suffix = (mode_suffix(fast_nodes, adaptive_list) + ("_pbch" if history else "")
                  + ("_segments" if segments else ""))
        self.segments = segments
        self.case = Case(f"soak_{seed}{suffix}", 7000 + seed, fast_nodes=fast_nodes, adaptive_list=adaptive_list)
        self.history = history
        self.rng = self.case.rng
        self.number = 0x1000 * seed + 0x40
        self.payload_next = PAYLOAD_BASE + 0x4000
        self.epoch = -1
        self.slot_count = 0
        self.pending = []
        self.unclosed = None
        self.tally = {}

    def count(self, name, amount=1):
        self.tally[name] = self.tally.get(name, 0) + amount

    def chance(self, probability):
        return self.rng.random() < probability

    def pick(self, low, high):
        """An integer in [low, high]."""
        return int(self.rng.integers(low, high + 1))

    # Epochs

    def start_epoch(self, after=None, flood=False):
        case = self.case
        self.epoch += 1
        self.pending = []
        self.unclosed = None
        self.racing = False
        self.racy_ports = False
        self.job_size = 64 if flood else int(self.rng.choice((16, 32, 64)))
        self.res_size = 8 if flood else int(self.rng.choice((8, 16, 64)))
        case.early_term = self.chance(0.5)
        if after == "hard":
            case.read(0x000, ID_VALUE)
        elif after == "soft":
            case.ctrl(0)
        # Each epoch moves both rings, away from the error ranges of the last one
        case.setup(SOAK_REGIONS, job_size=self.job_size, res_size=self.res_size,
                   irq_enable=self.pick(0, 15), job_base=JOB_BASE + 0x4000 * self.epoch,
                   res_base=RES_BASE + 0x1000 * self.epoch)
        for name, low, high in (("axi_ready", 40, 100), ("axi_latency", 0, 40), ("axi_gap", 0, 30),
                                ("demod_gap", 0, 60), ("uplink_ready", 30, 100),
                                ("consume_period", 16, 300)):
            case.knob(name, self.pick(low, high))
        case.knob("step_limit", 60000)

    def wait_pending(self, keep):
        """Waits for the slot_done and uci_done records of all but the newest keep slots."""
        if self.pending and self.pending[-1].done_index is None:
            keep = max(keep, 1)
        while len(self.pending) > keep:
            slot = self.pending.pop(0)
            self.case.wait_record(slot.done_index)
            for index in slot.uci:
                self.case.wait_record(index)

    def bad_descriptor_seen(self):
        model = self.case.model
        admitted = {candidate.ring_index for candidate in model.candidates}
        if any(candidate.error for candidate in model.candidates):
            return True
        if any(job.bad for job in model.uci_jobs):
            return True
        if any(expect.kind == sm.REC_RESULT and index not in admitted
               for index, expect in model.expects.items()):
            return True
        return any(slot.close_index is not None
                   and sm.get(model.ring[slot.close_index], 0, 4) == sm.DESC_SLOT_OPEN
                   for slot in model.slots)

    def check_registers(self, extra_cause=0):
        """Counters, ERR_CAUSE and IRQ_STATUS of a quiet epoch."""
        case = self.case
        model = case.model
        counters = model.counters
        if not self.racing:
            case.read(REG_CNT_DECODES, counters["decodes"])
        case.read(REG_CNT_SHARED, counters["shared"])
        case.read(REG_CNT_DROPPED, counters["dropped"])
        case.step("cntlate")
        cause = extra_cause
        mask = 0x3F
        for port, bit in enumerate(ERR_STREAM_DROP):
            if case.drops[port]:
                cause |= bit
            elif self.racy_ports:
                mask &= ~bit
        if any(job.read_error for job in model.uci_jobs):
            cause |= ERR_PAYLOAD_READ
        if self.bad_descriptor_seen():
            cause |= ERR_BAD_DESC
        case.read(REG_ERR_CAUSE, cause, mask)
        kinds = {expect.kind for expect in model.expects.values()}
        irq = (int(sm.REC_RESULT in kinds) | int(sm.REC_SLOT_DONE in kinds) << 1
               | int(cause != 0) << 2 | int(sm.REC_UCI_DONE in kinds) << 3)
        case.step("irq", hex_of(irq, 32))

    def close_epoch(self, ending):
        case = self.case
        self.count("epochs")
        if ending == "soft":
            case.soft_reset(mid_traffic=True)
            self.count("soft resets")
        elif ending == "soft_quiet":
            case.soft_reset(mid_traffic=False)
            self.count("soft resets")
        elif ending == "hard":
            case.hard_reset(self.pick(1, 20))
            self.count("hard resets")
        else:
            case.close_epoch()

    # Stimulus

    def rnti(self):
        if self.chance(0.1):
            return int(self.rng.choice((0xFFFF, 0xFFFE)))
        return self.case.rnti()

    def rnti_set(self, count, avoid=()):
        chosen = []
        while len(chosen) < count:
            rnti = self.rnti()
            if rnti not in chosen and rnti not in avoid:
                chosen.append(rnti)
        return chosen

    def payload_size(self, E):
        limit = min(sm.A_MAX, E - 24)
        usual = [A for A in SOAK_SIZES if A <= limit]
        if usual and self.chance(0.5):
            return int(self.rng.choice(usual))
        return self.pick(1, limit)

    def sizes_for(self, al, explicit_e):
        from .polar import downlink_code
        while True:
            E = sm.UNIT_LLRS * al
            sizes = [self.payload_size(E)]
            if self.chance(0.3):
                second = self.payload_size(E)
                if second != sizes[0]:
                    sizes.append(second)
            E_field = 0
            if explicit_e:
                E_field = self.pick(max(sizes) + 24, E)
                E = E_field
            if all(downlink_code(A, E).usable for A in sizes):
                return sizes, E_field, E

    def history_options(self):
        """Random history fields from a small pool of tags, so that some combines find their entry.
        The words are random, so a combine mostly gives nodci."""
        keep = self.pick(0, 3) if self.chance(0.6) else None
        mask = self.pick(0, 15)
        if keep is not None and not self.chance(0.1):
            mask &= ~(1 << keep)
        tags = [self.pick(1, 3) for _ in range(4)]
        words = [int(self.rng.integers(0, 1 << 32)) for _ in range(4)]
        sfn = (self.pick(0, 1), self.pick(0, 1)) if self.chance(0.5) else None
        self.count("history keep" if keep is not None else "history combine" if mask else "sfn check only")
        return dict(keep=keep, keep_tag=self.pick(1, 3), mask=mask, tags=tags, words=words, sfn=sfn)

    def levels_that_fit(self, allocator, regions):
        return [al for al in sm.LEVELS if any(allocator.free[region] >= al for region in regions)]

    def site(self, allocator, regions, shared):
        """Descriptors and packets of one decode site: a candidate, and copies of it with other RNTIs."""
        case = self.case
        if self.chance(0.5 if self.history else 0.08) and \
                any(allocator.free[region] >= sm.PBCH_UNITS for region in regions):
            place = allocator.take(sm.PBCH_UNITS, regions)
            _, units = case.pbch_units(None if self.chance(0.7) else float(self.rng.uniform(-2, 2)))
            self.count("pbch")
            options = self.history_options() if self.history else {}
            return [sm.pbch_desc(self.pick(0, 255), *place, **options)], [(*place, units)]
        levels = self.levels_that_fit(allocator, regions)
        if not levels:
            return None
        weights = np.array([SOAK_LEVEL_WEIGHTS[sm.LEVELS.index(al)] for al in levels])
        al = int(self.rng.choice(levels, p=weights / weights.sum()))
        place = allocator.take(al, regions)
        link = None
        if self.chance(0.12) and al in self.levels_that_fit(allocator, regions):
            link = allocator.take(al, regions)
            self.count("linked")
        sizes, E_field, E = self.sizes_for(al, self.chance(0.25))
        rntis = self.rnti_set(self.pick(1, 4))
        self.count(f"level {al}")
        self.count("two sizes" if len(sizes) > 1 else "one size")

        # Payload under one RNTI and size, under an RNTI nobody asks for, or noise alone
        roll = self.rng.random()
        packets = []
        if roll < 0.15:
            self.count("noise only")
            packets.append((*place, case.noise_units(al)))
            if link:
                packets.append((*link, case.noise_units(al)))
        else:
            rnti = self.rnti_set(1, rntis)[0] if roll < 0.2 else int(self.rng.choice(rntis))
            A = int(self.rng.choice(sizes))
            bits = encode_dci(self.rng.integers(0, 2, A), rnti, E)
            if link:
                for where in (place, link):
                    noise = None if self.chance(0.4) else float(self.rng.uniform(-4, 1))
                    packets.append((*where, case.coded_units(bits, al, noise)))
            else:
                noise = None if self.chance(0.6) else float(self.rng.uniform(-1, 4))
                packets.append((*place, case.coded_units(bits, al, noise)))
            self.count("wrong RNTI" if roll < 0.2 else "signal")

        descriptors = [sm.dci_desc(self.pick(0, 255), *place, al, sizes, rntis, E=E_field, link=link)]
        if shared and self.chance(0.3):
            for _ in range(self.pick(1, 2)):
                kept = [rnti for rnti in rntis if self.chance(0.5)]
                others = self.rnti_set(self.pick(0, 4 - len(kept)) if len(kept) < 4 else 0, rntis)
                copy_rntis = kept + others or rntis[:1]
                self.rng.shuffle(copy_rntis)
                copy_sizes = list(sizes)
                if len(sizes) > 1 and self.chance(0.5):
                    copy_sizes = [int(self.rng.choice(sizes))] if self.chance(0.5) else sizes[::-1]
                copy_e = E_field
                if E == sm.UNIT_LLRS * al and self.chance(0.3):
                    copy_e = 0 if E_field else E
                descriptors.append(sm.dci_desc(self.pick(0, 255), *place, al, copy_sizes, copy_rntis,
                                               E=copy_e, link=link))
                self.count("copies")
        return descriptors, packets

    def bad_candidate(self, regions):
        """A dci or pbch that admission answers with error."""
        rng = self.rng
        tag = self.pick(0, 255)
        region = int(rng.choice(regions))
        count = SOAK_REGIONS[region][1]
        outside = [r for r in range(sm.REGIONS) if r not in regions]
        rnti = [self.rnti()]
        reason = self.pick(0, 9)
        self.count("malformed")
        if reason == 0:
            return sm.dci_desc(tag, int(rng.choice(outside)), 0, 2, [39], rnti)
        if reason == 1:
            return sm.dci_desc(tag, region, 0, int(rng.choice((0, 3, 5, 6, 12, 24, 31))), [20], rnti)
        if reason == 2:
            al = int(rng.choice((2, 4, 8, 16)))
            return sm.dci_desc(tag, region, count - al + self.pick(1, al - 1), al, [20], rnti)
        if reason == 3:
            return sm.dci_desc(tag, region, 0, 2, [39], rnti, link=(int(rng.choice(outside)), 0))
        if reason == 4:
            return sm.dci_desc(tag, region, 0, 2, [39], rnti * 4, rnti_count=int(rng.choice((0, 5, 6, 7))))
        if reason == 5:
            return sm.dci_desc(tag, region, 0, 4, [int(rng.choice((0, 141, 200, 255)))], rnti)
        if reason == 6:
            return sm.dci_desc(tag, region, 0, 4, [39, self.pick(141, 255)], rnti)
        if reason == 7:
            A = self.pick(30, 100)
            return sm.dci_desc(tag, region, 0, 2, [A], rnti, E=self.pick(1, A + 23))
        if reason == 8:
            al = int(rng.choice((1, 2, 4)))
            return sm.dci_desc(tag, region, 0, al, [20], rnti, E=self.pick(sm.UNIT_LLRS * al + 1, 2047))
        return sm.pbch_desc(tag, region, count - self.pick(1, 7))

    def payload_address(self, A):
        lines = (A + 127) // 128
        if lines > 1 and self.chance(0.15):
            # Across a 4 KB boundary, read in two bursts
            page_end = (self.payload_next // 4096 + 2) * 4096
            address = page_end - 16 * self.pick(1, lines - 1)
            self.payload_next = page_end + 256
            self.count("uci across 4 KB")
            return address
        address = self.payload_next
        self.payload_next += 256
        return address

    def uci_job(self):
        from .polar import uci_job_valid
        case = self.case
        tag = self.pick(0, 255)
        if self.chance(0.12):
            self.count("uci refused")
            reason = self.pick(0, 4)
            address = self.payload_address(12)
            if reason == 0:
                return sm.uci_desc(tag, self.pick(1, 11), 500, address)
            if reason == 1:
                return sm.uci_desc(tag, self.pick(1013, 1023) + 694, 2000, address)
            if reason == 2:
                return sm.uci_desc(tag, 100, self.pick(8193, 16383), address)
            if reason == 3:
                A = self.pick(12, 300)
                return sm.uci_desc(tag, A, self.pick(1, A + (8 if A < 20 else 10)), address)
            # A two-segment job with E_r above 8,192
            if reason == 4:
                return sm.uci_desc(tag, self.pick(360, 1012), self.pick(1088, 8192) + 15298, address)
        if self.segments and self.chance(0.5):
            A = self.pick(360, 1706)
            least = 2 * ((A + A % 2) // 2 + 11)
            if A < 1013:
                least = max(least, 1088)
            E = self.pick(least, 16385) if self.chance(0.05) else self.pick(least, least + 3000)
            self.count("uci two segments")
        else:
            roll = self.rng.random()
            A = (self.pick(12, 19) if roll < 0.3 else self.pick(20, 40) if roll < 0.5
                 else self.pick(41, 359) if roll < 0.8 else self.pick(360, 1012))
            least = A + (9 if A < 20 else 11)
            if A >= 360:
                E = self.pick(least, 1087)
            elif self.chance(0.12):
                E = self.pick(least, 8192)
            else:
                E = self.pick(least, least + 1200)
        assert uci_job_valid(A, E)
        address = self.payload_address(A)
        if self.chance(0.06):
            self.count("uci refused")
            return sm.uci_desc(tag, A, E, address + 8 * self.pick(1, 1))
        case.uci_payload(address, A)
        if self.chance(0.1):
            line = address + 16 * self.pick(0, (A + 127) // 128 - 1)
            case.payload_error(line, line + 16, decode_error=self.chance(0.5))
            self.count("uci payload error")
        else:
            self.count("uci sent")
        self.count("uci E over 4000" if E > 4000 else "uci")
        return sm.uci_desc(tag, A, E, address)

    def send(self, tag, packets, duplicate=0.0):
        """Unit packets, and now and then one unit on both ports at once."""
        case = self.case
        flat = [(region, first + offset, llrs) for region, first, units in packets
                for offset, llrs in enumerate(units)]
        for position, (region, unit, llrs) in enumerate(flat):
            # The last unit can complete the slot in the model, which would then
            # see the second copy land in a free region.
            if self.chance(duplicate) and position < len(flat) - 1:
                # Exactly one copy is dropped, but which port drops it depends on timing
                case.packet(region, unit, tag, llrs, port=0)
                case.packet(region, unit, tag, llrs, port=1)
                case.drops[1] -= 1
                self.racy_ports = True
                self.count("unit on both ports")
            else:
                case.packet(region, unit, tag, llrs)

    def stale_packets(self, group, used, tag):
        """Packets of an old slot into free regions of the group, on units this slot leaves alone."""
        case = self.case
        for _ in range(self.pick(1, 2)):
            region = int(self.rng.choice(group))
            free = [unit for unit in range(SOAK_REGIONS[region][1]) if (region, unit) not in used]
            if not free:
                continue
            old = (tag - self.pick(1, 6)) & 0xFF
            case.packet(region, int(self.rng.choice(free)), old, self.rng.integers(-31, 32, sm.UNIT_LLRS))
            self.count("stale packet")

    def bad_packets(self, regions, used, tag, data_sent):
        """Packets the block must drop while the slot holds its regions and has no slot_close yet."""
        case = self.case
        for _ in range(self.pick(1, 3)):
            region = int(self.rng.choice(regions))
            count = SOAK_REGIONS[region][1]
            llrs = self.rng.integers(-31, 32, sm.UNIT_LLRS)
            free = [unit for unit in range(count) if (region, unit) not in used]
            kind = self.pick(0, 3)
            port = self.pick(0, 1)
            if kind == 0:
                case.packet(region, self.pick(0, count - 1), (tag + self.pick(1, 200)) & 0xFF, llrs, port=port)
                self.count("packet of another tag")
            elif kind == 1:
                case.packet(region, self.pick(count, 255), tag, llrs, port=port)
                self.count("packet past the region")
            elif kind == 2 and free:
                case.packet(region, int(self.rng.choice(free)), tag, llrs, beats=int(self.rng.choice((8, 10))),
                            port=port)
                self.count("packet of wrong length")
            elif kind == 3 and data_sent and used:
                unit = sorted(used)[self.pick(0, len(used) - 1)]
                case.packet(*unit, tag, llrs, port=port)
                self.count("second packet for a unit")

    # Slots

    def slot(self, timing=None, data=None, close=True, fail_at=None, error_hook=None):
        """One slot, published in pieces that fit the job ring.

        fail_at makes the job ring read fail at that position of the slot's
        descriptors. error_hook runs after the last piece is published.
        """
        case, rng = self.case, self.rng
        group = SOAK_GROUPS[self.slot_count % 2]
        self.slot_count += 1
        regions = sorted(int(r) for r in rng.choice(group, self.pick(1, 3), replace=False))
        number = self.number
        self.number += 1
        tag = number & 0xFF
        timing = timing or ("at_once" if self.chance(0.08) else "race" if self.chance(0.25) else "never")
        data = data or ("late" if timing == "never" and self.chance(0.35) else "early")
        self.count(f"deadline {timing}")
        self.count(f"data {data}")
        deadline = {"at_once": self.pick(0, 12), "race": self.pick(1000, 5000), "never": NEVER}[timing]
        if timing == "race":
            self.racing = True
        mask = sum(1 << region for region in regions)

        # Candidates, copies, malformed candidates and UCI jobs in random order
        allocator = Allocator({region: SOAK_REGIONS[region][1] for region in regions})
        body, packets, uci_positions = [], [], []
        for _ in range(self.pick(2, 5)):
            site = self.site(allocator, regions, shared=timing != "at_once")
            if site is None:
                break
            body.append(site[0])
            packets += site[1]
        for _ in range(self.pick(0, 3) + (self.pick(1, 3) if self.segments else 0)):
            body.append([("uci", self.uci_job())])
        for _ in range(self.pick(0, 1) + int(self.chance(0.3))):
            body.append([self.bad_candidate(regions)])
        if self.chance(0.2):
            body.append([self.pick(6, 15) | self.pick(0, 255) << 8])
            self.count("unknown kind")
        rng.shuffle(body)
        descriptors = [sm.slot_open_desc(number, deadline, mask, tag=self.pick(0, 255))]
        for group_items in body:
            for item in group_items:
                if isinstance(item, tuple):
                    uci_positions.append(len(descriptors))
                    item = item[1]
                descriptors.append(item)
        close_position = None
        if close:
            close_position = len(descriptors)
            descriptors.append(sm.slot_close_desc(number, tag=self.pick(0, 255)))
            if self.chance(0.15):
                descriptors.append(sm.slot_close_desc(number + 7))
                self.count("slot_close with no slot")
            if self.chance(0.15):
                descriptors.append(sm.dci_desc(self.pick(0, 255), regions[0], 0, 1, [20], [self.rnti()]))
                self.count("dci with no slot")
        else:
            self.count("slot_open closing the open slot")
        used = {(region, first + offset) for region, first, units in packets for offset in range(len(units))}
        if fail_at is True:
            fail_at = self.pick(0, len(descriptors) - 1)

        # Early data goes into regions that the slot two back has freed
        self.wait_pending(keep=1 if data == "early" else 2)
        slot = SoakSlot(number, regions)
        if data == "early":
            self.stale_packets(group, used, tag)
            if timing != "at_once":
                self.send(tag, packets, duplicate=0.02)

        # Pieces, with dropped packets between the first one and the slot_close
        position, indices, pieces = 0, [], 0
        while position < len(descriptors):
            size = min(self.job_size - 1, self.pick(3, 16))
            if fail_at is not None and position < fail_at < position + size:
                size = fail_at - position
            if fail_at is not None and position == fail_at:
                failed = case.next_index
                address = JOB_BASE + 0x4000 * self.epoch + 32 * case.entry(failed)
                case.step("axierr", 0, hex_of(address, 40), hex_of(address + 32, 40))
                case.model.fail_job_read(failed)
                self.count("job ring read errors")
                indices += case.ring(*descriptors[position:position + size])
                case.publish(wait_admission=False)
                self.failed = failed
                break
            piece = case.ring(*descriptors[position:position + size])
            if position == 0 and self.unclosed is not None:
                self.unclosed.done_index = piece[0]
                self.unclosed = None
            indices += piece
            position += size
            last = position >= len(descriptors)
            case.publish()
            pieces += 1
            if pieces == 1 and not last:
                self.bad_packets(regions, used, tag, data == "early")
        if error_hook:
            error_hook()
        if data == "late":
            self.send(tag, packets, duplicate=0.02)
        slot.uci = [indices[position] for position in uci_positions if position < len(indices)]
        names = {sm.DESC_SLOT_OPEN: "slot_open", sm.DESC_DCI: "dci", sm.DESC_PBCH: "pbch",
                 sm.DESC_UCI: "uci", sm.DESC_SLOT_CLOSE: "slot_close"}
        for value in descriptors[:len(indices)]:
            self.count(f"descriptors {names.get(sm.get(value, 0, 4), 'of unknown kind')}")
        if close_position is not None and close_position < len(indices):
            slot.done_index = indices[close_position]
        if not close:
            self.unclosed = slot
        if fail_at is None:
            self.pending.append(slot)
        self.count("slots")
        return slot

    def flood(self):
        """More candidates than the table holds, with no data, in a slot whose deadline frees them.

        Every candidate is late, whether admitted before the expiry or after
        it, so the order in which the table fills and drains is free. The
        consumer stops for a while as the last piece goes in, and admission is
        not checked until it resumes.
        """
        case = self.case
        group = SOAK_GROUPS[self.slot_count % 2]
        self.slot_count += 1
        regions = sorted(int(r) for r in self.rng.choice(group, self.pick(1, 2), replace=False))
        number = self.number
        self.number += 1
        self.wait_pending(keep=1)
        descriptors = [sm.slot_open_desc(number, self.pick(1500, 3000), sum(1 << r for r in regions),
                                         tag=self.pick(0, 255))]
        count = self.pick(66, 75)
        for position in range(count):
            region = regions[position % len(regions)]
            unit = (position // len(regions)) % SOAK_REGIONS[region][1]
            # A differs between candidates on one unit, so no two share a decode
            A = 12 + position // (len(regions) * SOAK_REGIONS[region][1])
            descriptors.append(sm.dci_desc(self.pick(0, 255), region, unit, 1, [A], self.rnti_set(self.pick(1, 4))))
        for _ in range(self.pick(0, 3)):
            descriptors.insert(self.pick(1, len(descriptors)), self.bad_candidate(regions))
        descriptors.append(sm.slot_close_desc(number, tag=self.pick(0, 255)))
        if self.unclosed is not None:
            self.unclosed.done_index = case.next_index
            self.unclosed = None
        slot = SoakSlot(number, regions)
        position = 0
        while position < len(descriptors):
            size = min(self.pick(20, 40), len(descriptors) - position)
            indices = case.ring(*descriptors[position:position + size])
            position += size
            if position < len(descriptors):
                case.publish()
        case.step("consumer", 0)
        case.publish(wait_admission=False)
        case.wait(self.pick(1000, 2500))
        case.step("consumer", 1)
        # The model frees its full table only at the expiry
        case.model.expire(case.model.slot_of(number))
        case.step("waitcons", case.entry(case.model.job_cons))
        case.confirmed_cons = case.model.job_cons
        slot.done_index = indices[-1]
        self.pending.append(slot)
        self.count("table floods")
        self.count("flood candidates", count)
        self.count("slots")

    # Epochs and their endings

    def traffic(self, slots, flood=False):
        case = self.case
        flood_at = self.pick(0, slots - 1) if flood else -1
        for position in range(slots):
            if position == flood_at:
                self.flood()
            self.slot(close=position == slots - 1 or not self.chance(0.12))
            if self.chance(0.25):
                case.ctrl(CTRL_ENABLE | (CTRL_EARLY_TERM if self.chance(0.5) else 0))
                self.count("early termination changes")
            if self.chance(0.2):
                case.step("consumer", 0)
                case.wait(self.pick(300, 2000))
                case.step("consumer", 1)
                self.count("result consumer pauses")

    def end_job_halt(self):
        """A job ring read fails inside a new slot or at its slot_open, and the ring halts there."""
        case = self.case
        self.slot(timing="never", data="early", fail_at=True)
        case.step("done")
        model = case.model
        case.read(REG_STATUS, STATUS_JOB_HALTED | len(model.open_slots()) << 16,
                  STATUS_JOB_HALTED | STATUS_RES_HALTED | 0x0003_7F00)
        case.read(REG_JOB_CONS, case.entry(self.failed))
        case.read(REG_RES_PROD, len(model.expects) % self.res_size)
        self.check_registers(extra_cause=ERR_JOB_READ)
        case.step("norecords", 600)
        case.step("waitpkt")
        self.close_epoch("soft_quiet")

    def end_result_halt(self):
        """Every result ring write fails from a point in mid-traffic, and the records back up."""
        case = self.case
        base = RES_BASE + 0x1000 * self.epoch

        def fail_writes():
            case.step("axierr", 1, hex_of(base, 40), hex_of(base + 32 * self.res_size, 40))
            self.count("result ring write errors")

        # The soft reset follows the halt closely, so decodes are still running
        self.slot(timing="never", data="late", error_hook=fail_writes)
        case.step("waitreg", hex_of(REG_STATUS, 12), hex_of(STATUS_RES_HALTED, 32),
                  hex_of(STATUS_RES_HALTED, 32))
        case.read(REG_ERR_CAUSE, ERR_RES_WRITE, ERR_RES_WRITE)
        case.step("norecords", self.pick(100, 600))
        case.step("waitpkt")
        self.close_epoch("soft")

    def end_hard_reset(self):
        self.slot()
        self.case.wait(self.pick(0, 2000))
        self.close_epoch("hard")

    def end_drain(self):
        """Every record in, then the block must be idle."""
        case = self.case
        self.wait_pending(keep=0)
        case.step("done")
        case.read(REG_JOB_CONS, case.entry(case.model.job_cons))
        case.read(REG_RES_PROD, len(case.model.expects) % self.res_size)
        case.read(REG_STATUS, 0, STATUS_IDLE_MASK)
        self.check_registers()
        self.close_epoch("end")


def soak(seed, fast_nodes=True, adaptive_list=False, history=False, segments=False):
    run = Soak(seed, fast_nodes, adaptive_list, history, segments)
    endings = list(SOAK_ENDINGS)
    run.rng.shuffle(endings)
    flood_epoch = run.pick(0, len(endings))
    after = None
    for epoch, ending in enumerate(endings + ["drain"]):
        run.start_epoch(after, flood=epoch == flood_epoch)
        run.traffic(2 if ending != "drain" else 3, flood=epoch == flood_epoch)
        getattr(run, f"end_{ending}")()
        after = "hard" if ending == "hard_reset" else "soft"
    run.case.head.append("# mix: " + ", ".join(f"{name} {count}" for name, count in sorted(run.tally.items())))
    return run.case



def hard_reset_at_record():
    """One-edge hard resets that start at the edge of a record write response, whose
    record still belongs to the epoch the reset ends."""
    case = Case("hard_reset_at_record", 44)
    for name, value in (("axi_latency", 30), ("axi_gap", 10), ("uplink_ready", 100)):
        case.knob(name, value)
    tag = 0xC0
    for round_number, response in enumerate((1, 2)):
        if round_number:
            case.read(0x000, ID_VALUE)
        case.setup([(0, 64)])
        jobs = [(12, 105), (19, 180), (12, 105), (19, 400)]
        addresses = payload_addresses(len(jobs), PAYLOAD_BASE + 0x2000 + 0x400 * round_number)
        case.ring(*uci_jobs(case, jobs, tag, addresses))
        tag += len(jobs)
        case.publish(wait_admission=False)
        case.hard_reset(1, at_response=response)
        case.step("norecords", 200)

    # The block works on after the resets
    case.read(0x000, ID_VALUE)
    case.setup([(0, 64)])
    jobs = [(12, 105), (19, 180)]
    indices = case.ring(*uci_jobs(case, jobs, tag, payload_addresses(len(jobs), PAYLOAD_BASE + 0x3000)))
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])
    case.finish()
    return case


def stall_hard_reset():
    """One-edge hard resets that meet stalled transfers: an uplink beat held by TREADY,
    then a record write and a descriptor read held by the memory's ready signals."""
    case = Case("stall_hard_reset", 45)
    case.setup([(0, 64)])
    case.knob("uplink_ready", 50)
    jobs = [(100, 8192), (19, 2000)]
    indices = case.ring(*uci_jobs(case, jobs, 0xE0, payload_addresses(len(jobs))))
    case.publish(wait_admission=False)
    case.step("waitbeats", indices[0], 400)
    case.knob("uplink_ready", 0)
    case.wait(30)
    case.hard_reset(1)
    # The sink counts the cut packet at the edge after the reset
    case.wait(10)
    case.step("cutcheck", 1)

    # The record of a short job waits on the write channels
    case.knob("uplink_ready", 100)
    case.read(0x000, ID_VALUE)
    case.setup([(0, 64)])
    first = case.ring(*uci_jobs(case, [(12, 21)], 0xE8, payload_addresses(1, PAYLOAD_BASE + 0x3000)))
    case.publish(wait_admission=False)
    case.step("waituplink", first[0], 5000)
    case.knob("axi_ready", 0)
    case.wait(200)
    case.hard_reset(1)
    case.knob("axi_ready", 100)

    # The descriptor read waits on the read address channel
    case.read(0x000, ID_VALUE)
    case.setup([(0, 64)])
    case.knob("axi_ready", 0)
    case.ring(*uci_jobs(case, [(19, 180)], 0xF0, payload_addresses(1, PAYLOAD_BASE + 0x3200)))
    case.publish(wait_admission=False)
    case.wait(30)
    case.hard_reset(1)
    case.knob("axi_ready", 100)

    # The block works on after the resets
    case.read(0x000, ID_VALUE)
    case.setup([(0, 64)])
    jobs = [(100, 500), (19, 180)]
    indices = case.ring(*uci_jobs(case, jobs, 0xF8, payload_addresses(len(jobs), PAYLOAD_BASE + 0x3400)))
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])
    case.step("cutcheck", 1)
    case.finish()
    return case


def soak_hard_reset(fast_nodes=True):
    """The third epoch of soak seed 13 alone from reset. It ends in a one-cycle hard reset
    in mid-traffic, and the case waits 20 cycles after it."""
    case = soak(13, fast_nodes)
    case.name = "soak_13_hard_reset" + ("" if fast_nodes else "_standard")
    case.head = []
    case.epochs = [case.epochs[2] + ["wait 20"]]
    return case


# Release review: region moves, expiry, outcomes, ring errors, table entries and region release

def move_region(case, region, base, count):
    case.write(REG_REGION0 + 4 * region, base | (count << 16))
    case.model.set_region(region, base, count)


def review_region_move(moved=True):
    name = "review_region_move" if moved else "review_region_control"
    # The deadline ends a candidate whose units never turn valid, and the
    # model treats it as no deadline, so such a candidate fails as late
    deadline = 20000
    case = Case(name, 61, deadline_never=deadline)
    case.setup([(0, 8), (8, 8), (200, 8)], enable=False)

    def slot(number, mask, candidates):
        """candidates: (region, unit, AL, units); every one has A = 39 and its own RNTI."""
        descriptors = [sm.slot_open_desc(number, deadline, mask)]
        for position, (region, unit, al, rnti) in enumerate(candidates):
            descriptors.append(sm.dci_desc(position, region, unit, al, [39], [rnti]))
        descriptors.append(sm.slot_close_desc(number))
        return case.ring(*descriptors)

    def quiet():
        case.ctrl(0)
        case.wait(50)
        case.read(REG_STATUS, 0, 0x0003_7F0F)

    # Round 1: REGION0 moves away first, then REGION1 takes its old base.
    # Stale data of region 0 carries the new slot's tag, and another payload
    # for the same RNTI, so only the new packets decode to the right payload.
    tag = 0x31
    first, second, third = case.rnti(), case.rnti(), case.rnti()
    case.units(0, 0, tag, case.dci_units(39, first, 4)[1])
    case.units(0, 4, tag - 1, case.noise_units(2))
    case.step("waitpkt")
    case.wait(50)
    # Region 2 keeps its value, and its packets run across the writes
    case.knob("demod_gap", 60)
    case.units(2, 0, tag, case.dci_units(39, third, 4)[1])
    if moved:
        move_region(case, 0, 100, 8)
        move_region(case, 1, 0, 8)
    else:
        move_region(case, 0, 0, 8)
        move_region(case, 1, 8, 8)
    move_region(case, 2, 200, 8)
    case.knob("demod_gap", 0)
    case.ctrl(CTRL_ENABLE)
    indices = slot(0x0131, 0b110, [(1, 0, 4, first), (1, 4, 2, second), (2, 0, 4, third)])
    case.publish()
    case.units(1, 0, tag, case.dci_units(39, first, 4)[1])
    case.units(1, 4, tag, case.dci_units(39, second, 2)[1])
    case.step("waitpkt")
    case.wait_record(indices[-1])
    case.check_counters()

    # Round 2: REGION1 moves onto region 0's base first, then REGION0 moves
    # away. Stale data written through both regions must go.
    quiet()
    tag = 0x32
    first, second = case.rnti(), case.rnti()
    base0, base1 = case.model.regions[0][0], case.model.regions[1][0]
    case.units(0, 0, tag, case.dci_units(39, first, 4)[1])
    case.units(1, 0, tag - 1, case.noise_units(2))
    case.step("waitpkt")
    case.wait(50)
    if moved:
        move_region(case, 1, base0, 8)
        move_region(case, 0, base1, 8)
    else:
        move_region(case, 1, base1, 8)
        move_region(case, 0, base0, 8)
    case.ctrl(CTRL_ENABLE)
    indices = slot(0x0132, 0b011, [(1, 0, 4, first), (0, 0, 2, second)])
    case.publish()
    # The model is untimed, so the packets that complete the slot go last
    second_units = case.dci_units(39, second, 2)[1]
    case.units(0, 0, tag, second_units)
    case.units(1, 0, tag, case.dci_units(39, first, 4)[1])
    case.step("waitpkt")
    case.wait_record(indices[-1])
    case.check_counters()
    case.finish()
    for candidate in case.model.candidates:
        case.notes.append(f"ring {candidate.ring_index}: {sm.STATUS_NAMES[candidate.record[0]]}")
    return case


def keep_status(case, indices, status):
    """Narrows the model's expected records of indices to one status.

    The model allows both ok and late for every candidate of a slot whose
    deadline races its decodes. Where a measured sweep put the expiry far
    from every outcome of the slot, the case expects the status that the
    timing gives, so a wrong deadline decision fails it.
    """
    for index in indices:
        expect = case.model.expects[index]
        kept = [pair for pair in expect.alternatives if sm.get(pair[0], 4, 4) == status]
        if not kept:
            raise RuntimeError(f"{case.name}: the model gives no {sm.STATUS_NAMES[status]} record for {index}")
        expect.alternatives = kept


def expiry_job_case(name, seed, number, deadlines, fast_nodes=True, started_late=None, adaptive_list=False):
    # Each slot expires while level-16 decodes fill the engine, gather and
    # the job register, and the next slot reuses its region at once. A
    # deadline given with a count of finished decodes narrows the records to
    # ok for those and late for the rest.
    case = Case(name, seed, fast_nodes=fast_nodes, adaptive_list=adaptive_list)
    case.setup([(0, 96), (96, 96)])
    case.knob("step_limit", 100000)
    for deadline, finished in deadlines:
        tag = number & 0xFF
        descriptors = [sm.slot_open_desc(number, deadline, 1)]
        for unit in range(0, 64, 16):
            rnti = case.rnti()
            case.units(0, unit, tag, case.dci_units(140, rnti, 16)[1])
            descriptors.append(sm.dci_desc(unit, 0, unit, 16, [140], [rnti]))
        descriptors.append(sm.slot_close_desc(number))
        indices = case.ring(*descriptors)
        case.publish(wait_admission=False)
        case.wait_record(indices[-1])
        if finished is not None:
            keep_status(case, indices[1:1 + finished], sm.OK)
            keep_status(case, indices[1 + finished:-1], sm.LATE)
        number += 1

    # A slot without a deadline after the last expiry
    tag = number & 0xFF
    rnti = case.rnti()
    case.units(0, 0, tag, case.dci_units(140, rnti, 16)[1])
    indices = case.ring(sm.slot_open_desc(number, NEVER, 1), sm.dci_desc(1, 0, 0, 16, [140], [rnti]),
                        sm.slot_close_desc(number))
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])
    if started_late is not None:
        case.step("latestarted", started_late)
    case.step("cntlate")
    case.finish()
    return case


def review_expiry_job(fast_nodes=True):
    name = "review_expiry_job" if fast_nodes else "review_expiry_job_standard"
    return expiry_job_case(name, 62, 0x0240, [(1200, None), (1800, None), (2400, None)], fast_nodes)


def review_expiry_job_fast():
    # Deadlines for the fast decoder, which takes about 910 cycles for each
    # of these decodes. The first slot expires before any outcome and before
    # the fourth decode starts, the second early in the third and fourth
    # decodes and the third late in them. Each deadline is at least 100
    # cycles from one where the sweep saw a change. Only the fourth decode
    # of the first slot never starts.
    return expiry_job_case("review_expiry_job_fast", 85, 0x0250, [(800, 0), (1250, 2), (1600, 2)],
                           started_late=7)


def expiry_outcome_case(name, seed, number, sizes, sweep, fast_nodes=True, same_status=False,
                        started_late=None):
    # X and Y are the same dci and share a decode, Z has its own, and the
    # deadline is an offset from the calibrated record of Z. A sweep entry
    # with a status narrows the records to it.
    case = Case(name, seed, fast_nodes=fast_nodes)
    case.setup([(0, 16), (16, 16)])
    case.knob("step_limit", 100000)
    shared_size, own_size = sizes

    def slot(number, region, offset=None, status=None):
        tag = number & 0xFF
        shared, own = case.rnti(), case.rnti()
        case.units(region, 0, tag, case.dci_units(shared_size, shared, 1)[1])
        case.units(region, 1, tag, case.dci_units(own_size, own, 1)[1])
        deadline = NEVER if offset is None else 5000
        descriptors = [sm.slot_open_desc(number, deadline, 1 << region),
                       sm.dci_desc(1, region, 0, 1, [shared_size], [shared]),
                       sm.dci_desc(2, region, 0, 1, [shared_size], [shared]),
                       sm.dci_desc(3, region, 1, 1, [own_size], [own]),
                       sm.slot_close_desc(number)]
        indices = case.ring(*descriptors)
        if offset is not None:
            case.steps = [line for line in case.steps if not line.startswith(f"desc {indices[0]} ")]
            case.step("descd", case.entry(indices[0]), offset, hex_of(descriptors[0], 256))
        case.publish(wait_admission=False)
        case.wait_record(indices[-1])
        if same_status:
            case.step("samestatus", indices[1], indices[2])
        if status is not None:
            keep_status(case, indices[1:-1], status)
        case.wait(16)
        return indices

    calibration = slot(number, 0)
    case.step("calib", calibration[3])
    for offset, status in sweep:
        number += 1
        slot(number, number % 2, offset, status)
    if started_late is not None:
        case.step("latestarted", started_late)
    case.step("cntlate")
    case.finish()
    return case


def review_expiry_outcome(fast_nodes=True):
    name = "review_expiry_outcome" if fast_nodes else "review_expiry_outcome_standard"
    sweep = [(offset, None) for offset in range(-30, 6, 3)]
    return expiry_outcome_case(name, 63, 0x0330, (20, 20), sweep, fast_nodes)


def review_expiry_outcome_fast():
    # In fast mode the outcome of Z (A = 21) is accepted about five cycles
    # after that of X and Y (A = 60). Both decodes start about 430 cycles
    # before the calibrated record, and the outcomes count from offsets of
    # about -39 and -34. Far from both outcomes each record has one expected
    # status, and across them the sweep goes cycle by cycle with ok and late
    # both allowed. Every late record of the first six slots comes from a
    # started decode.
    sweep = [(offset, sm.LATE) for offset in (-400, -300, -200, -150, -100, -75)]
    sweep += [(offset, None) for offset in range(-55, -19)]
    sweep += [(offset, sm.OK) for offset in (-5, 10, 50, 200)]
    return expiry_outcome_case("review_expiry_outcome_fast", 86, 0x0340, (60, 21), sweep,
                               same_status=True, started_late=18)


def review_table_entries():
    case = Case("review_table_entries", 64)

    # Answered at once with the result ring full: three records in the
    # ring, one held by the writer and four waiting, so the reader stops
    # before the ninth
    case.setup([(0, 64), (64, 64)], res_size=4)
    case.step("consumer", 0)
    indices = case.ring(*[0x7 | (tag << 8) for tag in range(10)])
    case.publish(wait_admission=False)
    case.wait(3000)
    case.step("reccount", 3)
    case.read(REG_JOB_CONS, 8)
    case.read(REG_STATUS, 0, 0x7F00)
    case.step("consumer", 1)
    case.wait_record(indices[-1])
    case.soft_reset(mid_traffic=False)
    case.ctrl(0)
    case.setup([(0, 64), (64, 64)])

    # 64 candidates without data fill the table. They share one decode, to
    # keep the run short. Descriptors answered at once wait behind them, and
    # a uci too.
    number = 0x0440
    tag = number & 0xFF
    rnti = case.rnti()
    descriptors = [sm.slot_open_desc(number, NEVER, 0b11)]
    descriptors += [sm.dci_desc(position, 0, 0, 1, [20], [rnti]) for position in range(64)]
    descriptors += [0x7 | (0xE0 << 8), sm.dci_desc(0xE1, 1, 0, 3, [20], [1]),
                    sm.uci_desc(0xE2, 5, 180, PAYLOAD_BASE)]
    descriptors += uci_jobs(case, [(19, 180)], 0xE3, payload_addresses(1))
    descriptors.append(sm.slot_close_desc(number))
    indices = case.ring(*descriptors)
    case.publish(wait_admission=False)
    case.wait(1000)
    case.read(REG_JOB_CONS, 65)
    case.read(REG_STATUS, 64 << 8, 0x7F00)
    case.step("norecords", 500)
    case.units(0, 0, tag, case.dci_units(20, rnti, 1)[1])
    case.step("waitpkt")
    case.wait_record(indices[-1])
    case.read(REG_STATUS, 0, 0x7F00)

    # 63 entries held, uci jobs pass through the last one as the encoder starts them
    number += 1
    tag = number & 0xFF
    rnti = case.rnti()
    descriptors = [sm.slot_open_desc(number, NEVER, 0b01)]
    descriptors += [sm.dci_desc(position, 0, 0, 1, [20], [rnti]) for position in range(63)]
    jobs = [(19, 180), (40, 300), (12, 64), (100, 500), (20, 96), (30, 200)]
    case.ring(*descriptors)
    uci = case.ring(*uci_jobs(case, jobs, 0xC0, payload_addresses(len(jobs), PAYLOAD_BASE + 0x3000)))
    close = case.ring(sm.slot_close_desc(number))
    case.publish(wait_admission=False)
    for index in uci:
        case.wait_record(index)
    case.read(REG_STATUS, 63 << 8, 0x7F00)
    case.units(0, 0, tag, case.dci_units(20, rnti, 1)[1])
    case.step("waitpkt")
    case.wait_record(close[0])
    case.check_counters()
    case.finish()
    return case


def review_slot_done_release():
    # The slot_done write fails, and its regions are free all the same
    case = Case("review_slot_done_release", 65)
    case.setup([(0, 16), (16, 16)])
    number = 0x0570
    tag = number & 0xFF
    rnti = case.rnti()
    case.units(0, 0, tag, case.dci_units(20, rnti, 1)[1])
    indices = case.ring(sm.slot_open_desc(number, NEVER, 0b01), sm.dci_desc(1, 0, 0, 1, [20], [rnti]),
                        sm.slot_close_desc(number))
    # The result record goes to entry 0 and slot_done to entry 1
    address = RES_BASE + 32
    case.head.append(f"axierr 1 {hex_of(address, 40)} {hex_of(address + 32, 40)}")
    case.publish(wait_admission=False)
    case.wait_record(indices[1])
    case.model.expects[indices[2]].optional = True
    case.wait(2000)
    case.read(REG_STATUS, STATUS_RES_HALTED, STATUS_RES_HALTED)
    case.read(REG_RES_PROD, 1)
    case.read(REG_ERR_CAUSE, ERR_RES_WRITE, ERR_RES_WRITE)

    # A newer tag is stored, a second copy is dropped because the unit is valid
    units = case.dci_units(20, rnti, 1)[1]
    case.packet(0, 0, tag + 1, units[0], port=0)
    case.step("waitpkt")
    case.wait(50)
    case.read(REG_CNT_DROPPED, 0)
    case.packet(0, 0, tag + 1, units[0], port=1)
    case.step("waitpkt")
    case.wait(50)
    case.check_counters()
    case.soft_reset(mid_traffic=False)

    # The same slot on a clean result ring
    case.ctrl(0)
    case.setup([(0, 16), (16, 16)], res_base=RES_BASE + 0x1000)
    case.units(0, 0, tag, case.dci_units(20, rnti, 1)[1])
    indices = case.ring(sm.slot_open_desc(number, NEVER, 0b01), sm.dci_desc(1, 0, 0, 1, [20], [rnti]),
                        sm.slot_close_desc(number))
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])
    case.check_counters()
    case.finish()
    return case



def race_values(held, free, close, user, llrs):
    """CNT_DROPPED after a packet raced against its region's release and after a copy of it.

    One pair for each order the testbench tells apart: released before the
    first beat, released in flight, and stored before the release. free is the
    model after the release, and held the model before the slot_close at index
    close was admitted, so that its slot still holds the region.
    """
    free = copy.deepcopy(free)
    stored_free = free.packet(user, llrs)
    after_free = free.counters["dropped"]
    free.packet(user, llrs)

    held = copy.deepcopy(held)
    stored_held = held.packet(user, llrs)
    after_held = held.counters["dropped"]
    held.publish(close + 1)
    held.packet(user, llrs)

    released = (after_free, free.counters["dropped"])
    stored = (after_held, held.counters["dropped"])
    # In flight, the packet must pass the checks on both sides of the release
    flight = released if stored_held and stored_free else stored
    return released, flight, stored


def race_read(case, address, mask, values):
    case.step("raceread", hex_of(address, 12), hex_of(mask, 32), *(hex_of(value, 32) for value in values))


def release_race(case, number, tag, offset):
    """Slot number holds region 0 while its slot_done waits for a full result ring, and a packet
    for region 0 unit 10 with tag starts offset cycles before the RES_CONS write that lets it out."""
    case.step("consumer", 0)
    rnti = case.rnti()
    case.packet(0, 0, number & 0xFF, case.dci_units(20, rnti, 1)[1][0], port=0)
    indices = case.ring(sm.slot_open_desc(number, NEVER, 0b1), sm.dci_desc(1, 0, 0, 1, [20], [rnti]),
                        sm.slot_close_desc(number))
    held = copy.deepcopy(case.model)
    held.publish(indices[2])
    case.publish()

    # The result record fills the ring of two, and slot_done stays in the writer
    case.wait_record(indices[1])
    case.wait(200)
    case.step("reccount", 1)
    case.read(REG_RES_PROD, 1)
    case.read(REG_CNT_DROPPED, 0)

    reader = case.rnti()
    llrs = case.dci_units(20, reader, 1)[1][0]
    user = sm.demod_user(0, 10, tag)
    values = race_values(held, case.model, indices[2], user, llrs)
    case.step("race", 0, hex_of(user, 20), sm.UNIT_BEATS, hex_of(pack_llrs(llrs), 648), offset,
              hex_of(REG_RES_CONS, 12), hex_of(1, 32))
    case.wait_record(indices[2])
    case.wait(50)
    drops = [dropped for dropped, _ in values]
    race_read(case, REG_CNT_DROPPED, 0xFFFFFFFF, drops)
    race_read(case, REG_ERR_CAUSE, ERR_STREAM_DROP[0] | ERR_STREAM_DROP[1],
              [ERR_STREAM_DROP[0] if count else 0 for count in drops])
    race_read(case, REG_IRQ_STATUS, 0x4, [0x4 if count else 0 for count in drops])

    # A copy of the packet is dropped only while the first one is still valid
    case.step("pkt", 0, hex_of(user, 20), sm.UNIT_BEATS, hex_of(pack_llrs(llrs), 648))
    case.step("waitpkt")
    case.wait(50)
    drops = [dropped for _, dropped in values]
    race_read(case, REG_CNT_DROPPED, 0xFFFFFFFF, drops)
    race_read(case, REG_ERR_CAUSE, ERR_STREAM_DROP[0] | ERR_STREAM_DROP[1],
              [ERR_STREAM_DROP[0] if count else 0 for count in drops])
    case.step("racereport")
    case.model.packet(user, llrs)
    case.model.packet(user, llrs)

    # Every order leaves the unit valid with tag by now, and a slot of that tag decodes it
    case.step("consumer", 1)
    reading = 0x200 | tag
    indices = case.ring(sm.slot_open_desc(reading, NEVER, 0b1), sm.dci_desc(2, 0, 10, 1, [20], [reader]),
                        sm.slot_close_desc(reading))
    case.publish()
    case.wait_record(indices[-1])


def release_in_flight():
    # Slot 300 (tag 0x2C) is released while a packet is in flight, first one
    # of its own tag and then one of the next slot's
    case = Case("release_in_flight", 66)
    case.setup([(0, 40)], res_size=2)
    sweep = [(tag, offset) for tag in (0x2C, 0x2D) for offset in range(-12, 17)]
    for position, (tag, offset) in enumerate(sweep):
        release_race(case, 300, tag, offset)
        if position < len(sweep) - 1:
            case.soft_reset(mid_traffic=False)
    case.finish()
    return case


def pbch_mix():
    # PBCH among DCI candidates: a mixed slot, a PBCH behind two decodes in
    # flight, one that expires, and one waiting through a soft reset
    deadline = 20000
    case = Case("pbch_mix", 71, deadline_never=deadline)
    case.setup([(0, 64), (64, 64), (128, 32), (160, 32)])

    def dci(tag, allocator, al, A, noise=None):
        rnti = case.rnti()
        _, units = case.dci_units(A, rnti, al, noise=noise)
        place = allocator.take(al)
        return sm.dci_desc(tag, *place, al, [A], [rnti]), (*place, units)

    def note():
        # The model's status of each candidate, as comments at the top of the case
        for candidate in case.model.candidates:
            kind = "pbch" if candidate.kind == sm.DESC_PBCH else "dci"
            status = sm.STATUS_NAMES[candidate.record[0]] if candidate.record else "waiting"
            case.head.append(f"# slot {candidate.slot.number:04x} ring {candidate.ring_index} {kind}: {status}")

    def tighten():
        # The model leaves the cycles of a late record open, and the interface
        # gives 0 for a PBCH that ends late without a decode start
        model = case.model
        for candidate in model.candidates:
            started = any(item.started for item in candidate.decodes)
            if candidate.kind == sm.DESC_PBCH and candidate.record and candidate.record[0] == sm.LATE \
                    and not started:
                expect = model.expects[candidate.ring_index]
                expect.alternatives = [(value, sm.ALL_BITS) for value, _ in expect.alternatives]

    def send(tag, packets):
        for region, unit, units in packets:
            case.units(region, unit, tag, units)

    # Clean, noisy and noise-swamped PBCH in region 2 among DCI in region 0.
    # A second PBCH descriptor on the clean units shares its decode, and a
    # DCI of the same units, AL 8 and A 32 must not.
    number = 0x0B70
    tag = number & 0xFF
    allocator = Allocator({0: 64})
    clean, noisy, swamped = case.pbch_units(), case.pbch_units(-6.0), case.pbch_units(-14.0)
    items = [dci(0x11, allocator, 4, 39), sm.pbch_desc(0x12, 2, 0), dci(0x13, allocator, 8, 57, 0.0),
             sm.pbch_desc(0x14, 2, 8), dci(0x15, allocator, 2, 39), sm.pbch_desc(0x16, 2, 0),
             sm.dci_desc(0x17, 2, 0, 8, [32], [case.rnti()]), dci(0x18, allocator, 16, 140),
             sm.pbch_desc(0x19, 2, 16), dci(0x1A, allocator, 1, 57)]
    descriptors = [sm.slot_open_desc(number, NEVER, 0b0101)]
    packets = [(2, 0, clean[1]), (2, 8, noisy[1]), (2, 16, swamped[1])]
    for item in items:
        if isinstance(item, tuple):
            descriptors.append(item[0])
            packets.append(item[1])
        else:
            descriptors.append(item)
    descriptors.append(sm.slot_close_desc(number, tag=0x1F))
    send(tag, packets)
    mixed = case.ring(*descriptors)
    case.publish(wait_admission=False)
    case.wait_record(mixed[-1])
    case.check_counters()

    # Two level-16 decodes start, and the PBCH data goes in while neither
    # has a record, so the PBCH decode starts with both in flight
    number = 0x0B71
    tag = number & 0xFF
    allocator = Allocator({1: 64})
    first, second = dci(0x21, allocator, 16, 140), dci(0x22, allocator, 16, 140)
    _, behind = case.pbch_units()
    send(tag, [first[1], second[1]])
    written = len(case.model.expects)
    started = case.model.counters["decodes"]
    flight = case.ring(sm.slot_open_desc(number, NEVER, 0b1010), first[0], second[0],
                       sm.pbch_desc(0x23, 3, 0), sm.slot_close_desc(number, tag=0x2F))
    case.publish()
    assert case.model.counters["decodes"] == started + 2
    case.step("waitreg", hex_of(REG_CNT_DECODES, 12), hex_of(started + 2, 32), hex_of(0xFFFFFFFF, 32))
    case.read(REG_STATUS, 3 << 8, 0x7F00)
    case.step("reccount", written)
    send(tag, [(3, 0, behind)])
    case.step("waitpkt")
    assert case.model.counters["decodes"] == started + 3
    case.step("waitreg", hex_of(REG_CNT_DECODES, 12), hex_of(started + 3, 32), hex_of(0xFFFFFFFF, 32))
    case.step("reccount", written)
    case.wait_record(flight[-1])

    # The PBCH at region 2 unit 8 gets 7 of its 8 units and must end late at
    # the deadline, while the others of the slot finish long before it
    number = 0x0B72
    tag = number & 0xFF
    allocator = Allocator({0: 64})
    early, late = case.pbch_units(), case.pbch_units()
    items = [dci(0x31, allocator, 4, 57), dci(0x33, allocator, 2, 39)]
    send(tag, [items[0][1], (2, 0, early[1]), (2, 8, late[1][:7]), items[1][1]])
    written = len(case.model.expects)
    expiring = case.ring(sm.slot_open_desc(number, deadline, 0b0101), items[0][0], sm.pbch_desc(0x32, 2, 0),
                         sm.pbch_desc(0x34, 2, 8), items[1][0], sm.slot_close_desc(number, tag=0x3F))
    case.publish(wait_admission=False)
    # The slot expires deadline + 1 cycles after the admission of its
    # slot_open, which comes after the JOB_PROD write, so at deadline - 100
    # cycles after that write only the three complete candidates have records
    case.wait(deadline - 100)
    assert len(case.model.expects) == written + 3
    case.step("reccount", written + 3)
    case.model.expire(case.model.slot_of(number))
    assert case.model.status_of(expiring[3]) == sm.LATE
    # The ring read and the record write add a few dozen cycles to the expiry
    case.wait_record(expiring[3], limit=deadline + 200)
    case.wait_record(expiring[-1])
    case.step("cntlate")
    case.check_counters()

    # A PBCH without data waits in the table when the soft reset comes
    number = 0x0B73
    tag = number & 0xFF
    allocator = Allocator({1: 64})
    ahead = dci(0x41, allocator, 8, 57)
    send(tag, [ahead[1]])
    waiting = case.ring(sm.slot_open_desc(number, NEVER, 0b1010), ahead[0], sm.pbch_desc(0x42, 3, 8),
                        sm.slot_close_desc(number, tag=0x4F))
    case.publish()
    case.wait_record(waiting[1])
    assert case.model.status_of(waiting[2]) is None
    case.read(REG_STATUS, (1 << 8) | (1 << 16), 0x0003_7F00)
    case.read(REG_CNT_DECODES, case.model.counters["decodes"])
    case.step("norecords", 1000)
    note()
    tighten()
    case.soft_reset(mid_traffic=False)
    case.read(REG_STATUS, 0, 0x0003_7F0F)
    for address in (REG_JOB_CONS, REG_RES_PROD, REG_CNT_DECODES, REG_CNT_LATE, REG_ERR_CAUSE):
        case.read(address, 0)

    # Stale PBCH data lands in the free region and the next slot's open
    # drops it, so only the new slot's own data is decoded
    stale = case.pbch_units()
    case.units(3, 8, tag, stale[1])
    case.step("waitpkt")
    case.wait(50)
    number = 0x0B74
    tag = number & 0xFF
    allocator = Allocator({1: 64})
    fresh, faint = case.pbch_units(), case.pbch_units(-6.0)
    items = [dci(0x51, allocator, 4, 39), dci(0x53, allocator, 2, 57)]
    after = case.ring(sm.slot_open_desc(number, NEVER, 0b1010), sm.pbch_desc(0x50, 3, 8), items[0][0],
                      sm.pbch_desc(0x52, 3, 16), items[1][0], sm.slot_close_desc(number, tag=0x5F))
    case.publish()
    send(tag, [(3, 8, fresh[1]), items[0][1], (3, 16, faint[1]), items[1][1]])
    case.step("waitpkt")
    case.wait_record(after[-1])
    case.check_counters()
    tighten()
    case.finish()
    note()
    return case


def fast_toggle():
    """CTRL.FAST_NODES toggled inside and between slots, with two slots open and shared decodes."""
    case = Case("fast_toggle", 31, fast_nodes=True)
    case.setup([(0, 64), (64, 64), (128, 64), (192, 16)])
    case.knob("step_limit", 400000)
    allocators = {region: Allocator({region: 64}) for region in range(3)}

    def shared(number, region, first_tag):
        """Two sizes under three RNTIs, a candidate that attaches, one past four RNTIs,
        a near-identical RNTI pair and a noisy level-8 candidate of its own."""
        tag = number & 0xFF
        allocator = allocators[region]
        rntis = [case.rnti() for _ in range(4)]
        _, units = case.dci_units(57, rntis[1], 4)
        _, unit = allocator.take(4)
        case.units(region, unit, tag, units)
        descriptors = [sm.dci_desc(first_tag, region, unit, 4, [39, 57], rntis[:3]),
                       sm.dci_desc(first_tag + 1, region, unit, 4, [39, 57], [rntis[3]]),
                       sm.dci_desc(first_tag + 2, region, unit, 4, [39, 57], [0x5000])]
        _, units = case.dci_units(39, 0xFFFF, 2)
        _, pair = allocator.take(2)
        case.units(region, pair, tag, units)
        descriptors += [sm.dci_desc(first_tag + 3, region, pair, 2, [39], [0xFFFF]),
                        sm.dci_desc(first_tag + 4, region, pair, 2, [39], [0xFFFE])]
        _, units = case.dci_units(57, rntis[2], 8, noise=1.0)
        _, noisy = allocator.take(8)
        case.units(region, noisy, tag, units)
        descriptors.append(sm.dci_desc(first_tag + 5, region, noisy, 8, [57], [rntis[2]]))
        return descriptors, (unit, rntis)

    def attach(region, first_tag, common):
        """A candidate that joins the pending decode of the first group, and one of its own."""
        unit, rntis = common
        _, units = case.dci_units(39, rntis[0], 2)
        _, own = allocators[region].take(2)
        return [sm.dci_desc(first_tag, region, unit, 4, [39, 57], [rntis[0], rntis[2]]),
                sm.dci_desc(first_tag + 1, region, own, 2, [39], [rntis[0]])], (own, units)

    def telling(number, region, first_tag):
        """A level-16 candidate whose record differs between the modes. Its LLRs sit at 31
        with a quarter of the signs flipped, so the standard decoder's internal LLRs clip
        where the fast nodes' sums do not."""
        E = 16 * sm.UNIT_LLRS
        rnti = case.rnti()
        for _ in range(200):
            payload = case.rng.integers(0, 2, 57)
            bits = encode_dci(payload, rnti, E)
            units = case.coded_units(bits, 16, magnitude=np.full(E, 31))
            units = np.where(case.rng.random(units.shape) < 0.25, -units, units)
            llrs = units.reshape(-1)
            standard = decode(llrs, 57, E, DCI, [rnti])
            fast = decode(llrs, 57, E, DCI, [rnti], fast=True)
            if (standard.ok_mask, standard.metric) != (fast.ok_mask, fast.metric):
                break
        else:
            raise RuntimeError(f"{case.name}: no level-16 candidate tells the modes apart")
        _, unit = allocators[region].take(16)
        case.units(region, unit, number & 0xFF, units)
        return sm.dci_desc(first_tag, region, unit, 16, [57], [rnti])

    enable = CTRL_ENABLE
    fast = CTRL_ENABLE | CTRL_FAST_NODES

    # Slot A opens fast, and the mode is cleared while its decodes wait for its close
    first, common = shared(0x190, 0, 0x10)
    bad = sm.dci_desc(0x1F, 0, 60, 3, [39], [0x4601])
    case.ring(sm.slot_open_desc(0x190, NEVER, 1 << 0), *first, telling(0x190, 0, 0x1E), bad)
    case.publish()
    case.write(REG_CTRL, enable)
    more, (own, units) = attach(0, 0x20, common)
    case.units(0, own, 0x90, units)
    case.ring(*more, sm.slot_close_desc(0x190, tag=0x2F))

    # Slot B opens with the mode off while A decodes, and the mode is set again inside it
    first, common = shared(0x191, 1, 0x30)
    case.ring(sm.slot_open_desc(0x191, NEVER, 1 << 1), *first, telling(0x191, 1, 0x3E))
    case.publish()
    case.write(REG_CTRL, fast)
    more, (own, units) = attach(1, 0x40, common)
    case.units(1, own, 0x91, units)
    # A candidate between slots has no slot
    stray = sm.dci_desc(0x4F, 1, 0, 4, [39], [0x4601])
    case.ring(*more, sm.slot_close_desc(0x191, tag=0x4E), stray)

    # Slot C takes the mode set inside B, and waits for a free slot context
    first, _ = shared(0x192, 2, 0x50)
    last = case.ring(sm.slot_open_desc(0x192, NEVER, 1 << 2), *first, telling(0x192, 2, 0x5E),
                     sm.slot_close_desc(0x192, tag=0x5F))
    case.publish()
    case.step("waitpkt")
    case.wait_record(last[-1])

    # Between slots: D decodes with the mode off, E opens fast and expires at once
    case.write(REG_CTRL, enable)
    rnti = case.rnti()
    _, units = case.dci_units(39, rnti, 2)
    case.units(3, 0, 0x93, units)
    case.ring(sm.slot_open_desc(0x193, NEVER, 1 << 3), sm.dci_desc(0x60, 3, 0, 2, [39], [rnti]),
              sm.dci_desc(0x61, 3, 0, 2, [39], [rnti ^ 1]), sm.slot_close_desc(0x193, tag=0x6F))
    case.publish()
    case.write(REG_CTRL, fast)
    last = case.ring(sm.slot_open_desc(0x194, 0, 1 << 3), sm.dci_desc(0x70, 3, 4, 2, [39], [rnti]),
                     sm.dci_desc(0x71, 3, 4, 2, [39], [rnti]), sm.slot_close_desc(0x194, tag=0x7F))
    case.publish()
    case.step("waitpkt")
    case.wait_record(last[-1])
    case.check_counters()
    case.finish()
    for slot in case.model.slots:
        case.notes.append(f"slot {slot.number:#x}: mode {int(slot.fast_nodes)}")
    return case


# Fast-node mode at the top level

def fast_deadline():
    """Expiry swept through two level-16 fast decodes in the engine's two frames.

    A calibration slot gives the cycles from the ring write to the second
    level-16 record, and the deadline of every later slot is set from it, in
    steps of 20 cycles over the last 1,000 cycles before that record and then
    in steps of 3 across it.
    """
    case = Case("fast_deadline", 81)
    case.setup([(0, 64), (64, 64)])
    case.knob("step_limit", 400000)
    mix = [(16, 140), (16, 140), (4, 57)]
    calibration = deadline_slot(case, 0x0810, 0, NEVER, mix)
    case.step("calib", calibration[2])
    number = 0x0811
    for offset in list(range(-1000, -40, 20)) + list(range(-40, 4, 3)):
        deadline_slot(case, number, number % 2, 5000, mix, calibrated=offset)
        number += 1
    # Records that are late with a nonzero cycles field come from decodes that had started
    case.step("latestarted", 10)
    case.step("cntlate")
    case.finish()
    return case


def telling_units(case, kind, rnti=None, A=57, al=16, tries=300):
    """Units whose fast-mode record differs from the standard one: LLRs at 31 with a quarter of
    the signs flipped, where the standard decoder's internal LLRs clip and the node sums do not."""
    for _ in range(tries):
        if kind == PBCH:
            E, bits, rntis = sm.PBCH_E, encode_pbch(case.rng.integers(0, 2, sm.PBCH_A)), [0]
            A, al = sm.PBCH_A, sm.PBCH_UNITS
        else:
            E, rntis = sm.UNIT_LLRS * al, [rnti]
            bits = encode_dci(case.rng.integers(0, 2, A), rnti, E)
        units = case.coded_units(bits, al, magnitude=np.full(E, 31))
        units = np.where(case.rng.random(units.shape) < 0.25, -units, units)
        llrs = units.reshape(-1)[:E]
        standard = decode(llrs, A, E, kind, rntis)
        fast = decode(llrs, A, E, kind, rntis, fast=True)
        if (standard.ok_mask, standard.metric) != (fast.ok_mask, fast.metric):
            return units
    raise RuntimeError(f"{case.name}: no candidate tells the modes apart")


def fast_pbch():
    """PBCH in fast mode: clean, noisy, swamped, shared and one whose record tells the modes apart,
    then the same PBCH data in a slot opened with the mode cleared."""
    case = Case("fast_pbch", 82)
    case.setup([(0, 64), (64, 40)])
    pbch = {"clean": case.pbch_units()[1], "noisy": case.pbch_units(-6.0)[1],
            "swamped": case.pbch_units(-14.0)[1], "telling": telling_units(case, PBCH)}
    places = {name: 8 * position for position, name in enumerate(pbch)}
    dci_items = [(4, 39), (16, 140), (2, 57)]
    dci_units = [(al, A, rnti, case.dci_units(A, rnti, al)[1])
                 for al, A, rnti in ((al, A, case.rnti()) for al, A in dci_items)]

    for number, fast in ((0x0B80, True), (0x0B81, False), (0x0B82, True)):
        if fast != case.fast_nodes:
            case.set_mode(fast)
        tag = number & 0xFF
        allocator = Allocator({0: 64})
        descriptors = [sm.slot_open_desc(number, NEVER, 0b11)]
        for position, name in enumerate(pbch):
            case.units(1, places[name], tag, pbch[name])
            descriptors.append(sm.pbch_desc(0x10 + position, 1, places[name]))
            if position < len(dci_units):
                al, A, rnti, units = dci_units[position]
                region, unit = allocator.take(al)
                case.units(region, unit, tag, units)
                descriptors.append(sm.dci_desc(0x20 + position, region, unit, al, [A], [rnti]))
        # A second descriptor on the clean units shares its decode
        descriptors.append(sm.pbch_desc(0x1F, 1, places["clean"]))
        descriptors.append(sm.slot_close_desc(number, tag=0x2F))
        indices = case.ring(*descriptors)
        case.publish(wait_admission=False)
        case.wait_record(indices[-1])
        case.wait(16)
    case.check_counters()
    case.finish()
    for candidate in case.model.candidates:
        kind = "pbch" if candidate.kind == sm.DESC_PBCH else "dci"
        case.notes.append(f"slot {candidate.slot.number:04x} ring {candidate.ring_index} {kind}: "
                          f"{sm.STATUS_NAMES[candidate.record[0]]} metric {sm.get(candidate.record[1], 72, 10)}")
    return case


def fast_rnti_pair():
    """Identical candidates under 0xFFFF and 0xFFFE, which differ in the last CRC bit only,
    share one fast decode, noiseless and noisy, with each RNTI sent and listed first."""
    case = Case("fast_rnti_pair", 83)
    case.setup([(0, 64)])
    number = 0x0C80
    tag = number & 0xFF
    allocator = Allocator({0: 64})
    descriptors = [sm.slot_open_desc(number, NEVER, 1)]
    position = 0
    for first, second in ((0xFFFF, 0xFFFE), (0xFFFE, 0xFFFF)):
        for A, al in ((12, 1), (39, 2), (57, 4), (57, 8)):
            for noise in (None, 0.0):
                _, units = case.dci_units(A, first, al, noise=noise)
                region, unit = allocator.take(al)
                case.units(region, unit, tag, units)
                descriptors.append(sm.dci_desc(position, region, unit, al, [A], [first]))
                descriptors.append(sm.dci_desc(position + 1, region, unit, al, [A], [second]))
                position += 2
    descriptors.append(sm.slot_close_desc(number))
    indices = case.ring(*descriptors)
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])
    assert case.model.counters["shared"] == position // 2
    case.check_counters()
    case.finish()
    for candidate in case.model.candidates:
        case.notes.append(f"ring {candidate.ring_index} rnti {candidate.rntis[0]:04x}: "
                          f"{sm.STATUS_NAMES[candidate.record[0]]}")
    return case


# (AL, A) of codes whose first CRC bit in decoding order lies inside a rate-1 or SPC node
CRC_FAIL_CODES = ((1, 57), (1, 39), (2, 57), (2, 100))


def first_crc_node(code, A):
    """The first CRC leaf in decoding order and the fast node holding it, as (leaf, stage, first, type)."""
    leaf = int(min(position for k, position in enumerate(code.info) if code.order[k] >= A))
    for stage, first, kind in fast_nodes_walk(code.frozen, code.n):
        if stage >= 2 and first <= leaf < first + (1 << stage):
            return leaf, stage, first, kind
    raise RuntimeError("no node holds the first CRC leaf")


def dead_at_first_crc(case, code, al, A, rnti, list_size, rounds, batch_size):
    """Noise-only units whose fast decode at list_size has a full list and loses every path at the
    first CRC bit, with their LLRs, in the order drawn. Draws stop when the caller stops."""
    leaf = first_crc_node(code, A)[0]
    E = sm.UNIT_LLRS * al

    class Watch(ListDecoder):
        def apply_bit(self, position, bits, stop_leaf=None):
            original = super().apply_bit(position, bits, stop_leaf)
            if position == leaf:
                self.dead = ~self.alive[:, :self.active, :].any(axis=(1, 2))
                self.full = self.active == self.list_size
            return original

    for _ in range(rounds):
        batch = [case.noise_units(al) for _ in range(batch_size)]
        e = np.stack([units.reshape(-1)[:E] for units in batch])
        watch = Watch(code, A, DCI, [rnti], list_size=list_size, fast=True)
        watch.run(recover_fixed(clamp_input(e), code))
        for frame in np.flatnonzero(watch.dead & watch.full):
            yield batch[frame], e[frame]


def first_crc_failures(case, al, A, rnti, count):
    """Noise-only units of a fast decode in which all eight paths fail at the first CRC bit."""
    code = downlink_code(A, sm.UNIT_LLRS * al)
    leaf, stage, first, kind = first_crc_node(code, A)
    if kind not in (NODE_RATE1, NODE_SPC):
        raise RuntimeError(f"the first CRC leaf of A = {A}, AL {al} is not in a rate-1 or SPC node")
    E = sm.UNIT_LLRS * al
    found = []
    for units, llrs in dead_at_first_crc(case, code, al, A, rnti, 8, 200, 64):
        outcome = decode(llrs, A, E, DCI, [rnti], et=True, fast=True)
        assert outcome.et_leaf == first + (1 << stage) - 1 and outcome.ok_mask == 0
        found.append(units)
        if len(found) == count:
            return found
    raise RuntimeError(f"{case.name}: too few first-CRC failures for A = {A}, AL {al}")


def sites_slot(case, number, sites):
    """One slot holding region 0 with a single-size candidate for each site (level, A, RNTI,
    unit LLRs), published and run until its last record; gives the slot's ring indices."""
    tag = number & 0xFF
    allocator = Allocator({0: 64})
    descriptors = [sm.slot_open_desc(number, NEVER, 1)]
    for position, (al, A, rnti, units) in enumerate(sites):
        region, unit = allocator.take(al)
        case.units(region, unit, tag, units)
        descriptors.append(sm.dci_desc(position, region, unit, al, [A], [rnti]))
    descriptors.append(sm.slot_close_desc(number))
    indices = case.ring(*descriptors)
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])
    return indices


def fast_crc_fail():
    """Fast decodes whose paths all fail at the first CRC bit inside a rate-1 or SPC node, in a
    slot with early termination on and again with it off. The record of each such decode must
    come sooner with early termination."""
    case = Case("fast_crc_fail", 84, early_term=True)
    case.setup([(0, 64)])
    sites = []
    for al, A in CRC_FAIL_CODES:
        rnti = case.rnti()
        for units in first_crc_failures(case, al, A, rnti, 2):
            sites.append((al, A, rnti, units))
    for number, early_term, group in ((0x0D80, True, GROUP_FAST), (0x0D81, False, GROUP_STANDARD)):
        if early_term != case.early_term:
            case.early_term = early_term
            case.ctrl(CTRL_ENABLE)
        indices = sites_slot(case, number, sites)
        for index in indices[1:-1]:
            assert case.model.status_of(index) == sm.NODCI
            case.step("measure", index, group)
        case.wait(16)
    case.step("faster", GROUP_FAST, GROUP_STANDARD, "first-CRC-failure-record-cycles-early-termination-on-against-off")
    case.finish()
    return case


# Candidates whose records differ between the modes. Each row is the kind, AL,
# sizes (the last one is sent), E (0 for the AL's own), whether a second RNTI is
# listed ahead of the sent one, the Es/N0 in dB around which the search runs,
# and how many to keep.
DIFFER_SITES = (
    (DCI, 16, (140,), 0, False, -7.0, 1),
    (DCI, 16, (57,), 1200, True, -9.5, 1),
    (DCI, 16, (39,), 0, False, -12.0, 1),
    (DCI, 8, (57,), 0, True, -7.5, 2),
    (PBCH, 8, (32,), 0, False, -10.0, 2),
    (DCI, 4, (140,), 0, False, -0.5, 2),
    (DCI, 4, (39, 57), 0, False, -5.0, 2),
    (DCI, 4, (39,), 0, True, -6.0, 2),
    (DCI, 2, (57,), 0, True, -1.0, 4),
    (DCI, 2, (100,), 0, False, 2.0, 3),
    (DCI, 2, (80,), 0, False, 1.0, 4),
    (DCI, 2, (39,), 150, False, 0.0, 3),
    (DCI, 1, (12,), 0, False, -1.5, 7),
    (DCI, 1, (20,), 0, False, 0.0, 5),
    (DCI, 1, (39,), 0, True, 2.5, 3),
)
DIFFER_OFFSETS = (0.0, -1.0, 1.0, -0.5, 0.5)
DIFFER_BATCH = 64
# Four times the LLR scale of the error-rate runs, as from a demodulator that
# overrates its symbols, so many LLRs sit at 31 and the standard decoder's
# internal LLRs clip where the fast nodes' sums and splits do not
DIFFER_LLR_SCALE = 16.0
DIFFER_PATIENCE = 8
DIFFER_FAST_ONLY, DIFFER_METRIC, DIFFER_STANDARD_ONLY = range(3)
DIFFER_REGION_UNITS = 112
DIFFER_SLOTS = 3


def candidate_record(results, sizes, rntis, frame):
    """The fields of a candidate's record that its decodes decide (Interface specification,
    Deduplication and RNTIs): the ok with the smallest metric, then the first size, then the
    lowest RNTI slot."""
    best = None
    for size_index, result in enumerate(results):
        mask = int(result["ok_mask"][frame])
        for rnti_slot in range(len(rntis)):
            if mask >> rnti_slot & 1:
                rank = (int(result["metric"][frame]), size_index, rnti_slot)
                if best is None or rank < best[0]:
                    best = (rank, result)
    if best is None:
        return sm.NODCI, rntis[0], sizes[0], 0, ()
    (metric, size_index, rnti_slot), result = best
    return sm.OK, rntis[rnti_slot], sizes[size_index], metric, tuple(int(bit) for bit in result["payload"][frame])


def difference_kind(fast, standard):
    """How two records of one candidate differ, from the commonest kind to the rarest."""
    if fast[0] == standard[0] == sm.OK:
        return DIFFER_METRIC
    return DIFFER_FAST_ONLY if fast[0] == sm.OK else DIFFER_STANDARD_ONLY


@functools.lru_cache(maxsize=None)
def differing_sites(seed=85):
    """Noisy candidates of DIFFER_SITES whose fast-mode record differs from the standard one,
    as (kind, AL, sizes, E, RNTIs, units), searched by decoding batches in both modes."""
    rng = np.random.default_rng(seed)
    sites = []
    for kind, al, sizes, E, two_rntis, esn0, count in DIFFER_SITES:
        E = E or sm.UNIT_LLRS * al
        rntis = (0,) if kind == PBCH else tuple(int(rnti) for rnti in rng.integers(1, 0xFFF0, 1 + two_rntis))
        kept = fast_only = 0
        for attempt in range(60):
            payloads = rng.integers(0, 2, (DIFFER_BATCH, sizes[-1]))
            if kind == PBCH:
                bits = np.stack([encode_pbch(payload) for payload in payloads])
            else:
                bits = np.stack([encode_dci(payload, rntis[-1], E) for payload in payloads])
            noise = esn0 + DIFFER_OFFSETS[attempt % len(DIFFER_OFFSETS)]
            e = quantise(qpsk_soft(bits, noise, rng), DIFFER_LLR_SCALE)
            records = {}
            for fast in (False, True):
                results = [decode_batch(e, A, E, kind, list(rntis), fast=fast)[1] for A in sizes]
                records[fast] = [candidate_record(results, sizes, rntis, frame) for frame in range(len(e))]
            # Rarer kinds of difference first, and in the first batches at most half of a
            # row's candidates of the common kind (fast ok, standard nodci)
            kinds = {frame: difference_kind(records[True][frame], records[False][frame])
                     for frame in range(len(e)) if records[True][frame] != records[False][frame]}
            for frame in sorted(kinds, key=lambda frame: -kinds[frame]):
                if kinds[frame] == DIFFER_FAST_ONLY:
                    if attempt < DIFFER_PATIENCE and 2 * (fast_only + 1) > count:
                        continue
                    fast_only += 1
                llrs = rng.integers(-31, 32, sm.UNIT_LLRS * al)
                llrs[:E] = e[frame]
                sites.append((kind, al, sizes, E, rntis, llrs.reshape(al, sm.UNIT_LLRS)))
                kept += 1
                if kept == count:
                    break
            if kept == count:
                break
        else:
            raise RuntimeError(f"too few candidates that tell the modes apart at AL {al}, sizes {sizes}, E {E}")
    return tuple(sites)


def differ_case(fast_nodes):
    """The candidates of differing_sites() in three slots of the given mode, each slot in a region
    of its own, every candidate with units of its own so that no decode is shared."""
    case = Case("fast_differ" if fast_nodes else "fast_differ_standard", 85, fast_nodes=fast_nodes)
    case.setup([(DIFFER_REGION_UNITS * region, DIFFER_REGION_UNITS) for region in range(DIFFER_SLOTS)])
    ordered = sorted(differing_sites(), key=lambda site: -site[1])
    for number in range(DIFFER_SLOTS):
        slot_number = 0x0E80 + number
        tag = slot_number & 0xFF
        allocator = Allocator({number: DIFFER_REGION_UNITS})
        descriptors = [sm.slot_open_desc(slot_number, NEVER, 1 << number)]
        for position, (kind, al, sizes, E, rntis, units) in enumerate(ordered[number::DIFFER_SLOTS]):
            region, unit = allocator.take(al)
            case.units(region, unit, tag, units)
            if kind == PBCH:
                descriptors.append(sm.pbch_desc(0x10 + position, region, unit))
            else:
                explicit = 0 if E == sm.UNIT_LLRS * al else E
                descriptors.append(sm.dci_desc(0x10 + position, region, unit, al, list(sizes), list(rntis),
                                               E=explicit))
        descriptors.append(sm.slot_close_desc(slot_number, tag=0x7F))
        indices = case.ring(*descriptors)
        case.publish(wait_admission=False)
        case.wait_record(indices[-1])
        case.wait(16)
    case.check_counters()
    case.finish()
    return case


def fast_differ(fast_nodes=True):
    """Noisy candidates of every AL, PBCH, two sizes and two RNTIs whose records differ between the
    modes in more than the mode bit. The case of the other mode is built too, and every candidate's
    record must differ from its record there outside the mode and cycles fields."""
    case = differ_case(fast_nodes)
    other = {candidate.ring_index: candidate for candidate in differ_case(not fast_nodes).model.candidates}
    decided = sm.ALL_BITS & ~sm.field_mask(sm.F_MODE, sm.F_CYCLES)
    differing = 0
    for candidate in case.model.candidates:
        mine, theirs = candidate.record, other[candidate.ring_index].record
        fast, standard = (mine, theirs) if fast_nodes else (theirs, mine)
        fields = [name for name, field in (("status", sm.F_STATUS), ("rnti", sm.F_RNTI), ("A", sm.F_A),
                                           ("metric", sm.F_METRIC), ("payload", sm.F_PAYLOAD))
                  if sm.get(fast[1], *field) != sm.get(standard[1], *field)]
        differing += (mine[1] ^ theirs[1]) & decided != 0
        item = candidate.decodes[-1]
        case.head.append(f"# slot {candidate.slot.number:04x} ring {candidate.ring_index} AL {item.al} "
                         f"A {'/'.join(str(A) for A in candidate.sizes)} E {item.E} RNTIs {len(candidate.rntis)}: "
                         f"fast {sm.STATUS_NAMES[fast[0]]} metric {sm.get(fast[1], *sm.F_METRIC)}, "
                         f"standard {sm.STATUS_NAMES[standard[0]]} metric {sm.get(standard[1], *sm.F_METRIC)}, "
                         f"differing {' '.join(fields)}")
    if differing != len(differing_sites()) or differing < 40:
        raise RuntimeError(f"{case.name}: {differing} records tell the modes apart")
    return case


# Adaptive list decoding at the top level

RETRY_NOISE = {1: (-1.0, 3.0), 2: (-3.0, 1.0), 4: (-5.0, 0.0), 8: (-7.0, -2.0), 16: (-9.0, -4.0)}


def needs_second_pass(llrs, A, E, kind, rntis, fast_nodes):
    outcome = decode(llrs, A, E, kind, rntis, fast=fast_nodes, adaptive=True)
    return bool(outcome.ok_mask) and outcome.second_pass


def second_pass_units(case, al, A, rntis, fast_nodes=True, kind=DCI, linked=False, tries=60):
    """Units of a candidate whose first pass finds no path passing and whose second pass does.

    The search sends the coded bits through noise drawn over a range of
    Es/N0 and keeps the first batch member that the adaptive decode passes
    at the full list only. A linked candidate gets two weaker copies.
    """
    if kind == PBCH:
        A, E, al, rntis = sm.PBCH_A, sm.PBCH_E, sm.PBCH_UNITS, [0]
        low, high = -10.0, -5.0
    else:
        E = sm.UNIT_LLRS * al
        low, high = RETRY_NOISE[al]
    if linked:
        low, high = low - 3.0, high - 3.0
    for _ in range(tries):
        if kind == PBCH:
            bits = encode_pbch(case.rng.integers(0, 2, A))
        else:
            bits = encode_dci(case.rng.integers(0, 2, A), rntis[0], E)
        batch = []
        for _ in range(16):
            noise = float(case.rng.uniform(low, high))
            copies = [case.coded_units(bits, al, noise) for _ in range(2 if linked else 1)]
            batch.append(copies)
        received = np.stack([sum(clamp_input(units.reshape(-1)[:E]) for units in copies)
                             for copies in batch])
        _, result = decode_batch(received, A, E, kind, rntis, fast=fast_nodes, adaptive=True)
        for frame in np.flatnonzero(result["second_pass"] & (result["ok_mask"] != 0)):
            if needs_second_pass(received[frame], A, E, kind, rntis, fast_nodes):
                return batch[frame] if linked else batch[frame][0]
    raise RuntimeError(f"{case.name}: no AL {al} A = {A} candidate needs the second pass")


def adaptive_retry():
    """Decodes whose first pass fails and whose second pass passes, with early termination off
    and on: a level-16 candidate alone for its cycles, then a level-4 one shared by two
    candidates, noise that fails both passes and a clean candidate beside them, and a
    standard-mode retry in a slot whose descriptor sets the modes."""
    case = Case("adaptive_retry", 91, adaptive_list=True)
    case.setup([(0, 64), (64, 64)])
    level16_rnti, level4_rnti, clean_rnti, noise_rnti, standard_rnti = (case.rnti() for _ in range(5))
    level16_units = second_pass_units(case, 16, 140, [level16_rnti])
    level4_units = second_pass_units(case, 4, 57, [level4_rnti])
    standard_units = second_pass_units(case, 4, 57, [standard_rnti], fast_nodes=False)
    clean_units = case.dci_units(39, clean_rnti, 2)[1]
    noise_units = case.noise_units(2)

    number = 0x0E80
    case.units(0, 0, number & 0xFF, level16_units)
    indices = case.ring(sm.slot_open_desc(number, NEVER, 1), sm.dci_desc(1, 0, 0, 16, [140], [level16_rnti]),
                        sm.slot_close_desc(number))
    case.publish(wait_admission=False)
    case.wait_record(indices[1])
    case.step("level16", indices[1], 1500)
    case.wait_record(indices[-1])

    for number, early_term, mode in ((0x0E81, False, None), (0x0E82, True, None), (0x0E83, True, (False, True))):
        if early_term != case.early_term:
            case.early_term = early_term
            case.ctrl(CTRL_ENABLE | CTRL_EARLY_TERM)
        tag = number & 0xFF
        region = number % 2
        case.units(region, 0, tag, level4_units)
        case.units(region, 4, tag, noise_units)
        case.units(region, 6, tag, clean_units)
        case.units(region, 8, tag, standard_units)
        descriptors = [sm.slot_open_desc(number, NEVER, 1 << region, mode=mode),
                       sm.dci_desc(0x10, region, 0, 4, [57], [level4_rnti]),
                       sm.dci_desc(0x11, region, 4, 2, [39], [noise_rnti]),
                       sm.dci_desc(0x12, region, 0, 4, [57], [level4_rnti]),
                       sm.dci_desc(0x13, region, 6, 2, [39], [clean_rnti]),
                       sm.dci_desc(0x14, region, 8, 4, [57], [standard_rnti]),
                       sm.slot_close_desc(number)]
        indices = case.ring(*descriptors)
        case.publish(wait_admission=False)
        case.wait_record(indices[-1])
        case.step("samestatus", indices[1], indices[3])
        case.wait(16)
    case.check_counters()
    case.finish()
    return case


# Level-16 frames whose list-2 pass fails, at LLR magnitude 3 under noise of
# standard deviation 7
RETRY_FRAMES = 4
RETRY_MAGNITUDE = 3
RETRY_SIGMA = 7.0


def retry_frames(case, rnti, fast_nodes, count, tries=40):
    """(payload, units) of A = 140 level-16 frames whose first pass fails its CRC and whose second
    pass gives the payload back."""
    A, E = 140, 16 * sm.UNIT_LLRS
    frames = []
    for _ in range(tries):
        payloads = case.rng.integers(0, 2, (16, A))
        received = np.stack([
            np.clip(np.rint(llr_from_bits(encode_dci(payload, rnti, E), RETRY_MAGNITUDE)
                            + case.rng.normal(0.0, RETRY_SIGMA, E)), -LLR_LIMIT, LLR_LIMIT).astype(np.int64)
            for payload in payloads])
        _, result = decode_batch(received, A, E, DCI, [rnti], fast=fast_nodes, adaptive=True)
        for frame in np.flatnonzero(result["second_pass"] & (result["ok_mask"] != 0)):
            outcome = decode(received[frame], A, E, DCI, [rnti], fast=fast_nodes, adaptive=True)
            if outcome.ok_mask and outcome.second_pass and np.array_equal(outcome.payload, payloads[frame]):
                frames.append((payloads[frame], received[frame].reshape(16, sm.UNIT_LLRS)))
                if len(frames) == count:
                    return frames
    raise RuntimeError(f"{case.name}: fewer than {count} level-16 frames need the second pass")


def level16_retry(fast_nodes=True):
    """The level-16 target on frames that need the second pass, one slot each, with the adaptive
    mode given by the slot_open descriptor."""
    mode = (fast_nodes, True)
    case = Case("level16_retry" + mode_suffix(*mode), 131 + int(fast_nodes))
    case.setup([(0, 16)])
    rnti = case.rnti()
    E = 16 * sm.UNIT_LLRS
    for frame, (payload, units) in enumerate(retry_frames(case, rnti, fast_nodes, RETRY_FRAMES)):
        number = 0x1620 + frame
        case.units(0, 0, number & 0xFF, units)
        indices = case.ring(sm.slot_open_desc(number, NEVER, 1, mode=mode),
                            sm.dci_desc(1, 0, 0, 16, [140], [rnti], E=E), sm.slot_close_desc(number))
        case.publish(wait_admission=False)
        case.wait_record(indices[1])
        case.step("level16", indices[1], 1500)
        case.wait_record(indices[-1])

        # The model must expect an ok at list 8 with the sent payload
        alternatives = case.model.expects[indices[1]].alternatives
        value = alternatives[0][0]
        sent = sum(int(bit) << k for k, bit in enumerate(payload))
        if (len(alternatives) != 1 or sm.get(value, 4, 4) != sm.OK or sm.get(value, *sm.F_LIST) != 8
                or sm.get(value, 112, 140) != sent):
            raise RuntimeError(f"{case.name}: frame {frame} is not expected ok at list 8 with its payload")
    case.check_counters()
    case.finish()
    return case


def adaptive_pbch():
    """PBCH in adaptive fast mode: clean, one that needs the second pass, swamped, and a second
    descriptor sharing the clean decode; then the same data in adaptive standard mode."""
    case = Case("adaptive_pbch", 92, adaptive_list=True)
    case.setup([(0, 64), (64, 40)])
    pbch = {"clean": case.pbch_units()[1], "retry": second_pass_units(case, 8, 32, [0], kind=PBCH),
            "swamped": case.pbch_units(-14.0)[1]}
    places = {name: 8 * position for position, name in enumerate(pbch)}
    rnti = case.rnti()
    dci_units = case.dci_units(57, rnti, 4)[1]
    for number, mode in ((0x0F80, None), (0x0F81, (False, True))):
        tag = number & 0xFF
        descriptors = [sm.slot_open_desc(number, NEVER, 0b11, mode=mode)]
        for position, name in enumerate(pbch):
            case.units(1, places[name], tag, pbch[name])
            descriptors.append(sm.pbch_desc(0x10 + position, 1, places[name]))
        case.units(0, 0, tag, dci_units)
        descriptors.append(sm.dci_desc(0x20, 0, 0, 4, [57], [rnti]))
        descriptors.append(sm.pbch_desc(0x1F, 1, places["clean"]))
        descriptors.append(sm.slot_close_desc(number, tag=0x2F))
        indices = case.ring(*descriptors)
        case.publish(wait_admission=False)
        case.wait_record(indices[-1])
        case.wait(16)
    case.check_counters()
    case.finish()
    return case


def adaptive_rnti_pair():
    """Identical candidates under 0xFFFF and 0xFFFE, and under two C-RNTIs that differ in bit 0,
    share one adaptive decode: noiseless, noisy, and sent so that the first pass fails, with
    each RNTI sent and listed first."""
    case = Case("adaptive_rnti_pair", 93, adaptive_list=True)
    case.setup([(0, 128)])
    number = 0x0C90
    tag = number & 0xFF
    allocator = Allocator({0: 128})
    descriptors = [sm.slot_open_desc(number, NEVER, 1)]
    position = 0
    for pair in ((0xFFFF, 0xFFFE), (0x4601, 0x4600)):
        for first, second in (pair, pair[::-1]):
            for sent in (first, second):
                other = second if sent == first else first
                for kind in ("clean", "noisy", "retry"):
                    if kind == "retry":
                        units = second_pass_units(case, 4, 57, [sent, other])
                    else:
                        units = case.dci_units(57, sent, 4, noise=None if kind == "clean" else -2.0)[1]
                    region, unit = allocator.take(4)
                    case.units(region, unit, tag, units)
                    descriptors.append(sm.dci_desc(position, region, unit, 4, [57], [first]))
                    descriptors.append(sm.dci_desc(position + 1, region, unit, 4, [57], [second]))
                    position += 2
    descriptors.append(sm.slot_close_desc(number))
    indices = case.ring(*descriptors)
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])
    case.check_counters()
    case.finish()
    return case


def first_pass_crc_failures(case, al, A, rnti, count):
    """Noise-only units whose first pass, at a list of two, loses both paths at the first CRC bit."""
    E = sm.UNIT_LLRS * al
    code = downlink_code(A, E)
    leaf, stage, first, _ = first_crc_node(code, A)
    found = []
    for units, llrs in dead_at_first_crc(case, code, al, A, rnti, 2, 50, 32):
        outcome = decode(llrs, A, E, DCI, [rnti], et=True, fast=True, adaptive=True)
        assert outcome.second_pass and outcome.first_pass.et_leaf in (leaf, first + (1 << stage) - 1)
        found.append(units)
        if len(found) == count:
            return found
    raise RuntimeError(f"{case.name}: too few first-pass CRC failures for A = {A}, AL {al}")


def adaptive_crc_fail():
    """First passes in which both paths fail at the first CRC bit, so the pass stops there and
    the decode restarts at the full list, in a slot with early termination on and one with it
    off; and a clean candidate beside them."""
    case = Case("adaptive_crc_fail", 94, early_term=True, adaptive_list=True)
    case.setup([(0, 64)])
    sites = []
    for al, A in CRC_FAIL_CODES:
        rnti = case.rnti()
        for units in first_pass_crc_failures(case, al, A, rnti, 2):
            sites.append((al, A, rnti, units))
    rnti = case.rnti()
    sites.append((2, 39, rnti, case.dci_units(39, rnti, 2)[1]))
    for number, early_term in ((0x0D90, True), (0x0D91, False)):
        if early_term != case.early_term:
            case.early_term = early_term
            case.ctrl(CTRL_ENABLE)
        sites_slot(case, number, sites)
        case.wait(16)
    case.check_counters()
    case.finish()
    return case


def pinned_units(case, al, A, rnti, flip=0.0):
    """Two copies of a candidate at LLR 31, which the link sums to 62 and repetition pins at 127,
    with a share of the signs flipped in each copy."""
    E = sm.UNIT_LLRS * al
    bits = encode_dci(case.rng.integers(0, 2, A), rnti, E)
    copies = []
    for _ in range(2):
        units = case.coded_units(bits, al, magnitude=np.full(E, 31))
        copies.append(np.where(case.rng.random(units.shape) < flip, -units, units))
    return copies


def adaptive_saturate():
    """Linked level-16 candidates with LLRs pinned at +-127 by the link sum and repetition, clean
    and with flipped signs that the first pass cannot resolve, and linked level-4 repetition
    candidates, weak and needing the second pass; in adaptive fast and adaptive standard mode."""
    case = Case("adaptive_saturate", 96, adaptive_list=True)
    case.setup([(0, 96), (96, 96)])
    sites = []
    rnti = case.rnti()
    sites.append((16, 20, rnti, pinned_units(case, 16, 20, rnti)))
    rnti = case.rnti()
    for _ in range(200):
        copies = pinned_units(case, 16, 20, rnti, flip=float(case.rng.uniform(0.3, 0.45)))
        received = sum(clamp_input(units.reshape(-1)[:1728]) for units in copies)
        if needs_second_pass(received, 20, 1728, DCI, [rnti], True):
            sites.append((16, 20, rnti, copies))
            break
    else:
        raise RuntimeError(f"{case.name}: no pinned candidate needs the second pass")
    rnti = case.rnti()
    payload = case.rng.integers(0, 2, 57)
    bits = encode_dci(payload, rnti, 432)
    sites.append((4, 57, rnti, [case.coded_units(bits, 4, noise=-4.0) for _ in range(2)]))
    rnti = case.rnti()
    sites.append((4, 57, rnti, second_pass_units(case, 4, 57, [rnti], linked=True)))
    for number, mode in ((0x0A90, None), (0x0A91, (False, True))):
        tag = number & 0xFF
        region = number % 2
        allocator = Allocator({region: 96})
        descriptors = [sm.slot_open_desc(number, NEVER, 1 << region, mode=mode)]
        for position, (al, A, rnti, (own, partner)) in enumerate(sites):
            place = allocator.take(al)
            link = allocator.take(al)
            case.units(*place, tag, own)
            case.units(*link, tag, partner)
            descriptors.append(sm.dci_desc(position, *place, al, [A], [rnti], link=link))
        descriptors.append(sm.slot_close_desc(number))
        indices = case.ring(*descriptors)
        case.publish(wait_admission=False)
        case.wait_record(indices[-1])
        case.wait(16)
    case.check_counters()
    case.finish()
    return case


def adaptive_expiry_passes():
    """Expiry with two decodes in different passes, and in the restart cycle.

    X and Y share a level-2 decode whose first pass fails, and Z has a clean
    level-8 decode of its own that starts next and passes in its first pass.
    The calibration slot gives the cycles from the ring write to the moment
    the second-pass counter steps, which is the restart of the X and Y
    decode, while Z's first pass runs in the other frame. Every slot repeats
    the same data, so the deadline of each later slot is set from that
    moment: coarse steps before it, cycle by cycle across it and coarse
    steps through the second pass. Up to just after the restart X and Y must
    be late, because their second pass still has all its work ahead. The
    expiry counts from the slot_open admission, a few tens of cycles after
    the ring write, so the cycle-by-cycle steps start 60 cycles early.
    """
    case = Case("adaptive_expiry_passes", 97, adaptive_list=True)
    case.setup([(0, 16), (16, 16)])
    case.knob("step_limit", 100000)
    shared, own = case.rnti(), case.rnti()
    shared_units = second_pass_units(case, 2, 39, [shared])
    own_units = case.dci_units(57, own, 8)[1]

    def slot(number, region, offset=None, status=None):
        tag = number & 0xFF
        case.units(region, 0, tag, shared_units)
        case.units(region, 2, tag, own_units)
        deadline = NEVER if offset is None else 5000
        descriptors = [sm.slot_open_desc(number, deadline, 1 << region),
                       sm.dci_desc(1, region, 0, 2, [39], [shared]),
                       sm.dci_desc(2, region, 0, 2, [39], [shared]),
                       sm.dci_desc(3, region, 2, 8, [57], [own]),
                       sm.slot_close_desc(number)]
        indices = case.ring(*descriptors)
        if offset is not None:
            case.steps = [line for line in case.steps if not line.startswith(f"desc {indices[0]} ")]
            case.step("descd", case.entry(indices[0]), offset, hex_of(descriptors[0], 256))
        case.publish(wait_admission=False)
        if offset is None:
            case.step("calibreg", hex_of(REG_CNT_SECOND, 12), hex_of(1, 32), hex_of(0xFFFFFFFF, 32))
        case.wait_record(indices[-1])
        case.step("samestatus", indices[1], indices[2])
        if status is not None:
            keep_status(case, indices[1:3], status)
        case.wait(16)
        return indices

    slot(0x0390, 0)
    sweep = [(offset, sm.LATE) for offset in range(-300, -60, 40)]
    sweep += [(offset, sm.LATE) for offset in range(-60, 21)]
    sweep += [(offset, None) for offset in range(40, 600, 40)]
    number = 0x0390
    for offset, status in sweep:
        number += 1
        slot(number, number % 2, offset, status)
    case.step("cntlate")
    case.finish()
    return case


def adaptive_expiry_buffers():
    # Four clean level-16 decodes per slot in adaptive fast mode: two
    # frames in first passes while the third decode waits full in the
    # third buffer, then expiry at deadlines swept across that window. Each
    # next slot reuses the region and must decode, so a buffer that the
    # expiry did not release shows there.
    deadlines = [(deadline, None) for deadline in range(300, 1200, 60)]
    return expiry_job_case("adaptive_expiry_buffers", 98, 0x0290, deadlines, adaptive_list=True)


def adaptive_modes():
    """Slot modes from the slot_open descriptor against the CTRL bits, in both orders, with two
    slots open and a third slot_open waiting in the ring while CTRL changes. Each slot holds a
    candidate that needs the second pass, a shared pair, a clean one and noise, so that every
    record's mode fields and list size tell the modes apart. A level-16 retry comes last, so the
    next slot's first records come while it still runs and both slots are seen open at the
    result port."""
    case = Case("adaptive_modes", 99, fast_nodes=True, adaptive_list=False)
    case.setup([(0, 32), (32, 32), (64, 32), (96, 32)])
    retry_rnti, pair_rnti, clean_rnti, noise_rnti = (case.rnti() for _ in range(4))
    content = [(4, 57, retry_rnti, second_pass_units(case, 4, 57, [retry_rnti])),
               (2, 39, pair_rnti, case.dci_units(39, pair_rnti, 2)[1]),
               (1, 20, clean_rnti, case.dci_units(20, clean_rnti, 1)[1]),
               (2, 39, noise_rnti, case.noise_units(2))]
    long_rnti = case.rnti()
    content.append((16, 140, long_rnti, second_pass_units(case, 16, 140, [long_rnti])))

    def slot_descriptors(number, region, mode):
        tag = number & 0xFF
        unit = 0
        descriptors = [sm.slot_open_desc(number, NEVER, 1 << region, mode=mode)]
        for position, (al, A, rnti, units) in enumerate(content):
            case.units(region, unit, tag, units)
            descriptors.append(sm.dci_desc(0x10 + position, region, unit, al, [A], [rnti]))
            if position == 1:
                descriptors.append(sm.dci_desc(0x1F, region, unit, al, [A], [rnti]))
            unit += al
        descriptors.append(sm.slot_close_desc(number, tag=0x2F))
        return descriptors

    # Descriptor adaptive against CTRL fast alone, then the other way round.
    # The third slot_open of each round waits for a slot context while CTRL
    # changes, and keeps its descriptor's modes.
    for round_number, (ctrl_before, descriptor_mode, ctrl_after) in enumerate((
            ((True, False), (True, True), (False, True)),
            ((True, True), (False, False), (True, False)))):
        base = 0x0500 + 0x10 * round_number
        case.set_mode(*ctrl_before)
        first = case.ring(*slot_descriptors(base, 0, descriptor_mode))
        second = case.ring(*slot_descriptors(base + 1, 1, None))
        waiting = case.ring(*slot_descriptors(base + 2, 2, descriptor_mode))
        case.publish(wait_admission=False)
        # The reader stops at the third slot_open while the first slot decodes
        case.step("waitcons", case.entry(waiting[0]))
        case.confirmed_cons = waiting[0]
        case.set_mode(*ctrl_after)
        case.wait_record(first[-1])
        case.wait_record(second[-1])
        case.wait_record(waiting[-1])
        last = case.ring(*slot_descriptors(base + 3, 3, None))
        case.publish(wait_admission=False)
        case.wait_record(last[-1])
        case.wait(16)
    case.check_counters()
    case.finish()
    for slot in case.model.slots:
        case.notes.append(f"slot {slot.number:#x}: fast {int(slot.fast_nodes)} adaptive {int(slot.adaptive_list)}")
    return case


def adaptive_resets():
    """Soft reset and then hard reset while a level-16 decode runs its second pass, which the
    second-pass counter shows at the APB port. The block must keep or reset its configuration
    as specified, and the next slot, with another second pass, must decode."""
    case = Case("adaptive_resets", 95, adaptive_list=True)
    case.setup([(0, 64)])
    case.knob("step_limit", 100000)
    rnti, clean_rnti = case.rnti(), case.rnti()
    retry_units = second_pass_units(case, 16, 140, [rnti])
    clean_units = case.dci_units(57, clean_rnti, 4)[1]

    def slot(number):
        tag = number & 0xFF
        case.units(0, 0, tag, retry_units)
        case.units(0, 16, tag, clean_units)
        indices = case.ring(sm.slot_open_desc(number, NEVER, 1), sm.dci_desc(1, 0, 0, 16, [140], [rnti]),
                            sm.dci_desc(2, 0, 16, 4, [57], [clean_rnti]), sm.slot_close_desc(number))
        case.publish(wait_admission=False)
        return indices

    slot(0x0700)
    case.step("waitreg", hex_of(REG_CNT_SECOND, 12), hex_of(1, 32), hex_of(0xFFFFFFFF, 32))
    case.wait(100)
    case.soft_reset()
    case.read(REG_CTRL, CTRL_ENABLE | CTRL_FAST_NODES | CTRL_ADAPTIVE_LIST)
    for address in (REG_JOB_PROD, REG_JOB_CONS, REG_CNT_DECODES, REG_CNT_SECOND):
        case.read(address, 0)
    indices = slot(0x0701)
    case.wait_record(indices[-1])
    case.check_counters()

    indices = slot(0x0702)
    case.step("waitreg", hex_of(REG_CNT_SECOND, 12), hex_of(2, 32), hex_of(0xFFFFFFFF, 32))
    case.wait(100)
    case.hard_reset(4)
    # First access in the cycle after reset ends, with the modes back at their reset values
    case.read(REG_CTRL, CTRL_FAST_NODES)
    case.read(REG_CNT_SECOND, 0)
    case.setup([(0, 64)])
    indices = slot(0x0703)
    case.wait_record(indices[-1])
    case.check_counters()
    case.finish()
    return case


# PBCH soft combining

PBCH_CELL = 321
PBCH_MOTHER = 512
PBCH_NEW_CELL = 587


def history_options(keep=None, keep_tag=0, combine=(), sfn=None):
    """pbch_desc fields; combine lists (entry, tag, word)."""
    tags, words, mask = [0] * 4, [0] * 4, 0
    for entry, tag, word in combine:
        mask |= 1 << entry
        tags[entry], words[entry] = tag, word
    return dict(keep=keep, keep_tag=keep_tag, mask=mask, tags=tags, words=words, sfn=sfn)


class Bursts:
    """PBCH bursts of one cell from py3gpp's nrBCH, with the MIB bits fixed and the SFN varied."""

    def __init__(self, case, cell, half_frame=0):
        self.case = case
        self.cell = cell
        self.half_frame = half_frame
        self.mib = case.rng.integers(0, 2, 24)

    def coded(self, sfn):
        block = self.mib.copy()
        block[1:7] = [(sfn >> (9 - i)) & 1 for i in range(6)]
        coded = np.asarray(py3gpp.nrBCH(block, sfn, self.half_frame, 8, 0, self.cell), dtype=np.int64)
        payload = scrambled_payload(self.cell, sfn, self.half_frame, self.mib)
        if not np.array_equal(py3gpp_pbch_payload(coded), payload):
            raise RuntimeError(f"{self.case.name}: nrBCH and the model's payload differ at SFN {sfn}")
        return coded, payload

    def units(self, sfn, noise=None, magnitude=8, flip=0.0):
        coded, payload = self.coded(sfn)
        strength = None if noise is not None else np.full(len(coded), magnitude)
        units = self.case.coded_units(coded, sm.PBCH_UNITS, noise, magnitude=strength)
        if flip:
            # Both copies of a repeated position flip together, so the mother LLR stays at +-62
            flat = units.reshape(-1)
            flipped = self.case.rng.random(len(coded)) < flip
            flipped[PBCH_MOTHER:] = flipped[:len(coded) - PBCH_MOTHER]
            flat[:len(coded)][flipped] *= -1
        return payload, units

    def word(self, kept_sfn, sfn):
        return difference_word(self.cell, self.half_frame, kept_sfn % SFN_LIMIT, sfn % SFN_LIMIT)


def pbch_descriptors(number, region, candidates, deadline=NEVER, mode=None, first_tag=0x40):
    descriptors = [sm.slot_open_desc(number, deadline, 1 << region, mode=mode)]
    for position, (burst, options) in enumerate(candidates):
        descriptors.append(sm.pbch_desc(first_tag + position, region, sm.PBCH_UNITS * burst, **options))
    return descriptors + [sm.slot_close_desc(number)]


def calibrated_deadline(case, index, value, offset):
    """The testbench sets the deadline to the calibration plus offset; the model sees a racing one."""
    case.steps = [line for line in case.steps if not line.startswith(f"desc {case.entry(index)} ")]
    case.step("descd", case.entry(index), offset, hex_of(value, 256))


def send_bursts(case, number, region, bursts):
    for position, units in enumerate(bursts):
        case.units(region, sm.PBCH_UNITS * position, number & 0xFF, units)


def pbch_slot(case, number, region, bursts, candidates, deadline=NEVER, mode=None, units_late=False,
              wait=True, first_tag=0x40, offset=None):
    """A slot whose pbch candidates read the bursts placed 8 units apart; candidates are
    (burst position, history options). With offset the deadline is calibrated."""
    if offset is not None:
        deadline = 5000
    descriptors = pbch_descriptors(number, region, candidates, deadline, mode, first_tag)
    if not units_late:
        send_bursts(case, number, region, bursts)
    indices = case.ring(*descriptors)
    if offset is not None:
        calibrated_deadline(case, indices[0], descriptors[0], offset)
    case.publish(wait_admission=False)
    if units_late:
        send_bursts(case, number, region, bursts)
    if wait:
        case.wait_record(indices[-1])
    return indices


def search_candidates(bursts, kept, period, current, keep=None, keep_tag=0):
    """Four SFN hypotheses for the burst at SFN period + current, each combining the kept bursts,
    given as (entry, tag, SFN offset before the current burst)."""
    candidates = []
    for hypothesis in range(0, 8, 2):
        sfn = period + hypothesis
        combine = [(entry, tag, bursts.word(sfn - offset, sfn)) for entry, tag, offset in kept]
        candidates.append((0, history_options(keep, keep_tag, combine, sfn_bits(sfn))))
    right = (current - period) // 2
    return candidates, right


def check_search(case, indices, right, payload):
    """Exactly one ok, from the right hypothesis, with the payload of the current burst."""
    statuses = [case.model.status_of(index) for index in indices]
    if statuses != [sm.OK if position == right else sm.NODCI for position in range(len(indices))]:
        raise RuntimeError(f"{case.name}: search gives {statuses}, hypothesis {right} is right")
    value = case.model.expects[indices[right]].alternatives[0][0]
    decoded = [(value >> (112 + k)) & 1 for k in range(sm.PBCH_A)]
    if not np.array_equal(decoded, payload):
        raise RuntimeError(f"{case.name}: the right hypothesis decodes another payload")


def period_search(case, bursts, number, period, first_tag, noise=None, magnitude=8, flips=(0.0,) * 4,
                  check=True):
    """The four bursts of one 80 ms period: the first is kept, and each later one is searched over
    four hypotheses that combine every earlier burst and keep their own."""
    kept = []
    for burst in range(4):
        sfn = period + 2 * burst
        payload, units = bursts.units(sfn, noise, magnitude, flips[burst])
        tag = first_tag + burst
        if burst == 0:
            candidates, right = [(0, history_options(0, tag))], None
        else:
            candidates, right = search_candidates(bursts, kept, period, sfn, keep=burst, keep_tag=tag)
        indices = pbch_slot(case, number + burst, burst % 2, [units], candidates, units_late=True)
        if right is not None and check:
            check_search(case, indices[1:-1], right, payload)
            case.step("resolve", indices[-1], 0)
        case.hist_valid()
        kept = [(entry, entry_tag, offset + 2) for entry, entry_tag, offset in kept] + [(burst, tag, 2)]
    return number + 4


def pbch_search():
    """Four-hypothesis SFN searches over the four bursts of one period, noiseless at equal strength
    and with noise, and the history pass measured against a plain pbch of the same burst."""
    case = Case("pbch_search", 101)
    case.setup([(0, 32), (32, 32), (64, 32)])
    bursts = Bursts(case, PBCH_CELL)
    number = period_search(case, bursts, 0x0B00, 8 * 37, 0x10)
    number = period_search(case, bursts, number, 8 * 38, 0x20, noise=-4.0)

    # The same burst as a plain pbch, a keep, and a keep with three entries combined
    period = 8 * 39
    for burst in range(3):
        _, units = bursts.units(period + 2 * burst)
        pbch_slot(case, number, 0, [units], [(0, history_options(burst, 0x30 + burst))])
        number += 1
    _, units = bursts.units(period + 6)
    plain = pbch_slot(case, number, 1, [units], [(0, {})])
    keep = pbch_slot(case, number + 1, 0, [units], [(0, history_options(3, 0x33))])
    sfn = period + 6
    combine = [(entry, 0x30 + entry, bursts.word(period + 2 * entry, sfn)) for entry in range(3)]
    full = pbch_slot(case, number + 2, 1, [units], [(0, history_options(None, 0, combine, sfn_bits(sfn)))])
    case.step("cyclediff", keep[1], plain[1], "history_pass_keep")
    case.step("cyclediff", full[1], plain[1], "history_pass_three_entries")
    case.hist_valid()
    case.check_counters()
    case.finish()
    return case


def combine_record(case, index):
    """Keep entry, kept bit and combined mask of the model's first expected record."""
    value = case.model.expects[index].alternatives[0][0]
    return sm.get(value, *sm.F_REC_KEEP_ENTRY), sm.get(value, *sm.F_REC_KEPT), sm.get(value, *sm.F_REC_MASK)


def expect_mask(case, index, mask):
    if combine_record(case, index)[2] != mask:
        raise RuntimeError(f"{case.name}: the model combines {combine_record(case, index)[2]:#x} for {index}")


def pbch_stale():
    """A keep answered late before its pass, and keeps cut short in their pass by an expiry swept
    across it; combines name the entry under the keep's tag and under the tag it held before."""
    case = Case("pbch_stale", 102)
    case.setup([(0, 32), (32, 32)])
    case.knob("step_limit", 100000)
    bursts = Bursts(case, PBCH_CELL)
    number = 0x0C00
    period = 8 * 20

    # X of the previous period in entry 0, H1's keep late at once, H2 names both tags
    _, stale = bursts.units(period - 6)
    pbch_slot(case, number, 0, [stale], [(0, history_options(0, 0x30))])
    _, first = bursts.units(period + 2)
    late = pbch_slot(case, number + 1, 1, [first], [(0, history_options(0, 0x31))], deadline=0)
    if case.model.status_of(late[1]) != sm.LATE:
        raise RuntimeError(f"{case.name}: the keep is not late")
    case.hist_valid()
    sfn = period + 4
    _, current = bursts.units(sfn)
    named = pbch_slot(case, number + 2, 0, [current], [
        (0, history_options(None, 0, [(0, 0x31, bursts.word(period + 2, sfn))], sfn_bits(sfn))),
        (0, history_options(None, 0, [(0, 0x30, bursts.word(period - 6, sfn))], sfn_bits(sfn)))])
    expect_mask(case, named[1], 0)
    expect_mask(case, named[2], 1)
    number += 3

    # Calibration: HIST_VALID bit 1 drops as the keep's pass starts
    _, units = bursts.units(period + 8)
    pbch_slot(case, number, 0, [units], [(0, history_options(1, 0x3E))])
    _, units = bursts.units(period + 10)
    indices = pbch_slot(case, number + 1, 1, [units], [(0, history_options(1, 0x3F))], wait=False)
    case.step("calibreg", hex_of(REG_HIST_VALID, 12), hex_of(0, 32), hex_of(0x2, 32))
    case.wait_record(indices[-1])
    case.hist_valid()
    number += 2

    # Sweep: the entry holds P, the keep of Q races its deadline, then Q and P are named
    for step, offset in enumerate(range(-40, 120, 10)):
        period = 8 * (22 + step)
        previous, fresh = 0x40 + 2 * step, 0x41 + 2 * step
        _, units = bursts.units(period)
        pbch_slot(case, number, 0, [units], [(0, history_options(1, previous))])
        _, units = bursts.units(period + 2)
        keep = pbch_slot(case, number + 1, 1, [units], [(0, history_options(1, fresh))], offset=offset)
        case.hist_valid()
        sfn = period + 4
        _, units = bursts.units(sfn)
        named = pbch_slot(case, number + 2, 0, [units], [
            (0, history_options(None, 0, [(1, fresh, bursts.word(period + 2, sfn))], sfn_bits(sfn))),
            (0, history_options(None, 0, [(1, previous, bursts.word(period, sfn))], sfn_bits(sfn)))])
        case.step("histstate", keep[1], named[1], named[2], 1)
        number += 3
    case.step("histcut", 1)
    case.step("cntlate")
    case.finish()
    return case


def pbch_cell_change():
    """An old-cell keep into entry 2 waits for its late units while the new cell's candidates,
    under new tags, name the entry and keep into it; then the new cell searches on it."""
    case = Case("pbch_cell_change", 103)
    case.setup([(0, 32), (32, 32), (64, 32)])
    old, new = Bursts(case, PBCH_CELL), Bursts(case, PBCH_NEW_CELL)
    number = 0x0D00
    period = 8 * 30
    _, units = old.units(period)
    pbch_slot(case, number, 0, [units], [(0, history_options(2, 0x50))])
    case.hist_valid()

    # Old cell, units late: a combine of the kept burst and a keep of its own
    sfn = period + 2
    _, old_units = old.units(sfn)
    old_slot = pbch_slot(case, number + 1, 0, [], [
        (0, history_options(None, 0, [(2, 0x50, old.word(period, sfn))], sfn_bits(sfn))),
        (0, history_options(2, 0x51))], wait=False)

    # New cell: a plain pbch, a combine of entry 2 before anything of the new cell is kept, and a keep
    new_period = 8 * 61
    _, new_units = new.units(new_period)
    new_slot = pbch_slot(case, number + 2, 1, [new_units], [
        (0, {}),
        (0, history_options(None, 0, [(2, 0x60, new.word(new_period - 2, new_period))],
                            sfn_bits(new_period))),
        (0, history_options(2, 0x60))], wait=False)
    case.wait_record(new_slot[1])
    send_bursts(case, number + 1, 0, [old_units])
    case.wait_record(old_slot[-1])
    case.wait_record(new_slot[-1])
    expect_mask(case, old_slot[1], 0x4)
    expect_mask(case, new_slot[2], 0)
    case.hist_valid()

    # New cell, next burst: four hypotheses on entry 2
    sfn = new_period + 2
    payload, units = new.units(sfn)
    candidates, right = search_candidates(new, [(2, 0x60, 2)], new_period, sfn)
    indices = pbch_slot(case, number + 3, 2, [units], candidates)
    check_search(case, indices[1:-1], right, payload)
    for index in indices[1:-1]:
        expect_mask(case, index, 0x4)
    case.hist_valid()
    case.check_counters()
    case.finish()
    return case


def pbch_keep_expiry():
    """Four hypotheses of one burst all keep entry 3: the first in a slot without a deadline and
    three in a slot whose deadline is swept from the first one's pass start across the passes of
    the others. A later burst names entry 3."""
    case = Case("pbch_keep_expiry", 105)
    case.setup([(0, 32), (32, 32), (64, 32)])
    case.knob("step_limit", 100000)
    bursts = Bursts(case, PBCH_CELL)
    number = 0x0E00

    # Entry 3 valid under another tag, so that the calibration sees the first keep's pass start
    _, units = bursts.units(8 * 69)
    pbch_slot(case, number, 2, [units], [(0, history_options(3, 0x6F))])
    number += 1
    sweep = [None] + list(range(0, 600, 40))
    for step, offset in enumerate(sweep):
        period = 8 * (70 + step)
        tag = 0x70 + step
        sfn = period + 2
        _, units = bursts.units(sfn)
        keeps = [(0, history_options(3, tag, (), sfn_bits(period + hypothesis))) for hypothesis in range(0, 8, 2)]
        first = pbch_descriptors(number, 0, keeps[:1])
        rest = pbch_descriptors(number + 1, 1, keeps[1:], deadline=NEVER if offset is None else 5000)
        send_bursts(case, number, 0, [units])
        send_bursts(case, number + 1, 1, [units])
        indices = case.ring(*first, *rest)
        if offset is not None:
            calibrated_deadline(case, indices[len(first)], rest[0], offset)
        case.publish(wait_admission=False)
        if offset is None:
            case.step("calibreg", hex_of(REG_HIST_VALID, 12), hex_of(0, 32), hex_of(0x8, 32))
        case.wait_record(indices[len(first) - 1])
        case.wait_record(indices[-1])
        keep_indices = [indices[1]] + indices[len(first) + 1:-1]
        case.hist_valid()

        later = sfn + 2
        _, units = bursts.units(later)
        named = pbch_slot(case, number + 2, 2, [units], [
            (0, history_options(None, 0, [(3, tag, bursts.word(sfn, later))], sfn_bits(later)))])
        expect_mask(case, named[1], 0x8)
        case.step("keptholds", named[1], 3, len(keep_indices), " ".join(str(i) for i in keep_indices))
        number += 3
    case.step("keptlate", 1)
    case.step("cntlate")
    case.finish()
    return case


def pbch_bad_keep():
    """A keep entry in its own combine mask is an error at admission and changes no entry, while a
    combine of entry 0 without keep is no error. SFN-checked and history pbch never share a decode,
    in either order with plain ones."""
    case = Case("pbch_bad_keep", 106)
    case.setup([(0, 32)])
    bursts = Bursts(case, PBCH_CELL)
    period = 8 * 12
    _, units = bursts.units(period)
    pbch_slot(case, 0x0F00, 0, [units], [(0, history_options(1, 0x70))])
    case.hist_valid()
    sfn = period + 2
    word = bursts.word(period, sfn)
    _, units = bursts.units(sfn)
    indices = pbch_slot(case, 0x0F01, 0, [units], [
        (0, history_options(1, 0x71, [(1, 0x70, word)], sfn_bits(sfn))),
        (0, history_options(0, 0x72, [(0, 0, 0), (1, 0x70, word), (2, 0, 0), (3, 0, 0)])),
        (0, history_options(2, 0x73, [(1, 0x70, word)], sfn_bits(sfn))),
        (0, history_options(None, 0, [(0, 0x74, 0)]))])
    if [case.model.status_of(index) for index in indices[1:3]] != [sm.ERROR, sm.ERROR]:
        raise RuntimeError(f"{case.name}: the bad keeps are not errors")
    expect_mask(case, indices[3], 0x2)
    expect_mask(case, indices[4], 0)
    case.read(REG_ERR_CAUSE, ERR_BAD_DESC, ERR_BAD_DESC)
    case.hist_valid()
    sfn += 2
    _, units = bursts.units(sfn)
    indices = pbch_slot(case, 0x0F02, 0, [units], [
        (0, history_options(None, 0, [(1, 0x70, bursts.word(period, sfn)), (2, 0x73, bursts.word(sfn - 2, sfn))],
                            sfn_bits(sfn)))])
    expect_mask(case, indices[1], 0x6)
    case.hist_valid()

    # Sharing, with every candidate admitted before its units come
    sfn += 2
    _, units = bursts.units(sfn)
    wrong = tuple(1 - bit for bit in sfn_bits(sfn))
    indices = pbch_slot(case, 0x0F03, 0, [units], [
        (0, history_options(sfn=wrong)), (0, {}), (0, {}),
        (0, history_options(None, 0, [(1, 0x70, bursts.word(period, sfn))], sfn_bits(sfn))), (0, {})],
        units_late=True)
    statuses = [case.model.status_of(index) for index in indices[1:-1]]
    if statuses != [sm.NODCI, sm.OK, sm.OK, sm.OK, sm.OK] or case.model.counters["shared"] != 2:
        raise RuntimeError(f"{case.name}: sharing gives {statuses}")
    case.check_counters()
    case.finish()
    return case


def pbch_start_order():
    """History candidates of two open slots: the older slot's units come late, the younger slot
    decodes its plain pbch meanwhile, and its history candidates still wait for the older ones."""
    case = Case("pbch_start_order", 107)
    case.setup([(0, 32), (32, 32)])
    bursts = Bursts(case, PBCH_CELL)
    number = 0x0A00
    for round_number in range(2):
        period = 8 * (44 + round_number)
        tag = 0x80 + 4 * round_number
        _, older_units = bursts.units(period)
        older = pbch_slot(case, number, 0, [], [
            (0, history_options(0, tag)),
            (0, history_options(2, tag + 2))], wait=False)
        sfn = period + 2
        _, younger_units = bursts.units(sfn)
        younger = pbch_slot(case, number + 1, 1, [younger_units], [
            (0, {}),
            (0, history_options(1, tag + 1, [(0, tag, bursts.word(period, sfn))], sfn_bits(sfn))),
            (0, history_options(None, 0, [(2, tag + 2, bursts.word(period, sfn))], sfn_bits(sfn)))], wait=False)
        case.wait_record(younger[1])
        case.wait(400)
        send_bursts(case, number, 0, [older_units])
        case.wait_record(older[-1])
        case.wait_record(younger[-1])
        expect_mask(case, younger[2], 0x1)
        expect_mask(case, younger[3], 0x4)
        case.hist_valid()
        number += 2
    case.check_counters()
    case.finish()
    return case


def pbch_modes():
    """A kept burst and four hypotheses combining it, in all four slot modes with early
    termination on. The right hypothesis's combined buffer fails at a list of two and passes at
    eight, so adaptive slots restart on the combined buffer."""
    case = Case("pbch_modes", 108, early_term=True)
    case.setup([(0, 32), (32, 32)])
    bursts = Bursts(case, PBCH_CELL)
    period = 8 * 50
    kept_sfn, sfn = period + 2, period + 4
    word = bursts.word(kept_sfn, sfn)
    code = downlink_code(sm.PBCH_A, sm.PBCH_E)
    for _ in range(400):
        _, kept_units = bursts.units(kept_sfn, noise=-13.0)
        payload, units = bursts.units(sfn, noise=-13.0)
        history = History()
        own = [recover_fixed(clamp_input(u.reshape(-1)[:sm.PBCH_E])[None, :], code)[0] for u in (kept_units, units)]
        combine_pass(history, own[0], keep=0, keep_tag=1)
        combined = combine_pass(history, own[1], mask=1, words=(word, 0, 0, 0), tags=(1, 0, 0, 0)).llrs
        outcomes = [decode_mother(combined, sm.PBCH_A, sm.PBCH_E, PBCH, [0], et=True, fast=fast, adaptive=True,
                                  sfn_check=sfn_bits(sfn)) for fast in (True, False)]
        if all(outcome.ok_mask and outcome.list_size == 8 for outcome in outcomes):
            break
    else:
        raise RuntimeError(f"{case.name}: no combined buffer needs the second pass")
    number = 0x0A80
    pbch_slot(case, number, 0, [kept_units], [(0, history_options(0, 0x90))])
    for position, mode in enumerate(((True, False), (False, False), (True, True), (False, True))):
        candidates, right = search_candidates(bursts, [(0, 0x90, 2)], period, sfn)
        indices = pbch_slot(case, number + 1 + position, 1 - position % 2, [units], candidates, mode=mode)
        check_search(case, indices[1:-1], right, payload)
        if mode[1] and sm.get(case.model.expects[indices[1 + right]].alternatives[0][0], *sm.F_LIST) != 8:
            raise RuntimeError(f"{case.name}: the right hypothesis passes at a list of two")
        case.hist_valid()
    case.check_counters()
    case.finish()
    return case


def sequential_sum(own, entries, flips):
    total = np.array(own, dtype=np.int64)
    for llrs, mask in zip(entries, flips):
        total = np.clip(total + np.where(mask == 1, -llrs, llrs), -127, 127)
    return total


def pbch_saturate():
    """Every burst of a period at the demodulator's full scale, so combined sums reach the rails.
    A share of each burst's LLRs is pinned with the wrong sign, so that saturating once gives
    another outcome than saturating after each entry, in index order and in reverse order."""
    for attempt in range(60):
        period = 8 * (90 + attempt % 30)
        flip = 0.3 + 0.005 * attempt
        trial = Case("pbch_saturate", 109 + attempt)
        trial.setup([(0, 32), (32, 32)])
        trial_bursts = Bursts(trial, PBCH_CELL)
        period_search(trial, trial_bursts, 0x0A40, period, 0x10, magnitude=31, flips=(flip,) * 4, check=False)
        history = trial.model.worlds[0].history
        sfn = period + 6
        words = [trial_bursts.word(period + 2 * entry, sfn) for entry in range(3)]
        flips = [difference_code_word(word) for word in words]
        entries = [history.llrs[entry] for entry in range(3)]
        once = flipped_sum(history.llrs[3], entries, flips)
        outcomes = [decode_mother(total, sm.PBCH_A, sm.PBCH_E, PBCH, [0], fast=True, sfn_check=sfn_bits(sfn))
                    for total in (once, sequential_sum(history.llrs[3], entries, flips),
                                  sequential_sum(history.llrs[3], entries[::-1], flips[::-1]))]
        if np.abs(once).max() == 127 and all(other.metric != outcomes[0].metric
                                             or other.ok_mask != outcomes[0].ok_mask for other in outcomes[1:]):
            trial.notes.append(f"flip {flip:.2f}: ok mask and metric {outcomes[0].ok_mask} {outcomes[0].metric}, "
                               + ", ".join(f"{other.ok_mask} {other.metric}" for other in outcomes[1:])
                               + " when saturating after each entry")
            trial.hist_valid()
            trial.check_counters()
            trial.finish()
            return trial
    raise RuntimeError("pbch_saturate: no burst where saturating once changes the decode")


def pbch_resets():
    """Soft reset and hard reset while a keep's pass runs, seen by its valid bit dropping, with
    HIST_VALID read in the first access after each reset and the cleared entries skipped later."""
    case = Case("pbch_resets", 110)
    case.setup([(0, 32)])
    case.knob("step_limit", 100000)
    bursts = Bursts(case, PBCH_CELL)
    period = 8 * 100
    number = 0x0A20
    _, units = bursts.units(period)
    pbch_slot(case, number, 0, [units, units], [(0, history_options(0, 0xA0)), (1, history_options(1, 0xA1))])
    case.hist_valid()
    _, units = bursts.units(period + 2)
    pbch_slot(case, number + 1, 0, [units], [(0, history_options(0, 0xA2))], wait=False)
    # Back-to-back reads, so the reset comes early in the pass
    case.step("calibreg", hex_of(REG_HIST_VALID, 12), hex_of(0, 32), hex_of(0x1, 32))
    case.soft_reset()
    case.read(REG_HIST_VALID, 0)
    case.read(REG_CTRL, CTRL_ENABLE | CTRL_FAST_NODES)
    for address in (REG_JOB_PROD, REG_JOB_CONS, REG_CNT_DECODES):
        case.read(address, 0)

    sfn = period + 4
    _, units = bursts.units(sfn)
    indices = pbch_slot(case, number + 2, 0, [units], [
        (0, history_options(None, 0, [(0, 0xA0, bursts.word(period, sfn)), (1, 0xA1, bursts.word(period, sfn))],
                            sfn_bits(sfn))),
        (0, history_options(2, 0xA3))])
    expect_mask(case, indices[1], 0)
    case.hist_valid()
    _, units = bursts.units(sfn + 2)
    pbch_slot(case, number + 3, 0, [units], [(0, history_options(2, 0xA4))], wait=False)
    case.step("calibreg", hex_of(REG_HIST_VALID, 12), hex_of(0, 32), hex_of(0x4, 32))
    case.hard_reset(4)
    case.read(REG_HIST_VALID, 0)
    case.read(REG_CTRL, CTRL_FAST_NODES)
    case.setup([(0, 32)])
    sfn += 4
    _, units = bursts.units(sfn)
    indices = pbch_slot(case, number + 4, 0, [units], [
        (0, history_options(None, 0, [(2, 0xA3, bursts.word(sfn - 4, sfn))], sfn_bits(sfn)))])
    expect_mask(case, indices[1], 0)
    case.hist_valid()
    case.check_counters()
    case.finish()
    return case


CASES = {
    "dci_levels": dci_levels,
    "dci_levels_uci": lambda: dci_levels("dci_levels_uci", 24, uci=(
        [(12, 21), (19, 400), (100, 500), (1012, 1087)], [(300, 600), (19, 180), (30, 2048), (400, 1200)])),
    "dedup_rnti": dedup_rnti,
    "region_reuse": region_reuse,
    "bad_descriptors": bad_descriptors,
    "deadline": deadline,
    "uplink_stall": uplink_stall,
    "two_slots_full": two_slots_full,
    "hard_reset": hard_reset,
    "soft_reset": soft_reset,
    "backpressure": backpressure,
    "axi_errors": axi_errors,
    "result_full": result_full,
    "level16": level16,
    "slot48": lambda: slot48(),
    "slot48_et": lambda: slot48(seeds=10, early_term=True, noisy=46),
    "uci_mix": uci_mix,
    "uci_soft_reset": uci_soft_reset,
    "uci_hard_reset": uci_hard_reset,
    "uci_segments": uci_segments_case,
    "uci_segments_slot": uci_segments_slot,
    "uci_admission": uci_admission,
    "uci_read_errors": uci_read_errors,
    "uci_segment_resets": uci_segment_resets,
    "soak_1": lambda: soak(1),
    "soak_2": lambda: soak(2),
    "soak_3": lambda: soak(3),
    "soak_13": lambda: soak(13),
    "review_region_move": review_region_move,
    "review_region_control": lambda: review_region_move(moved=False),
    "review_expiry_job": review_expiry_job,
    "review_expiry_outcome": review_expiry_outcome,
    "review_table_entries": review_table_entries,
    "review_slot_done_release": review_slot_done_release,
    "release_in_flight": release_in_flight,
    "pbch_mix": pbch_mix,
    "fast_toggle": fast_toggle,
    "dci_levels_standard": lambda: dci_levels("dci_levels_standard", fast_nodes=False),
    "level16_standard": lambda: level16(fast_nodes=False),
    "slot48_standard": lambda: slot48(fast_nodes=False),
    "slot48_et_standard": lambda: slot48(seeds=10, early_term=True, noisy=46, fast_nodes=False),
    "level16_adaptive": lambda: level16(adaptive_list=True),
    "slot48_adaptive": lambda: slot48(adaptive_list=True),
    "slot48_et_adaptive": lambda: slot48(seeds=10, early_term=True, noisy=46, adaptive_list=True),
    "level16_adaptive_standard": lambda: level16(fast_nodes=False, adaptive_list=True),
    "dci_levels_adaptive_standard": lambda: dci_levels("dci_levels_adaptive_standard", fast_nodes=False,
                                                       adaptive_list=True),
    "soak_1_standard": lambda: soak(1, fast_nodes=False),
    "review_expiry_job_standard": lambda: review_expiry_job(fast_nodes=False),
    "review_expiry_outcome_standard": lambda: review_expiry_outcome(fast_nodes=False),
    "review_expiry_job_fast": review_expiry_job_fast,
    "review_expiry_outcome_fast": review_expiry_outcome_fast,
    "soak_13_hard_reset": soak_hard_reset,
    "hard_reset_at_record": hard_reset_at_record,
    "stall_hard_reset": stall_hard_reset,
    "soak_13_hard_reset_standard": lambda: soak_hard_reset(fast_nodes=False),
    "fast_deadline": fast_deadline,
    "fast_pbch": fast_pbch,
    "fast_rnti_pair": fast_rnti_pair,
    "fast_crc_fail": fast_crc_fail,
    "fast_differ": fast_differ,
    "fast_differ_standard": lambda: fast_differ(fast_nodes=False),
    "adaptive_retry": adaptive_retry,
    "level16_retry_adaptive": level16_retry,
    "level16_retry_adaptive_standard": lambda: level16_retry(fast_nodes=False),
    "slot48_et_adaptive_standard": lambda: slot48(seeds=10, early_term=True, noisy=46, fast_nodes=False,
                                                  adaptive_list=True),
    "adaptive_pbch": adaptive_pbch,
    "adaptive_rnti_pair": adaptive_rnti_pair,
    "adaptive_crc_fail": adaptive_crc_fail,
    "adaptive_saturate": adaptive_saturate,
    "adaptive_expiry_passes": adaptive_expiry_passes,
    "adaptive_expiry_buffers": adaptive_expiry_buffers,
    "adaptive_modes": adaptive_modes,
    "adaptive_resets": adaptive_resets,
    "soak_1_adaptive": lambda: soak(1, adaptive_list=True),
    "pbch_search": pbch_search,
    "pbch_stale": pbch_stale,
    "pbch_cell_change": pbch_cell_change,
    "pbch_keep_expiry": pbch_keep_expiry,
    "pbch_bad_keep": pbch_bad_keep,
    "pbch_start_order": pbch_start_order,
    "pbch_modes": pbch_modes,
    "pbch_saturate": pbch_saturate,
    "pbch_resets": pbch_resets,
    "soak_2_pbch": lambda: soak(2, history=True),
    "soak_4_segments": lambda: soak(4, segments=True),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", default=list(CASES))
    parser.add_argument("--out", type=pathlib.Path, default=OUT_DIR)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    for name in args.cases:
        case = CASES[name]()
        path = args.out / f"{name}.txt"
        path.write_text(case.text())
        statuses = {}
        for candidate in case.model.candidates:
            if candidate.record:
                label = sm.STATUS_NAMES[candidate.record[0]]
                statuses[label] = statuses.get(label, 0) + 1
        print(f"{path.name}: {sum(len(epoch) for epoch in case.epochs)} lines, last epoch {statuses}, "
              f"{path.stat().st_size} bytes")


if __name__ == "__main__":
    main()
