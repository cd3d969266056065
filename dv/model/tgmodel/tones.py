# -----------------------------------------------------------------------------
# tones.py : expected tone phases and Doppler counts from plant truth
# -----------------------------------------------------------------------------

import numpy as np
from scipy.special import jv

from tgmodel.dsp import FS

IF_REF = 0.75 * FS


def interpolate(truth, column, index):
    """Truth column at ADC index (scalar or array), linear between records."""
    return np.interp(np.asarray(index, dtype=float), truth["n"].astype(float), truth[column])


def baseband_phase(truth, params, index):
    """Carrier phase at complex baseband in cycles, inverted band, unwrapped."""
    t = np.asarray(index, dtype=float) / FS
    return -(interpolate(truth, "carrier_phase", index) + (params["nominal"] - IF_REF) * t)


def baseband_frequency(truth, params, index):
    """Carrier frequency at complex baseband, Hz."""
    return -(params["nominal"] - IF_REF + interpolate(truth, "doppler", index))


def doppler_count(truth, params, first, last):
    """Carrier cycles counted by an NCO that tracks the baseband carrier from
    ADC index first to last."""
    return baseband_phase(truth, params, last) - baseband_phase(truth, params, first)


def tone_phase(truth, tone, index):
    """Tone phase of the IF phase modulation m sin(2 pi theta), cycles mod 1."""
    return np.mod(interpolate(truth, f"tone{tone}", index), 1.0)


def tone_phase_sigma(params, tone, epoch_s):
    """Standard deviation (cycles) of a tone phase measured over one epoch on
    the PM quadrature output, from the tone's share of the total power."""
    total = 10 ** (params["cn0_db"] / 10)
    index = params["tone"][tone]["index"]
    share = 2 * jv(1, index) ** 2
    for other, entry in enumerate(params["tone"]):
        if other != tone:
            share *= jv(0, entry["index"]) ** 2
    snr = share * total * epoch_s
    return 1.0 / (2 * np.pi * np.sqrt(2 * snr))


def wrap(cycles):
    return (np.asarray(cycles) + 0.5) % 1.0 - 0.5
