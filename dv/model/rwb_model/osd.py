from dataclasses import dataclass, replace
from functools import lru_cache

import numpy as np
from numba import njit

from .construct import CRC, PAYLOAD, PUNCTURING, REPETITION, build_code
from .crc import rnti_mask_word
from .layout import PASS

OSD_MAX_DCI_SIZE = 56
FREE_BITS = 8
FIXED_CRC_BITS = 16
TRANSFORM_ROWS = 64
THRESHOLD_ONE = 65536
METRIC_LIMIT = 65535

# Reset values of OSD_THRESHOLD and OSD_FLOOR by class, as recommended by the last OSD target run
ACCEPT_CLASSES = 10
CLASS_SPLIT_SIZE = 40
RESET_ACCEPT = (
    (3776, 128),  # AL1, A <= 40
    (1344, 128),  # AL1, A > 40
    (11264, 128),  # AL2
    (8576, 128),
    (18048, 128),  # AL4
    (16128, 128),
    (19136, 128),  # AL8
    (17344, 128),
    (19456, 128),  # AL16
    (17792, 128),
)
DEFAULT_FLOOR = 128

# One threshold for every class, which the OSD scenarios and self-tests written before the class
# table program. It is no reset value.
UNIFORM_THRESHOLD = 1664


def osd_class(al_log2, dci_size):
    return 2 * al_log2 + int(dci_size > CLASS_SPLIT_SIZE)


def uniform_accept(threshold, floor):
    return tuple((threshold, floor) for _ in range(ACCEPT_CLASSES))


@dataclass(frozen=True)
class OsdCode:
    code: object
    message_bits: int
    rows: np.ndarray          # g_i by position, message bits
    crc_rows: np.ndarray      # by position, bit t set for CRC t < 16
    columns: np.ndarray       # G_j
    crc_columns: np.ndarray   # CRC bits t < 16 whose constants make up Q_j
    transmitted: np.ndarray   # T as a boolean per position


def _superset_xor(values):
    """XOR of values[i] over every i with (i & j) == j, for every j."""
    out = np.array(values, dtype=np.uint64)
    step = 1
    while step < out.size:
        view = out.reshape(-1, 2, step)
        view[:, 0, :] ^= view[:, 1, :]
        step *= 2
    return out


def transmitted_positions(code):
    pattern = code.subblock
    mask = np.zeros(code.n_size, dtype=bool)
    if code.mode == REPETITION:
        mask[:] = True
    elif code.mode == PUNCTURING:
        mask[pattern[code.n_size - code.e_size:]] = True
    else:
        mask[pattern[: code.e_size]] = True
    return mask


@lru_cache(maxsize=None)
def build_osd_code(dci_size, al_log2):
    code = build_code(dci_size, al_log2)
    if dci_size > OSD_MAX_DCI_SIZE:
        raise ValueError(f"A={dci_size} is over the OSD limit of {OSD_MAX_DCI_SIZE}")
    message_bits = dci_size + FREE_BITS
    rows = np.zeros(code.n_size, dtype=np.uint64)
    crc_rows = np.zeros(code.n_size, dtype=np.uint64)
    for position in code.info_positions:
        kind = code.kind[position]
        index = int(code.index[position])
        if kind == PAYLOAD:
            rows[position] = np.uint64(1 << index)
        elif kind == CRC and index < FIXED_CRC_BITS:
            row = 0
            for k in range(dci_size):
                if (int(code.payload_rows[k]) >> index) & 1:
                    row |= 1 << k
            rows[position] = np.uint64(row)
            crc_rows[position] = np.uint64(1 << index)
        elif kind == CRC:
            rows[position] = np.uint64(1 << (dci_size + index - FIXED_CRC_BITS))
    return OsdCode(code, message_bits, rows, crc_rows, _superset_xor(rows),
                   _superset_xor(crc_rows), transmitted_positions(code))


def crc_constant(code, rnti):
    """offset XOR mask_r over the 16 CRC bits that follow from the payload."""
    return (code.crc_offset ^ rnti_mask_word(int(rnti))) & ((1 << FIXED_CRC_BITS) - 1)


# BIT HELPERS
@njit(cache=True, inline="always")
def _parity(value):
    value ^= value >> np.uint64(32)
    value ^= value >> np.uint64(16)
    value ^= value >> np.uint64(8)
    value ^= value >> np.uint64(4)
    value ^= value >> np.uint64(2)
    value ^= value >> np.uint64(1)
    return int(value & np.uint64(1))


@njit(cache=True, inline="always")
def _lowest_bit(value):
    index = 0
    while ((value >> np.uint64(index)) & np.uint64(1)) == 0:
        index += 1
    return index


