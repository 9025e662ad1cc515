#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from rwb_model.channel import SOFT_RMS  # noqa: E402
from rwb_model.pbch import PBCH_FLOOR_RESET  # noqa: E402
from pbch_trials import FIXED, GUESS_TEN_DB, find_point, sum_chunk  # noqa: E402

TARGET_BLER = 0.10
UNDER_FLOOR = 1.0e-4
CHUNK = 10000


def main():
    parser = argparse.ArgumentParser(
        description="PBCH_FLOOR: the largest floor under which at most one block in 10,000 at "
                    "eight-path decoding's 10% BLER falls, at the nominal soft-value scale.")
    parser.add_argument("--out", default="build/model/pbch_floor.rst")
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--blocks", type=int, default=200000, help="blocks whose S is measured")
    parser.add_argument("--min-errors", type=int, default=100)
    parser.add_argument("--max-trials", type=int, default=4000)
    parser.add_argument("--step", type=float, default=0.25)
    args = parser.parse_args()
    start = time.time()

    # 10% point of bit-exact eight-path decoding, with no floor
    with multiprocessing.Pool(args.processes) as pool:
        found, totals = find_point(pool, (FIXED,), TARGET_BLER, GUESS_TEN_DB, args.step,
                                   args.min_errors, args.max_trials, 500)
        point = found[FIXED]
        if point is None:
            raise RuntimeError("the 10% BLER point was not bracketed")
        point = round(point, 2)
        chunks = -(-args.blocks // CHUNK)
        parts = dict(pool.imap_unordered(sum_chunk, [(point, c, CHUNK, SOFT_RMS) for c in range(chunks)]))
    sums = np.sort(np.concatenate([parts[c] for c in range(chunks)]))
    allowed = int(len(sums) * UNDER_FLOOR)
    floor = int(sums[allowed])
    under_reset = int(np.sum(sums < PBCH_FLOOR_RESET))

    lines = [".. list-table:: PBCH floor at eight-path decoding's 10% BLER, AWGN, QPSK",
             "   :header-rows: 1", "",
             "   * - 10% point (dB)", "     - blocks", "     - S mean", "     - S std",
             "     - S smallest", "     - recommended PBCH_FLOOR",
             f"   * - {point:.2f}", f"     - {len(sums)}", f"     - {sums.mean():.0f}",
             f"     - {sums.std():.0f}", f"     - {sums[0]}", f"     - {floor}", ""]
    lines.append(f"Quantizer RMS {SOFT_RMS}. The floor is the largest value under which at most "
                 f"{allowed} of the {len(sums)} blocks fall. {under_reset} blocks fall under the "
                 f"model's PBCH_FLOOR of {PBCH_FLOOR_RESET}.")
    for scale in (0.95, 0.9, 0.8, 0.5):
        lines.append(f"At {scale:g} of the nominal scale, about {np.mean(sums * scale < floor):.4f} of "
                     f"the blocks would fall under {floor}.")
    lines.append("Seeds: named_rng('pbch', 'bler', Es/N0, chunk) for the search and "
                 "named_rng('pbch', 'sums', Es/N0, chunk) for S, chunks from 0.")
    curve = ", ".join(f"{snr:.2f}:{entry[1][FIXED] / entry[0]:.4f}/{entry[0]}"
                      for snr, entry in sorted(totals.items()))
    lines.append(f"Eight-path BLER as Es/N0:BLER/trials: {curve}")
    lines.append(f"{time.time() - start:.0f} s on {args.processes} processes.")
    text = "\n".join(lines) + "\n"
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write(text)
    print(text)


if __name__ == "__main__":
    main()
