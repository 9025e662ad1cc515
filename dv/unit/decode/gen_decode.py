#!/usr/bin/env python3
"""Writes the decode unit bench's vectors, with expectations from the reference model."""

import argparse
import copy
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from rwb_model.channel import named_rng, noise_only, quantize, transmit  # noqa: E402
from rwb_model.construct import (CRC, FROZEN, PAYLOAD, build_code, info_size,  # noqa: E402
                                 rate_matched_size)
from rwb_model.crc import rnti_mask_word  # noqa: E402
from rwb_model.decoder import DecodeResult  # noqa: E402
from rwb_model.encode import encode_dci, polar_transform  # noqa: E402
from rwb_model.fast_decoder import fast_list_decode, program_arrays  # noqa: E402
from rwb_model.nodes import (MAX_NODES, RATE0, RATE1, REP, SPC,  # noqa: E402
                             node_program_of_mask)
from rwb_model.job import select_member  # noqa: E402
from rwb_model.layout import PASS  # noqa: E402
from rwb_model.pbch import PBCH_FLOOR_RESET, encode_pbch, pbch_code, random_payload  # noqa: E402
from rwb_model.rate_recovery import recover_fixed, soft_sum  # noqa: E402
from rwb_model.rejection import (REJECT_BASE_OFF, REJECT_BASE_SHIFT,  # noqa: E402
                                 REJECT_SLOPE_FRACTION, frozen_counts)
from rwb_model.tables import reliability_sequence  # noqa: E402

MAX_RNTI = 8
SOFT_SUM_LIMIT = (1 << 16) - 1
PAYLOAD_BITS = 160
MAX_DCI = 140
LLR_LIMIT = 127
REJECT_OFF = REJECT_BASE_OFF
FIELD_ONES = 0xFFFF
RATIO_BITS = 16  # fraction bits of release 1.2's ratio, BASE with SLOPE 0

# Coverage the bench must see in a case, as counted in the RTL
NEED_CLONE = 1
NEED_REUSE = 2
NEED_KILL = 4
NEED_EARLY = 8


class Case:
    def __init__(self, name, n_log2, dci_size, kind, index, rows, crc_offset, rnti, union_mask,
                 llr, members, needs=0, perf=0):
        self.name = name
        self.n_log2 = n_log2
        self.dci_size = dci_size
        self.kind = np.asarray(kind, dtype=np.int8)
        self.index = np.asarray(index, dtype=np.int16)
        self.rows = np.asarray(rows, dtype=np.int64)
        self.crc_offset = int(crc_offset)
        self.rnti = [int(r) for r in rnti]
        self.union_mask = int(union_mask)
        self.llr = np.asarray(llr, dtype=np.int64)
        self.members = list(members)
        self.needs = needs
        self.perf = perf
        # Early rejection at the eight-path start, and the S of the case's soft values where it
        # has any. A twin names an earlier case whose decode must take exactly as many cycles.
        self.early_reject = 0
        self.reject_base = REJECT_OFF
        self.reject_slope = 0
        self.soft_sum = 0
        self.values_sum = None
        self.twin = None
        # Positions pre-frozen by puncturing or shortening, which F_node leaves out
        self.prefrozen = frozenset()
        # A PBCH decode passes only with S at or over the floor.
        self.pbch = 0
        self.pbch_floor = 0

    def reject(self, early_reject, base, soft_sum_value, slope=0):
        self.early_reject = int(early_reject)
        self.reject_base = int(base)
        self.reject_slope = int(slope)
        self.soft_sum = int(soft_sum_value)
        return self


def node_counts(case):
    """F_node by node: positions frozen in the program and not pre-frozen."""
    counted = np.asarray(case.kind) == FROZEN
    for position in case.prefrozen:
        counted[position] = False
    return np.array([int(np.count_nonzero(counted[node.first:node.first + (1 << node.size_log2)]))
                     for node in program_of(case)], dtype=np.int64)


def floor_passed(case):
    return not case.pbch or case.soft_sum >= case.pbch_floor


def model_result(case, list_size=8, node_count=None):
    masks = np.array([rnti_mask_word(r) for r in case.rnti], dtype=np.int64)
    node_kind, node_size_log2, node_first = program_arrays(case.kind)
    if node_count is not None:
        node_kind = node_kind[:node_count]
        node_size_log2 = node_size_log2[:node_count]
        node_first = node_first[:node_count]
    counts = node_counts(case)[:node_kind.size]
    base_limit, slope_limit = -1, 0
    if case.early_reject and list_size == 8 and case.reject_base != REJECT_OFF:
        base_limit = case.soft_sum * (case.reject_base << REJECT_BASE_SHIFT)
        slope_limit = case.soft_sum * case.reject_slope
    trace = np.full(node_kind.size, -1, dtype=np.int64)
    metrics, alive, payloads, offset, early_end, order, reject_node = fast_list_decode(
        case.llr, case.n_log2, case.kind, case.index, case.rows, case.crc_offset, masks,
        case.union_mask, case.dci_size, node_kind, node_size_log2, node_first, list_size,
        base_limit, slope_limit, counts, trace)
    reached = int(np.count_nonzero(trace >= 0))
    return DecodeResult(metrics, alive, payloads, offset, early_end, order, reject_node,
                        trace[:reached], np.cumsum(counts)[:reached])


def rule_reject_node(case, result):
    """The rejecting node end from the decode's own trajectory and the rule written out, and
    with SLOPE 0 also by release 1.2's ratio, offset * 2^16 > BASE * S."""
    if not case.early_reject or case.reject_base == REJECT_OFF:
        return -1
    for node, (offset, frozen) in enumerate(zip(result.offsets, result.frozen)):
        over = (int(offset) << REJECT_SLOPE_FRACTION) > case.soft_sum * (
            (case.reject_base << REJECT_BASE_SHIFT) + case.reject_slope * int(frozen))
        if case.reject_slope == 0:
            ratio = (int(offset) << RATIO_BITS) > case.reject_base * case.soft_sum
            if ratio != over:
                raise RuntimeError(f"{case.name}: the boundary at SLOPE 0 is not the ratio rule")
        if over:
            return node
    return -1


def program_of(case):
    return node_program_of_mask(case.kind != FROZEN)


def random_members(rng, union_mask):
    bits = [r for r in range(MAX_RNTI) if (union_mask >> r) & 1]
    members = []
    covered = 0
    while covered != union_mask:
        mask = 0
        for r in bits:
            if rng.random() < 0.5:
                mask |= 1 << r
        if mask:
            members.append(mask)
            covered |= mask
    # A query outside the decode's mask must fail.
    if rng.random() < 0.3:
        members.append(int(rng.integers(1, 256)))
    return members[:6]


def codeword_llr(rng, case_kind, case_index, rows, crc_offset, rnti, dci_size, n_log2, amplitude,
                 sigma, send=True):
    """Polar codeword of a random payload with a CRC that passes rnti, as 8-bit LLRs."""
    n_size = 1 << n_log2
    payload = rng.integers(0, 2, dci_size)
    syndrome = crc_offset ^ rnti_mask_word(rnti)
    for k in range(dci_size):
        if payload[k]:
            syndrome ^= int(rows[k])
    u = np.zeros(n_size, dtype=np.uint8)
    for position in range(n_size):
        if case_kind[position] == PAYLOAD:
            u[position] = payload[case_index[position]]
        elif case_kind[position] == CRC:
            u[position] = (syndrome >> int(case_index[position])) & 1
    x = polar_transform(u)
    signal = amplitude * (1.0 - 2.0 * x) if send else np.zeros(n_size)
    values = np.rint(signal + sigma * rng.standard_normal(n_size))
    return np.clip(values, -LLR_LIMIT, LLR_LIMIT).astype(np.int64)


