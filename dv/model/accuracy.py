#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from rwb_model.channel import SOFT_RMS, channel_llr, named_rng, quantize, transmit  # noqa: E402
from rwb_model.construct import build_code  # noqa: E402
from rwb_model.decoder import BIT_FIXED, EXACT, FIXED, MIN_SUM, decode  # noqa: E402
from rwb_model.encode import encode_dci  # noqa: E402
from rwb_model.escalation import ESC_THRESHOLD_RESET, escalates  # noqa: E402
from rwb_model.job import select_member  # noqa: E402
from rwb_model.layout import PASS  # noqa: E402
from rwb_model.osd import osd_class  # noqa: E402
from rwb_model.rate_recovery import recover_fixed, recover_float, soft_sum  # noqa: E402
from rwb_model.rejection import reject_class  # noqa: E402
from reject_thresholds import chosen_thresholds  # noqa: E402
from pbch_trials import accuracy_report  # noqa: E402

MODES = {"fixed": FIXED, "bitlevel": BIT_FIXED, "float": EXACT, "minsum": MIN_SUM}
QUANTIZED = (FIXED, BIT_FIXED)
ADAPTIVE = "adaptive"
REJECT = "reject"
ADAPTIVE_REJECT = "adaptive reject"
ADAPTIVE_NAMES = ("fixed", "float", ADAPTIVE)
PROCESSES = min(4, os.cpu_count())
CASES = [(0, 40), (0, 60), (2, 40), (2, 60), (4, 40), (4, 60)]
# band edges of the rejection classes, measured with early rejection only
SMALL_CASES = [(al_log2, size) for al_log2 in (0, 2, 4) for size in (12, 24, 41, 72)]
# rough Es/N0 (dB) at 1% BLER, only to place the first grid
GUESS_DB = {0: 4.0, 2: -3.0, 4: -9.0}
SMALL_GUESS_DB = {(0, 12): -0.5, (0, 24): 1.2, (0, 41): 3.3, (0, 72): 7.0,
                  (2, 12): -7.0, (2, 24): -5.9, (2, 41): -4.25, (2, 72): -2.3,
                  (4, 12): -12.7, (4, 24): -11.7, (4, 41): -10.4, (4, 72): -8.4}
RNTI = 0x4A5B
TARGET_BLER = 0.01
MAX_WIDENINGS = 4


def run_chunk(task):
    """Block errors per decoder, and the frames that adaptive decoding escalated and that early
    rejection rejected. thresholds holds ESC_THRESHOLD and REJECT_THRESHOLD by class."""
    al_log2, size, snr_db, chunk, trials, rms, names, thresholds = task
    rng = named_rng("accuracy", al_log2, size, f"{snr_db:.2f}", chunk)
    code = build_code(size, al_log2)
    c = osd_class(al_log2, size)
    errors = dict.fromkeys(names, 0)
    counts = dict.fromkeys(("escalated", "rejected", "escalations rejected"), 0)
    for _ in range(trials):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        received = transmit(encode_dci(payload, RNTI, al_log2), snr_db, rng)
        records = {}
        rejected = False
        for name in names:
            if name in (ADAPTIVE, ADAPTIVE_REJECT):
                continue
            if name == REJECT:
                soft = quantize(received, snr_db, rms)
                result = decode(code, recover_fixed(code, soft), [RNTI], 1,
                                reject=(thresholds["reject"][reject_class(al_log2, size)],
                                        soft_sum(soft)))
                rejected = result.rejected
                counts["rejected"] += int(rejected)
                records[name] = select_member(result, 1, [RNTI], size)
                continue
            if MODES[name] in QUANTIZED:
                llr = recover_fixed(code, quantize(received, snr_db, rms))
            else:
                llr = recover_float(code, channel_llr(received, snr_db))
            records[name] = select_member(decode(code, llr, [RNTI], 1, mode=MODES[name]), 1, [RNTI],
                                          size)

        # two paths first, eight for a dead list within the class's threshold
        if ADAPTIVE in names:
            llr = recover_fixed(code, quantize(received, snr_db, rms))
            result = decode(code, llr, [RNTI], 1, list_size=2)
            record = select_member(result, 1, [RNTI], size)
            escalated = escalates(result, thresholds["esc"][c])
            counts["escalated"] += int(escalated)
            records[ADAPTIVE] = records["fixed"] if escalated else record
            if ADAPTIVE_REJECT in names:
                records[ADAPTIVE_REJECT] = records[REJECT] if escalated else record
                counts["escalations rejected"] += int(escalated and rejected)

        for name, record in records.items():
            if record.outcome != PASS or not np.array_equal(record.payload, payload):
                errors[name] += 1
    return (al_log2, size, snr_db), trials, errors, counts


