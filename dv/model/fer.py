"""Frame error rate of the fixed-point decoder, in every mode, against the floating-point list-8 peer."""

import argparse
import multiprocessing
import sys
import time

import numpy as np

from .channel import LLR_LIMIT, LLR_SCALE, llr_from_bits, qpsk_soft, quantise
from .decoder import decode_batch, recover_fixed, recover_float
from .pbch_combine import difference_code_word, difference_word, flipped_sum, pbch_code, scrambled_payload, sfn_bits
from .polar import DCI, PBCH, encode_dci, encode_pbch
from .tables import PBCH_A, PBCH_E, PBCH_MIB_BITS

TARGET_FER = 1e-2
GAP_LIMIT_DB = 0.2
RNTI = 0x4601
BATCH = 1000
NOISE_STREAM = 99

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


def same_outcome(first, second):
    return (first["ok_mask"] == second["ok_mask"]) & (first["payload"] == second["payload"]).all(axis=1)


# Columns of the counts of one Es/N0 point
FIXED, FLOAT, FAST, EXACT, FLOAT_FAST, AGREE = range(6)
ADAPTIVE, ADAPTIVE_FAST, FLOAT_ADAPTIVE = range(6, 9)
FIRST_PASS = {ADAPTIVE: 9, ADAPTIVE_FAST: 10, FLOAT_ADAPTIVE: 11}
COLUMNS = 12


def adaptive_counts(counts, column, result, payloads):
    counts[column] += frame_errors(result, payloads).sum()
    counts[FIRST_PASS[column]] += (~result["second_pass"]).sum()


def chunk_counts(task):
    """Errors of each decoder on one batch of frames, and how often the float fast rules agree with float list-8.

    counts holds the errors of the fixed decoder, the float peer, the fixed
    decoder in fast mode, the exact-LLR float decoder and the float fast
    rules, then the frames on which the float fast rules and the float peer
    report the same outcome and payload. With adaptive set it goes on with
    the errors of the adaptive fixed decoder in the standard and the fast
    mode and of the adaptive float decoder, and then the frames each of these
    three decided in its first pass.
    """
    A, E, esn0, size, seed, exact, agreement, adaptive = task
    rng = np.random.default_rng(seed)
    counts = np.zeros(COLUMNS, dtype=np.int64)
    payloads = rng.integers(0, 2, (size, A))
    bits = np.stack([encode_dci(p, RNTI, E) for p in payloads])
    soft = qpsk_soft(bits, esn0, rng)
    _, fixed = decode_batch(quantise(soft), A, E, DCI, [RNTI])
    _, floating = decode_batch(soft, A, E, DCI, [RNTI], fixed=False)
    _, quick = decode_batch(quantise(soft), A, E, DCI, [RNTI], fast=True)
    counts[0] += frame_errors(fixed, payloads).sum()
    counts[1] += frame_errors(floating, payloads).sum()
    counts[2] += frame_errors(quick, payloads).sum()
    if exact:
        _, best = decode_batch(soft, A, E, DCI, [RNTI], fixed=False, exact=True)
        counts[3] += frame_errors(best, payloads).sum()
    if agreement:
        _, quick_float = decode_batch(soft, A, E, DCI, [RNTI], fixed=False, fast=True)
        counts[4] += frame_errors(quick_float, payloads).sum()
        counts[5] += same_outcome(quick_float, floating).sum()
    if adaptive:
        _, result = decode_batch(quantise(soft), A, E, DCI, [RNTI], adaptive=True)
        adaptive_counts(counts, ADAPTIVE, result, payloads)
        _, result = decode_batch(quantise(soft), A, E, DCI, [RNTI], fast=True, adaptive=True)
        adaptive_counts(counts, ADAPTIVE_FAST, result, payloads)
        _, result = decode_batch(soft, A, E, DCI, [RNTI], fixed=False, adaptive=True)
        adaptive_counts(counts, FLOAT_ADAPTIVE, result, payloads)
    return counts


ALARM_NAMES = ("fixed", "float", "fixed fast", "adaptive", "adaptive fast", "float adaptive")


