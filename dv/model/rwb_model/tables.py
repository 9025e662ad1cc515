import sys
from functools import lru_cache

import numpy as np
import py3gpp  # noqa: F401  registers the submodules below
from py3gpp.helper import frozen_pos_table, polar_precode_interleave

# py3gpp exports functions under the same names as their modules
_rate_match_module = sys.modules["py3gpp.nrRateMatchPolar"]

K_IL_MAX = 164


@lru_cache(maxsize=None)
def reliability_sequence(n_size):
    """Positions below n_size in ascending reliability (TS 38.212 table 5.3.1.2-1)."""
    table = np.asarray(frozen_pos_table, dtype=np.int64)
    return table[table < n_size].copy()


@lru_cache(maxsize=None)
def interleaver_pattern(k_size):
    """Pi(0..K-1) of TS 38.212 section 5.3.1.1 with K_IL_max = 164."""
    pattern = np.asarray(polar_precode_interleave(k_size), dtype=np.int64)
    if k_size > K_IL_MAX or sorted(pattern.tolist()) != list(range(k_size)):
        raise ValueError(f"no interleaver pattern for K={k_size}")
    return pattern


@lru_cache(maxsize=None)
def subblock_pattern(n_size):
    """J(0..N-1) of TS 38.212 section 5.4.1.1."""
    pattern = _rate_match_module.subblock_interleaving(np.arange(n_size))
    return np.asarray(pattern, dtype=np.int64)