# BASIS
@njit(cache=True)
def find_basis(columns, order, message_bits):
    """Transform rows, pivot column by row, pivots in the order found, basis flag by position."""
    transform = np.zeros(TRANSFORM_ROWS, dtype=np.uint64)
    for p in range(TRANSFORM_ROWS):
        transform[p] = np.uint64(1) << np.uint64(p)
    pivot_column = np.full(TRANSFORM_ROWS, -1, dtype=np.int64)
    pivot_rows = np.full(message_bits, -1, dtype=np.int64)
    basis = np.zeros(columns.size, dtype=np.bool_)
    pivoted = np.uint64(0)
    found = 0
    for position in range(order.size):
        if found == message_bits:
            break
        j = order[position]
        column = columns[j]
        product = np.uint64(0)
        for p in range(message_bits):
            if _parity(transform[p] & column):
                product |= np.uint64(1) << np.uint64(p)
        open_rows = product & ~pivoted
        if open_rows == 0:
            continue
        pivot = _lowest_bit(open_rows)
        for p in range(message_bits):
            if p != pivot and ((product >> np.uint64(p)) & np.uint64(1)):
                transform[p] ^= transform[pivot]
        pivoted |= np.uint64(1) << np.uint64(pivot)
        pivot_column[pivot] = j
        pivot_rows[found] = pivot
        basis[j] = True
        found += 1
    return transform, pivot_column, pivot_rows, basis


# SCORES
@njit(cache=True)
def column_products(columns, transform, message_bits):
    """v_j = R * G_j for every column j."""
    products = np.zeros(columns.size, dtype=np.uint64)
    for j in range(columns.size):
        column = columns[j]
        product = np.uint64(0)
        for p in range(message_bits):
            if _parity(transform[p] & column):
                product |= np.uint64(1) << np.uint64(p)
        products[j] = product
    return products


@njit(cache=True)
def score_attempt(products, crc_columns, hard, weight, transmitted, transform, pivot_column, basis,
                  message_bits, constant):
    """Order-0 and single-flip scores for one RNTI; returns (scores, order-0 message).

    scores[0] is order 0 and scores[1 + p] flips pivot row p."""
    n_size = products.size
    flipped = np.zeros(n_size, dtype=np.int64)
    for j in range(n_size):
        flipped[j] = hard[j] ^ _parity(crc_columns[j] & np.uint64(constant))

    z = np.uint64(0)
    message = np.uint64(0)
    for p in range(message_bits):
        if flipped[pivot_column[p]]:
            z |= np.uint64(1) << np.uint64(p)
            message ^= transform[p]

    scores = np.zeros(message_bits + 1, dtype=np.int64)
    delta = np.zeros(message_bits, dtype=np.int64)
    for j in range(n_size):
        if basis[j] or not transmitted[j]:
            continue
        product = products[j]
        discrepancy = _parity(z & product) ^ flipped[j]
        signed = -weight[j] if discrepancy else weight[j]
        scores[0] += weight[j] * discrepancy
        for p in range(message_bits):
            if (product >> np.uint64(p)) & np.uint64(1):
                delta[p] += signed
    for p in range(message_bits):
        scores[1 + p] = scores[0] + delta[p]
        if transmitted[pivot_column[p]]:
            scores[1 + p] += weight[pivot_column[p]]
    return scores, message


# ATTEMPT
@dataclass
class RntiOutcome:
    rnti_index: int
    passed: bool
    score: int
    payload: np.ndarray
    crc_ok: bool
    flip: int                 # -1 for order 0, else the pivot row flipped
    message: int


@dataclass
class Attempt:
    order: np.ndarray         # positions by descending reliability
    pivot_rows: np.ndarray    # pivot rows in the order found
    pivot_column: np.ndarray  # b_p by row
    transform: np.ndarray
    total: int
    outcomes: list            # RntiOutcome per attempt RNTI, ascending index


def reliability_order(llr):
    weight = np.abs(np.asarray(llr, dtype=np.int64))
    return np.argsort(-weight, kind="stable")


def message_bits_array(message, count):
    return ((message >> np.arange(count, dtype=np.uint64)) & np.uint64(1)).astype(np.uint8)


def free_bits_match(osd_code, message, constant):
    a_size = osd_code.code.dci_size
    chosen = message_bits_array(np.uint64(message), a_size).astype(bool)
    crc = constant ^ int(np.bitwise_xor.reduce(osd_code.code.payload_rows[chosen], initial=0))
    expected = (crc >> FIXED_CRC_BITS) & ((1 << FREE_BITS) - 1)
    free = (message >> a_size) & ((1 << FREE_BITS) - 1)
    return free == expected


@njit(cache=True)
def _linear_syndromes(transform, message0, contributions, message_bits):
    syndromes = np.zeros(message_bits + 1, dtype=np.int64)
    for index in range(message_bits + 1):
        message = message0 if index == 0 else transform[index - 1]
        value = 0
        for k in range(message_bits):
            if (message >> np.uint64(k)) & np.uint64(1):
                value ^= contributions[k]
        syndromes[index] = value
    for index in range(1, message_bits + 1):
        syndromes[index] ^= syndromes[0]
    return syndromes