def chunk_alarms(task):
    """Noise-only candidates of one batch reported ok by each decoder of ALARM_NAMES.

    Then, for the three adaptive decoders, how many of those came from the
    first pass.
    """
    A, E, size, seed, adaptive = task
    rng = np.random.default_rng(seed)
    soft = qpsk_soft(np.zeros((size, E)), 0.0, rng, signal=False)
    alarms = np.zeros(9, dtype=np.int64)
    results = [decode_batch(quantise(soft), A, E, DCI, [RNTI])[1],
               decode_batch(soft, A, E, DCI, [RNTI], fixed=False)[1],
               decode_batch(quantise(soft), A, E, DCI, [RNTI], fast=True)[1]]
    if adaptive:
        results += [decode_batch(quantise(soft), A, E, DCI, [RNTI], adaptive=True)[1],
                    decode_batch(quantise(soft), A, E, DCI, [RNTI], fast=True, adaptive=True)[1],
                    decode_batch(soft, A, E, DCI, [RNTI], fixed=False, adaptive=True)[1]]
    for index, result in enumerate(results):
        alarms[index] = (result["ok_mask"] != 0).sum()
        if index >= 3:
            alarms[index + 3] = ((result["ok_mask"] != 0) & ~result["second_pass"]).sum()
    return alarms


# Inputs pinned at the 6-bit limit with a share of the signs wrong, as (A, E,
# share): N = 512 with E = N, and level 4
PINNED_CASES = ((39, 512, 0.1), (57, 432, 0.05))
PINNED_STREAM = 88
PINNED_NAMES = ("standard", "fast", "adaptive standard", "adaptive fast", "float list-8")


def pinned_found(task):
    """Frames that each decoder of PINNED_NAMES finds, with every LLR at +-31 and each sign wrong with probability share."""
    A, E, share, size, seed = task
    rng = np.random.default_rng(seed)
    payloads = rng.integers(0, 2, (size, A))
    llrs = llr_from_bits(np.stack([encode_dci(p, RNTI, E) for p in payloads]))
    llrs = np.where(rng.random(llrs.shape) < share, -llrs, llrs)
    results = [decode_batch(llrs, A, E, DCI, [RNTI])[1],
               decode_batch(llrs, A, E, DCI, [RNTI], fast=True)[1],
               decode_batch(llrs, A, E, DCI, [RNTI], adaptive=True)[1],
               decode_batch(llrs, A, E, DCI, [RNTI], fast=True, adaptive=True)[1],
               decode_batch(llrs.astype(np.float64), A, E, DCI, [RNTI], fixed=False)[1]]
    return np.array([size - frame_errors(result, payloads).sum() for result in results])


def run_pinned(pool, frames, seed):
    """Frames found per case of PINNED_CASES, summed over its batches."""
    tasks = [(case, (A, E, share, size, (seed, PINNED_STREAM, case, index)))
             for case, (A, E, share) in enumerate(PINNED_CASES)
             for index, size in enumerate(batches(frames))]
    found = [0] * len(PINNED_CASES)
    for (case, _), counts in zip(tasks, pool.imap(pinned_found, [task for _, task in tasks])):
        found[case] = found[case] + counts
    return found


def report_pinned(found, frames, seed):
    print(f"\nLLRs pinned at +-{LLR_LIMIT}, each sign wrong with the probability given, {frames} frames per case, "
          f"seed {seed}, frames found")
    print("  A    E  wrong  " + "  ".join(f"{name:>17}" for name in PINNED_NAMES))
    for (A, E, share), counts in zip(PINNED_CASES, found):
        cells = "  ".join(f"{f'{count} ({100 * count / frames:.1f} %)':>17}" for count in counts)
        print(f"  {A:2d}  {E:3d}  {share:5.2f}  {cells}")