SWEEP_POINTS = [(0, 40, 3.0), (2, 40, -4.5), (4, 40, -10.0)]
SWEEP_RMS = [3.0, 4.0, 5.0, 6.0, 8.0, 11.0]


def run_sweep_chunk(task):
    """Errors of the bit-exact decoder and of min-sum without saturation on the same soft values."""
    al_log2, size, snr_db, rms, chunk, trials = task
    rng = named_rng("sweep", al_log2, size, f"{snr_db:.2f}", chunk)
    code = build_code(size, al_log2)
    errors = [0, 0]
    for _ in range(trials):
        payload = rng.integers(0, 2, size).astype(np.uint8)
        soft = quantize(transmit(encode_dci(payload, RNTI, al_log2), snr_db, rng), snr_db, rms)
        for slot, (llr, mode) in enumerate(((recover_fixed(code, soft), FIXED),
                                            (recover_float(code, soft.astype(np.float64)), MIN_SUM))):
            record = select_member(decode(code, llr, [RNTI], 1, mode=mode), 1, [RNTI], size)
            if record.outcome != PASS or not np.array_equal(record.payload, payload):
                errors[slot] += 1
    return (al_log2, size, snr_db, rms), trials, errors


def rms_sweep(pool, trials):
    chunks = 8
    tasks = [(a, s, snr, rms, c, trials // chunks) for a, s, snr in SWEEP_POINTS for rms in SWEEP_RMS
             for c in range(chunks)]
    totals = {}
    for key, count, errors in pool.imap_unordered(run_sweep_chunk, tasks):
        entry = totals.setdefault(key, [0, 0, 0])
        entry[0] += count
        entry[1] += errors[0]
        entry[2] += errors[1]
    lines = [".. list-table:: Block errors against the quantizer RMS (same soft values in both decoders)",
             "   :header-rows: 1", "", "   * - AL, A, Es/N0"]
    lines += [f"     - RMS {rms:g}" for rms in SWEEP_RMS]
    for a, s, snr in SWEEP_POINTS:
        lines.append(f"   * - {1 << a}, {s}, {snr:g} dB")
        for rms in SWEEP_RMS:
            count, fixed, minsum = totals[(a, s, snr, rms)]
            lines.append(f"     - {fixed} / {minsum}")
    lines += ["", f"Each cell gives bit-exact / min-sum errors in {trials} trials.", ""]
    return lines


def measure(pool, points, rms, min_errors, max_trials, chunk_trials, names, thresholds):
    """Trials at every point until each mode has min_errors errors or max_trials are spent."""
    totals = {p: [0, dict.fromkeys(names, 0), 0, {}] for p in points}
    while True:
        tasks = []
        for point, (trials, errors, chunks, _) in totals.items():
            if trials >= max_trials or min(errors.values()) >= min_errors:
                continue
            # far below the target in every mode
            if trials >= 4000 and max(errors.values()) * 8 <= trials * TARGET_BLER:
                continue
            tasks.append((*point, chunks, chunk_trials, rms, names, thresholds))
            totals[point][2] += 1
        if not tasks:
            return totals
        for point, trials, errors, counts in pool.imap_unordered(run_chunk, tasks):
            totals[point][0] += trials
            for name, count in counts.items():
                totals[point][3][name] = totals[point][3].get(name, 0) + count
            for name in names:
                totals[point][1][name] += errors[name]


def widen(grids, totals, step, names=tuple(MODES)):
    """Extend by three points each grid that misses the target in any mode; True if one grew."""
    grown = False
    for (al_log2, size), grid in grids.items():
        for name in names:
            blers = [totals[(al_log2, size, snr)][1][name] / totals[(al_log2, size, snr)][0] for snr in grid]
            if blers[0] < TARGET_BLER:
                grid[:0] = [round(grid[0] - (i + 1) * step, 2) for i in range(3)][::-1]
            elif blers[-1] >= TARGET_BLER:
                grid.extend([round(grid[-1] + (i + 1) * step, 2) for i in range(3)])
            else:
                continue
            grown = True
            break
    return grown


def measure_grids(grids, measure_points, step, names=tuple(MODES)):
    """Totals of every grid point, after at most MAX_WIDENINGS widenings, each one measured."""
    totals = {}
    for widening in range(MAX_WIDENINGS + 1):
        points = [(a, s, snr) for (a, s), grid in grids.items() for snr in grid if (a, s, snr) not in totals]
        if points:
            totals.update(measure_points(points))
        missing = [point for point in points if point not in totals]
        if missing:
            text = ", ".join(f"AL{1 << a} A={s} {snr:.2f} dB" for a, s, snr in missing)
            raise RuntimeError(f"grid points never measured: {text}")
        if widening == MAX_WIDENINGS or not widen(grids, totals, step, names):
            break
    return totals


def crossing(snrs, blers):
    """Es/N0 where log BLER crosses the target, by linear interpolation."""
    pairs = [(s, b) for s, b in zip(snrs, blers)]
    for (s0, b0), (s1, b1) in zip(pairs, pairs[1:]):
        if b0 >= TARGET_BLER > b1:
            if b1 == 0:
                return s1
            x0, x1 = np.log10(b0), np.log10(b1)
            return s0 + (np.log10(TARGET_BLER) - x0) * (s1 - s0) / (x1 - x0)
    return None


def pbch_accuracy(args):
    start = time.time()
    with multiprocessing.Pool(args.processes) as pool:
        lines, failed = accuracy_report(pool, args)
    lines.append(f"{time.time() - start:.0f} s on {args.processes} processes.")
    text = "\n".join(lines) + "\n"
    out = "build/model/accuracy_pbch.rst" if args.out == "build/model/accuracy.rst" else args.out
    os.makedirs(os.path.dirname(os.path.abspath(out)), exist_ok=True)
    with open(out, "w") as handle:
        handle.write(text)
    print(text)
    if failed:
        sys.exit(f"PBCH decoders over 0.2 dB from float list-8: {', '.join(failed)}")


def main():
    parser = argparse.ArgumentParser(description="BLER of the bit-exact and float decoders over AWGN.")
    parser.add_argument("--out", default="build/model/accuracy.rst")
    parser.add_argument("--rms", type=float, default=SOFT_RMS, help="soft-value RMS of the quantizer")
    parser.add_argument("--min-errors", type=int, default=100)
    parser.add_argument("--max-trials", type=int, default=20000)
    parser.add_argument("--step", type=float, default=0.25)
    parser.add_argument("--processes", type=int, default=PROCESSES,
                        help="worker processes, four by default because the machine is shared")
    parser.add_argument("--quick", action="store_true", help="fewer trials, for a first look")
    parser.add_argument("--sweep-trials", type=int, default=4000, help="trials per cell of the RMS sweep")
    parser.add_argument("--sweep-only", action="store_true")
    parser.add_argument("--adaptive", type=int, nargs="*", metavar="T",
                        help="decode in adaptive mode beside the float and bit-exact decoders only, "
                             "without the RMS sweep, at ESC_THRESHOLD of classes 0 to 9 (the reset "
                             "values when none are given)")
    parser.add_argument("--early-reject", type=lambda text: int(text, 0), nargs="*", metavar="T",
                        help="decode with early rejection beside the float and bit-exact decoders "
<<<<<<< HEAD
                             "only, also at 12, 24, 41 and 72 bits and without the RMS sweep, at "
                             "REJECT_THRESHOLD of classes 0 to 19 as register values, BASE | SLOPE "
                             "<< 16 (the model's reset values when none are given). With "
                             "--adaptive, also in adaptive mode with and without rejection")
=======
                             "only, also at 12 and 41 bits and without the RMS sweep, at "
                             "REJECT_THRESHOLD of classes 0 to 9 (the model's reset values when "
                             "none are given). With --adaptive, also in adaptive mode with and "
                             "without rejection")
    parser.add_argument("--pbch", action="store_true",
                        help="PBCH blocks only, bit-exact with and without adaptive and "
                             "early_reject against float list-8 with the zero preset")
