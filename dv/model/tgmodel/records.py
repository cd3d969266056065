# -----------------------------------------------------------------------------
# records.py : record parsing and checks of record streams
# -----------------------------------------------------------------------------

import argparse
import sys
from pathlib import Path

import numpy as np

from tgmodel.dsp import FS, R_BB, Checker
from tgmodel.loops import BANDWIDTHS, rms_phase_theory, carrier_cn0
from tgmodel.plant import load_plant, load_truth
from tgmodel import tones

REC_MEAS, REC_SYMBOL, REC_EVENT = 1, 2, 3
MEAS_LENGTH = 23
SYMBOL_LENGTH = 12
EVENT_LENGTH = 5
LENGTHS = {REC_MEAS: MEAS_LENGTH, REC_SYMBOL: SYMBOL_LENGTH, REC_EVENT: EVENT_LENGTH}

FLAG_FREE_RUN, FLAG_AMBIGUOUS, FLAG_NO_TONE, FLAG_NO_PHASE, FLAG_SNR = (1 << k for k in range(5))
SUP_TRACK = 3
CHAN_DELAY = 52          # ADC index of a channel sample less the signal's index

# =============================================================================
# Parsing
# =============================================================================


def header(word):
    return {"rtype": word >> 28, "chan": (word >> 26) & 3, "zero": (word >> 24) & 3,
            "length": (word >> 16) & 0xFF, "info": word & 0xFFFF}


def read_word_file(path):
    """Record words as written by a bench: cycle, channel, last, hex word."""
    records = []
    words = []
    for line in Path(path).read_text().splitlines():
        cycle, chan, last, data = line.split()
        words.append(int(data, 16))
        if int(last):
            records.append({"cycle": int(cycle), "chan": int(chan), "words": words})
            words = []
    return records, len(words)


def full_words(record, with_sequence):
    """Words numbered as in the record tables, with None for a missing sequence."""
    return record["words"] if with_sequence else [record["words"][0], None] + record["words"][1:]


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def decode_meas(words):
    """Fields of a measurement record, words numbered with the sequence at 1."""
    head = header(words[0])
    return {
        "chan": head["chan"],
        "epoch_index": (head["info"] >> 8) & 0xFF,
        "flags": head["info"] & 0xFF,
        "epoch_time": words[2] | (words[3] << 32),
        "pps_offset": words[4],
        "carrier_phase": words[5] | ((words[6] & 0xFFFF) << 32),
        "loop_freq": signed((words[6] >> 16) << 32 | words[7], 48),
        "loop_rate": signed(words[8], 32),
        "tick_age": words[9] >> 16,
        "state": (words[9] >> 13) & 7,
        "mode": (words[9] >> 10) & 7,
        "bw": (words[9] >> 7) & 7,
        "freq_lock": (words[9] >> 6) & 1,
        "phase_lock": (words[9] >> 5) & 1,
        "tone_present": words[9] & 0x1F,
        "lock_metric": signed(words[10] >> 16, 16),
        "phase_var": words[10] & 0xFFFF,
        "amplitude": words[11] >> 16,
        "agc_word": words[11] & 0xFFF,
        "snr": signed(words[12] >> 16, 16),
        "tone_phase": words[13:18],
        "range": words[21] | ((words[22] & 0xFFFF) << 32),
    }


def epoch_step_cycles(step_q16):
    return step_q16 / 65536.0


# =============================================================================
# Checks
# =============================================================================


def check_format(records, with_sequence, checker, label):
    """Header, length and reserved bits of every record."""
    bad = []
    for number, record in enumerate(records):
        words = record["words"]
        head = header(words[0])
        expected_words = head["length"] - (0 if with_sequence else 1)
        ok = (head["rtype"] in LENGTHS and head["length"] == LENGTHS[head["rtype"]]
              and head["zero"] == 0 and len(words) == expected_words
              and head["chan"] == record.get("chan", head["chan"]))
        if not ok:
            bad.append(f"record {number} at cycle {record['cycle']}: header {words[0]:08x}, "
                       f"{len(words)} words")
    checker.equal(f"{label}: records with a bad header or length", len(bad), 0)
    for text in bad[:5]:
        print(f"    {text}")


