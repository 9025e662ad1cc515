#!/usr/bin/env python3
"""Writes the decode unit bench's vectors, with expectations from the reference model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from rwb_model.channel import named_rng, quantize, transmit  # noqa: E402
from rwb_model.construct import CRC, FROZEN, PAYLOAD, build_code  # noqa: E402
from rwb_model.crc import rnti_mask_word  # noqa: E402
from rwb_model.decoder import DecodeResult, list_decode  # noqa: E402
from rwb_model.encode import encode_dci, polar_transform  # noqa: E402
from rwb_model.job import select_member  # noqa: E402
from rwb_model.layout import PASS  # noqa: E402
from rwb_model.rate_recovery import recover_fixed  # noqa: E402
from rwb_model.tables import reliability_sequence  # noqa: E402

MAX_RNTI = 8
PAYLOAD_BITS = 160
LLR_LIMIT = 127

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


def model_result(case):
    masks = np.array([rnti_mask_word(r) for r in case.rnti], dtype=np.int64)
    metrics, alive, payloads, offset, early_end, order = list_decode(
        case.llr.astype(np.float64), case.n_log2, case.kind, case.index, case.rows,
        case.crc_offset, masks, case.union_mask, case.dci_size, False)
    return DecodeResult(metrics, alive, payloads, offset, early_end, order)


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
        order = reliability_sequence(n_size)
        pool = order[-min(n_size, info_count + info_count // 3):]
        positions = np.sort(rng.choice(pool, info_count, replace=False))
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
    if not zero_llr:
        bits = encode_dci(rng.integers(0, 2, dci_size), rnti[sender], al_log2)
        received = transmit(bits, es_n0_db, rng) if send else \
            np.sqrt(10.0 ** (-es_n0_db / 10.0) / 2.0) * rng.standard_normal(bits.size)
        llr = recover_fixed(code, quantize(received, es_n0_db))
    members = members if members is not None else random_members(rng, union_mask)
    return Case(name, code.n_log2, dci_size, code.kind, code.index, code.payload_rows,
                code.crc_offset, rnti, union_mask, llr, members, needs, perf)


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

    # RANDOM
    sizes = [(12, 0), (20, 1), (40, 1), (40, 2), (60, 2), (100, 3), (140, 2), (70, 4), (1, 0)]
    for number in range(count):
        if number % 2:
            dci_size, al_log2 = sizes[int(rng.integers(len(sizes)))]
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
    result = model_result(case)
    n_size = 1 << case.n_log2
    out.write(f"case {case.name} {case.n_log2} {case.dci_size} {case.crc_offset:x} "
              f"{case.union_mask:x} {case.needs} {case.perf}\n")
    out.write("rnti " + " ".join(f"{r:x}" for r in case.rnti) + "\n")
    out.write("map " + " ".join(f"{int(case.kind[p])} {int(case.index[p])}"
                                for p in range(n_size)) + "\n")
    out.write(f"rows {len(case.rows)} " + " ".join(f"{int(r):x}" for r in case.rows) + "\n")
    out.write("llr " + " ".join(f"{int(v) & 0xFF:x}" for v in case.llr) + "\n")
    paths = len(result.metrics)
    out.write(f"final {int(result.early_end)} {int(result.offset)} {paths} " +
              " ".join(f"{int(m)} {int(a):x}" for m, a in zip(result.metrics, result.alive)) + "\n")
    out.write(f"members {len(case.members)}\n")
    for mask in case.members:
        record = select_member(result, mask, case.rnti, case.dci_size)
        payload = 0
        if record.outcome == PASS:
            for j, bit in enumerate(record.payload):
                payload |= int(bit) << j
        out.write(f"member {mask:x} {int(record.outcome == PASS)} {record.multiple_match} "
                  f"{record.rnti_index} {record.rnti_value:x} {record.metric} "
                  f"{record.confidence} {payload:040x}\n")
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="vector file to write")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=100, help="random cases after the directed")
    args = parser.parse_args()
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    cases = build_cases(args.seed, args.count)
    passes = 0
    early = 0
    with open(args.out + ".tmp", "w") as out:
        for case in cases:
            result = write_case(out, case)
            early += int(result.early_end)
            passes += int(any(int(a) for a in result.alive))
        out.write("done\n")
    os.replace(args.out + ".tmp", args.out)
    print(f"gen_decode: {len(cases)} cases, {passes} with a live path, {early} ended early")


if __name__ == "__main__":
    main()
