# -----------------------------------------------------------------------------
# records.py : record parsing and checks of record streams
# -----------------------------------------------------------------------------

import argparse
import json
import sys
from pathlib import Path

import numpy as np

from tgmodel.dsp import FS, R_ACQ, R_BB, Checker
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
EV_STATE, EV_FALSE_LOCK, EV_SLIP, EV_LOCK_LOSS = 0, 1, 2, 5
EV_RECENTRE, EV_DETECT = 4, 10
SRC_ACQ = 1
ACQ_BIN_HZ = R_ACQ / 4096
ACQ_FRAME = 4096 * 128   # ADC samples per acquisition frame
ACQ_RESULT = 100_000     # latest result after the end of a look, cycles
LOOK_BINS = 2.0          # first look's carrier bin against the true carrier
DELAY_BOUND_NS = 2.0     # group delay constant within +-2 ns
DELAY_RECORDS = 8        # locked records with the tone per delay point
COMMIT_APPLY_CYCLES = 1025  # a commit is applied at most this long after its write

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
                 epoch_s, least=1, settle_constants=5.0):
    """Loop frequency, Doppler count and tone phase of one channel's records in
    TRACK against the plant's truth. offset maps an ADC index to the plant's,
    and least is the number of settled records needed, 2 for a Doppler count."""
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
    settle = locked[0]["epoch_time"] + settle_constants / bandwidth * FS
    locked = [f for f in locked if f["epoch_time"] >= settle]
    checker.true(f"{label}: settled records in TRACK", len(locked) >= least,
                 f"{len(locked)}, at least {least}")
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

    # tone phases of present tones, each against its own bound
    for tone in range(len(params["tone"])):
        worst = 0.0
        for fields in locked:
            if not (fields["tone_present"] >> tone) & 1:
                continue
            expected = tones.tone_phase(truth, tone, fields["epoch_time"] + offset - CHAN_DELAY)
            error = tones.wrap(fields["tone_phase"][tone] / 2.0 ** 32 - expected)
            worst = max(worst, abs(float(error)))
        bound = 6 * tones.tone_phase_sigma(params, tone, epoch_s) + 0.01
        checker.below(f"{label}: tone {tone} phase error in TRACK, cycles", worst, bound)


# =============================================================================
# Run checks
# =============================================================================


def backend(directory, checker, channels=4):
    """Records of the first channels, the only ones enabled."""
    records, leftover = read_word_file(Path(directory, "records.txt"))
    checker.equal("backend: words after the last record", leftover, 0)
    check_format(records, False, checker, "backend")
    epochs = read_epochs(Path(directory, "epochs.txt"))
    check_epochs(records, epochs, range(channels), FS / 100.0, checker, "backend", False)
    for chan in range(channels):
        check_fields(records, directory, f"ch{chan}", chan, 0, checker, f"backend chan {chan}",
                     False, 0.01, least=2)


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


def plant_offset(counters):
    """Plant index less ADC index. The bench gives the plant index of the
    sample count it read; older runs give only the bench cycle of the read."""
    if "count_plant_index" in counters:
        return counters["count_plant_index"] - counters["count_lo"]
    return counters["count_bench_cycle"] - counters["count_lo"] - 2


def stem_of(chan):
    return "top" if chan == 0 else f"top{chan}"


def bench_passed(directory, checker, label):
    """The bench's own verdict, from the log of the run."""
    path = Path(directory, "log")
    text = path.read_text(errors="replace") if path.exists() else ""
    checker.true(f"{label}: bench log ends its run with TEST PASSED",
                 "TEST PASSED" in text and "TEST FAILED" not in text,
                 "no log" if not text else "")


def signed16(value):
    return value - (1 << 16) if value & 0x8000 else value


