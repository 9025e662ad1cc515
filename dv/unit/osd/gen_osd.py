#!/usr/bin/env python3
"""Writes the OSD unit bench's vectors, with expectations from the reference model.

The file holds one block of lines per attempt and ends with a line ``done``.
Numbers are decimal unless marked hex. Every line starts with its keyword, and
later versions only add fields at the end of a line.

``attempt NAME DCI_SIZE AL_LOG2 N_LOG2 MESSAGE_BITS``
    Starts an attempt. MESSAGE_BITS is ``M_b = A + 8``.
``params CRC_OFFSET RM_MODE N_LOG2 E K A_PADDED DCI_SIZE AL_LOG2``
    The ``code_params_t`` fields. CRC_OFFSET is hex, RM_MODE is the
    ``rm_mode_e`` value (0 repetition, 1 puncturing, 2 shortening).
``info K POS KIND INDEX ...``
    K triples in ascending POS, the information positions with their
    ``pos_kind_e`` (0 frozen, 1 payload, 2 CRC) and index, as construction
    writes ``info_pos`` and ``info_kind``. Padding bits are FROZEN.
``crc_rows 16 ROW_0 ... ROW_15``
    Hex, 56 bits each. Bit k of row t is bit t of ``r_k``, and bits at and
    above DCI_SIZE are 0.
``llr N V_0 ... V_(N-1)``
    The channel LLRs after rate recovery, 8-bit two's complement in hex.
``start THRESHOLD FLOOR ATTEMPT_MASK RNTI_0 ... RNTI_7``
    THRESHOLD and FLOOR (decimal) of the acceptance table entry of the
    attempt's class, then the attempt's ``osd_start_t`` fields: the attempt
    mask and the eight RNTI values hex.
``total TOTAL``
    Sum of the reliabilities over the transmitted positions.
``sorted N J_0 ... J_(N-1)``
    The positions by descending reliability, ties by ascending position.
``pivots M_b ROW COLUMN ...``
    M_b pairs in the order the pivots are found, each the transform row p
    and its column ``b_p``.
``result RNTI_INDEX PASS SCORE PAYLOAD CRC_OK FLIP``
    One line per attempt RNTI in ascending index. SCORE is the winning score
    before the acceptance test, PAYLOAD the winning message's payload bits
    in hex (bit k is ``a_k``), CRC_OK 1 when its free bits match, and FLIP
    -1 for order 0 or else the transform row flipped.
``end``
    Ends the attempt.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from rwb_model.channel import named_rng, noise_only, quantize, transmit  # noqa: E402
from rwb_model.construct import PUNCTURING, REPETITION, build_code, info_size  # noqa: E402
from rwb_model.construct import rate_matched_size  # noqa: E402
from rwb_model.encode import encode_dci  # noqa: E402
from rwb_model.osd import OSD_MAX_DCI_SIZE, attempt, build_osd_code  # noqa: E402
from rwb_model.rate_recovery import recover_fixed  # noqa: E402

MAX_RNTI = 8
CRC_ROWS = 16
RM_CODES = {REPETITION: 0, PUNCTURING: 1}
RM_SHORTENING = 2
THRESHOLD_CHOICES = [0, 2000, 6000, 12000, 20000, 40000, 65535]


class Case:
    def __init__(self, name, dci_size, al_log2, llr, rnti, attempt_mask, threshold, floor):
        self.name = name
        self.dci_size = dci_size
        self.al_log2 = al_log2
        self.llr = np.asarray(llr, dtype=np.int64)
        self.rnti = [int(r) for r in rnti]
        self.attempt_mask = int(attempt_mask)
        self.threshold = int(threshold)
        self.floor = int(floor)


def eligible_pairs():
    return [(a, al) for a in range(1, OSD_MAX_DCI_SIZE + 1) for al in range(5)
            if info_size(a) <= rate_matched_size(al)]


def random_rntis(rng):
    return [int(r) for r in rng.integers(1, 1 << 16, MAX_RNTI)]


def pdcch_case(rng, name, dci_size, al_log2, es_n0_db, send=True, rnti=None, attempt_mask=None,
               sender=None, threshold=None, floor=None, soft=None):
    """A DCI (or noise) through the model's encoder, quantizer and rate recovery."""
    code = build_code(dci_size, al_log2)
    rnti = rnti if rnti is not None else random_rntis(rng)
    attempt_mask = attempt_mask if attempt_mask is not None else int(rng.integers(1, 256))
    if sender is None:
        sender = int(rng.choice([r for r in range(MAX_RNTI) if (attempt_mask >> r) & 1]))
    if soft is None:
        if send:
            bits = encode_dci(rng.integers(0, 2, dci_size).astype(np.uint8), rnti[sender], al_log2)
            received = transmit(bits, es_n0_db, rng)
        else:
            received = noise_only(code.e_size, es_n0_db, rng)
        soft = quantize(received, es_n0_db)
    llr = recover_fixed(code, soft)
    if threshold is None:
        threshold = THRESHOLD_CHOICES[int(rng.integers(len(THRESHOLD_CHOICES)))]
    if floor is None:
        floor = int(rng.integers(0, 400)) if rng.random() < 0.3 else 0
    return Case(name, dci_size, al_log2, llr, rnti, attempt_mask, threshold, floor)


