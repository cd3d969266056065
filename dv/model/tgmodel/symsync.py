# -----------------------------------------------------------------------------
# symsync.py : symbol synchronizer model and BPSK error-rate study
# -----------------------------------------------------------------------------

import argparse
import sys

import numpy as np
from scipy.special import erfc, erfcinv

from tgmodel.dsp import FS, R_CH

# =============================================================================
# Constants of the synchronizer
# =============================================================================

PHASE_W = 48
PHASE_WRAP = 1 << PHASE_W
FRAC_W = 16
HALF_LIMIT = (1 << 14) - 1
ERR_LIMIT = (1 << 17) - 1
SOFT_LIMIT = 127
POW_FAST_SHIFT = 4
LOCK_SHIFT = 8
LOOP_START = 16
LOCK_START = 255
GAINS = [(5, 10), (7, 14), (9, 18)]  # a and b: clear, set, set for NARROW_AFTER
NARROW_AFTER = (1 << 9) - 1
INT_LIMIT_SHIFT = 7
TOTAL_DBFS = -12.0
ADC_STEP = 16

# =============================================================================
# Theory
# =============================================================================


def ber_theory(ebn0_db):
    return 0.5 * erfc(np.sqrt(10 ** (np.asarray(ebn0_db) / 10)))


def ebn0_for_ber(ber):
    return 10 * np.log10(erfcinv(2 * ber) ** 2)


def loss_db(ebn0_db, ber):
    if ber <= 0 or ber >= 0.5:
        return float("nan")
    return float(ebn0_db - ebn0_for_ber(ber))


# =============================================================================
# Rate word
# =============================================================================


