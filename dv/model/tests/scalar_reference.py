"""Slow per-path reading of the decoding rules, used to cross-check the vectorised decoder."""

import numpy as np
from py3gpp import nrCRCEncode

from dv.model.polar import DCI, PBCH, REPETITION, PUNCTURING, downlink_code, polar_transform


def saturate(value):
    return max(-127, min(127, int(value)))


def rate_recover(e, code):
    N, E = code.N, code.E
    y = [0] * N
    if code.mode == REPETITION:
        for k in range(E):
            y[k % N] = saturate(y[k % N] + int(e[k]))
    elif code.mode == PUNCTURING:
        for n in range(N - E, N):
            y[n] = int(e[n - N + E])
    else:
        for n in range(N):
            y[n] = int(e[n]) if n < E else 127
    d = [0] * N
    for n in range(N):
        d[int(code.J[n])] = y[n]
    return d


def relative(values):
    """Each value less the smallest, saturated at 1,023."""
    low = min(values)
    return [min(1023, value - low) for value in values]


def negative_sum(llrs):
    return sum(-x for x in llrs if x < 0)


def f(a, b):
    low = min(abs(a), abs(b))
    return -low if (a < 0) != (b < 0) else low


def g(a, b, u):
    return saturate(b - a if u else b + a)


def frozen_block(code, leaf):
    """Stage of the largest all-frozen node that starts at leaf, or -1 when leaf is inside one."""
    stage = 0
    while True:
        width = 2 << stage
        start = leaf - leaf % width
        if start + width > code.N or not code.frozen[start:start + width].all():
            break
        stage += 1
    width = 1 << stage
    return stage if leaf % width == 0 else -1


def expected_crc(payload_so_far, A, kind, rnti):
    if kind == DCI:
        block = np.concatenate([np.ones(24, dtype=np.int64), payload_so_far])
        return nrCRCEncode(block, "24C", rnti)[-24:, 0]
    return nrCRCEncode(np.asarray(payload_so_far, dtype=np.int64), "24C", 0)[-24:, 0]


