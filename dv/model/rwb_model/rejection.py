from functools import lru_cache

import numpy as np

from .construct import FROZEN
from .layout import FAIL, Record
from .rate_recovery import soft_sum

# Reset values of REJECT_THRESHOLD as (BASE, SLOPE) by class, the same table as the package's
# RejectThresholdReset
REJECT_THRESHOLD_RESET = (
    (10135, 0),  # AL1, A' 12 to 24
    (10135, 0),
    (3951, 0),
    (3951, 0),
    (15891, 0),  # AL2
    (15891, 0),
    (10027, 0),
    (10027, 0),
    (20520, 0),  # AL4
    (20520, 0),
    (15763, 0),
    (15763, 0),
    (17001, 0),  # AL8
    (17001, 0),
    (13608, 0),
    (13608, 0),
    (12519, 0),  # AL16
    (12519, 0),
    (10209, 0),
    (10209, 0),
)
REJECT_CLASSES = 20
REJECT_BANDS = ((12, 24), (25, 40), (41, 72), (73, 140))
REJECT_BASE_OFF = 0xFFFF
REJECT_FIELD_BITS = 0xFFFF
REJECT_THRESHOLD_BITS = 0xFFFF_FFFF
REJECT_BASE_SHIFT = 6
REJECT_SLOPE_FRACTION = 22
REJECT_METRIC_LIMIT = 65535
EXEMPT_COUNT = 32

# REJECT_THRESHOLD of class r at 0x140 + 4r
REG_REJECT_THRESHOLD = 0x140
REG_CNT_REJECTIONS = 0x060


def reg_reject_threshold(reject_class):
    return REG_REJECT_THRESHOLD + 4 * reject_class


REJECT_THRESHOLD_REGS = [reg_reject_threshold(r) for r in range(REJECT_CLASSES)]


# CLASSES AND REGISTER VALUES
def reject_band(dci_size):
    return 3 if dci_size > 72 else 2 if dci_size > 40 else 1 if dci_size > 24 else 0


def reject_class(al_log2, dci_size):
    return 4 * al_log2 + reject_band(dci_size)


def threshold_value(base, slope=0):
    """The 32-bit register value of a (BASE, SLOPE) pair."""
    return (int(base) & REJECT_FIELD_BITS) | ((int(slope) & REJECT_FIELD_BITS) << 16)


def threshold_pair(threshold):
    """(BASE, SLOPE) of a register value or of a pair. A plain value of 16 bits or less is a
    BASE with SLOPE 0, release 1.2's ratio."""
    if isinstance(threshold, (tuple, list)):
        base, slope = threshold
        return int(base), int(slope)
    value = int(threshold) & REJECT_THRESHOLD_BITS
    return value & REJECT_FIELD_BITS, value >> 16


REJECT_THRESHOLD_RESET_VALUES = tuple(threshold_value(*pair) for pair in REJECT_THRESHOLD_RESET)


# COUNTED FROZEN POSITIONS
def counted_positions(code):
    """Per position, whether it is frozen in the node program and not pre-frozen by puncturing
    or shortening. Padding positions count."""
    counted = np.asarray(code.kind) == FROZEN
    for position in code.prefrozen:
        counted[position] = False
    return counted


@lru_cache(maxsize=None)
def _node_counts(kind_bytes, prefrozen, n_size):
    from .fast_decoder import program_arrays
    kind = np.frombuffer(kind_bytes, dtype=np.int8)
    counted = kind == FROZEN
    counted[list(prefrozen)] = False
    _, sizes, firsts = program_arrays(kind)
    counts = np.array([int(np.count_nonzero(counted[first:first + (1 << size)]))
                       for size, first in zip(sizes, firsts)], dtype=np.int64)
    counts.setflags(write=False)
    return counts


def frozen_counts(code):
    """F_node for every node of the code's program, in program order."""
    return _node_counts(np.asarray(code.kind, dtype=np.int8).tobytes(), code.prefrozen,
                        code.n_size)


def frozen_totals(code):
    """F_j, the counted positions at or before the end of node j, for every node."""
    return np.cumsum(frozen_counts(code))


def exempt(code):
    """A code with fewer than 32 counted positions, whose noise no boundary rejects much of."""
    return int(np.sum(frozen_counts(code))) < EXEMPT_COUNT


# THE RULE
def reject_limit(threshold, soft_sum_value, frozen_total):
    """The limit S * (BASE * 2**6 + SLOPE * F_j) in units of 2**-22, or None with BASE all ones.
    A node end rejects when offset * 2**22 exceeds it."""
    base, slope = threshold_pair(threshold)
    if base == REJECT_BASE_OFF:
        return None
    return int(soft_sum_value) * ((base << REJECT_BASE_SHIFT) + slope * int(frozen_total))


def rejects(offset, threshold, soft_sum_value, frozen_total):
    limit = reject_limit(threshold, soft_sum_value, frozen_total)
    return limit is not None and (int(offset) << REJECT_SLOPE_FRACTION) > limit


def reject_test(threshold, soft_values):
    """The reject argument of decode() for an eight-path decode of a job with early_reject."""
    return (threshold_pair(threshold), soft_sum(soft_values))


def rejected_record(result):
    """A member's record of a rejected decode, before the job's flags."""
    return Record(outcome=FAIL, rejected=1, metric=int(min(REJECT_METRIC_LIMIT, result.offset)))


# TRAJECTORIES
def first_rejection(offsets, frozen, soft_sum_value, base, slope=0):
    """Node end at which a decode whose node-end offsets and F_j are given is rejected by the
    pair, or -1. Arrays of pairs give an array of node ends, one per pair."""
    scalar = np.ndim(base) == 0
    offsets = np.asarray(offsets, dtype=np.int64)
    frozen = np.asarray(frozen, dtype=np.int64)
    base = np.atleast_1d(np.asarray(base, dtype=np.int64))
    slope = np.broadcast_to(np.asarray(slope, dtype=np.int64), base.shape)
    limit = int(soft_sum_value) * ((base[:, None] << REJECT_BASE_SHIFT) + slope[:, None] * frozen[None, :])
    over = (offsets[None, :] << REJECT_SLOPE_FRACTION) > limit
    over &= (base != REJECT_BASE_OFF)[:, None]
    nodes = np.where(over.any(axis=1), over.argmax(axis=1), -1)
    return int(nodes[0]) if scalar else nodes


# SCENARIO HELPERS
def reject_descriptors(s, share=1.0, rng=None):
    """Descriptors that the scenario makes from here on get early_reject, each with probability
    share when rng is given. A descriptor call that names early_reject keeps its value."""
    plain = s.descriptor

    def descriptor(*args, **fields):
        if "early_reject" not in fields:
            fields["early_reject"] = int(rng.random() < share) if rng is not None else 1
        return plain(*args, **fields)

    s.descriptor = descriptor


def write_reject_thresholds(s, thresholds):
    """REJECT_THRESHOLD writes by class, appended to the events, each threshold a register value
    or a (BASE, SLOPE) pair. Placed before a tail step, they apply to every decode of the jobs
    posted by it."""
    s.events += [("write_reg", reg_reject_threshold(r), threshold_value(*threshold_pair(value)))
                 for r, value in sorted(thresholds.items())]


def read_reject_thresholds(s, thresholds):
    s.events += [("read_reg", reg_reject_threshold(r), threshold_value(*threshold_pair(value)))
                 for r, value in sorted(thresholds.items())]
