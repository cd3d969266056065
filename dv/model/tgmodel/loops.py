# -----------------------------------------------------------------------------
# loops.py : carrier loop theory and back-end run evaluation
# -----------------------------------------------------------------------------

import argparse
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import numpy as np

from tgmodel.dsp import FS, R_LOOP, Checker
from tgmodel.plant import load_plant, carrier_fraction

TICK = 1.0 / R_LOOP
NUM_CHAN = 4

# =============================================================================
# Loop design (tg_cloop gain table, PLL rows)
# =============================================================================

BANDWIDTHS = [10.0, 30.0, 100.0, 300.0, 1000.0, 2000.0]

# K1 Hz/rad, K2 Hz per tick per rad, K3 Hz per tick^2 per rad
PLL_GAINS = [
    (3.8179, 5.0241e-4, 3.3057e-8),
    (11.443, 4.5132e-3, 8.9003e-7),
    (38.017, 4.9817e-2, 3.2639e-5),
    (112.99, 0.44004, 8.5686e-4),
    (364.79, 4.5867, 2.8835e-2),
    (698.46, 16.815, 0.20241),
]

# share of a word's phase step seen by the discriminator k ticks later
LOOP_DELAY = 1.176


def open_loop(code, z, gain=1.0):
    """Open-loop gain from discriminator phase to the NCO phase it sees."""
    k1, k2, k3 = PLL_GAINS[code]
    zi = 1.0 / z
    acc = 1.0 / (1.0 - zi)
    word = k1 + (k2 + k3 * zi * acc) * acc
    first = int(np.floor(LOOP_DELAY)) + 1
    part = first - LOOP_DELAY
    seen = (part * zi ** first + (1.0 - part) * zi ** (first + 1)) * acc
    return gain * 2 * np.pi * TICK * word * seen


def error_response(code, freq, gain=1.0):
    """Phase error over input phase at freq (Hz), 1 - H."""
    z = np.exp(2j * np.pi * np.asarray(freq, dtype=float) * TICK)
    return 1.0 / (1.0 + open_loop(code, z, gain))


def impulse_response(code, gain=1.0, ticks=400_000):
    """Closed-loop impulse response from input phase to seen NCO phase."""
    k1, k2, k3 = PLL_GAINS[code]
    first = int(np.floor(LOOP_DELAY)) + 1
    part = first - LOOP_DELAY
    words = np.zeros(ticks)
    seen = np.zeros(ticks)
    freq = 0.0
    rate = 0.0
    for k in range(ticks):
        phase_seen = 0.0
        if k >= first:
            phase_seen += part * words[k - first]
        if k >= first + 1:
            phase_seen += (1.0 - part) * words[k - first - 1]
        seen[k] = (seen[k - 1] if k else 0.0) + 2 * np.pi * TICK * phase_seen
        error = (1.0 if k == 0 else 0.0) - seen[k]
        error *= gain
        old_rate = rate
        rate += k3 * error
        freq += old_rate + k2 * error
        words[k] = freq + k1 * error
    return seen


def noise_bandwidth(code, gain=1.0, ticks=200_000):
    """One-sided noise bandwidth (Hz) of the discrete loop."""
    h = impulse_response(code, gain, ticks)
    return np.sum(h ** 2) / (2 * TICK)


# =============================================================================
# Linear PLL theory
# =============================================================================


def carrier_cn0(total_cn0_db, params):
    """Residual-carrier C/N0 in dB-Hz for a PM plant run."""
    return total_cn0_db + 10 * np.log10(carrier_fraction(params))


def loop_snr_db(carrier_cn0_db, bandwidth):
    return carrier_cn0_db - 10 * np.log10(bandwidth)


def rms_phase_theory(carrier_cn0_db, bandwidth):
    """Linear theory, sigma^2 = B_L / (C/N0), rad."""
    return np.sqrt(bandwidth / 10 ** (carrier_cn0_db / 10))


def fit_gain(code, freq, measured):
    """Discriminator gain factor whose error response matches a measurement."""
    grid = np.exp(np.linspace(np.log(0.3), np.log(3.0), 4001))
    model = np.array([error_response(code, freq, g) for g in grid])
    cost = np.abs(model - measured) ** 2
    return grid[int(np.argmin(cost))]