def rate_fields(sym_rate):
    """W, L, M and R of the rate word."""
    word = int(np.floor(sym_rate / R_CH * 2.0 ** 32 + 0.5))
    lead = word.bit_length() - 1
    mant18 = (word << (17 - lead)) if lead <= 17 else (word >> (lead - 17))
    return {"word": word, "lead": lead, "mant": mant18 >> 1,
            "recip": min((1 << 17) - 1, (1 << 34) // mant18)}


def cs_amplitude(cn0_db):
    """Carrier amplitude of a channel-stream plant at the bench's ADC level."""
    total = 67108864.0 * 10 ** (TOTAL_DBFS / 10)
    ratio = 10 ** (cn0_db / 10) / (FS / 2)
    noise_rms = np.sqrt(total / (1 + ratio))
    return 2.0 * np.sqrt(2 * ratio) * noise_rms


# =============================================================================
# Plant
# =============================================================================


class Plant:
    """BPSK channel stream of the back-end bench: each sample the mean of
    the data over its 16 ADC samples (n - 16, n], white complex noise at
    R_CH, a carrier phase error, rounded to 16 bits."""

    def __init__(self, rng, chans, sym_rate, ebn0_db, doppler, phase_rms, phase_bw):
        self.rng = rng
        self.chans = chans
        self.cn0 = 10 ** ((ebn0_db + 10 * np.log10(sym_rate)) / 10)
        self.amplitude = cs_amplitude(10 * np.log10(self.cn0))
        self.sigma = self.amplitude * np.sqrt(R_CH / (2 * self.cn0))
        self.step = sym_rate * (1 + doppler) / FS
        self.u0 = rng.uniform(size=chans)
        self.n = 0
        self.data = {}
        self.phase_rms = phase_rms
        self.phase_pole = np.exp(-4 * phase_bw / R_CH) if phase_bw > 0 else 0.0
        self.phase = rng.normal(size=chans) * phase_rms

    def symbol_phase(self, index):
        """Symbol clock in symbols at ADC index, per channel."""
        return self.u0[:, None] + np.asarray(index, dtype=float)[None, :] * self.step[:, None]

    def bits(self, upto):
        """Data of every channel up to symbol upto, +-1."""
        have = len(self.data.get("d", []))
        if upto >= have:
            more = max(upto + 1 - have, 4096)
            extra = np.where(self.rng.uniform(size=(self.chans, more)) < 0.5, -1, 1)
            self.data["d"] = extra if have == 0 else np.concatenate([self.data["d"], extra], 1)
        return self.data["d"]

    def block(self, count):
        """Next count channel samples of every channel: complex codes, clean
        values and the symbol clock at each sample's end."""
        index = self.n + ADC_STEP * np.arange(1, count + 1)
        self.n = index[-1]
        end = self.symbol_phase(index)
        start = end - self.step[:, None] * ADC_STEP
        k_end = np.floor(end).astype(np.int64)
        k_start = np.floor(start).astype(np.int64)
        data = self.bits(int(k_end.max()))
        rows = np.arange(self.chans)[:, None]
        new = data[rows, k_end]
        old = data[rows, k_start]
        after = np.where(k_end > k_start, (end - k_end) / (end - start), 1.0)
        clean = after * new + (1 - after) * old

        # carrier phase error, first-order low-pass of the given rms
        if self.phase_rms > 0:
            drive = self.rng.normal(size=(self.chans, count)) * self.phase_rms * \
                np.sqrt(1 - self.phase_pole ** 2)
            theta = np.empty((self.chans, count))
            value = self.phase
            for j in range(count):
                value = self.phase_pole * value + drive[:, j]
                theta[:, j] = value
            self.phase = value
            rotation = np.exp(1j * theta)
        else:
            rotation = 1.0
        noise = self.sigma * (self.rng.normal(size=(self.chans, count)) +
                              1j * self.rng.normal(size=(self.chans, count)))
        value = self.amplitude * clean * rotation + noise
        re = np.clip(np.floor(value.real + 0.5), -32768, 32767).astype(np.int64)
        im = np.clip(np.floor(value.imag + 0.5), -32768, 32767).astype(np.int64)
        return re, im, end


# =============================================================================
# Synchronizer
# =============================================================================


def lead_of(value):
    """Position of the leading one of a non-negative power, 0 for 0."""
    out = np.zeros(value.shape, dtype=np.int64)
    positive = value > 0
    out[positive] = np.floor(np.log2(value[positive].astype(float))).astype(np.int64)
    # floating log2 can land one off just below a power of two
    exact = np.left_shift(np.int64(1), out)
    out = np.where(positive & (exact > value), out - 1, out)
    out = np.where(positive & ((exact << 1) <= value), out + 1, out)
    return out


class Synchronizer:
    """Integrate-and-dump with the boundary sample split, Gardner detector,
    loop filter and lock indicator, one channel per array element, in the
    integer arithmetic of the symbol synchronizer specification."""

    def __init__(self, chans, fields, window, loop=True, gains=None):
        self.fields = fields
        self.gains = GAINS if gains is None else gains
        self.held = np.zeros(chans, dtype=np.int64)
        self.window = window
        self.loop = loop
        zero = np.zeros(chans, dtype=np.int64)
        self.psi = zero.copy()
        self.half = zero.copy()
        self.acc_re = zero.copy()
        self.acc_im = zero.copy()
        self.h1_re = zero.copy()
        self.h1_im = zero.copy()
        self.h2_prev_re = zero.copy()
        self.h2_prev_im = zero.copy()
        self.y_prev_re = zero.copy()
        self.y_prev_im = zero.copy()
        self.count = zero.copy()
        self.pow_fast = zero.copy()
        self.pow_slow = zero.copy()
        self.diff_slow = zero.copy()
        self.lead = zero.copy()
        self.lock = np.zeros(chans, dtype=bool)
        self.integ = zero.copy()
        base = fields["word"] << 17
        self.inc = zero + base
        self.inc_seen = zero + base
        self.inc_use = zero + base

    def start_at(self, psi, half, inc=None):
        self.psi = psi.astype(np.int64)
        self.half = half.astype(np.int64)
        if inc is not None:
            self.inc = self.inc_seen = self.inc_use = inc.astype(np.int64)

    def scale(self, total):
        shift = 32 - self.fields["lead"]
        return np.clip((total + (1 << (shift - 1))) >> shift, -HALF_LIMIT, HALF_LIMIT)

    def step(self, re, im):
        """One channel sample of every channel. Returns a mask of completed
        symbols, their i, q and the fraction of the end boundary."""
        fields = self.fields
        total = self.psi + self.inc_use
        wrap = total >= PHASE_WRAP
        self.psi = total & (PHASE_WRAP - 1)

        # boundary fraction and split
        x = (self.psi >> (fields["lead"] + 2)) & ((1 << 17) - 1)
        frac = np.minimum((1 << FRAC_W) - 1, (x * fields["recip"]) >> FRAC_W)
        frac = np.where(wrap, frac, 0)
        exact = self.psi / self.inc_use
        after_re = self.window(re, frac, exact)
        after_im = self.window(im, frac, exact)
        ended_re = self.scale(self.acc_re + re - after_re)
        ended_im = self.scale(self.acc_im + im - after_im)
        self.acc_re = np.where(wrap, after_re, self.acc_re + re)
        self.acc_im = np.where(wrap, after_im, self.acc_im + im)

        first = wrap & (self.half == 0)
        second = wrap & (self.half == 1)
        self.h1_re = np.where(first, ended_re, self.h1_re)
        self.h1_im = np.where(first, ended_im, self.h1_im)
        self.half = np.where(wrap, 1 - self.half, self.half)

        y_re = self.h1_re + ended_re
        y_im = self.h1_im + ended_im
        if np.any(second):
            self.symbol(second, y_re, y_im, ended_re, ended_im)

        # the new increment reaches the second sample after the boundary
        self.inc_use = self.inc_seen
        self.inc_seen = self.inc.copy()
        return second, y_re, y_im, np.where(wrap, exact, 0.0)

    def symbol(self, done, y_re, y_im, h2_re, h2_im):
        fields = self.fields
        mid_re = self.h2_prev_re + self.h1_re
        mid_im = self.h2_prev_im + self.h1_im
        err = mid_re * (y_re - self.y_prev_re) + mid_im * (y_im - self.y_prev_im)
        power = y_re * y_re + y_im * y_im
        mid_power = mid_re * mid_re + mid_im * mid_im

        scaled = np.clip((err << 16) >> self.lead, -ERR_LIMIT, ERR_LIMIT)
        scaled = np.where(self.count >= LOOP_START, scaled, 0)
        lead_next = lead_of(self.pow_fast)
        fast = self.pow_fast + ((power - self.pow_fast) >> POW_FAST_SHIFT)
        slow = self.pow_slow + ((power - self.pow_slow) >> LOCK_SHIFT)
        diff = self.diff_slow + (((power - mid_power) - self.diff_slow) >> LOCK_SHIFT)
        settled = self.count >= LOCK_START
        lock = settled & np.where(self.lock, diff >= (slow >> 3), diff > (slow >> 2))

        if self.loop:
            stage = np.where(self.lock, np.where(self.held >= NARROW_AFTER, 2, 1), 0)
            prop_shift = np.choose(stage, [g[0] for g in self.gains])
            int_shift = np.choose(stage, [g[1] for g in self.gains])
            product = (scaled * fields["mant"]) << 16
            base = 31 - fields["lead"]
            limit = fields["word"] << INT_LIMIT_SHIFT
            integ = np.clip(self.integ + (product >> (base + int_shift)), -limit, limit)
            offset = integ + (product >> (base + prop_shift))
            self.integ = np.where(done, integ, self.integ)
            self.inc = np.where(done, (fields["word"] << 17) + offset, self.inc)

        self.pow_fast = np.where(done, fast, self.pow_fast)
        self.pow_slow = np.where(done, slow, self.pow_slow)
        self.diff_slow = np.where(done, diff, self.diff_slow)
        self.lead = np.where(done, lead_next, self.lead)
        held = np.where(lock, np.minimum(self.held + 1, NARROW_AFTER), 0)
        self.held = np.where(done, held, self.held)
        self.lock = np.where(done, lock, self.lock)
        self.h2_prev_re = np.where(done, h2_re, self.h2_prev_re)
        self.h2_prev_im = np.where(done, h2_im, self.h2_prev_im)
        self.y_prev_re = np.where(done, y_re, self.y_prev_re)
        self.y_prev_im = np.where(done, y_im, self.y_prev_im)
        self.count = np.where(done, np.minimum(self.count + 1, LOCK_START), self.count)


# =============================================================================
# Windows: the share of a boundary sample given to the next half
# =============================================================================


def window_rtl(value, frac, exact):
    """Specified split, a = floor((s f + 2^15) / 2^16)."""
    return (value * frac + (1 << (FRAC_W - 1))) >> FRAC_W


def window_exact(value, frac, exact):
    """Split at the exact fraction, no rounding."""
    return np.floor(value * exact + 0.5).astype(np.int64)


WINDOWS = {"rtl": window_rtl, "exact": window_exact}


# =============================================================================
# Study
# =============================================================================


def soft_values(values, amplitude, target):
    gain = min((1 << 17) - 1, (target << 16) // max(1, amplitude))
    return np.clip((values * gain + (1 << 15)) >> 16, -SOFT_LIMIT, SOFT_LIMIT), gain


def moment_amplitude(values):
    """Symbol amplitude from the second and fourth moments, as the SNR unit
    forms it, over the symbols given."""
    power = np.abs(values.astype(float)) ** 2
    m2, m4 = np.mean(power), np.mean(power ** 2)
    return int(np.sqrt(np.sqrt(max(0.0, 2 * m2 * m2 - m4))))


def run_point(opts, ebn0_db, term, seed):
    """Symbols of one Eb/N0 and one set of terms. Returns errors, count,
    zeros, timing offset mean and rms (symbols)."""
    rng = np.random.default_rng(seed)
    chans = opts.chans
    fields = rate_fields(opts.sym_rate)
    doppler = rng.uniform(-opts.doppler, opts.doppler, size=chans)
    plant = Plant(rng, chans, opts.sym_rate, ebn0_db, doppler,
                  opts.phase_rms if term["phase"] else 0.0, opts.phase_bw)
    gains = [GAINS[0], tuple(opts.lock_gains), tuple(opts.track_gains)]
    sync = Synchronizer(chans, fields, WINDOWS[term["window"]], loop=term["loop"], gains=gains)

    # start on the true timing, so the loop only holds it
    half_phase = 2 * plant.symbol_phase(np.array([0]))[:, 0] + 2 * opts.timing_offset
    psi = np.floor((half_phase % 1.0) * PHASE_WRAP).astype(np.int64)
    half = np.floor(half_phase).astype(np.int64) % 2
    inc = np.floor(2 * plant.step * ADC_STEP * PHASE_WRAP + 0.5).astype(np.int64)
    sync.start_at(psi, half, inc)
    if term["loop"]:
        sync.inc = sync.inc_seen = sync.inc_use = inc

    samples_per_symbol = R_CH / opts.sym_rate
    total = int((opts.symbols + opts.skip) * samples_per_symbol) + 64
    values = [[] for _ in range(chans)]
    offsets = [[] for _ in range(chans)]
    symbol_index = [[] for _ in range(chans)]
    position = 0
    while position < total:
        count = min(4096, total - position)
        re, im, end = plant.block(count)
        for j in range(count):
            done, y_re, y_im, exact = sync.step(re[:, j], im[:, j])
            if not np.any(done):
                continue
            for c in np.nonzero(done)[0]:
                # end boundary on the symbol clock: the sample's end less
                # the share after the boundary
                clock = end[c, j] - exact[c] * plant.step[c] * ADC_STEP
                nearest = np.floor(clock + 0.5)
                values[c].append(y_re[c])
                offsets[c].append(clock - nearest)
                symbol_index[c].append(int(nearest))
        position += count

    errors = zeros = counted = 0
    offset_all = []
    data = plant.data["d"]
    for c in range(chans):
        v = np.array(values[c][opts.skip:], dtype=np.int64)
        k = np.array(symbol_index[c][opts.skip:], dtype=np.int64)
        truth = data[c, k - 1]
        if term["soft"]:
            amplitude = moment_amplitude(np.array(values[c][opts.skip:]))
            v, _ = soft_values(v, amplitude, opts.soft_target)
        errors += int(np.sum(v * truth < 0) + np.sum(v == 0))
        zeros += int(np.sum(v == 0))
        counted += len(v)
        offset_all.extend(offsets[c][opts.skip:])
    offset_all = np.array(offset_all)
    return errors, counted, zeros, float(np.mean(offset_all)), float(np.std(offset_all))


TERMS = {
    "window-exact": {"window": "exact", "loop": False, "phase": False, "soft": False},
    "window": {"window": "rtl", "loop": False, "phase": False, "soft": False},
    "loop": {"window": "rtl", "loop": True, "phase": False, "soft": False},
    "phase": {"window": "rtl", "loop": True, "phase": True, "soft": False},
    "soft": {"window": "rtl", "loop": True, "phase": True, "soft": True},
}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ebn0", type=float, nargs="+", default=[6.3, 6.8, 7.3, 7.8])
    parser.add_argument("--terms", nargs="+", default=list(TERMS))
    parser.add_argument("--sym-rate", type=float, default=256e3)
    parser.add_argument("--chans", type=int, default=128)
    parser.add_argument("--symbols", type=int, default=4000)
    parser.add_argument("--skip", type=int, default=3000)
    parser.add_argument("--doppler", type=float, default=1.2e-4)
    parser.add_argument("--phase-rms", type=float, default=0.02)
    parser.add_argument("--phase-bw", type=float, default=100.0)
    parser.add_argument("--timing-offset", type=float, default=0.0)
    parser.add_argument("--soft-target", type=int, default=64)
    parser.add_argument("--lock-gains", type=int, nargs=2, default=list(GAINS[1]))
    parser.add_argument("--track-gains", type=int, nargs=2, default=list(GAINS[2]))
    parser.add_argument("--seed", type=int, default=1)
    opts = parser.parse_args(argv)

    for name in opts.terms:
        for number, ebn0_db in enumerate(opts.ebn0):
            errors, count, zeros, mean, rms = run_point(opts, ebn0_db, TERMS[name],
                                                        opts.seed * 1000 + number)
            rate = errors / count
            print(f"{name:13s} Eb/N0 {ebn0_db:.2f} dB: {errors} errors in {count}, "
                  f"BER {rate:.3e} (theory {ber_theory(ebn0_db):.3e}), loss "
                  f"{loss_db(ebn0_db, rate):+.3f} dB, zeros {zeros}, timing "
                  f"{mean:+.4f} rms {rms:.4f} symbols", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
