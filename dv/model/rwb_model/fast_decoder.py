import numpy as np
from numba import njit

from .construct import CRC, FROZEN, PAYLOAD
from .decoder import _trailing_zeros, crc_test, final_order
from .nodes import RATE0, RATE1, REP, SPC, MAX_FAST_LOG2, node_program_of_mask

LIST_SIZE = 8
LLR_LIMIT = 127
METRIC_LIMIT = 4095
OFFSET_LIMIT = (1 << 20) - 1
MAX_NODE_SIZE = 1 << MAX_FAST_LOG2

_program_cache = {}


@njit(cache=True, inline="always")
def _sat(value):
    return min(max(value, -LLR_LIMIT), LLR_LIMIT)


@njit(cache=True)
def _node_llrs(alpha, beta, p, first, size_log2, n_log2):
    # alpha[p, 2**stage + j] holds the LLRs of the node on the way down at that stage
    if first == 0:
        stage = n_log2
    else:
        stage = _trailing_zeros(first) + 1
        half = 1 << (stage - 1)
        for j in range(half):
            a = alpha[p, 2 * half + j]
            b = alpha[p, 3 * half + j]
            if beta[p, half + j]:
                alpha[p, half + j] = _sat(b - a)
            else:
                alpha[p, half + j] = _sat(b + a)
        stage -= 1
    while stage > size_log2:
        half = 1 << (stage - 1)
        for j in range(half):
            a = alpha[p, 2 * half + j]
            b = alpha[p, 3 * half + j]
            magnitude = min(abs(a), abs(b))
            alpha[p, half + j] = -magnitude if (a < 0) != (b < 0) else magnitude
        stage -= 1


@njit(cache=True)
def _store_node_sums(beta, p, first, size_log2, n_log2, scratch):
    # scratch holds the node's partial sums and is merged with left siblings on the way up
    stage = size_log2
    node = first >> size_log2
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


@njit(cache=True)
def _sort_order(magnitude, size, order):
    # insertion sort by (|alpha|, index), stable for equal magnitudes
    for i in range(size):
        order[i] = i
    for i in range(1, size):
        current = order[i]
        j = i - 1
        while j >= 0 and magnitude[order[j]] > magnitude[current]:
            order[j + 1] = order[j]
            j -= 1
        order[j + 1] = current


@njit(cache=True)
def _split(paths, metric, word, origin, delta0, delta1, flip, child_metric, child_order,
           next_metric, next_word, next_origin, list_size):
    children = 2 * paths
    for c in range(children):
        p = c >> 1
        delta = delta1[p] if c & 1 else delta0[p]
        child_metric[c] = min(METRIC_LIMIT, metric[p] + delta)

    # key (metric, rank, child) is (metric, c) because c = 2 * rank + child
    for c in range(children):
        position = 0
        for d in range(children):
            if child_metric[d] < child_metric[c] or (child_metric[d] == child_metric[c] and d < c):
                position += 1
        child_order[position] = c
    survivors = min(children, list_size)

    for q in range(survivors):
        c = child_order[q]
        p = c >> 1
        next_metric[q] = child_metric[c]
        next_word[q] = word[p] ^ (flip[p] if c & 1 else 0)
        next_origin[q] = origin[p]
    lowest = next_metric[0]
    for q in range(survivors):
        metric[q] = next_metric[q] - lowest
        word[q] = next_word[q]
        origin[q] = next_origin[q]
    return survivors, lowest


