#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# tg_cloop_gen.py : loop gain and reciprocal table generator
# -----------------------------------------------------------------------------
"""Writes tg_cloop_gain_rom.sv, tg_cloop_shift_rom.sv, tg_cloop_recip_rom.sv and
tg_cloop_snr_rom.sv.

The tables are formatted with verible-verilog-format, which must be on PATH.

Run from the repository root:
    python3 rtl/cloop/gen/tg_cloop_gen.py            write both tables
    python3 rtl/cloop/gen/tg_cloop_gen.py --report   print the gain table
"""

import argparse
import math
import pathlib
import subprocess

import numpy as np
from scipy import optimize
from scipy import signal

# =============================================================================
# Rates and units
# =============================================================================

FS = 280e6 / 3
R_LOOP = FS / 1024
T = 1.0 / R_LOOP
FREQ_LSB = FS / 2**49            # Hz per frequency unit (NCO LSB / 256)
RATE_FRAC = 16                   # fraction bits of the rate integrator
E_FRAC = 13                      # discriminator output, rad Q4.13
MANT_W = 17                      # gain mantissa, unsigned, top bit set
SHIFT_BIAS = 16                  # term = ((e * mant) << 16) >> rs

# loop delay: engine latency, NCO update and loop-branch group delay, ticks
LOOP_DELAY = 64 / 1024 + 0.02 + 12e-6 / T

BANDWIDTHS = [10.0, 30.0, 100.0, 300.0, 1000.0, 2000.0]

# third-order prototype
A3 = 2.0
B3 = 2.0

# FLL: samples per pre-integration block and noise bandwidth
FLL_WIDE_N = 8
FLL_WIDE_BW = 40.0
FLL_NARROW_N = 32
FLL_NARROW_BW = 15.0
A2 = math.sqrt(2.0)

# PLL entry bandwidth floor, lock filter and leak settings
LOCK_SHIFT = {10.0: 7, 30.0: 7, 100.0: 6, 300.0: 6, 1000.0: 6, 2000.0: 6}

# least dwell of a narrowing step, in time constants of the slowest pole
SETTLE_TAUS = 4

RECIP_IDX_W = 8
RECIP_W = 17

# decision-directed Costas slope against the noise share 1/rho of the mean |y|^2
SNR_IDX_W = 8
SNR_STEP = 1.0 / 128         # 1/rho per index step
SNR_GAIN_FRAC = 12           # gains Q5.12
SNR_GAIN_MAX = (1 << 17) - 1


# =============================================================================
# Loop models
# =============================================================================

def delay_taps(tau, length):
    """Share of one tick's NCO increment seen k ticks after the update."""
    k = np.arange(length)
    return np.clip(k - tau, 0.0, 1.0)


def pll_closed_loop(k1, k2, k3, tau):
    """Closed loop from discriminator input to the phase the loop sees.

    k1 in Hz/rad, k2 in Hz/tick/rad, k3 in Hz/tick^2/rad. The word issued
    after sample n reaches sample n + k in the share clip(k - tau, 0, 1).
    """
    d = int(math.floor(tau)) + 1
    c = d - tau
    z = np.poly1d([1.0, 0.0])
    one = np.poly1d([1.0])
    zm1 = z - one
    num_f = z * (k2 * zm1 + k3 * one) + k1 * zm1 * zm1
    den_f = zm1 * zm1
    num_c = c * z + (1.0 - c) * one
    den_c = np.poly1d([1.0] + [0.0] * d) * zm1
    num = 2 * math.pi * T * num_f * num_c
    den = den_f * den_c + num
    b = np.concatenate((np.zeros(den.order - num.order), num.coeffs))
    return b, den.coeffs


def pll_impulse(k1, k2, k3, tau, length=1 << 16):
    b, a = pll_closed_loop(k1, k2, k3, tau)
    x = np.zeros(length)
    x[0] = 1.0
    return signal.lfilter(b, a, x)


def pll_gains(omega):
    k1 = B3 * omega / (2 * math.pi)
    k2 = A3 * omega**2 * T / (2 * math.pi)
    k3 = omega**3 * T**2 / (2 * math.pi)
    return k1, k2, k3


def noise_bw(h):
    return float(np.sum(h**2)) / (2 * T)


def pll_poles(k1, k2, k3, tau):
    return np.roots(pll_closed_loop(k1, k2, k3, tau)[1])


def design_pll(bw, tau):
    def miss(omega):
        h = pll_impulse(*pll_gains(omega), tau, length=int(40 * R_LOOP / bw) + 4096)
        return noise_bw(h) - bw
    omega = optimize.brentq(miss, 0.3 * bw, 3.0 * bw, xtol=1e-6)
    return omega


