import numpy as np

from .osd import ACCEPT_CLASSES, osd_class

# Reset values of ESC_THRESHOLD by class, the same table as the package's EscThresholdReset
ESC_THRESHOLD_RESET = (
    155,  # AL1, A <= 40
    66,  # AL1, A > 40
    448,  # AL2
    308,
    1128,  # AL4
    923,
    1826,  # AL8
    1557,
    2654,  # AL16
    2300,
)
ESC_THRESHOLD_BITS = 0xFFFF
ESC_CLASSES = ACCEPT_CLASSES
TWO_PATHS = 2
MAX_LANES = 4
LANE_SPAN = 512
BEST_METRIC_LIMIT = 65535


def escalation_class(al_log2, dci_size):
    return osd_class(al_log2, dci_size)


def lanes_for(n_size):
    """Decodes that run together in one two-path group for a code of length n_size."""
    return min(MAX_LANES, LANE_SPAN // n_size)


def best_metric(result):
    """min(65535, offset + metric(0)), the metric that a FAIL record of the decode carries."""
    return int(min(BEST_METRIC_LIMIT, result.offset + result.metrics[0]))


def all_dead(result):
    return not np.any(np.asarray(result.alive) != 0)


def escalates(result, threshold):
    """Whether a two-path result is decoded again with eight paths."""
    return all_dead(result) and best_metric(result) <= threshold


def form_groups(pairs, lanes):
    """(group, lane) of each decode, given each decode's pair in decode order and its lane
    count. A group never spans two pairs."""
    places = []
    group = -1
    lane = 0
    previous = None
    for pair, count in zip(pairs, lanes):
        if pair != previous or lane + 1 >= count:
            group += 1
            lane = 0
        else:
            lane += 1
        places.append((group, lane))
        previous = pair
    return places