# PBCH soft combining: Es/N0 grids (dB, per burst) for one, two and four bursts
COMBINE_GRIDS = {
    1: (-9.0, -8.5, -8.0, -7.5),
    2: (-12.0, -11.5, -11.0, -10.5),
    4: (-15.0, -14.5, -14.0, -13.5),
}
BURST_SPACING = 2
CELLS = 1008
SFN_LIMIT = 1024
COMBINE_STREAM = 77
# combine_counts columns
COMBINED_FIXED, COMBINED_FLOAT, WRONG_PASSES, WRONG_TRIALS = range(4)


def combined_llrs(own, cell, half_frame, sfn, fixed):
    """The current burst (own[0]) plus the kept ones, flipped for the hypothesis that the current SFN is sfn."""
    flips = [difference_code_word(difference_word(cell, half_frame, (sfn - BURST_SPACING * j) % SFN_LIMIT, sfn))
             for j in range(1, len(own))]
    return flipped_sum(own[0], own[1:], flips, fixed=fixed)


def combine_counts(task):
    """Errors of the fixed and float decoders on combined bursts of one batch, and the wrong hypotheses that passed.

    The current burst and the kept ones, BURST_SPACING frames apart, carry
    one MIB per frame. The combined decodes run with the SFN-bit check of
    the right hypothesis; a single burst is decoded without combining or
    check. Each of the three wrong values of the SFN's 3rd and 2nd LSB is
    decoded with its own difference words and check bits.
    """
    bursts, esn0, size, seed = task
    rng = np.random.default_rng(seed)
    code = pbch_code()
    cell, half_frame, sfn = int(rng.integers(0, CELLS)), int(rng.integers(0, 2)), int(rng.integers(0, SFN_LIMIT))
    mibs = rng.integers(0, 2, (size, PBCH_MIB_BITS))
    sfns = [(sfn - BURST_SPACING * j) % SFN_LIMIT for j in range(bursts)]
    payloads = [np.stack([scrambled_payload(cell, burst_sfn, half_frame, mib) for mib in mibs]) for burst_sfn in sfns]
    soft = [qpsk_soft(np.stack([encode_pbch(p) for p in burst]), esn0, rng) for burst in payloads]
    fixed_own = [recover_fixed(quantise(burst), code) for burst in soft]
    float_own = [recover_float(burst, code) for burst in soft]

    counts = np.zeros(4, dtype=np.int64)
    options = {"recovered": True}
    if bursts > 1:
        options["sfn_check"] = sfn_bits(sfn)
    _, fixed = decode_batch(combined_llrs(fixed_own, cell, half_frame, sfn, True), PBCH_A, PBCH_E, PBCH, [],
                            **options)
    _, floating = decode_batch(combined_llrs(float_own, cell, half_frame, sfn, False), PBCH_A, PBCH_E, PBCH, [],
                               fixed=False, **options)
    counts[COMBINED_FIXED] = frame_errors(fixed, payloads[0]).sum()
    counts[COMBINED_FLOAT] = frame_errors(floating, payloads[0]).sum()
    if bursts > 1:
        for phase in range(4):
            wrong = (sfn & ~6) | (phase << 1)
            if wrong == sfn:
                continue
            _, result = decode_batch(combined_llrs(fixed_own, cell, half_frame, wrong, True), PBCH_A, PBCH_E, PBCH,
                                     [], recovered=True, sfn_check=sfn_bits(wrong))
            counts[WRONG_PASSES] += (result["ok_mask"] != 0).sum()
            counts[WRONG_TRIALS] += size
    return counts


def run_combining(pool, frames, seed, chosen=tuple(COMBINE_GRIDS)):
    tasks = []
    for bursts in chosen:
        grid = COMBINE_GRIDS[bursts]
        for point, esn0 in enumerate(grid):
            for index, size in enumerate(batches(frames)):
                tasks.append(((bursts, point), (bursts, esn0, size, (seed, COMBINE_STREAM, bursts, point, index))))
    counts_of = {}
    for (key, _), counts in zip(tasks, pool.imap(combine_counts, [task for _, task in tasks])):
        counts_of[key] = counts_of.get(key, 0) + counts
    return counts_of