# =============================================================================
# Back-end run files
# =============================================================================

TRACK_COLUMNS = ["n", "error", "true_hz", "loop_hz", "state", "mode", "bw", "locks"]
SUP_TRACK = 3
HOLD_CODE = 0  # Bw10, the loop of the 35 dB-Hz hold


def load_bench(directory):
    info = {"chan": {}}
    for line in Path(directory, "bench.txt").read_text().splitlines():
        fields = line.split()
        if fields[0] == "chan":
            info["chan"][int(fields[1])] = {
                "bw": int(fields[3]), "nominal_bb": float(fields[5]),
                "inject_rad": float(fields[7]), "inject_hz": float(fields[8])}
        elif fields[0] == "case":
            info["case"] = fields[1]
        else:
            info[fields[0]] = float(fields[1])
    return info


def load_track(directory, chan):
    raw = np.fromfile(Path(directory, f"ch{chan}_track.bin"), dtype="<f8")
    table = raw.reshape(-1, len(TRACK_COLUMNS))
    return {name: table[:, k] for k, name in enumerate(TRACK_COLUMNS)}


def block_means(track, block_s):
    """Circular mean of the phase error over consecutive blocks."""
    t = track["n"] / FS
    phasor = np.exp(2j * np.pi * track["error"])
    edges = np.arange(t[0], t[-1], block_s)
    index = np.searchsorted(t, edges)
    means = np.array([np.mean(phasor[a:b]) if b > a else 0.0
                      for a, b in zip(index[:-1], index[1:])])
    return edges[:-1], means


def lock_time(track, block_s=10e-3, bound_rad=0.5, coherence=0.5, hold_s=0.04):
    """First time after which every block stays phase-locked to the end of the
    run, or None. The run must extend hold_s past that time."""
    starts, means = block_means(track, block_s)
    good = (np.abs(np.angle(means)) <= bound_rad) & (np.abs(means) >= coherence)
    if len(good) == 0 or not good[-1]:
        return None
    last_bad = np.nonzero(~good)[0]
    first = last_bad[-1] + 1 if len(last_bad) else 0
    if starts[-1] + block_s - starts[first] < hold_s:
        return None
    return starts[first]


def window(track, start_s, stop_s=None):
    t = track["n"] / FS
    keep = t >= start_s
    if stop_s is not None:
        keep &= t < stop_s
    return {k: v[keep] for k, v in track.items()}


def unwrapped_error(track):
    return np.unwrap(2 * np.pi * track["error"])


# =============================================================================
# Figures per case
# =============================================================================


def evaluate_uc1(directory, checker, channels=NUM_CHAN, limit_s=0.4):
    info = load_bench(directory)
    misses = []
    for c in range(channels):
        track = load_track(directory, c)
        params = load_plant(directory, f"ch{c}")
        found = lock_time(track)
        label = (f"seed {int(info['seed'])} chan {c} offset {params['offset'] / 1e3:+.1f} kHz "
                 f"rate {params['rate'] / 1e3:+.0f} kHz/s")
        if found is None or found > limit_s:
            misses.append(label)
        text = "no lock" if found is None else f"{found * 1e3:.1f} ms"
        checker.true(f"phase lock within {limit_s * 1e3:.0f} ms, {label}",
                     found is not None and found <= limit_s, text)
    return misses


def evaluate_rms(directory, checker, settle_fraction=0.5):
    info = load_bench(directory)
    run_s = info["run_cycles"] / FS
    errors = []
    code = None
    cn0 = None
    for c in range(NUM_CHAN):
        track = window(load_track(directory, c), run_s * settle_fraction)
        params = load_plant(directory, f"ch{c}")
        code = info["chan"][c]["bw"]
        cn0 = carrier_cn0(params["cn0_db"], params)
        if not checker.above(f"rms chan {c} logged samples in the window", len(track["n"]), 2):
            continue
        locked = lock_time(track) is not None and np.all(track["state"] == SUP_TRACK)
        checker.true(f"rms chan {c} locked through the window", locked)
        checker.equal(f"rms chan {c} fraction of the window at {BANDWIDTHS[code]:g} Hz",
                      np.mean(track["bw"] == code), 1.0)
        error = unwrapped_error(track)
        errors.append(error - np.mean(error))
    pooled = np.sqrt(np.mean(np.concatenate(errors) ** 2)) if errors else float("nan")
    bandwidth = BANDWIDTHS[code]
    theory = rms_phase_theory(cn0, bandwidth)
    snr = loop_snr_db(cn0, bandwidth)
    checker.true(f"rms loop SNR {snr:.1f} dB at least 10 dB", snr >= 10.0)
    checker.within(f"rms phase error {bandwidth:g} Hz / theory ({theory:.4f} rad)",
                   pooled / theory, 1.0, 0.15)
    return pooled, theory


