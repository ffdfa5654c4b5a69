"""Write the top-level test cases (dv/tests/cases/top/<name>.txt) from the slot model."""

import argparse
import pathlib

import numpy as np

from . import slot_model as sm
from .channel import qpsk_soft, quantise, llr_from_bits
from .polar import encode_dci, encode_pbch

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
ID_VALUE = 0x5253_4C01

CTRL_ENABLE = 1
CTRL_EARLY_TERM = 2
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

    def __init__(self, name, seed, early_term=False, deadline_never=NEVER):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.early_term = early_term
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
        self.step("write", hex_of(address, 12), hex_of(data & 0xFFFFFFFF, 32))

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
            self.write(REG_CTRL, CTRL_ENABLE | (CTRL_EARLY_TERM if self.early_term else 0))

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

    def hard_reset(self, cycles=4):
        self.step("hardreset", cycles)
        self.close_epoch(optional=True)
        memory, payload_errors = self.model.memory, self.model.payload_errors
        self.model = sm.SlotModel(early_term=self.early_term, deadline_never=self.deadline_never)
        self.model.memory, self.model.payload_errors = memory, payload_errors
        self.next_index = 0
        self.confirmed_cons = 0
        self.drops = [0, 0]

    def check_counters(self):
        counters = self.model.counters
        self.read(REG_CNT_DECODES, counters["decodes"])
        self.read(REG_CNT_SHARED, counters["shared"])
        self.read(REG_CNT_LATE, counters["late"])
        self.read(REG_CNT_DROPPED, counters["dropped"])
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

def dci_levels():
    case = Case("dci_levels", 1)
    regions = [(0, 128), (128, 64), (192, 16)]
    case.setup(regions)
    indices = []
    for number, noise in ((101, None), (102, NOISY_ESN0_DB)):
        tag = number & 0xFF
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


def deadline():
    case = Case("deadline", 5)
    case.setup([(0, 64), (64, 64)])
    case.knob("step_limit", 400000)

    def slot(number, region, deadline_value, mix, calibrated=None):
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
    for address in (REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERR_CAUSE, REG_JOB_BASE_LO,
                    REG_JOB_SIZE, REG_JOB_PROD, REG_JOB_CONS, REG_RES_PROD, REG_RES_CONS,
                    REG_REGION0, REG_CNT_DECODES, REG_CNT_DROPPED):
        case.read(address, 0)
    case.read(REG_STATUS, 0, 0x0003_7F0F)

    # Register rules: unmapped addresses, read-only fields, locked
    # configuration and out-of-range indices
    for address in (0x018, 0x034, 0x0A0, 0x0FC, 0x110, 0xFFC):
        case.step("readerr", hex_of(address, 12))
        case.step("writeerr", hex_of(address, 12), hex_of(0xFFFF_FFFF, 32))
    case.write(0x000, 0)
    case.read(0x000, ID_VALUE)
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
    case.read(REG_CTRL, CTRL_ENABLE | CTRL_EARLY_TERM)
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
    case.write(REG_CTRL, 0)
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
    case.write(REG_CTRL, 0)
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


def level16():
    case = Case("level16", 14)
    case.setup([(0, 16)])
    rnti = case.rnti()
    _, units = case.dci_units(140, rnti, 16)
    case.units(0, 0, 0x10, units)
    indices = case.ring(sm.slot_open_desc(0x1010, NEVER, 1), sm.dci_desc(1, 0, 0, 16, [140], [rnti]),
                        sm.slot_close_desc(0x1010))
    case.publish(wait_admission=False)
    case.wait_record(indices[1])
    case.step("level16", indices[1], 1500)
    case.finish()
    return case