@njit(cache=True)
def fast_list_decode(channel, n_log2, kind, index, payload_rows, crc_offset, rnti_masks,
                     union_mask, dci_size, node_kind, node_size_log2, node_first,
                     list_size=LIST_SIZE, reject_base=-1, reject_slope=0, frozen_count=None,
                     trace=None):
    """A node end j rejects when offset * 2**22 > reject_base + reject_slope * F_j, that is
    S * BASE * 2**6 and S * SLOPE, and no node end is tested with reject_base -1. frozen_count
    holds F_node by node. trace, when given, gets the offset at every node end reached. The
    last value returned is the node at whose end the decode was rejected, or -1."""
    n_size = 1 << n_log2
    width = max(dci_size, 1)

    # PATH STATE
    alpha = np.zeros((LIST_SIZE, 2 * n_size), dtype=np.int64)
    beta = np.zeros((LIST_SIZE, 2 * n_size), dtype=np.uint8)
    payload = np.zeros((LIST_SIZE, width), dtype=np.uint8)
    syndrome = np.zeros(LIST_SIZE, dtype=np.int64)
    alive = np.zeros(LIST_SIZE, dtype=np.int64)
    metric = np.zeros(LIST_SIZE, dtype=np.int64)
    alpha_next = np.zeros_like(alpha)
    beta_next = np.zeros_like(beta)
    payload_next = np.zeros_like(payload)
    syndrome_next = np.zeros_like(syndrome)
    alive_next = np.zeros_like(alive)

    # NODE STATE
    hard = np.zeros((LIST_SIZE, MAX_NODE_SIZE), dtype=np.int64)
    magnitude = np.zeros((LIST_SIZE, MAX_NODE_SIZE), dtype=np.int64)
    order = np.zeros((LIST_SIZE, MAX_NODE_SIZE), dtype=np.int64)
    word = np.zeros(LIST_SIZE, dtype=np.int64)
    origin = np.zeros(LIST_SIZE, dtype=np.int64)
    delta0 = np.zeros(LIST_SIZE, dtype=np.int64)
    delta1 = np.zeros(LIST_SIZE, dtype=np.int64)
    flip = np.zeros(LIST_SIZE, dtype=np.int64)
    child_metric = np.zeros(2 * LIST_SIZE, dtype=np.int64)
    child_order = np.zeros(2 * LIST_SIZE, dtype=np.int64)
    next_metric = np.zeros(LIST_SIZE, dtype=np.int64)
    next_word = np.zeros(LIST_SIZE, dtype=np.int64)
    next_origin = np.zeros(LIST_SIZE, dtype=np.int64)
    scratch = np.zeros(n_size, dtype=np.uint8)
    u = np.zeros(MAX_NODE_SIZE, dtype=np.uint8)

    for j in range(n_size):
        alpha[0, n_size + j] = channel[j]
    alive[0] = union_mask
    paths = 1
    seen = 0
    offset = 0
    early_end = False
    reject_node = -1
    counted = 0

    for node in range(node_kind.size):
        node_type = node_kind[node]
        size_log2 = node_size_log2[node]
        first = node_first[node]
        size = 1 << size_log2

        # NODE LLRS
        for p in range(paths):
            _node_llrs(alpha, beta, p, first, size_log2, n_log2)
            origin[p] = p
            if node_type == RATE0:
                penalty = 0
                for i in range(size):
                    a = alpha[p, size + i]
                    if a < 0:
                        penalty -= a
                metric[p] = min(METRIC_LIMIT, metric[p] + penalty)
                word[p] = 0
                continue
            hard_word = 0
            for i in range(size):
                a = alpha[p, size + i]
                hard[p, i] = 1 if a < 0 else 0
                magnitude[p, i] = abs(a)
                hard_word |= hard[p, i] << i
            _sort_order(magnitude[p], size, order[p])
            word[p] = hard_word

        # NODE DECISIONS
        if node_type == REP:
            for p in range(paths):
                delta0[p] = 0
                delta1[p] = 0
                for i in range(size):
                    if hard[p, i]:
                        delta0[p] += magnitude[p, i]
                    else:
                        delta1[p] += magnitude[p, i]
                word[p] = 0
                flip[p] = (1 << size) - 1
            paths, lowest = _split(paths, metric, word, origin, delta0, delta1, flip,
                                   child_metric, child_order, next_metric, next_word,
                                   next_origin, list_size)
            offset = min(OFFSET_LIMIT, offset + lowest)
        elif node_type == RATE1:
            for t in range(min(list_size - 1, size)):
                for q in range(paths):
                    o = origin[q]
                    position = order[o, t]
                    delta0[q] = 0
                    delta1[q] = magnitude[o, position]
                    flip[q] = 1 << position
                paths, lowest = _split(paths, metric, word, origin, delta0, delta1, flip,
                                       child_metric, child_order, next_metric, next_word,
                                       next_origin, list_size)
                offset = min(OFFSET_LIMIT, offset + lowest)
        elif node_type == SPC:
            for p in range(paths):
                parity = 0
                for i in range(size):
                    parity ^= hard[p, i]
                if parity:
                    least = order[p, 0]
                    metric[p] = min(METRIC_LIMIT, metric[p] + magnitude[p, least])
                    word[p] ^= 1 << least
            for t in range(1, min(list_size, size)):
                for q in range(paths):
                    o = origin[q]
                    least = order[o, 0]
                    position = order[o, t]
                    delta0[q] = 0
                    if ((word[q] >> least) & 1) != hard[o, least]:
                        delta1[q] = magnitude[o, position] - magnitude[o, least]
                    else:
                        delta1[q] = magnitude[o, position] + magnitude[o, least]
                    flip[q] = (1 << position) | (1 << least)
                paths, lowest = _split(paths, metric, word, origin, delta0, delta1, flip,
                                       child_metric, child_order, next_metric, next_word,
                                       next_origin, list_size)
                offset = min(OFFSET_LIMIT, offset + lowest)

        # SURVIVORS TAKE THEIR ORIGIN STATE
        if node_type != RATE0:
            for q in range(paths):
                o = origin[q]
                alpha_next[q, :] = alpha[o, :]
                beta_next[q, :] = beta[o, :]
                payload_next[q, :] = payload[o, :]
                syndrome_next[q] = syndrome[o]
                alive_next[q] = alive[o]
            alpha, alpha_next = alpha_next, alpha
            beta, beta_next = beta_next, beta
            payload, payload_next = payload_next, payload
            syndrome, syndrome_next = syndrome_next, syndrome
            alive, alive_next = alive_next, alive

        # NODE END
        has_information = False
        for i in range(size):
            if kind[first + i] == CRC:
                seen |= 1 << index[first + i]
            if kind[first + i] != FROZEN:
                has_information = True
        for q in range(paths):
            # A RATE0 node can be wider than the decision word, so its sums are cleared directly.
            for i in range(size):
                scratch[i] = 0 if node_type == RATE0 else (word[q] >> i) & 1
            _store_node_sums(beta, q, first, size_log2, n_log2, scratch)
            if not has_information:
                continue
            for i in range(size):
                u[i] = (word[q] >> i) & 1
            step = 1
            while step < size:
                for start in range(0, size, 2 * step):
                    for i in range(start, start + step):
                        u[i] ^= u[i + step]
                step *= 2
            for i in range(size):
                position_kind = kind[first + i]
                if position_kind == PAYLOAD:
                    k = index[first + i]
                    payload[q, k] = u[i]
                    if u[i]:
                        syndrome[q] ^= payload_rows[k]
                elif position_kind == CRC:
                    syndrome[q] ^= np.int64(u[i]) << index[first + i]

        # DISTRIBUTED CRC TEST, THEN EARLY REJECTION BEFORE THE ALL-DEAD TEST
        any_alive = True
        if has_information:
            any_alive = crc_test(alive, syndrome, paths, crc_offset, rnti_masks, seen)
        if frozen_count is not None:
            counted += frozen_count[node]
        if trace is not None:
            trace[node] = offset
        if reject_base >= 0 and (offset << 22) > reject_base + reject_slope * counted:
            early_end = True
            reject_node = node
            break
        if not any_alive:
            early_end = True
            break

    final = final_order(metric, paths, early_end)
    return (metric[final].copy(), alive[final].copy(), payload[final, :dci_size].copy(),
            offset, early_end, final, reject_node)


def program_arrays(kind):
    """Node kinds, sizes and first positions of the code whose position kinds are kind."""
    program = node_program_of_mask(np.asarray(kind) != FROZEN)
    return (np.array([node.kind for node in program], dtype=np.int64),
            np.array([node.size_log2 for node in program], dtype=np.int64),
            np.array([node.first for node in program], dtype=np.int64))


def code_program_arrays(code):
    key = (code.dci_size, code.al_log2)
    if key not in _program_cache:
        _program_cache[key] = program_arrays(code.kind)
    return _program_cache[key]
