from .block import COUNTERS, REG_CTRL
from .reject_scenarios import CTRL_ABORT_ENABLE, recheck_job
from .scenarios import scenario

# ABORT AT THE SECOND OSD ADMISSION CHECK
# Delay of the abort from job 0's first beat, with no stall anywhere. The eligible attempt stops
# fitting its budget while its re-fetch waits for the list recoveries behind it. An abort stops
# those, so the re-fetch is granted a recovery or so later. Delays of 852 and of 855 to 872
# cycles left the queue waiting when the fit was lost, in the cycle-by-cycle runs from 830 to
# 889 made for this test, so seed 1 takes the middle of that range and each later seed a cycle
# more.
RECHECK_ABORT_DELAY = 864


@scenario
def reject_osd_recheck_abort(s):
    # reject_osd_recheck with an abort just before its attempt stops fitting, so that the queue
    # withdraws the re-fetch request while the abort holds. The job is checked by the abort rules.
    seed, s.seed = s.seed, 1
    recheck_job(s, adaptive=False)
    s.seed = seed
    delay = RECHECK_ABORT_DELAY + (s.seed - 1)
    s.setup["abortable_jobs"] = 0x1
    abort = ("write_reg", REG_CTRL, CTRL_ABORT_ENABLE)
    s.events += [("wait_stream", 1), ("wait_cycles", delay), abort, ("wait_head", 1)]
    s.model_events = [event for event in s.events if event != abort]
    for counter in ("passes", "osd_attempts", "osd_passes"):
        s.register_masks[COUNTERS[counter]] = 0
    s.notes.append(f"abort {delay} cycles after job 0's first beat, while the attempt of candidate 0 "
                   "waits for its re-fetch and about when it stops fitting its budget")
