"""Fast-node decoding: the node type map and the fast rules of the decoder."""

import numpy as np

N_MAX = 512
NODE_STAGE_LO = 2
NODE_STAGE_HI = 8
FAST_STAGE_LO = 2
FAST_STAGE_HI = 4

# node_type_e
NODE_MIXED = 0
NODE_RATE0 = 1
NODE_REP = 2
NODE_RATE1 = 3
NODE_SPC = 4

NODE_NAMES = {NODE_MIXED: "mixed", NODE_RATE0: "rate0", NODE_REP: "rep", NODE_RATE1: "rate1",
              NODE_SPC: "spc"}


def node_offset(stage):
    """frozen_node_offset(stage) of the package."""
    return sum(N_MAX >> s for s in range(NODE_STAGE_LO, stage))


NODE_COUNT = node_offset(NODE_STAGE_HI + 1)


def leaf_type(frozen):
    """Type of one node from the frozen flags of its leaves."""
    frozen = np.asarray(frozen, dtype=bool)
    count = int(frozen.sum())
    if count == len(frozen):
        return NODE_RATE0
    if count == 0:
        return NODE_RATE1
    if count == len(frozen) - 1 and not frozen[-1]:
        return NODE_REP
    if count == 1 and frozen[0]:
        return NODE_SPC
    return NODE_MIXED


def node_types(frozen):
    """One node_type_e per node of stages 2 to 8, at node_offset(s) + j.

    frozen is a code's frozen mask of N entries (or N_MAX). Leaves at or
    above N count as frozen, as in the constructor's all-frozen flags, so a
    node wholly beyond N is rate-0 and a node of a stage above n that holds
    both real leaves and padding is rate-0 or mixed.
    """
    mask = np.ones(N_MAX, dtype=bool)
    frozen = np.asarray(frozen, dtype=bool)
    mask[:len(frozen)] = frozen
    types = np.zeros(NODE_COUNT, dtype=np.int64)
    for stage in range(NODE_STAGE_LO, NODE_STAGE_HI + 1):
        width = 1 << stage
        leaves = mask.reshape(-1, width)
        count = leaves.sum(axis=1)
        kinds = types[node_offset(stage):node_offset(stage + 1)]

        # leaf_type for every node of the stage at once
        kinds[(count == width - 1) & ~leaves[:, -1]] = NODE_REP
        kinds[(count == 1) & leaves[:, 0]] = NODE_SPC
        kinds[count == 0] = NODE_RATE1
        kinds[count == width] = NODE_RATE0
    return types


def node_type(types, stage, first):
    """Type of the node of stage s (2 to 8) whose first leaf is first."""
    return int(types[node_offset(stage) + (first >> stage)])


def decoded_fast(node, stage):
    """Whether a node of this type and stage is decoded whole in fast mode."""
    if node in (NODE_RATE0, NODE_REP):
        return stage >= FAST_STAGE_LO
    if node in (NODE_RATE1, NODE_SPC):
        return FAST_STAGE_LO <= stage <= FAST_STAGE_HI
    return False


def fast_walk(frozen, n):
    """Nodes and leaf pairs of a fast-mode decode in decoding order, as (stage, first leaf, type).

    Stage-1 entries are leaf pairs, typed mixed, and decoded as two leaves.
    """
    types = node_types(frozen)
    order = []

    def visit(stage, first):
        if NODE_STAGE_LO <= stage <= NODE_STAGE_HI:
            kind = node_type(types, stage, first)
            if decoded_fast(kind, stage):
                order.append((stage, first, kind))
                return
        if stage == 1:
            order.append((1, first, NODE_MIXED))
            return
        half = 1 << (stage - 1)
        visit(stage - 1, first)
        visit(stage - 1, first + half)

    visit(n, 0)
    return order


def transform(bits):
    """x G_Nv over the last axis, which maps a node's u bits to its partial sums and back."""
    x = np.array(bits, dtype=np.int8)
    width = x.shape[-1]
    half = 1
    while half < width:
        blocks = x.reshape(x.shape[:-1] + (width // (2 * half), 2, half))
        blocks[..., 0, :] ^= blocks[..., 1, :]
        half *= 2
    return x


def node_coverage(trace, list_size):
    """What the fast nodes of one traced decode exercise, as counts by name.

    Names are (type name, stage) for every node decoded whole, and "not_full"
    (a rate-1, SPC or repetition node entered with fewer than list_size
    paths), "pinned" (a node whose LLRs all have magnitude 127), "zero" (a
    rate-1 or SPC node with an LLR of 0), "spc_odd" and "spc_even" (parity of
    an entering path), "tied" (a rate-1 or SPC path with two equal
    magnitudes), "rep_capped" (a repetition cost cut to 1,023) and
    "saturated" (a metric of 1,023 after a repetition, rate-1 or SPC node).
    """
    counts = {}

    def hit(key):
        counts[key] = counts.get(key, 0) + 1

    entry = None
    for event in trace:
        if event["event"] == "entry":
            entry = event
            continue
        if entry is None or event["leaf"] != entry["leaf"] or event.get("stage") != entry["stage"]:
            continue
        kind, stage, alpha = entry["type"], entry["stage"], np.asarray(entry["alpha"])
        entry = None
        hit((NODE_NAMES[kind], stage))
        if kind != NODE_RATE0 and len(alpha) < list_size:
            hit("not_full")
        if (np.abs(alpha) == 127).all():
            hit("pinned")
        if kind in (NODE_RATE1, NODE_SPC):
            if (alpha == 0).any():
                hit("zero")
            if any(len(set(np.abs(row).tolist())) < len(row) for row in alpha):
                hit("tied")
        if kind == NODE_SPC:
            parity = (alpha < 0).sum(axis=1) % 2
            if parity.any():
                hit("spc_odd")
            if not parity.all():
                hit("spc_even")
        if kind == NODE_REP:
            s0 = np.where(alpha < 0, -alpha, 0).sum(axis=1)
            s1 = np.where(alpha > 0, alpha, 0).sum(axis=1)
            if (np.abs(s1 - s0) > 1023).any():
                hit("rep_capped")
        if kind != NODE_RATE0 and np.asarray(event["metrics"]).max(initial=0) >= 1023:
            hit("saturated")
    return counts
