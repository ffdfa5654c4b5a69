"""CRC-aided list decoder: the bit-exact fixed-point core and its floating-point peer."""

from dataclasses import dataclass, field, replace

import numpy as np

from . import fast as nodes
from .polar import DCI, DL_CRC, PBCH, PUNCTURING, REPETITION, downlink_code
from .tables import CRC_POLY

LIST_SIZE = 8
FIRST_PASS_LIST = 2
LLR_MAX = 127
METRIC_MAX = 1023
FLOAT_SHORTENED = 1.0e6
MAX_RNTI_SLOTS = 4

# a''(6) and a''(24) of a PBCH payload, the 3rd and 2nd LSB of the SFN
SFN_CHECK_POSITIONS = (6, 24)


@dataclass
class Outcome:
    """Result of one decode. ok_mask bit r is set when RNTI slot r passed."""
    A: int
    E: int
    N: int
    ok_mask: int = 0
    metric: int = 0
    winner: int = -1
    payload: np.ndarray = field(default=None, repr=False)
    et_leaf: int = -1
    error: bool = False
    trace: list = field(default=None, repr=False)
    list_size: int = LIST_SIZE
    second_pass: bool = False
    first_pass: "Outcome" = field(default=None, repr=False)

    @property
    def status(self):
        if self.error:
            return "error"
        return "ok" if self.ok_mask else "nodci"

    @property
    def stop_event(self):
        """Trace entry of the information leaf or fast node after which the decode stopped, or None."""
        if self.et_leaf < 0 or not self.trace:
            return None
        for event in self.trace:
            if event["event"] in ("info", "rep", "rate1", "spc"):
                width = 1 << event.get("stage", 0)
                if event["leaf"] <= self.et_leaf < event["leaf"] + width:
                    return event
        return None


def crc_rows(count):
    """R(r) = x^r mod g(x) for r below count, bit i holding the coefficient of x^i."""
    poly = CRC_POLY[DL_CRC]
    rows = []
    row = 1
    for _ in range(count):
        rows.append(row)
        row <<= 1
        if row >> 24:
            row ^= poly
    return rows


def initial_term(A, kind):
    if kind == PBCH:
        return 0
    rows = crc_rows(A + 48)
    term = 0
    for i in range(24):
        term ^= rows[A + 24 + i]
    return term


def clamp_input(llrs):
    """6-bit demodulator LLRs with -32 read as -31."""
    return np.maximum(np.asarray(llrs, dtype=np.int64), -31)


def link_llrs(own, partner):
    """Sum of a linked repetition candidate and its partner, 7-bit."""
    return clamp_input(own) + clamp_input(partner)


def gather(state, parents):
    """Rows of state (frames, paths, ...) taken from each frame's parent paths."""
    return state[np.arange(parents.shape[0])[:, None], parents]


def negative_part(x):
    """-x where x is negative, else zero."""
    if x.dtype.kind == "f":
        return np.where(x < 0, -x, 0)
    return np.maximum(-x, 0)


def recover_fixed(e, code):
    """Rate recovery into mother-code order d, with 8-bit symmetric saturation."""
    e = np.asarray(e, dtype=np.int64)
    batch = e.shape[0]
    N, E = code.N, code.E
    y = np.zeros((batch, N), dtype=np.int64)
    if code.mode == REPETITION:
        for start in range(0, E, N):
            chunk = e[:, start:start + N]
            y[:, :chunk.shape[1]] = np.clip(y[:, :chunk.shape[1]] + chunk, -LLR_MAX, LLR_MAX)
    elif code.mode == PUNCTURING:
        y[:, N - E:] = e
    else:
        y[:, :E] = e
        y[:, E:] = LLR_MAX
    d = np.empty_like(y)
    d[:, code.J] = y
    return d


def recover_float(e, code):
    e = np.asarray(e, dtype=np.float64)
    batch = e.shape[0]
    N, E = code.N, code.E
    y = np.zeros((batch, N))
    if code.mode == REPETITION:
        for start in range(0, E, N):
            chunk = e[:, start:start + N]
            y[:, :chunk.shape[1]] += chunk
    elif code.mode == PUNCTURING:
        y[:, N - E:] = e
    else:
        y[:, :E] = e
        y[:, E:] = FLOAT_SHORTENED
    d = np.empty_like(y)
    d[:, code.J] = y
    return d