def report_combining(counts_of, frames):
    """Print the PBCH combining study and return its gap checks as (name, gap)."""
    print(f"\nPBCH soft combining, A = {PBCH_A}, E = {PBCH_E}, bursts {BURST_SPACING} frames apart, "
          f"{frames} frames per point, Es/N0 per burst")
    crossings = {}
    gaps = []
    for bursts, grid in COMBINE_GRIDS.items():
        if (bursts, 0) not in counts_of:
            continue
        print(f"\n{bursts} burst{'s' if bursts > 1 else ''}" + (", right hypothesis with the SFN-bit check"
                                                               if bursts > 1 else ", no combining"))
        print("  Es/N0   fixed errors  float errors  wrong hypotheses passed")
        rates = ([], [])
        bounds = {which: ([], []) for which in (COMBINED_FIXED, COMBINED_FLOAT)}
        passes = trials = 0
        for point, esn0 in enumerate(grid):
            counts = counts_of[(bursts, point)]
            passes += counts[WRONG_PASSES]
            trials += counts[WRONG_TRIALS]
            wrong = f"{counts[WRONG_PASSES]:6d} of {counts[WRONG_TRIALS]}" if bursts > 1 else "     -"
            print(f"  {esn0:6.2f}  {counts[COMBINED_FIXED]:6d}        {counts[COMBINED_FLOAT]:6d}        {wrong}",
                  flush=True)
            for which, rate in zip((COMBINED_FIXED, COMBINED_FLOAT), rates):
                rate.append(counts[which] / frames)
                low, high = wilson(counts[which], frames)
                bounds[which][0].append(low)
                bounds[which][1].append(high)
        fixed_db, float_db = crossing(grid, rates[0]), crossing(grid, rates[1])
        crossings[bursts] = (fixed_db, float_db)
        gap = fixed_db - float_db
        gap_low = crossing(grid, bounds[COMBINED_FIXED][0]) - crossing(grid, bounds[COMBINED_FLOAT][1])
        gap_high = crossing(grid, bounds[COMBINED_FIXED][1]) - crossing(grid, bounds[COMBINED_FLOAT][0])
        print(f"  FER 1e-2 at Es/N0 {fixed_db:.2f} dB fixed, {float_db:.2f} dB float: gap {gap:+.2f} dB "
              f"(95 % range {gap_low:+.2f} to {gap_high:+.2f})")
        if bursts > 1:
            if 1 in crossings:
                single_fixed, single_float = crossings[1]
                print(f"  gain over one burst: {single_fixed - fixed_db:.2f} dB fixed, "
                      f"{single_float - float_db:.2f} dB float")
            high = wilson(passes, trials)[1]
            print(f"  wrong hypotheses that passed the CRC and the SFN-bit check: {passes} of {trials} "
                  f"(rate {passes / max(trials, 1):.2e}, 95 % upper bound {high:.1e})")
            gaps.append((f"PBCH, {bursts} bursts combined", gap))
    return gaps


