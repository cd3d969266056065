# -----------------------------------------------------------------------------
# chanpower.py : tg_chan power-law saturation case
# -----------------------------------------------------------------------------

import argparse
from pathlib import Path

import numpy as np

from tgmodel import chan, dsp

# =============================================================================
# Stimulus
# =============================================================================

# One tone whose amplitude rises in steps from well below the x^4 and x^2
# saturation points (-10.5 and -9.0 dBFS) to near full scale, so that the
# power law crosses both limits and stays saturated for a while. Every
# channel is tuned a little off the tone, each by its own offset.
POWER_TONE = 1.3e6
POWER_OFFSET = (21e3, -33e3, 12e3, -27e3)
POWER_LAWS = (chan.POWER_X2, chan.POWER_X4, chan.POWER_X2, chan.POWER_X4)
POWER_STEPS = (0.15, 0.25, 0.30, 0.33, 0.37, 0.45, 0.60, 0.80)
POWER_CYCLES = 160_000


def case_power(rng, cycles=POWER_CYCLES):
    count = cycles // 2
    n = 2 * np.arange(count)
    step = np.minimum(np.arange(count) * len(POWER_STEPS) // count, len(POWER_STEPS) - 1)
    envelope = np.asarray(POWER_STEPS)[step] * 32768.0
    phase = rng.uniform(0, 2 * np.pi)
    z = envelope * np.exp(1j * (2 * np.pi * POWER_TONE / dsp.FS * n + phase))
    z += rng.normal(0, 4.0, count) + 1j * rng.normal(0, 4.0, count)
    bb = np.column_stack([np.clip(np.round(z.real), -32768, 32767),
                          np.clip(np.round(z.imag), -32768, 32767)]).astype(np.int64)
    schedule = [(0, f"enable{c}", 1) for c in range(dsp.NUM_CHAN)]
    schedule += [(2 + c, f"nco{c}", chan.nco_word(POWER_TONE + f))
                 for c, f in enumerate(POWER_OFFSET)]
    schedule += [(0, f"power{c}", law) for c, law in enumerate(POWER_LAWS)]
    return bb, schedule, {"steps": list(POWER_STEPS)}


# =============================================================================
# Checks
# =============================================================================

def _saturation(directory, chk):
    """The power law of each channel must reach its limit on the observed stream."""
    cs_seen = chan._signed(chan._rows(Path(directory) / "cs_out.txt", 5), (3, 4), 16)
    for c, law in enumerate(POWER_LAWS):
        mine = cs_seen[cs_seen[:, 1] == c]
        p_re, p_im = chan.power_law(mine[:, 3], mine[:, 4], law)
        limited = int(np.sum((np.abs(p_re) >= 32767) | (np.abs(p_im) >= 32767)))
        below = int(np.sum((np.abs(p_re) < 16384) & (np.abs(p_im) < 16384)))
        name = "x^2" if law == chan.POWER_X2 else "x^4"
        chk.above(f"channel {c} {name} samples at the limit", limited, 100)
        chk.above(f"channel {c} {name} samples below half scale", below, 100)


def main():
    chan.CASES["power"] = (case_power, POWER_CYCLES)
    parser = argparse.ArgumentParser(prog="tgmodel.chanpower")
    sub = parser.add_subparsers(dest="command", required=True)
    vec = sub.add_parser("vectors")
    vec.add_argument("--out", required=True)
    vec.add_argument("--seed", type=int, default=1)
    chk = sub.add_parser("check")
    chk.add_argument("--dir", required=True)
    opts = parser.parse_args()
    if opts.command == "vectors":
        chan.write_case("power", opts.out, opts.seed)
    else:
        checker = chan.check_case(opts.dir)
        _saturation(opts.dir, checker)
        dsp.exit_with(checker)


if __name__ == "__main__":
    main()