class ListDecoder:
    """Successive-cancellation list decoding over a batch of frames of one code.

    With fixed=True the arithmetic, rate-0 nodes, metric normalisation and
    ranking follow the bit-exact decoding rules. With fixed=False the same
    traversal runs in float64 without saturation, every node is descended,
    and exact=True switches to the exact LLR update and metric. With
    fast=True rate-0, repetition, rate-1 and SPC nodes are decoded whole by
    the fast-node rules, in fixed or floating point. sfn_check, for PBCH,
    gives the expected a''(6) and a''(24), each one bit or one per frame.
    """

    def __init__(self, code, A, kind, rntis, list_size=LIST_SIZE, fixed=True, exact=False, fast=False,
                 sfn_check=None):
        self.code = code
        self.sfn_check = sfn_check
        self.fast = fast
        self.types = nodes.node_types(code.frozen) if fast else None
        self.A = A
        self.kind = kind
        self.rntis = [0] if kind == PBCH else list(rntis)
        self.list_size = list_size
        self.fixed = fixed
        self.exact = exact and not fixed
        self.rows = crc_rows(A + 24)
        self.init = initial_term(A, kind)
        frozen = code.frozen.astype(np.int64)
        self.frozen_prefix = np.concatenate([[0], np.cumsum(frozen)])
        self.position = np.full(code.N, -1, dtype=np.int64)
        self.position[code.info] = np.arange(len(code.info))
        slot_bits = np.zeros((24, len(self.rntis)), dtype=np.int64)
        for j in range(8, 24):
            for slot, rnti in enumerate(self.rntis):
                slot_bits[j, slot] = (rnti >> (23 - j)) & 1
        self.slot_bits = slot_bits

    # arithmetic

    def f(self, a, b):
        if self.exact:
            return (np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))
                    + np.log1p(np.exp(-np.abs(a + b))) - np.log1p(np.exp(-np.abs(a - b))))
        low = np.minimum(np.abs(a), np.abs(b))

        # Negate by sign masks rather than np.where, which is very slow on random masks.
        if self.fixed:
            differ = (a ^ b) >> (8 * a.dtype.itemsize - 1)
            return (low ^ differ) - differ
        differ = ((a < 0) ^ (b < 0)).astype(np.int64) << 63
        return (low.view(np.int64) ^ differ).view(np.float64)

    def g(self, a, b, u):
        if self.fixed:
            flip = -u.astype(a.dtype)
            out = b + ((a ^ flip) - flip)
            np.maximum(out, -LLR_MAX, out=out)
            np.minimum(out, LLR_MAX, out=out)
            return out
        # b - a is exactly b plus a with its sign bit flipped
        flip = u.astype(np.int64) << 63
        return b + (a.view(np.int64) ^ flip).view(np.float64)

    def costs(self, llr):
        if self.exact:
            return np.logaddexp(0.0, -llr), np.logaddexp(0.0, llr)
        if self.fixed:
            return np.maximum(-llr, 0), np.maximum(llr, 0)
        zero = np.zeros_like(llr)
        return np.where(llr < 0, -llr, zero), np.where(llr > 0, llr, zero)

    # metric updates

    def frozen_update(self, cost):
        t = self.metric + cost
        active = t[:, :self.active]
        low = active.min(axis=1, keepdims=True)
        m = active - low
        if self.fixed:
            m = np.minimum(m, METRIC_MAX)
        self.metric[:, :self.active] = m

    def permute(self, parents):
        # A stage's waiting LLRs or partial sums are moved only when next read, so
        # here their routes are just composed with the parents.
        rows = np.arange(parents.shape[0])[:, None]
        for s in range(1, self.code.n + 1):
            if self.pending_g[s] or self.left[s] is not None:
                self.route[s] = parents if self.route[s] is None else self.route[s][rows, parents]
        self.history = self.history[rows, parents]
        self.acc = self.acc[rows, parents]
        self.alive = self.alive[rows, parents]

    def follow(self, state, stage):
        """A stage's waiting state, moved to the paths it now belongs to."""
        route = self.route[stage]
        self.route[stage] = None
        return state if route is None else gather(self.widen(state), route)

    def widen(self, state):
        """A state still held once for all paths, copied to every path."""
        width = self.metric.shape[1]
        return state if state.shape[1] == width else np.repeat(state, width, axis=1)

    # leaves and nodes

    def frozen_leaf(self, leaf, llr):
        cost, _ = self.costs(llr)
        self.frozen_update(cost)
        if self.trace is not None:
            self.trace.append({"event": "frozen", "leaf": leaf,
                               "metrics": self.metric[0, :self.active].copy()})
        return np.zeros(llr.shape, dtype=np.int8)

    def sort(self, cost0, cost1):
        """One sort of every active path with both choices, as for an information leaf.

        Returns the survivors' parents and choices, with every path state
        already moved to its survivor.
        """
        batch, width = self.metric.shape
        pairs = np.empty((batch, width, 2))
        pairs[:, :, 0] = self.metric + cost0
        pairs[:, :, 1] = self.metric + cost1
        values = pairs.reshape(batch, 2 * width)
        values[:, 2 * self.active:] = np.inf
        order = values.argsort(axis=1, kind="stable")
        keep = min(2 * self.active, self.list_size)
        chosen = order[:, :keep]
        parents = np.zeros((batch, width), dtype=np.int64)
        parents[:, :keep] = chosen >> 1
        bits = np.zeros((batch, width), dtype=np.int8)
        bits[:, :keep] = chosen & 1
        chosen_values = values[np.arange(batch)[:, None], chosen]
        metric = np.zeros_like(self.metric)
        relative = chosen_values - chosen_values[:, :1]
        if self.fixed:
            metric[:, :keep] = np.minimum(relative, METRIC_MAX).astype(np.int64)
        else:
            metric[:, :keep] = relative
        self.permute(parents)
        self.metric = metric
        self.active = keep
        self.last_values = values
        return parents, bits

    def apply_bit(self, leaf, bits, stop_leaf=None):
        """Record the decided bit of an information leaf and run it through each path's CRC."""
        keep = self.active
        position = self.position[leaf]
        original = self.code.order[position]
        self.history[:, :, position] = bits
        checked = False
        if original < self.A:
            row = self.rows[self.A - 1 - original + 24]
            self.acc ^= bits.astype(np.int64) * row
            if self.sfn_check is not None and original in SFN_CHECK_POSITIONS:
                expected = self.expected_sfn[SFN_CHECK_POSITIONS.index(original)]
                self.alive &= (bits == expected)[:, :, None]
                checked = True
        else:
            j = original - self.A
            expected = ((self.acc >> (23 - j)) & 1) ^ ((self.init >> (23 - j)) & 1)
            expected = expected[:, :, None] ^ self.slot_bits[j][None, None, :]
            self.alive &= expected == bits[:, :, None]
            self.alive[:, keep:, :] = False

        # Fast mode checks after payload bits too, where a sort can keep only dead paths
        if self.fast or original >= self.A or checked:
            dead = ~self.alive[:, :keep, :].any(axis=(1, 2)) & (self.et_leaf < 0)
            self.et_leaf[dead] = leaf if stop_leaf is None else stop_leaf
        return original

    def info_leaf(self, leaf, llr):
        cost0, cost1 = self.costs(llr)
        parents, bits = self.sort(cost0, cost1)
        keep = self.active
        original = self.apply_bit(leaf, bits)
        if self.trace is not None:
            self.trace.append({"event": "info", "leaf": leaf, "bit": int(original),
                               "values": self.last_values[0].copy(),
                               "parents": parents[0, :keep].copy(),
                               "bits": bits[0, :keep].copy(),
                               "metrics": self.metric[0, :keep].copy(),
                               "alive": self.alive[0, :keep].copy()})
        return bits[:, :, None]

    # fast nodes

    def rate0_node(self, stage, first, x):
        cost = np.broadcast_to(negative_part(x).sum(axis=2), self.metric.shape)
        self.frozen_update(cost)
        if self.trace is not None:
            self.trace.append({"event": "rate0", "leaf": first, "stage": stage,
                               "cost": cost[0].copy(), "metrics": self.metric[0, :self.active].copy()})
        return np.zeros(x.shape, dtype=np.int8)

    def node_bits(self, stage, first, beta, event, splits):
        """Apply a fast node's information bits u = beta G in decoding order, and trace the node."""
        width = 1 << stage
        u = nodes.transform(beta)
        for offset in range(width):
            if not self.code.frozen[first + offset]:
                self.apply_bit(first + offset, u[:, :, offset], stop_leaf=first + width - 1)
        if self.trace is not None:
            self.trace.append({"event": event, "leaf": first, "stage": stage, "splits": splits,
                               "beta": beta[0, :self.active].copy(), "u": u[0, :self.active].copy(),
                               "metrics": self.metric[0, :self.active].copy(),
                               "alive": self.alive[0, :self.active].copy()})
        return beta

    def trace_split(self, splits, parents, bits):
        if self.trace is not None:
            splits.append({"values": self.last_values[0].copy(), "parents": parents[0, :self.active].copy(),
                           "bits": bits[0, :self.active].copy(), "metrics": self.metric[0, :self.active].copy()})

    def rep_node(self, stage, first, x):
        s0 = negative_part(x).sum(axis=2)
        s1 = negative_part(-x).sum(axis=2)
        common = np.minimum(s0, s1)
        self.frozen_update(common)
        cost0, cost1 = s0 - common, s1 - common
        if self.fixed:
            cost0, cost1 = np.minimum(cost0, METRIC_MAX), np.minimum(cost1, METRIC_MAX)
        parents, bits = self.sort(cost0, cost1)
        splits = []
        self.trace_split(splits, parents, bits)
        beta = np.broadcast_to(bits[:, :, None], x.shape).astype(np.int8)
        return self.node_bits(stage, first, beta, "rep", splits)

    def ranked(self, x):
        """Hard decisions, and each path's positions from least to most reliable with their magnitudes."""
        hard = (x < 0).astype(np.int8)
        magnitude = np.abs(x)
        order = np.argsort(magnitude, axis=2, kind="stable")
        return hard, order, np.take_along_axis(magnitude, order, axis=2)

    def rate1_node(self, stage, first, x):
        beta, order, magnitude = self.ranked(x)
        batch, width, _ = x.shape
        rows = np.arange(batch)[:, None]
        entry = np.broadcast_to(np.arange(width), (batch, width)).copy()
        splits = []
        for t in range(min(self.list_size - 1, 1 << stage)):
            position = order[rows, entry, t]
            penalty = magnitude[rows, entry, t]
            parents, bits = self.sort(np.zeros_like(penalty), penalty)
            self.trace_split(splits, parents, bits)
            beta = beta[rows, parents]
            entry = entry[rows, parents]
            position = position[rows, parents]
            beta[rows, np.arange(width)[None, :], position] ^= bits
        return self.node_bits(stage, first, beta, "rate1", splits)

    def spc_node(self, stage, first, x):
        beta, order, magnitude = self.ranked(x)
        batch, width, _ = x.shape
        rows = np.arange(batch)[:, None]
        lanes = np.arange(width)[None, :]
        parity = (beta.sum(axis=2) % 2).astype(np.int8)
        self.frozen_update(np.where(parity == 1, magnitude[:, :, 0], 0))
        beta[rows, lanes, order[:, :, 0]] ^= parity
        flipped = parity.copy()
        entry = np.broadcast_to(np.arange(width), (batch, width)).copy()
        splits = []
        for t in range(1, min(self.list_size, 1 << stage)):
            position = order[rows, entry, t]
            least = order[rows, entry, 0]
            magnitude_t = magnitude[rows, entry, t]
            magnitude_1 = magnitude[rows, entry, 0]
            penalty = np.where(flipped == 1, magnitude_t - magnitude_1, magnitude_t + magnitude_1)
            parents, bits = self.sort(np.zeros_like(penalty), penalty)
            self.trace_split(splits, parents, bits)
            beta = beta[rows, parents]
            entry = entry[rows, parents]
            position = position[rows, parents]
            least = least[rows, parents]
            flipped = flipped[rows, parents] ^ bits
            beta[rows, lanes, position] ^= bits
            beta[rows, lanes, least] ^= bits
        return self.node_bits(stage, first, beta, "spc", splits)

    def fast_node(self, stage, first, x):
        """Decode a node whole when the fast rules take it, or return None to descend."""
        if not nodes.NODE_STAGE_LO <= stage <= nodes.NODE_STAGE_HI:
            return None
        kind = nodes.node_type(self.types, stage, first)
        if not nodes.decoded_fast(kind, stage):
            return None
        if kind != nodes.NODE_RATE0:
            x = self.widen(x)
        if self.trace is not None:
            self.trace.append({"event": "entry", "leaf": first, "stage": stage, "type": kind,
                               "active": self.active, "alpha": x[0, :self.active].copy(),
                               "metrics": self.metric[0, :self.active].copy()})
        if kind == nodes.NODE_RATE0:
            return self.rate0_node(stage, first, x)
        if kind == nodes.NODE_REP:
            return self.rep_node(stage, first, x)
        if kind == nodes.NODE_RATE1:
            return self.rate1_node(stage, first, x)
        return self.spc_node(stage, first, x)

    def node(self, stage, first):
        width = 1 << stage
        frozen_count = self.frozen_prefix[first + width] - self.frozen_prefix[first]
        x = self.alpha[stage]
        if stage == 0:
            llr = x[:, :, 0]
            if self.code.frozen[first]:
                return self.frozen_leaf(first, llr)[:, :, None]
            return self.info_leaf(first, llr)
        if self.fast:
            decided = self.fast_node(stage, first, x)
            if decided is not None:
                return decided
        elif self.fixed and stage >= 2 and frozen_count == width:
            return self.rate0_node(stage, first, x)
        half = width // 2
        self.alpha[stage - 1] = self.f(x[:, :, :half], x[:, :, half:])
        self.pending_g[stage] = True
        left = self.node(stage - 1, first)
        self.pending_g[stage] = False
        self.left[stage] = left
        x = self.follow(self.alpha[stage], stage)
        self.alpha[stage] = x
        self.alpha[stage - 1] = self.g(x[:, :, :half], x[:, :, half:], left)
        right = self.node(stage - 1, first + half)
        left = self.follow(self.left[stage], stage)
        self.left[stage] = None
        return np.concatenate([left ^ right, right], axis=2)

    def run(self, d, trace=False):
        """Decode mother-code LLRs d of shape (frames, N)."""
        code = self.code
        batch = d.shape[0]
        width = self.list_size
        dtype = np.int16 if self.fixed else np.float64
        self.alpha = [None] * (code.n + 1)
        self.left = [None] * (code.n + 1)
        self.pending_g = [False] * (code.n + 1)
        self.route = [None] * (code.n + 1)
        # Until the first split every path holds the same LLRs and bits, so the
        # stages carry one lane and are widened when a sort first moves them.
        self.alpha[code.n] = np.array(d, dtype=dtype)[:, None, :]
        self.metric = np.zeros((batch, width), dtype=np.int64 if self.fixed else np.float64)
        self.active = 1
        self.history = np.zeros((batch, width, len(code.info)), dtype=np.int8)
        self.acc = np.zeros((batch, width), dtype=np.int64)
        self.alive = np.ones((batch, width, len(self.rntis)), dtype=bool)
        self.alive[:, 1:, :] = False
        self.et_leaf = np.full(batch, -1, dtype=np.int64)
        if self.sfn_check is not None:
            self.expected_sfn = [np.broadcast_to(np.asarray(bits, dtype=np.int8), (batch,))[:, None]
                                 for bits in self.sfn_check]
        self.trace = [] if trace else None
        self.node(code.n, 0)

        bits = np.zeros((batch, width, code.K), dtype=np.int8)
        bits[:, :, code.order] = self.history
        any_alive = self.alive.any(axis=2)
        any_alive[:, self.active:] = False
        masked = np.where(any_alive, self.metric.astype(np.float64), np.inf)
        winner = np.argmin(masked, axis=1)
        found = any_alive.any(axis=1)
        rows = np.arange(batch)
        weights = 1 << np.arange(len(self.rntis))
        ok_mask = (self.alive[rows, winner, :] * weights).sum(axis=1)
        result = {
            "bits": bits,
            "metrics": self.metric,
            "winner": np.where(found, winner, -1),
            "ok_mask": np.where(found, ok_mask, 0),
            "metric": np.where(found, self.metric[rows, winner], 0),
            "payload": np.where(found[:, None], bits[rows, winner, :self.A], 0),
            "et_leaf": self.et_leaf,
        }
        return result


