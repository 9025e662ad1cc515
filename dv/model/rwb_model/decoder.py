from dataclasses import dataclass

import numpy as np
from numba import njit

from .construct import CRC, FROZEN, PAYLOAD

LIST_SIZE = 8
LLR_LIMIT = 127
METRIC_LIMIT = 4095
OFFSET_LIMIT = (1 << 20) - 1
SHORTENED_FLOAT = 1.0e6

# ARITHMETIC MODES
BIT_FIXED = 0  # bit-level list_decode with 8-bit LLRs, min-sum and 12-bit metrics
EXACT = 1      # double precision, exact f and metric
MIN_SUM = 2    # double precision, min-sum f and |LLR| penalties, no saturation
FIXED = 3      # fast nodes, bit-exact to the block


@njit(cache=True, inline="always")
def _saturate(value, mode):
    if mode != BIT_FIXED:
        return value
    if value > LLR_LIMIT:
        return float(LLR_LIMIT)
    if value < -LLR_LIMIT:
        return float(-LLR_LIMIT)
    return value


@njit(cache=True, inline="always")
def _softplus(value):
    if value > 0.0:
        return value + np.log1p(np.exp(-value))
    return np.log1p(np.exp(value))


@njit(cache=True, inline="always")
def _check_node(a, b, mode):
    magnitude = min(abs(a), abs(b))
    if (a < 0.0) != (b < 0.0):
        magnitude = -magnitude
    if mode == EXACT:
        magnitude += np.log1p(np.exp(-abs(a + b))) - np.log1p(np.exp(-abs(a - b)))
    return magnitude


@njit(cache=True, inline="always")
def _penalty(llr, bit, mode):
    if mode == EXACT:
        return _softplus(-llr if bit == 0 else llr)
    decision = 1 if llr < 0.0 else 0
    return abs(llr) if bit != decision else 0.0


@njit(cache=True, inline="always")
def _add_metric(metric, delta, mode):
    if mode != BIT_FIXED:
        return metric + delta
    return min(float(METRIC_LIMIT), metric + delta)


@njit(cache=True)
def _trailing_zeros(value):
    count = 0
    while (value & 1) == 0:
        value >>= 1
        count += 1
    return count


@njit(cache=True)
def crc_test(alive, syndrome, paths, crc_offset, rnti_masks, seen):
    """Drops every RNTI whose CRC bits seen so far disagree, and tells whether a path lives."""
    any_alive = False
    for q in range(paths):
        mask = alive[q]
        for r in range(rnti_masks.size):
            if (mask >> r) & 1:
                if ((syndrome[q] ^ crc_offset ^ rnti_masks[r]) & seen) != 0:
                    mask &= ~(1 << r)
        alive[q] = mask
        if mask != 0:
            any_alive = True
    return any_alive


@njit(cache=True)
def final_order(metric, paths, early_end):
    """Ranks by (metric, rank) after the last node, or keeps the rank order at an early end."""
    order = np.zeros(paths, dtype=np.int64)
    if early_end:
        for q in range(paths):
            order[q] = q
    else:
        for q in range(paths):
            position = 0
            for d in range(paths):
                if metric[d] < metric[q] or (metric[d] == metric[q] and d < q):
                    position += 1
            order[position] = q
    return order