def evaluate_hold(directory, checker, start_s=1.05):
    from tgmodel.usecases import EV_SLIP, SRC_SUP, events_of, load_events
    info = load_bench(directory)
    run_s = info["run_cycles"] / FS
    events = load_events(directory)
    print(f"    hold35 window {start_s:g} s to {run_s:g} s, {run_s - start_s:.3f} s at 35 dB-Hz")
    checker.above("hold35 run length past the fade, s", run_s - start_s, 0.1)
    misses = []
    for c in range(NUM_CHAN):
        track = window(load_track(directory, c), start_s)
        if not checker.above(f"hold35 chan {c} logged samples in the window", len(track["n"]), 2):
            misses.append(c)
            continue
        error = unwrapped_error(track)
        drift = np.max(np.abs(error - error[0])) / (2 * np.pi)
        in_track = np.mean(track["state"] == SUP_TRACK)
        narrow = np.mean(track["bw"] == HOLD_CODE)
        slips = len(events_of(events, c, SRC_SUP, EV_SLIP, int(start_s * FS)))
        good = (checker.below(f"hold35 chan {c} phase excursion, cycles", drift, 0.5)
                & checker.equal(f"hold35 chan {c} fraction of time in TRACK", in_track, 1.0)
                & checker.equal(f"hold35 chan {c} fraction of time in the 10 Hz loop", narrow,
                                1.0)
                & checker.equal(f"hold35 chan {c} slip events", slips, 0))
        print(f"    hold35 chan {c}: excursion {drift:.3f} cycles, TRACK {in_track:.3f} and "
              f"10 Hz applied {narrow:.3f} of the window, {slips} slip events")
        if not good:
            misses.append(c)
    return misses


def evaluate_narrow_origin(directory, checker, chan_delay=52):
    """Each narrowing commit must find the channel's configured bandwidth
    applied, so that every commit narrows from the bandwidth it names."""
    from tgmodel.usecases import load_case
    info = load_bench(directory)
    commits = {int(e[0]): int(e[1]) for e in load_case(directory).get("commit", [])}
    misses = []
    for c, cycle in sorted(commits.items()):
        track = load_track(directory, c)
        before = np.nonzero(track["n"] <= cycle - chan_delay)[0]
        applied = int(track["bw"][before[-1]]) if len(before) else -1
        code = info["chan"][c]["bw"]
        seen = f"{BANDWIDTHS[applied]:g} Hz" if applied >= 0 else "nothing logged"
        name = f"narrow seed {int(info['seed'])} chan {c}"
        print(f"trials-narrow: {name}: {seen} applied at the commit, "
              f"{BANDWIDTHS[code]:g} Hz configured")
        if not checker.equal(f"{name}: applied bandwidth at the commit, code", applied, code):
            misses.append(f"{name}: commit made at {seen}, not from {BANDWIDTHS[code]:g} Hz")
    return misses


def gain_spread(code, freq, measured, sigma):
    """Gain factors fitted to the measured error response moved by one
    standard deviation of its noise towards and away from zero."""
    scale = sigma / max(abs(measured), 1e-12)
    return sorted(fit_gain(code, freq, measured * (1 + sign * scale)) for sign in (-1, 1))


