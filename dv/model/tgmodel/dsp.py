# -----------------------------------------------------------------------------
# dsp.py : shared rates, fixed-point helpers and sample files
# -----------------------------------------------------------------------------

import json
import sys
from pathlib import Path

import numpy as np

# =============================================================================
# Rates
# =============================================================================

FS = 280e6 / 3
NUM_CHAN = 4
R_BB = FS / 2
R_CH = FS / 16
R_ACQ = FS / 128
R_LOOP = FS / 1024
IF_CENTRE = 70e6

DAC_W = 12

# =============================================================================
# Fixed point
# =============================================================================


def round_half_up(x):
    """Round to the nearest integer, ties towards plus infinity."""
    return np.floor(np.asarray(x, dtype=float) + 0.5).astype(np.int64)


def saturate(x, width):
    """Clamp integers to the two's complement range of width bits."""
    top = (1 << (width - 1)) - 1
    return np.clip(np.asarray(x, dtype=np.int64), -top - 1, top)


def to_signed(value, width):
    """Interpret an unsigned field as two's complement."""
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


# =============================================================================
# Sample files
# =============================================================================
# A sample file is plain text with one record per line and decimal integers
# separated by single spaces, with no header, so that a testbench can read it
# with $fscanf. Metadata for a run goes to params.json in the same folder.


def write_samples(path, columns):
    """Write equal-length integer columns, one record per line."""
    table = np.column_stack([np.asarray(c, dtype=np.int64) for c in columns])
    np.savetxt(path, table, fmt="%d", delimiter=" ")


def read_samples(path, ncols=None):
    """Read a sample file into an int64 array of shape (records, columns)."""
    path = Path(path)
    if not path.exists():
        raise FileNotFoundError(f"missing sample file {path}")
    text = path.read_text().split()
    data = np.array([int(v) for v in text], dtype=np.int64)
    if ncols is None:
        with open(path) as handle:
            first = handle.readline().split()
        ncols = max(len(first), 1)
    if data.size % ncols:
        raise ValueError(f"{path}: {data.size} values do not fill {ncols} columns")
    return data.reshape(-1, ncols)


def write_params(directory, params):
    Path(directory, "params.json").write_text(json.dumps(params, indent=2, sort_keys=True))


def read_params(directory):
    return json.loads(Path(directory, "params.json").read_text())


def write_plusargs(directory, plusargs):
    """Write bench settings as name value pairs for $fscanf."""
    lines = [f"{name} {int(value)}" for name, value in plusargs.items()]
    Path(directory, "settings.txt").write_text("\n".join(lines) + "\n")


# =============================================================================
# Signal analysis
# =============================================================================


def windowed_tone(x, freq, rate, index):
    """Complex amplitude of a tone at freq, Blackman-Harris weighted.

    index holds the sample instants (in units of 1/rate), so that gaps and
    decimated streams keep their absolute phase.
    """
    x = np.asarray(x, dtype=complex)
    m = np.arange(len(x))
    w = (0.35875 - 0.48829 * np.cos(2 * np.pi * m / (len(x) - 1))
         + 0.14128 * np.cos(4 * np.pi * m / (len(x) - 1))
         - 0.01168 * np.cos(6 * np.pi * m / (len(x) - 1)))
    ref = np.exp(2j * np.pi * freq / rate * np.asarray(index))
    return np.sum(w * x * np.conj(ref)) / np.sum(w)


def wrap_phase(phase):
    return (np.asarray(phase) + np.pi) % (2 * np.pi) - np.pi


def db(x):
    return 20 * np.log10(np.maximum(np.abs(x), 1e-300))


# =============================================================================
# Checks
# =============================================================================


class Checker:
    """Counts bounded comparisons and prints one line per check."""

    def __init__(self, name):
        self.name = name
        self.failed = 0
        self.passed = 0

    def within(self, label, seen, expected, bound):
        error = abs(seen - expected)
        ok = bool(np.all(np.isfinite(error)) and np.all(error <= bound))
        self._report(ok, f"{label}: seen {_fmt(seen)} expected {_fmt(expected)} "
                     f"bound {_fmt(bound)}")
        return ok

    def below(self, label, seen, limit):
        ok = bool(np.isfinite(seen) and seen <= limit)
        self._report(ok, f"{label}: seen {_fmt(seen)} limit {_fmt(limit)}")
        return ok

    def above(self, label, seen, limit):
        ok = bool(np.isfinite(seen) and seen >= limit)
        self._report(ok, f"{label}: seen {_fmt(seen)} minimum {_fmt(limit)}")
        return ok

    def equal(self, label, seen, expected):
        ok = bool(np.array_equal(np.asarray(seen), np.asarray(expected)))
        self._report(ok, f"{label}: seen {_fmt(seen)} expected {_fmt(expected)}")
        return ok

    def true(self, label, condition, detail=""):
        self._report(bool(condition), f"{label}{': ' + detail if detail else ''}")
        return bool(condition)

    def _report(self, ok, text):
        if ok:
            self.passed += 1
            print(f"  ok    {text}")
        else:
            self.failed += 1
            print(f"  FAIL  {text}")

    def finish(self):
        if self.passed + self.failed == 0:
            print(f"{self.name}: no check ran")
            return 1
        print(f"{self.name}: {self.passed} passed, {self.failed} failed")
        return 1 if self.failed else 0


def _fmt(value):
    value = np.asarray(value)
    if value.size == 1:
        value = value.item()
        if isinstance(value, complex):
            return f"{abs(value):.6g}@{np.degrees(np.angle(value)):.3f}deg"
        if isinstance(value, float):
            return f"{value:.6g}"
        return str(value)
    return np.array2string(value, precision=4, threshold=8)


def exit_with(checker):
    sys.exit(checker.finish())
