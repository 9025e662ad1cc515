from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from . import tables
from .crc import CRC_BITS, crc_word

N_MIN_LOG2 = 5
N_MAX_LOG2 = 9
CCE_VALUES = 108
MAX_DCI_SIZE = 140

FROZEN = 0
PAYLOAD = 1
CRC = 2

REPETITION = "repetition"
PUNCTURING = "puncturing"
SHORTENING = "shortening"


def ceil_log2(value):
    return (int(value) - 1).bit_length()


def padded_size(dci_size):
    return max(dci_size, 12)


def info_size(dci_size):
    return padded_size(dci_size) + CRC_BITS


def rate_matched_size(al_log2):
    return CCE_VALUES << al_log2


def mother_code_log2(k_size, e_size):
    top = ceil_log2(e_size)
    if 8 * e_size <= 9 * (1 << (top - 1)) and 16 * k_size < 9 * e_size:
        n1 = top - 1
    else:
        n1 = top
    n2 = ceil_log2(8 * k_size)
    return max(min(n1, n2, N_MAX_LOG2), N_MIN_LOG2)


def rate_matching_mode(k_size, e_size, n_size):
    if e_size >= n_size:
        return REPETITION
    if 16 * k_size <= 7 * e_size:
        return PUNCTURING
    return SHORTENING


def ceil_div(numerator, denominator):
    return -(-numerator // denominator)


def prefrozen_set(n_size, e_size, mode):
    pattern = tables.subblock_pattern(n_size)
    frozen = set()
    if mode == PUNCTURING:
        frozen.update(int(j) for j in pattern[: n_size - e_size])
        if 4 * e_size >= 3 * n_size:
            count = ceil_div(3 * n_size - 2 * e_size, 4)
        else:
            count = ceil_div(9 * n_size - 4 * e_size, 16)
        frozen.update(range(count))
    elif mode == SHORTENING:
        frozen.update(int(j) for j in pattern[e_size:])
    return frozen


@dataclass(frozen=True)
class Code:
    dci_size: int
    al_log2: int
    a_padded: int
    k_size: int
    e_size: int
    n_log2: int
    n_size: int
    mode: str
    prefrozen: frozenset
    info_positions: np.ndarray     # ascending
    kind: np.ndarray               # per position: FROZEN, PAYLOAD or CRC
    index: np.ndarray              # payload bit k or CRC bit t
    payload_rows: np.ndarray       # r_k for k < A
    crc_offset: int
    subblock: np.ndarray           # J(k)


@lru_cache(maxsize=None)
def build_code(dci_size, al_log2):
    a_padded = padded_size(dci_size)
    k_size = a_padded + CRC_BITS
    e_size = rate_matched_size(al_log2)
    if k_size > e_size:
        raise ValueError(f"K={k_size} over E={e_size}")
    n_log2 = mother_code_log2(k_size, e_size)
    n_size = 1 << n_log2
    mode = rate_matching_mode(k_size, e_size, n_size)
    prefrozen = prefrozen_set(n_size, e_size, mode)

    # information set
    order = tables.reliability_sequence(n_size)
    candidates = [int(q) for q in order if int(q) not in prefrozen]
    info_positions = np.array(sorted(candidates[-k_size:]), dtype=np.int64)

    # position map
    kind = np.zeros(n_size, dtype=np.int8)
    index = np.zeros(n_size, dtype=np.int16)
    pattern = tables.interleaver_pattern(k_size)
    for j, position in enumerate(info_positions):
        source = int(pattern[j])
        if source < dci_size:
            kind[position] = PAYLOAD
            index[position] = source
        elif source >= a_padded:
            kind[position] = CRC
            index[position] = source - a_padded

    # affine CRC
    rows = np.zeros(dci_size, dtype=np.int64)
    for k in range(dci_size):
        unit = [0] * a_padded
        unit[k] = 1
        rows[k] = crc_word(unit)
    offset = crc_word([0] * a_padded, preset_ones=True)

    return Code(dci_size, al_log2, a_padded, k_size, e_size, n_log2, n_size,
                mode, frozenset(prefrozen), info_positions, kind, index, rows,
                offset, tables.subblock_pattern(n_size))