@njit(cache=True)
def list_decode(channel, n_log2, kind, index, payload_rows, crc_offset,
                rnti_masks, union_mask, dci_size, mode):
    n_size = 1 << n_log2
    alpha = np.zeros((LIST_SIZE, 2 * n_size))
    alpha_next = np.zeros((LIST_SIZE, 2 * n_size))
    beta = np.zeros((LIST_SIZE, 2 * n_size), dtype=np.uint8)
    beta_next = np.zeros((LIST_SIZE, 2 * n_size), dtype=np.uint8)
    payload = np.zeros((LIST_SIZE, max(dci_size, 1)), dtype=np.uint8)
    payload_next = np.zeros((LIST_SIZE, max(dci_size, 1)), dtype=np.uint8)
    metric = np.zeros(LIST_SIZE)
    syndrome = np.zeros(LIST_SIZE, dtype=np.int64)
    alive = np.zeros(LIST_SIZE, dtype=np.int64)
    scratch = np.zeros(n_size, dtype=np.uint8)

    child_metric = np.zeros(2 * LIST_SIZE)
    child_order = np.zeros(2 * LIST_SIZE, dtype=np.int64)
    parent = np.zeros(LIST_SIZE, dtype=np.int64)
    bit_of = np.zeros(LIST_SIZE, dtype=np.int64)
    temp_metric = np.zeros(LIST_SIZE)
    temp_syndrome = np.zeros(LIST_SIZE, dtype=np.int64)
    temp_alive = np.zeros(LIST_SIZE, dtype=np.int64)

    alpha[0, n_size:] = channel
    alive[0] = union_mask
    paths = 1
    seen = 0
    offset = 0.0
    early_end = False

    for leaf in range(n_size):
        # LLRs down to the leaf
        for p in range(paths):
            if leaf == 0:
                stage = n_log2
            else:
                stage = _trailing_zeros(leaf) + 1
                half = 1 << (stage - 1)
                for j in range(half):
                    a = alpha[p, 2 * half + j]
                    b = alpha[p, 3 * half + j]
                    if beta[p, half + j]:
                        alpha[p, half + j] = _saturate(b - a, mode)
                    else:
                        alpha[p, half + j] = _saturate(b + a, mode)
                stage -= 1
            while stage > 0:
                half = 1 << (stage - 1)
                for j in range(half):
                    alpha[p, half + j] = _check_node(alpha[p, 2 * half + j],
                                                     alpha[p, 3 * half + j], mode)
                stage -= 1

        # decide
        leaf_kind = kind[leaf]
        if leaf_kind == FROZEN:
            for p in range(paths):
                metric[p] = _add_metric(metric[p], _penalty(alpha[p, 1], 0, mode), mode)
                scratch[0] = 0
                _store_partial_sums(beta, p, leaf, n_log2, 0, scratch)
            continue

        # children ranked by (metric, parent rank, bit)
        children = 2 * paths
        for c in range(children):
            p = c >> 1
            child_metric[c] = _add_metric(metric[p], _penalty(alpha[p, 1], c & 1, mode), mode)
        for c in range(children):
            position = 0
            for d in range(children):
                if child_metric[d] < child_metric[c] or (child_metric[d] == child_metric[c] and d < c):
                    position += 1
            child_order[position] = c
        survivors = min(children, LIST_SIZE)

        for q in range(survivors):
            c = child_order[q]
            parent[q] = c >> 1
            bit_of[q] = c & 1
            temp_metric[q] = child_metric[c]
            temp_syndrome[q] = syndrome[c >> 1]
            temp_alive[q] = alive[c >> 1]
        for q in range(survivors):
            p = parent[q]
            alpha_next[q, :] = alpha[p, :]
            beta_next[q, :] = beta[p, :]
            payload_next[q, :] = payload[p, :]
        alpha, alpha_next = alpha_next, alpha
        beta, beta_next = beta_next, beta
        payload, payload_next = payload_next, payload
        paths = survivors

        if leaf_kind == CRC:
            seen |= 1 << index[leaf]
        for q in range(paths):
            bit = bit_of[q]
            metric[q] = temp_metric[q]
            syndrome[q] = temp_syndrome[q]
            alive[q] = temp_alive[q]
            if leaf_kind == PAYLOAD:
                payload[q, index[leaf]] = bit
                if bit:
                    syndrome[q] ^= payload_rows[index[leaf]]
            else:
                syndrome[q] ^= bit << index[leaf]
            scratch[0] = bit
            _store_partial_sums(beta, q, leaf, n_log2, bit, scratch)

        # distributed CRC test
        any_alive = crc_test(alive, syndrome, paths, crc_offset, rnti_masks, seen)

        # renormalize to rank 0
        lowest = metric[0]
        for q in range(paths):
            metric[q] -= lowest
        if mode != BIT_FIXED:
            offset += lowest
        else:
            offset = min(float(OFFSET_LIMIT), offset + lowest)

        if not any_alive:
            early_end = True
            break

    order = final_order(metric, paths, early_end)
    return (metric[order].copy(), alive[order].copy(), payload[order, :dci_size].copy(),
            offset, early_end, order)


