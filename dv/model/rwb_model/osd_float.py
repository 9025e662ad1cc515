from dataclasses import dataclass
from functools import lru_cache

import galois
import numpy as np

from .channel import channel_llr
from .construct import build_code
from .crc import CRC_BITS, crc_word, rnti_mask_word
from .encode import polar_input, polar_transform, rate_match

GF2 = galois.GF(2)
FREE_BITS = 8
FREE_SHIFT = CRC_BITS - FREE_BITS


@dataclass(frozen=True)
class FloatCode:
    code: object
    message_bits: int
    generator: np.ndarray     # message bits by positions, 0/1
    crc_linear: np.ndarray    # 24-bit CRC word of each payload unit vector
    crc_offset: int           # CRC word of the all-zero payload
    positions: np.ndarray     # mother position of each rate-matched bit


def _mother_codeword(code, payload, crc):
    sequence = np.zeros(code.k_size, dtype=np.uint8)
    sequence[: payload.size] = payload
    sequence[code.a_padded:] = [(crc >> t) & 1 for t in range(CRC_BITS)]
    return polar_transform(polar_input(code, sequence))


@lru_cache(maxsize=None)
def build_float_code(dci_size, al_log2):
    """Generator through the encoder: payload unit vectors with the CRC bits they cause, and the
    last eight CRC bits as free message bits."""
    code = build_code(dci_size, al_log2)
    message_bits = dci_size + FREE_BITS
    fixed_mask = (1 << FREE_SHIFT) - 1
    crc_linear = np.zeros(dci_size, dtype=np.int64)
    generator = np.zeros((message_bits, code.n_size), dtype=np.uint8)
    for k in range(dci_size):
        unit = np.zeros(code.a_padded, dtype=np.uint8)
        unit[k] = 1
        crc_linear[k] = crc_word(unit)
        generator[k] = _mother_codeword(code, unit[:dci_size], int(crc_linear[k]) & fixed_mask)
    zero = np.zeros(dci_size, dtype=np.uint8)
    for t in range(FREE_BITS):
        generator[dci_size + t] = _mother_codeword(code, zero, 1 << (FREE_SHIFT + t))
    offset = crc_word([0] * code.a_padded, preset_ones=True)
    positions = rate_match(code, np.arange(code.n_size))
    return FloatCode(code, message_bits, generator, crc_linear, offset, positions)


def constant_word(float_code, rnti):
    """Mother codeword of the all-zero message for RNTI r."""
    code = float_code.code
    crc = (float_code.crc_offset ^ rnti_mask_word(int(rnti))) & ((1 << FREE_SHIFT) - 1)
    return _mother_codeword(code, np.zeros(code.dci_size, dtype=np.uint8), crc)


def message_of(float_code, payload, rnti):
    """Message of a sent payload: the payload and its last eight scrambled CRC bits."""
    payload = np.asarray(payload, dtype=np.uint8)
    crc = float_code.crc_offset ^ rnti_mask_word(int(rnti))
    for k in np.flatnonzero(payload):
        crc ^= int(float_code.crc_linear[k])
    free = [(crc >> (FREE_SHIFT + t)) & 1 for t in range(FREE_BITS)]
    return np.concatenate([payload, np.array(free, dtype=np.uint8)])


def free_syndrome(float_code, messages, rnti):
    """Free bits XOR the last eight CRC bits that the payload gives, per message row."""
    a_size = float_code.code.dci_size
    crc = np.full(messages.shape[0], float_code.crc_offset ^ rnti_mask_word(int(rnti)),
                  dtype=np.int64)
    for k in range(a_size):
        crc ^= np.where(messages[:, k] == 1, float_code.crc_linear[k], 0)
    syndrome = np.zeros(messages.shape[0], dtype=np.int64)
    for t in range(FREE_BITS):
        syndrome |= ((messages[:, a_size + t] ^ (crc >> (FREE_SHIFT + t))) & 1) << t
    return syndrome


def recover_llr(float_code, received, es_n0_db):
    """Mother-code LLRs: repetitions add, punctured and shortened positions stay at 0."""
    llr = np.zeros(float_code.code.n_size)
    np.add.at(llr, float_code.positions, channel_llr(received, es_n0_db))
    return llr


# BASIS
def systematic_form(generator, order):
    """Row reduction of the sorted generator with the identity beside it: the pivot positions
    (in sort order), the systematic generator in sort order and T with T * G_sorted = G_sys."""
    rows, columns = generator.shape
    augmented = GF2(np.concatenate([generator[:, order], np.eye(rows, dtype=np.uint8)], axis=1))
    reduced = np.asarray(augmented.row_reduce(ncols=columns), dtype=np.uint8)
    systematic = reduced[:, :columns]
    pivots = np.array([np.flatnonzero(row)[0] for row in systematic])
    return pivots, systematic, reduced[:, columns:]


@dataclass
class FloatOutcome:
    scores: np.ndarray        # order 0, then one flip per pivot
    messages: np.ndarray      # message of every test word, one row each
    syndromes: np.ndarray     # free-bit syndrome of every test word, 0 when consistent
    winner: int
    consistent_winner: int    # lowest score with syndrome 0, -1 when none
    total: float
    order: np.ndarray         # positions by descending reliability
    pivots: np.ndarray        # basis positions in the sort order, one per test flip


def order1_words(generator, constant, llr):
    """Order-1 test words of any binary linear code with an offset: the scores of order 0 and
    of each single flip of the basis, their messages, the sort order and the pivots."""
    llr = np.asarray(llr, dtype=np.float64)
    weight = np.abs(llr)
    order = np.argsort(-weight, kind="stable")
    pivots, systematic, transform = systematic_form(generator, order)
    rows = generator.shape[0]

    hard = (llr[order] < 0).astype(np.uint8) ^ np.asarray(constant, dtype=np.uint8)[order]
    tests = np.zeros((rows + 1, rows), dtype=np.int64)
    tests[:] = hard[pivots]
    tests[1:] ^= np.eye(rows, dtype=np.int64)
    words = (tests @ systematic) & 1
    scores = ((words != hard) * weight[order]).sum(axis=1)
    messages = ((tests @ transform) & 1).astype(np.uint8)
    return scores, messages, order, pivots, float(weight.sum())


def order1(float_code, llr, rnti):
    """Order-1 OSD of one RNTI on mother-code LLRs."""
    scores, messages, order, pivots, total = order1_words(
        float_code.generator, constant_word(float_code, rnti), llr)
    syndromes = free_syndrome(float_code, messages, rnti)
    winner = int(np.argmin(scores))
    consistent = np.flatnonzero(syndromes == 0)
    consistent_winner = int(consistent[np.argmin(scores[consistent])]) if consistent.size else -1
    return FloatOutcome(scores, messages, syndromes, winner, consistent_winner, total, order,
                        pivots)