def check_first_look(records, directory, stem, chan, offset, frames, checker):
    """The first EvDetect or EvRecentre of a channel names the carrier's bin
    (x_c, 3.3.9 and 3.3.12 of the acquisition section) at the middle of the
    look that raised it."""
    label = f"top chan {chan}"
    found = None
    for r in records:
        head = header(r["words"][0])
        if (head["rtype"] == REC_EVENT and head["chan"] == chan and head["info"] >> 8 == SRC_ACQ
                and head["info"] & 0xF in (EV_DETECT, EV_RECENTRE)):
            found = r
            break
    if not checker.true(f"{label}: detection or recentre event of the first looks",
                        found is not None):
        return
    params = load_plant(directory, stem)
    truth = load_truth(directory, stem)
    words = found["words"]
    code = header(words[0])["info"] & 0xF
    stamp = words[2] | (words[3] << 32)
    seen = signed16(words[4] & 0xFFFF)

    # the result leaves up to ACQ_RESULT cycles after the look, so the middle
    # is taken half that time earlier and the carrier's drift over it is
    # within the bound at 10 kHz/s
    middle = stamp + offset - CHAN_DELAY - ACQ_RESULT // 2 - frames * ACQ_FRAME // 2
    expected = float(tones.baseband_frequency(truth, params, middle)) / ACQ_BIN_HZ
    name = "detection" if code == EV_DETECT else "recentre"
    print(f"    {label}: first {name} {(stamp + offset) / FS * 1e3:.1f} ms into the run, "
          f"x_c {seen} bins, carrier at {expected:.1f} bins")
    checker.below(f"{label}: first {name}, x_c against the true carrier, bins",
                  abs(seen - expected), LOOK_BINS)


def top(directory, checker, lock_within=None, track=True, first_look=None,
        settle_constants=5.0):
    records, leftover = read_word_file(Path(directory, "axis.txt"))
    counters = read_values(Path(directory, "top_counters.txt"))
    outside = read_values(Path(directory, "top_outside.txt"))
    channels = outside.get("channels", 1)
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
    step = outside["epoch_step"] / 65536.0
    checker.true("top: measurement records present", len(meas) > 1, f"{len(meas)}")
    checker.equal("top: records of a disabled channel",
                  sum(1 for f in meas if f["chan"] >= channels), 0)
    for chan in range(channels):
        times = np.array([f["epoch_time"] for f in meas if f["chan"] == chan], dtype=np.int64)
        checker.true(f"top chan {chan}: measurement records present", len(times) > 1,
                     f"{len(times)}")
        if len(times) > 1:
            checker.below(f"top chan {chan}: epoch time spacing error, cycles",
                          float(np.max(np.abs(np.diff(times) - step))), 16.0)
            checker.equal(f"top chan {chan}: epoch times off a frame boundary",
                          int(np.sum(times % 16)), 0)
    checker.equal("top: records without the free-run flag (PPS off)",
                  sum(1 for f in meas if not f["flags"] & FLAG_FREE_RUN), 0)

    # AGC word in the record against the DAC word the bench saw at the epoch
    offset = plant_offset(counters)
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

    if track:
        for chan in range(channels):
            check_fields(records, directory, stem_of(chan), chan, offset, checker,
                         f"top chan {chan}", True, step / FS,
                         settle_constants=settle_constants)
    else:
        print("    top: the run ends before a lock is possible, so the records in TRACK are "
              "not checked")
    if first_look is not None:
        for chan in range(channels):
            check_first_look(records, directory, stem_of(chan), chan, offset, first_look,
                             checker)

    check_dds(directory, [f for f in meas if f["chan"] == 0], offset, checker)

    if lock_within is not None:
        start = outside.get("start_cycle", 0)
        for chan in range(channels):
            found = sustained_lock([f for f in meas if f["chan"] == chan])
            seconds = None if found is None else (found + offset - start) / FS
            text = "no lock" if seconds is None else f"{seconds * 1e3:.1f} ms"
            checker.true(f"top chan {chan}: phase lock held from within "
                         f"{lock_within * 1e3:.0f} ms of the start",
                         seconds is not None and seconds <= lock_within, text)
    return records, meas, offset


# =============================================================================
# Group delay
# =============================================================================


