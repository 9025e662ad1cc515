#!/usr/bin/env python3
"""Writes the PBCH payload stage bench's vectors, with expectations from the reference model."""

import argparse
import functools
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from rwb_model.channel import named_rng  # noqa: E402

PBCH_A = 32
MAX_CELL_ID = 1007
RANDOM_INPUTS = 4000

# Interleaver pattern of TS 38.212 section 7.1.1 (Table 7.1.1-1)
PATTERN = [16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
           9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31]


@functools.lru_cache(maxsize=None)
def gold(cell_id, length):
    """c(n) of TS 38.211 section 5.2.1 with c_init the cell ID."""
    offset = 1600
    x1 = np.zeros(offset + length + 31, dtype=np.uint8)
    x2 = np.zeros(offset + length + 31, dtype=np.uint8)
    x1[0] = 1
    for bit in range(31):
        x2[bit] = (cell_id >> bit) & 1
    for n in range(offset + length):
        x1[n + 31] = x1[n + 3] ^ x1[n]
        x2[n + 31] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n]
    return x1[offset:offset + length] ^ x2[offset:offset + length]


def places():
    """Place of each payload bit among the bits that the interleaver takes in order."""
    order = list(range(1, 7)) + list(range(24, 28)) + [28, 29, 30, 31, 0] + list(range(7, 24))
    return {bit: place for place, bit in enumerate(order)}


PLACES = places()


def spec_payload(word, cell_id, lmax64):
    """The payload stage written out from the decoder notes, as a cross-check of the model."""
    decoded = [(word >> i) & 1 for i in range(PBCH_A)]
    v = 2 * decoded[6] + decoded[24]
    span = 26 if lmax64 else 29
    sequence = gold(cell_id, 4 * 29)
    plain = {0, 6, 24} | ({2, 3, 5} if lmax64 else set())
    descrambled = []
    j = 0
    for i in range(PBCH_A):
        if i in plain:
            descrambled.append(decoded[i])
        else:
            descrambled.append(decoded[i] ^ int(sequence[v * span + j]))
            j += 1
    payload = 0
    for i in range(PBCH_A):
        payload |= descrambled[PATTERN[PLACES[i]]] << i
    return payload


def model_payload(word, cell_id, lmax64):
    from rwb_model.pbch import pbch_payload
    bits = np.array([(word >> i) & 1 for i in range(PBCH_A)], dtype=np.uint8)
    payload = pbch_payload(bits, cell_id, bool(lmax64))
    return sum(int(bit) << i for i, bit in enumerate(payload))


def with_v(word, v):
    word &= ~((1 << 6) | (1 << 24))
    return word | ((v >> 1) << 6) | ((v & 1) << 24)


def inputs(seed):
    """Every cell ID with every v under both L_max flags, then corners and random words."""
    rng = named_rng("pbch-payload", seed)
    items = []
    for cell_id in range(MAX_CELL_ID + 1):
        for v in range(4):
            for lmax64 in (0, 1):
                items.append((with_v(int(rng.integers(0, 1 << PBCH_A)), v), cell_id, lmax64))
    for cell_id in (0, 1, 512, 1006, MAX_CELL_ID):
        for lmax64 in (0, 1):
            items.append((0, cell_id, lmax64))
            items.append(((1 << PBCH_A) - 1, cell_id, lmax64))
            for i in range(PBCH_A):
                items.append((1 << i, cell_id, lmax64))
    for _ in range(RANDOM_INPUTS):
        items.append((int(rng.integers(0, 1 << PBCH_A)), int(rng.integers(0, MAX_CELL_ID + 1)),
                      int(rng.integers(0, 2))))
    return items


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="vector file to write")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)

    # The model gives every expectation. The notes' own reading must agree with it, and a
    # disagreement stops the run, because then one of the two is wrong.
    items = inputs(args.seed)
    disagree = 0
    with open(args.out + ".tmp", "w") as out:
        out.write(f"{len(items)}\n")
        for word, cell_id, lmax64 in items:
            expected = model_payload(word, cell_id, lmax64)
            if expected != spec_payload(word, cell_id, lmax64):
                disagree += 1
                if disagree <= 10:
                    print(f"pbch_vectors: model {expected:08x} and the notes "
                          f"{spec_payload(word, cell_id, lmax64):08x} differ for {word:08x} "
                          f"cell {cell_id} lmax64 {lmax64}", file=sys.stderr)
            out.write(f"{word:08x} {cell_id} {lmax64} {expected:08x}\n")
    if disagree:
        print(f"pbch_vectors: {disagree} inputs differ between the model and the notes",
              file=sys.stderr)
        sys.exit(1)
    os.replace(args.out + ".tmp", args.out)
    print(f"pbch_vectors: {len(items)} inputs")


if __name__ == "__main__":
    main()