def free_syndromes(osd_code, transform, message0, constant):
    """Free bits XOR the CRC bits p_16 to p_23 they must equal, for order 0 and each flip.

    Each flip adds the syndrome of its transform row, because the CRC is affine."""
    a_size = osd_code.code.dci_size
    free_mask = (1 << FREE_BITS) - 1
    contributions = np.zeros(osd_code.message_bits, dtype=np.int64)
    contributions[:a_size] = (osd_code.code.payload_rows[:a_size].astype(np.int64)
                              >> FIXED_CRC_BITS) & free_mask
    contributions[a_size:] = 1 << np.arange(FREE_BITS)
    syndromes = _linear_syndromes(transform, np.uint64(message0), contributions,
                                  osd_code.message_bits)
    return syndromes ^ ((constant >> FIXED_CRC_BITS) & free_mask)


def consistent_winner(scores, syndromes):
    """Lowest score among the test words whose free bits match, -1 when none does."""
    consistent = np.flatnonzero(syndromes == 0)
    if consistent.size == 0:
        return -1
    return int(consistent[np.argmin(scores[consistent])])


def accepted(score, total, threshold, floor):
    return score * THRESHOLD_ONE <= threshold * total and total >= floor


def attempt(osd_code, llr, rnti_values, attempt_mask, threshold, floor, crc_winner=False):
    """One OSD attempt on the channel LLRs for every RNTI index set in attempt_mask.

    With crc_winner the winner is the lowest score among the test words whose free bits match,
    which the design does not do. It is kept for the OSD target run."""
    code = osd_code.code
    llr = np.asarray(llr, dtype=np.int64)
    hard = (llr < 0).astype(np.int64)
    weight = np.abs(llr)
    order = reliability_order(llr)
    transform, pivot_column, pivot_rows, basis = find_basis(osd_code.columns, order,
                                                            osd_code.message_bits)
    products = column_products(osd_code.columns, transform, osd_code.message_bits)
    total = int(weight[osd_code.transmitted].sum())
    a_size = code.dci_size
    outcomes = []
    for r in range(len(rnti_values)):
        if not (attempt_mask >> r) & 1:
            continue
        fixed_constant = crc_constant(code, rnti_values[r])
        scores, message0 = score_attempt(products, osd_code.crc_columns, hard, weight,
                                         osd_code.transmitted, transform, pivot_column, basis,
                                         osd_code.message_bits, fixed_constant)
        best = int(np.argmin(scores))
        full_constant = code.crc_offset ^ rnti_mask_word(int(rnti_values[r]))
        if crc_winner:
            syndromes = free_syndromes(osd_code, transform, message0, full_constant)
            consistent = consistent_winner(scores, syndromes)
            if consistent >= 0:
                best = consistent
        message = int(message0)
        if best > 0:
            message ^= int(transform[best - 1])
        crc_ok = free_bits_match(osd_code, message, full_constant)
        score = int(scores[best])
        payload = message_bits_array(np.uint64(message), a_size)
        outcomes.append(RntiOutcome(r, bool(crc_ok and accepted(score, total, threshold, floor)),
                                    score, payload, bool(crc_ok), best - 1, message))
    return Attempt(order, pivot_rows, pivot_column[: osd_code.message_bits].copy(), transform,
                   total, outcomes)


def osd_decode(dci_size, al_log2, llr, rnti_values, attempt_mask, threshold, floor):
    return attempt(build_osd_code(dci_size, al_log2), llr, rnti_values, attempt_mask, threshold,
                   floor)


# JOB RECORDS
def osd_records(desc, dci_size, al_log2, channel, masks, records, accept):
    """Member records of one decode with its attempt run and with it skipped, None where a record
    stays as list decoding left it. Both are None when the decode is not eligible. accept holds
    (threshold, floor) by class, and the attempt uses its code's entry."""
    failed = [mask & desc.osd_rnti_mask if record.outcome != PASS else 0
              for mask, record in zip(masks, records)]
    attempt_mask = 0
    for mask in failed:
        attempt_mask |= mask
    if not desc.osd_enable or dci_size > OSD_MAX_DCI_SIZE or attempt_mask == 0:
        return None, None

    threshold, floor = accept[osd_class(al_log2, dci_size)]
    result = osd_decode(dci_size, al_log2, channel, list(desc.rnti), attempt_mask, threshold, floor)
    passed = {o.rnti_index: o for o in result.outcomes if o.passed}
    attempted = []
    skipped = []
    for mask, record in zip(failed, records):
        if not mask:
            attempted.append(None)
            skipped.append(None)
            continue
        skipped.append(replace(record, osd_skipped=1))
        winners = [passed[r] for r in range(len(desc.rnti)) if (mask >> r) & 1 and r in passed]
        if not winners:
            attempted.append(None)
            continue
        best = min(winners, key=lambda o: (o.score, o.rnti_index))
        attempted.append(replace(record, outcome=PASS, osd=1, payload=best.payload.copy(),
                                 rnti_index=best.rnti_index,
                                 rnti_value=int(desc.rnti[best.rnti_index]),
                                 metric=min(best.score, METRIC_LIMIT),
                                 confidence=0, multiple_match=int(len(winners) > 1)))
    return attempted, skipped
