# -----------------------------------------------------------------------------
# slip.py : cycle slip detector and its handover rule
# -----------------------------------------------------------------------------

import argparse
import sys

import numpy as np

from tgmodel.loops import TICK

# smoother shift a and phase deviation leak per bandwidth code (tg_cloop 3.4.6)
SMOOTHER = [(14, 15), (13, 14), (11, 12), (10, 10), (8, 9), (7, 8)]
NAMES = ["Bw10", "Bw30", "Bw100", "Bw300", "Bw1000", "Bw2000"]
LSB = 2.0 ** -12         # phase_dev, cycles


def settle_ticks(code):
    """Ticks after a load or restore before a handover may arm the detector."""
    return 2 ** (SMOOTHER[code][0] + 3)


def levels(jump):
    """Threshold and rearm level in phase_dev LSB for a jump in cycles."""
    unit = int(round(jump / LSB))
    return unit // 2, unit // 4


def detect(dev, jump, age=None, settle=0, lock=None):
    """Slips counted on a phase_dev sequence (cycles, one per tick) by the rule
    of the cycle slip section: a handover disarms, the detector arms once the
    smoother has settled (age ticks since the last load, settle ticks), a slip
    needs abs(phase_dev) below the threshold since the arm and reaching it with
    phase lock, and a slip rearms below the rearm level. Starts at a handover."""
    threshold, rearm = levels(jump)
    armed, primed, handover = False, False, True
    count, direction = 0, []
    for k, value in enumerate(dev):
        magnitude = abs(int(np.floor(value / LSB)))
        settled = age is None or age + k >= settle
        locked = True if lock is None else bool(lock[k])
        if not armed:
            if settled and (handover or magnitude < rearm):
                armed, primed, handover = True, magnitude < threshold, False
        elif not primed:
            primed = magnitude < threshold
        elif magnitude >= threshold and locked:
            count += 1
            direction.append(value >= 0)
            armed, primed = False, False
    return count, direction


def transient(code, rate_error, span_s):
    """phase_dev (cycles) after a load whose rate is rate_error Hz/s below the
    carrier's, with the loop on the carrier and the smoother of 3.4.7 left to
    take up the difference."""
    a, leak = SMOOTHER[code]
    n = int(span_s / TICK)
    fs, rs, psi = 0.0, -rate_error * TICK, 0.0
    out = np.zeros(n)
    for k in range(n):
        p = fs + rs
        d = -p
        fs = p + d * 2.0 ** -a
        rs += d * 2.0 ** -(2 * a + 2)
        psi += -fs * TICK
        psi -= psi * 2.0 ** -leak
        out[k] = float(np.clip(psi, -8.0, 8.0))
    return out


def handover(argv):
    """Arm and first count times after a commit inside the transient of a
    load rate error, with the rule before and after the settling wait."""
    parser = argparse.ArgumentParser(prog="tgmodel.slip handover")
    parser.add_argument("--rate-error", type=float, default=1000.0)
    parser.add_argument("--codes", type=int, nargs="+", default=[2, 3, 4])
    opts = parser.parse_args(argv)
    good = True
    for code in opts.codes:
        dev = transient(code, opts.rate_error, 2.0)
        peak = int(np.argmax(np.abs(dev)))
        falls = bool(np.all(np.diff(np.abs(dev[peak:])) <= 1e-12))
        print(f"{NAMES[code]}: load rate error {opts.rate_error:.0f} Hz/s, peak "
              f"{abs(dev[peak]):.3f} cycle at {peak * TICK * 1e3:.1f} ms, settling wait "
              f"{settle_ticks(code) * TICK * 1e3:.1f} ms, falling after the peak: {falls}")
        good &= falls and settle_ticks(code) >= peak
        for jump, name in ((1.0, "PM"), (0.5, "BPSK"), (0.25, "QPSK")):
            threshold, rearm = levels(jump)
            magnitude = np.abs(np.floor(dev / LSB))
            high = np.flatnonzero(magnitude >= rearm)
            level_ms = (high[-1] + 1) * TICK * 1e3 if len(high) else 0.0
            over = np.flatnonzero(magnitude[settle_ticks(code):] >= threshold)
            ready_ms = (settle_ticks(code) + (over[-1] + 1 if len(over) else 0)) * TICK * 1e3
            early, _ = detect(dev, jump)
            count, _ = detect(dev, jump, age=0, settle=settle_ticks(code))
            print(f"  {name}: armed at the load by the rearm level alone, {early} false slip; "
                  f"below the rearm level for good from {level_ms:.1f} ms; with the wait, "
                  f"{count} false slip and slips countable from {ready_ms:.1f} ms")
            good &= count == 0
    print(f"slip handover: {'pass' if good else 'FAIL'}")
    return 0 if good else 1


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    if not argv or argv[0] != "handover":
        print("usage: python -m tgmodel.slip handover [--rate-error HZ_PER_S] [--codes ...]")
        return 2
    return handover(argv[1:])


if __name__ == "__main__":
    sys.exit(main())
