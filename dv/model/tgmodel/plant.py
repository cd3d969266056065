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
        elif key in ("modulation", "tones", "q_rate_log2", "noise"):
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


def main(argv=None):
    parser = argparse.ArgumentParser(prog="tgmodel.plant")
    sub = parser.add_subparsers(dest="command", required=True)
    check = sub.add_parser("check", help="check a plant self-check run")
    check.add_argument("--dir", required=True)
    opts = parser.parse_args(argv)

    checker = Checker("plant")
    check_if_run(opts.dir, checker)
    check_bb_run(opts.dir, checker)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main())
