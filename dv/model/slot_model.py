"""Transaction-level model of the block at its ports: admission, slots, deduplication and records."""

from dataclasses import dataclass, field

import numpy as np

from .decoder import LIST_SIZE, MAX_RNTI_SLOTS, clamp_input, decode, decode_mother, recover_fixed
from .pbch_combine import HISTORY_ENTRIES, History, combine_pass, descriptor_error, pbch_code
from .polar import DCI, PBCH, encode_uci_job, uci_job_valid, uci_segments

# Descriptor and record kinds
DESC_SLOT_OPEN = 1
DESC_DCI = 2
DESC_PBCH = 3
DESC_UCI = 4
DESC_SLOT_CLOSE = 5

REC_RESULT = 1
REC_SLOT_DONE = 2
REC_UCI_DONE = 3

OK = 0
NODCI = 1
LATE = 2
ERROR = 3
STATUS_NAMES = {OK: "ok", NODCI: "nodci", LATE: "late", ERROR: "error"}

# Block limits
TABLE_ENTRIES = 64
SLOT_CONTEXTS = 2
REGIONS = 8
UNIT_LLRS = 108
UNIT_BEATS = 9
BEAT_LLRS = 12
A_MAX = 140
LEVELS = (1, 2, 4, 8, 16)
PBCH_A = 32
PBCH_E = 864
PBCH_UNITS = 8
CYCLES_MAX = (1 << 24) - 1

# A deadline at or below AT_ONCE expires before any decode can finish, one at
# or above NEVER outlasts every test, and one in between races the decodes.
DEADLINE_AT_ONCE = 16
DEADLINE_NEVER = 1 << 24

WORDS = 8


# Bit fields of 256-bit descriptors and records

def put(value, low, width, field_value):
    if not 0 <= field_value < (1 << width):
        raise ValueError(f"field at bit {low} does not fit {width} bits: {field_value}")
    return value | (field_value << low)