@njit(cache=True)
def _store_partial_sums(beta, p, leaf, n_log2, bit, scratch):
    # scratch holds the finished node's partial sums, stage 0 to start
    stage = 0
    node = leaf
    while True:
        size = 1 << stage
        if (node & 1) == 0 or stage == n_log2:
            for j in range(size):
                beta[p, size + j] = scratch[j]
            return
        for j in range(size):
            right = scratch[j]
            scratch[size + j] = right
            scratch[j] = beta[p, size + j] ^ right
        stage += 1
        node >>= 1


REJECT_OFF = 0xFFFF  # BASE that turns the test off


@dataclass
class DecodeResult:
    metrics: np.ndarray     # by final position
    alive: np.ndarray
    payloads: np.ndarray
    offset: float
    early_end: bool
    order: np.ndarray       # rank before the final re-ranking, by final position
    reject_node: int = -1   # node at whose end the decode was rejected, or -1
    offsets: np.ndarray = None  # accumulated offset at each node end reached
    frozen: np.ndarray = None   # F_j at the same node ends

    @property
    def rejected(self):
        return self.reject_node >= 0

    @property
    def trajectory(self):
        """(offset_j, F_j) at every node end that the decode reached, the fixed-point mode only."""
        return self.offsets, self.frozen


def decode(code, channel, rnti_values, union_mask, exact=False, mode=None, list_size=LIST_SIZE,
           reject=None):
    """list_size 2 gives the two-path decode of adaptive jobs, which only the fixed-point mode
    has. reject is (threshold, S) for an eight-path decode of a job with early_reject, the
    threshold a REJECT_THRESHOLD value or a (BASE, SLOPE) pair, and a two-path decode is never
    rejected."""
    from .fast_decoder import code_program_arrays, fast_list_decode
    from .rejection import REJECT_BASE_OFF, REJECT_BASE_SHIFT, frozen_counts, threshold_pair

    if mode is None:
        mode = EXACT if exact else FIXED
    masks = np.array([_rnti_mask(r) for r in rnti_values], dtype=np.int64)
    if mode == FIXED:
        node_kind, node_size_log2, node_first = code_program_arrays(code)
        counts = frozen_counts(code)
        base_limit, slope_limit = -1, 0
        if reject is not None and list_size == LIST_SIZE:
            (base, slope), total = threshold_pair(reject[0]), int(reject[1])
            if base != REJECT_BASE_OFF:
                base_limit, slope_limit = total * (base << REJECT_BASE_SHIFT), total * slope
        trace = np.full(node_kind.size, -1, dtype=np.int64)
        metrics, alive, payloads, offset, early_end, order, reject_node = fast_list_decode(
            np.asarray(channel, dtype=np.int64), code.n_log2, code.kind, code.index,
            code.payload_rows, code.crc_offset, masks, union_mask, code.dci_size, node_kind,
            node_size_log2, node_first, list_size, base_limit, slope_limit, counts, trace)
        reached = int(np.count_nonzero(trace >= 0))
        return DecodeResult(metrics, alive, payloads, offset, early_end, order, reject_node,
                            trace[:reached], np.cumsum(counts)[:reached])
    else:
        if list_size != LIST_SIZE or reject is not None:
            raise ValueError("the floating-point decoder has eight paths and no rejection")
        metrics, alive, payloads, offset, early_end, order = list_decode(
            np.asarray(channel, dtype=np.float64), code.n_log2, code.kind, code.index,
            code.payload_rows, code.crc_offset, masks, union_mask, code.dci_size, mode)
    return DecodeResult(metrics, alive, payloads, offset, early_end, order)


def _rnti_mask(rnti):
    from .crc import rnti_mask_word
    return rnti_mask_word(int(rnti))