class PathList:
    """The list of one decode, path by path, with the rules both references share."""

    def __init__(self, e, A, E, kind, rntis, list_size=8):
        self.code = downlink_code(A, E)
        self.A = A
        self.kind = kind
        self.rntis = [0] if kind == PBCH else list(rntis)
        self.list_size = list_size
        self.d = rate_recover(e, self.code)
        self.position = {int(leaf): k for k, leaf in enumerate(self.code.info)}
        self.paths = [{"u": np.zeros(self.code.N, dtype=np.int64), "metric": 0,
                       "payload": np.zeros(A, dtype=np.int64), "alive": [True] * len(self.rntis)}]
        self.known = {}
        self.crcs = {}

    def llrs(self, path, stage, first):
        """LLRs of the node of the given stage that starts at leaf first, from the path's decided bits."""
        u = path["u"]
        key = (stage, first, np.packbits(u[:first]).tobytes())
        if key in self.known:
            return self.known[key]
        if stage == self.code.n:
            x = list(self.d)
        else:
            width = 2 << stage
            start = first - first % width
            above = self.llrs(path, stage + 1, start)
            half = width // 2
            if first == start:
                x = [f(above[i], above[i + half]) for i in range(half)]
            else:
                b = polar_transform(u[start:first])
                x = [g(above[i], above[i + half], b[i]) for i in range(half)]

        # paths that agree on every bit before first share the node's LLRs
        self.known[key] = x
        return x

    def normalise(self, costs):
        totals = [path["metric"] + cost for path, cost in zip(self.paths, costs)]
        for path, metric in zip(self.paths, relative(totals)):
            path["metric"] = metric

    def split(self, costs):
        """One sort over (cost of choice 0, cost of choice 1) per path; returns (parent, choice, metric)."""
        candidates = []
        for index, (path, pair) in enumerate(zip(self.paths, costs)):
            for bit in (0, 1):
                candidates.append((path["metric"] + pair[bit], 2 * index + bit))
        candidates.sort()
        survivors = candidates[:self.list_size]
        metrics = relative([value for value, _ in survivors])
        return [(index // 2, index % 2, metric) for (_, index), metric in zip(survivors, metrics)]

    def copy(self, parent, metric):
        path = self.paths[parent]
        return {"u": path["u"].copy(), "metric": metric, "payload": path["payload"].copy(),
                "alive": list(path["alive"]), "node": dict(path.get("node", {}))}

    def apply(self, path, leaf, bit):
        """Decide one information leaf of a path and check it against each RNTI's CRC."""
        path["u"][leaf] = bit
        original = int(self.code.order[self.position[leaf]])
        if original < self.A:
            path["payload"][original] = bit
        else:
            j = original - self.A
            for slot, rnti in enumerate(self.rntis):
                key = (np.packbits(path["payload"]).tobytes(), rnti)
                if key not in self.crcs:
                    self.crcs[key] = expected_crc(path["payload"], self.A, self.kind, rnti)
                if self.crcs[key][j] != bit:
                    path["alive"][slot] = False

    def rate0(self, stage, first):
        """An all-frozen node: every path's metric gains the negative LLRs of the node."""
        self.normalise([negative_sum(self.llrs(path, stage, first)) for path in self.paths])

    def leaf(self, leaf):
        """The rules of one leaf, frozen or information."""
        llrs = [self.llrs(path, 0, leaf)[0] for path in self.paths]
        if self.code.frozen[leaf]:
            self.normalise([max(0, -x) for x in llrs])
            return
        new_paths = []
        for parent, bit, metric in self.split([(max(0, -x), max(0, x)) for x in llrs]):
            path = self.copy(parent, metric)
            self.apply(path, leaf, bit)
            new_paths.append(path)
        self.paths = new_paths

    def result(self):
        paths = self.paths
        best = None
        for index, path in enumerate(paths):
            if any(path["alive"]) and (best is None or path["metric"] < paths[best]["metric"]):
                best = index
        if best is None:
            return {"ok_mask": 0, "metric": 0, "winner": -1, "payload": np.zeros(self.A, dtype=np.int64)}
        mask = sum(1 << slot for slot, alive in enumerate(paths[best]["alive"]) if alive)
        return {"ok_mask": mask, "metric": paths[best]["metric"], "winner": best,
                "payload": paths[best]["payload"]}


def standard_nodes(code):
    """Leaves in order, with all-frozen nodes of four or more leaves taken whole."""
    leaf = 0
    while leaf < code.N:
        stage = frozen_block(code, leaf) if code.frozen[leaf] else 0
        if stage >= 2:
            yield "rate0", stage, leaf
        else:
            yield "leaf", 0, leaf
            stage = 0
        leaf += 1 << stage


def reference_decode(e, A, E, kind, rntis):
    """The standard rules."""
    return run_nodes(PathList(e, A, E, kind, rntis), standard_nodes)


def fast_type(code, stage, first):
    """Type of a node from its leaves, or None for one the fast rules descend."""
    leaves = [bool(code.frozen[i]) for i in range(first, first + (1 << stage))]
    if all(leaves):
        return "rate0"
    if all(leaves[:-1]) and not leaves[-1]:
        return "rep"
    if stage > 4:
        return None
    if not any(leaves):
        return "rate1"
    if leaves[0] and not any(leaves[1:]):
        return "spc"
    return None


def fast_nodes(code, stage, first):
    if 2 <= stage <= 8:
        kind = fast_type(code, stage, first)
        if kind is not None:
            return [(kind, stage, first)]
    if stage == 0:
        return [("leaf", 0, first)]
    half = 1 << (stage - 1)
    return fast_nodes(code, stage - 1, first) + fast_nodes(code, stage - 1, first + half)


def fast_node(decode, node, stage, first):
    """One repetition, rate-1 or SPC node for every path."""
    code = decode.code
    list_size = decode.list_size
    width = 1 << stage
    alphas = [decode.llrs(p, stage, first) for p in decode.paths]
    if node == "rep":
        sums = [(negative_sum(alpha), sum(x for x in alpha if x > 0)) for alpha in alphas]
        decode.normalise([min(pair) for pair in sums])
        costs = [relative(pair) for pair in sums]
        decode.paths = [decode.copy(parent, metric) | {"node": {"beta": [bit] * width}}
                        for parent, bit, metric in decode.split(costs)]
    else:
        for path, alpha in zip(decode.paths, alphas):
            ranked = sorted(range(width), key=lambda i: (abs(alpha[i]), i))
            path["node"] = {"beta": [1 if x < 0 else 0 for x in alpha], "ranked": ranked,
                            "magnitude": [abs(alpha[i]) for i in ranked], "flipped": False}
        if node == "spc":
            costs = []
            for path in decode.paths:
                state = path["node"]
                if sum(state["beta"]) % 2:
                    state["beta"][state["ranked"][0]] ^= 1
                    state["flipped"] = True
                costs.append(state["magnitude"][0] if state["flipped"] else 0)
            decode.normalise(costs)
            splits = range(1, min(list_size, width))
        else:
            splits = range(min(list_size - 1, width))
        for t in splits:
            costs = []
            for path in decode.paths:
                state = path["node"]
                flip = state["magnitude"][t]
                if node == "spc":
                    flip += -state["magnitude"][0] if state["flipped"] else state["magnitude"][0]
                costs.append((0, flip))
            new_paths = []
            for parent, bit, metric in decode.split(costs):
                path = decode.copy(parent, metric)
                state = path["node"]
                state["beta"] = list(state["beta"])
                if bit:
                    state["beta"][state["ranked"][t]] ^= 1
                    if node == "spc":
                        state["beta"][state["ranked"][0]] ^= 1
                        state["flipped"] = not state["flipped"]
                new_paths.append(path)
            decode.paths = new_paths
    for path in decode.paths:
        u = polar_transform(path["node"]["beta"])
        for offset in range(width):
            if not code.frozen[first + offset]:
                decode.apply(path, first + offset, int(u[offset]))
            else:
                assert u[offset] == 0


def run_nodes(decode, walk):
    """Decode node by node in the order of walk(code), and name the winner."""
    for node, stage, first in walk(decode.code):
        if node == "leaf":
            decode.leaf(first)
        elif node == "rate0":
            decode.rate0(stage, first)
        else:
            fast_node(decode, node, stage, first)
    return decode.result()


def reference_fast_decode(e, A, E, kind, rntis, list_size=8):
    """The fast-node rules read path by path, with the standard leaf rules between the nodes."""
    decode = PathList(e, A, E, kind, rntis, list_size)
    return run_nodes(decode, lambda code: fast_nodes(code, code.n, 0))
