import numpy as np

from .construct import PUNCTURING, REPETITION
from .decoder import LLR_LIMIT, SHORTENED_FLOAT


def recover_fixed(code, soft_values):
    """Channel LLRs lambda_0 .. lambda_(N-1) from E soft values, bit-exact."""
    y = np.asarray(soft_values, dtype=np.int64)
    n_size, e_size = code.n_size, code.e_size
    v = np.zeros(n_size, dtype=np.int64)
    if code.mode == REPETITION:
        for e in range(e_size):
            k = e % n_size
            v[k] = min(max(v[k] + y[e], -LLR_LIMIT), LLR_LIMIT)
    elif code.mode == PUNCTURING:
        v[n_size - e_size:] = y
    else:
        v[:e_size] = y
        v[e_size:] = LLR_LIMIT
    llr = np.zeros(n_size, dtype=np.int64)
    llr[code.subblock] = v
    return llr


def recover_float(code, llr_values):
    y = np.asarray(llr_values, dtype=np.float64)
    n_size, e_size = code.n_size, code.e_size
    v = np.zeros(n_size)
    if code.mode == REPETITION:
        np.add.at(v, np.arange(e_size) % n_size, y)
    elif code.mode == PUNCTURING:
        v[n_size - e_size:] = y
    else:
        v[:e_size] = y
        v[e_size:] = SHORTENED_FLOAT
    llr = np.zeros(n_size)
    llr[code.subblock] = v
    return llr


def soft_sum(soft_values):
    """S, the sum of the magnitudes of the E soft values read for a decode, before repetition
    combining. At most 1,728 * 32, so 16 bits."""
    return int(np.abs(np.asarray(soft_values, dtype=np.int64)).sum())