def merge_passes(first, second, failed, list_size):
    """Outcome arrays of an adaptive decode from its first pass and the second pass of the failed frames."""
    batch, K = first["bits"].shape[0], first["bits"].shape[2]
    bits = np.zeros((batch, list_size, K), dtype=np.int8)
    bits[:, :FIRST_PASS_LIST] = first["bits"]
    metrics = np.zeros((batch, list_size), dtype=first["metrics"].dtype)
    metrics[:, :FIRST_PASS_LIST] = first["metrics"]
    result = {
        "bits": bits,
        "metrics": metrics,
        "winner": first["winner"].copy(),
        "ok_mask": first["ok_mask"].copy(),
        "metric": first["metric"].copy(),
        "payload": first["payload"].copy(),
        "et_leaf": np.full(batch, -1, dtype=np.int64),
        "list_size": np.where(failed, list_size, FIRST_PASS_LIST),
        "second_pass": failed.copy(),
        "first_et_leaf": first["et_leaf"].copy(),
    }
    if second is not None:
        for key in ("bits", "metrics", "winner", "ok_mask", "metric", "payload", "et_leaf"):
            result[key][failed] = second[key]
    return result


def check_sfn_option(kind, A, sfn_check):
    if sfn_check is None:
        return
    if kind != PBCH or A <= max(SFN_CHECK_POSITIONS) or len(sfn_check) != len(SFN_CHECK_POSITIONS):
        raise ValueError("the SFN-bit check takes two expected bits of a PBCH payload")


