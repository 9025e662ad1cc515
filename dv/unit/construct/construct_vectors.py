#!/usr/bin/env python3

import argparse
import importlib
import math
import os
import pathlib
import sys

import numpy as np
import py3gpp
from py3gpp import helper

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from rwb_model.construct import FROZEN, build_code  # noqa: E402
from rwb_model.nodes import node_program_for  # noqa: E402
from rwb_model.rate_recovery import soft_sum  # noqa: E402
from rwb_model.rejection import frozen_counts  # noqa: E402

VALUES_PER_CCE = 108
CRC_BITS = 24
LLR_MAX = 127
LANES = 16
SOFT_BITS = 6
MODES = {"repetition": 0, "puncture": 1, "shorten": 2}
OSD_MAX_A = 56
OSD_CRC_ROWS = 16

# Every level, both sides of each puncturing/shortening switch, the smallest padded DCI, K = E
# at AL1, and the longest DCI at every level that takes it.
CONSTRUCT_CASES = [
    (1, 0), (11, 0), (12, 0), (23, 0), (24, 0), (57, 0), (84, 0),
    (1, 1), (40, 1), (70, 1), (71, 1), (140, 1),
    (12, 2), (41, 2), (140, 2),
    (1, 3), (60, 3), (140, 3),
    (40, 4), (140, 4),
]

# (DCI size, level, fill): fill picks random values or a constant.
RECOVER_CASES = [
    (23, 0, "random"), (24, 0, "random"), (84, 0, "random"), (12, 0, "zero"),
    (70, 1, "random"), (71, 1, "random"), (140, 1, "random"),
    (40, 2, "random"), (140, 2, "random"),
    (60, 3, "random"), (140, 3, "random"),
    (40, 4, "random"), (140, 4, "random"), (57, 4, "lowest"), (57, 4, "highest"),
]

RANDOM_CASES = 8

# PBCH's pair, built with the CRC preset of zeros
ZERO_PRESET_CASES = [(32, 3)]

rate_match_module = importlib.import_module("py3gpp.nrRateMatchPolar")


# PARAMETERS

def code_parameters(dci_size, al_log2):
    a_padded = max(dci_size, 12)
    k_size = a_padded + CRC_BITS
    e_size = VALUES_PER_CCE << al_log2
    e_log2 = math.ceil(math.log2(e_size))
    if 8 * e_size <= 9 * 2 ** (e_log2 - 1) and 16 * k_size < 9 * e_size:
        n1 = e_log2 - 1
    else:
        n1 = e_log2
    n2 = math.ceil(math.log2(8 * k_size))
    n_log2 = max(min(n1, n2, 9), 5)
    n_size = 1 << n_log2
    if e_size >= n_size:
        mode = "repetition"
    elif 16 * k_size <= 7 * e_size:
        mode = "puncture"
    else:
        mode = "shorten"
    return a_padded, k_size, e_size, n_log2, mode


def subblock_order(n_size):
    """J(k) for k = 0 .. N-1, from py3gpp's sub-block interleaver."""
    return [int(value) for value in rate_match_module.subblock_interleaving(np.arange(n_size))]


# CONSTRUCTION

def pre_frozen(n_size, e_size, mode):
    order = subblock_order(n_size)
    if mode == "puncture":
        frozen = set(order[:n_size - e_size])
        if 4 * e_size >= 3 * n_size:
            low = math.ceil(3 * n_size / 4 - e_size / 2)
        else:
            low = math.ceil(9 * n_size / 16 - e_size / 4)
        return frozen | set(range(low))
    if mode == "shorten":
        return set(order[e_size:])
    return set()


def information_set(k_size, n_size, frozen):
    reliability = [int(value) for value in helper.frozen_pos_table]
    ranked = [position for position in reversed(reliability)
              if position < n_size and position not in frozen]
    return sorted(ranked[:k_size])


def crc_bits(bits):
    block = py3gpp.nrCRCEncode(np.array(bits, int), "24C")
    return [int(value) for value in block[-CRC_BITS:, 0]]


def as_word(bits):
    return sum(bit << index for index, bit in enumerate(bits))