def tie_case(rng, name, dci_size, al_log2):
    """Soft values of two magnitudes only, so most reliabilities tie."""
    code = build_code(dci_size, al_log2)
    soft = rng.choice([-9, -3, 3, 9], code.e_size) * np.where(rng.random(code.e_size) < 0.85, 1, -1)
    rnti = random_rntis(rng)
    return pdcch_case(rng, name, dci_size, al_log2, 0.0, rnti=rnti, attempt_mask=0xFF,
                      soft=soft.astype(np.int64), threshold=65535, floor=0)


def codeword_tie_case(rng, name, dci_size, al_log2):
    """A clean codeword at one magnitude, so the sort falls back to position order entirely."""
    code = build_code(dci_size, al_log2)
    rnti = random_rntis(rng)
    bits = encode_dci(rng.integers(0, 2, dci_size).astype(np.uint8), rnti[0], al_log2)
    soft = 7 * (1 - 2 * bits.astype(np.int64))
    return pdcch_case(rng, name, dci_size, al_log2, 0.0, rnti=rnti, attempt_mask=0x01, soft=soft,
                      threshold=0, floor=1)


def build_cases(seed, count):
    rng = named_rng("osd", seed)
    cases = []

    # DIRECTED
    cases.append(pdcch_case(rng, "clean_a40_al2", 40, 2, 6.0, attempt_mask=0x01, sender=0,
                            threshold=65535, floor=1))
    cases.append(pdcch_case(rng, "all_zero_floor", 40, 2, 0.0, attempt_mask=0xFF,
                            soft=np.zeros(rate_matched_size(2), dtype=np.int64),
                            threshold=65535, floor=1))
    cases.append(pdcch_case(rng, "all_zero_no_floor", 24, 0, 0.0, attempt_mask=0xFF,
                            soft=np.zeros(rate_matched_size(0), dtype=np.int64),
                            threshold=65535, floor=0))
    cases.append(tie_case(rng, "ties_a32_al1", 32, 1))
    cases.append(tie_case(rng, "ties_a56_al4", 56, 4))
    cases.append(codeword_tie_case(rng, "ties_codeword_a12_al0", 12, 0))
    cases.append(codeword_tie_case(rng, "ties_codeword_a56_al3", 56, 3))
    cases.append(pdcch_case(rng, "noise_a40_al4", 40, 4, -8.0, send=False, attempt_mask=0xFF,
                            threshold=65535, floor=0))
    cases.append(pdcch_case(rng, "threshold_reject_a40_al1", 40, 1, 0.0, attempt_mask=0x01,
                            sender=0, threshold=0, floor=0))
    cases.append(pdcch_case(rng, "saturated_a56_al4", 56, 4, 10.0, attempt_mask=0x81, sender=7,
                            threshold=65535, floor=0))
    twin = random_rntis(rng)
    twin[6] = twin[1]
    cases.append(pdcch_case(rng, "two_rnti_match", 20, 1, 8.0, rnti=twin, attempt_mask=0x42,
                            sender=1, threshold=65535, floor=0))

    # EVERY ELIGIBLE PAIR
    for dci_size, al_log2 in eligible_pairs():
        es_n0_db = float(rng.uniform(-1.0, 5.0)) - 3.0 * al_log2
        cases.append(pdcch_case(rng, f"pair_a{dci_size}_al{al_log2}", dci_size, al_log2, es_n0_db,
                                send=rng.random() < 0.85))

    # RANDOM
    pairs = eligible_pairs()
    for number in range(count):
        dci_size, al_log2 = pairs[int(rng.integers(len(pairs)))]
        es_n0_db = float(rng.uniform(-3.0, 6.0)) - 3.0 * al_log2
        cases.append(pdcch_case(rng, f"random_{number}", dci_size, al_log2, es_n0_db,
                                send=rng.random() < 0.7))
    return cases


