# -----------------------------------------------------------------------------
# plant.py : plant run files and the plant's own expectations
# -----------------------------------------------------------------------------

import argparse
import sys
from pathlib import Path

import numpy as np
from scipy.special import jv

from tgmodel.dsp import FS, R_CH, Checker

IF_REF = 0.75 * FS
MAX_TONE = 5
TRUTH_COLUMNS = ["n", "carrier_phase", "doppler", "rate", "fade"] + \
    [f"tone{i}" for i in range(MAX_TONE)]

MOD_PM, MOD_BPSK, MOD_QPSK, MOD_UQPSK = range(4)

# =============================================================================
# Run files
# =============================================================================


def load_plant(directory, stem):
    """Signal options of one plant run, as the bench wrote them."""
    params = {"tone": []}
    for line in Path(directory, f"{stem}_plant.txt").read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        key, values = fields[0], fields[1:]
        if key == "tone":
            params["tone"].append({"freq": float(values[1]), "index": float(values[2]),
                                   "phase0": float(values[3]), "aid": float(values[4])})
        elif key == "subcarrier":
            params["subcarrier"] = int(values[0])
            params["sc_freq"], params["sc_index"], params["sc_sym_rate"] = map(float, values[1:4])
        elif key in ("modulation", "tones", "q_rate_log2", "q_aligned", "q_offset", "noise"):
            params[key] = int(values[0])
        else:
            params[key] = float(values[0])
    return params


def load_truth(directory, stem):
    """Truth records as a dict of column arrays."""
    raw = np.fromfile(Path(directory, f"{stem}_truth.bin"), dtype="<f8")
    table = raw.reshape(-1, len(TRUTH_COLUMNS))
    truth = {name: table[:, k] for k, name in enumerate(TRUTH_COLUMNS)}
    truth["n"] = truth["n"].astype(np.int64)
    return truth


def load_outside(directory, stem):
    values = {}
    for line in Path(directory, f"{stem}_outside.txt").read_text().splitlines():
        key, value = line.split()[:2]
        values[key] = float(value)
    return values


def load_adc(directory, stem):
    """ADC codes as int16, two samples per 32-bit word, first in the low half."""
    return np.fromfile(Path(directory, f"{stem}_adc.bin"), dtype="<i2").astype(np.int64)


def load_symbols(directory, stem):
    text = Path(directory, f"{stem}_symbols.txt").read_text().split()
    table = np.array([int(v) for v in text], dtype=np.int64).reshape(-1, 2)
    return table[:, 0], table[:, 1]


def load_boundaries(directory, stem, kind):
    """Q or subcarrier symbol boundaries ("q" or "sc"): ADC index at the end
    of the plant step, the new symbol, and the exact ADC time of the boundary."""
    table = np.loadtxt(Path(directory, f"{stem}_{kind}symbols.txt"), ndmin=2)
    return table[:, 0].astype(np.int64), table[:, 1].astype(np.int64), table[:, 2]


def clock_time(params, n, carrier_phase):
    """Spacecraft clock time in seconds at ADC index n under symbol-clock
    Doppler, from the truth carrier phase at the same index."""
    scale = 1 + params.get("sym_doppler", 0.0)
    return n / FS * scale + params.get("sym_aid", 0.0) * (carrier_phase - params["phase0"])


def symbol_phase(params, n, carrier_phase):
    """I symbol clock in symbols. Boundary k falls where it reaches k."""
    return params.get("sym_phase0", 0.0) % 1.0 + \
        params["sym_rate"] * clock_time(params, n, carrier_phase)


def load_baseband(directory, stem):
    raw = np.fromfile(Path(directory, f"{stem}_samples.bin"), dtype="<f8").reshape(-1, 3)
    return raw[:, 0] + 1j * raw[:, 1], raw[:, 2]


def derotate(params, truth, samples, nco):
    """Undo carrier and NCO at the negated phase of the inverted band. The
    result is the amplitude times the conjugate of the envelope, so the Q arm
    carries minus the Q data."""
    ref = (params["nominal"] - IF_REF) * truth["n"] / FS
    return samples * np.exp(2j * np.pi * (ref + truth["carrier_phase"] + nco))


def nominal_phase(n, nominal):
    """Cycles of the nominal IF at sample n, wrapped, exact for whole-hertz IFs."""
    numerator = (np.asarray(n, dtype=object) * int(round(nominal * 3))) % 280_000_000
    return np.array(numerator, dtype=float) / 280e6


# =============================================================================
# Expected lines and levels
# =============================================================================


def pm_line(params, harmonics):
    """Complex amplitude of one PM spectral line relative to the carrier
    amplitude. harmonics gives the order of each tone, for example (1, 0)
    for the first upper sideband of tone 0. The subcarrier only scales."""
    value = 1.0
    for tone, order in zip(params["tone"], harmonics):
        value *= jv(order, tone["index"])
    if params.get("subcarrier"):
        value *= jv(0, params["sc_index"])
    return value


def carrier_fraction(params):
    """Residual carrier power over total power in PM."""
    return pm_line(params, [0] * len(params["tone"])) ** 2


