# -----------------------------------------------------------------------------
# epochs.py : epoch schedule of the measurement unit
# -----------------------------------------------------------------------------

from bisect import bisect_right

FRAME = 16                 # cycles per R_CH frame
LEAD = 32                  # cycles from the start to the first exact position
MIN_STEP = 1 << 31         # minimum step, Q32.16
MIN_CYCLES = MIN_STEP >> 16
ONE = 1 << 16              # one cycle in Q32.16


def _frame_ceil(position):
    """First frame boundary at or after an exact Q32.16 position, in cycles."""
    return FRAME * -(-position // (FRAME * ONE))


class _Steps:
    """EPOCH_STEP as the unit sees it: (cycle, value) pairs, each value held
    from its cycle until the next pair's."""

    def __init__(self, steps):
        rows = sorted(steps)
        if not rows or rows[0][0] > 0:
            rows = [(0, 0)] + rows
        self.cycles = [int(c) for c, _ in rows]
        self.values = [int(v) for _, v in rows]

    def at(self, cycle):
        return self.values[bisect_right(self.cycles, cycle) - 1]

    def first_valid(self, begin, end):
        """First cycle in [begin, end) with a valid step, or None."""
        k = bisect_right(self.cycles, begin) - 1
        cycle = begin
        while cycle < end:
            if self.values[k] >= MIN_STEP:
                return cycle
            k += 1
            if k >= len(self.cycles):
                return None
            cycle = self.cycles[k]
        return None

    def first_invalid(self, begin, end):
        """First cycle in [begin, end) with a step below the minimum, or None."""
        k = bisect_right(self.cycles, begin) - 1
        cycle = begin
        while cycle < end:
            if self.values[k] < MIN_STEP:
                return cycle
            k += 1
            if k >= len(self.cycles):
                return None
            cycle = self.cycles[k]
        return None


def epoch_schedule(steps, end, pps_edges=(), count=1, pps_enable=False, pps_lost=()):
    """Epochs issued in cycles before end under the rules of the epoch
    schedule section of the specification.

    steps      (cycle, EPOCH_STEP) pairs, each value present from its cycle on
               (the cycle in which the write of EPOCH_STEP_HI has PREADY high);
               before the first pair the step is 0
    pps_edges  T_pps of every valid PPS edge, each of which restarts the
               schedule while pps_enable is set
    count      EPOCH_COUNT (0 is taken as 1)
    pps_lost   cycles from which the PPS reads invalid again (a missing
               decision or an early edge); the PPS reads valid from the cycle
               after each valid edge

    Returns a list of (E, j, free) with E the epoch cycle, j the epoch index
    saturated at 255 and free the FREE_RUN flag.
    """
    table = _Steps(steps)
    count = max(int(count), 1)
    restarts = sorted(pps_edges) if pps_enable else []
    changes = sorted([(t + 1, True) for t in pps_edges] + [(t, False) for t in pps_lost])

    def pps_valid(cycle):
        valid = False
        for when, state in changes:
            if when > cycle:
                break
            valid = state
        return valid

    def next_restart(begin, stop):
        k = bisect_right(restarts, begin - 1)
        if k < len(restarts) and restarts[k] < stop:
            return restarts[k]
        return None

    issued = []
    last = None
    start = table.first_valid(0, end)
    while start is not None and start < end:
        t0 = start
        position = (t0 + LEAD) * ONE
        if last is not None:
            position = max(position, (last + MIN_CYCLES) * ONE)
        j = 0
        start = None
        # the edge that starts a schedule is not a restart of it
        watch = t0 + 1
        while True:
            epoch = _frame_ceil(position)
            # a stop or a restart up to the cycle before the epoch drops it
            stop = table.first_invalid(t0, min(epoch, end))
            again = next_restart(watch, min(epoch, end))
            if stop is not None and (again is None or stop <= again):
                start = table.first_valid(stop, end)
                break
            if again is not None:
                start = again
                break
            if epoch >= end:
                break
            valid = pps_enable and pps_valid(epoch - 1)
            if not (valid and j >= count):
                free = not valid or j >= count
                issued.append((epoch, min(j, 255), free))
                last = epoch
            position += table.at(epoch - 1)
            j += 1
            t0 = epoch
            watch = epoch
    return issued