def check_epochs(records, epochs, channels, step_cycles, checker, label, with_sequence):
    """Measurement records against the bench's epoch list and NCO phases."""
    meas = [decode_meas(full_words(r, with_sequence)) for r in records
            if header(r["words"][0])["rtype"] == REC_MEAS]
    checker.true(f"{label}: measurement records present", len(meas) > 0, f"{len(meas)}")
    by_epoch = {}
    for fields in meas:
        by_epoch.setdefault(fields["epoch_time"], []).append(fields)

    known = {row[0]: row[1:] for row in epochs}
    complete = [e for e in known if e in by_epoch]
    checker.true(f"{label}: every record's epoch time is an epoch of the run",
                 all(e in known for e in by_epoch),
                 f"unknown {sorted(set(by_epoch) - set(known))[:3]}")
    # the last epoch may end the run before its records
    expected = sorted(known)[:-1] if len(known) > 1 else sorted(known)
    missing = [e for e in expected if e not in by_epoch]
    checker.equal(f"{label}: epochs without records", len(missing), 0)

    wrong_chan = 0
    wrong_phase = 0
    for e in complete:
        chans = sorted(f["chan"] for f in by_epoch[e])
        if chans != list(channels):
            wrong_chan += 1
        for fields in by_epoch[e]:
            if fields["flags"] & FLAG_NO_PHASE:
                wrong_phase += 1
            elif fields["carrier_phase"] != known[e][fields["chan"]]:
                wrong_phase += 1
    checker.equal(f"{label}: epochs whose records miss or repeat a channel", wrong_chan, 0)
    checker.equal(f"{label}: records whose carrier phase differs from the NCO model",
                  wrong_phase, 0)

    times = np.array(sorted(known), dtype=np.int64)
    if len(times) > 1:
        spacing = np.diff(times)
        checker.below(f"{label}: epoch spacing error against the step, cycles",
                      float(np.max(np.abs(spacing - step_cycles))), 16.0)
        checker.equal(f"{label}: epochs off a frame boundary", int(np.sum(times % 16)), 0)