def decode_batch(e, A, E, kind, rntis, et=False, fixed=True, exact=False, list_size=LIST_SIZE, fast=False,
                 adaptive=False, sfn_check=None, recovered=False):
    """Decode a batch of received sequences e (frames, E) of one code.

    With adaptive=True every frame is decoded first with a list of two, and
    the frames whose first pass has no alive path at its end are decoded
    again with list_size. The result then also holds list_size, second_pass
    and first_et_leaf (where the first pass stopped, -1 if it passed).
    With recovered=True e holds mother-code LLRs (frames, N) instead.
    sfn_check gives the expected a''(6) and a''(24) of a PBCH payload, each
    one bit for all frames or one per frame.
    """
    check_sfn_option(kind, A, sfn_check)
    code = downlink_code(A, E)
    e = np.atleast_2d(np.asarray(e))
    if not code.usable:
        return code, None
    if recovered:
        d = np.asarray(e, dtype=np.int64 if fixed else np.float64)
    else:
        d = recover_fixed(e, code) if fixed else recover_float(e, code)
    batch = e.shape[0]
    if not adaptive:
        decoder = ListDecoder(code, A, kind, rntis, list_size=list_size, fixed=fixed, exact=exact, fast=fast,
                              sfn_check=sfn_check)
        result = decoder.run(d)
        if not et:
            result["et_leaf"] = np.full(batch, -1, dtype=np.int64)
        result["list_size"] = np.full(batch, list_size, dtype=np.int64)
        result["second_pass"] = np.zeros(batch, dtype=bool)
        return code, result

    first = ListDecoder(code, A, kind, rntis, list_size=FIRST_PASS_LIST, fixed=fixed, exact=exact,
                        fast=fast, sfn_check=sfn_check).run(d)
    failed = first["winner"] < 0
    second = None
    if failed.any():
        decoder = ListDecoder(code, A, kind, rntis, list_size=list_size, fixed=fixed, exact=exact, fast=fast,
                              sfn_check=frame_subset(sfn_check, failed))
        second = decoder.run(d[failed])
        if not et:
            second["et_leaf"] = np.full(int(failed.sum()), -1, dtype=np.int64)
    return code, merge_passes(first, second, failed, list_size)