def polar_transform(u):
    codeword = np.array(u, int)
    span = 1
    while span < len(codeword):
        for start in range(0, len(codeword), 2 * span):
            codeword[start:start + span] ^= codeword[start + span:start + 2 * span]
        span *= 2
    return codeword


def construct(dci_size, al_log2, rng, zero_preset=False):
    a_padded, k_size, e_size, n_log2, mode = code_parameters(dci_size, al_log2)
    n_size = 1 << n_log2
    positions = information_set(k_size, n_size, pre_frozen(n_size, e_size, mode))
    if len(positions) != k_size:
        raise SystemExit(f"A={dci_size} AL={1 << al_log2}: only {len(positions)} positions")
    interleaver = [int(value) for value in helper.polar_precode_interleave(k_size)]

    entry_map = [(0, 0)] * n_size
    for order, position in enumerate(positions):
        source = interleaver[order]
        if source >= a_padded:
            entry_map[position] = (2, source - a_padded)
        elif source < dci_size:
            entry_map[position] = (1, source)
    rows = [as_word(crc_bits([1 if bit == k else 0 for bit in range(a_padded)]))
            for k in range(a_padded)]
    preset = [0 if zero_preset else 1] * CRC_BITS
    offset = as_word(crc_bits(preset + [0] * a_padded))

    # The CRC must be affine in the payload with these rows and offset.
    payload = [int(bit) for bit in rng.integers(0, 2, dci_size)] + [0] * (a_padded - dci_size)
    expected = as_word(crc_bits(preset + payload))
    combined = offset
    for k, bit in enumerate(payload):
        if bit:
            combined ^= rows[k]
    if combined != expected:
        raise SystemExit(f"A={dci_size}: CRC rows and offset do not add up")

    # py3gpp knows no pre-frozen positions, so only repetition can be encoded through it.
    if mode == "repetition":
        message = np.array(payload + crc_bits(preset + payload))
        u = np.zeros(n_size, int)
        for position, (kind, index) in enumerate(entry_map):
            if kind == 1:
                u[position] = message[index]
            elif kind == 2:
                u[position] = message[a_padded + index]
        theirs = py3gpp.nrPolarEncode(message, e_size, nmax=n_log2, iil=True)
        if not np.array_equal(polar_transform(u), theirs):
            raise SystemExit(f"A={dci_size} AL={1 << al_log2}: map differs from py3gpp's encoder")

    params = (a_padded, k_size, e_size, n_log2, MODES[mode], offset)
    return params, entry_map, rows


# RATE RECOVERY

def saturate(value):
    return max(-LLR_MAX, min(LLR_MAX, value))


def recover(values, n_size, mode):
    e_size = len(values)
    rate_matched = [0] * n_size
    if mode == "repetition":
        for index, value in enumerate(values):
            rate_matched[index % n_size] = saturate(rate_matched[index % n_size] + value)
    elif mode == "puncture":
        rate_matched[n_size - e_size:] = values
    else:
        rate_matched[:e_size] = values
        rate_matched[e_size:] = [LLR_MAX] * (n_size - e_size)
    order = subblock_order(n_size)
    channel = [0] * n_size
    for k, value in enumerate(rate_matched):
        channel[order[k]] = value

    if mode == "repetition":
        # At most four values meet on one position, so saturating once at the end is the same.
        theirs = py3gpp.nrRateRecoverPolar(np.array(values, float), 0, n_size,
                                           discardRepetition=False)
        if [saturate(int(value)) for value in theirs] != channel:
            raise SystemExit("repetition differs from py3gpp's rate recovery")
        coded = np.arange(n_size) % 2
        matched = py3gpp.nrRateMatchPolar(coded, 0, e_size)
        if list(matched) != [coded[order[index % n_size]] for index in range(e_size)]:
            raise SystemExit("repetition order differs from py3gpp's rate matcher")
    return channel


def soft_values(count, fill, rng):
    if fill == "zero":
        return [0] * count
    if fill == "lowest":
        return [-(1 << (SOFT_BITS - 1))] * count
    if fill == "highest":
        return [(1 << (SOFT_BITS - 1)) - 1] * count
    return [int(value) for value in rng.integers(-32, 32, count)]


def pack(values, bits):
    word = 0
    for lane, value in enumerate(values):
        word |= (value & ((1 << bits) - 1)) << (lane * bits)
    return word