def read_epochs(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        values = [int(v) for v in line.split()]
        rows.append(values)
    return rows


def check_sequence(records, overflow, checker, label):
    """Sequence numbers rise by one except where the overflow count says."""
    numbers = np.array([r["words"][1] for r in records], dtype=np.int64)
    if len(numbers) < 2:
        checker.true(f"{label}: at least two records for the sequence check", False)
        return
    gaps = (np.diff(numbers) % (1 << 32)) - 1
    checker.equal(f"{label}: first sequence number", int(numbers[0]), 0)
    checker.equal(f"{label}: records skipped by sequence number", int(np.sum(gaps)), overflow)


def loop_hertz(fields):
    """Carrier frequency at the epoch from a record, Hz at baseband."""
    units = fields["loop_freq"] + fields["loop_rate"] * fields["tick_age"] / 1024.0
    return units / 256.0 * R_BB / 2.0 ** 40


def phase_cycles(value):
    return value / 65536.0


def check_fields(records, directory, stem, chan, offset, checker, label, with_sequence,
                 epoch_s):
    """Loop frequency, Doppler count and tone phase of one channel's records in
    TRACK against the plant's truth. offset maps an ADC index to the plant's."""
    params = load_plant(directory, stem)
    truth = load_truth(directory, stem)
    meas = [decode_meas(full_words(r, with_sequence)) for r in records
            if header(r["words"][0])["rtype"] == REC_MEAS
            and header(r["words"][0])["chan"] == chan]
    locked = [f for f in meas if f["state"] == SUP_TRACK and f["phase_lock"]]
    checker.true(f"{label}: records in TRACK with phase lock", len(locked) > 0,
                 f"{len(locked)} of {len(meas)}")
    if not locked:
        return
    bandwidth = BANDWIDTHS[locked[-1]["bw"]]

    # the loop settles for five time constants after it first locks
    settle = locked[0]["epoch_time"] + 5.0 / bandwidth * FS
    locked = [f for f in locked if f["epoch_time"] >= settle]
    checker.true(f"{label}: settled records in TRACK", len(locked) > 0, f"{len(locked)}")
    if not locked:
        return
    carrier = carrier_cn0(params["cn0_db"], params)
    sigma = rms_phase_theory(carrier, bandwidth) / (2 * np.pi)

    # frequency integrator against the true carrier
    index = np.array([f["epoch_time"] for f in locked], dtype=float) + offset - CHAN_DELAY
    seen = np.array([loop_hertz(f) for f in locked])
    expected = tones.baseband_frequency(truth, params, index)
    checker.below(f"{label}: loop frequency error in TRACK, Hz (bound 0.3 B_L + 2)",
                  float(np.max(np.abs(seen - expected))), 0.3 * bandwidth + 2.0)

    # Doppler count between consecutive locked epochs
    errors = []
    for first, last in zip(locked[:-1], locked[1:]):
        counted = (last["carrier_phase"] - first["carrier_phase"]) % (1 << 48)
        counted = phase_cycles(counted - (1 << 48) if counted >= (1 << 47) else counted)
        begin = first["epoch_time"] + offset - CHAN_DELAY
        end = last["epoch_time"] + offset - CHAN_DELAY
        errors.append(counted - tones.doppler_count(truth, params, begin, end))
    if errors:
        checker.below(f"{label}: Doppler count error in TRACK, cycles",
                      float(np.max(np.abs(errors))), 8 * sigma + 0.01)

    # tone phases of present tones
    worst = 0.0
    for fields in locked:
        for tone in range(len(params["tone"])):
            if not (fields["tone_present"] >> tone) & 1:
                continue
            expected = tones.tone_phase(truth, tone, fields["epoch_time"] + offset - CHAN_DELAY)
            error = tones.wrap(fields["tone_phase"][tone] / 2.0 ** 32 - expected)
            worst = max(worst, abs(float(error)))
    bound = 6 * tones.tone_phase_sigma(params, 0, epoch_s) + 0.01 if params["tone"] else 0.0
    checker.below(f"{label}: tone phase error in TRACK, cycles", worst, bound)


# =============================================================================
# Command line
# =============================================================================


def backend(directory, checker):
    records, leftover = read_word_file(Path(directory, "records.txt"))
    checker.equal("backend: words after the last record", leftover, 0)
    check_format(records, False, checker, "backend")
    epochs = read_epochs(Path(directory, "epochs.txt"))
    check_epochs(records, epochs, range(4), FS / 100.0, checker, "backend", False)
    for chan in range(4):
        check_fields(records, directory, f"ch{chan}", chan, 0, checker, f"backend chan {chan}",
                     False, 0.01)


def read_values(path):
    values = {}
    for line in Path(path).read_text().splitlines():
        key, value = line.split()[:2]
        values[key] = int(value)
    return values


def sustained_lock(meas):
    """Epoch time from which every later record is in TRACK with phase lock."""
    good = [f["state"] == SUP_TRACK and f["phase_lock"] for f in meas]
    if not good or not good[-1]:
        return None
    first = len(good)
    while first > 0 and good[first - 1]:
        first -= 1
    return meas[first]["epoch_time"]


def check_dds(directory, meas, offset, checker):
    """DDS frequency against the true IF carrier at locked epochs."""
    params = load_plant(directory, "top")
    truth = load_truth(directory, "top")
    rows = [line.split() for line in Path(directory, "dds.txt").read_text().splitlines()]
    checker.true("top: DDS words issued", len(rows) > 0, f"{len(rows)}")
    locked = [f for f in meas if f["state"] == SUP_TRACK and f["phase_lock"]]
    if not rows or not locked:
        return
    cycles = np.array([int(r[0]) for r in rows])
    hertz = np.array([float(r[2]) for r in rows])
    worst = 0.0
    for fields in locked:
        bench = fields["epoch_time"] + offset
        k = int(np.searchsorted(cycles, bench, side="right")) - 1
        if k < 0:
            continue
        index = bench - CHAN_DELAY
        true_if = params["nominal"] + tones.interpolate(truth, "doppler", index)
        worst = max(worst, abs(hertz[k] - true_if))
    bandwidth = BANDWIDTHS[locked[-1]["bw"]]
    checker.below("top: DDS frequency error against the true IF in TRACK, Hz",
                  worst, 0.3 * bandwidth + 2.0)


def top(directory, checker, lock_within=None):
    records, leftover = read_word_file(Path(directory, "axis.txt"))
    counters = read_values(Path(directory, "top_counters.txt"))
    outside = read_values(Path(directory, "top_outside.txt"))
    checker.equal("top: records received", len(records), counters["records"])
    check_format(records, True, checker, "top")
    check_sequence(records, counters["overflow"], checker, "top")
    checker.equal("top: next sequence number after the last record",
                  (records[-1]["words"][1] + 1) % (1 << 32) if records else -1,
                  counters["sequence_next"])

    # records taken before a reset in traffic restart their own sequence
    earlier_path = Path(directory, "axis_before.txt")
    if earlier_path.exists() and earlier_path.read_text().strip():
        earlier, cut = read_word_file(earlier_path)
        check_format(earlier, True, checker, "top before the reset")
        check_sequence(earlier, 0, checker, "top before the reset")

    meas = [decode_meas(r["words"]) for r in records
            if header(r["words"][0])["rtype"] == REC_MEAS]
    times = np.array([f["epoch_time"] for f in meas], dtype=np.int64)
    step = outside["epoch_step"] / 65536.0
    checker.true("top: measurement records present", len(meas) > 1, f"{len(meas)}")
    if len(meas) > 1:
        spacing = np.diff(times)
        checker.below("top: epoch time spacing error, cycles",
                      float(np.max(np.abs(spacing - step))), 16.0)
        checker.equal("top: epoch times off a frame boundary", int(np.sum(times % 16)), 0)
        checker.equal("top: records without the free-run flag (PPS off)",
                      sum(1 for f in meas if not f["flags"] & FLAG_FREE_RUN), 0)
        checker.equal("top: records of a disabled channel", sum(1 for f in meas if f["chan"]), 0)

    # AGC word in the record against the DAC word the bench saw at the epoch
    offset = counters["count_bench_cycle"] - counters["count_lo"] - 2
    dac = np.array([[int(v) for v in line.split()]
                    for line in Path(directory, "dac.txt").read_text().splitlines()])
    wrong = 0
    for fields in meas:
        bench = fields["epoch_time"] + offset
        nearby = dac[(dac[:, 0] >= bench - 64) & (dac[:, 0] <= bench + 64), 1]
        before = dac[dac[:, 0] <= bench - 64, 1]
        allowed = set(nearby.tolist()) | ({int(before[-1])} if len(before) else set())
        wrong += int(fields["agc_word"] not in allowed)
    checker.equal("top: records whose AGC word differs from the DAC port", wrong, 0)

    check_fields(records, directory, "top", 0, offset, checker, "top chan 0", True,
                 step / FS)

    check_dds(directory, meas, offset, checker)

    if lock_within is not None:
        found = sustained_lock(meas)
        text = "no lock" if found is None else f"{found / FS * 1e3:.1f} ms"
        checker.true(f"top: phase lock held from within {lock_within * 1e3:.0f} ms of reset",
                     found is not None and found / FS <= lock_within, text)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="tgmodel.records")
    sub = parser.add_subparsers(dest="command", required=True)
    for name, text in (("backend", "check the back-end bench's measurement records"),
                       ("top", "check the top-level bench's record stream")):
        run = sub.add_parser(name, help=text)
        run.add_argument("--dir", required=True)
        if name == "top":
            run.add_argument("--lock-within", type=float, default=None, help="seconds")
    opts = parser.parse_args(argv)
    checker = Checker("records")
    if opts.command == "top":
        top(opts.dir, checker, opts.lock_within)
    else:
        backend(opts.dir, checker)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main())
