#!/usr/bin/env python3
"""Write the history pass test: a sequence of decode jobs and history loads with the model's results."""

import argparse
import random
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
if str(ROOT) not in sys.path:
    sys.path.insert(0, str(ROOT))

from dv.model import pbch_combine as hist  # noqa: E402
from dv.model.decoder import recover_fixed  # noqa: E402
from dv.model.polar import DCI, PBCH, downlink_code  # noqa: E402

OUT = ROOT / "dv/tests/cases/history/passes.txt"
PBCH_A, PBCH_E = 32, 864
INPUT_MAX = 62
KIND_CODE = {DCI: 0, PBCH: 1}

# Step kinds in the file
JOB, LOAD = 0, 1

# How the testbench sends a job: streamed behind the one before, or alone
STREAM, ALONE = 0, 1


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.history = hist.History()
        self.words = {0}
        self.lines = []
        self.jobs = 0

    def llrs(self, e, style="random"):
        if style == "pinned":
            return [self.rng.choice((-INPUT_MAX, INPUT_MAX)) for _ in range(e)]
        if style == "positive":
            return [INPUT_MAX] * e
        return [self.rng.randrange(-INPUT_MAX, INPUT_MAX + 1) for _ in range(e)]

    def job(self, kind=PBCH, a=PBCH_A, e=PBCH_E, keep=None, keep_tag=0, mask=0, tags=(0, 0, 0, 0),
            words=(0, 0, 0, 0), llrs=None, abort_delay=-1, clear_delay=-1, foreign_delay=-1, alone=False,
            style="random"):
        llrs = self.llrs(e, style) if llrs is None else llrs
        code = downlink_code(a, e)
        own = recover_fixed(np.array([llrs]), code)[0]
        history_job = keep is not None or mask != 0
        stopped = abort_delay >= 0 or clear_delay >= 0
        if history_job:
            self.words |= {int(words[k]) for k in range(hist.HISTORY_ENTRIES) if (mask >> k) & 1}
            result = hist.combine_pass(self.history, own, mask=mask, words=words, tags=tags, keep=keep,
                                       keep_tag=keep_tag, abort_row=0 if stopped else None)
            if clear_delay >= 0:
                self.history.reset()
            kept, used, expected = int(result.kept), result.mask, result.llrs
        else:
            kept, used, expected = 0, 0, own
        n = code.N
        self.lines.append(" ".join(str(v) for v in (
            JOB, ALONE if (alone or stopped or foreign_delay >= 0) else STREAM, self.jobs & 1, KIND_CODE[kind], a, e,
            int(keep is not None), 0 if keep is None else keep, keep_tag, mask, *tags,
            *[f"{int(w):08x}" for w in words], abort_delay, clear_delay, foreign_delay, n)))
        self.lines.append(" ".join(str(v) for v in llrs))
        valid = sum(int(v) << k for k, v in enumerate(self.history.valid))
        done = 0 if stopped else 1
        self.lines.append(f"{done} {kept} {used} {valid}")
        if done:
            self.lines.append(" ".join(str(int(v)) for v in expected[:n]))
        self.jobs += 1

    def load(self, entry, values):
        """Overwrite a valid entry's LLRs in the macro, as the testbench does behind the design."""
        assert self.history.valid[entry]
        self.history.llrs[entry] = np.asarray(values, dtype=np.int64)
        self.lines.append(f"{LOAD} {entry}")
        self.lines.append(" ".join(str(int(v)) for v in values))

    def word(self):
        return self.rng.getrandbits(32)


def pinned(rng, pattern):
    """512 LLRs at +-127: all positive, all negative, or random signs."""
    if pattern == "positive":
        return [127] * 512
    if pattern == "negative":
        return [-127] * 512
    return [rng.choice((-127, 127)) for _ in range(512)]


