# -----------------------------------------------------------------------------
# sc.py : suppressed-carrier back-end run checks
# -----------------------------------------------------------------------------

import argparse
import re
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import numpy as np
from scipy.optimize import brentq, minimize_scalar
from scipy.signal import correlate, lfilter, welch
from scipy.special import erfc, erfcinv, jv
from scipy.stats import beta

from tgmodel import moments
from tgmodel import records as rec
from tgmodel import tones
from tgmodel.dsp import FS, R_CH, Checker
from tgmodel.epochs import epoch_schedule
from tgmodel.loops import BANDWIDTHS, load_bench, load_track, run_one, unwrapped_error
from tgmodel.plant import (MOD_BPSK, MOD_QPSK, MOD_UQPSK, load_boundaries, load_plant,
                           load_symbols, load_truth)

NUM_CHAN = 4
CHAN_DELAY = 52
SUP_SEARCH, SUP_PULL_IN, SUP_TRACK, SUP_COAST = 1, 2, 3, 4
LOOP_FLL_WIDE, LOOP_COSTAS = 1, 4
EV_SLIP, EV_LOCK_LOSS, EV_COMMIT = 2, 5, 9
SRC_SUP = 0
TICK_CYCLES = 1024          # loop ticks of one channel
COMMIT_EVENT_CYCLES = 16    # switch to event_o, 12 for the event queue and a margin
STATUS_FIELDS = ["state", "mode", "lock_metric", "locks", "amplitude"]
MOD_NAMES = {MOD_BPSK: "BPSK", MOD_QPSK: "QPSK", MOD_UQPSK: "UQPSK"}
POWER = {MOD_BPSK: 2, MOD_QPSK: 4, MOD_UQPSK: 2}

SETTLE_S = 0.02            # after the first TRACK entry, four time constants of Bw300
SETTLE_LOW_S = 0.5         # the same at 1 ksym/s, one lock filter length (2^9 symbols)
LOCK_HOLD_S = 0.04         # least time in TRACK before the end of a run
PHASE_BOUND_RAD = 0.1      # static phase error of the NCO in track
SOFT_LOSS_DB = 1.0         # soft-symbol error rate against theory
BER_TARGET = 1e-3
BER_LOSS_DB = 0.5
BER_MIN_ERRORS = 100
BER_POINTS = 3
BER_SEEDS = 2
STREAM_SAMPLES = 2 ** 20   # per channel, the last 0.18 s of a BER run
STREAM_EBN0_DB = 0.1      # fit against the plant, about six standard deviations
FLL_GAIN_TOLERANCE = 0.15  # symbol FLLs from Es/N0 5 dB
FADE_S = 12.0              # qpsk_hold fade of channel 3
SYM_LAG_SHIFT = 8          # lag filter of the symbol indicators
SYM_LOCK_SHIFT = 9         # lock filter of the symbol indicators

# template search: ratio and variance thresholds (Q8.8) at 1, 4, 16 and
# 32 ksym/s, and the cycles from t_ref to the result besides the two passes
# (last transform, setup, claim erasure, and 41 cycles of pipeline, choice,
# interpolation and ratio test, as measured in acq_template at R = 11)
TEMPLATE_RATIO_THR = [0x140, 0x124, 0x114, 0x110]
TEMPLATE_VAR_THR = [0x400, 0x1000, 0x8000, 0xFFFF]
TEMPLATE_RESULT_BASE = 57_399 + 3 + 91 + 41

# =============================================================================
# Theory
# =============================================================================


def qfunc(x):
    return 0.5 * erfc(np.asarray(x) / np.sqrt(2.0))


def arm_error_rate(es_n0):
    """Antipodal error rate for a symbol energy to noise density ratio."""
    return qfunc(np.sqrt(2.0 * es_n0))


def ebn0_for_ber(ber):
    return 10 * np.log10(erfcinv(2 * ber) ** 2)


def arm_snr(params, branch):
    """Es/N0 (linear) of one arm of the plant's modulation."""
    cn0 = 10 ** (params["cn0_db"] / 10)
    rate = params["sym_rate"]
    modulation = params["modulation"]
    if modulation == MOD_BPSK:
        return cn0 / rate
    if modulation == MOD_QPSK:
        return 0.5 * cn0 / rate
    ratio = 10 ** (params["q_power_db"] / 10)
    if branch == 0:
        return cn0 / (1 + ratio) / rate
    return cn0 * ratio / (1 + ratio) / (rate / 2 ** params["q_rate_log2"])


def binomial_interval(errors, count, level=0.95):
    """Two-sided Clopper-Pearson interval of an error rate."""
    tail = (1 - level) / 2
    low = beta.ppf(tail, errors, count - errors + 1) if errors > 0 else 0.0
    high = beta.ppf(1 - tail, errors + 1, count - errors) if errors < count else 1.0
    return low, high


# =============================================================================
# Run files
# =============================================================================


def load_case(directory):
    info = {"chan": {}, "switch": [], "enable": {}}
    for line in Path(directory, "sc_case.txt").read_text().splitlines():
        fields = line.split()
        if fields[0] == "chan":
            info["chan"][int(fields[1])] = {
                "bw": int(fields[3]), "step_time": float(fields[5]), "step_rad": float(fields[6]),
                "inject_rad": float(fields[8]), "inject_hz": float(fields[9])}
        elif fields[0] == "switch":
            info["switch"].append((int(fields[1]), float(fields[2]), int(fields[3])))
        elif fields[0] == "enable":
            info["enable"][int(fields[1])] = int(fields[2])
        elif fields[0] == "case":
            info["case"] = fields[1]
        else:
            info[fields[0]] = float(fields[1])
    return info


def enabled_channels(case):
    """Channels the bench enabled. A run without the enable lines enabled all
    four."""
    if not case["enable"]:
        return list(range(NUM_CHAN))
    return [c for c in range(NUM_CHAN) if case["enable"].get(c, 0)]


def run_seconds(directory):
    """Length of the run, from the early end when the bench took one."""
    info = load_bench(directory)
    end = info["run_cycles"]
    stop = Path(directory, "sc_stop.txt")
    if stop.exists():
        end = min(end, int(stop.read_text().split()[1]))
    return end / FS