def group_delay(directory, checker, least_records=DELAY_RECORDS, settle_constants=5.0):
    """Delay from the ADC port to the reported tone 0 phase of every channel,
    against the stated 52 cycles. One point per channel goes to delay.json."""
    bench_passed(directory, checker, "delay")
    records, meas, offset = top(directory, checker, settle_constants=settle_constants)
    outside = read_values(Path(directory, "top_outside.txt"))
    step = outside["epoch_step"] / 65536.0
    enabled = {c["chan"]: c["cycle"] for c in read_commits(directory)
               if c["what"] == "ranging tone enabled"}
    points = []
    for chan in range(outside.get("channels", 1)):
        params = load_plant(directory, stem_of(chan))
        truth = load_truth(directory, stem_of(chan))
        tone = params["tone"][0]
        checker.true(f"delay chan {chan}: tone commit logged", chan in enabled)
        if chan not in enabled:
            continue

        # records of the epochs that open once the tone commit is applied
        applied = enabled[chan] - offset + COMMIT_APPLY_CYCLES
        present = [f for f in meas if f["chan"] == chan and f["state"] == SUP_TRACK
                   and f["phase_lock"] and f["tone_present"] & 1
                   and f["epoch_time"] - step > applied]
        checker.above(f"delay chan {chan}: locked records with the tone", len(present),
                      least_records)
        if len(present) < max(least_records, 2):
            continue
        index = np.array([f["epoch_time"] for f in present], dtype=float) + offset - CHAN_DELAY
        seen = np.array([f["tone_phase"][0] for f in present], dtype=float) / 2.0 ** 32
        error = tones.wrap(seen - tones.tone_phase(truth, 0, index))
        rate = tone["freq"] + tone["aid"] * tones.interpolate(truth, "doppler", index)
        delay_ns = -error / rate * 1e9
        mean = float(np.mean(delay_ns))
        spread = float(np.std(delay_ns, ddof=1) / np.sqrt(len(delay_ns)))
        point = {"dir": str(directory), "chan": chan,
                 "if_mhz": params["nominal"] / 1e6,
                 "doppler_khz": float(np.mean(tones.interpolate(truth, "doppler", index))) / 1e3,
                 "level_db": outside.get("level_db_x100", 0) / 100.0,
                 "agc_word": float(np.mean([f["agc_word"] for f in present])),
                 "records": len(present), "delay_error_ns": mean, "standard_error_ns": spread,
                 "delay_ns": CHAN_DELAY / FS * 1e9 + mean}
        points.append(point)
        print(f"    chan {chan}: IF {point['if_mhz']:.3f} MHz, Doppler "
              f"{point['doppler_khz']:+.1f} kHz, AGC word {point['agc_word']:.0f}, "
              f"delay {point['delay_ns']:.3f} ns, error {mean:+.3f} ns "
              f"+- {spread:.3f} over {len(present)} epochs")
        checker.below(f"delay chan {chan}: delay error against 52 cycles, ns", abs(mean),
                      DELAY_BOUND_NS)
    Path(directory, "delay.json").write_text(json.dumps(points, indent=1))


def delay_summary(directories, expected_points, checker):
    """Spread of the group delay over every point of a sweep."""
    points = []
    for directory in directories:
        bench_passed(directory, checker, f"delay sweep {Path(directory).name}")
        check_log = Path(directory, "check.log")
        verdict = check_log.read_text().strip().splitlines()[-1] if check_log.exists() else ""
        checker.true(f"delay sweep {Path(directory).name}: record checks",
                     verdict.endswith(" 0 failed"), verdict or "no check log")
        path = Path(directory, "delay.json")
        checker.true(f"delay sweep {Path(directory).name}: points written", path.exists())
        if path.exists():
            points += json.loads(path.read_text())
    checker.equal("delay sweep: points measured", len(points), expected_points)
    if not points:
        return
    print("    IF MHz   Doppler kHz  level dB  AGC word  delay ns    error ns  +- ns")
    for p in points:
        print(f"    {p['if_mhz']:7.3f}  {p['doppler_khz']:+10.1f}  {p['level_db']:+8.1f}  "
              f"{p['agc_word']:8.0f}  {p['delay_ns']:9.3f}  {p['delay_error_ns']:+9.3f}  "
              f"{p['standard_error_ns']:5.3f}")
    errors = np.array([p["delay_error_ns"] for p in points])
    words = np.array([p["agc_word"] for p in points])
    print(f"    AGC words {words.min():.0f} to {words.max():.0f}, delay error "
          f"{errors.min():+.3f} to {errors.max():+.3f} ns")
    checker.below("delay sweep: largest error against 52 cycles, ns",
                  float(np.max(np.abs(errors))), DELAY_BOUND_NS)
    checker.below("delay sweep: half the spread of the delay, ns",
                  float((errors.max() - errors.min()) / 2), DELAY_BOUND_NS)


# =============================================================================
# Four channels and live commits
# =============================================================================


def read_commits(directory):
    commits = []
    for line in Path(directory, "commits.txt").read_text().splitlines():
        chan, cycle, what = line.split(maxsplit=2)
        commits.append({"chan": int(chan), "cycle": int(cycle), "what": what})
    return commits


