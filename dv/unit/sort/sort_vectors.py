#!/usr/bin/env python3

import argparse
import pathlib

import numpy as np

MAG_MAX = 127

# (name, N, fill): fill picks the magnitudes.
CASES = [
    ("random N=512", 512, "random"),
    ("random N=32", 32, "random"),
    ("all equal N=512", 512, "equal"),
    ("all zero N=512", 512, "zero"),
    ("all highest N=512", 512, "highest"),
    ("ties N=64", 64, "ties"),
    ("ties N=512", 512, "ties"),
    ("ascending N=128", 128, "ascending"),
    ("descending N=256", 256, "descending"),
    ("random N=256", 256, "random"),
    ("random N=128", 128, "random"),
    ("ties N=32", 32, "ties"),
]

RANDOM_CASES = 6


def magnitudes(size, fill, rng):
    if fill == "random":
        return [int(value) for value in rng.integers(0, MAG_MAX + 1, size)]
    if fill == "equal":
        return [int(rng.integers(1, MAG_MAX))] * size
    if fill == "zero":
        return [0] * size
    if fill == "highest":
        return [MAG_MAX] * size
    if fill == "ties":
        levels = rng.choice(MAG_MAX + 1, 3, replace=False)
        return [int(value) for value in rng.choice(levels, size)]
    if fill == "ascending":
        return [position % (MAG_MAX + 1) for position in range(size)]
    if fill == "descending":
        return [MAG_MAX - position % (MAG_MAX + 1) for position in range(size)]
    raise ValueError(fill)


# Python's sort is stable, so sorting on the negated magnitude keeps equal ones in position order.
def rank_order(values):
    return sorted(range(len(values)), key=lambda position: -values[position])


def main():
    parser = argparse.ArgumentParser(description="Write the vectors of tb_sort.")
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()

    rng = np.random.default_rng(arguments.seed)
    cases = list(CASES)
    for number in range(RANDOM_CASES):
        size = 1 << int(rng.integers(5, 10))
        cases.append((f"random {number} N={size}", size, "random"))

    lines = [str(len(cases))]
    for name, size, fill in cases:
        values = magnitudes(size, fill, rng)
        order = rank_order(values)
        if sorted(order) != list(range(size)):
            raise SystemExit(f"{name}: rank order is not a permutation")
        lines.append(f"{size.bit_length() - 1} {name.replace(' ', '_')}")
        lines.append(" ".join(str(value) for value in values))
        lines.append(" ".join(str(position) for position in order))

    arguments.folder.mkdir(parents=True, exist_ok=True)
    (arguments.folder / "sort.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