def rms_index(params):
    return np.sqrt(sum(t["index"] ** 2 for t in params["tone"]) / 2)


def uqpsk_amplitudes(q_power_db):
    ratio = 10 ** (q_power_db / 10)
    return np.sqrt(1 / (1 + ratio)), np.sqrt(ratio / (1 + ratio))


# =============================================================================
# Self-check of the plant
# =============================================================================


def check_if_run(directory, checker):
    params = load_plant(directory, "if")
    truth = load_truth(directory, "if")
    outside = load_outside(directory, "if")
    codes = load_adc(directory, "if")
    count = int(outside["samples"])
    checker.equal("if samples in file", len(codes), count)
    checker.equal("if truth records", len(truth["n"]), count)

    gain = 10 ** (outside["gain_db"] / 20)
    full = 2.0 ** (int(outside["adc_bits"]) - 1)
    signal = codes / full / gain
    n = truth["n"]
    t = n / FS

    # truth follows the programmed Doppler profile
    doppler = params["offset"] + params["rate"] * t
    checker.below("doppler truth error, Hz", np.max(np.abs(truth["doppler"] - doppler)), 1e-4)
    step = np.diff(truth["carrier_phase"]) * FS
    mid = doppler[:-1] + params["rate"] / (2 * FS)
    checker.below("phase slope against doppler, Hz", np.max(np.abs(step - mid)), 1e-3)
    for k, tone in enumerate(params["tone"]):
        phase = (tone["phase0"] + tone["freq"] * t
                 + tone["aid"] * (truth["carrier_phase"] - params["phase0"]))
        checker.below(f"tone {k} phase truth, cycles",
                      np.max(np.abs(truth[f"tone{k}"] - phase)), 1e-6)

    # spectral lines from the truth phases
    theta = nominal_phase(n, params["nominal"]) + truth["carrier_phase"]
    baseband = 2 * signal * np.exp(-2j * np.pi * theta)
    amplitude = params["amplitude"]
    power = amplitude ** 2 / 2
    noise_var = power / 10 ** (params["cn0_db"] / 10) * FS / 2
    bound = 6 * 2 * np.sqrt(noise_var / count) + 2e-3 * amplitude
    tones = len(params["tone"])

    carrier = np.mean(baseband)
    expected = amplitude * pm_line(params, [0] * tones)
    checker.within("carrier line", carrier, expected, bound)
    checker.below("carrier phase from truth, rad", abs(np.angle(carrier)), 2 * bound / amplitude)

    for k in range(tones):
        for order in (1, -1, 2):
            harmonics = [0] * tones
            harmonics[k] = order
            line = np.mean(baseband * np.exp(-2j * np.pi * order * truth[f"tone{k}"]))
            checker.within(f"tone {k} line order {order:+d}", line,
                           amplitude * pm_line(params, harmonics), bound)

    # constant envelope, so the rest of the power is noise
    measured_noise = np.mean(signal ** 2) - power
    cn0 = 10 * np.log10(power / (measured_noise / (FS / 2)))
    checker.within("if C/N0, dB-Hz", cn0, params["cn0_db"], 0.1)


def check_bb_run(directory, checker):
    params = load_plant(directory, "bb")
    truth = load_truth(directory, "bb")
    raw = np.fromfile(Path(directory, "bb_samples.bin"), dtype="<f8").reshape(-1, 3)
    samples = raw[:, 0] + 1j * raw[:, 1]
    nco = raw[:, 2]
    checker.equal("bb truth records", len(truth["n"]), len(samples))

    # inverted band: undo carrier and NCO at the negated phase
    t = truth["n"] / FS
    ref = (params["nominal"] - IF_REF) * t
    derotated = samples * np.exp(2j * np.pi * (ref + truth["carrier_phase"] + nco))
    amplitude = params["amplitude"]
    i_amp, q_amp = uqpsk_amplitudes(params["q_power_db"])

    in_phase = np.mean(derotated.real ** 2)
    quadrature = np.mean(derotated.imag ** 2)
    noise_each = amplitude ** 2 / 10 ** (params["cn0_db"] / 10) * R_CH / 2
    checker.within("uqpsk I power", in_phase - noise_each, (amplitude * i_amp) ** 2,
                   0.03 * (amplitude * i_amp) ** 2)
    ratio = 10 * np.log10((quadrature - noise_each) / (in_phase - noise_each))
    checker.within("uqpsk Q to I power, dB", ratio, params["q_power_db"], 0.3)

    measured_noise = np.mean(np.abs(derotated) ** 2) - amplitude ** 2
    cn0 = 10 * np.log10(amplitude ** 2 / (measured_noise / R_CH))
    checker.within("bb C/N0, dB-Hz", cn0, params["cn0_db"], 0.25)

    # I symbols: the mean over the middle half of each symbol matches the file
    change_n, symbols = load_symbols(directory, "bb")
    symbol_samples = FS / params["sym_rate"]
    matches = 0
    for start, value in zip(change_n[:-1], symbols[:-1]):
        first = int(np.searchsorted(truth["n"], start + symbol_samples / 4))
        last = int(np.searchsorted(truth["n"], start + 3 * symbol_samples / 4))
        matches += int(np.sign(np.mean(derotated.real[first:last])) == value)
    checker.equal("I symbols against file", matches, len(symbols) - 1)

    # Q symbols at their own boundary times, Q arm inverted with the band
    _, q_symbols, q_exact = load_boundaries(directory, "bb", "q")
    q_means = middle_means(-derotated.imag, truth["n"], q_exact[:-1],
                           symbol_samples * (1 << params["q_rate_log2"]))
    checker.equal("Q symbols against file", int(np.sum(np.sign(q_means) == q_symbols[:-1])),
                  len(q_symbols) - 1)