def four_channels(directory, checker, lock_within):
    """Every channel locked on its own carrier within the limit, and no lock
    loss, slip, false lock or state change after that, commits included."""
    bench_passed(directory, checker, "four")
    records, meas, offset = top(directory, checker, lock_within)
    outside = read_values(Path(directory, "top_outside.txt"))
    channels = outside.get("channels", 1)
    commits = read_commits(directory)
    checker.above("four: commits made while all channels tracked", len(commits), 4)

    # every channel holds lock from its own lock time, the latest one bounds
    locked_from = []
    for chan in range(channels):
        found = sustained_lock([f for f in meas if f["chan"] == chan])
        locked_from.append(found if found is not None else float("inf"))
    all_locked = max(locked_from)
    if commits:
        first_commit = min(c["cycle"] for c in commits) - offset
        checker.true("four: all channels locked before the first commit",
                     all_locked < first_commit,
                     f"locked at ADC index {all_locked}, first commit at {first_commit}")

    # events after every channel locked
    bad = []
    for r in records:
        head = header(r["words"][0])
        if head["rtype"] != REC_EVENT:
            continue
        code = head["info"] & 0xF
        stamp = r["words"][2] | (r["words"][3] << 32)
        if stamp > all_locked and code in (EV_STATE, EV_FALSE_LOCK, EV_SLIP, EV_LOCK_LOSS):
            bad.append(f"chan {head['chan']} code {code} arg {r['words'][4]:04x} at {stamp}")
    checker.equal("four: state, slip, false-lock and lock-loss events after lock", len(bad), 0)
    for text in bad[:8]:
        print(f"    {text}")

    # each commit took effect
    narrowed = [c for c in commits if "to 30 Hz" in c["what"]]
    for c in narrowed:
        after = [f for f in meas if f["chan"] == c["chan"] and f["epoch_time"] + offset > c["cycle"]]
        checker.true(f"four chan {c['chan']}: 30 Hz loop applied after the commit",
                     any(f["bw"] == 1 for f in after))
    toned = [c for c in commits if "second tone" in c["what"]]
    for c in toned:
        after = [f for f in meas if f["chan"] == c["chan"]
                 and f["epoch_time"] + offset > c["cycle"] + 0.02 * FS]
        checker.true(f"four chan {c['chan']}: tone 1 present after the commit",
                     len(after) > 0 and all(f["tone_present"] & 2 for f in after),
                     f"{sum(1 for f in after if f['tone_present'] & 2)} of {len(after)}")


# =============================================================================
# Command line
# =============================================================================


def main(argv=None):
    parser = argparse.ArgumentParser(prog="tgmodel.records")
    sub = parser.add_subparsers(dest="command", required=True)
    run = sub.add_parser("backend", help="check the back-end bench's measurement records")
    run.add_argument("--dir", required=True)
    run.add_argument("--chans", type=int, default=4, choices=range(1, 5),
                     help="enabled channels, the first ones")
    run = sub.add_parser("top", help="check the top-level bench's record stream")
    run.add_argument("--dir", required=True)
    run.add_argument("--lock-within", type=float, default=None, help="seconds")
    run.add_argument("--no-track", action="store_true",
                     help="the run ends before a lock, so records in TRACK are not required")
    run.add_argument("--first-look", type=int, default=None, metavar="FRAMES",
                     help="check the first detection or recentre of looks of FRAMES frames")
    run = sub.add_parser("delay", help="group delay of one top-level run")
    run.add_argument("--dir", required=True)
    run.add_argument("--records", type=int, default=DELAY_RECORDS,
                     help="least locked records with the tone")
    run.add_argument("--settle", type=float, default=5.0,
                     help="loop time constants from the first lock to the settled records")
    run = sub.add_parser("delay-summary", help="group delay over the runs of a sweep")
    run.add_argument("--points", type=int, required=True)
    run.add_argument("dirs", nargs="+")
    run = sub.add_parser("four", help="four channels with live commits")
    run.add_argument("--dir", required=True)
    run.add_argument("--lock-within", type=float, default=2.0, help="seconds")
    opts = parser.parse_args(argv)
    checker = Checker("records")
    if opts.command == "top":
        top(opts.dir, checker, opts.lock_within, not opts.no_track, opts.first_look)
    elif opts.command == "delay":
        group_delay(opts.dir, checker, opts.records, opts.settle)
    elif opts.command == "delay-summary":
        delay_summary(opts.dirs, opts.points, checker)
    elif opts.command == "four":
        four_channels(opts.dir, checker, opts.lock_within)
    else:
        backend(opts.dir, checker, opts.chans)
    return checker.finish()


if __name__ == "__main__":
    sys.exit(main())
