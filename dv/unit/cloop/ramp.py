# -----------------------------------------------------------------------------
# ramp.py : phase deviation of tg_cloop under a constant Doppler rate
# -----------------------------------------------------------------------------

import argparse
import subprocess
import sys
from pathlib import Path

import numpy as np

from tgmodel import cloop
from tgmodel.dsp import Checker

# smoother shift a and leak shift per bandwidth code
SMOOTH_SHIFT = [14, 13, 11, 10, 8, 7]
LEAK_SHIFT = [15, 14, 12, 10, 9, 8]
BW100 = 2

CYCLES_PER_UNIT = cloop.FREQ_UNIT * cloop.TICK  # phase of one unit held for a tick
DEV_LSB = 2.0 ** -12  # status phase_dev, cycles
RATE_HZ_S = 10.0e3
LOAD_ERROR_HZ_S = 1.0e3
LOAD_TICK = 3
PLL_TICK = 40
TICKS = 50_000
SETTLED_S = 0.4

# standing deviation of a settled loop, cycles
STANDING_LIMIT = 0.01

# rate of the carrier and rate error of the load, per channel
PLAN = [(RATE_HZ_S, 0.0), (-RATE_HZ_S, 0.0), (RATE_HZ_S, LOAD_ERROR_HZ_S),
        (-RATE_HZ_S, -LOAD_ERROR_HZ_S)]


def schedule():
    sched = cloop.Schedule()
    for c, (rate, error) in enumerate(PLAN):
        load = LOAD_TICK + c
        sched.add(0, "bw", c, BW100)
        sched.add(0, "drift", c, cloop.micro(rate))
        sched.add(load, "freq", c, cloop.units(rate * cloop.TICK * (load + 1)))
        sched.add(load, "rate", c, cloop.units((rate + error) * cloop.TICK))
        sched.add(load, "mode", c, cloop.HOLD)
        sched.add(load, "load", c, 1)
        sched.add(PLL_TICK + c, "mode", c, cloop.PLL)
    return sched


def replay(track, load_at, load_rate):
    """Phase deviation of the specification's smoother and leak, in float,
    from the recorded frequency integrator and NCO word of every tick."""
    n = track["n"]
    freq = track["freq"].astype(float)
    # the word is recorded in NCO LSB, so its mean is half an LSB up
    word = track["word"].astype(float) * 256.0 + 127.5
    dev = np.zeros(len(n))
    fs = rs = psi = 0.0
    for k in range(len(n)):
        if n[k] < load_at:
            continue
        if n[k] == load_at:
            fs, rs, psi = freq[k], float(load_rate), 0.0
            continue
        a = SMOOTH_SHIFT[track["bw"][k]]
        predicted = fs + rs
        residual = freq[k] - predicted
        fs = predicted + residual * 2.0 ** -a
        rs += residual * 2.0 ** -(2 * a + 2)
        psi += (word[k] - fs) * CYCLES_PER_UNIT
        psi -= psi * 2.0 ** -LEAK_SHIFT[track["bw"][k]]
        dev[k] = psi
    return dev


def main(argv=None):
    parser = argparse.ArgumentParser(prog="ramp")
    parser.add_argument("--bench", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", default="cloop-ramp")
    parser.add_argument("--seed", type=int, default=1)
    opts = parser.parse_args(argv)

    directory = Path(opts.out)
    cloop.write_case(directory, schedule(), TICKS, opts.seed)
    with open(directory / "log", "w") as log:
        code = subprocess.run([opts.bench, "+verilator+rand+reset+2",
                               f"+test_dir={directory.resolve()}", f"+seed={opts.seed}"],
                              stdout=log, stderr=subprocess.STDOUT).returncode
    text = (directory / "log").read_text(errors="replace")
    checker = Checker(opts.target)
    if not checker.true("simulation", code == 0 and "TEST PASSED" in text
                        and "%Error" not in text):
        return checker.finish()

    tracks = cloop.load_updates(directory)
    for c, (rate, error) in enumerate(PLAN):
        track = tracks[c]
        name = f"chan {c}, {rate / 1e3:+g} kHz/s, load rate error {error:+g} Hz/s"
        dev = track["phase_dev"] * DEV_LSB
        load_at = LOAD_TICK + c
        model = replay(track, load_at, cloop.units((rate + error) * cloop.TICK))
        after = track["n"] > load_at
        t = track["n"] * cloop.TICK
        settled = t >= SETTLED_S
        peak = int(np.argmax(np.abs(dev)))
        below = np.flatnonzero(after & (np.abs(dev) >= 0.125))
        print(f"{opts.target}: {name}: peak {dev[peak]:+.4f} cycles at {t[peak] * 1e3:.1f} ms, "
              f"psi {dev[int(0.12 / cloop.TICK)]:+.4f} at 120 ms, last abs(psi) >= 0.125 at "
              + (f"{t[below[-1]] * 1e3:.1f} ms" if len(below) else "none")
              + f", abs(psi) from {SETTLED_S * 1e3:.0f} ms at most "
              f"{np.max(np.abs(dev[settled])):.5f} cycles")
        # the status field is psi floored to Q4.12
        checker.below(f"{name}: status psi against the float smoother and leak",
                      float(np.max(np.abs(dev[after] - model[after]))), 2 * DEV_LSB)
        checker.true(f"{name}: loop in PLL at Bw100 from {SETTLED_S * 1e3:.0f} ms",
                     bool(np.all(track["mode"][settled] == cloop.PLL)
                          and np.all(track["bw"][settled] == BW100)))
        if error == 0.0:
            checker.below(f"{name}: standing abs(psi) from {SETTLED_S * 1e3:.0f} ms",
                          float(np.max(np.abs(dev[settled]))), STANDING_LIMIT)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main())