def frame_subset(sfn_check, frames):
    if sfn_check is None:
        return None
    return [bits if np.ndim(bits) == 0 else np.asarray(bits)[frames] for bits in sfn_check]


def pass_outcome(code, A, E, result, trace):
    outcome = Outcome(A=A, E=E, N=code.N)
    outcome.ok_mask = int(result["ok_mask"][0])
    outcome.metric = int(result["metric"][0])
    outcome.winner = int(result["winner"][0])
    outcome.payload = result["payload"][0].astype(np.int64)
    outcome.et_leaf = int(result["et_leaf"][0])
    outcome.trace = trace
    return outcome


def decode(llrs, A, E, kind, rntis, et=False, trace=False, fast=False, adaptive=False, list_size=LIST_SIZE,
           sfn_check=None):
    """Bit-exact decode of one candidate.

    llrs holds e(0) to e(E-1) as they reach rate recovery (-31 to 31, or -62
    to 62 for a linked decode), kind is DCI or PBCH, rntis lists up to four
    RNTI slots (ignored for PBCH), fast selects the fast-node mode
    (CTRL.FAST_NODES of the decode's slot), adaptive the adaptive list
    (CTRL.ADAPTIVE_LIST), and list_size the engine's list. sfn_check, for
    PBCH, gives the expected a''(6) and a''(24), or None for no check.
    """
    llrs = np.asarray(llrs, dtype=np.int64)
    if llrs.shape != (E,):
        raise ValueError("expected E LLRs")
    if np.abs(llrs).max(initial=0) > 62:
        raise ValueError("LLR out of range")
    code = downlink_code(A, E)
    return decode_recovered(lambda: recover_fixed(llrs[None, :], code), A, E, kind, rntis, et, trace, fast,
                            adaptive, list_size, sfn_check)