def fll_gains(bw, n):
    omega = bw / 0.53
    kf = A2 * omega / (2 * math.pi)            # Hz per rad, per block
    kr = omega**2 * T / (2 * math.pi)          # Hz/tick per rad, per block
    return omega, kf, kr


def fll_stable(kf, kr, n, tau):
    """Block-rate model: error sees the frequency applied one block earlier."""
    z = np.poly1d([1.0, 0.0])
    one = np.poly1d([1.0])
    zm1 = z - one
    scale = 2 * math.pi * n * T
    # frequency after block update: F = (kf (z-1) + kr n) / (z-1)^2 per rad
    num = scale * (kf * zm1 + kr * n * one)
    den = zm1 * zm1 * z ** int(math.ceil(tau / n))
    return np.max(np.abs((den + num).roots)) < 1.0


# =============================================================================
# Fixed-point coding
# =============================================================================

def code_gain(value):
    """Mantissa and right shift with value = mant * 2^(29 - rs)."""
    if value <= 0:
        raise ValueError("gain must be positive")
    e = math.floor(math.log2(value))
    rs = E_FRAC + SHIFT_BIAS - (e - (MANT_W - 1))
    mant = int(round(value / 2.0 ** (E_FRAC + SHIFT_BIAS - rs)))
    if mant >= 1 << MANT_W:
        mant >>= 1
        rs -= 1
    if not 0 <= rs < 64:
        raise ValueError("shift out of range")
    return mant, rs


def decode_gain(mant, rs):
    return mant * 2.0 ** (E_FRAC + SHIFT_BIAS - rs)


def smooth_shift(bw):
    """Alpha-beta smoother on the frequency integrator, about bw / 8."""
    best = None
    for a in range(4, 18):
        alpha = 2.0 ** -a
        beta = alpha * alpha / 4
        x = np.zeros(min(int(60 / alpha), 1 << 22))
        x[0] = 1.0
        h = signal.lfilter([alpha, beta - alpha], [1.0, alpha + beta - 2.0, 1.0 - alpha], x)
        bs = noise_bw(h)
        if best is None or abs(math.log(bs / (bw / 8))) < abs(math.log(best[1] / (bw / 8))):
            best = (a, bs)
    return best


def leak_shift(bw):
    return int(round(math.log2(4 * R_LOOP / bw)))


# =============================================================================
# Table build
# =============================================================================

def build():
    rows = []
    for idx, bw in enumerate(BANDWIDTHS):
        omega = design_pll(bw, LOOP_DELAY)
        k1, k2, k3 = pll_gains(omega)
        codes = [code_gain(k1 / FREQ_LSB),
                 code_gain(k2 / FREQ_LSB),
                 code_gain(k3 / FREQ_LSB * 2**RATE_FRAC)]
        q1 = decode_gain(*codes[0]) * FREQ_LSB
        q2 = decode_gain(*codes[1]) * FREQ_LSB
        q3 = decode_gain(*codes[2]) * FREQ_LSB / 2**RATE_FRAC
        h = pll_impulse(q1, q2, q3, LOOP_DELAY, length=int(40 * R_LOOP / bw) + 4096)
        poles = pll_poles(q1, q2, q3, LOOP_DELAY)
        sa, sbw = smooth_shift(bw)
        rows.append(dict(bw=bw, code=idx, omega=omega, k=(k1, k2, k3), codes=codes,
                         bl=noise_bw(h), pole=float(np.max(np.abs(poles))),
                         smooth=sa, smooth_bw=sbw, leak=leak_shift(bw),
                         lock=LOCK_SHIFT[bw],
                         settle=min(65535, int(round(SETTLE_TAUS / (1.0 - float(np.max(np.abs(poles)))))))))
    flls = []
    for name, n, bw in (("wide", FLL_WIDE_N, FLL_WIDE_BW), ("narrow", FLL_NARROW_N, FLL_NARROW_BW)):
        omega, kf, kr = fll_gains(bw, n)
        codes = [code_gain(kf / FREQ_LSB), code_gain(kr / FREQ_LSB * 2**RATE_FRAC)]
        flls.append(dict(name=name, n=n, bw=bw, omega=omega, k=(kf, kr), codes=codes,
                         stable=fll_stable(kf, kr, n, LOOP_DELAY)))
    return rows, flls


def recip_tables():
    recip = []
    rsqrt = []
    for i in range(1 << RECIP_IDX_W):
        m = 1.0 + (i + 0.5) / (1 << RECIP_IDX_W)
        recip.append(min(int(round(2**16 / m)), (1 << RECIP_W) - 1))
    for odd in (0, 1):
        for i in range(1 << RECIP_IDX_W):
            m = (1.0 + (i + 0.5) / (1 << RECIP_IDX_W)) * (2.0 if odd else 1.0)
            rsqrt.append(min(int(round(2**16 / math.sqrt(m))), (1 << RECIP_W) - 1))
    return recip, rsqrt


