from .layout import FAIL, Record
from .osd import ACCEPT_CLASSES, osd_class
from .rate_recovery import soft_sum

# Reset values of REJECT_THRESHOLD by class, the same table as the package's RejectThresholdReset.
# All ones turns the test off, and stands until the threshold run gives the recommended values.
REJECT_THRESHOLD_RESET = (
    0xFFFF,  # AL1, A <= 40
    0xFFFF,  # AL1, A > 40
    0xFFFF,  # AL2
    0xFFFF,
    0xFFFF,  # AL4
    0xFFFF,
    0xFFFF,  # AL8
    0xFFFF,
    0xFFFF,  # AL16
    0xFFFF,
)
REJECT_THRESHOLD_BITS = 0xFFFF
REJECT_CLASSES = ACCEPT_CLASSES
REJECT_METRIC_LIMIT = 65535

# REJECT_THRESHOLD of class c at 0x140 + 4c
REG_REJECT_THRESHOLD = 0x140
REG_CNT_REJECTIONS = 0x060


def reg_reject_threshold(reject_class):
    return REG_REJECT_THRESHOLD + 4 * reject_class


REJECT_THRESHOLD_REGS = [reg_reject_threshold(c) for c in range(REJECT_CLASSES)]


def reject_class(al_log2, dci_size):
    return osd_class(al_log2, dci_size)


def reject_test(threshold, soft_values):
    """The reject argument of decode() for an eight-path decode of a job with early_reject."""
    return (threshold, soft_sum(soft_values))


def rejected_record(result):
    """A member's record of a rejected decode, before the job's flags."""
    return Record(outcome=FAIL, rejected=1, metric=int(min(REJECT_METRIC_LIMIT, result.offset)))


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
    """REJECT_THRESHOLD writes by class, appended to the events. Placed before a tail step, they
    apply to every decode of the jobs posted by it."""
    s.events += [("write_reg", reg_reject_threshold(c), value) for c, value in sorted(thresholds.items())]


def read_reject_thresholds(s, thresholds):
    s.events += [("read_reg", reg_reject_threshold(c), value & REJECT_THRESHOLD_BITS)
                 for c, value in sorted(thresholds.items())]