def decode_mother(mother, A, E, kind, rntis, et=False, trace=False, fast=False, adaptive=False,
                  list_size=LIST_SIZE, sfn_check=None):
    """decode() of mother-code LLRs d(0) to d(N-1) as a history candidate's pass leaves them."""
    mother = np.asarray(mother, dtype=np.int64)
    code = downlink_code(A, E)
    if mother.shape != (code.N,) or np.abs(mother).max(initial=0) > LLR_MAX:
        raise ValueError("expected N mother-code LLRs within +-127")
    return decode_recovered(lambda: mother[None, :], A, E, kind, rntis, et, trace, fast, adaptive, list_size,
                            sfn_check)


def decode_recovered(recover, A, E, kind, rntis, et, trace, fast, adaptive, list_size, sfn_check):
    if kind == DCI and not 1 <= len(rntis) <= MAX_RNTI_SLOTS:
        raise ValueError("one to four RNTI slots")
    if adaptive and list_size < FIRST_PASS_LIST:
        raise ValueError("adaptive decoding needs a list of two or more")
    check_sfn_option(kind, A, sfn_check)
    code = downlink_code(A, E)
    outcome = Outcome(A=A, E=E, N=code.N, payload=np.zeros(A, dtype=np.int64), list_size=list_size)
    if not code.usable:
        outcome.error = True
        return outcome
    d = recover()

    # First pass at a list of two, always stopped early
    first = None
    if adaptive:
        decoder = ListDecoder(code, A, kind, rntis, list_size=FIRST_PASS_LIST, fast=fast, sfn_check=sfn_check)
        first = pass_outcome(code, A, E, decoder.run(d, trace=trace), decoder.trace)
        first.list_size = FIRST_PASS_LIST
        if first.winner >= 0:
            return replace(first, et_leaf=-1, first_pass=first)

    decoder = ListDecoder(code, A, kind, rntis, list_size=list_size, fast=fast, sfn_check=sfn_check)
    outcome = pass_outcome(code, A, E, decoder.run(d, trace=trace), decoder.trace)
    if not et:
        outcome.et_leaf = -1
    outcome.list_size = list_size
    outcome.second_pass = adaptive
    outcome.first_pass = first
    return outcome