def evaluate_gain(directory, checker, settle_fraction=0.2, tolerance=0.10, settle_s=0.05):
    """Error response at the injected frequency. The window starts at 20 % of
    the run, or 50 ms after phase lock where that is later. The noise of the
    estimate comes from the same projection at nearby frequencies."""
    info = load_bench(directory)
    run_s = info["run_cycles"] / FS
    gains = {}
    for c in range(NUM_CHAN):
        whole = load_track(directory, c)
        found = lock_time(whole)
        start = run_s * settle_fraction
        if found is not None:
            start = max(start, found + settle_s)
        track = window(whole, start)
        params = load_plant(directory, f"ch{c}")
        inject = info["chan"][c]
        code = inject["bw"]
        label = f"loop gain at {params['cn0_db']:g} dB-Hz, chan {c}"
        if not checker.true(f"{label}: phase lock", found is not None):
            gains[c] = (float("nan"), float("nan"), float("nan"), 0.0)
            continue
        t = track["n"] / FS
        cycles = np.floor((t[-1] - t[0]) * inject["inject_hz"])
        if not checker.above(f"{label}: injected cycles in the window", cycles, 4):
            gains[c] = (float("nan"), float("nan"), float("nan"), 0.0)
            continue
        keep = t < t[0] + cycles / inject["inject_hz"]
        t = t[keep]
        error = unwrapped_error({k: v[keep] for k, v in track.items()})
        error = error - np.mean(error)
        span = t[-1] - t[0]
        injected = -inject["inject_rad"] * np.sin(2 * np.pi * inject["inject_hz"] * t)

        def project(freq):
            return np.vdot(np.exp(2j * np.pi * freq * t), error)

        scale = np.vdot(np.exp(2j * np.pi * inject["inject_hz"] * t), injected)
        measured = project(inject["inject_hz"]) / scale
        nearby = [inject["inject_hz"] + k / span for k in range(-12, 13) if abs(k) >= 3]
        nearby = [f for f in nearby if f > 2.0 / span]
        # noise of the estimate along its own direction, half the complex power
        sigma = np.sqrt(np.mean([abs(project(f)) ** 2 for f in nearby]) / 2) / abs(scale)
        gain = fit_gain(code, inject["inject_hz"], measured)
        low, high = gain_spread(code, inject["inject_hz"], measured, sigma)
        gains[c] = (gain, low, high, span)
        model = abs(error_response(code, inject["inject_hz"]))
        checker.within(f"{label} (1-H {abs(measured):.3f}, model {model:.3f}, 1 sigma "
                       f"{low:.3f} to {high:.3f}, {span:.2f} s from {start:.2f} s)",
                       gain, 1.0, tolerance)
    return gains


def evaluate_quick(directory, checker, channels=NUM_CHAN):
    """Short run of make test, lock needed early enough to be held 40 ms."""
    return evaluate_uc1(directory, checker, channels, limit_s=0.16)


EVALUATORS = {"uc1": evaluate_uc1, "quick": evaluate_quick, "rms": evaluate_rms, "hold35": evaluate_hold,
              "gain": evaluate_gain}


# =============================================================================
# Trials
# =============================================================================


def run_one(bench, case, seed, out, extra):
    directory = Path(out) / f"{case}_{seed}"
    directory.mkdir(parents=True, exist_ok=True)
    cmd = [bench, "+verilator+rand+reset+2", f"+test_dir={directory.resolve()}",
           f"+seed={seed}", f"+case={case}"] + extra
    with open(directory / "log", "w") as log:
        code = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT).returncode
    text = (directory / "log").read_text(errors="replace")
    ok = code == 0 and "TEST PASSED" in text and "%Error" not in text
    return directory, ok


def enabled_channels(plusargs):
    for word in plusargs.split():
        if word.startswith("+chans="):
            return int(word.split("=", 1)[1])
    return NUM_CHAN


def evaluators():
    """Cases of this module and of the PM use-case module."""
    from tgmodel import usecases
    return {**EVALUATORS, **usecases.EVALUATORS}