def costas_slopes(rho):
    """Small-error slope of Q sign(I) (BPSK) and of Q sign(I) - I sign(Q) (QPSK)
    for unit amplitude, at Es/N0 = rho."""
    xb = math.sqrt(rho)
    xq = math.sqrt(rho / 2.0)
    bpsk = math.erf(xb)
    qpsk = math.sqrt(2.0) * (math.erf(xq) - 2.0 * xq * math.exp(-xq * xq) / math.sqrt(math.pi))
    return bpsk, qpsk


def snr_tables():
    bpsk = []
    qpsk = []
    for i in range(1 << SNR_IDX_W):
        rho = 1.0 / ((i + 0.5) * SNR_STEP)
        b, q = costas_slopes(rho)
        bpsk.append(min(int(round(2**SNR_GAIN_FRAC / b)), SNR_GAIN_MAX))
        qpsk.append(min(int(round(2**SNR_GAIN_FRAC / q)), SNR_GAIN_MAX))
    return bpsk, qpsk


# =============================================================================
# Writers
# =============================================================================

BANNER = """// -----------------------------------------------------------------------------
// {name} : {desc}
// -----------------------------------------------------------------------------
// Generated by rtl/cloop/gen/tg_cloop_gen.py. Do not edit; rerun the generator.
"""

INCLUDE = ["  `include \"tg_assert.svh\"", ""]


def write_gain_rom(path, rows, flls):
    lines = [BANNER.format(name=path.name, desc="loop gain table, generated")]
    lines += ["module tg_cloop_gain_rom",
              "  import tg_pkg::*;",
              "  import tg_cloop_pkg::*;",
              "(",
              "  input  loop_mode_e mode_i,",
              "  input  loop_bw_e   bw_i,",
              "  output gain_t      gain_o",
              ");", ""] + INCLUDE + [
              "  always_comb begin",
              "    gain_o = '0;",
              "    unique case (mode_i)"]
    for f in flls:
        mode = "LoopFllWide" if f["name"] == "wide" else "LoopFllNarrow"
        (fm, fr), (rm, rr) = f["codes"]
        lines += [f"      {mode}: begin",
                  f"        gain_o.k2 = '{{mant: {MANT_W}'d{fm}, shift: 6'd{fr}}};",
                  f"        gain_o.k3 = '{{mant: {MANT_W}'d{rm}, shift: 6'd{rr}}};",
                  "      end"]
    lines += ["      LoopPll, LoopCostas: begin",
              "        unique case (bw_i)"]
    for r in rows:
        c = r["codes"]
        name = f"Bw{int(r['bw'])}"
        lines += [f"          {name}: begin",
                  f"            gain_o.k1     = '{{mant: {MANT_W}'d{c[0][0]}, shift: 6'd{c[0][1]}}};",
                  f"            gain_o.k2     = '{{mant: {MANT_W}'d{c[1][0]}, shift: 6'd{c[1][1]}}};",
                  f"            gain_o.k3     = '{{mant: {MANT_W}'d{c[2][0]}, shift: 6'd{c[2][1]}}};",
                  "          end"]
    lines += ["          default: gain_o = '0;",
              "        endcase",
              "      end",
              "      default: gain_o = '0;",
              "    endcase",
              "  end", "",
              "endmodule", ""]
    path.write_text("\n".join(lines))


def write_shift_rom(path, rows):
    lines = [BANNER.format(name=path.name, desc="per-bandwidth filter shifts, generated")]
    lines += ["module tg_cloop_shift_rom",
              "  import tg_pkg::*;",
              "  import tg_cloop_pkg::*;",
              "(",
              "  input  loop_bw_e bw_i,",
              "  output shift_t   shift_o",
              ");", ""] + INCLUDE + [
              "  always_comb begin",
              "    unique case (bw_i)"]
    for r in rows:
        name = f"Bw{int(r['bw'])}"
        lines += [f"      {name}: shift_o = '{{smooth: 5'd{r['smooth']}, leak: 5'd{r['leak']},"
                  f" lock: 4'd{r['lock']}, settle: 16'd{r['settle']}}};"]
    lines += ["      default: shift_o = '{smooth: 5'd8, leak: 5'd8, lock: 4'd6, settle: 16'd0};",
              "    endcase",
              "  end", "",
              "endmodule", ""]
    path.write_text("\n".join(lines))