def random_code_case(rng, name, n_log2, amplitude, sigma, info_fraction=None, send=True,
                     first_info=False, crc_early=False, needs=0):
    """A code of any size with its own frozen set, bit map, rows and offset."""
    n_size = 1 << n_log2
    fraction = info_fraction if info_fraction is not None else rng.uniform(0.25, 0.7)
    info_count = max(3, min(n_size - 1, int(fraction * n_size)))
    crc_bits = int(rng.integers(1, min(24, info_count - 1) + 1))
    dci_size = min(info_count - crc_bits, 140)
    info_count = dci_size + crc_bits
    if first_info:
        positions = np.arange(info_count)
    else:
        # The program store holds MAX_NODES entries, which real codes never exceed but a random
        # information set can. The most reliable positions are taken and a few are swapped with
        # the next ones, fewer after each set that does not fit.
        order = reliability_sequence(n_size)
        pool = order[-min(n_size, info_count + info_count // 4 + 1):]
        best = order[-info_count:]
        for attempt in range(64):
            chosen = set(int(p) for p in best)
            spare = [int(p) for p in pool if int(p) not in chosen]
            for _ in range(int(rng.integers(0, max(1, 8 - attempt // 8)))):
                if not spare:
                    break
                chosen.remove(int(rng.choice(sorted(chosen))))
                chosen.add(spare.pop(int(rng.integers(len(spare)))))
            positions = np.array(sorted(chosen), dtype=np.int64)
            information = np.zeros(n_size, dtype=bool)
            information[positions] = True
            if len(node_program_of_mask(information)) <= MAX_NODES:
                break
        else:
            raise RuntimeError(f"{name}: no information set fits {MAX_NODES} nodes")
    # Payload bits come before the CRC bits, as the interleaver places them, so a clean codeword
    # keeps a live path. The early-end case puts the CRC bits first instead.
    payload_carriers = [(PAYLOAD, int(k)) for k in rng.permutation(dci_size)]
    crc_carriers = [(CRC, int(t)) for t in rng.choice(24, crc_bits, replace=False)]
    carriers = crc_carriers + payload_carriers if crc_early else payload_carriers + crc_carriers
    kind = np.zeros(n_size, dtype=np.int8)
    index = np.zeros(n_size, dtype=np.int16)
    for position, (carrier_kind, carrier_index) in zip(positions, carriers):
        kind[position] = carrier_kind
        index[position] = carrier_index
    rows = rng.integers(0, 1 << 24, dci_size)
    crc_offset = int(rng.integers(0, 1 << 24))
    rnti = [int(r) for r in rng.integers(0, 1 << 16, MAX_RNTI)]
    union_mask = int(rng.integers(1, 256))
    sender = int(rng.choice([r for r in range(MAX_RNTI) if (union_mask >> r) & 1]))
    llr = codeword_llr(rng, kind, index, rows, crc_offset, rnti[sender], dci_size, n_log2,
                       amplitude, sigma, send)
    return Case(name, n_log2, dci_size, kind, index, rows, crc_offset, rnti, union_mask, llr,
                random_members(rng, union_mask), needs)


def saturation_case(rng, name):
    """A long frozen run under full-scale LLRs, so the path metric reaches 4,095 before the first
    payload bit. Of a few random channels the one whose decode ends with the largest offset is
    kept."""
    n_log2 = 9
    n_size = 1 << n_log2
    kind = np.zeros(n_size, dtype=np.int8)
    index = np.zeros(n_size, dtype=np.int16)
    positions = np.arange(n_size - 6, n_size)
    for k, position in enumerate(positions):
        kind[position] = PAYLOAD
        index[position] = k
    rnti = [int(r) for r in rng.integers(0, 1 << 16, MAX_RNTI)]
    best = None
    for _ in range(8):
        x = polar_transform(rng.integers(0, 2, n_size).astype(np.uint8))
        llr = LLR_LIMIT * (1 - 2 * x.astype(np.int64))
        case = Case(name, n_log2, len(positions), kind, index,
                    rng.integers(0, 1 << 24, len(positions)), int(rng.integers(0, 1 << 24)),
                    rnti, 0x03, llr, [0x01, 0x02, 0x03])
        offset = model_result(case).offset
        if best is None or offset > best[0]:
            best = (offset, case)
    return best[1]


def rerank_case(rng, name):
    """Information bits first and a long frozen tail, drawn until the frozen penalties after the
    last split change the path order, so the final re-rank decides the selection."""
    for _ in range(64):
        case = random_code_case(rng, name, 6, 20.0, 25.0, info_fraction=0.4, first_info=True)
        result = model_result(case)
        if not result.early_end and any(int(q) != i for i, q in enumerate(result.order)):
            return case
    raise RuntimeError("no decode with a re-ranked tail was found")


def pdcch_case(rng, name, dci_size, al_log2, es_n0_db, send=True, rnti=None, union_mask=None,
               members=None, zero_llr=False, needs=0, perf=0):
    """A DCI on PDCCH through the model's encoder, channel and rate recovery."""
    code = build_code(dci_size, al_log2)
    rnti = rnti if rnti is not None else [int(r) for r in rng.integers(1, 1 << 16, MAX_RNTI)]
    union_mask = union_mask if union_mask is not None else int(rng.integers(1, 256))
    sender = int(rng.choice([r for r in range(MAX_RNTI) if (union_mask >> r) & 1]))
    llr = np.zeros(code.n_size, dtype=np.int64)
    values_sum = 0
    if not zero_llr:
        bits = encode_dci(rng.integers(0, 2, dci_size), rnti[sender], al_log2)
        received = transmit(bits, es_n0_db, rng) if send else \
            np.sqrt(10.0 ** (-es_n0_db / 10.0) / 2.0) * rng.standard_normal(bits.size)
        values = quantize(received, es_n0_db)
        values_sum = soft_sum(values)
        llr = recover_fixed(code, values)
    members = members if members is not None else random_members(rng, union_mask)
    case = Case(name, code.n_log2, dci_size, code.kind, code.index, code.payload_rows,
                code.crc_offset, rnti, union_mask, llr, members, needs, perf)
    case.values_sum = values_sum
    case.prefrozen = code.prefrozen
    return case


def tile_mask(tiles):
    """Information mask of (node kind, size) tiles laid end to end."""
    parts = []
    for kind, size in tiles:
        tile = np.zeros(size, dtype=bool)
        if kind == RATE1:
            tile[:] = True
        elif kind == REP:
            tile[-1] = True
        elif kind == SPC:
            tile[1:] = True
        parts.append(tile)
    return np.concatenate(parts)


def tiled_case(rng, name, tiles, crc_bits, amplitude, sigma, want, union_mask=0x01, needs=0,
               live=False):
    """A code laid out from node tiles. The last crc_bits information positions carry CRC bits and
    the others carry the payload, so a CRC bit can be placed inside a chosen node. The program must
    hold every (kind, size_log2) of want. With live set, channels are drawn until one decodes to
    the end with a path alive."""
    for _ in range(32):
        case = tiled_draw(rng, name, tiles, crc_bits, amplitude, sigma, want, union_mask, needs)
        result = model_result(case)
        if not live or (not result.early_end and any(int(a) for a in result.alive)):
            return case
    raise RuntimeError(f"{name}: no channel kept a path alive")


def tiled_draw(rng, name, tiles, crc_bits, amplitude, sigma, want, union_mask, needs):
    information = tile_mask(tiles)
    n_size = information.size
    n_log2 = n_size.bit_length() - 1
    positions = np.flatnonzero(information)
    dci_size = positions.size - crc_bits
    kind = np.zeros(n_size, dtype=np.int8)
    index = np.zeros(n_size, dtype=np.int16)
    kind[positions[:dci_size]] = PAYLOAD
    index[positions[:dci_size]] = rng.permutation(dci_size)
    kind[positions[dci_size:]] = CRC
    index[positions[dci_size:]] = rng.choice(24, crc_bits, replace=False)
    rows = rng.integers(0, 1 << 24, dci_size)
    crc_offset = int(rng.integers(0, 1 << 24))
    rnti = [int(r) for r in rng.integers(0, 1 << 16, MAX_RNTI)]
    sender = int(rng.choice([r for r in range(MAX_RNTI) if (union_mask >> r) & 1]))
    llr = codeword_llr(rng, kind, index, rows, crc_offset, rnti[sender], dci_size, n_log2,
                       amplitude, sigma)
    case = Case(name, n_log2, dci_size, kind, index, rows, crc_offset, rnti, union_mask, llr,
                random_members(rng, union_mask), needs)
    program = [(node.kind, node.size_log2) for node in program_of(case)]
    missing = [node for node in want if node not in program]
    if missing:
        raise RuntimeError(f"{name}: no node {missing} in the program")
    return case


def spc_parity_case(rng, name, odd):
    """RATE0 and SPC halves of a 64-bit code with ten CRC bits in the SPC node. The SPC node sees
    sat(a + b) of the two channel halves, so one position set weakly wrong in both halves makes its
    hard decisions odd."""
    case = tiled_case(rng, name, [(RATE0, 32), (SPC, 32)], 10, 40.0, 6.0, [(SPC, 5)],
                      union_mask=0x03)
    left = case.llr[:32]
    right = case.llr[32:]
    if odd:
        position = int(rng.integers(1, 32))
        sign = 1 if right[position] + left[position] >= 0 else -1
        left[position] = -3 * sign
        right[position] = -3 * sign
    node_llr = np.clip(left + right, -LLR_LIMIT, LLR_LIMIT)
    if int(np.count_nonzero(node_llr < 0)) % 2 != int(odd):
        raise RuntimeError(f"{name}: SPC hard decisions have the wrong parity")
    return case


def perf_cases(rng):
    """One timed case per candidate type of the test plan's job, DCI sizes 40 and 60 at every
    level. Levels that share N and K still differ in their frozen sets, so each level is kept."""
    cases = []
    for dci_size in (40, 60):
        for al_log2 in range(5):
            code = build_code(dci_size, al_log2)
            name = f"perf_n{code.n_size}_k{code.k_size}_al{1 << al_log2}"
            cases.append(pdcch_case(rng, name, dci_size, al_log2, 2.0, perf=1))
    return cases


PATH_METRIC_LIMIT = 65535
RANDOM_GROUPS = 10


class Group:
    """Lanes of one two-path decode. Every used lane is a Case of the group's code with its own
    values and mask, and an unused lane holds only a mask and values that must be ignored."""

    def __init__(self, name, threshold, lanes, lane_cases, perf=0):
        self.name = name
        self.threshold = int(threshold)
        self.lanes = lanes
        self.lane_cases = lane_cases
        self.perf = perf
        self.idle_masks = [0] * lanes
        self.idle_llr = [None] * lanes
        self.gap = 1  # eight-path cases run before this decode
        # Rejection fields of the two-path start, which a two-path decode must ignore
        self.early_reject = 0
        self.reject_base = REJECT_OFF
        self.reject_slope = 0
        self.soft_sum = 0
        self.pbch = 0
        self.pbch_floor = 0

    def lane_valid(self):
        return sum(1 << g for g, case in enumerate(self.lane_cases) if case is not None)


def best_metric(result):
    return int(min(PATH_METRIC_LIMIT, result.offset + result.metrics[0]))


def all_dead(result):
    return bool(result.early_end) or not any(int(a) for a in result.alive)


def escalates(result, threshold):
    return all_dead(result) and best_metric(result) <= threshold


def end_node(case, list_size):
    """Index of the node at which a decode ends early, None when it runs to the end."""
    if not model_result(case, list_size).early_end:
        return None
    for count in range(1, len(program_of(case)) + 1):
        if model_result(case, list_size, count).early_end:
            return count - 1
    raise RuntimeError(f"{case.name}: early end not found")


def lane_fits(case, want):
    two = model_result(case, 2)
    if want == "pass":
        return not all_dead(two)
    if want == "fail":
        return all_dead(two)
    if want == "fail_pass8":
        return all_dead(two) and not all_dead(model_result(case, 8))
    if want == "early":
        return bool(two.early_end)
    if want == "zero":
        return all_dead(two) and best_metric(two) == 0
    return True


def pdcch_lane(rng, name, dci_size, al_log2, rnti, mask, want, es_n0_db, members=None,
               sender=None):
    """One lane's decode of a PDCCH code, drawn until its two-path outcome is the one wanted."""
    code = build_code(dci_size, al_log2)
    if sender is None:
        sender = int(rng.choice([r for r in range(MAX_RNTI) if (mask >> r) & 1]))
    members = members if members is not None else random_members(rng, mask)
    for attempt in range(400):
        llr = np.zeros(code.n_size, dtype=np.int64)
        values_sum = 0
        if want != "zero":
            bits = encode_dci(rng.integers(0, 2, dci_size), rnti[sender], al_log2)
            if want in ("noise", "early"):
                received = noise_only(bits.size, es_n0_db, rng)
            else:
                received = transmit(bits, es_n0_db, rng)
            values = quantize(received, es_n0_db)
            values_sum = soft_sum(values)
            llr = recover_fixed(code, values)
        case = Case(name, code.n_log2, dci_size, code.kind, code.index, code.payload_rows,
                    code.crc_offset, rnti, mask, llr, members)
        case.values_sum = values_sum
        case.prefrozen = code.prefrozen
        if lane_fits(case, want):
            return case
    raise RuntimeError(f"{name}: no channel gave a {want} lane")


def pdcch_group(rng, name, dci_size, al_log2, specs, threshold=PATH_METRIC_LIMIT, perf=0):
    """specs holds one (want, mask, es_n0_db) per used lane from lane 0, optionally followed by
    the member masks and the sending RNTI index. The lanes after them are unused."""
    code = build_code(dci_size, al_log2)
    lanes = min(4, 512 // code.n_size)
    rnti = [int(r) for r in rng.integers(1, 1 << 16, MAX_RNTI)]
    cases = []
    for g, spec in enumerate(specs):
        want, mask, es_n0_db = spec[:3]
        members = spec[3] if len(spec) > 3 else None
        sender = spec[4] if len(spec) > 4 else None
        cases.append(pdcch_lane(rng, f"{name}_lane{g}", dci_size, al_log2, rnti, mask, want,
                                es_n0_db, members, sender))
    cases += [None] * (lanes - len(cases))
    group = Group(name, threshold, lanes, cases, perf)
    for g, case in enumerate(cases):
        if case is None:
            group.idle_masks[g] = int(rng.integers(1, 256))
            group.idle_llr[g] = rng.integers(-LLR_LIMIT, LLR_LIMIT + 1, code.n_size)
    return group


def tiled_group(rng, name, tiles, crc_bits, wants, threshold=PATH_METRIC_LIMIT):
    """Four lanes of one tiled code: codewords, noise, or a codeword sent at a lower amplitude."""
    template = tiled_case(rng, name, tiles, crc_bits, 30.0, 12.0, [(SPC, 5), (RATE1, 5)],
                          union_mask=0x0F, live=True)
    cases = []
    for g, want in enumerate(wants):
        for _ in range(200):
            mask = int(rng.integers(1, 256))
            sender = int(rng.choice([r for r in range(MAX_RNTI) if (mask >> r) & 1]))
            amplitude, sigma = {"pass": (30.0, 12.0), "fail": (12.0, 30.0),
                                "noise": (0.0, 30.0)}[want]
            llr = codeword_llr(rng, template.kind, template.index, template.rows,
                               template.crc_offset, template.rnti[sender], template.dci_size,
                               template.n_log2, amplitude, sigma, send=want != "noise")
            case = Case(f"{name}_lane{g}", template.n_log2, template.dci_size, template.kind,
                        template.index, template.rows, template.crc_offset, template.rnti, mask,
                        llr, random_members(rng, mask))
            if lane_fits(case, "pass" if want == "pass" else "fail"):
                break
        else:
            raise RuntimeError(f"{name}: no channel gave a {want} lane")
        cases.append(case)
    return Group(name, threshold, 4, cases)


def threshold_between(group, equal=False):
    """A threshold that escalates the failed lanes with the lowest best metric and not the
    others, halfway to the next metric or equal to the lowest."""
    metrics = sorted(set(best_metric(model_result(case, 2)) for case in group.lane_cases
                         if case is not None and all_dead(model_result(case, 2))))
    if len(metrics) < 2:
        raise RuntimeError(f"{group.name}: fewer than two failed lanes with distinct metrics")
    group.threshold = metrics[0] if equal else (metrics[0] + metrics[1]) // 2
    return group


def early_group(rng, name):
    """Noise in lanes 0 and 2 that ends early at two different nodes, codewords in 1 and 3."""
    for _ in range(50):
        group = pdcch_group(rng, name, 24, 0, [("early", 0x01, 0.0), ("pass", 0x03, 4.0),
                                               ("noise", 0x0F, 0.0), ("pass", 0x80, 4.0)],
                            threshold=0)
        ends = [end_node(case, 2) for case in group.lane_cases]
        if ends[0] is not None and ends[2] is not None and ends[0] != ends[2]:
            return group
    raise RuntimeError(f"{name}: no lanes ended early at different nodes")


def perf_escalated_group(rng):
    """A 140-bit DCI at AL4, one lane, that fails at two paths and passes at eight. Of a few
    channels the one whose two-path decode ends latest is kept, so the timed pair is a long one."""
    code = build_code(MAX_DCI, 2)
    rnti = [int(r) for r in rng.integers(1, 1 << 16, MAX_RNTI)]
    best = None
    for _ in range(24):
        case = pdcch_lane(rng, "perf_escalated_lane0", MAX_DCI, 2, rnti, 0x01, "fail_pass8", 0.0,
                          [0x01])
        end = end_node(case, 2)
        end = len(program_of(case)) if end is None else end
        if best is None or end > best[0]:
            best = (end, case)
    case = best[1]
    if code.n_size != 512:
        raise RuntimeError("perf_escalated: the code is not N = 512")
    return Group("perf_escalated", PATH_METRIC_LIMIT, 1, [case], perf=1)


def group_cases(seed):
    rng = named_rng("decode-lanes", seed)
    groups = []

    # LANE COUNTS
    groups.append(pdcch_group(rng, "lanes1_n512", MAX_DCI, 2, [("pass", 0x05, 2.0)]))
    groups.append(pdcch_group(rng, "lanes2_n256", 60, 1, [("noise", 0x0F, 0.0),
                                                          ("pass", 0x30, 2.0)]))
    groups.append(pdcch_group(rng, "lanes4_n128", 40, 0, [("pass", 0x01, 4.0),
                                                          ("fail_pass8", 0x02, 2.0),
                                                          ("pass", 0xFF, 4.0),
                                                          ("noise", 0x10, 0.0)]))
    groups.append(pdcch_group(rng, "short_n128", 40, 0, [("pass", 0x03, 4.0),
                                                         ("noise", 0x0C, 0.0)]))
    groups.append(pdcch_group(rng, "short_n256", 60, 1, [("fail", 0x41, -1.0)]))

    # EARLY ENDS
    groups.append(early_group(rng, "early_ends"))

    # WIDE NODES
    groups.append(pdcch_group(rng, "rate1_spc_n128", 76, 0, [("pass", 0x01, 9.0),
                                                             ("fail_pass8", 0x06, 6.0),
                                                             ("noise", 0x08, 0.0),
                                                             ("pass", 0xF0, 9.0)]))
    groups.append(pdcch_group(rng, "al1_a84_k108", 84, 0, [("pass", 0x11, 10.0),
                                                           ("fail_pass8", 0x22, 8.0),
                                                           ("fail", 0x44, 4.0),
                                                           ("pass", 0x88, 10.0)]))
    groups.append(tiled_group(rng, "tiled_rate1_spc",
                              [(RATE0, 32), (SPC, 32), (REP, 32), (RATE1, 32)], 12,
                              ["pass", "fail", "pass", "noise"]))

    # MEMBERS
    groups.append(pdcch_group(rng, "merged_members", 60, 1,
                              [("pass", 0x03, 3.0, [0x01, 0x02, 0x03], 0),
                               ("pass", 0x0C, 3.0, [0x04, 0x08, 0x0C], 3)]))

    # THRESHOLDS
    groups.append(pdcch_group(rng, "threshold_zero", 40, 0, [("zero", 0x01, 0.0),
                                                             ("noise", 0x02, 0.0),
                                                             ("pass", 0x04, 4.0),
                                                             ("zero", 0x08, 0.0)], threshold=0))
    groups.append(threshold_between(pdcch_group(rng, "threshold_between", 40, 0,
                                                [("noise", 0x01, 0.0), ("noise", 0x02, 0.0),
                                                 ("fail", 0x04, -1.0), ("noise", 0x08, 0.0)])))
    groups.append(threshold_between(pdcch_group(rng, "threshold_equal", 60, 1,
                                                [("noise", 0x01, 0.0), ("fail", 0x02, -2.0)]),
                                    equal=True))
    groups.append(pdcch_group(rng, "escalate_lanes123", 60, 0, [("pass", 0x01, 6.0),
                                                                ("fail_pass8", 0x02, 4.0),
                                                                ("fail", 0x04, 1.0),
                                                                ("fail_pass8", 0x08, 4.0)]))
    groups.append(pdcch_group(rng, "escalate_lane1_n256", 60, 1, [("pass", 0x01, 2.0),
                                                                  ("fail_pass8", 0x02, 0.0)]))

    # PERF
    groups.append(perf_escalated_group(rng))
    groups.append(pdcch_group(rng, "perf_four_lane", 40, 0, [("pass", 0x01, 4.0),
                                                             ("pass", 0x02, 4.0),
                                                             ("pass", 0x04, 4.0),
                                                             ("pass", 0x08, 4.0)], perf=2))

    # BACK TO BACK
    # A two-path decode right after another one, or right after an escalation, with a different
    # lane count
    for name in ("lanes4_n128", "threshold_zero", "perf_four_lane"):
        next(group for group in groups if group.name == name).gap = 0
    order = [group.name for group in groups]
    groups.insert(order.index("lanes2_n256"), groups.pop(order.index("lanes4_n128")))
    order = [group.name for group in groups]
    groups.insert(order.index("merged_members") + 1, groups.pop(order.index("threshold_zero")))

    # RANDOM
    pairs = allowed_pairs()
    for number in range(RANDOM_GROUPS):
        dci_size, al_log2 = pairs[int(rng.integers(len(pairs)))]
        lanes = min(4, 512 // build_code(dci_size, al_log2).n_size)
        specs = []
        for _ in range(int(rng.integers(1, lanes + 1))):
            want = "noise" if rng.random() < 0.2 else "any"
            specs.append((want, int(rng.integers(1, 256)), float(rng.uniform(-3.0, 6.0))))
        threshold = int(rng.choice([0, PATH_METRIC_LIMIT, int(rng.integers(0, 4096))]))
        group = pdcch_group(rng, f"lanes_{number}", dci_size, al_log2, specs, threshold)
        group.gap = 6
        groups.append(group)
    return groups


# EARLY REJECTION

def info_nodes(case):
    return [j for j, node in enumerate(program_of(case)) if node.kind != RATE0]


def node_offsets(case):
    """Accumulated offset of the eight-path decode after each node, without rejection."""
    saved = case.early_reject
    case.early_reject = 0
    offsets = [int(model_result(case, 8, count).offset)
               for count in range(1, len(program_of(case)) + 1)]
    case.early_reject = saved
    return offsets


def ratio_limit(base, soft_sum_value):
    return (int(base) * int(soft_sum_value)) >> RATIO_BITS


def threshold_for(limit, soft_sum_value):
    """The BASE below all ones whose limit floor(BASE * S / 2^16) at SLOPE 0 is exactly limit."""
    if not 0 <= limit < soft_sum_value <= SOFT_SUM_LIMIT:
        raise RuntimeError(f"no threshold gives limit {limit} with S = {soft_sum_value}")
    threshold = -(-(limit << RATIO_BITS) // soft_sum_value)
    if threshold >= REJECT_OFF or ratio_limit(threshold, soft_sum_value) != limit:
        raise RuntimeError(f"no threshold gives limit {limit} with S = {soft_sum_value}")
    return threshold


def spare_soft_sum(rng, limit):
    """An S over limit with which some threshold below all ones gives exactly limit."""
    for _ in range(64):
        soft_sum_value = int(rng.integers(limit + 1, SOFT_SUM_LIMIT + 1))
        try:
            threshold_for(limit, soft_sum_value)
            return soft_sum_value
        except RuntimeError:
            continue
    raise RuntimeError(f"no S fits limit {limit}")


def set_limit(case, limit, soft_sum_value):
    return case.reject(1, threshold_for(limit, soft_sum_value), soft_sum_value)


def expect_reject(case, node):
    """The model must reject the decode at the end of exactly this node, or not at all for -1."""
    found = model_result(case).reject_node
    if found != node:
        raise RuntimeError(f"{case.name}: the model rejects at node {found}, not {node}")
    return case


def rising_nodes(case):
    """Information nodes at whose end the offset is above its value at the previous node end."""
    offsets = node_offsets(case)
    rising = []
    before = 0
    for j in info_nodes(case):
        if offsets[j] > before:
            rising.append(j)
        before = offsets[j]
    return rising, offsets


def passive_reject(rng, case):
    """Rejection fields that must not reject: the bit clear under any threshold and S, the bit set
    with the threshold all ones, or the bit set with a limit at or above the final offset."""
    offset = int(model_result(case).offset)
    draw = rng.random()
    slope = int(rng.choice([0, FIELD_ONES, int(rng.integers(0, 1 << 16))]))
    if draw < 0.4 or offset >= SOFT_SUM_LIMIT - 2:
        case.reject(0, int(rng.integers(0, 1 << 16)), int(rng.integers(0, 1 << 16)), slope)
    elif draw < 0.5:
        case.reject(1, REJECT_OFF, int(rng.integers(0, 1 << 16)), slope)
    else:
        limit = min(offset + int(rng.choice([0, 1, int(rng.integers(0, 256))])),
                    SOFT_SUM_LIMIT - 2)
        set_limit(case, limit, spare_soft_sum(rng, limit))
        case.reject_slope = slope
    return expect_reject(case, -1)


def twin_of(case, name, perf=0):
    twin = copy.copy(case)
    twin.name = name
    twin.perf = perf
    twin.needs = 0
    return twin


def reject_cases(rng, timed):
    """Eight-path decodes that the model rejects, or must not reject, at chosen node ends."""
    cases = []

    # FIRST NODE END
    for _ in range(100):
        case = pdcch_case(rng, "reject_first_node", 40, 2, 0.0, send=False)
        first = info_nodes(case)[0]
        offsets = node_offsets(case)
        if offsets[first] > 0:
            break
    else:
        raise RuntimeError("reject_first_node: no offset at the first node end")
    cases.append(expect_reject(set_limit(case, offsets[first] - 1, case.values_sum), first))

    # PARTWAY, ONE MEMBER AND THREE MERGED
    case = pdcch_case(rng, "reject_partway", 60, 3, 0.0, send=False)
    rising, offsets = rising_nodes(case)
    node = rising[len(rising) // 2]
    cases.append(expect_reject(set_limit(case, offsets[node] - 1, case.values_sum), node))
    case = pdcch_case(rng, "reject_merged_members", 40, 1, 0.0, send=False, union_mask=0x03,
                      members=[0x01, 0x02, 0x03])
    rising, offsets = rising_nodes(case)
    node = rising[len(rising) // 3]
    cases.append(expect_reject(set_limit(case, offsets[node] - 1, case.values_sum), node))

    # LAST NODE END, WITH A PATH THAT PASSES THE CRC
    # The smallest DCI at AL1 ends with an SPC node, whose parity penalty can raise the offset at
    # the last node end. Most codes end with a RATE1 node, which never does on the best path.
    for _ in range(400):
        case = pdcch_case(rng, "reject_last_node_pass", 12, 0, float(rng.uniform(-2.0, 3.0)))
        plain = model_result(case)
        rising, offsets = rising_nodes(case)
        last = info_nodes(case)[-1]
        if not plain.early_end and any(int(a) for a in plain.alive) and rising[-1:] == [last]:
            break
    else:
        raise RuntimeError("reject_last_node_pass: no passing decode whose offset rises last")
    cases.append(expect_reject(set_limit(case, offsets[last] - 1, case.values_sum), last))

    # REJECTED AND DEAD AT ONE NODE END
    for _ in range(400):
        case = random_code_case(rng, "reject_and_dead", 7, 10.0, 40.0, send=False,
                                crc_early=True)
        node = end_node(case, 8)
        rising, offsets = rising_nodes(case)
        if node is not None and node in rising:
            break
    else:
        raise RuntimeError("reject_and_dead: no early end at a node where the offset rises")
    limit = offsets[node] - 1
    cases.append(expect_reject(set_limit(case, limit, spare_soft_sum(rng, limit)), node))

    # THRESHOLDS 0, ALL ONES AND ONE BELOW, THE BIT CLEAR
    case = pdcch_case(rng, "reject_threshold_zero", 24, 0, 0.0, send=False)
    case.reject(1, 0, case.values_sum)
    if not model_result(case).rejected:
        raise RuntimeError("reject_threshold_zero: not rejected")
    cases.append(case)
    clear = pdcch_case(rng, "reject_bit_clear", 60, 1, 0.0, send=False)
    offset = int(model_result(clear).offset)
    soft_sum_value = max(1, offset // 2)  # the limit of 0xFFFE is S - 1 here
    cases.append(expect_reject(clear.reject(0, 0, soft_sum_value), -1))
    case = twin_of(clear, "reject_threshold_off").reject(1, REJECT_OFF, soft_sum_value)
    case.twin = clear.name
    cases.append(expect_reject(case, -1))
    case = twin_of(clear, "reject_threshold_fffe").reject(1, REJECT_OFF - 1, soft_sum_value)
    if not model_result(case).rejected:
        raise RuntimeError("reject_threshold_fffe: not rejected")
    cases.append(case)

    # ALL-ZERO VALUES, S = 0
    case = pdcch_case(rng, "reject_zero_values", 40, 2, 0.0, union_mask=0x01, members=[0x01],
                      zero_llr=True)
    cases.append(expect_reject(case.reject(1, int(rng.integers(1, REJECT_OFF)), 0), -1))
    case = twin_of(case, "reject_zero_values_t0").reject(1, 0, 0)
    cases.append(expect_reject(case, -1))

    # A LIMIT EQUAL TO THE FINAL OFFSET AND ONE BELOW IT
    offset = int(model_result(timed).offset)
    case = twin_of(timed, "reject_tight_limit")
    case.twin = timed.name
    cases.append(expect_reject(set_limit(case, offset, spare_soft_sum(rng, offset)), -1))
    case = twin_of(timed, "reject_tight_over")
    rising, _ = rising_nodes(case)
    cases.append(expect_reject(set_limit(case, offset - 1, spare_soft_sum(rng, offset - 1)),
                               rising[-1]))
    return cases


def reject_groups(rng):
    """A four-lane two-path decode started with the bit and threshold 0, which no lane may heed,
    and escalations of its noise lanes, one rejected and one with its limit at its offset."""
    group = pdcch_group(rng, "reject_escalation", 40, 0,
                        [("noise", 0x03, 0.0, [0x01, 0x02, 0x03]), ("pass", 0x04, 4.0),
                         ("noise", 0x30, 0.0), ("fail_pass8", 0x80, 2.0)])
    group.early_reject = 1
    group.reject_base = 0
    group.reject_slope = 0
    group.soft_sum = int(rng.integers(1, SOFT_SUM_LIMIT + 1))
    lanes = group.lane_cases
    if not any(model_result(case, 2).offset > 0 for case in lanes):
        raise RuntimeError("reject_escalation: no two-path offset that threshold 0 would reject")
    for g in (0, 2, 3):
        if not escalates(model_result(lanes[g], 2), group.threshold):
            raise RuntimeError(f"reject_escalation: lane {g} does not escalate")
    rising, offsets = rising_nodes(lanes[0])
    lanes[0].soft_sum = lanes[0].values_sum
    boundary_at(lanes[0], rising[len(rising) // 2:], True)
    offset = int(model_result(lanes[2]).offset)
    expect_reject(set_limit(lanes[2], offset, lanes[2].values_sum), -1)
    passive_reject(rng, lanes[1])
    passive_reject(rng, lanes[3])
    return [group]


# BOUNDARY WITH SLOPE
SLOPES = sorted({int(round(64 * 1.25 ** step)) for step in range(50)} | {FIELD_ONES}, reverse=True)


def trajectory(case):
    """Offset and F_j at every node end of the decode without the test."""
    saved = case.early_reject
    case.early_reject = 0
    result = model_result(case)
    case.early_reject = saved
    return [int(v) for v in result.offsets], [int(v) for v in result.frozen]


def tight_pair(offsets, frozen, soft_sum_value, node, reject):
    """(BASE, SLOPE) with SLOPE above 0 that passes every node end before node and, at node,
    rejects with F_j but not with F_j + 1, or passes with F_j but not with F_j - 1."""
    scaled = offsets[node] << REJECT_SLOPE_FRACTION
    count = frozen[node]
    unit = soft_sum_value << REJECT_BASE_SHIFT
    for slope in SLOPES:
        if reject:
            base = (scaled - soft_sum_value * slope * count - 1) // unit
            tight = soft_sum_value * ((base << REJECT_BASE_SHIFT) + slope * (count + 1)) >= scaled
        else:
            if count == 0:
                return None
            base = -(-(scaled - soft_sum_value * slope * count) // unit)
            tight = soft_sum_value * ((base << REJECT_BASE_SHIFT) + slope * (count - 1)) < scaled
        if not tight or not 0 <= base < REJECT_OFF:
            continue
        earlier = [(o << REJECT_SLOPE_FRACTION) > soft_sum_value * ((base << REJECT_BASE_SHIFT)
                                                                   + slope * f)
                   for o, f in zip(offsets[:node], frozen[:node])]
        if not any(earlier):
            return base, slope
    return None


def boundary_at(case, nodes, reject):
    """Sets the first tight pair found at one of the node ends, and checks the model's verdict."""
    offsets, frozen = trajectory(case)
    for node in nodes:
        pair = tight_pair(offsets, frozen, case.soft_sum, node, reject)
        if pair is None:
            continue
        case.reject(1, pair[0], case.soft_sum, pair[1])
        found = model_result(case).reject_node
        if reject and found != node:
            raise RuntimeError(f"{case.name}: the model rejects at node {found}, not {node}")
        if not reject and 0 <= found <= node:
            raise RuntimeError(f"{case.name}: the model rejects at node {found}, by {node}")
        return node
    raise RuntimeError(f"{case.name}: no tight (BASE, SLOPE) at nodes {list(nodes)}")


def clear_twin(case, name):
    """The case with the bit clear, run first, and the named copy that must take as long."""
    clear = twin_of(case, f"{name}_clear")
    clear.reject(0, case.reject_base, case.soft_sum, case.reject_slope)
    twin = twin_of(case, name)
    twin.twin = clear.name
    return clear, twin


def boundary_cases(rng):
    cases = []

    # AFTER THE LARGEST RATE0 NODE
    # A noise decode whose first information node after a long RATE0 run raises the offset. One
    # pair rejects there within one SLOPE * S step, the other passes within one step, so an F_j
    # that misses or adds a single count of the RATE0 node gives the other verdict.
    for _ in range(200):
        case = pdcch_case(rng, "reject_after_rate0", int(rng.integers(12, 60)),
                          int(rng.integers(2, 5)), 0.0, send=False)
        case.soft_sum = case.values_sum
        program = program_of(case)
        counts = node_counts(case)
        offsets, frozen = trajectory(case)
        runs = [j for j in range(len(program) - 1) if program[j].kind == RATE0 and
                counts[j] >= 16 and program[j + 1].kind != RATE0 and
                offsets[j + 1] > offsets[j]]
        if not runs:
            continue
        node = max(runs, key=lambda j: counts[j]) + 1
        if tight_pair(offsets, frozen, case.soft_sum, node, True) and \
                tight_pair(offsets, frozen, case.soft_sum, node, False):
            break
    else:
        raise RuntimeError("reject_after_rate0: no decode with a tight pair after a RATE0 node")
    boundary_at(case, [node], True)
    cases.append(case)
    kept = twin_of(case, "reject_after_rate0_kept")
    boundary_at(kept, [node], False)
    if model_result(kept).reject_node < 0:
        clear, kept = clear_twin(kept, kept.name)
        cases.append(clear)
    cases.append(kept)

    # LAST NODE END WITH A PASSING PATH, BY SLOPE
    for _ in range(400):
        case = pdcch_case(rng, "reject_last_node_slope", 12, 0, float(rng.uniform(-2.0, 3.0)))
        case.soft_sum = case.values_sum
        plain = model_result(case)
        rising, _ = rising_nodes(case)
        last = info_nodes(case)[-1]
        if not plain.early_end and any(int(a) for a in plain.alive) and rising[-1:] == [last]:
            offsets, frozen = trajectory(case)
            if tight_pair(offsets, frozen, case.soft_sum, last, True):
                break
    else:
        raise RuntimeError("reject_last_node_slope: no passing decode with a tight pair last")
    boundary_at(case, [last], True)
    cases.append(case)

    # SLOPE 0, RANDOM BASE
    # The writer checks each verdict against release 1.2's ratio on the trajectory.
    for number in range(4):
        case = pdcch_case(rng, f"reject_slope_zero_{number}", int(rng.integers(12, 141)), 4,
                          float(rng.uniform(-6.0, 0.0)), send=rng.random() < 0.5)
        cases.append(case.reject(1, int(rng.integers(0, REJECT_OFF)), case.values_sum))

    # BASE ALL ONES WITH SLOPE ALL ONES, AND S = 0
    case = pdcch_case(rng, "reject_base_off_slope_ones", 60, 2, 0.0, send=False)
    clear, case = clear_twin(case.reject(1, REJECT_OFF, case.values_sum, FIELD_ONES),
                             "reject_base_off_slope_ones")
    cases += [clear, expect_reject(case, -1)]
    case = pdcch_case(rng, "reject_zero_values_slope", 40, 3, 0.0, union_mask=0x01,
                      members=[0x01], zero_llr=True)
    cases.append(expect_reject(case.reject(1, 0, 0, FIELD_ONES), -1))
    case = pdcch_case(rng, "reject_s_zero_noise", 40, 3, 0.0, send=False)
    case.reject(1, int(rng.integers(0, REJECT_OFF)), 0, int(rng.integers(0, 1 << 16)))
    rising, _ = rising_nodes(case)
    cases.append(expect_reject(case, rising[0]))

    # EXEMPT CODE, AL1 AT A = 84
    case = pdcch_case(rng, "reject_exempt_al1_a84", 84, 0, 0.0, send=False)
    if int(np.sum(node_counts(case))) >= 32:
        raise RuntimeError("reject_exempt_al1_a84: the code is not exempt")
    clear, case = clear_twin(case.reject(1, 0, case.values_sum, 0), "reject_exempt_al1_a84")
    cases += [clear, expect_reject(case, -1)]

    # WIDEST LIMIT
    # Largest S, BASE one below off and SLOPE all ones on the code with the most counted
    # positions, so the last limit needs more than 41 bits. A limit that wrapped would reject.
    case = pdcch_case(rng, "reject_widest_limit", 12, 4, -4.0, send=False)
    case.reject(1, REJECT_OFF - 1, SOFT_SUM_LIMIT, FIELD_ONES)
    widest = SOFT_SUM_LIMIT * (((REJECT_OFF - 1) << REJECT_BASE_SHIFT) +
                               FIELD_ONES * int(np.sum(node_counts(case))))
    if widest < 1 << 41 or widest >= 1 << 42:
        raise RuntimeError(f"reject_widest_limit: limit {widest:x} is not 42 bits wide")
    clear, case = clear_twin(case, "reject_widest_limit")
    cases += [clear, expect_reject(case, -1)]
    case = saturation_case(rng, "reject_widest_saturation")
    clear, case = clear_twin(case.reject(1, REJECT_OFF - 1, SOFT_SUM_LIMIT, FIELD_ONES),
                             "reject_widest_saturation")
    cases += [clear, expect_reject(case, -1)]
    return cases


# PBCH
def pbch_case(rng, name, es_n0_db, send=True, zero=False, members=(0x01,), floor=None):
    """A PBCH block through the model's encoder, channel and rate recovery, decoded with the
    zero preset and the single RNTI 0."""
    code = pbch_code()
    lmax64 = int(rng.integers(0, 2))
    cell_id = int(rng.integers(0, 1008))
    payload = random_payload(rng, lmax64)
    values = np.zeros(864, dtype=np.int64)
    if not zero:
        bits = encode_pbch(payload, cell_id, lmax64)
        received = transmit(bits, es_n0_db, rng) if send else noise_only(bits.size, es_n0_db,
                                                                           rng)
        values = quantize(received, es_n0_db)
    case = Case(name, code.n_log2, 32, code.kind, code.index, code.payload_rows, code.crc_offset,
                [0] * MAX_RNTI, 0x01, recover_fixed(code, values), list(members))
    if code.crc_offset != 0:
        raise RuntimeError(f"{name}: the PBCH code has offset {code.crc_offset:x}")
    case.prefrozen = code.prefrozen
    case.values_sum = soft_sum(values)
    case.soft_sum = case.values_sum
    case.pbch = 1
    case.pbch_floor = PBCH_FLOOR_RESET if floor is None else floor
    return case


def pbch_cases(rng):
    cases = []
    case = pbch_case(rng, "pbch_pass", 2.0, members=(0x01, 0x01))
    result = model_result(case)
    if result.early_end or not int(result.alive[0]) or case.soft_sum < PBCH_FLOOR_RESET:
        raise RuntimeError("pbch_pass: the block does not pass")
    cases.append(case)

    # FLOOR AT S AND ONE OVER S, THE SAME DECODE
    equal = twin_of(case, "pbch_floor_equal")
    equal.pbch_floor = equal.soft_sum
    under = twin_of(case, "pbch_floor_under")
    under.pbch_floor = under.soft_sum + 1
    under.twin = equal.name
    cases += [equal, under]

    # ALL-ZERO BLOCK, UNDER THE FLOOR AND WITH FLOOR 0
    case = pbch_case(rng, "pbch_all_zero", 0.0, zero=True)
    cases.append(case)
    case = twin_of(case, "pbch_all_zero_floor0")
    case.pbch_floor = 0
    cases.append(case)

    # NOISE, LOW SNR AND REJECTION
    for number in range(3):
        cases.append(pbch_case(rng, f"pbch_noise_{number}", -2.0, send=False))
    for number in range(6):
        cases.append(pbch_case(rng, f"pbch_snr_{number}", float(rng.uniform(-11.0, -7.0))))
    case = pbch_case(rng, "pbch_reject", -2.0, send=False)
    rising, offsets = rising_nodes(case)
    if rising:
        node = rising[len(rising) // 2]
        cases.append(expect_reject(set_limit(case, offsets[node] - 1, case.values_sum), node))
    case = pbch_case(rng, "pbch_passive_reject", 1.0)
    clear, case = clear_twin(case, "pbch_passive_reject")
    case.reject(1, REJECT_OFF - 1, case.soft_sum, FIELD_ONES)
    cases += [clear, expect_reject(case, -1)]
    return cases


def pbch_lane(rng, name, want, es_n0_db):
    for _ in range(400):
        case = pbch_case(rng, name, es_n0_db, send=want != "noise", zero=want == "zero", floor=0)
        # With the zero preset the all-zero word is a codeword, so a zero lane passes.
        if lane_fits(case, {"noise": "fail", "zero": "pass"}.get(want, want)):
            return case
    raise RuntimeError(f"{name}: no channel gave a {want} lane")


def pbch_groups(rng):
    """One-lane two-path decodes of PBCH blocks. Their floor is 0, so that the S of the lane
    plays no part."""
    groups = []
    for name, want, es_n0_db in (("pbch_two_path_pass", "pass", 1.0),
                                 ("pbch_two_path_escalate", "fail_pass8", -9.5),
                                 ("pbch_two_path_noise", "noise", -2.0),
                                 ("pbch_two_path_zero", "zero", 0.0)):
        group = Group(name, PATH_METRIC_LIMIT, 1, [pbch_lane(rng, f"{name}_lane0", want,
                                                             es_n0_db)])
        group.pbch = 1
        group.pbch_floor = 0
        groups.append(group)
    return groups


def allowed_pairs():
    return [(size, al_log2) for al_log2 in range(5) for size in range(1, 141)
            if info_size(size) <= rate_matched_size(al_log2)]


def build_cases(seed, count):
    rng = named_rng("decode", seed)
    cases = []

    # DIRECTED
    cases.append(pdcch_case(rng, "perf_n512_k164", 140, 2, 3.0, perf=1,
                            needs=NEED_CLONE | NEED_REUSE))
    cases.append(pdcch_case(rng, "all_zero_one_rnti", 40, 2, 0.0, union_mask=0x01, members=[0x01],
                            zero_llr=True))
    cases.append(random_code_case(rng, "clones_share_pointers", 6, 20.0, 30.0, info_fraction=0.5,
                                  first_info=True, needs=NEED_CLONE))
    cases.append(pdcch_case(rng, "slot_reuse", 60, 3, -1.0, needs=NEED_CLONE | NEED_REUSE))
    cases.append(pdcch_case(rng, "crc_kills_survivor", 40, 1, 1.0, union_mask=0x01,
                            members=[0x01, 0x03], needs=NEED_KILL))
    cases.append(random_code_case(rng, "all_dead_early_end", 7, 10.0, 40.0, send=False,
                                  crc_early=True, needs=NEED_EARLY))
    cases.append(pdcch_case(rng, "noise_one_rnti", 40, 4, -3.0, send=False, union_mask=0x01,
                            members=[0x01]))
    cases.append(saturation_case(rng, "metric_saturation"))
    cases.append(rerank_case(rng, "rerank_frozen_tail"))
    twin = [int(r) for r in rng.integers(1, 1 << 16, MAX_RNTI)]
    twin[5] = twin[2]
    cases.append(pdcch_case(rng, "two_rnti_match", 24, 2, 4.0, rnti=twin, union_mask=0x24,
                            members=[0x24, 0x04, 0x20, 0x01]))
    for n_log2 in range(5, 10):
        cases.append(random_code_case(rng, f"size_n{1 << n_log2}_clean", n_log2, 40.0, 10.0))
        cases.append(random_code_case(rng, f"size_n{1 << n_log2}_saturating", n_log2, 120.0,
                                      90.0))

    # FAST NODES
    cases.append(tiled_case(rng, "smallest_nodes",
                            [(RATE0, 4), (REP, 2), (RATE1, 1), (RATE0, 1), (SPC, 4), (RATE0, 4),
                             (SPC, 4), (REP, 4), (RATE1, 8)], 6, 30.0, 12.0,
                            [(RATE0, 0), (RATE1, 0), (REP, 1), (SPC, 2)], live=True))
    cases.append(tiled_case(rng, "largest_nodes_crc_in_rate1",
                            [(RATE0, 32), (REP, 32), (SPC, 32), (RATE1, 32)], 12, 30.0, 20.0,
                            [(RATE0, 5), (REP, 5), (SPC, 5), (RATE1, 5)], live=True))
    cases.append(pdcch_case(rng, "largest_rate0_smallest_dci", 1, 4, -2.0, union_mask=0x03,
                            members=[0x01, 0x02, 0x03]))
    cases.append(spc_parity_case(rng, "crc_in_spc_even", False))
    cases.append(spc_parity_case(rng, "crc_in_spc_odd", True))
    cases.append(tiled_case(rng, "rate1_splits_exceed_list", [(RATE0, 16), (SPC, 16), (RATE1, 32)],
                            16, 20.0, 16.0, [(SPC, 4), (RATE1, 5)], union_mask=0x0F, live=True))
    cases.append(pdcch_case(rng, "noise_eight_rnti", 60, 1, -3.0, send=False, union_mask=0xFF,
                            members=[0xFF, 0x01, 0x80, 0x3C]))
    cases.append(pdcch_case(rng, "all_zero_eight_rnti", 140, 4, 0.0, union_mask=0xFF,
                            members=[0xFF, 0x10], zero_llr=True))
    cases.extend(perf_cases(rng))

    # RANDOM
    pairs = allowed_pairs()
    for number in range(count):
        if number % 2:
            dci_size, al_log2 = pairs[int(rng.integers(len(pairs)))]
            es_n0_db = float(rng.uniform(-4.0, 4.0))
            cases.append(pdcch_case(rng, f"pdcch_{number}", dci_size, al_log2, es_n0_db,
                                    send=rng.random() < 0.8))
        else:
            n_log2 = int(rng.integers(5, 10))
            cases.append(random_code_case(rng, f"code_{number}", n_log2,
                                          float(rng.uniform(5.0, 60.0)),
                                          float(rng.uniform(5.0, 60.0)),
                                          send=rng.random() < 0.8))
    return cases


def write_case(out, case):
    """One case of the vector file. After the map line comes the node program, a line
    "nodes COUNT" and COUNT lines "KIND SIZE_LOG2 FIRST" (kind 0 RATE0, 1 RATE1, 2 REP, 3 SPC) in
    ascending first, each node line ending with F_node. The case line ends with needs and perf. A case with perf 1 is timed from the
    decoder's start to its verdict and the bench prints "PERF case=NAME cycles=...", with NAME the
    case name (perf_n512_k164, and perf_nN_kK_alL for the test plan's job). The ranks line gives
    RANK PAYLOAD of each final position, the rank before the final re-rank. The line "reject BIT
    BASE SLOPE S NODE TWIN" after the case line gives the start's rejection fields, the node at
    whose end the model rejects the decode (-1 for none) and the twin case, or "-". The line
    "pbch BIT FLOOR" follows it."""
    result = model_result(case)
    if rule_reject_node(case, result) != result.reject_node:
        raise RuntimeError(f"{case.name}: the model rejects at node {result.reject_node}, the rule "
                           f"at {rule_reject_node(case, result)}")
    n_size = 1 << case.n_log2
    out.write(f"case {case.name} {case.n_log2} {case.dci_size} {case.crc_offset:x} "
              f"{case.union_mask:x} {case.needs} {case.perf}\n")
    out.write(f"reject {case.early_reject} {case.reject_base:x} {case.reject_slope:x} "
              f"{case.soft_sum} {result.reject_node} {case.twin or '-'}\n")
    out.write(f"pbch {case.pbch} {case.pbch_floor}\n")
    out.write("rnti " + " ".join(f"{r:x}" for r in case.rnti) + "\n")
    out.write("map " + " ".join(f"{int(case.kind[p])} {int(case.index[p])}"
                                for p in range(n_size)) + "\n")
    program = program_of(case)
    out.write(f"nodes {len(program)}\n")
    for node, count in zip(program, node_counts(case)):
        out.write(f"{node.kind} {node.size_log2} {node.first} {count}\n")
    out.write(f"rows {len(case.rows)} " + " ".join(f"{int(r):x}" for r in case.rows) + "\n")
    out.write("llr " + " ".join(f"{int(v) & 0xFF:x}" for v in case.llr) + "\n")
    paths = len(result.metrics)
    out.write(f"final {int(result.early_end)} {int(result.offset)} {paths} " +
              " ".join(f"{int(m)} {int(a):x}" for m, a in zip(result.metrics, result.alive)) + "\n")
    out.write("ranks " + " ".join(f"{int(r)} {payload_word(p, case.dci_size):x}"
                                  for r, p in zip(result.order, result.payloads)) + "\n")
    write_members(out, case, result)
    return result


def payload_word(bits, dci_size):
    word = 0
    for j, bit in enumerate(bits[:dci_size]):
        word |= int(bit) << j
    return word


def write_members(out, case, result):
    """Each member line ends with the rejected flag. Every member of a rejected decode fails with
    payload 0, confidence 0, RNTI fields 0 and min(65535, offset) as its metric."""
    out.write(f"members {len(case.members)}\n")
    rejected = bool(getattr(result, "rejected", False))
    for mask in case.members:
        record = select_member(result, mask if floor_passed(case) else 0, case.rnti,
                               case.dci_size)
        payload = 0
        if record.outcome == PASS:
            for j, bit in enumerate(record.payload):
                payload |= int(bit) << j
        if rejected:
            metric = min(PATH_METRIC_LIMIT, int(result.offset))
            if record.outcome == PASS or record.metric != metric:
                raise RuntimeError(f"{case.name}: rejected member {mask:x} is not a FAIL with the "
                                   "offset as its metric")
            out.write(f"member {mask:x} 0 0 0 0 {metric} 0 {0:040x} 1\n")
            continue
        out.write(f"member {mask:x} {int(record.outcome == PASS)} {record.multiple_match} "
                  f"{record.rnti_index} {record.rnti_value:x} {record.metric} "
                  f"{record.confidence} {payload:040x} 0\n")


def write_group(out, group):
    """One two-path decode. The group line gives the threshold, the lane count, lane_valid and
    perf (1 for the escalated candidate, 2 for the four-lane decode), then the rejection fields
    of the two-path start. A used lane has a line
    "lane G ESCALATE", its values and eight-path expectations as a case, a line "two EARLY OFFSET
    PATHS" with METRIC ALIVE RANK PAYLOAD by final position, and its members at two paths. An
    unused lane has a line "idle G MASK COUNT" and the values written to its part of the half."""
    out.write(f"group {group.name} {group.threshold} {group.lanes} {group.lane_valid():x} "
              f"{group.perf} {group.early_reject} {group.reject_base:x} {group.reject_slope:x} "
              f"{group.soft_sum} {group.pbch} {group.pbch_floor}\n")
    escalated = 0
    for g, case in enumerate(group.lane_cases):
        if case is None:
            out.write(f"idle {g} {group.idle_masks[g]:x} {len(group.idle_llr[g])}\n")
            out.write("llr " + " ".join(f"{int(v) & 0xFF:x}" for v in group.idle_llr[g]) + "\n")
            continue
        two = model_result(case, 2)
        escalate = escalates(two, group.threshold)
        escalated += int(escalate)
        out.write(f"lane {g} {int(escalate)}\n")
        write_case(out, case)
        out.write(f"two {int(two.early_end)} {int(two.offset)} {len(two.metrics)} " +
                  " ".join(f"{int(m)} {int(a):x} {int(r)} {payload_word(p, case.dci_size):x}"
                           for m, a, r, p in zip(two.metrics, two.alive, two.order,
                                                 two.payloads)) + "\n")
        write_members(out, case, two)
    return escalated


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="vector file to write")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=100, help="random cases after the directed")
    args = parser.parse_args()
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    cases = build_cases(args.seed, args.count)
    groups = group_cases(args.seed)

    # Every decode above gets rejection fields that must not reject it, and the rejection cases
    # follow them all, so that the decodes above keep their order and their cycle counts.
    passive = named_rng("decode-reject-fields", args.seed)
    for case in cases:
        passive_reject(passive, case)
    for group in groups:
        group.early_reject = int(passive.integers(0, 2))
        group.reject_base = int(passive.integers(0, 1 << 16))
        group.reject_slope = int(passive.integers(0, 1 << 16))
        group.soft_sum = int(passive.integers(0, 1 << 16))
        for case in group.lane_cases:
            if case is not None:
                passive_reject(passive, case)
    rejecting = named_rng("decode-reject", args.seed)
    timed = next(case for case in cases if case.name == "perf_n512_k164")
    extra = reject_cases(rejecting, timed) + reject_groups(rejecting)
    extra += boundary_cases(named_rng("decode-boundary", args.seed))
    pbch = named_rng("decode-pbch", args.seed)
    extra += pbch_cases(pbch) + pbch_groups(pbch)

    # Two-path decodes and their escalations run between eight-path cases, so that each kind of
    # decode follows the other.
    items = []
    remaining = list(cases)
    for group in groups:
        for _ in range(group.gap):
            if remaining:
                items.append(remaining.pop(0))
        items.append(group)
    items += remaining + extra

    passes = 0
    early = 0
    rejected = 0
    escalated = 0
    with open(args.out + ".tmp", "w") as out:
        for item in items:
            if isinstance(item, Group):
                escalated += write_group(out, item)
                continue
            result = write_case(out, item)
            early += int(result.early_end)
            rejected += int(result.rejected)
            passes += int(any(int(a) for a in result.alive))
        out.write("done\n")
    os.replace(args.out + ".tmp", args.out)
    case_count = sum(1 for item in items if not isinstance(item, Group))
    print(f"gen_decode: {case_count} cases, {passes} with a live path, {early} ended early, "
          f"{rejected} rejected, {len(items) - case_count} two-path decodes with {escalated} "
          f"escalated lanes")


if __name__ == "__main__":
    main()
