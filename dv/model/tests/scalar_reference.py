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


def f(a, b):
    low = min(abs(a), abs(b))
    return -low if (a < 0) != (b < 0) else low


def g(a, b, u):
    return saturate(b - a if u else b + a)


def node_llrs(d, u, stage, first):
    """LLRs of the node of the given stage that starts at leaf first, given decided bits u."""
    x = list(d)
    start = 0
    for s in range(len(d).bit_length() - 1, stage, -1):
        half = len(x) // 2
        if first < start + half:
            x = [f(x[i], x[i + half]) for i in range(half)]
        else:
            b = polar_transform(u[start:start + half])
            x = [g(x[i], x[i + half], b[i]) for i in range(half)]
            start += half
    return x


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


def reference_decode(e, A, E, kind, rntis):
    code = downlink_code(A, E)
    rntis = [0] if kind == PBCH else list(rntis)
    d = rate_recover(e, code)
    position = {int(leaf): k for k, leaf in enumerate(code.info)}
    paths = [{"u": np.zeros(code.N, dtype=np.int64), "metric": 0,
              "payload": np.zeros(A, dtype=np.int64), "alive": [True] * len(rntis)}]

    def normalise(costs):
        totals = [path["metric"] + cost for path, cost in zip(paths, costs)]
        low = min(totals)
        for path, total in zip(paths, totals):
            path["metric"] = min(1023, total - low)

    leaf = 0
    while leaf < code.N:
        if code.frozen[leaf]:
            stage = frozen_block(code, leaf)
            if stage >= 2:
                costs = [sum(-x for x in node_llrs(d, p["u"], stage, leaf) if x < 0) for p in paths]
                normalise(costs)
                leaf += 1 << stage
                continue
            costs = [max(0, -node_llrs(d, p["u"], 0, leaf)[0]) for p in paths]
            normalise(costs)
            leaf += 1
            continue

        candidates = []
        for index, path in enumerate(paths):
            llr = node_llrs(d, path["u"], 0, leaf)[0]
            for bit in (0, 1):
                disagrees = (bit == 1) != (llr < 0)
                candidates.append((path["metric"] + (abs(llr) if disagrees else 0), 2 * index + bit))
        candidates.sort()
        survivors = candidates[:8]
        base = survivors[0][0]
        original = int(code.order[position[leaf]])
        new_paths = []
        for value, index in survivors:
            parent = paths[index // 2]
            bit = index % 2
            path = {"u": parent["u"].copy(), "metric": min(1023, value - base),
                    "payload": parent["payload"].copy(), "alive": list(parent["alive"])}
            path["u"][leaf] = bit
            if original < A:
                path["payload"][original] = bit
            else:
                j = original - A
                for slot, rnti in enumerate(rntis):
                    if expected_crc(path["payload"], A, kind, rnti)[j] != bit:
                        path["alive"][slot] = False
            new_paths.append(path)
        paths = new_paths
        leaf += 1

    best = None
    for index, path in enumerate(paths):
        if any(path["alive"]) and (best is None or path["metric"] < paths[best]["metric"]):
            best = index
    if best is None:
        return {"ok_mask": 0, "metric": 0, "winner": -1, "payload": np.zeros(A, dtype=np.int64)}
    mask = sum(1 << slot for slot, alive in enumerate(paths[best]["alive"]) if alive)
    return {"ok_mask": mask, "metric": paths[best]["metric"], "winner": best,
            "payload": paths[best]["payload"]}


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


def reference_fast_decode(e, A, E, kind, rntis, list_size=8):
    """The fast-node rules read path by path, with the standard leaf rules between the nodes."""
    code = downlink_code(A, E)
    rntis = [0] if kind == PBCH else list(rntis)
    d = rate_recover(e, code)
    position = {int(leaf): k for k, leaf in enumerate(code.info)}
    paths = [{"u": np.zeros(code.N, dtype=np.int64), "metric": 0,
              "payload": np.zeros(A, dtype=np.int64), "alive": [True] * len(rntis)}]

    def normalise(costs):
        totals = [path["metric"] + cost for path, cost in zip(paths, costs)]
        low = min(totals)
        for path, total in zip(paths, totals):
            path["metric"] = min(1023, total - low)

    def split(costs):
        """One sort over (cost of choice 0, cost of choice 1) per path; returns (parent, choice, metric)."""
        candidates = []
        for index, (path, pair) in enumerate(zip(paths, costs)):
            for bit in (0, 1):
                candidates.append((path["metric"] + pair[bit], 2 * index + bit))
        candidates.sort()
        survivors = candidates[:list_size]
        base = survivors[0][0]
        return [(index // 2, index % 2, min(1023, value - base)) for value, index in survivors]

    def copy(path, metric):
        return {"u": path["u"].copy(), "metric": metric, "payload": path["payload"].copy(),
                "alive": list(path["alive"]), "node": dict(path.get("node", {}))}

    def apply(path, leaf, bit):
        path["u"][leaf] = bit
        original = int(code.order[position[leaf]])
        if original < A:
            path["payload"][original] = bit
        else:
            j = original - A
            for slot, rnti in enumerate(rntis):
                if expected_crc(path["payload"], A, kind, rnti)[j] != bit:
                    path["alive"][slot] = False

    for node, stage, first in fast_nodes(code, code.n, 0):
        width = 1 << stage
        if node == "leaf":
            llrs = [node_llrs(d, p["u"], 0, first)[0] for p in paths]
            if code.frozen[first]:
                normalise([max(0, -x) for x in llrs])
                continue
            costs = [(max(0, -x), max(0, x)) for x in llrs]
            new_paths = []
            for parent, bit, metric in split(costs):
                path = copy(paths[parent], metric)
                apply(path, first, bit)
                new_paths.append(path)
            paths = new_paths
            continue

        alphas = [node_llrs(d, p["u"], stage, first) for p in paths]
        if node == "rate0":
            normalise([sum(-x for x in alpha if x < 0) for alpha in alphas])
            continue
        if node == "rep":
            sums = [(sum(-x for x in alpha if x < 0), sum(x for x in alpha if x > 0)) for alpha in alphas]
            normalise([min(pair) for pair in sums])
            costs = [(min(1023, s0 - min(s0, s1)), min(1023, s1 - min(s0, s1))) for s0, s1 in sums]
            paths = [copy(paths[parent], metric) | {"node": {"beta": [bit] * width}}
                     for parent, bit, metric in split(costs)]
        else:
            for path, alpha in zip(paths, alphas):
                ranked = sorted(range(width), key=lambda i: (abs(alpha[i]), i))
                path["node"] = {"beta": [1 if x < 0 else 0 for x in alpha], "ranked": ranked,
                                "magnitude": [abs(alpha[i]) for i in ranked], "flipped": False}
            if node == "spc":
                costs = []
                for path in paths:
                    state = path["node"]
                    if sum(state["beta"]) % 2:
                        state["beta"][state["ranked"][0]] ^= 1
                        state["flipped"] = True
                    costs.append(state["magnitude"][0] if state["flipped"] else 0)
                normalise(costs)
                splits = range(1, min(list_size, width))
            else:
                splits = range(min(list_size - 1, width))
            for t in splits:
                costs = []
                for path in paths:
                    state = path["node"]
                    flip = state["magnitude"][t]
                    if node == "spc":
                        flip += -state["magnitude"][0] if state["flipped"] else state["magnitude"][0]
                    costs.append((0, flip))
                new_paths = []
                for parent, bit, metric in split(costs):
                    path = copy(paths[parent], metric)
                    state = path["node"]
                    state["beta"] = list(state["beta"])
                    if bit:
                        state["beta"][state["ranked"][t]] ^= 1
                        if node == "spc":
                            state["beta"][state["ranked"][0]] ^= 1
                            state["flipped"] = not state["flipped"]
                    new_paths.append(path)
                paths = new_paths
        for path in paths:
            u = polar_transform(path["node"]["beta"])
            for offset in range(width):
                if not code.frozen[first + offset]:
                    apply(path, first + offset, int(u[offset]))
                else:
                    assert u[offset] == 0

    best = None
    for index, path in enumerate(paths):
        if any(path["alive"]) and (best is None or path["metric"] < paths[best]["metric"]):
            best = index
    if best is None:
        return {"ok_mask": 0, "metric": 0, "winner": -1, "payload": np.zeros(A, dtype=np.int64)}
    mask = sum(1 << slot for slot, alive in enumerate(paths[best]["alive"]) if alive)
    return {"ok_mask": mask, "metric": paths[best]["metric"], "winner": best,
            "payload": paths[best]["payload"]}