>>>>>>> pbchm
    args = parser.parse_args()
    if args.pbch:
        return pbch_accuracy(args)
    if args.adaptive is not None:
        args.adaptive = list(args.adaptive or ESC_THRESHOLD_RESET)
        if len(args.adaptive) != len(ESC_THRESHOLD_RESET):
            parser.error(f"--adaptive takes {len(ESC_THRESHOLD_RESET)} thresholds")
    if args.early_reject is not None:
        args.early_reject = chosen_thresholds(args.early_reject, parser)
    if args.quick:
        args.min_errors, args.max_trials, args.step = 30, 6000, 0.5
    cases = CASES
    if args.early_reject:
        names = ("fixed", "float", REJECT) + ((ADAPTIVE, ADAPTIVE_REJECT) if args.adaptive else ())
        cases = CASES + SMALL_CASES
    elif args.adaptive:
        names = ADAPTIVE_NAMES
    else:
        names = tuple(MODES)
    thresholds = {"esc": args.adaptive, "reject": args.early_reject}
    if args.adaptive or args.early_reject:
        args.sweep_trials = 0
        if args.out == parser.get_default("out"):
            args.out = ("build/model/accuracy" + ("_adaptive" if args.adaptive else "")
                        + ("_reject" if args.early_reject else "") + ".rst")

    start = time.time()
    for al_log2, size in cases:
        run_chunk((al_log2, size, 0.0, 0, 1, args.rms, names, thresholds))

    with multiprocessing.Pool(args.processes) as pool:
        sweep = rms_sweep(pool, args.sweep_trials) if args.sweep_trials else []
        if args.sweep_only:
            print("\n".join(sweep))
            return

        # coarse pass on the float decoder to place the grid
        coarse = {}
        for al_log2, size in cases:
            guess = SMALL_GUESS_DB.get((al_log2, size), GUESS_DB[al_log2])
            coarse[(al_log2, size)] = [guess + d for d in np.arange(-3.0, 3.01, 1.0)]
        points = [(a, s, snr) for (a, s), grid in coarse.items() for snr in grid]
        rough = measure(pool, points, args.rms, 20, 1000, 250, names, thresholds)
        grids = {}
        for (al_log2, size), grid in coarse.items():
            blers = [rough[(al_log2, size, snr)][1]["float"] / rough[(al_log2, size, snr)][0] for snr in grid]
            centre = crossing(grid, blers)
            centre = grid[-1] if centre is None else centre
            low = np.floor(centre / args.step) * args.step - 4 * args.step
            grids[(al_log2, size)] = [round(low + i * args.step, 2) for i in range(10)]

        totals = measure_grids(
            grids, lambda points: measure(pool, points, args.rms, args.min_errors, args.max_trials, 500,
                                          names, thresholds),
            args.step, names)

    rows = []
    detail = []
    for (al_log2, size), grid in grids.items():
        found = {}
        for name in names:
            blers = [totals[(al_log2, size, snr)][1][name] / totals[(al_log2, size, snr)][0] for snr in grid]
            found[name] = crossing(grid, blers)
            detail.append((al_log2, size, name, grid, blers, [totals[(al_log2, size, snr)][0] for snr in grid]))
        rows.append((al_log2, size, found))

    def fmt(value):
        return "n/a" if value is None else f"{value:.2f}"

    def gap(found, name):
        return None if None in (found[name], found["float"]) else found[name] - found["float"]

    if args.early_reject:
        lines = [".. list-table:: Es/N0 (dB) at 1% BLER with early rejection, AWGN, QPSK",
                 "   :header-rows: 1", "",
                 "   * - AL", "     - A", "     - (BASE, SLOPE)", "     - float, list 8",
                 "     - bit-exact, list 8", "     - rejection", "     - loss, list 8 (dB)",
                 "     - loss, rejection (dB)"]
        if args.adaptive:
            lines += ["     - ESC_THRESHOLD", "     - adaptive", "     - adaptive, rejection",
                      "     - loss, adaptive (dB)", "     - loss, adaptive, rejection (dB)"]
        for al_log2, size, found in rows:
            c = osd_class(al_log2, size)
            value = args.early_reject[reject_class(al_log2, size)]
            lines += [f"   * - {1 << al_log2}", f"     - {size}",
                      f"     - ({value & 0xFFFF}, {value >> 16})",
                      f"     - {fmt(found['float'])}", f"     - {fmt(found['fixed'])}",
                      f"     - {fmt(found[REJECT])}", f"     - {fmt(gap(found, 'fixed'))}",
                      f"     - {fmt(gap(found, REJECT))}"]
            if args.adaptive:
                lines += [f"     - {args.adaptive[c]}", f"     - {fmt(found[ADAPTIVE])}",
                          f"     - {fmt(found[ADAPTIVE_REJECT])}",
                          f"     - {fmt(gap(found, ADAPTIVE))}",
                          f"     - {fmt(gap(found, ADAPTIVE_REJECT))}"]
        rows = []
    elif args.adaptive:
        lines = [".. list-table:: Es/N0 (dB) at 1% BLER, adaptive decoding, AWGN, QPSK",
                 "   :header-rows: 1", "",
                 "   * - AL", "     - A", "     - ESC_THRESHOLD", "     - float, list 8",
                 "     - bit-exact, list 8", "     - adaptive", "     - loss, list 8 (dB)",
                 "     - loss, adaptive (dB)"]
        for al_log2, size, found in rows:
            lines += [f"   * - {1 << al_log2}", f"     - {size}",
                      f"     - {args.adaptive[osd_class(al_log2, size)]}",
                      f"     - {fmt(found['float'])}", f"     - {fmt(found['fixed'])}",
                      f"     - {fmt(found[ADAPTIVE])}", f"     - {fmt(gap(found, 'fixed'))}",
                      f"     - {fmt(gap(found, ADAPTIVE))}"]
        rows = []
    else:
        lines = [".. list-table:: Es/N0 (dB) at 1% BLER, list 8, AWGN, QPSK",
                 "   :header-rows: 1", "",
                 "   * - AL", "     - A", "     - float", "     - min-sum float", "     - bit-level",
                 "     - bit-exact", "     - node loss (dB)", "     - loss (dB)"]
    for al_log2, size, found in rows:
        loss = None if None in (found["fixed"], found["float"]) else found["fixed"] - found["float"]
        node_loss = None if None in (found["fixed"], found["bitlevel"]) else \
            found["fixed"] - found["bitlevel"]
        lines += [f"   * - {1 << al_log2}", f"     - {size}", f"     - {fmt(found['float'])}",
                  f"     - {fmt(found['minsum'])}", f"     - {fmt(found['bitlevel'])}",
                  f"     - {fmt(found['fixed'])}", f"     - {fmt(node_loss)}", f"     - {fmt(loss)}"]
    lines.append("")
    lines.append(f"Quantizer RMS {args.rms}, at least {args.min_errors} errors or {args.max_trials} trials "
                 f"per point, {time.time() - start:.0f} s on {args.processes} processes.")
    lines.append("Seeds: named_rng('accuracy', al_log2, A, Es/N0 to two decimals, chunk) for the grid, "
                 "and named_rng('sweep', al_log2, A, Es/N0, chunk) for the RMS sweep, chunks from 0.")
    lines.append(f"Trials: {sum(entry[0] for entry in totals.values())} on the grid, "
                 f"{args.sweep_trials} per sweep cell; per point below as Es/N0:BLER/trials.")
    lines.append("")
    lines += sweep
    for al_log2, size, name, grid, blers, trials in detail:
        points = ", ".join(f"{snr:.2f}:{b:.4f}/{n}" for snr, b, n in zip(grid, blers, trials))
        lines.append(f"AL{1 << al_log2} A={size} {name}: {points}")
    counted = [name for name, on in (("escalated", args.adaptive), ("rejected", args.early_reject),
                                     ("escalations rejected", args.adaptive and args.early_reject))
               if on]
    for name in counted:
        for (al_log2, size), grid in grids.items():
            fractions = [totals[(al_log2, size, snr)][3].get(name, 0) / totals[(al_log2, size, snr)][0]
                         for snr in grid]
            points = ", ".join(f"{snr:.2f}:{f:.4f}" for snr, f in zip(grid, fractions))
            lines.append(f"AL{1 << al_log2} A={size} {name} fraction: {points}")
    text = "\n".join(lines) + "\n"
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write(text)
    print(text)


if __name__ == "__main__":
    main()