def table_lines(dci_size, al_log2):
    osd_code = build_osd_code(dci_size, al_log2)
    code = osd_code.code
    mode = RM_CODES.get(code.mode, RM_SHORTENING)
    lines = [f"params {code.crc_offset:x} {mode} {code.n_log2} {code.e_size} {code.k_size} "
             f"{code.a_padded} {code.dci_size} {code.al_log2}"]
    info = [f"{int(p)} {int(code.kind[p])} {int(code.index[p])}" for p in code.info_positions]
    lines.append(f"info {len(info)} " + " ".join(info))
    rows = []
    for t in range(CRC_ROWS):
        row = 0
        for k in range(dci_size):
            row |= ((int(code.payload_rows[k]) >> t) & 1) << k
        rows.append(f"{row:x}")
    lines.append(f"crc_rows {CRC_ROWS} " + " ".join(rows))
    return lines


def write_case(out, case):
    osd_code = build_osd_code(case.dci_size, case.al_log2)
    code = osd_code.code
    result = attempt(osd_code, case.llr, case.rnti, case.attempt_mask, case.threshold, case.floor)
    out.write(f"attempt {case.name} {case.dci_size} {case.al_log2} {code.n_log2} "
              f"{osd_code.message_bits}\n")
    for line in table_lines(case.dci_size, case.al_log2):
        out.write(line + "\n")
    out.write(f"llr {code.n_size} " + " ".join(f"{int(v) & 0xFF:x}" for v in case.llr) + "\n")
    out.write(f"start {case.threshold} {case.floor} {case.attempt_mask:x} " +
              " ".join(f"{r:x}" for r in case.rnti) + "\n")
    out.write(f"total {result.total}\n")
    out.write(f"sorted {code.n_size} " + " ".join(str(int(j)) for j in result.order) + "\n")
    pivots = [f"{int(p)} {int(result.pivot_column[p])}" for p in result.pivot_rows]
    out.write(f"pivots {len(pivots)} " + " ".join(pivots) + "\n")
    for outcome in result.outcomes:
        payload = 0
        for k, bit in enumerate(outcome.payload):
            payload |= int(bit) << k
        out.write(f"result {outcome.rnti_index} {int(outcome.passed)} {outcome.score} "
                  f"{payload:x} {int(outcome.crc_ok)} {outcome.flip}\n")
    out.write("end\n")
    return result


def main():
    parser = argparse.ArgumentParser(description="Writes the OSD unit bench's vectors.")
    parser.add_argument("--out", required=True, help="vector file to write")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=40, help="random attempts after the directed")
    args = parser.parse_args()
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    cases = build_cases(args.seed, args.count)
    passes = 0
    results = 0
    with open(args.out + ".tmp", "w") as out:
        for case in cases:
            result = write_case(out, case)
            results += len(result.outcomes)
            passes += sum(int(o.passed) for o in result.outcomes)
        out.write("done\n")
    os.replace(args.out + ".tmp", args.out)
    print(f"gen_osd: {len(cases)} attempts, {results} RNTI results, {passes} passing")


if __name__ == "__main__":
    main()