# OUTPUT

def random_pairs(rng):
    pairs = []
    while len(pairs) < RANDOM_CASES:
        dci_size = int(rng.integers(1, 141))
        al_log2 = int(rng.integers(0, 5))
        if max(dci_size, 12) + CRC_BITS <= VALUES_PER_CCE << al_log2:
            pairs.append((dci_size, al_log2))
    return pairs


# The node program and the OSD table come from the reference model, the rest from py3gpp above.
def osd_table(dci_size, al_log2):
    code = build_code(dci_size, al_log2)
    entries = [(int(position), int(code.kind[position]),
                int(code.index[position]) if code.kind[position] != FROZEN else 0)
               for position in code.info_positions]
    crc_rows = []
    for t in range(OSD_CRC_ROWS):
        crc_rows.append(sum(((int(code.payload_rows[k]) >> t) & 1) << k for k in range(dci_size)))
    return entries, crc_rows


def every_pair():
    return [(dci_size, al_log2) for al_log2 in range(5) for dci_size in range(1, 141)
            if max(dci_size, 12) + CRC_BITS <= VALUES_PER_CCE << al_log2]


# Every allowed pair is built after the named cases, because a build is short. The zero preset
# comes after the named cases and again at the end, each time between builds of the ones preset.
def write_construct(path, rng):
    cases = [pair + (0,) for pair in CONSTRUCT_CASES]
    cases += [pair + (1,) for pair in ZERO_PRESET_CASES]
    cases += [pair + (0,) for pair in every_pair()]
    cases += [pair + (1,) for pair in ZERO_PRESET_CASES]
    cases += [pair + (0,) for pair in ZERO_PRESET_CASES]
    lines = [str(len(cases))]
    for dci_size, al_log2, zero_preset in cases:
        params, entry_map, rows = construct(dci_size, al_log2, rng, zero_preset)
        a_padded, k_size, e_size, n_log2, mode, offset = params
        osd_write = int(dci_size <= OSD_MAX_A)
        lines.append(f"{dci_size} {al_log2} {a_padded} {k_size} {e_size} {n_log2} {mode} "
                     f"{offset:06x} {osd_write} {zero_preset}")
        lines += [f"{kind} {index}" for kind, index in entry_map]
        lines += [f"{row:06x}" for row in rows]
        program = node_program_for(dci_size, al_log2)
        counts = frozen_counts(build_code(dci_size, al_log2))
        if len(counts) != len(program):
            raise SystemExit(f"A={dci_size} AL={1 << al_log2}: counts and program differ")
        lines.append(str(len(program)))
        lines += [f"{node.kind} {node.size_log2} {node.first} {count}"
                  for node, count in zip(program, counts)]
        if osd_write:
            entries, crc_rows = osd_table(dci_size, al_log2)
            lines += [f"{position} {kind} {index}" for position, kind, index in entries]
            lines += [f"{row:014x}" for row in crc_rows]
    path.write_text("\n".join(lines) + "\n")


def write_recover(path, rng):
    cases = RECOVER_CASES + [(dci_size, al_log2, "random") for dci_size, al_log2 in random_pairs(rng)]
    lines = [str(len(cases))]
    for number, (dci_size, al_log2, fill) in enumerate(cases):
        _, _, e_size, n_log2, mode = code_parameters(dci_size, al_log2)
        values = soft_values(e_size, fill, rng)
        channel = recover(values, 1 << n_log2, mode)
        beats = [values[start:start + LANES] for start in range(0, e_size, LANES)]
        lines.append(f"{dci_size} {al_log2} {number % 2} {e_size} {n_log2} {MODES[mode]} "
                     f"{len(beats)} {soft_sum(values)}")
        lines += [f"{pack(beat, SOFT_BITS):024x}" for beat in beats]
        lines += [f"{pack(channel[start:start + LANES], 8):032x}"
                  for start in range(0, len(channel), LANES)]
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Write the vectors of tb_construct.")
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()

    arguments.folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(arguments.seed)
    write_construct(arguments.folder / "construct.txt", rng)
    write_recover(arguments.folder / "recover.txt", rng)


if __name__ == "__main__":
    main()