def trials(opts):
    cases = evaluators()
    per_run = enabled_channels(opts.plusargs)
    runs = max(1, (opts.n + per_run - 1) // per_run)
    seeds = [opts.first_seed + k for k in range(runs)]
    extra = opts.plusargs.split() if opts.plusargs else []
    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        results = list(pool.map(lambda s: run_one(opts.bench, opts.case, s, opts.out, extra),
                                seeds))
    checker = Checker(opts.target)
    misses = []
    for directory, ok in results:
        if not checker.true(f"simulation {directory.name}", ok):
            misses.append(f"{directory.name}: simulation failed")
            continue
        outcome = cases[opts.case](directory, checker, per_run) \
            if opts.case in ("uc1", "quick") else cases[opts.case](directory, checker)
        if opts.case == "narrow":
            outcome += evaluate_narrow_origin(directory, checker)
        report(opts, directory, outcome, misses)
    total = runs * per_run
    if opts.case == "uc1":
        locked = total - len(misses)
        print(f"{opts.target}: phase lock within 400 ms in {locked} of {total} trials "
              f"(target at least 95 of 100)")
        checker.true(f"{opts.target}: lock fraction at least 0.95", locked >= 0.95 * total,
                     f"{locked}/{total}")
    elif opts.case == "hold35":
        print(f"{opts.target}: lock held at 35 dB-Hz in the 10 Hz loop on "
              f"{total - len(misses)} of {total} channels")
    elif opts.case == "fade":
        locked = total - len(misses)
        print(f"{opts.target}: lock regained from memory within 100 ms in {locked} of {total} "
              f"trials (target at least 95 of 100)")
        checker.true(f"{opts.target}: regained fraction at least 0.95", locked >= 0.95 * total,
                     f"{locked}/{total}")
    for miss in misses:
        print(f"{opts.target}: miss {miss}")
    return checker.finish()


def report(opts, directory, outcome, misses):
    """One line per figure, named by the make target that produced it."""
    name = directory.name
    if opts.case == "uc1":
        misses += outcome
    elif opts.case == "rms":
        pooled, theory = outcome
        print(f"{opts.target}: {name} rms phase error {pooled:.4f} rad, theory {theory:.4f} rad, "
              f"ratio {pooled / theory:.3f} (target within 15 %)")
        if abs(pooled / theory - 1) > 0.15:
            misses.append(f"{name}: ratio {pooled / theory:.3f}")
    elif opts.case == "hold35":
        misses += [f"{name} chan {c}" for c in outcome]
    elif isinstance(outcome, list):
        misses += outcome
    elif opts.case == "gain":
        for chan, (gain, low, high, span) in outcome.items():
            print(f"{opts.target}: {name} chan {chan} loop gain factor {gain:.3f}, 1 sigma "
                  f"{low:.3f} to {high:.3f} over {span:.2f} s (target within 10 % of 1)")
            if not abs(gain - 1) <= 0.10:
                misses.append(f"{name} chan {chan}: gain {gain:.3f}")


def main(argv=None):
    parser = argparse.ArgumentParser(prog="tgmodel.loops")
    sub = parser.add_subparsers(dest="command", required=True)
    check = sub.add_parser("check", help="evaluate one back-end run")
    check.add_argument("--dir", required=True)
    check.add_argument("--case", required=True, choices=sorted(evaluators()))
    check.add_argument("--chans", type=int, default=NUM_CHAN, choices=range(1, NUM_CHAN + 1),
                       help="enabled channels, the first ones")
    run = sub.add_parser("trials", help="run and evaluate seeded back-end trials")
    run.add_argument("--case", required=True, choices=sorted(evaluators()))
    run.add_argument("--n", type=int, default=100)
    run.add_argument("--bench", required=True)
    run.add_argument("--out", required=True)
    run.add_argument("--jobs", type=int, default=3)
    run.add_argument("--first-seed", type=int, default=1000)
    run.add_argument("--plusargs", default="")
    run.add_argument("--target", default="trials")
    model = sub.add_parser("bandwidth", help="noise bandwidth of the loop model per code")
    opts = parser.parse_args(argv)

    if opts.command == "check":
        checker = Checker(f"backend {opts.case}")
        if opts.case in ("uc1", "quick"):
            evaluators()[opts.case](opts.dir, checker, opts.chans)
        elif opts.chans != NUM_CHAN:
            parser.error(f"--chans is not taken by case {opts.case}")
        else:
            evaluators()[opts.case](opts.dir, checker)
        return checker.finish()
    if opts.command == "trials":
        return trials(opts)
    for code, bandwidth in enumerate(BANDWIDTHS):
        print(f"code {code}: table {bandwidth:g} Hz, model {noise_bandwidth(code):.3f} Hz")
    return 0


if __name__ == "__main__":
    sys.exit(main())
