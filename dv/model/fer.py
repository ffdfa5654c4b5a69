"""Frame error rate of the fixed-point decoder against the floating-point list-8 peer."""

import argparse
import sys
import time

import numpy as np

from .channel import LLR_SCALE, qpsk_soft, quantise
from .decoder import decode_batch
from .polar import DCI, encode_dci

TARGET_FER = 1e-2
GAP_LIMIT_DB = 0.2
RNTI = 0x4601
BATCH = 1000

# Es/N0 grids (dB) that straddle FER 1e-2 for each aggregation level and payload
CONFIGS = {
    (4, 39): (-4.75, -4.5, -4.25, -4.0),
    (4, 57): (-3.75, -3.5, -3.25, -3.0),
    (8, 39): (-7.75, -7.5, -7.25, -7.0),
    (8, 57): (-6.75, -6.5, -6.25, -6.0),
}


def wilson(errors, frames, z=1.96):
    """95 % interval of a binomial rate."""
    if frames == 0:
        return 0.0, 1.0
    p = errors / frames
    centre = (p + z * z / (2 * frames)) / (1 + z * z / frames)
    half = z * np.sqrt(p * (1 - p) / frames + z * z / (4 * frames * frames)) / (1 + z * z / frames)
    return max(centre - half, 0.0), min(centre + half, 1.0)


def crossing(snrs, rates, target=TARGET_FER):
    """Es/N0 where log10(rate) falls through target, by linear interpolation, or nan."""
    logs = np.log10(np.maximum(np.asarray(rates, dtype=float), 1e-9))
    goal = np.log10(target)
    for i in range(len(snrs) - 1):
        if logs[i] >= goal >= logs[i + 1] and logs[i] != logs[i + 1]:
            return snrs[i] + (snrs[i + 1] - snrs[i]) * (logs[i] - goal) / (logs[i] - logs[i + 1])
    return float("nan")


def frame_errors(result, payloads):
    return (result["ok_mask"] == 0) | (result["payload"] != payloads).any(axis=1)


def run_point(A, E, esn0, frames, rng, exact):
    """Errors of fixed, float and optionally exact-float decoding on the same frames."""
    counts = np.zeros(3, dtype=np.int64)
    done = 0
    while done < frames:
        size = min(BATCH, frames - done)
        payloads = rng.integers(0, 2, (size, A))
        bits = np.stack([encode_dci(p, RNTI, E) for p in payloads])
        soft = qpsk_soft(bits, esn0, rng)
        _, fixed = decode_batch(quantise(soft), A, E, DCI, [RNTI])
        _, floating = decode_batch(soft, A, E, DCI, [RNTI], fixed=False)
        counts[0] += frame_errors(fixed, payloads).sum()
        counts[1] += frame_errors(floating, payloads).sum()
        if exact:
            _, best = decode_batch(soft, A, E, DCI, [RNTI], fixed=False, exact=True)
            counts[2] += frame_errors(best, payloads).sum()
        done += size
    return counts


def false_alarms(A, E, frames, rng):
    alarms = np.zeros(2, dtype=np.int64)
    done = 0
    while done < frames:
        size = min(BATCH, frames - done)
        soft = qpsk_soft(np.zeros((size, E)), 0.0, rng, signal=False)
        _, fixed = decode_batch(quantise(soft), A, E, DCI, [RNTI])
        _, floating = decode_batch(soft, A, E, DCI, [RNTI], fixed=False)
        alarms += [(fixed["ok_mask"] != 0).sum(), (floating["ok_mask"] != 0).sum()]
        done += size
    return alarms


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=2000, help="frames per Es/N0 point")
    parser.add_argument("--noise-frames", type=int, default=4000, help="noise-only candidates per level")
    parser.add_argument("--exact", action="store_true", help="also run the exact-LLR float decoder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--configs", default="4:39,8:57", help="level:A pairs")
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)
    chosen = [tuple(int(v) for v in item.split(":")) for item in args.configs.split(",")]
    start = time.time()
    print(f"QPSK over AWGN, LLR = 2*sqrt(2)*y/N0 quantised as round({LLR_SCALE:g} * LLR) clipped to +-31, "
          f"{args.frames} frames per point, seed {args.seed}")
    worst = 0.0
    complete = True
    gaps = []
    for level, A in chosen:
        E = 108 * level
        grid = CONFIGS[(level, A)]
        rates = {0: [], 1: [], 2: []}
        bounds = {0: ([], []), 1: ([], [])}
        print(f"\nlevel {level}, A = {A}, E = {E}")
        print("  Es/N0   fixed errors  float errors" + ("  exact errors" if args.exact else ""))
        for esn0 in grid:
            counts = run_point(A, E, esn0, args.frames, rng, args.exact)
            line = f"  {esn0:5.2f}   {counts[0]:6d}        {counts[1]:6d}"
            if args.exact:
                line += f"        {counts[2]:6d}"
            print(line, flush=True)
            for which in (0, 1, 2):
                rates[which].append(counts[which] / args.frames)
            for which in (0, 1):
                low, high = wilson(counts[which], args.frames)
                bounds[which][0].append(low)
                bounds[which][1].append(high)
        fixed_db = crossing(grid, rates[0])
        float_db = crossing(grid, rates[1])
        gap = fixed_db - float_db
        # the lower rate bound crosses first, at the lower Es/N0
        gap_low = crossing(grid, bounds[0][0]) - crossing(grid, bounds[1][1])
        gap_high = crossing(grid, bounds[0][1]) - crossing(grid, bounds[1][0])
        print(f"  FER 1e-2 at Es/N0 {fixed_db:.2f} dB fixed, {float_db:.2f} dB float: "
              f"gap {gap:+.2f} dB (95 % range {gap_low:+.2f} to {gap_high:+.2f})")
        if args.exact:
            exact_db = crossing(grid, rates[2])
            print(f"  exact-LLR float list-8 at {exact_db:.2f} dB: gap {fixed_db - exact_db:+.2f} dB")
        if np.isnan(gap):
            complete = False
        else:
            worst = max(worst, gap)
        gaps.append((level, A, gap))

    print()
    for level in sorted({level for level, _ in chosen}):
        A = min(a for lv, a in chosen if lv == level)
        alarms = false_alarms(A, 108 * level, args.noise_frames, rng)
        for name, count in zip(("fixed", "float"), alarms):
            high = wilson(count, args.noise_frames)[1]
            print(f"false alarms, level {level}, A = {A}, one RNTI, {name}: {count} of {args.noise_frames} "
                  f"(rate {count / args.noise_frames:.2e}, 95 % upper bound {high:.1e})")
    print(f"\nlargest gap {worst:+.2f} dB against a limit of {GAP_LIMIT_DB} dB, {time.time() - start:.0f} s")
    if not complete:
        print("FER 1e-2 not bracketed by the Es/N0 grid")

    # One check per configuration; a gap that cannot be measured fails
    failed = 0
    for level, A, gap in gaps:
        ok = not np.isnan(gap) and gap <= GAP_LIMIT_DB
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'} gap level {level}, A = {A}: {gap:+.2f} dB, limit {GAP_LIMIT_DB} dB")
    print(f"{len(gaps) - failed} passed, {failed} failed")
    return 1 if failed or not complete else 0


if __name__ == "__main__":
    sys.exit(main())