def write_recip_rom(path, recip, rsqrt):
    # Each table stays within 256 words, so that synthesis maps it to logic
    # rather than reporting a memory above the flow's limit.
    half = len(rsqrt) // 2
    lines = [BANNER.format(name=path.name, desc="reciprocal and inverse square root table, generated")]
    lines += ["module tg_cloop_recip_rom",
              "  import tg_cloop_pkg::*;",
              "(",
              "  input  logic [RecipIdxW-1:0] index_i,",
              "  input  logic                 odd_i,",
              "  output logic [RecipW-1:0]    recip_o,",
              "  output logic [RecipW-1:0]    rsqrt_o",
              ");", ""] + INCLUDE + [
              "  logic [RecipW-1:0] rsqrt_even;",
              "  logic [RecipW-1:0] rsqrt_odd;", "",
              "  always_comb begin",
              "    unique case (index_i)"]
    for i, v in enumerate(recip):
        lines.append(f"      8'd{i:<3}: recip_o = 17'd{v};")
    lines += ["      default: recip_o = '0;",
              "    endcase",
              "  end", ""]
    for name, part in (("rsqrt_even", rsqrt[:half]), ("rsqrt_odd", rsqrt[half:])):
        lines += ["  always_comb begin",
                  "    unique case (index_i)"]
        for i, v in enumerate(part):
            lines.append(f"      8'd{i:<3}: {name} = 17'd{v};")
        lines += [f"      default: {name} = '0;",
                  "    endcase",
                  "  end", ""]
    lines += ["  assign rsqrt_o = odd_i ? rsqrt_odd : rsqrt_even;", "",
              "endmodule", ""]
    path.write_text("\n".join(lines))


def write_snr_rom(path, bpsk, qpsk):
    lines = [BANNER.format(name=path.name, desc="Costas slope correction table, generated")]
    lines += ["module tg_cloop_snr_rom",
              "  import tg_cloop_pkg::*;",
              "(",
              "  input  logic [SnrIdxW-1:0] index_i,",
              "  output logic [SnrGainW-1:0] bpsk_o,",
              "  output logic [SnrGainW-1:0] qpsk_o",
              ");", ""] + INCLUDE
    for name, table in (("bpsk_o", bpsk), ("qpsk_o", qpsk)):
        lines += ["  always_comb begin",
                  "    unique case (index_i)"]
        for i, v in enumerate(table):
            lines.append(f"      8'd{i:<3}: {name} = 17'd{v};")
        lines += [f"      default: {name} = '0;",
                  "    endcase",
                  "  end", ""]
    lines += ["endmodule", ""]
    path.write_text("\n".join(lines))


def report(rows, flls):
    print(f"loop delay {LOOP_DELAY:.3f} ticks, R_LOOP {R_LOOP:.3f} Hz")
    print("bw  code  omega0  K1[Hz/rad]  K2[Hz/tick/rad]  K3[Hz/tick^2/rad]  "
          "k1(m,rs) k2(m,rs) k3(m,rs)  B_L  max|pole|  smooth  smooth_bw  leak  lock")
    for r in rows:
        k1, k2, k3 = r["k"]
        print(f"{r['bw']:6.0f} {r['code']} {r['omega']:9.3f} {k1:11.5g} {k2:11.5g} {k3:11.5g} "
              f"{r['codes'][0]} {r['codes'][1]} {r['codes'][2]} {r['bl']:8.3f} {r['pole']:.6f} "
              f"{r['smooth']} {r['smooth_bw']:.3f} {r['leak']} {r['lock']}")
    for f in flls:
        print(f"FLL {f['name']} N={f['n']} B={f['bw']} omega={f['omega']:.3f} Kf={f['k'][0]:.5g} "
              f"Kr={f['k'][1]:.5g} codes={f['codes']} stable={f['stable']}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--report", action="store_true")
    parser.add_argument("--out", default=str(pathlib.Path(__file__).resolve().parent.parent))
    args = parser.parse_args()
    rows, flls = build()
    if args.report:
        report(rows, flls)
        return
    out = pathlib.Path(args.out)
    write_gain_rom(out / "tg_cloop_gain_rom.sv", rows, flls)
    write_shift_rom(out / "tg_cloop_shift_rom.sv", rows)
    recip, rsqrt = recip_tables()
    write_recip_rom(out / "tg_cloop_recip_rom.sv", recip, rsqrt)
    bpsk, qpsk = snr_tables()
    write_snr_rom(out / "tg_cloop_snr_rom.sv", bpsk, qpsk)
    names = ["tg_cloop_gain_rom.sv", "tg_cloop_shift_rom.sv", "tg_cloop_recip_rom.sv",
             "tg_cloop_snr_rom.sv"]
    subprocess.run(["verible-verilog-format", "--inplace"] + [str(out / n) for n in names], check=True)


if __name__ == "__main__":
    main()