def sequence(writer):
    rng = writer.rng
    w = [writer.word() for _ in range(8)]

    # Jobs without history, as before
    writer.job()
    writer.job(kind=DCI, a=40, e=432)
    writer.job(kind=DCI, a=12, e=108)

    # Keep-only passes, then combines that build up to three entries
    writer.job(keep=0, keep_tag=10)
    writer.job(keep=1, keep_tag=11, mask=0b0001, tags=(10, 0, 0, 0), words=(w[0], 0, 0, 0))
    writer.job(keep=2, keep_tag=12, mask=0b0011, tags=(10, 11, 0, 0), words=(w[1], w[2], 0, 0))
    writer.job(keep=3, keep_tag=13, mask=0b0111, tags=(10, 11, 12, 0), words=(w[3], w[4], w[5], 0))
    writer.job(mask=0b1111, tags=(10, 11, 12, 13), words=(w[0], w[1], w[2], w[3]))
    writer.job(mask=0b0110, tags=(0, 11, 12, 0), words=(0, 0, w[6], 0))
    writer.job(mask=0b1110, tags=(0, 11, 12, 13), words=(0, w[7], w[0], w[4]))

    # Mistagged and invalid entries are skipped
    writer.job(mask=0b0011, tags=(10, 99, 0, 0), words=(w[0], w[1], 0, 0))
    writer.job(mask=0b1000, tags=(0, 0, 0, 14), words=(0, 0, 0, w[2]))

    # A keep into an entry valid with its tag writes nothing
    writer.job(keep=0, keep_tag=10, mask=0b0110, tags=(0, 11, 12, 0), words=(0, w[3], w[4], 0))
    writer.job(mask=0b0001, tags=(10, 0, 0, 0), words=(w[5], 0, 0, 0))

    # Entries pinned at +-127 with own LLRs pinned at the input range, in several entry orders
    patterns = ["positive", "negative", "mixed", "mixed"]
    contents = [pinned(rng, p) for p in patterns]
    own = writer.llrs(PBCH_E, "pinned")
    order_words = [w[0], w[1], w[6], 0]
    for order in ((0, 1, 2, 3), (3, 2, 1, 0), (1, 3, 0, 2)):
        for slot, entry in enumerate(order):
            writer.load(entry, contents[slot])
        placed = [0] * 4
        for slot, entry in enumerate(order):
            placed[entry] = order_words[slot]
        writer.job(mask=0b1111, tags=(10, 11, 12, 13), words=tuple(placed), llrs=own, alone=True)
        writer.job(mask=0b1111, tags=(10, 11, 12, 13), words=(0, 0, 0, 0), llrs=own, alone=True)
    positive = writer.llrs(PBCH_E, "positive")
    for entry, pattern in enumerate(("positive", "positive", "negative", "positive")):
        writer.load(entry, pinned(rng, pattern))
    writer.job(mask=0b1111, tags=(10, 11, 12, 13), words=(0, 0, 0, 0), llrs=positive, alone=True)
    writer.job(keep=3, keep_tag=23, mask=0b0111, tags=(10, 11, 12, 0), words=(0, w[7], 0, 0), llrs=positive,
               alone=True)

    # An abort in the pass leaves the keep entry invalid and frees the buffer
    writer.job(keep=1, keep_tag=21, mask=0b0001, tags=(10, 0, 0, 0), words=(w[0], 0, 0, 0), abort_delay=12)
    writer.job(mask=0b0011, tags=(10, 21, 0, 0), words=(w[1], w[2], 0, 0))
    writer.job(keep=2, keep_tag=22, abort_delay=3)
    writer.job(keep=3, keep_tag=24, mask=0b0001, tags=(10, 0, 0, 0), words=(w[3], 0, 0, 0), abort_delay=30)
    writer.job(keep=1, keep_tag=21, mask=0b0001, tags=(10, 0, 0, 0), words=(w[4], 0, 0, 0))

    # An abort of the other slot context leaves the pass running
    writer.job(keep=3, keep_tag=25, mask=0b0011, tags=(10, 21, 0, 0), words=(w[6], w[7], 0, 0), foreign_delay=9)

    # Soft reset in a pass clears every valid bit
    writer.job(keep=2, keep_tag=30, mask=0b0011, tags=(10, 21, 0, 0), words=(w[5], w[6], 0, 0), clear_delay=20)
    writer.job(mask=0b1111, tags=(10, 21, 30, 23), words=(w[0], w[1], w[2], w[3]))
    writer.job(keep=0, keep_tag=40)
    writer.job(keep=1, keep_tag=41, mask=0b0001, tags=(40, 0, 0, 0), words=(w[7], 0, 0, 0), clear_delay=4)
    writer.job(keep=0, keep_tag=40)

    # Back-to-back history candidates and plain jobs between them
    tags = [40, 0, 0, 0]
    for step in range(40):
        kind = rng.random()
        if kind < 0.15:
            writer.job(kind=DCI, a=rng.randrange(1, 141), e=rng.choice((216, 432, 864)))
            continue
        if kind < 0.25:
            writer.job()
            continue
        keep = rng.randrange(4) if rng.random() < 0.6 else None
        mask = rng.randrange(16)
        if keep is not None:
            mask &= ~(1 << keep)
        entry_tags = tuple(tags[k] if rng.random() < 0.85 else rng.randrange(256) for k in range(4))
        words = tuple(writer.word() if rng.random() < 0.9 else 0 for _ in range(4))
        keep_tag = tags[keep] if keep is not None and rng.random() < 0.2 else rng.randrange(256)
        if keep is None and mask == 0:
            mask = 1
        writer.job(keep=keep, keep_tag=keep_tag, mask=mask, tags=entry_tags, words=words,
                   style="pinned" if step % 5 == 0 else "random")
        if keep is not None:
            tags[keep] = keep_tag


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, default=OUT)
    args = parser.parse_args()

    writer = Writer(random.Random(args.seed))
    sequence(writer)
    codes = sorted(writer.words)
    lines = [f"# Generated by dv/unit/history/gen_cases.py --seed {args.seed}, do not edit. "
             "A code table, then steps: jobs with their expected outcome, and entry loads."]
    lines.append(str(len(codes)))
    for word in codes:
        bits = hist.difference_code_word(word)
        value = sum(int(bit) << index for index, bit in enumerate(bits))
        lines.append(f"{word:08x} {value:0128x}")
    lines.extend(writer.lines)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