def load_status(directory):
    raw = np.fromfile(Path(directory, "sc_status.bin"), dtype="<f8")
    width = 1 + NUM_CHAN * len(STATUS_FIELDS)
    table = raw[:len(raw) // width * width].reshape(-1, width)
    status = []
    for c in range(NUM_CHAN):
        columns = {"cycle": table[:, 0]}
        for k, name in enumerate(STATUS_FIELDS):
            columns[name] = table[:, 1 + c * len(STATUS_FIELDS) + k]
        status.append(columns)
    return status


def load_soft(directory):
    """Soft symbols per (channel, branch) as cycle and value arrays."""
    code = np.fromfile(Path(directory, "sc_soft.bin"), dtype="<f8").astype(np.int64)
    value = (code & 0xFF) - 128
    lane = (code >> 8) & 7
    cycle = code >> 11
    soft = {}
    for c in range(NUM_CHAN):
        for branch in (0, 1):
            keep = lane == 2 * c + branch
            soft[(c, branch)] = (cycle[keep], value[keep])
    return soft


def load_q_symbols(directory, stem):
    if not Path(directory, f"{stem}_qsymbols.txt").exists():
        return None
    starts, symbols, _ = load_boundaries(directory, stem, "q")
    return starts, symbols


def load_events(directory):
    path = Path(directory, "events.txt")
    text = path.read_text().split()
    return np.array(text, dtype=np.int64).reshape(-1, 5) if text else np.zeros((0, 5), np.int64)


# =============================================================================
# Figures from the truth
# =============================================================================


def track_entry(track):
    """Time of the TRACK entry in COSTAS from which the channel stays there to
    the end of the run, or None."""
    good = (track["state"] == SUP_TRACK) & (track["mode"] == LOOP_COSTAS)
    if len(good) == 0 or not good[-1]:
        return None
    bad = np.nonzero(~good)[0]
    first = bad[-1] + 1 if len(bad) else 0
    return track["n"][first] / FS


def residual_at_pull_in(track):
    """Loop frequency against the truth at the first logged sample of the
    first PULL_IN with the wide FLL running, so after the load, Hz, or None."""
    state = track["state"]
    entries = np.nonzero((state[1:] == SUP_PULL_IN) & (state[:-1] == SUP_SEARCH))[0]
    if len(entries) == 0:
        return None, None
    k = entries[0] + 1
    while k < len(state) and state[k] == SUP_PULL_IN and track["mode"][k] != LOOP_FLL_WIDE:
        k += 1
    if k == len(state) or state[k] != SUP_PULL_IN:
        return None, None
    return track["loop_hz"][k] - track["true_hz"][k], track["n"][k] / FS


def folded_phase(error_cycles, power):
    """Mean phase error in cycles on the Costas lock grid of 1/power cycle,
    and the coherence of the folded phasor."""
    phasor = np.mean(np.exp(2j * np.pi * power * np.asarray(error_cycles)))
    return np.angle(phasor) / (2 * np.pi * power), np.abs(phasor)


def window(columns, key, start, stop=np.inf):
    keep = (columns[key] >= start) & (columns[key] < stop)
    return {k: v[keep] for k, v in columns.items()}


def settle_time(params):
    return SETTLE_S if params["sym_rate"] >= 64e3 else SETTLE_LOW_S


# =============================================================================
# Soft symbols against the plant's data
# =============================================================================


def match_symbols(cycles, values, starts, data, label, checker):
    """Aligns soft symbols with one plant data stream by correlation and
    returns errors, count and latency (cycles), or None."""
    if len(values) < 64:
        checker.true(f"{label}: soft symbols in the window", False, f"{len(values)}")
        return None
    ends = np.append(starts[1:] + CHAN_DELAY, np.iinfo(np.int64).max)
    lo = np.searchsorted(ends, cycles[0] - 0.002 * FS - 64 * (ends[1] - ends[0]))
    hi = np.searchsorted(ends, cycles[-1], side="right")
    if hi - lo < len(values):
        checker.true(f"{label}: plant symbols cover the soft window", False,
                     f"{hi - lo} of {len(values)}")
        return None
    decisions = np.where(values > 0, 1.0, -1.0)
    score = correlate(data[lo:hi].astype(float), decisions, mode="valid", method="fft")
    lag = int(np.argmax(np.abs(score)))
    sign = 1 if score[lag] > 0 else -1
    expected = sign * data[lo + lag:lo + lag + len(values)]
    errors = int(np.sum((values > 0) != (expected > 0)) + np.sum(values == 0))
    latency = cycles - ends[lo + lag:lo + lag + len(values)]
    return errors, len(values), latency, abs(score[lag]) / len(values)


def check_soft(directory, c, params, start_s, checker, label, loss_db=SOFT_LOSS_DB):
    """Soft symbols of the track window against the plant's I and Q data.
    Returns {branch: (errors, count)}."""
    soft = load_soft(directory)
    stem = f"ch{c}"
    i_starts, i_data = load_symbols(directory, stem)
    q_file = load_q_symbols(directory, stem)
    modulation = params["modulation"]
    branches = (0,) if modulation == MOD_BPSK else (0, 1)
    results = {}
    for branch in branches:
        cycles, values = soft[(c, branch)]
        keep = cycles >= start_s * FS
        cycles, values = cycles[keep], values[keep]
        name = f"{label} {'Q' if branch else 'I'} soft symbols"

        # the QPSK lock point decides which arm each branch carries
        streams = []
        if modulation == MOD_QPSK or branch == 0:
            streams.append(("I", i_starts, i_data))
        if modulation == MOD_QPSK or branch == 1:
            if q_file is None:
                checker.true(f"{name}: plant Q symbol file present", False)
            else:
                streams.append(("Q", q_file[0], q_file[1]))
        if not streams:
            continue

        best = None
        for arm, starts, data in streams:
            found = match_symbols(cycles, values, starts, data, name, checker)
            if found is not None and (best is None or found[3] > best[1][3]):
                best = (arm, found)
        if best is None:
            continue
        arm, (errors, count, latency, _) = best
        snr = arm_snr(params, 0 if arm == "I" else 1)
        theory = float(arm_error_rate(snr))
        allowed = float(arm_error_rate(snr * 10 ** (-loss_db / 10)))
        allowed += 4 * np.sqrt(allowed * (1 - allowed) / count)
        rate = errors / count
        print(f"    {name}: {count} symbols against plant arm {arm}, {errors} errors, "
              f"rate {rate:.4g}, theory {theory:.4g} at Es/N0 {10 * np.log10(snr):.2f} dB, "
              f"latency {np.median(latency):.0f} cycles")
        checker.below(f"{name}: error rate (theory {theory:.4g}, {loss_db:g} dB and 4 sigma)",
                      rate, allowed)
        # A change of the UQPSK Q offset gives one Q symbol of another
        # length, so a few Q symbols may sit one I symbol off.
        period = FS / params["sym_rate"] * (2 ** params["q_rate_log2"] if arm == "Q" else 1)
        regular = np.abs(latency - np.median(latency)) <= 0.5 * period
        allowed_odd = max(2, count // 1000) if modulation == MOD_UQPSK and arm == "Q" else 0
        checker.below(f"{name}: symbols off the regular latency", int(np.sum(~regular)),
                      allowed_odd)
        checker.true(f"{name}: every regular symbol reported after its end",
                     np.min(latency[regular]) > 0,
                     f"least latency {np.min(latency[regular])} cycles")
        results[branch] = (errors, count)
    return results


# =============================================================================
# Case evaluations
# =============================================================================


def check_lock(directory, c, checker, label, run_s, need_hold_s=LOCK_HOLD_S):
    """TRACK in COSTAS held to the end, NCO on the carrier. Returns the track
    entry time or None."""
    params = load_plant(directory, f"ch{c}")
    track = load_track(directory, c)
    entry = track_entry(track)
    text = "never" if entry is None else f"{entry * 1e3:.1f} ms"
    held = entry is not None and run_s - entry >= need_hold_s
    checker.true(f"{label}: TRACK in COSTAS held to the end, at least "
                 f"{need_hold_s * 1e3:.0f} ms", held, f"entry {text}")
    if not held:
        return None

    settled = window(track, "n", (entry + settle_time(params)) * FS)
    if len(settled["n"]) < 16:
        checker.true(f"{label}: settled track window", False, f"{len(settled['n'])} samples")
        return None
    power = POWER[params["modulation"]]
    mean, coherence = folded_phase(settled["error"], power)
    checker.below(f"{label}: NCO phase error on the 1/{power} cycle grid, rad",
                  abs(2 * np.pi * mean), PHASE_BOUND_RAD)
    checker.above(f"{label}: coherence of the folded phase error", coherence, 0.5)
    bandwidth = BANDWIDTHS[int(np.max(settled["bw"]))]
    offset = float(np.mean(settled["loop_hz"] - settled["true_hz"]))
    checker.below(f"{label}: mean loop frequency against the carrier, Hz", abs(offset),
                  0.3 * bandwidth + 2.0)
    return entry


def check_residual(directory, c, checker, label):
    params = load_plant(directory, f"ch{c}")
    residual, when = residual_at_pull_in(load_track(directory, c))
    rate = params["sym_rate"]
    if residual is None:
        checker.true(f"{label}: PULL_IN entered from SEARCH", False)
        return None
    print(f"    {label}: search residual {residual:+.1f} Hz at {when * 1e3:.1f} ms "
          f"({residual / rate:+.4f} Rs)")
    checker.below(f"{label}: search residual frequency against Rs/4, Hz", abs(residual),
                  rate / 4)
    return residual


def report_amplitude(directory, c, params, label):
    """S from the loop status, restart count symbols after each PULL_IN entry,
    against the plant's symbol amplitude. Before timing lock S reads
    sqrt(abs(1 - 2 tau)) of it for a timing error of tau symbols."""
    status = load_status(directory)[c]
    state = status["state"]
    word = int(np.floor(params["sym_rate"] / R_CH * 2 ** 32 + 0.5))
    plant = moments.expected_amplitude(params["amplitude"], word)
    if plant ** 2 < 4 * 4096:
        print(f"    {label}: S of the plant {plant:.1f} is below the resolution of the status "
              f"amplitude (S^2 / 2^12), not reported")
        return
    after = moments.SPEC_SYMBOLS / params["sym_rate"] * FS
    for k in np.nonzero((state[1:] == SUP_PULL_IN) & (state[:-1] != SUP_PULL_IN))[0] + 1:
        rows = np.nonzero(status["cycle"] <= status["cycle"][k] + after)[0]
        seen = np.sqrt(status["amplitude"][rows[-1]] * 4096)
        print(f"    {label}: S {seen:.0f} {moments.SPEC_SYMBOLS} symbols after the PULL_IN entry "
              f"at {status['cycle'][k] / FS * 1e3:.1f} ms, {seen / plant:.3f} of the plant's "
              f"{plant:.0f}")


def evaluate_lock(directory, checker, with_soft=True):
    """Line and template cases: lock, phase, frequency, residual, symbols."""
    info = load_bench(directory)
    case = load_case(directory)
    run_s = run_seconds(directory)
    lock_within = case.get("lock_within")
    residuals = []
    misses = []
    channels = enabled_channels(case)
    checker.above("enabled channels", len(channels), 1)
    for c in range(NUM_CHAN):
        if c not in channels:
            print(f"    chan {c}: disabled in this run, not checked")
            continue
        params = load_plant(directory, f"ch{c}")
        label = (f"seed {int(info['seed'])} chan {c} {MOD_NAMES[params['modulation']]} "
                 f"{params['sym_rate'] / 1e3:g} ksym/s {params['cn0_db']:g} dB-Hz "
                 f"offset {params['offset'] / 1e3:+.1f} kHz rate {params['rate'] / 1e3:+.0f} kHz/s")
        before = checker.failed
        residual = check_residual(directory, c, checker, label)
        if residual is not None:
            residuals.append(residual)
        report_amplitude(directory, c, params, label)
        entry = check_lock(directory, c, checker, label, run_s)
        if entry is not None and lock_within is not None:
            checker.below(f"{label}: TRACK entry in COSTAS, s", entry, lock_within)
        if entry is not None and with_soft:
            check_soft(directory, c, params, entry + settle_time(params), checker, label)
        if checker.failed > before:
            misses.append(label)
    return {"residuals": residuals, "misses": misses}


def load_stream(directory):
    """Channel-stream samples of the BER case per channel, complex codes."""
    code = np.fromfile(Path(directory, "sc_stream.bin"), dtype="<f8").astype(np.int64)
    chan = code >> 32
    value = ((code >> 16) & 0xFFFF) - 32768 + 1j * ((code & 0xFFFF) - 32768)
    return {c: value[chan == c] for c in range(NUM_CHAN)}


def nrz_shape(freq, sym_rate, folds=40):
    """Power density of unit-amplitude NRZ data as the plant's channel samples
    carry it (each sample the mean over its step), folded at R_CH, 1/Hz."""
    total = np.zeros_like(freq)
    for k in range(-folds, folds + 1):
        shifted = freq + k * R_CH
        total += np.sinc(shifted / sym_rate) ** 2 / sym_rate * np.sinc(shifted / R_CH) ** 2
    return total


def stream_cn0(samples, sym_rate, segment=4096):
    """C/N0 of a BPSK channel stream in dB-Hz, independent of the plant's
    settings: a weighted least-squares fit of a flat noise density plus the
    NRZ data spectrum to the Welch periodogram. The carrier left in the
    samples is taken out first at half the frequency of the squared line."""
    size = 1 << int(np.ceil(np.log2(2 * len(samples))))
    line = np.argmax(np.abs(np.fft.fft(samples ** 2, size)))
    offset = np.fft.fftfreq(size, 1 / R_CH)[line] / 2
    samples = samples * np.exp(-2j * np.pi * offset * np.arange(len(samples)) / R_CH)
    freq, density = welch(samples, fs=R_CH, nperseg=segment, return_onesided=False,
                          detrend=False)
    shape = nrz_shape(freq, sym_rate)
    carrier, floor = 0.0, float(np.mean(density))
    for _ in range(4):
        weight = 1.0 / (floor + carrier * shape) ** 2
        normal = np.array([[np.sum(weight), np.sum(weight * shape)],
                           [np.sum(weight * shape), np.sum(weight * shape ** 2)]])
        floor, carrier = np.linalg.solve(normal, [np.sum(weight * density),
                                                  np.sum(weight * density * shape)])
    return 10 * np.log10(carrier / floor)


def first_track(track):
    good = (track["state"] == SUP_TRACK) & (track["mode"] == LOOP_COSTAS)
    index = np.nonzero(good)[0]
    return None if len(index) == 0 else track["n"][index[0]] / FS


def evaluate_ber(directory, checker):
    """Soft-symbol errors per channel, counted from SETTLE_S after the first
    TRACK entry in COSTAS, which must hold to the end of the run. The Eb/N0
    is the plant's, and the stream the design received must show it."""
    info = load_bench(directory)
    run_s = run_seconds(directory)
    stream = load_stream(directory) if Path(directory, "sc_stream.bin").exists() else None
    checker.true("channel stream of the BER case recorded", stream is not None)
    points = []
    for c in range(NUM_CHAN):
        params = load_plant(directory, f"ch{c}")
        ebn0_db = 10 * np.log10(arm_snr(params, 0))
        label = f"seed {int(info['seed'])} chan {c} BPSK Eb/N0 {ebn0_db:.2f} dB"

        if stream is not None:
            count = len(stream[c])
            if checker.above(f"{label}: stream samples for the C/N0 fit", count,
                             STREAM_SAMPLES):
                measured = stream_cn0(stream[c], params["sym_rate"]) - \
                    10 * np.log10(params["sym_rate"])
                print(f"    {label}: Eb/N0 {measured:.3f} dB in the last {count} stream samples")
                checker.within(f"{label}: Eb/N0 of the channel stream against the plant, dB",
                               measured, ebn0_db, STREAM_EBN0_DB)

        entry = check_lock(directory, c, checker, label, run_s, need_hold_s=0.2)
        if entry is None:
            continue
        first = first_track(load_track(directory, c))
        if not checker.true(f"{label}: TRACK in COSTAS held from its first entry", first == entry,
                            f"first {first * 1e3:.1f} ms, last {entry * 1e3:.1f} ms"):
            continue
        start = entry + SETTLE_S
        print(f"    {label}: TRACK at {entry * 1e3:.1f} ms, errors counted from "
              f"{start * 1e3:.1f} ms to {run_s * 1e3:.1f} ms")
        found = check_soft(directory, c, params, start, checker, label, loss_db=BER_LOSS_DB)
        if 0 not in found:
            continue
        errors, count = found[0]
        expected = (run_s - start) * params["sym_rate"]
        checker.within(f"{label}: soft symbols against the window length times Rs", count,
                       expected, 0.01 * expected)
        points.append((ebn0_db, errors, count, run_s - start))
    return points


def ber_loss(ebn0_db, rate):
    """Eb/N0 lost against theory at a measured error rate, dB."""
    if rate <= 0 or rate >= 0.5:
        return np.nan
    return float(ebn0_db - ebn0_for_ber(rate))


def report_ber(points, checker, target):
    """BER per Eb/N0 pooled over channels and runs, each point's loss against
    theory, and the shift of the theory curve that fits every point."""
    table = {}
    for ebn0_db, errors, count, _ in points:
        key = round(ebn0_db, 2)
        table.setdefault(key, [0, 0])
        table[key][0] += errors
        table[key][1] += count
    if not checker.above(f"{target}: Eb/N0 points measured", len(table), BER_POINTS):
        return
    for ebn0_db in sorted(table):
        errors, count = table[ebn0_db]
        low, high = binomial_interval(errors, count)
        rate = errors / count
        theory = float(arm_error_rate(10 ** (ebn0_db / 10)))
        loss = ber_loss(ebn0_db, rate)
        print(f"{target}: Eb/N0 {ebn0_db:.2f} dB, {count} symbols, {errors} errors, "
              f"BER {rate:.3e} (95 % {low:.3e} to {high:.3e}), theory {theory:.3e}, "
              f"loss {loss:+.2f} dB (95 % {ber_loss(ebn0_db, low):+.2f} to "
              f"{ber_loss(ebn0_db, high):+.2f} dB)")
        checker.above(f"{target}: errors at {ebn0_db:.2f} dB", errors, BER_MIN_ERRORS)
        checker.within(f"{target}: loss against theory at {ebn0_db:.2f} dB, dB", loss, 0.0,
                       BER_LOSS_DB)
        # a rate clearly below theory means the plant's noise is wrong
        checker.above(f"{target}: upper 95 % bound against theory at {ebn0_db:.2f} dB", high,
                      theory)
    if sum(table[x][0] for x in table) == 0:
        return

    # The fitted shift weighs every point by its count, so the curvature of
    # the curve between the points adds no bias. Its 95 % interval is where
    # the log-likelihood lies within 1.92 of the best.
    fit = [(x, table[x][0], table[x][1]) for x in sorted(table)]

    def cost(shift):
        total = 0.0
        for x, errors, count in fit:
            rate = float(np.clip(arm_error_rate(10 ** ((x - shift) / 10)), 1e-300, 1 - 1e-16))
            total -= errors * np.log(rate) + (count - errors) * np.log1p(-rate)
        return total

    best = minimize_scalar(cost, bounds=(-3.0, 6.0), method="bounded",
                           options={"xatol": 1e-4})
    loss = float(best.x)
    floor = cost(loss) + 1.92

    def edge(limit):
        if cost(limit) < floor:
            return limit
        return brentq(lambda shift: cost(shift) - floor, *sorted((loss, limit)))

    low, high = edge(-3.0), edge(6.0)
    theory_db = ebn0_for_ber(BER_TARGET)
    print(f"{target}: fitted BER 1e-3 at Eb/N0 {theory_db + loss:.2f} dB against theory "
          f"{theory_db:.2f} dB, loss {loss:+.2f} dB (95 % {low:+.2f} to {high:+.2f} dB)")
    checker.within(f"{target}: fitted Eb/N0 loss, dB", loss, 0.0, BER_LOSS_DB)


def evaluate_fll(directory, checker):
    """Open-loop gain of the held wide FLL at the injection frequency, from
    the truth, relative to the 60 dB-Hz channels. The open-loop gain 1/E - 1
    is proportional to the discriminator gain for any linear loop filter."""
    info = load_bench(directory)
    case = load_case(directory)
    gains = {}
    for c in range(NUM_CHAN):
        params = load_plant(directory, f"ch{c}")
        label = f"seed {int(info['seed'])} chan {c} {MOD_NAMES[params['modulation']]} " \
                f"{params['cn0_db']:g} dB-Hz"
        track = load_track(directory, c)
        wide = np.nonzero(track["mode"] == LOOP_FLL_WIDE)[0]
        if len(wide) == 0:
            checker.true(f"{label}: wide FLL reached", False)
            continue
        start = track["n"][wide[0]] / FS + 1.0
        part = window(track, "n", start * FS)
        held = len(part["n"]) > 0 and np.all(part["mode"] == LOOP_FLL_WIDE)
        checker.true(f"{label}: wide FLL held through the window", held,
                     f"{len(part['n'])} samples")
        if not held:
            continue
        freq = case["chan"][c]["inject_hz"]
        amplitude = case["chan"][c]["inject_rad"]
        t = part["n"] / FS
        cycles = np.floor((t[-1] - t[0]) * freq)
        if cycles < 8:
            checker.true(f"{label}: eight injection cycles in the window", False, f"{cycles:g}")
            continue
        keep = t < t[0] + cycles / freq
        t = t[keep]
        injected = -amplitude * freq * np.cos(2 * np.pi * freq * t)
        error = part["true_hz"][keep] + injected - part["loop_hz"][keep]
        reference = np.exp(-2j * np.pi * freq * t)
        response = np.sum(error * reference) / np.sum(injected * reference)
        gains[c] = 1.0 / response - 1.0
        print(f"    {label}: error response {abs(response):.4f} at {freq:g} Hz, "
              f"open-loop gain {abs(gains[c]):.4f} at {np.degrees(np.angle(gains[c])):.1f} deg")
    if 2 not in gains or 3 not in gains:
        checker.true("FLL gain reference channels at 60 dB-Hz measured", False)
        return gains
    reference = 0.5 * (gains[2] + gains[3])
    ratios = {}
    for c, gain in gains.items():
        ratio = abs(gain) / abs(reference)
        ratios[c] = ratio
        params = load_plant(directory, f"ch{c}")
        checker.within(f"FLL gain at {params['cn0_db']:g} dB-Hz, chan {c}, relative to 60 dB-Hz",
                       ratio, 1.0, FLL_GAIN_TOLERANCE)
    return ratios


def evaluate_step(directory, checker, window_s=0.1):
    """UQPSK phase steps: every channel ends on the 0 or 180 degree point,
    judged after its last return to TRACK in COSTAS."""
    info = load_bench(directory)
    case = load_case(directory)
    run_s = run_seconds(directory)
    return_by = case.get("return_by")
    outcomes = {}
    for c in range(NUM_CHAN):
        track = load_track(directory, c)
        step = case["chan"][c]
        angle = np.degrees(step["step_rad"])
        label = f"seed {int(info['seed'])} chan {c} step {angle:.1f} deg"
        before = checker.failed
        costas = np.nonzero(track["mode"] == LOOP_COSTAS)[0]
        if len(costas):
            first, _ = folded_phase(track["error"][costas[0]:costas[0] + 1], 2)
            print(f"    {label}: first COSTAS tick at {track['n'][costas[0]] / FS * 1e3:.1f} ms "
                  f"with phase {first * 360:+.1f} deg on the 180 degree grid")
        ahead = window(track, "n", (step["step_time"] - 0.05) * FS, step["step_time"] * FS)
        in_track = len(ahead["n"]) > 0 and np.all(ahead["state"] == SUP_TRACK)
        checker.true(f"{label}: in TRACK before the step", in_track)

        # loss and return after the step
        after = window(track, "n", step["step_time"] * FS)
        good = (after["state"] == SUP_TRACK) & (after["mode"] == LOOP_COSTAS)
        out = np.nonzero(~good)[0]
        loss = after["n"][out[0]] / FS if len(out) else None
        entry = track_entry(track)
        back = None if loss is None or entry is None or entry < loss else entry
        outcome = {"angle": angle, "step": step["step_time"], "loss": loss, "back": back,
                   "phase": None, "pass": False}
        outcomes[c] = outcome
        print(f"    {label}: step at {step['step_time'] * 1e3:.1f} ms, "
              + ("TRACK in COSTAS held" if loss is None else
                 f"left TRACK in COSTAS at {loss * 1e3:.1f} ms, "
                 + ("not back" if back is None else f"back at {back * 1e3:.1f} ms")))
        if not checker.true(f"{label}: TRACK in COSTAS at the end of the run",
                            entry is not None and good[-1]):
            continue
        if loss is not None and return_by is not None:
            checker.below(f"{label}: return to TRACK in COSTAS after the step, s", back,
                          return_by)

        # end window opens after the return has settled
        opens = run_s - window_s
        settled = entry + SETTLE_S
        if not checker.true(f"{label}: end window opens {SETTLE_S * 1e3:.0f} ms after the "
                            f"last TRACK entry", settled <= opens,
                            f"entry {entry * 1e3:.1f} ms, window from {opens * 1e3:.1f} ms"):
            continue
        end = window(track, "n", opens * FS)
        mean, coherence = folded_phase(end["error"], 2)
        outcome["phase"] = mean * 360
        checker.true(f"{label}: TRACK in the last {window_s * 1e3:.0f} ms",
                     len(end["n"]) > 0 and np.all(end["state"] == SUP_TRACK))
        checker.below(f"{label}: end phase on the 180 degree grid, deg", abs(mean * 360), 22.5)
        checker.above(f"{label}: coherence at the end", coherence, 0.5)
        outcome["pass"] = checker.failed == before
    return outcomes


def step_line(c, outcome):
    def ms(value):
        return "none" if value is None else f"{value * 1e3:.1f} ms"
    phase = "-" if outcome["phase"] is None else f"{outcome['phase']:+.1f} deg"
    return (f"chan {c} step {outcome['angle']:.1f} deg at {ms(outcome['step'])}, TRACK lost "
            f"{ms(outcome['loss'])}, back {ms(outcome['back'])}, end phase {phase} on the 180 "
            f"degree grid, {'pass' if outcome['pass'] else 'fail'}")


def evaluate_hold(directory, checker, hold_s=10.0):
    """QPSK held in track, lock indicator locked and unlocked against the
    mean of cos 4 phi from the truth."""
    info = load_bench(directory)
    run_s = run_seconds(directory)
    status = load_status(directory)
    figures = {}
    for c in range(NUM_CHAN):
        params = load_plant(directory, f"ch{c}")
        track = load_track(directory, c)
        label = f"seed {int(info['seed'])} chan {c} QPSK 1 ksym/s 35 dB-Hz"
        fade = FADE_S if c == 3 else run_s
        part = window(track, "n", 0, fade * FS)
        entry = track_entry(part)
        span = 0.0 if entry is None else fade - entry
        need = hold_s
        checker.above(f"{label}: time held in TRACK, s", span, need)
        if entry is None:
            continue

        start = entry + SETTLE_LOW_S
        locked = window(status[c], "cycle", start * FS, fade * FS)
        truth = window(track, "n", start * FS, fade * FS)
        metric = float(np.mean(locked["lock_metric"]))
        expected = float(np.mean(np.cos(2 * np.pi * 4 * truth["error"])))
        figures[c] = {"locked": metric, "expected": expected,
                      "spread": float(np.std(locked["lock_metric"]))}
        print(f"    {label}: lock indicator {metric:.3f} (std {figures[c]['spread']:.3f}) "
              f"against mean cos 4 phi {expected:.3f} from the truth")
        checker.within(f"{label}: locked indicator against the truth", metric, expected, 0.1)

        if c == 3:
            unlocked = window(status[c], "cycle", (fade + 0.5) * FS)
            if len(unlocked["cycle"]) == 0:
                checker.true(f"{label}: faded window present", False)
                continue
            value = float(np.mean(unlocked["lock_metric"]))
            figures[c]["unlocked"] = value
            print(f"    {label}: lock indicator {value:.3f} 0.5 s into a 30 dB fade")
            checker.below(f"{label}: unlocked indicator magnitude", abs(value), 0.2)
            checker.true(f"{label}: TRACK left in the fade",
                         not np.any(window(track, "n", (fade + 0.5) * FS)["state"] == SUP_TRACK))
    return figures


def commit_switches(directory, case, checker):
    """Modulation switches the bench applied, each checked against the commit
    rule of the interface: applied in the cycle after the first loop tick of
    the channel at or after the cycle that follows the request, with the
    channel's ticks 1024 cycles apart. Returns (chan, old, new, cycle, tick) rows."""
    found = re.findall(
        r"chan (\d+): modulation (\d+) to (\d+) from cycle (\d+), tick (-?\d+)",
        Path(directory, "log").read_text())
    applied = sorted(tuple(int(field) for field in row) for row in found)
    requests = sorted((c, int(round(when * FS)), m) for c, when, m in case["switch"])
    checker.equal("modulation switches applied", len(applied), len(requests))
    rows = []
    pairs = [pair for c in range(NUM_CHAN)
             for pair in zip([row for row in applied if row[0] == c],
                             [row for row in requests if row[0] == c])]
    for (c, old, new, cycle, tick), (_, request, mod) in pairs:
        name = f"chan {c} switch to {MOD_NAMES.get(mod, mod)} requested at cycle {request}"
        checker.equal(f"{name}: modulation applied", new, mod)
        checker.within(f"{name}: tick less the request, cycles", tick - request,
                       (1 + TICK_CYCLES) / 2, (TICK_CYCLES - 1) / 2)
        checker.equal(f"{name}: first cycle of the new set less its tick", cycle - tick, 1)
        rows.append((c, old, new, cycle, tick))
    for c in range(NUM_CHAN):
        ticks = [tick for chan, _, _, _, tick in rows if chan == c]
        checker.true(f"chan {c}: switch ticks on one tick phase",
                     len({tick % TICK_CYCLES for tick in ticks}) <= 1,
                     f"ticks {ticks}")
    return rows


def evaluate_commit(directory, checker):
    """BPSK to QPSK and back in track: one commit event per switch of each
    channel, no lock loss, slip or phase step."""
    info = load_bench(directory)
    case = load_case(directory)
    run_s = run_seconds(directory)
    events = load_events(directory)
    switches = commit_switches(directory, case, checker)

    for c in range(NUM_CHAN):
        label = f"seed {int(info['seed'])} chan {c}"
        times = [when for chan, when, _ in case["switch"] if chan == c]
        first = min(times)
        track = load_track(directory, c)
        entry = track_entry(track)
        checker.true(f"{label}: TRACK in COSTAS from before the first commit to the end",
                     entry is not None and entry < first - 0.05,
                     "never" if entry is None else f"entry {entry * 1e3:.1f} ms")

        # events from 50 ms before the first commit, so that a lock loss
        # followed by a return to TRACK is counted
        mine = events[(events[:, 2] == c) & (events[:, 1] == SRC_SUP)]
        late = mine[mine[:, 0] >= (first - 0.05) * FS]
        checker.equal(f"{label}: lock-loss and slip events from 50 ms before the first commit",
                      int(np.sum(np.isin(late[:, 3], (EV_LOCK_LOSS, EV_SLIP)))), 0)

        # each switch raises its own commit event with the old and new modulation
        commits = mine[mine[:, 3] == EV_COMMIT]
        mine_switches = [row for row in switches if row[0] == c]
        for _, old, new, cycle, _ in mine_switches:
            near = commits[(commits[:, 0] >= cycle)
                           & (commits[:, 0] <= cycle + COMMIT_EVENT_CYCLES)]
            seen = ", ".join(f"cycle {e[0]} arg {e[4]:#x}" for e in near) or "none"
            print(f"    {label}: {MOD_NAMES.get(old, old)} to {MOD_NAMES.get(new, new)} from "
                  f"cycle {cycle}, expected commit event arg {(old << 2) | new:#x}, seen {seen}")
            found = checker.equal(f"{label}: commit event within {COMMIT_EVENT_CYCLES} cycles "
                                  f"of the switch at cycle {cycle}", len(near), 1)
            if found:
                checker.equal(f"{label}: commit event argument at cycle {near[0][0]}",
                              int(near[0][4]), (old << 2) | new)
        checker.equal(f"{label}: commit events in the run", len(commits), len(mine_switches))
        if entry is None:
            continue

        part = window(track, "n", (first - 0.05) * FS)
        error = unwrapped_error(part) / (2 * np.pi)
        block = max(1, int(round(1e-3 * FS / (part["n"][1] - part["n"][0]))))
        means = np.array([np.mean(error[k:k + block])
                          for k in range(0, len(error) - block + 1, block)])
        reference = np.mean(error[part["n"] < first * FS])
        step = float(np.max(np.abs(means - reference)))
        print(f"    {label}: largest 1 ms phase excursion {step:.4f} cycles after "
              f"{first * 1e3:.0f} ms")
        checker.below(f"{label}: phase excursion across the commits, cycles", step, 1.0 / 16)
        checker.true(f"{label}: run extends 100 ms past the last commit",
                     run_s > max(times) + 0.1)
    return {}


def evaluate_arm(directory, checker, settle_s=0.002):
    """UQPSK Q arm outside TRACK, where the offset stays 0: each Q value
    follows the I value of its last I symbol, and 2^n I values lie between
    consecutive Q values."""
    soft = load_soft(directory)
    for c in range(NUM_CHAN):
        params = load_plant(directory, f"ch{c}")
        n = min(params["q_rate_log2"], 3)
        label = f"uqpsk_arm chan {c} ratio {2 ** n}"
        i_cycles, _ = soft[(c, 0)]
        q_cycles, _ = soft[(c, 1)]
        i_cycles = i_cycles[i_cycles >= settle_s * FS]
        q_cycles = q_cycles[q_cycles >= settle_s * FS]
        if not checker.above(f"{label}: I values", len(i_cycles), 1000):
            continue
        checker.within(f"{label}: Q values against I values over 2^n", len(q_cycles),
                       len(i_cycles) / 2 ** n, 2)
        if len(q_cycles) < 2:
            checker.true(f"{label}: two Q values", False)
            continue
        # I values before each Q value, and the gap from the last of them
        before = np.searchsorted(i_cycles, q_cycles, side="left")
        gap = q_cycles[before > 0] - i_cycles[before[before > 0] - 1]
        checker.below(f"{label}: largest gap from the last I value to its Q value, cycles",
                      int(np.max(gap)), 16)
        checker.above(f"{label}: smallest gap from the last I value to its Q value, cycles",
                      int(np.min(gap)), 1)
        between = np.diff(before)
        checker.equal(f"{label}: Q symbols that do not hold 2^n I symbols",
                      int(np.sum(between != 2 ** n)), 0)
        status = load_status(directory)[c]
        checker.true(f"{label}: channel outside TRACK for the run",
                     not np.any(status["state"] == SUP_TRACK))
    return {}


# =============================================================================
# Measurement records and PPS
# =============================================================================

MEAS_TIMEOUT = 16384       # cycles from the epoch to a record sent without its inputs
PPS_SYNC = (2, 3)          # pps_i rise to edge detection, cycles
PPS_EVENT_SLACK = 16       # detection to the event on event_o, cycles
EV_PPS_EARLY = 7
EV_SRC_MEAS = 2
MEAS_AMPLITUDE_TOLERANCE = 0.1
MEAS_HELD_ERROR = 1e-3     # carrier phase error of a held sum, cycles
MEAS_HELD_RECORDS = 3      # least held records per channel


def load_meas_case(directory):
    info = {"chain_en": {}, "tone_en": {}, "consist": {}, "step": {}, "amp_thr": {},
            "pps_rise": []}
    for line in Path(directory, "meas_case.txt").read_text().splitlines():
        fields = line.split()
        key, values = fields[0], [int(v) for v in fields[1:]] if fields[0] != "case" else []
        if key == "case":
            info["case"] = fields[1]
        elif key in ("chain_en", "tone_en", "consist"):
            info[key][values[0]] = values[1]
        elif key == "step":
            c, k, enable, tone_a, tone_b, diff, ratio = values
            info["step"][(c, k)] = {"enable": enable, "tone_a": tone_a, "tone_b": tone_b,
                                    "diff": diff, "ratio": ratio}
        elif key == "amp_thr":
            info["amp_thr"][(values[0], values[1])] = values[2]
        elif key == "pps_rise":
            info["pps_rise"].append(values[0])
        else:
            info[key] = values[0]
    return info


def channel_meas(records, chan):
    """Measurement records of one channel with tone amplitudes and record cycles."""
    found = []
    for r in records:
        head = rec.header(r["words"][0])
        if head["rtype"] != rec.REC_MEAS or head["chan"] != chan:
            continue
        words = rec.full_words(r, False)
        fields = rec.decode_meas(words)
        fields["tone_amplitude"] = [words[18] & 0xFFFF, words[18] >> 16, words[19] & 0xFFFF,
                                    words[19] >> 16, words[20] & 0xFFFF]
        fields["start"] = r["start"]
        fields["cycle"] = r["cycle"]
        found.append(fields)
    return found


def read_records(directory):
    """Bench record words with the cycle of each record's first word."""
    records = []
    words, start = [], None
    for line in Path(directory, "records.txt").read_text().splitlines():
        cycle, chan, last, data = line.split()
        if not words:
            start = int(cycle)
        words.append(int(data, 16))
        if int(last):
            records.append({"cycle": int(cycle), "start": start, "chan": int(chan),
                            "words": words})
            words = []
    return records, len(words)


def tone_amplitude(params, tone):
    """Amplitude of a tone's fundamental on the PM quadrature output."""
    value = 2 * params["amplitude"] * jv(1, params["tone"][tone]["index"])
    for other, entry in enumerate(params["tone"]):
        if other != tone:
            value *= jv(0, entry["index"])
    return value


def active_steps(case, c):
    return [k for k in range(5)
            if (case["chain_en"][c] >> k) & 1 and case["step"][(c, k)]["enable"]]


def chain_model(case, c, psi, present):
    """Ambiguity chain of the specification in its integer form: psi holds
    the range phases of the five tones (Q0.32), present the present bits.
    Returns (ambiguous, range Q16.32, steps)."""
    mask = (1 << 48) - 1
    active = active_steps(case, c)
    if not active:
        return True, 0, active
    ambiguous = False
    resolved = 0
    for number, k in enumerate(active):
        step = case["step"][(c, k)]
        used = [step["tone_a"]] + ([step["tone_b"]] if step["diff"] else [])
        if any(tone > 4 or not (present >> tone) & 1 for tone in used):
            ambiguous = True
            continue
        phase = psi[step["tone_a"]]
        if step["diff"]:
            phase = (phase - psi[step["tone_b"]]) % (1 << 32)
        if number == 0:
            resolved = phase
            continue
        if step["ratio"] == 0:
            ambiguous = True
        coarse = (step["ratio"] * resolved) & mask
        residual = ((coarse - phase) & mask) & 0xFFFFFFFF
        residual = residual - (1 << 32) if residual >> 31 else residual
        if abs(residual) > case["consist"][c] << 16:
            ambiguous = True
        resolved = (coarse - residual) & mask
    return ambiguous, (0 if ambiguous else resolved), active


def chain_span(case, c, active):
    """Cycles of the last step that the chain resolves, the product of the ratios."""
    span = 1
    for k in active[1:]:
        span *= max(1, case["step"][(c, k)]["ratio"])
    return span


def held_records(directory, c, meas, checker, label):
    """Records whose whole epoch sum was taken with the carrier on the NCO
    phase, by the bench's own carrier phase error, whatever the channel's state."""
    track = load_track(directory, c)
    held = []
    for before, fields in zip(meas[:-1], meas[1:]):
        first = before["epoch_time"] - CHAN_DELAY
        last = fields["epoch_time"] - CHAN_DELAY
        rows = (track["n"] >= first) & (track["n"] <= last)
        if np.any(rows) and np.max(np.abs(tones.wrap(track["error"][rows]))) < MEAS_HELD_ERROR:
            held.append(fields)
    if not checker.above(f"{label}: records whose epoch sum was taken on the carrier phase",
                         len(held), MEAS_HELD_RECORDS):
        return []
    return held


def settled_records(records, directory, c, meas, checker, label, epoch_s):
    """Records in TRACK with phase lock, five loop time constants after the first."""
    rec.check_fields(records, directory, f"ch{c}", c, 0, checker, label, False, epoch_s)
    locked = [f for f in meas if f["state"] == SUP_TRACK and f["phase_lock"]]
    if not locked:
        checker.true(f"{label}: records in TRACK with phase lock", False)
        return []
    bandwidth = BANDWIDTHS[locked[-1]["bw"]]
    settle = locked[0]["epoch_time"] + 5.0 / bandwidth * FS
    locked = [f for f in locked if f["epoch_time"] >= settle]
    if not checker.above(f"{label}: settled records in TRACK", len(locked), 2):
        return []
    return locked


def evaluate_meas_tones(directory, checker, held=False):
    """Five tones on every channel: phase, amplitude and presence of each tone
    against the plant, and the ambiguity chain against the chain model. The
    records are those settled in TRACK, or with held set those taken while the
    bench holds the carrier on the NCO phase."""
    records, leftover = read_records(directory)
    checker.equal("words after the last record", leftover, 0)
    rec.check_format(records, False, checker, "meas_tones")
    epochs = rec.read_epochs(Path(directory, "epochs.txt"))
    case = load_meas_case(directory)
    step_cycles = FS / 200.0
    rec.check_epochs(records, epochs, range(NUM_CHAN), step_cycles, checker, "meas_tones", False)
    epoch_s = step_cycles / FS
    misses = []
    for c in range(NUM_CHAN):
        params = load_plant(directory, f"ch{c}")
        truth = load_truth(directory, f"ch{c}")
        label = f"meas_tones chan {c}"
        meas = channel_meas(records, c)
        if held:
            locked = held_records(directory, c, meas, checker, label)
        else:
            locked = settled_records(records, directory, c, meas, checker, label, epoch_s)
        if not locked:
            misses.append(label)
            continue
        index = np.array([f["epoch_time"] for f in locked], dtype=np.int64) - CHAN_DELAY
        before = checker.failed

        # every tone, enabled or not, present in the plant or not
        psi_truth = []
        expected_present = 0
        for k in range(5):
            entry = params["tone"][k]
            expected_phase = tones.tone_phase(truth, k, index)
            seen_phase = np.array([f["tone_phase"][k] / 2.0 ** 32 for f in locked])
            seen_amp = np.array([f["tone_amplitude"][k] for f in locked], dtype=float)
            present = np.array([(f["tone_present"] >> k) & 1 for f in locked])
            enabled = (case["tone_en"][c] >> k) & 1
            amplitude = tone_amplitude(params, k)
            in_plant = entry["index"] > 0
            expect_present = int(enabled and in_plant
                                 and amplitude >= case["amp_thr"][(c, k)])
            expected_present |= expect_present << k
            checker.equal(f"{label}: tone {k} records with the present bit wrong",
                          int(np.sum(present != expect_present)), 0)
            if in_plant:
                bound = 6 * tones.tone_phase_sigma(params, k, epoch_s) + 0.01
                error = tones.wrap(seen_phase - expected_phase)
                checker.below(f"{label}: tone {k} ({entry['freq'] / 1e3:g} kHz) phase error, "
                              f"cycles", float(np.max(np.abs(error))), bound)
                checker.within(f"{label}: tone {k} amplitude against "
                               f"{amplitude:.1f}, relative", float(np.mean(seen_amp)) / amplitude,
                               1.0, MEAS_AMPLITUDE_TOLERANCE)
            else:
                checker.below(f"{label}: tone {k} absent, largest amplitude against the "
                              f"threshold {case['amp_thr'][(c, k)]}", float(np.max(seen_amp)),
                              case["amp_thr"][(c, k)])
            psi_truth.append(np.mod(-expected_phase, 1.0))

        # The chain is run on the phases and present bits of each record, so
        # the flag and the range must match exactly. The truth phases give
        # the outcome the stimulus is built for and the range's physical value.
        flag_wrong = 0
        range_wrong = 0
        truth_flags = []
        errors = []
        for number, fields in enumerate(locked):
            psi = [(-fields["tone_phase"][k]) % (1 << 32) for k in range(5)]
            ambiguous, expected_range, active = chain_model(case, c, psi, fields["tone_present"])
            flagged = bool(fields["flags"] & rec.FLAG_AMBIGUOUS)
            flag_wrong += int(flagged != ambiguous)
            range_wrong += int(fields["range"] != expected_range)
            truth_psi = [int(round(psi_k[number] * 2.0 ** 32)) % (1 << 32) for psi_k in psi_truth]
            truth_ambiguous, truth_range, _ = chain_model(case, c, truth_psi, expected_present)
            truth_flags.append(truth_ambiguous)
            if not flagged and not truth_ambiguous:
                span = chain_span(case, c, active)
                difference = np.mod((fields["range"] - truth_range) / 2.0 ** 32 + 2.0 ** 15,
                                    2.0 ** 16) - 2.0 ** 15
                errors.append(float(tones.wrap(difference / span)) * span)
        checker.equal(f"{label}: records whose ambiguity flag differs from the chain on their "
                      f"own phases", flag_wrong, 0)
        checker.equal(f"{label}: records whose range differs from the chain on their own "
                      f"phases", range_wrong, 0)
        intended = c in (1, 2)
        checker.equal(f"{label}: records whose chain on the truth phases is "
                      f"{'not ' if intended else ''}ambiguous",
                      sum(1 for f in truth_flags if f != intended), 0)
        if not intended:
            last = case["step"][(c, active_steps(case, c)[-1])]
            sigma = tones.tone_phase_sigma(params, last["tone_a"], epoch_s)
            if last["diff"]:
                sigma = np.hypot(sigma, tones.tone_phase_sigma(params, last["tone_b"], epoch_s))
            checker.above(f"{label}: resolved records", len(errors), 0)
            if errors:
                print(f"    {label}: {len(errors)} resolved records, range error up to "
                      f"{np.max(np.abs(errors)):.5f} cycles of the last step")
                checker.below(f"{label}: range error against the truth, cycles of the last "
                              f"step", float(np.max(np.abs(errors))), 6 * sigma + 0.01)
        if checker.failed > before:
            misses.append(label)
    return {"misses": misses}


def evaluate_meas_events(directory, checker):
    """Free-running epochs with early PPS edges and one withheld phase snapshot."""
    records, leftover = read_records(directory)
    checker.equal("words after the last record", leftover, 0)
    rec.check_format(records, False, checker, "meas_events")
    case = load_meas_case(directory)
    info = load_bench(directory)
    run_cycles = int(info["run_cycles"])
    step = case["epoch_step"]

    # epochs of the free-running schedule from T0 = 0, never restarted by an early edge
    known = {row[0]: row[1:] for row in rec.read_epochs(Path(directory, "epochs.txt"))}
    expected = [e for e, _, _ in epoch_schedule([(0, step)], run_cycles)]
    checker.equal("epoch times against the free-running schedule, mismatches",
                  sum(1 for a, b in zip(sorted(known), expected) if a != b)
                  + abs(len(known) - len(expected)), 0)
    held_time = expected[case["held_epoch"]]

    meas = {c: channel_meas(records, c) for c in range(NUM_CHAN)}
    for c in range(NUM_CHAN):
        label = f"meas_events chan {c}"
        times = [f["epoch_time"] for f in meas[c]]
        # the last epoch may end the run before its records
        missing = [e for e in expected[:-1] if e not in times]
        checker.equal(f"{label}: epochs without a record", len(missing), 0)
        checker.equal(f"{label}: records without the FREE_RUN flag",
                      sum(1 for f in meas[c] if not f["flags"] & rec.FLAG_FREE_RUN), 0)
        first_edge = case["pps_rise"][0]
        before = [f for f in meas[c] if f["epoch_time"] < first_edge]
        checker.equal(f"{label}: records before any PPS edge whose PPS offset is not "
                      f"2^32 - 1", sum(1 for f in before if f["pps_offset"] != 0xFFFFFFFF), 0)
        for f in meas[c]:
            if f["epoch_time"] == held_time:
                checker.true(f"{label}: withheld snapshot flagged NO_PHASE with phase 0",
                             bool(f["flags"] & rec.FLAG_NO_PHASE) and f["carrier_phase"] == 0,
                             f"flags {f['flags']:#x}, phase {f['carrier_phase']}")
                checker.above(f"{label}: withheld-snapshot record start after the epoch, "
                              f"cycles", f["start"] - held_time, MEAS_TIMEOUT - 1)
            elif f["epoch_time"] in known:
                checker.true(f"{label}: record at {f['epoch_time']} with the NCO model's phase",
                             not f["flags"] & rec.FLAG_NO_PHASE
                             and f["carrier_phase"] == known[f["epoch_time"]][c],
                             f"flags {f['flags']:#x}")

    # channels waiting together leave in ascending channel order, one after another
    held = sorted((f["start"], f["chan"]) for c in range(NUM_CHAN) for f in meas[c]
                  if f["epoch_time"] == held_time)
    checker.equal("channel order of the records of the withheld epoch",
                  [chan for _, chan in held], list(range(NUM_CHAN)))
    for epoch in expected[:-1]:
        order = [chan for _, chan in sorted((f["start"], f["chan"]) for c in range(NUM_CHAN)
                                            for f in meas[c] if f["epoch_time"] == epoch)]
        checker.equal(f"channel order of the records of epoch {epoch}", order,
                      list(range(NUM_CHAN)))

    # the first edge is the reference, the next two are early
    events = load_events(directory)
    mine = events[events[:, 1] == EV_SRC_MEAS]
    checker.equal("measurement events", len(mine), len(case["pps_rise"]) - 1)
    for number, rise in enumerate(case["pps_rise"][1:]):
        if number >= len(mine):
            break
        cycle, _, chan, code, arg = (int(v) for v in mine[number])
        checker.equal(f"PPS event {number}: code", code, EV_PPS_EARLY)
        checker.equal(f"PPS event {number}: channel", chan, 0)
        checker.equal(f"PPS event {number}: argument, early count", arg, number + 1)
        checker.true(f"PPS event {number}: cycle after the rise at {rise}",
                     rise + PPS_SYNC[0] <= cycle <= rise + PPS_SYNC[1] + PPS_EVENT_SLACK,
                     f"cycle {cycle}")
    status = {}
    for line in Path(directory, "meas_status.txt").read_text().splitlines():
        fields = line.split()
        status[fields[0]] = [int(v) for v in fields[1:]]
    checker.equal("pps_early at the end", status["pps_early"][0], len(case["pps_rise"]) - 1)
    checker.equal("pps_missing at the end", status["pps_missing"][0], 0)
    checker.equal("pps_valid at the end", status["pps_valid"][0], 0)
    checker.equal("sample_count against the bench cycle", status["sample_count"][0],
                  status["sample_count"][1])
    return {}


# =============================================================================
# Top-level telemetry runs
# =============================================================================

SYMBOLS_PER_RECORD = 32
TOP_LONG_STALL = 20000     # cycles of the sink's longest hold
TOP_SLACK = 256            # output latency and the cycle mapping, cycles


def top_soft_records(records, chan):
    """Soft-symbol records of one channel: header fields, timestamp, values."""
    found = []
    for r in records:
        words = r["words"]
        head = rec.header(words[0])
        if head["rtype"] != rec.REC_SYMBOL or head["chan"] != chan:
            continue
        values = []
        for word in words[4:12]:
            for shift in (0, 8, 16, 24):
                byte = (word >> shift) & 0xFF
                values.append(byte - 256 if byte >= 128 else byte)
        found.append({"branch": head["info"] & 1, "count": head["info"] >> 1,
                      "timestamp": words[2] | (words[3] << 32), "cycle": r["cycle"],
                      "values": np.array(values)})
    return found


def evaluate_top(directory, checker):
    """Soft-symbol records of channel 0 at the output: header, count and
    timestamp from tg_out, and the values against the plant's data."""
    records, leftover = rec.read_word_file(Path(directory, "axis.txt"))
    counters = rec.read_values(Path(directory, "top_counters.txt"))
    info = {}
    for line in Path(directory, "top_sc.txt").read_text().splitlines():
        key, value = line.split()
        info[key] = value
    case = info["case"]
    checker.equal("top: records received", len(records), counters["records"])
    rec.check_format(records, True, checker, "top")
    rec.check_sequence(records, counters["overflow"], checker, "top")
    rate = float(info["sym_rate"])
    period = FS / rate
    params = load_plant(directory, "top")

    soft = top_soft_records(records, 0)
    if not checker.above("top: soft-symbol records of channel 0", len(soft), 3):
        return {}
    checker.equal("top: soft-symbol records of a branch other than I",
                  sum(1 for r in soft if r["branch"] != 0), 0)
    checker.equal("top: soft-symbol records of channels other than 0",
                  sum(1 for r in records if rec.header(r["words"][0])["rtype"] == rec.REC_SYMBOL
                      and rec.header(r["words"][0])["chan"] != 0), 0)
    counts = np.array([r["count"] for r in soft])
    checker.equal("top: first soft-symbol record count", int(counts[0]), 0)
    if counters["overflow"] == 0:
        checker.equal("top: soft-symbol record counts not one above the one before",
                      int(np.sum(np.diff(counts) != 1)), 0)

    # The timestamp is the sample count of the record's first symbol, so the
    # record leaves 31 symbols after it at the least and, with the sink's
    # longest hold, 32 symbols and that hold after it at the most. Before
    # timing lock a record can take a symbol more or less.
    count_at = counters["count_lo"] - counters["count_bench_cycle"]
    leave = np.array([r["cycle"] for r in soft], dtype=np.int64) + count_at
    stamps = np.array([r["timestamp"] for r in soft], dtype=np.int64)
    age = (leave - stamps) % (1 << 32)
    low = 30 * period - TOP_SLACK
    high = 33 * period + TOP_LONG_STALL + TOP_SLACK
    print(f"    top: record age at the output {np.min(age)} to {np.max(age)} cycles, "
          f"bounds {low:.0f} to {high:.0f}")
    checker.equal("top: soft-symbol records whose age at the output lies outside 30 symbols "
                  "to 33 symbols and the longest hold",
                  int(np.sum((age < low) | (age > high))), 0)
    late = slice(len(soft) // 2, None)
    spacing = np.diff(stamps[late]) / np.maximum(np.diff(counts[late]), 1)
    checker.below("top: timestamp spacing against 32 symbols in the second half, relative",
                  float(np.max(np.abs(spacing / (SYMBOLS_PER_RECORD * period) - 1))), 2e-3)

    # values of the second half against the plant's data, aligned by lag and sign
    if case == "subc":
        starts, data, _ = load_boundaries(directory, "top", "sc")
        share = 2 * jv(1, params["sc_index"]) ** 2
        es_n0 = share * 10 ** (params["cn0_db"] / 10) / params["sc_sym_rate"]
    else:
        starts, data = load_symbols(directory, "top")
        es_n0 = 10 ** (params["cn0_db"] / 10) / params["sym_rate"]
    plant_offset = rec.plant_offset(counters)
    first = soft[len(soft) // 2]
    values = np.concatenate([r["values"] for r in soft[len(soft) // 2:]])
    decisions = np.where(values > 0, 1, -1)
    guess = int(np.searchsorted(starts, first["timestamp"] + plant_offset)) - 1
    best = None
    for lag in range(max(0, guess - 64), min(len(data) - len(values), guess + 64) + 1):
        score = int(np.dot(data[lag:lag + len(values)], decisions))
        if best is None or abs(score) > abs(best[1]):
            best = (lag, score)
    if not checker.true("top: plant symbols cover the soft symbols", best is not None):
        return {}
    lag, score = best
    sign = 1 if score > 0 else -1
    errors = int(np.sum(sign * data[lag:lag + len(values)] * values <= 0))
    count = len(values)
    allowed = float(arm_error_rate(es_n0 * 10 ** (-SOFT_LOSS_DB / 10)))
    allowed += 4 * np.sqrt(allowed * (1 - allowed) / count)
    print(f"    top: {count} soft symbols against the plant's data from symbol {lag}, sign "
          f"{sign:+d}, {errors} errors, theory {float(arm_error_rate(es_n0)):.3g} at Es/N0 "
          f"{10 * np.log10(es_n0):.1f} dB")
    checker.below("top: soft-symbol error rate (1 dB and 4 sigma)", errors / count, allowed)
    return {}


# =============================================================================
# Template looks on model frames
# =============================================================================


def template_symbols(rng, modulation, t, sym_rate):
    """Unit-power BPSK, QPSK or UQPSK (Q 10 dB below I at half the rate)."""
    def stream(rate):
        index = np.floor(t * rate).astype(int) - int(t[0] * rate)
        return rng.choice([-1.0, 1.0], size=int(t[-1] * rate) - int(t[0] * rate) + 2)[index]
    if modulation == "bpsk":
        return stream(sym_rate)
    if modulation == "qpsk":
        return (stream(sym_rate) + 1j * stream(sym_rate)) / np.sqrt(2)
    return (np.sqrt(10) * stream(sym_rate) + 1j * stream(sym_rate / 2)) / np.sqrt(11)


def template_frames(rng, cn0_db, sym_rate, frames, freq, rate, start_s, modulation="bpsk"):
    """Integer periodogram of one look of frames at the acquisition rate, the
    carrier at freq + rate t from start_s, noise alone when freq is None."""
    from tgmodel import acq
    rate_acq = FS / 16 / 8
    length = acq.N * frames
    t = start_s + np.arange(length) / rate_acq
    x = np.zeros(length, dtype=complex)
    if freq is not None:
        data = template_symbols(rng, modulation, t, sym_rate)
        x = data * np.exp(2j * np.pi * (freq * t + 0.5 * rate * t * t + rng.uniform()))
    x = x + np.sqrt(10 ** (-cn0_db / 10) * rate_acq / 2) * (
        rng.standard_normal(length) + 1j * rng.standard_normal(length))
    power = np.zeros(acq.N)
    for k in range(frames):
        power += np.abs(np.fft.fft(x[k * acq.N:(k + 1) * acq.N]) / acq.N) ** 2
    return np.round(power * 2 ** 30 / np.max(power)).astype(np.int64)


def template_looks(opts):
    """Template search of the reference model on model BPSK frames with Doppler
    and rate, and on noise alone: peak-to-second ratio, ratio-test passes,
    look frequency and detected frequency against the carrier, false
    detections on noise, and the pass time."""
    from tgmodel import acq
    rng = np.random.default_rng(opts.seed)
    rate_acq = FS / 16 / 8
    frames = 1 << opts.k_log2
    look_s = acq.N * frames / rate_acq
    bin_hz = rate_acq / acq.N
    limit = 1405
    searched = list(range(-limit, limit + 1))
    m = 4
    print(f"template looks: {opts.modulation.upper()}, K = {frames}, M = {m}, "
          f"carrier within +-{limit} bins at 10 kHz/s, looks {opts.interval:g} look lengths "
          f"apart, {opts.looks} looks per point, seed {opts.seed}")
    for sym_rate, ratio_thr, var_thr in zip(opts.sym_rate, opts.ratio_thr, opts.var_thr):
        word = int(round(sym_rate / (FS / 16) * 2 ** 32))
        config = argparse.Namespace(sym_rate=word, ratio_thr=ratio_thr)
        span, step, shift = acq.template_shape(word)
        pass_cycles = 3 * (acq.N - 2 + 2 * span)
        print(f"{sym_rate:g} sym/s: R {span} bins, h {step}, L {shift}, ratio_thr "
              f"{ratio_thr / 256:g}, var_thr {var_thr / 256:g} bins^2, two passes {2 * pass_cycles} cycles "
              f"({2 * pass_cycles / FS * 1e3:.3f} ms), the result {TEMPLATE_RESULT_BASE + 2 * pass_cycles} "
              f"cycles after t_ref, against a frame of {acq.N / rate_acq * 1e3:.3f} ms")

        # looks in runs of M with the carrier swept through them
        for cn0_db in opts.cn0:
            ratios, passes, errors, residuals = [], 0, [], []
            runs = (opts.looks + m - 1) // m
            for _ in range(runs):
                freq = rng.uniform(-200e3, 200e3)
                rate = 10e3 * rng.choice([-1.0, 1.0])
                window = acq.Window()
                decision = None
                for k in range(m):
                    start_s = k * opts.interval * look_s
                    words = template_frames(rng, cn0_db, sym_rate, frames, freq, rate, start_s,
                                            opts.modulation)
                    look = acq.template_pass(words, config, searched)
                    if look["kind"] != "look":
                        continue
                    ratios.append(look["peak"] / max(1, look["second"]))
                    passes += look["passed"]
                    middle = freq + rate * (start_s + look_s / 2)
                    errors.append((look["x"] + look["delta"] / 16) * bin_hz - middle)
                    window.add(acq.wrap40((16 * look["x"] + look["delta"]) << 18),
                               int(round(start_s * FS)), look["passed"], m)
                    end = int(round((start_s + look_s) * FS))
                    decision = window.decide(m, var_thr, end, 0)
                if decision is not None:
                    t_ref = ((m - 1) * opts.interval + 1) * look_s
                    found = decision[0] / acq.BIN_FREQ * bin_hz
                    residuals.append(found - (freq + rate * t_ref))
            ratios, errors = np.array(ratios), np.array(errors)
            gross = np.abs(errors) >= sym_rate
            fine = errors[~gross]
            text = (f"  {cn0_db:g} dB-Hz: ratio 5/50/95 % {np.percentile(ratios, 5):.3f} "
                    f"{np.median(ratios):.3f} {np.percentile(ratios, 95):.3f}, ratio test "
                    f"passed {passes} of {len(ratios)}, look frequency "
                    f"{np.sqrt(np.mean(fine ** 2)) if len(fine) else float('nan'):.0f} Hz rms "
                    f"within Rs, beyond Rs/4 {int(np.sum(np.abs(errors) > sym_rate / 4))}, "
                    f"beyond Rs {int(np.sum(gross))}")
            residuals = np.array(residuals)
            if len(residuals):
                text += (f"; detected in {len(residuals)} of {runs} runs, "
                         f"{np.sqrt(np.mean(residuals ** 2)):.0f} Hz rms, largest "
                         f"{np.max(np.abs(residuals)):.0f} Hz")
            else:
                text += f"; detected in 0 of {runs} runs"
            print(text)

        # noise alone: ratio statistics and the chance of a false detection
        noise, positions, passes = [], [], 0
        for _ in range(opts.noise_looks):
            words = template_frames(rng, opts.cn0[0], sym_rate, frames, None, 0.0, 0.0)
            look = acq.template_pass(words, config, searched)
            if look["kind"] != "look":
                continue
            noise.append(look["peak"] / max(1, look["second"]))
            positions.append(16 * look["x"] + look["delta"])
            passes += look["passed"]
        noise = np.array(noise)
        p_ratio = passes / len(noise)
        trials = 200000
        picks = rng.choice(np.array(positions), size=(trials, m))
        hits = 0
        for row in picks:
            window = acq.Window()
            for k, position in enumerate(row):
                window.add(acq.wrap40(int(position) << 18),
                           int(round(k * opts.interval * look_s * FS)), True, m)
            hits += window.decide(m, var_thr, int(round(
                ((m - 1) * opts.interval + 1) * look_s * FS)), 0) is not None
        p_var = (hits + 1) / (trials + 1) if hits == 0 else hits / trials
        bound = "below " if hits == 0 else ""
        print(f"  noise alone: ratio 50/99/99.9 % {np.median(noise):.3f} "
              f"{np.percentile(noise, 99):.3f} {np.percentile(noise, 99.9):.3f}, largest "
              f"{np.max(noise):.3f} in {len(noise)} looks, ratio test passed {passes}, variance "
              f"test on {m} noise positions passed {hits} of {trials}; false detection per look "
              f"{bound}{max(p_ratio, 1.0 / len(noise)) ** m * p_var:.1e}")
    return 0


def indicator_symbols(rng, name, es_n0_db, count, ratio_db, step):
    """Model symbols of one modulation at unit energy, with the carrier turning
    by step cycles per symbol, and the data-free z of each."""
    if name == "qpsk":
        data = (rng.choice([-1, 1], count) + 1j * rng.choice([-1, 1], count)) / np.sqrt(2)
    elif name == "uqpsk":
        share_q = 1 / (1 + 10 ** (ratio_db / 10))
        data = (np.sqrt(1 - share_q) * rng.choice([-1.0, 1.0], count)
                + 1j * np.sqrt(share_q) * rng.choice([-1.0, 1.0], count))
    else:
        data = rng.choice([-1.0, 1.0], count) + 0j
    noise = np.sqrt(0.5 / 10 ** (es_n0_db / 10))
    y = data + noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    y = y * np.exp(2j * np.pi * step * np.arange(count))
    return -y ** 4 if name == "qpsk" else y ** 2


def indicator_terms(z, shift):
    """Frequency error E, cos metric and lock metric L of the symbol
    indicators, with the input limits of the symbol filters."""
    lag = z[1:] * np.conj(z[:-1])
    lag = np.clip(lag.real, -256, 256) + 1j * np.clip(lag.imag, -256, 256)
    gain = 2.0 ** -SYM_LAG_SHIFT
    lag_filtered = lfilter([gain], [1, gain - 1], lag)
    cos_metric = np.real(lag_filtered) / np.abs(lag_filtered)
    gain = 2.0 ** -shift
    error = lfilter([gain], [1, gain - 1], np.imag(lag_filtered) / np.abs(lag_filtered))
    gain = 2.0 ** -SYM_LOCK_SHIFT
    lock = lfilter([gain], [1, gain - 1], np.clip(np.real(z[1:]), -128, 128))
    return error, cos_metric, lock


def freq_lock_noise(opts):
    """Frequency error E of the symbol indicators on model symbols at zero
    phase and frequency error, formed as the specification states (lag
    products of z = y^P, lag filter with shift 8, E filter with shift f), the
    share of symbols at which abs(E) exceeds the set and hold levels, and the
    share at which each hold term of freq_lock fails."""
    rng = np.random.default_rng(opts.seed)
    count = opts.symbols
    warm = 2 ** (max(opts.shift) + 3)
    lock_hold = opts.lock_thr - opts.lock_thr / 4
    print(f"freq_lock noise: {count} model symbols per point, seed {opts.seed}, cos metric "
          f"threshold {opts.flock_thr:g}, lock metric hold level {lock_hold:g}, UQPSK Q arm "
          f"{opts.ratio_db:g} dB below I")
    for name, es_n0_db, shift in ((m, e, f) for m in opts.modulation for e in opts.es_n0
                                  for f in opts.shift):
        z = indicator_symbols(rng, name, es_n0_db, count + warm, opts.ratio_db, 0.0)
        error, cos_metric, lock = (term[warm:] for term in indicator_terms(z, shift))
        near = np.abs(error) <= 2 ** -4
        old_hold = near & (cos_metric >= opts.flock_thr)
        phase_hold = lock >= lock_hold
        print(f"  {name.upper()} Es/N0 {es_n0_db:g} dB, f = {shift}: E {np.std(error):.4f} rms, "
              f"beyond 2^-5 at {np.mean(np.abs(error) > 2 ** -5):.3f} and beyond 2^-4 at "
              f"{np.mean(~near):.3f} of the symbols, cos metric below threshold at "
              f"{np.mean(cos_metric < opts.flock_thr):.4f}, E and cos hold fails at "
              f"{np.mean(~old_hold):.4f}, L mean {np.mean(lock):.3f} and {np.std(lock):.3f} rms, "
              f"below hold at {np.mean(~phase_hold):.2g}, hold with phase lock fails at "
              f"{np.mean(~(old_hold | phase_hold)):.2g}")

    # Release after the carrier moves away: the filters start from their lock
    # state and the carrier then turns by a fixed step, the loop being open.
    print(f"freq_lock release with an open loop, {opts.release_symbols} symbols after lock, "
          f"phase_lock latched until the lock metric first falls below its hold level")
    for name, es_n0_db, shift in ((m, e, f) for m in opts.modulation for e in opts.es_n0
                                  for f in opts.shift):
        power = 4 if name == "qpsk" else 2
        for step in opts.step:
            locked = indicator_symbols(rng, name, es_n0_db, warm, opts.ratio_db, 0.0)
            turning = indicator_symbols(rng, name, es_n0_db, opts.release_symbols,
                                        opts.ratio_db, step / power)
            error, cos_metric, lock = (term[warm:] for term in
                                       indicator_terms(np.concatenate([locked, turning]), shift))
            old_hold = (np.abs(error) <= 2 ** -4) & (cos_metric >= opts.flock_thr)
            phase_hold = lock >= lock_hold
            phase_fails = np.flatnonzero(~phase_hold)
            phase_end = phase_fails[0] if len(phase_fails) else len(lock)
            phase_lock = np.arange(len(lock)) < phase_end
            set_pass = (np.abs(error) <= 2 ** -5) & (cos_metric >= opts.flock_thr)
            settled = 2 ** (shift + 2)

            def first_fail(hold):
                fails = np.flatnonzero(~hold)
                return str(fails[0]) if len(fails) else f"none in {len(hold)}"

            print(f"  {name.upper()} Es/N0 {es_n0_db:g} dB, f = {shift}, P df Ts = {step:g} "
                  f"(E {np.sin(2 * np.pi * step):.4f}): phase_lock falls after {phase_end} "
                  f"symbols, E and cos hold fails after {first_fail(old_hold)}, hold with "
                  f"phase lock fails after {first_fail(old_hold | phase_lock)}, set passes at "
                  f"{np.mean(set_pass[settled:]):.3f} of the symbols once E has settled")
    return 0


EVALUATORS = {
    "bpsk_line": evaluate_lock, "qpsk_line": evaluate_lock, "uqpsk_line": evaluate_lock,
    "bpsk_template": evaluate_lock, "qpsk_template": evaluate_lock,
    "uqpsk_template": evaluate_lock, "uqpsk_ratio": evaluate_lock, "bpsk_ber": evaluate_ber,
    "bpsk_fll": evaluate_fll, "qpsk_fll": evaluate_fll, "uqpsk_step": evaluate_step,
    "qpsk_hold": evaluate_hold, "sc_commit": evaluate_commit, "uqpsk_arm": evaluate_arm,
    "meas_tones": evaluate_meas_tones,
    "meas_tones_nominal": lambda directory, checker: evaluate_meas_tones(directory, checker,
                                                                         held=True),
    "meas_events": evaluate_meas_events,
}

# =============================================================================
# Trials
# =============================================================================


def trials(opts):
    seeds = [opts.first_seed + k for k in range(opts.runs)]
    extra = opts.plusargs.split() if opts.plusargs else []
    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        results = list(pool.map(lambda s: run_one(opts.bench, opts.case, s, opts.out, extra),
                                seeds))
    checker = Checker(opts.target)
    outcomes = []
    for directory, ok in results:
        if not checker.true(f"simulation {directory.name}", ok):
            continue
        outcomes.append(EVALUATORS[opts.case](directory, checker))

    if opts.case == "bpsk_ber":
        report_ber([point for run in outcomes for point in run], checker, opts.target)
    elif opts.case in ("bpsk_fll", "qpsk_fll"):
        for number, ratios in enumerate(outcomes):
            for c, ratio in sorted(ratios.items()):
                print(f"{opts.target}: run {number} chan {c} gain relative to 60 dB-Hz "
                      f"{ratio:.3f} (target within 15 % of 1)")
    elif opts.case == "uqpsk_step":
        for run in outcomes:
            for c, outcome in sorted(run.items()):
                print(f"{opts.target}: {step_line(c, outcome)}")
    elif "residuals" in (outcomes[0] if outcomes else {}):
        residuals = np.array([r for run in outcomes for r in run["residuals"]])
        if len(residuals):
            print(f"{opts.target}: search residual over {len(residuals)} channels, rms "
                  f"{np.sqrt(np.mean(residuals ** 2)):.1f} Hz, largest "
                  f"{np.max(np.abs(residuals)):.1f} Hz")
        for run in outcomes:
            for miss in run["misses"]:
                print(f"{opts.target}: miss {miss}")
    return checker.finish()


def ber_report(opts):
    """Pools BER runs made before, one directory per seed, so that seeds run
    as separate jobs are judged together."""
    checker = Checker(opts.target)
    points = []
    checker.above(f"{opts.target}: seeds pooled", len(opts.dirs), BER_SEEDS)
    for directory in opts.dirs:
        print(f"{opts.target}: run {directory}")
        points.extend(evaluate_ber(directory, checker))
    report_ber(points, checker, opts.target)
    return checker.finish()


def check_records(directory, checker):
    """Measurement records of the back-end bench for the enabled channels,
    with the record checks of tgmodel.records, since a disabled channel
    produces no record."""
    channels = enabled_channels(load_case(directory))
    print(f"backend records: channels {channels}")
    checker.above("backend records: enabled channels", len(channels), 1)
    records, leftover = rec.read_word_file(Path(directory, "records.txt"))
    checker.equal("backend: words after the last record", leftover, 0)
    rec.check_format(records, False, checker, "backend")
    epochs = rec.read_epochs(Path(directory, "epochs.txt"))
    rec.check_epochs(records, epochs, channels, FS / 100.0, checker, "backend", False)
    for chan in channels:
        rec.check_fields(records, directory, f"ch{chan}", chan, 0, checker,
                         f"backend chan {chan}", False, 0.01)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="tgmodel.sc")
    sub = parser.add_subparsers(dest="command", required=True)
    check = sub.add_parser("check", help="evaluate one suppressed-carrier back-end run")
    check.add_argument("--dir", required=True)
    check.add_argument("--case", required=True, choices=sorted(EVALUATORS))
    records = sub.add_parser("records", help="measurement records of the enabled channels")
    records.add_argument("--dir", required=True)
    top = sub.add_parser("top", help="evaluate one top-level telemetry run")
    top.add_argument("--dir", required=True)
    run = sub.add_parser("trials", help="run and evaluate seeded suppressed-carrier runs")
    run.add_argument("--case", required=True, choices=sorted(EVALUATORS))
    run.add_argument("--runs", type=int, default=1)
    run.add_argument("--bench", required=True)
    run.add_argument("--out", required=True)
    run.add_argument("--jobs", type=int, default=2)
    run.add_argument("--first-seed", type=int, default=1)
    run.add_argument("--plusargs", default="")
    run.add_argument("--target", default="trials")
    pool = sub.add_parser("ber-report", help="pool BER runs made before, one per seed")
    pool.add_argument("--dirs", nargs="*", default=[])
    pool.add_argument("--target", default="ber report")
    looks = sub.add_parser("template-looks",
                           help="template-search looks of the reference model on model frames")
    looks.add_argument("--cn0", type=float, nargs="+", default=[35.0, 38.0, 41.0])
    looks.add_argument("--sym-rate", type=float, nargs="+", default=[1e3, 4e3, 16e3, 32e3])
    looks.add_argument("--ratio-thr", type=int, nargs="+",
                       default=TEMPLATE_RATIO_THR)
    looks.add_argument("--modulation", default="bpsk", choices=["bpsk", "qpsk", "uqpsk"])
    looks.add_argument("--k-log2", type=int, default=2)
    looks.add_argument("--var-thr", type=int, nargs="+", default=TEMPLATE_VAR_THR)
    looks.add_argument("--interval", type=float, default=4.0)
    looks.add_argument("--looks", type=int, default=200)
    looks.add_argument("--noise-looks", type=int, default=2000)
    looks.add_argument("--seed", type=int, default=1)
    noise = sub.add_parser("freq-lock-noise",
                           help="noise of the frequency error E on model symbols")
    noise.add_argument("--modulation", nargs="+", default=["bpsk", "qpsk", "uqpsk"],
                       choices=["bpsk", "qpsk", "uqpsk"])
    noise.add_argument("--es-n0", type=float, nargs="+", default=[5.0, 5.9, 15.9])
    noise.add_argument("--shift", type=int, nargs="+", default=[7, 14])
    noise.add_argument("--symbols", type=int, default=400000)
    noise.add_argument("--ratio-db", type=float, default=10.0)
    noise.add_argument("--lock-thr", type=float, default=0.5)
    noise.add_argument("--flock-thr", type=float, default=0.5)
    noise.add_argument("--step", type=float, nargs="+",
                       default=[0.0005, 0.001, 0.005, 0.01, 0.02, 0.04])
    noise.add_argument("--release-symbols", type=int, default=2 ** 18)
    noise.add_argument("--seed", type=int, default=1)
    opts = parser.parse_args(argv)

    if opts.command == "template-looks":
        return template_looks(opts)
    if opts.command == "freq-lock-noise":
        return freq_lock_noise(opts)

    if opts.command == "ber-report":
        return ber_report(opts)
    if opts.command == "records":
        checker = Checker("backend records")
        check_records(opts.dir, checker)
        return checker.finish()
    if opts.command == "top":
        checker = Checker("top telemetry")
        evaluate_top(opts.dir, checker)
        return checker.finish()
    if opts.command == "check":
        checker = Checker(f"backend {opts.case}")
        outcome = EVALUATORS[opts.case](opts.dir, checker)
        if opts.case == "bpsk_ber":
            report_ber(outcome, checker, f"backend {opts.case}")
        return checker.finish()
    return trials(opts)


if __name__ == "__main__":
    sys.exit(main())