def batches(frames):
    """Sizes of the batches that make up a run of frames."""
    return [min(BATCH, frames - start) for start in range(0, frames, BATCH)]


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=2000, help="frames per Es/N0 point")
    parser.add_argument("--noise-frames", type=int, default=4000, help="noise-only candidates per level")
    parser.add_argument("--exact", action="store_true", help="also run the exact-LLR float decoder")
    parser.add_argument("--agreement", action="store_true",
                        help="also run the fast rules in float and count their agreement with float list-8")
    parser.add_argument("--adaptive", action="store_true",
                        help="also run adaptive list decoding, fixed in both fast settings and float")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1, help="worker processes")
    parser.add_argument("--configs", default="4:39,8:57", help="level:A pairs, or none")
    parser.add_argument("--combine", action="store_true",
                        help="also run PBCH soft combining of two and four bursts against one burst")
    parser.add_argument("--bursts", default="1,2,4", help="burst counts of the combining run")
    parser.add_argument("--pinned", action="store_true",
                        help="also count the frames found with LLRs pinned at +-31 and a share of the signs wrong")
    args = parser.parse_args(argv)
    chosen = [tuple(int(v) for v in item.split(":")) for item in args.configs.split(",")
              if args.configs != "none"]
    bursts = [int(item) for item in args.bursts.split(",")]
    if any(count not in COMBINE_GRIDS for count in bursts):
        parser.error(f"burst counts are {', '.join(str(count) for count in COMBINE_GRIDS)}")
    if not chosen and not args.combine and not args.pinned:
        parser.error("nothing to run")
    start = time.time()
    if chosen or args.combine:
        print(f"QPSK over AWGN, LLR = 2*sqrt(2)*y/N0 quantised as round({LLR_SCALE:g} * LLR) clipped to +-31, "
              f"{args.frames} frames per point, seed {args.seed}")
    worst = 0.0
    complete = True
    gaps = []
    names = {FIXED: "fixed", FAST: "fixed fast"}
    if args.adaptive:
        names.update({ADAPTIVE: "adaptive", ADAPTIVE_FAST: "adaptive fast"})
    # Every batch draws from its own seed, so the figures do not depend on --jobs
    tasks = []
    for level, A in chosen:
        for point, esn0 in enumerate(CONFIGS[(level, A)]):
            for index, size in enumerate(batches(args.frames)):
                seed = (args.seed, level, A, point, index)
                tasks.append(((level, A, point),
                              (A, 108 * level, esn0, size, seed, args.exact, args.agreement, args.adaptive)))
    levels = sorted({level for level, _ in chosen})
    noise_tasks = []
    for level in levels:
        A = min(a for lv, a in chosen if lv == level)
        for index, size in enumerate(batches(args.noise_frames)):
            noise_tasks.append((level, (A, 108 * level, size, (args.seed, level, A, NOISE_STREAM, index),
                                        args.adaptive)))
    with multiprocessing.get_context("fork").Pool(max(1, args.jobs)) as pool:
        point_results = pool.imap(chunk_counts, [task for _, task in tasks])
        noise_results = pool.imap(chunk_alarms, [task for _, task in noise_tasks])
        counts_of = {}
        for (key, _), counts in zip(tasks, point_results):
            counts_of[key] = counts_of.get(key, 0) + counts
        alarms_of = {}
        for (level, _), alarms in zip(noise_tasks, noise_results):
            alarms_of[level] = alarms_of.get(level, 0) + alarms
        combine_counts_of = run_combining(pool, args.frames, args.seed, bursts) if args.combine else None
        pinned = run_pinned(pool, args.frames, args.seed) if args.pinned else None

    for level, A in chosen:
        E = 108 * level
        grid = CONFIGS[(level, A)]
        rates = {which: [] for which in range(COLUMNS)}
        bounds = {which: ([], []) for which in [FLOAT] + list(names)}
        agree = 0
        print(f"\nlevel {level}, A = {A}, E = {E}")
        header = "  Es/N0   fixed errors  float errors  fast errors"
        header += "  exact errors" if args.exact else ""
        header += "  float fast errors  same as float" if args.agreement else ""
        header += "  adaptive errors (first pass)  adaptive fast  float adaptive" if args.adaptive else ""
        print(header)
        for point, esn0 in enumerate(grid):
            counts = counts_of[(level, A, point)]
            line = f"  {esn0:5.2f}   {counts[FIXED]:6d}        {counts[FLOAT]:6d}       {counts[FAST]:6d}"
            if args.exact:
                line += f"        {counts[EXACT]:6d}"
            if args.agreement:
                line += f"             {counts[FLOAT_FAST]:6d}         {counts[AGREE]:6d}"
                agree += counts[AGREE]
            if args.adaptive:
                line += "".join(f"  {counts[which]:6d} ({counts[FIRST_PASS[which]]:6d})"
                                for which in (ADAPTIVE, ADAPTIVE_FAST, FLOAT_ADAPTIVE))
            print(line, flush=True)
            for which in range(COLUMNS):
                rates[which].append(counts[which] / args.frames)
            for which in bounds:
                low, high = wilson(counts[which], args.frames)
                bounds[which][0].append(low)
                bounds[which][1].append(high)
        float_db = crossing(grid, rates[FLOAT])
        for which in names:
            mode_db = crossing(grid, rates[which])
            gap = mode_db - float_db
            # the lower rate bound crosses first, at the lower Es/N0
            gap_low = crossing(grid, bounds[which][0]) - crossing(grid, bounds[FLOAT][1])
            gap_high = crossing(grid, bounds[which][1]) - crossing(grid, bounds[FLOAT][0])
            print(f"  FER 1e-2 at Es/N0 {mode_db:.2f} dB {names[which]}, {float_db:.2f} dB float: "
                  f"gap {gap:+.2f} dB (95 % range {gap_low:+.2f} to {gap_high:+.2f})")
            if np.isnan(gap):
                complete = False
            else:
                worst = max(worst, gap)
            gaps.append((names[which], level, A, gap))
        if args.exact:
            exact_db = crossing(grid, rates[EXACT])
            print(f"  exact-LLR float list-8 at {exact_db:.2f} dB: gap {crossing(grid, rates[FIXED]) - exact_db:+.2f} dB")
        if args.agreement:
            total = args.frames * len(grid)
            print(f"  float fast rules at {crossing(grid, rates[FLOAT_FAST]):.2f} dB; same outcome and payload as "
                  f"float list-8 in {agree} of {total} frames ({agree / total:.4f})")
        if args.adaptive:
            adaptive_db = crossing(grid, rates[FLOAT_ADAPTIVE])
            print(f"  float adaptive at {adaptive_db:.2f} dB: gap {adaptive_db - float_db:+.2f} dB to float list-8")
            total = args.frames * len(grid)
            for which in (ADAPTIVE, ADAPTIVE_FAST, FLOAT_ADAPTIVE):
                first = sum(counts_of[(level, A, point)][FIRST_PASS[which]] for point in range(len(grid)))
                share = ", ".join(f"{esn0:.2f} dB {counts_of[(level, A, point)][FIRST_PASS[which]] / args.frames:.3f}"
                                  for point, esn0 in enumerate(grid))
                print(f"  decided by the first pass, {ALARM_NAMES[which - ADAPTIVE + 3]}: {first} of {total} "
                      f"({first / total:.3f}; {share})")

    if levels:
        print()
    for level in levels:
        A = min(a for lv, a in chosen if lv == level)
        alarms = alarms_of.get(level, np.zeros(9, dtype=np.int64))
        for index, name in enumerate(ALARM_NAMES[:6 if args.adaptive else 3]):
            count = alarms[index]
            high = wilson(count, args.noise_frames)[1]
            line = (f"false alarms, level {level}, A = {A}, one RNTI, {name}: {count} of {args.noise_frames} "
                    f"(rate {count / args.noise_frames:.2e}, 95 % upper bound {high:.1e})")
            if index >= 3:
                line += f", {alarms[index + 3]} of them from the first pass"
            print(line)
    combine_gaps = report_combining(combine_counts_of, args.frames) if args.combine else []
    if args.pinned:
        report_pinned(pinned, args.frames, args.seed)
    if not chosen and not args.combine:
        print(f"\n{time.time() - start:.0f} s")
        return 0
    for name, gap in combine_gaps:
        if np.isnan(gap):
            complete = False
        else:
            worst = max(worst, gap)
        gaps.append((name, None, None, gap))
    print(f"\nlargest gap {worst:+.2f} dB against a limit of {GAP_LIMIT_DB} dB, {time.time() - start:.0f} s")
    if not complete:
        print("FER 1e-2 not bracketed by the Es/N0 grid")

    # One check per mode and configuration; a gap that cannot be measured fails
    failed = 0
    for name, level, A, gap in gaps:
        ok = not np.isnan(gap) and gap <= GAP_LIMIT_DB
        failed += not ok
        where = f", level {level}, A = {A}" if level is not None else ""
        print(f"{'PASS' if ok else 'FAIL'} gap {name}{where}: {gap:+.2f} dB, limit {GAP_LIMIT_DB} dB")
    print(f"{len(gaps) - failed} passed, {failed} failed")
    return 1 if failed or not complete else 0


if __name__ == "__main__":
    sys.exit(main())