def middle_means(values, n, starts, length):
    """Mean of values over the middle half of each symbol."""
    means = np.empty(len(starts))
    for k, start in enumerate(starts):
        first = int(np.searchsorted(n, start + length / 4))
        last = int(np.searchsorted(n, start + 3 * length / 4))
        means[k] = np.mean(values[first:last]) if last > first else np.nan
    return means


def check_clock_run(directory, checker):
    params = load_plant(directory, "clk")
    truth = load_truth(directory, "clk")
    samples, nco = load_baseband(directory, "clk")
    n = truth["n"]
    step = n[1] - n[0]

    # each I boundary lies in the step that ends at its written index
    phase = symbol_phase(params, n, truth["carrier_phase"])
    change_n, symbols = load_symbols(directory, "clk")
    count = np.arange(1, len(change_n) + 1)
    exact = np.interp(count, phase, n)
    checker.equal("clk I boundaries", len(change_n), int(np.floor(phase[-1])))
    late = np.max(exact - change_n)
    early = np.max(change_n - step - exact)
    checker.below("clk I boundary past its step, samples", max(late, early), 1e-3)

    # Q boundaries sit on I boundaries at the programmed offset
    q_n, q_symbols, q_exact = load_boundaries(directory, "clk", "q")
    position = np.searchsorted(change_n, q_n)
    on_i = (position < len(change_n)) & \
        (change_n[np.minimum(position, len(change_n) - 1)] == q_n)
    checker.equal("clk Q boundaries on I boundaries", int(np.sum(on_i)), len(q_n))
    index = count[np.minimum(position, len(change_n) - 1)]
    ratio = 1 << params["q_rate_log2"]
    checker.equal("clk Q boundaries at the offset",
                  int(np.sum(index % ratio == params.get("q_offset", 0))), len(q_n))
    checker.below("clk Q boundary time error, samples",
                  np.max(np.abs(q_exact - exact[index - 1])), 1e-3)

    # measured rate against nominal with Doppler
    span = (q_exact[-1] - q_exact[0]) / FS
    measured = (index[-1] - index[0]) / span
    mid = (q_exact[-1] + q_exact[0]) / 2
    doppler = params["offset"] + params["rate"] * mid / FS
    expected = params["sym_rate"] * (1 + params["sym_doppler"] + params["sym_aid"] * doppler)
    checker.within("clk I rate, sym/s", measured, expected, 1e-3 * params["sym_rate"] * 1e-3)

    # data on both arms against the files
    baseband = derotate(params, truth, samples, nco)
    length = FS / expected
    i_means = middle_means(baseband.real, n, exact[:-1], length)
    checker.equal("clk I symbols against file", int(np.sum(np.sign(i_means) == symbols[:-1])),
                  len(symbols) - 1)
    q_means = middle_means(-baseband.imag, n, q_exact[:-1], length * ratio)
    checker.equal("clk Q symbols against file", int(np.sum(np.sign(q_means) == q_symbols[:-1])),
                  len(q_symbols) - 1)


def check_subcarrier_run(directory, checker):
    params = load_plant(directory, "sc")
    truth = load_truth(directory, "sc")
    samples, nco = load_baseband(directory, "sc")
    n = truth["n"]
    scale = 1 + params.get("sym_doppler", 0.0)

    _, symbols, exact = load_boundaries(directory, "sc", "sc")
    length = FS / (params["sc_sym_rate"] * scale)
    checker.below("sc symbol period error, samples", np.max(np.abs(np.diff(exact) - length)),
                  1e-3)
    checker.within("sc first boundary, samples", exact[0], length, 1e-3)

    # the quadrature arm is minus the amplitude times sin(index s sin(subcarrier))
    baseband = derotate(params, truth, samples, nco)
    reference = np.sin(2 * np.pi * params["sc_freq"] * clock_time(params, n,
                                                                  truth["carrier_phase"]))
    means = middle_means(-baseband.imag * reference, n, exact[:-1], length)
    checker.equal("sc symbols against file", int(np.sum(np.sign(means) == symbols[:-1])),
                  len(symbols) - 1)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="tgmodel.plant")
    sub = parser.add_subparsers(dest="command", required=True)
    check = sub.add_parser("check", help="check a plant self-check run")
    check.add_argument("--dir", required=True)
    opts = parser.parse_args(argv)

    checker = Checker("plant")
    check_if_run(opts.dir, checker)
    check_bb_run(opts.dir, checker)
    check_clock_run(opts.dir, checker)
    check_subcarrier_run(opts.dir, checker)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main())
