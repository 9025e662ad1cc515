import numpy as np

from .construct import PUNCTURING, REPETITION, build_code
from .crc import dci_crc_bits
from . import tables


def polar_transform(u):
    x = np.array(u, dtype=np.uint8) & 1
    n_size = x.size
    step = 1
    while step < n_size:
        view = x.reshape(-1, 2, step)
        view[:, 0, :] ^= view[:, 1, :]
        step *= 2
    return x


def crc_attached(payload, rnti):
    """c_0 .. c_(K-1): the zero-padded payload followed by the scrambled CRC."""
    payload = np.asarray(payload, dtype=np.uint8)
    padded = np.zeros(max(payload.size, 12), dtype=np.uint8)
    padded[: payload.size] = payload
    return np.concatenate([padded, dci_crc_bits(padded, rnti)])


def polar_input(code, crc_sequence):
    u = np.zeros(code.n_size, dtype=np.uint8)
    u[code.info_positions] = crc_sequence[tables.interleaver_pattern(code.k_size)]
    return u


def rate_match(code, codeword):
    y = codeword[code.subblock]
    if code.mode == REPETITION:
        return y[np.arange(code.e_size) % code.n_size]
    if code.mode == PUNCTURING:
        return y[code.n_size - code.e_size:]
    return y[: code.e_size]


def encode_dci(payload, rnti, al_log2):
    """Rate-matched bits e_0 .. e_(E-1) of a DCI on PDCCH."""
    payload = np.asarray(payload, dtype=np.uint8)
    code = build_code(payload.size, al_log2)
    c = crc_attached(payload, rnti)
    return rate_match(code, polar_transform(polar_input(code, c)))