def get(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def to_words(value):
    return [(value >> (32 * i)) & 0xFFFFFFFF for i in range(WORDS)]


def from_words(words):
    value = 0
    for i, word in enumerate(words):
        value |= (word & 0xFFFFFFFF) << (32 * i)
    return value


def field_mask(*fields):
    mask = 0
    for low, width in fields:
        mask |= ((1 << width) - 1) << low
    return mask


F_KIND = (0, 4)
F_STATUS = (4, 4)
F_TAG = (8, 8)
F_SLOT = (16, 16)
F_RING_INDEX = (32, 16)
F_RNTI = (48, 16)
F_A = (64, 8)
F_METRIC = (72, 10)
F_CYCLES = (88, 24)
F_PAYLOAD = (112, 144)
F_COUNTS = (64, 32)
F_MODE = (82, 1)
F_ADAPTIVE = (83, 1)
F_LIST = (84, 4)
F_DONE_MODE = (48, 1)
F_DONE_ADAPTIVE = (49, 1)
F_OPEN_MODE_VALID = (72, 1)
F_OPEN_FAST = (73, 1)
F_OPEN_ADAPTIVE = (74, 1)
ALL_BITS = (1 << 256) - 1

# PBCH history fields of the pbch descriptor and of its result record
F_PBCH_KEEP = (32, 1)
F_PBCH_KEEP_ENTRY = (33, 2)
F_PBCH_KEEP_TAG = (40, 8)
F_PBCH_MASK = (48, 4)
F_PBCH_SFN_CHECK = (52, 1)
F_PBCH_SFN6 = (53, 1)
F_PBCH_SFN24 = (54, 1)
F_REC_KEEP_ENTRY = (144, 2)
F_REC_KEPT = (146, 1)
F_REC_MASK = (148, 4)


def pbch_tag_field(entry):
    return (64 + 8 * entry, 8)


def pbch_word_field(entry):
    return (128 + 32 * entry, 32)


def slot_open_desc(slot, deadline, region_mask, tag=0, mode=None):
    """mode is (fast_nodes, adaptive_list) with mode-valid set, or None for the CTRL bits."""
    value = put(0, 0, 4, DESC_SLOT_OPEN)
    value = put(value, 8, 8, tag)
    value = put(value, 16, 16, slot)
    value = put(value, 32, 32, deadline)
    value = put(value, 64, 8, region_mask)
    if mode is not None:
        value = put(value, *F_OPEN_MODE_VALID, 1)
        value = put(value, *F_OPEN_FAST, int(mode[0]))
        value = put(value, *F_OPEN_ADAPTIVE, int(mode[1]))
    return value


def slot_close_desc(slot, tag=0):
    return put(put(put(0, 0, 4, DESC_SLOT_CLOSE), 8, 8, tag), 16, 16, slot)


def dci_desc(tag, region, first_unit, al, sizes, rntis, E=0, link=None, rnti_count=None):
    """sizes is (A0,) or (A0, A1); link is (region, unit) of the partner."""
    value = put(0, 0, 4, DESC_DCI)
    value = put(value, 8, 8, tag)
    value = put(value, 16, 3, region)
    value = put(value, 24, 8, first_unit)
    value = put(value, 32, 5, al)
    value = put(value, 40, 3, len(rntis) if rnti_count is None else rnti_count)
    value = put(value, 48, 11, E)
    value = put(value, 64, 8, sizes[0])
    value = put(value, 72, 8, sizes[1] if len(sizes) > 1 else 0)
    if link is not None:
        value = put(value, 80, 1, 1)
        value = put(value, 81, 3, link[0])
        value = put(value, 88, 8, link[1])
    for slot, rnti in enumerate(rntis[:MAX_RNTI_SLOTS]):
        value = put(value, 128 + 16 * slot, 16, rnti)
    return value


def pbch_desc(tag, region, first_unit, keep=None, keep_tag=0, mask=0, tags=None, words=None, sfn=None):
    """keep is the keep entry or None; tags and words give each entry's tag and difference word;
    sfn is the expected (a''(6), a''(24)) with the SFN check set, or None."""
    value = put(put(put(put(0, 0, 4, DESC_PBCH), 8, 8, tag), 16, 3, region), 24, 8, first_unit)
    if keep is not None:
        value = put(value, *F_PBCH_KEEP, 1)
        value = put(value, *F_PBCH_KEEP_ENTRY, keep)
        value = put(value, *F_PBCH_KEEP_TAG, keep_tag)
    value = put(value, *F_PBCH_MASK, mask)
    for entry in range(HISTORY_ENTRIES):
        if tags is not None:
            value = put(value, *pbch_tag_field(entry), tags[entry])
        if words is not None:
            value = put(value, *pbch_word_field(entry), words[entry])
    if sfn is not None:
        value = put(value, *F_PBCH_SFN_CHECK, 1)
        value = put(value, *F_PBCH_SFN6, sfn[0])
        value = put(value, *F_PBCH_SFN24, sfn[1])
    return value


# UCI descriptor fields
F_UCI_A = (64, 11)
F_UCI_E = (80, 15)
F_UCI_ADDRESS = (128, 40)


def uci_desc(tag, A, E, address):
    value = put(0, 0, 4, DESC_UCI)
    value = put(value, 8, 8, tag)
    value = put(value, *F_UCI_A, A)
    value = put(value, *F_UCI_E, E)
    return put(value, *F_UCI_ADDRESS, address)


def uci_payload_reads(address, A, E):
    """The payload reads of an admitted UCI job, in issue order, as (address, beats).

    A two-segment job reads segment 0's beats and then the beats from the one
    holding a(s) to the one holding a(A - 1), so the beat holding a(s - 1) and
    a(s) is read twice when s is not a multiple of 128.
    """
    plan = uci_segments(A, E)
    if not plan.two:
        return [(address, -(-A // 128))]
    first = plan.s // 128
    return [(address, -(-plan.s // 128)), (address + 16 * first, (A - 1) // 128 - first + 1)]


def demod_user(region, unit, slot_tag):
    return region | (unit << 3) | (slot_tag << 11)


@dataclass
class Expect:
    """One record the testbench must see for a ring index, as value and mask alternatives."""
    ring_index: int
    kind: int
    alternatives: list = field(default_factory=list)
    optional: bool = False
    members: list = field(default_factory=list)
    uplink_beats: int = 0
    uplink_bits: object = None
    note: str = ""

    def add(self, value, mask):
        pair = (value & mask, mask)
        if pair not in self.alternatives:
            self.alternatives.append(pair)

    def matches(self, value):
        return any((value & mask) == want for want, mask in self.alternatives)


@dataclass
class UciJob:
    index: int
    tag: int
    A: int
    E: int
    address: int
    bad: bool
    read_error: bool
    reads: list = field(default_factory=list)


@dataclass
class Decode:
    index: int
    slot: object
    kind: int
    A: int
    E: int
    al: int
    units: list
    partner_units: list
    key: tuple
    rntis: list
    order: int
    size_index: int
    dispatched: bool = False
    outcome: object = None
    started: bool = False
    llrs: object = None
    history: object = None
    exclusive: bool = False
    sfn_check: object = None
    candidate: object = None
    alternatives: list = field(default_factory=list)
    stopped: bool = False


@dataclass
class Candidate:
    ring_index: int
    tag: int
    slot: object
    kind: int
    sizes: list
    rntis: list
    rnti0: int = 0
    decodes: list = field(default_factory=list)
    error: bool = False
    record: object = None
    history: object = None


@dataclass
class World:
    """One history state that the block's timing allows.

    stopped holds the racing slots whose deadline has already passed in this
    state, so their later history candidates make no pass.
    """
    history: History = field(default_factory=History)
    stopped: frozenset = frozenset()

    def copy(self, stop=None):
        history = History(llrs=self.history.llrs.copy(), valid=self.history.valid.copy(),
                          tags=self.history.tags.copy())
        return World(history, self.stopped | ({stop} if stop is not None else set()))

    def key(self, live):
        entries = tuple((int(self.history.tags[k]), self.history.llrs[k].tobytes())
                        for k in range(HISTORY_ENTRIES) if self.history.valid[k])
        return tuple(self.history.valid.tolist()), entries, frozenset(self.stopped & live)

    def valid_bits(self):
        return sum(1 << k for k in range(HISTORY_ENTRIES) if self.history.valid[k])


@dataclass
class Slot:
    number: int
    tag: int
    mask: int
    deadline: int
    open_index: int
    close_index: int = None
    candidates: list = field(default_factory=list)
    expired: bool = False
    done: bool = False
    race: bool = False
    uncertain: bool = False
    fast_nodes: bool = False
    adaptive_list: bool = False


class SlotModel:
    """Descriptors, packets and register settings in, expected records out.

    The model is untimed: every decode that can start finishes before the next
    event. Where the block's timing decides an outcome (a deadline that races
    the decodes), the expected record lists every outcome the specification
    allows.
    """

    def __init__(self, early_term=False, deadline_never=DEADLINE_NEVER, fast_nodes=True,
                 adaptive_list=False):
        self.deadline_never = deadline_never
        self.ring_size = 1 << 16
        self.regions = [(0, 0)] * REGIONS
        self.early_term = early_term
        self.fast_nodes = fast_nodes
        self.adaptive_list = adaptive_list
        self.units = {}
        self.ring = {}
        self.memory = {}
        self.payload_errors = []
        self.job_cons = 0
        self.job_prod = 0
        self.job_error_index = None
        self.halted = False
        self.slots = []
        self.current = None
        self.entries = 0
        self.decodes = []
        self.candidates = []
        self.uci_jobs = []
        self.expects = {}
        self.completion = []
        self.counters = {"decodes": 0, "shared": 0, "late": 0, "dropped": 0, "second": 0}
        self.blocked = None
        self.worlds = [World()]

    # Configuration

    def set_region(self, region, base, count):
        # A changed register drops every unit written through the region,
        # whatever its tag and wherever the region now points
        if self.regions[region] != (base, count):
            for place in [place for place, held in self.units.items() if held[2] == region]:
                del self.units[place]
        self.regions[region] = (base, count)

    def set_fast_nodes(self, on):
        """CTRL.FAST_NODES, which a slot takes at its slot_open admission."""
        self.fast_nodes = bool(on)

    def set_adaptive_list(self, on):
        """CTRL.ADAPTIVE_LIST, taken like CTRL.FAST_NODES."""
        self.adaptive_list = bool(on)

    def buffer_unit(self, region, unit):
        return self.regions[region][0] + unit

    # Demodulator packets

    def region_holder(self, region):
        for slot in self.slots:
            if not slot.done and slot.mask >> region & 1:
                return slot
        return None

    def packet(self, user, llrs, beats=UNIT_BEATS):
        """Returns True when the packet is stored."""
        region, unit, tag = user & 7, (user >> 3) & 0xFF, (user >> 11) & 0xFF
        llrs = np.asarray(llrs, dtype=np.int64)
        stored = False
        if beats == UNIT_BEATS and unit < self.regions[region][1]:
            place = self.buffer_unit(region, unit)
            held = self.units.get(place)
            holder = self.region_holder(region)
            if holder is not None:
                stored = holder.tag == tag and held is None
            else:
                stored = held is None or 1 <= (tag - held[0]) % 256 <= 127
            if stored:
                self.units[place] = (tag, llrs.copy(), region)
        if not stored:
            self.counters["dropped"] += 1
        self.settle()
        return stored

    # System memory

    def write_memory(self, address, line):
        """One 16-byte line at a 16-byte aligned address, byte 0 in bits 7:0."""
        self.memory[address >> 4] = line

    def fail_payload_read(self, low, high):
        """Reads of the 16-byte lines in [low, high) get an error response."""
        self.payload_errors.append((low, high))

    def payload_read_fails(self, address, A, E):
        """Whether any beat of any of the job's reads gets an error response."""
        lines = [start + 16 * beat for start, beats in uci_payload_reads(address, A, E)
                 for beat in range(beats)]
        return any(low <= line < high for line in lines for low, high in self.payload_errors)

    def payload_bits(self, address, count):
        bits = np.zeros(count, dtype=np.int64)
        for k in range(count):
            byte = address + k // 8
            line = self.memory.get(byte >> 4, 0)
            bits[k] = (line >> (8 * (byte & 15) + k % 8)) & 1
        return bits

    # Job ring

    def write_descriptor(self, index, value):
        self.ring[index] = value

    def publish(self, prod):
        self.job_prod = prod
        self.settle()

    def fail_job_read(self, index):
        """The read burst that starts at ring index fails."""
        self.job_error_index = index
        self.settle()

    def admission_block(self):
        """Why the reader cannot admit ring[job_cons] now, or None."""
        if self.halted:
            return "halted"
        if self.job_cons == self.job_prod:
            return "empty"
        if self.job_cons == self.job_error_index:
            return "halted"
        value = self.ring[self.job_cons]
        kind = get(value, 0, 4)
        if kind == DESC_SLOT_OPEN:
            open_slots = [slot for slot in self.slots if not slot.done]
            if len(open_slots) >= SLOT_CONTEXTS:
                return "third"
            mask = get(value, 64, 8)
            if any(slot.mask & mask for slot in open_slots):
                return "held"
        if kind != DESC_SLOT_OPEN and kind != DESC_SLOT_CLOSE and self.entries >= TABLE_ENTRIES:
            return "full"
        return None

    def close_by_open(self):
        """A slot_open read while the current slot is open closes it first, even if the open then waits."""
        if self.halted or self.job_cons in (self.job_prod, self.job_error_index):
            return
        value = self.ring[self.job_cons]
        if get(value, 0, 4) == DESC_SLOT_OPEN and self.current is not None:
            self.current.close_index = self.job_cons
            self.current = None

    def settle(self):
        while True:
            progress = False
            self.close_by_open()
            self.blocked = self.admission_block()
            if self.blocked == "halted" and self.job_cons == self.job_error_index:
                self.halted = True
            if self.blocked is None:
                self.admit(self.job_cons, self.ring[self.job_cons])
                self.job_cons += 1
                progress = True
            progress |= self.run_decodes()
            progress |= self.finish_slots()
            if not progress:
                return

    def admit(self, index, value):
        kind = get(value, 0, 4)
        tag = get(value, 8, 8)
        if kind == DESC_SLOT_OPEN:
            self.open_slot(index, value)
        elif kind == DESC_SLOT_CLOSE:
            if self.current is not None:
                self.current.close_index = index
                self.current = None
        elif kind in (DESC_DCI, DESC_PBCH):
            self.admit_candidate(index, value, kind, tag)
        elif kind == DESC_UCI:
            self.admit_uci(index, value, tag)
        else:
            self.error_record(index, tag, None)

    def open_slot(self, index, value):
        slot = Slot(number=get(value, 16, 16), tag=get(value, 16, 8), mask=get(value, 64, 8),
                    deadline=get(value, 32, 32), open_index=index)
        slot.race = DEADLINE_AT_ONCE < slot.deadline < self.deadline_never
        # The descriptor's mode bits when mode-valid is set, else the CTRL bits now
        if get(value, *F_OPEN_MODE_VALID):
            slot.fast_nodes = bool(get(value, *F_OPEN_FAST))
            slot.adaptive_list = bool(get(value, *F_OPEN_ADAPTIVE))
        else:
            slot.fast_nodes = self.fast_nodes
            slot.adaptive_list = self.adaptive_list
        for region in range(REGIONS):
            if slot.mask >> region & 1:
                base, count = self.regions[region]
                for unit in range(base, base + count):
                    held = self.units.get(unit)
                    if held is not None and held[0] != slot.tag:
                        del self.units[unit]
        self.slots.append(slot)
        self.current = slot
        if slot.deadline <= DEADLINE_AT_ONCE:
            slot.expired = True

    # Candidates

    def descriptor_fields(self, value, kind):
        if kind == DESC_PBCH:
            history = {"keep": get(value, *F_PBCH_KEEP_ENTRY) if get(value, *F_PBCH_KEEP) else None,
                       "keep_tag": get(value, *F_PBCH_KEEP_TAG), "mask": get(value, *F_PBCH_MASK),
                       "tags": tuple(get(value, *pbch_tag_field(k)) for k in range(HISTORY_ENTRIES)),
                       "words": tuple(get(value, *pbch_word_field(k)) for k in range(HISTORY_ENTRIES)),
                       "sfn": ((get(value, *F_PBCH_SFN6), get(value, *F_PBCH_SFN24))
                               if get(value, *F_PBCH_SFN_CHECK) else None)}
            return {"region": get(value, 16, 3), "unit": get(value, 24, 8), "al": PBCH_UNITS,
                    "rnti_count": 1, "E": PBCH_E, "sizes": [PBCH_A], "link": None, "rntis": [0],
                    "rnti0": 0, "history": history}
        count = get(value, 40, 3)
        link = (get(value, 81, 3), get(value, 88, 8)) if get(value, 80, 1) else None
        A0, A1 = get(value, 64, 8), get(value, 72, 8)
        sizes = [A0] + ([A1] if A1 and A1 != A0 else [])
        return {"region": get(value, 16, 3), "unit": get(value, 24, 8), "al": get(value, 32, 5),
                "rnti_count": count, "E": get(value, 48, 11), "sizes": sizes, "link": link,
                "rntis": [get(value, 128 + 16 * slot, 16) for slot in range(min(count, 4))],
                "rnti0": get(value, 128, 16)}

    def bad_candidate(self, fields, kind, slot):
        al = fields["al"]
        places = [(fields["region"], fields["unit"])]
        if fields["link"] is not None:
            places.append(fields["link"])
        for region, unit in places:
            if not slot.mask >> region & 1:
                return True
            if unit + al > self.regions[region][1]:
                return True
        if kind == DESC_PBCH:
            return descriptor_error(fields["history"]["mask"], fields["history"]["keep"])
        if al not in LEVELS:
            return True
        if not 1 <= fields["rnti_count"] <= 4:
            return True
        A0 = fields["sizes"][0]
        if not 1 <= A0 <= A_MAX or any(A > A_MAX for A in fields["sizes"][1:]):
            return True
        E = fields["E"] or UNIT_LLRS * al
        return any(A + 24 > E for A in fields["sizes"]) or E > UNIT_LLRS * al

    def admit_candidate(self, index, value, kind, tag):
        slot = self.current
        fields = self.descriptor_fields(value, kind)
        if slot is None:
            self.error_record(index, tag, None, fields)
            return
        candidate = Candidate(ring_index=index, tag=tag, slot=slot, kind=kind,
                              sizes=fields["sizes"], rntis=fields["rntis"],
                              rnti0=fields["rnti0"], history=fields.get("history"))
        slot.candidates.append(candidate)
        self.candidates.append(candidate)
        self.entries += 1
        if self.bad_candidate(fields, kind, slot):
            candidate.error = True
            self.complete(candidate)
            return
        if slot.expired:
            self.complete(candidate)
            return
        E = fields["E"] or UNIT_LLRS * fields["al"]
        decode_kind = PBCH if kind == DESC_PBCH else DCI
        units = [(fields["region"], fields["unit"] + i) for i in range(fields["al"])]
        partner = []
        if fields["link"] is not None:
            partner = [(fields["link"][0], fields["link"][1] + i) for i in range(fields["al"])]
        shared = False
        # History candidates and SFN-checked pbch never share a decode
        history, sfn_check = None, None
        if kind == DESC_PBCH:
            sfn_check = fields["history"]["sfn"]
            if fields["history"]["keep"] is not None or fields["history"]["mask"]:
                history = fields["history"]
        exclusive = history is not None or sfn_check is not None
        for size_index, A in enumerate(fields["sizes"]):
            key = (fields["region"], fields["unit"], fields["al"], E, A, decode_kind, fields["link"])
            # Only the oldest pending match is tried; when the union does not
            # fit, the size gets its own decode even if a younger one would do.
            match = None
            for other in [] if exclusive else self.decodes:
                if other.slot is slot and not other.dispatched and other.key == key and not other.exclusive:
                    union = other.rntis + [r for r in candidate.rntis if r not in other.rntis]
                    if len(union) <= MAX_RNTI_SLOTS:
                        match = other
                    break
            if match is not None:
                match.rntis += [r for r in candidate.rntis if r not in match.rntis]
                candidate.decodes.append(match)
                shared = True
                continue
            new = Decode(index=len(self.decodes), slot=slot, kind=decode_kind, A=A, E=E,
                         al=fields["al"], units=units, partner_units=partner, key=key,
                         rntis=list(dict.fromkeys(candidate.rntis)), order=len(self.decodes),
                         size_index=size_index, history=history, exclusive=exclusive,
                         sfn_check=sfn_check, candidate=candidate)
            self.decodes.append(new)
            candidate.decodes.append(new)
        if shared:
            self.counters["shared"] += 1

    def admit_uci(self, index, value, tag):
        A, E, address = get(value, *F_UCI_A), get(value, *F_UCI_E), get(value, *F_UCI_ADDRESS)
        bad = not uci_job_valid(A, E) or address % 16 != 0
        reads = [] if bad else uci_payload_reads(address, A, E)
        read_error = not bad and self.payload_read_fails(address, A, E)
        expect = Expect(ring_index=index, kind=REC_UCI_DONE)
        value = put(put(put(0, 0, 4, REC_UCI_DONE), 8, 8, tag), 32, 16, index % self.ring_size)
        # The cycles field depends on the uplink, so the testbench checks it by rule
        mask = field_mask(F_KIND, F_STATUS, F_TAG, F_RING_INDEX)
        if bad or read_error:
            expect.add(put(value, 4, 4, ERROR), mask)
            expect.note = "payload read error" if read_error else "refused"
        else:
            expect.add(put(value, 4, 4, OK), mask)
            expect.uplink_beats = -(-E // 8)
            expect.uplink_bits = encode_uci_job(self.payload_bits(address, A), E)
        self.uci_jobs.append(UciJob(index=index, tag=tag, A=A, E=E, address=address, bad=bad,
                                    read_error=read_error, reads=reads))
        self.add_expect(expect)

    # Decoding

    def unit_data(self, slot, region, unit):
        held = self.units.get(self.buffer_unit(region, unit))
        if held is None or held[0] != slot.tag:
            return None
        return held[1]

    def ready(self, item):
        return all(self.unit_data(item.slot, region, unit) is not None
                   for region, unit in item.units + item.partner_units)

    def received(self, item):
        own = np.concatenate([self.unit_data(item.slot, r, u) for r, u in item.units])
        llrs = clamp_input(own)
        if item.partner_units:
            partner = np.concatenate([self.unit_data(item.slot, r, u) for r, u in item.partner_units])
            llrs = llrs + clamp_input(partner)
        return llrs[:item.E]

    def run_decodes(self):
        progress = False
        may_start = self.blocked in ("full", "third", "held", "halted")
        pending = [item for item in self.decodes if not item.dispatched and not item.slot.expired]
        pending.sort(key=lambda item: (self.slots.index(item.slot), item.order))
        for item in pending:
            if item.slot.close_index is None and not may_start:
                continue
            if not self.ready(item):
                continue
            if item.history is not None and item is not self.oldest_history():
                continue
            item.dispatched = True
            item.llrs = self.received(item)
            if item.history is not None:
                self.history_pass(item)
            else:
                item.outcome = decode(item.llrs, item.A, item.E, item.kind, item.rntis, et=self.early_term,
                                      fast=item.slot.fast_nodes, adaptive=item.slot.adaptive_list,
                                      sfn_check=item.sfn_check)
            if item.outcome is None or not item.outcome.error:
                self.counters["decodes"] += 1
                item.started = True
                self.counters["second"] += int(item.outcome is not None and item.outcome.second_pass)
            progress = True
        for candidate in self.candidates:
            if candidate.record is None and candidate.decodes and \
                    all(item.outcome is not None or item.stopped for item in candidate.decodes):
                self.complete(candidate)
                progress = True
        return progress

    # PBCH history

    def oldest_history(self):
        """History candidates start in admission order over both slots."""
        for item in self.decodes:
            if item.history is not None and not item.dispatched and item.candidate.record is None:
                return item
        return None

    def history_pass(self, item):
        """The pass of a history candidate in every history state, and the decode of each sum.

        In a slot whose deadline races the decodes the expiry can come before
        the pass, in it or after it, so each state branches into those three.
        """
        history = item.history
        own = recover_fixed(item.llrs[None, :], pbch_code())[0]
        arguments = dict(mask=history["mask"], words=history["words"], tags=history["tags"],
                         keep=history["keep"], keep_tag=history["keep_tag"])
        slot = item.slot
        worlds, decoded = [], {}
        for world in self.worlds:
            if id(slot) in world.stopped:
                worlds.append(world)
                continue
            complete = world.copy()
            passed = combine_pass(complete.history, own, **arguments)
            worlds.append(complete)
            key = passed.llrs.tobytes()
            if key not in decoded:
                decoded[key] = decode_mother(passed.llrs, item.A, item.E, item.kind, item.rntis,
                                             et=self.early_term, fast=slot.fast_nodes,
                                             adaptive=slot.adaptive_list, sfn_check=item.sfn_check)
            outcome = decoded[key]
            if all(self.result_key(outcome, passed) != self.result_key(*pair) for pair in item.alternatives):
                item.alternatives.append((outcome, passed))
            if slot.race:
                worlds.append(world.copy(stop=id(slot)))
                cut = world.copy(stop=id(slot))
                combine_pass(cut.history, own, abort_row=0, **arguments)
                worlds.append(cut)
        self.worlds = self.distinct(worlds)
        if item.alternatives:
            item.outcome = item.alternatives[0][0]
        else:
            item.stopped = True

    @staticmethod
    def result_key(outcome, passed):
        return (outcome.ok_mask, outcome.metric, outcome.list_size, outcome.payload.tobytes(), passed.keep,
                passed.kept, passed.mask)

    def distinct(self, worlds):
        live = {id(slot) for slot in self.slots if not slot.done}
        seen, kept = set(), []
        for world in worlds:
            key = world.key(live)
            if key not in seen:
                seen.add(key)
                kept.append(world)
        return kept

    def hist_valid(self):
        """Every HIST_VALID value that the block's timing allows now."""
        return sorted({world.valid_bits() for world in self.worlds})

    def expire(self, slot):
        """Deadline of the slot reaches 0 now."""
        slot.expired = True
        for candidate in slot.candidates:
            if candidate.record is None:
                self.complete(candidate)
        self.settle()

    # Records

    def best_ok(self, candidate, decodes):
        best = None
        for size_index, item in enumerate(candidate.decodes):
            if item not in decodes or item.outcome is None or item.outcome.error:
                continue
            for rnti_slot, rnti in enumerate(candidate.rntis if candidate.kind == DESC_DCI else [0]):
                position = item.rntis.index(rnti) if candidate.kind == DESC_DCI else 0
                if item.outcome.ok_mask >> position & 1:
                    rank = (item.outcome.metric, size_index, rnti_slot)
                    if best is None or rank < best[0]:
                        best = (rank, item, rnti)
        return best

    def result_value(self, candidate, status, item=None, rnti=None, outcome=None, passed=None):
        if outcome is None and item is not None:
            outcome = item.outcome
        value = put(0, 0, 4, REC_RESULT)
        value = put(value, 4, 4, status)
        value = put(value, 8, 8, candidate.tag)
        value = put(value, 16, 16, candidate.slot.number if candidate.slot else 0)
        value = put(value, 32, 16, candidate.ring_index % self.ring_size)
        if candidate.slot and candidate.slot.fast_nodes:
            value = put(value, *F_MODE, 1)
        if candidate.slot and candidate.slot.adaptive_list:
            value = put(value, *F_ADAPTIVE, 1)
        # The list size of the pass that decided an ok, else the full list
        value = put(value, *F_LIST, outcome.list_size if status == OK else LIST_SIZE)
        if status == OK:
            value = put(value, 48, 16, rnti)
            value = put(value, 64, 8, item.A)
            value = put(value, 72, 10, outcome.metric)
            for k, bit in enumerate(outcome.payload):
                value |= int(bit) << (112 + k)
        else:
            # RNTI slot 0 and A0 as the descriptor gives them, also when they are malformed
            value = put(value, 48, 16, candidate.rnti0)
            value = put(value, 64, 8, candidate.sizes[0])
        if passed is not None and status in (OK, NODCI):
            value = put(value, *F_REC_KEEP_ENTRY, max(passed.keep, 0))
            value = put(value, *F_REC_KEPT, int(passed.kept))
            value = put(value, *F_REC_MASK, passed.mask)
        return value

    def result_mask(self, status):
        return ALL_BITS & ~field_mask(F_CYCLES)

    def complete_history(self, candidate):
        """Record of a history candidate: one alternative for each pass and decode the timing allows."""
        item = candidate.decodes[0]
        slot = candidate.slot
        expect = Expect(ring_index=candidate.ring_index, kind=REC_RESULT)
        statuses = []
        if item.outcome is not None:
            for outcome, passed in item.alternatives:
                status = OK if outcome.ok_mask & 1 else NODCI
                statuses.append(status)
                expect.add(self.result_value(candidate, status, item, 0, outcome, passed),
                           self.result_mask(status))
        if not statuses or slot.race:
            statuses.append(LATE)
            expect.add(self.result_value(candidate, LATE), self.result_mask(LATE))
        if len(set(statuses)) > 1 and not slot.race:
            slot.uncertain = True
        candidate.record = (statuses[0], expect.alternatives[0][0])
        if statuses[0] == LATE:
            self.counters["late"] += 1
        self.entries -= 1
        self.completion.append(candidate.ring_index)
        self.add_expect(expect)

    def complete(self, candidate):
        if not candidate.error and candidate.decodes and candidate.decodes[0].history is not None:
            self.complete_history(candidate)
            return
        finished = [item for item in candidate.decodes if item.outcome is not None]
        if candidate.error:
            status = ERROR
        elif len(finished) < len(candidate.decodes) or not candidate.decodes:
            status = LATE
        else:
            status = OK if self.best_ok(candidate, finished) else NODCI
        if status == OK:
            _, item, rnti = self.best_ok(candidate, finished)
            value = self.result_value(candidate, OK, item, rnti)
        else:
            value = self.result_value(candidate, status)
        mask = self.result_mask(status)
        if status == ERROR:
            mask |= field_mask(F_CYCLES)
        expect = Expect(ring_index=candidate.ring_index, kind=REC_RESULT)
        expect.add(value, mask)
        slot = candidate.slot
        if slot.race and status in (OK, NODCI):
            expect.add(self.result_value(candidate, LATE), self.result_mask(LATE))
            for item in candidate.decodes:
                partial = self.best_ok(candidate, [item])
                if partial:
                    expect.add(self.result_value(candidate, OK, partial[1], partial[2]),
                               self.result_mask(OK))
        if slot.expired and status == ERROR:
            expect.add(self.result_value(candidate, LATE), self.result_mask(LATE))
            expect.note = "bad descriptor in an expired slot"
        candidate.record = (status, value)
        if status == LATE:
            self.counters["late"] += 1
        self.entries -= 1
        self.completion.append(candidate.ring_index)
        self.add_expect(expect)

    def error_record(self, index, tag, slot, fields=None):
        value = put(put(put(put(0, 0, 4, REC_RESULT), 4, 4, ERROR), 8, 8, tag), 32, 16, index % self.ring_size)
        value = put(value, *F_LIST, LIST_SIZE)
        mask = ALL_BITS
        if fields is None:
            # A descriptor of unknown kind has no RNTI or size to report
            mask &= ~field_mask(F_RNTI, F_A)
        else:
            value = put(put(value, 48, 16, fields["rnti0"]), 64, 8, fields["sizes"][0])
        expect = Expect(ring_index=index, kind=REC_RESULT)
        expect.add(value, mask)
        self.completion.append(index)
        self.add_expect(expect)

    def finish_slots(self):
        progress = False
        for slot in self.slots:
            if slot.done or slot.close_index is None:
                continue
            if any(candidate.record is None for candidate in slot.candidates):
                continue
            slot.done = True
            counts = [0, 0, 0, 0]
            for candidate in slot.candidates:
                counts[candidate.record[0]] += 1
            value = put(0, 0, 4, REC_SLOT_DONE)
            value = put(value, 8, 8, get(self.ring[slot.close_index], 8, 8))
            value = put(value, 16, 16, slot.number)
            value = put(value, 32, 16, slot.close_index % self.ring_size)
            value = put(value, *F_DONE_MODE, int(slot.fast_nodes))
            value = put(value, *F_DONE_ADAPTIVE, int(slot.adaptive_list))
            for status, count in enumerate(counts):
                value = put(value, 64 + 8 * status, 8, count)
            mask = field_mask(F_KIND, F_STATUS, F_TAG, F_SLOT, F_RING_INDEX, F_DONE_MODE,
                              F_DONE_ADAPTIVE)
            if not slot.race and not slot.uncertain:
                mask |= field_mask(F_COUNTS)
            expect = Expect(ring_index=slot.close_index, kind=REC_SLOT_DONE,
                            members=[candidate.ring_index for candidate in slot.candidates])
            expect.add(value, mask)
            self.add_expect(expect)
            for region in range(REGIONS):
                if slot.mask >> region & 1:
                    base, count = self.regions[region]
                    for unit in range(base, base + count):
                        self.units.pop(unit, None)
            progress = True
        return progress

    def add_expect(self, expect):
        if expect.ring_index in self.expects:
            raise RuntimeError(f"second record for ring index {expect.ring_index}")
        self.expects[expect.ring_index] = expect

    # Views

    def open_slots(self):
        return [slot for slot in self.slots if not slot.done]

    def slot_of(self, number):
        for slot in self.slots:
            if slot.number == number:
                return slot
        raise KeyError(number)

    def status_of(self, ring_index):
        candidate = next(c for c in self.candidates if c.ring_index == ring_index)
        return candidate.record[0] if candidate.record else None

    def soft_reset(self):
        """Clears the job state and keeps regions and the CTRL modes."""
        kept = self.regions, self.ring_size, self.memory, self.payload_errors
        self.__init__(early_term=self.early_term, deadline_never=self.deadline_never,
                      fast_nodes=self.fast_nodes, adaptive_list=self.adaptive_list)
        self.regions, self.ring_size, self.memory, self.payload_errors = kept