def slot48(seeds=1, early_term=False, noisy=0):
    name = "slot48_et" if early_term else "slot48"
    case = Case(name, 15 + int(early_term), early_term=early_term)
    case.setup([(0, 168)])
    case.knob("step_limit", 400000)
    group = 1 if early_term else 0
    for seed in range(seeds):
        number = 0x4800 + seed
        tag = number & 0xFF
        allocator = Allocator({0: 168})
        mix = slot48_mix(case.rng)
        noise_only = set(case.rng.choice(len(mix), noisy, replace=False).tolist()) if noisy else set()
        descriptors = [sm.slot_open_desc(number, NEVER, 1)]
        for position, (al, A) in enumerate(mix):
            rnti = case.rnti()
            if position in noise_only:
                units = case.noise_units(al)
            else:
                _, units = case.dci_units(A, rnti, al)
            region, unit = allocator.take(al)
            case.units(region, unit, tag, units)
            descriptors.append(sm.dci_desc(position, region, unit, al, [A], [rnti]))
        descriptors.append(sm.slot_close_desc(number))
        indices = case.ring(*descriptors)
        case.publish(wait_admission=False)
        case.wait_record(indices[-1])
        case.step("resolve", indices[-1], group)
        case.wait(16)
    if early_term:
        case.step("target", group, 12000, "slot48-early-termination-mean")
    else:
        case.step("target", group, 24000, "slot48-last-LLR-to-slot_done")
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

    # Refused by admission
    refused = [job(11, 180), job(1013, 1087), job(100, 8193), job(19, 24), job(360, 1088),
               job(100, 300, PAYLOAD_BASE + 0xA08), job(12, 20), job(19, 27), job(20, 30)]

    slots = []
    # Slot 0x510 in regions 0 and 2, slot 0x511 in region 1
    for number, region, layout in (
            (0x510, 0, [("dci", 4, 39), job(12, 21), job(100, 8192), ("dci", 2, 57), job(19, 400),
                        refused[0], ("pbch",), job(20, 100), refused[1], job(1012, 1024),
                        ("dci", 8, 57), job(100, 500, single), job(19, 28), job(100, 112),
                        refused[2], job(12, 8192), refused[6]]),
            (0x511, 1, [("dci", 1, 39), job(20, 32), job(1012, 1023), refused[3], ("dci", 2, 39),
                        job(300, 600, middle), job(100, 300), refused[4], job(19, 1000),
                        ("dci", 4, 57), refused[5], job(1012, 1087, last), job(20, 8192),
                        job(12, 100), refused[7], job(100, 160), refused[8],
                        job(1012, 1040, crossing)])):
        tag = number & 0xFF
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
        slots.append((tag, packets, descriptors))

    # The first slot's data, both slots, then the second slot's data while the first drains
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
        case.write(REG_CTRL, 0)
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
    case.write(REG_CTRL, CTRL_ENABLE)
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
    case.write(REG_CTRL, CTRL_ENABLE)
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


def review_expiry_job():
    # Each slot expires while level-16 decodes fill the engine, gather and
    # the job register, and the next slot reuses its region at once
    case = Case("review_expiry_job", 62)
    case.setup([(0, 96), (96, 96)])
    case.knob("step_limit", 100000)
    number = 0x0240
    for deadline in (1200, 1800, 2400):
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
        number += 1
    # A slot without a deadline after the last expiry
    tag = number & 0xFF
    rnti = case.rnti()
    case.units(0, 0, tag, case.dci_units(140, rnti, 16)[1])
    indices = case.ring(sm.slot_open_desc(number, NEVER, 1), sm.dci_desc(1, 0, 0, 16, [140], [rnti]),
                        sm.slot_close_desc(number))
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])
    case.step("cntlate")
    case.finish()
    return case


def review_expiry_outcome():
    # X and Y are the same dci and share a decode, Z has its own, and the
    # deadline sweeps across the outcomes cycle by cycle
    case = Case("review_expiry_outcome", 63)
    case.setup([(0, 16), (16, 16)])
    case.knob("step_limit", 100000)

    def slot(number, region, deadline_offset=None):
        tag = number & 0xFF
        shared, own = case.rnti(), case.rnti()
        case.units(region, 0, tag, case.dci_units(20, shared, 1)[1])
        case.units(region, 1, tag, case.dci_units(20, own, 1)[1])
        deadline = NEVER if deadline_offset is None else 5000
        descriptors = [sm.slot_open_desc(number, deadline, 1 << region),
                       sm.dci_desc(1, region, 0, 1, [20], [shared]),
                       sm.dci_desc(2, region, 0, 1, [20], [shared]),
                       sm.dci_desc(3, region, 1, 1, [20], [own]),
                       sm.slot_close_desc(number)]
        indices = case.ring(*descriptors)
        if deadline_offset is not None:
            case.steps = [line for line in case.steps if not line.startswith(f"desc {indices[0]} ")]
            case.step("descd", case.entry(indices[0]), deadline_offset, hex_of(descriptors[0], 256))
        case.publish(wait_admission=False)
        case.wait_record(indices[-1])
        case.wait(16)
        return indices

    calibration = slot(0x0330, 0)
    case.step("calib", calibration[3])
    number = 0x0331
    for offset in range(-30, 6, 3):
        slot(number, number % 2, offset)
        number += 1
    case.step("cntlate")
    case.finish()
    return case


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
    case.write(REG_CTRL, 0)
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
    case.write(REG_CTRL, 0)
    case.setup([(0, 16), (16, 16)], res_base=RES_BASE + 0x1000)
    case.units(0, 0, tag, case.dci_units(20, rnti, 1)[1])
    indices = case.ring(sm.slot_open_desc(number, NEVER, 0b01), sm.dci_desc(1, 0, 0, 1, [20], [rnti]),
                        sm.slot_close_desc(number))
    case.publish(wait_admission=False)
    case.wait_record(indices[-1])
    case.check_counters()
    case.finish()
    return case



CASES = {
    "dci_levels": dci_levels,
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
    "review_region_move": review_region_move,
    "review_region_control": lambda: review_region_move(moved=False),
    "review_expiry_job": review_expiry_job,
    "review_expiry_outcome": review_expiry_outcome,
    "review_table_entries": review_table_entries,
    "review_slot_done_release": review_slot_done_release,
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
