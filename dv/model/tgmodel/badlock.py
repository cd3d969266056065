# -----------------------------------------------------------------------------
# badlock.py : trials of bad lock, forced false locks, fades and slips
# -----------------------------------------------------------------------------

import argparse
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from functools import lru_cache
from pathlib import Path

import numpy as np

from tgmodel import sbfit, sbtest, usecases
from tgmodel.dsp import FS, R_CH, Checker
from tgmodel.loops import NUM_CHAN, SUP_TRACK, load_bench, load_track, lock_time, run_one, window
from tgmodel.plant import load_plant

CASES = ("uc2", "falselock", "fade", "slip")


def summary(opts, outcomes, misses, channels):
    """Totals of every trial, one line each, then every miss."""
    total = len(outcomes) if outcomes else channels
    if opts.case == "uc2":
        false = [o for o in outcomes if o["false"]]
        flagged = [o for o in false if o["flags"]]
        locked = sum(o["locked_end"] for o in outcomes)
        for kind, count in (("one tone", 1), ("two tones", 2)):
            part = [o for o in outcomes if o["tones"] == count]
            print(f"{opts.target}: {kind}: sideband false lock in "
                  f"{sum(o['false'] for o in part)} of {len(part)} trials")
        print(f"{opts.target}: sideband false lock in {len(false)} of {total} trials "
              f"(target under 1 % of 200), {len(flagged)} of them flagged; carrier lock at "
              f"the end in {locked} of {total}")
    elif opts.case == "falselock":
        cleared = sum(o["flagged"] and o["cleared"] for o in outcomes)
        coded = sum(o["first_code"] == o["code"] for o in outcomes)
        placed = sum(o["on_line"] for o in outcomes)
        undecided = sum(not o["decided"] for o in outcomes)
        alarms = sum(o["carrier_flags"] for o in outcomes)
        print(f"{opts.target}: forced false lock flagged and cleared to the carrier within "
              f"1 s in {cleared} of {total} (target at least 98 %), undecided when the run "
              f"ended in {undecided}; first flag with the forced line's code in {coded} of "
              f"{total}; NCO on the forced line after the force in {placed} of {total}; "
              f"{alarms} flags with the NCO on the carrier")
    elif opts.case == "fade":
        print(f"{opts.target}: lock regained from memory within 100 ms in "
              f"{total - len(misses)} of {total} trials (target at least 95 of 100)")
    else:
        print(f"{opts.target}: exactly one slip counted in the jump's direction in "
              f"{total - len(misses)} of {total} trials")
    for miss in misses:
        print(f"{opts.target}: miss {miss}")


def trials(opts):
    evaluator = usecases.EVALUATORS[opts.case]
    extra = opts.plusargs.split() if opts.plusargs else []
    runs = max(1, (opts.n + NUM_CHAN - 1) // NUM_CHAN)
    seeds = [opts.first_seed + k for k in range(runs)]
    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        results = list(pool.map(lambda s: run_one(opts.bench, opts.case, s, opts.out, extra),
                                seeds))
    checker = Checker(opts.target)
    misses = []
    outcomes = []
    for directory, ok in results:
        if not checker.true(f"simulation {directory.name}", ok):
            misses.append(f"{directory.name}: simulation failed")
            continue
        misses += evaluator(directory, checker)
        if opts.case == "uc2":
            outcomes += usecases.uc2_outcomes(directory)
        elif opts.case == "falselock":
            outcomes += usecases.falselock_outcomes(directory)
    summary(opts, outcomes, misses, runs * NUM_CHAN)
    return checker.finish()


# =============================================================================
# Sideband test as built, measured as the reference model measures it
# =============================================================================

TEST_S = sbfit.TEST_LEN / R_CH
TESTS_IN_LIMIT = 2       # tests that fit in 1 s with the step and pull-in (tg_sup 3.5.6.3)
CLEAR_LIMIT_S = 1.0
POWER_SCALE = 2.0 ** 44  # position power word of a line of unit power
FLOOR_HZ = (750e3, -750e3, 850e3, -850e3)
SUP_PULL_IN = 2
STATE_NAMES = {SUP_TRACK: "TRACK", SUP_PULL_IN: "PULL_IN"}


def built_tones(tones):
    return sbfit.tone_set((1 << len(tones)) - 1, [f for f, _ in tones], [m for _, m in tones])


def position_hz(tones):
    """Offset of every position from the NCO in pow_i order, None where unused."""
    freqs = [f for f, _ in tones]
    lines = sbfit.position_lines(built_tones(tones))
    return ([None if line is None else sum(n * freqs[k] for k, n in line.items())
             for line in lines] + list(FLOOR_HZ))


def line_cn0(tones, line, cn0_db):
    return cn0_db + 20 * np.log10(max(abs(sbtest.amplitude(tones, line)), 1e-12))


@lru_cache(maxsize=None)
def model_moves(tones, lock, cn0_db, trials):
    """Share of model tests with the NCO on lock that end on each line, the
    lock itself when no false lock is found, and the share of each code."""
    built = built_tones(tones)
    kept, hyps = sbfit.layout(built)
    steps = {code: n for code, n in hyps}
    where = position_hz(tones)
    used = kept + list(range(sbfit.NUM_LINE, sbfit.NUM_POS))
    freqs = np.array([where[p] for p in used], dtype=float)
    rng = np.random.default_rng(sbtest.seed_of("falselock", tones, cn0_db, lock))
    power = sbtest.measure_coherent(rng, sbtest.Plant(tones, lock), freqs, TEST_S, cn0_db,
                                    trials)
    lands, codes = {}, {}
    count = len(power)
    for row in power:
        words = [0] * sbfit.NUM_POS
        for p, value in zip(used, row):
            words[p] = min((1 << sbfit.POW_W) - 1, int(value * POWER_SCALE))
        verdict = sbfit.fit(built, words)
        code = verdict["code"] if verdict["false"] else None
        land = lock
        if code is not None:
            n = steps[code]
            land = tuple(lock[k] - n.get(k, 0) for k in range(len(lock)))
        lands[land] = lands.get(land, 0) + 1
        codes[code] = codes.get(code, 0) + 1
    return ({k: v / count for k, v in lands.items()}, {k: v / count for k, v in codes.items()})


def model_expectation(tones, lock, cn0_db, trials=400):
    """Model shares for one lock: flagged by its first test, first code, and
    on the carrier after the tests that fit in the 1 s limit. A landing on a
    line below the weakest line a loop holds counts as not cleared."""
    lands, codes = model_moves(tones, lock, cn0_db, trials)
    zero = (0,) * len(tones)
    state = {lock: 1.0}
    for _ in range(TESTS_IN_LIMIT):
        step = {}
        for line, share in state.items():
            if line is None or not sbtest.lockable(tones, line, cn0_db):
                step[None] = step.get(None, 0) + share
                continue
            for target, p in model_moves(tones, line, cn0_db, trials)[0].items():
                step[target] = step.get(target, 0) + share * p
        state = step
    flagged = 1 - codes.get(None, 0)
    first = max((c for c in codes if c is not None), key=lambda c: codes[c], default=None)
    return {"flagged": flagged, "code": first, "cleared": state.get(zero, 0.0)}


# =============================================================================
# Case lists
# =============================================================================

def one_tone(index, hertz=100e3):
    return ((hertz, index),)


PAIR = ((100e3, 1.8), (30e3, 1.8))
KIND_NAMES = {1: "first sideband", 2: "2f line", 3: "cross product"}


def kind_of(line):
    used = [n for n in line if n]
    return 3 if len(used) == 2 else 2 if abs(used[0]) == 2 else 1


def force(tones, line, cn0_db, state):
    return {"tones": tones, "line": line, "cn0": cn0_db, "state": state}


def force_list():
    """Every force of the requirement: each first sideband of one tone of 0.8,
    1.0 and 1.4 rad, each +-2f_k line of those tones and of the two tones of
    1.8 rad rms, and each cross-product of the two tones, at 45 and 60 dB-Hz,
    in TRACK and in PULL_IN."""
    forces = []
    for state in (SUP_TRACK, SUP_PULL_IN):
        for cn0 in (45.0, 60.0):
            for index in (0.8, 1.0, 1.4):
                for line in ((1,), (-1,), (2,), (-2,)):
                    forces.append(force(one_tone(index), line, cn0, state))
            for line in ((2, 0), (-2, 0), (0, 2), (0, -2), (1, 1), (1, -1), (-1, 1), (-1, -1)):
                forces.append(force(PAIR, line, cn0, state))
    return forces


def forces_run():
    """Forces that the bench runs, and those on lines too weak to hold a lock."""
    run, weak = [], []
    for f in force_list():
        (run if line_cn0(f["tones"], f["line"], f["cn0"]) >= sbtest.LOCK_CN0_DB
         else weak).append(f)
    return run, weak


# backend_falselock_set_long: a first sideband, a 2f line and a cross-product in
# TRACK, and a first sideband in PULL_IN
SET_LONG = [force(one_tone(1.4), (1,), 45.0, SUP_TRACK),
            force(one_tone(1.4), (-2,), 60.0, SUP_TRACK),
            force(PAIR, (1, -1), 60.0, SUP_TRACK),
            force(one_tone(1.0), (-1,), 45.0, SUP_PULL_IN)]

CARRIER_SETS = [one_tone(0.8), one_tone(1.0), one_tone(1.2), one_tone(1.4), PAIR,
                ((100e3, 1.0), (50e3, 1.0)), ((100e3, 1.8), (50e3, 1.8)),
                one_tone(1.0, 200e3)]


def carrier_list():
    """Every carrier-lock set at 45 and 60 dB-Hz. The first runs hold the sets
    with tones in a ratio of 2 and the two tones at 45 dB-Hz, whose carrier is
    at 26.3 dB-Hz."""
    entries = [force(tones, (0,) * len(tones), cn0, 0)
               for cn0 in (45.0, 60.0) for tones in CARRIER_SETS]
    first = [6 + 8, 4, 5, 7 + 8]
    return [entries[k] for k in first] + [e for k, e in enumerate(entries) if k not in first]


CARRIER_LONG = [force(one_tone(1.2), (0,), 45.0, 0), force(PAIR, (0, 0), 60.0, 0),
                force(((100e3, 1.0), (50e3, 1.0)), (0, 0), 60.0, 0),
                force(one_tone(1.0, 200e3), (0,), 45.0, 0)]
FORM_TESTS = 2
CARRIER_TESTS_LONG = 10

# =============================================================================
# make test forms and their long forms, one force or lock per run
# =============================================================================

# A channel alone is tested from its TRACK entry on, one test after the
# other, so each test ends at most one window, read-out and fit after the
# last (tg_sup 3.5.6.3).
ALONE_TEST_S = 0.0262

# With K = 0 and the channel alone, TRACK is entered 65 to 75 ms after reset.
# A force in TRACK is made as the channel enters TRACK, so that its first test,
# which starts there, sees the forced line alone. A force in PULL_IN is made
# 4 ms after the PULL_IN entry. Either is flagged by a test that ends at most
# two tests after the force, and 150 ms is allowed for the step and the
# pull-in (tg_sup 3.5.6.3), so a force still undecided at 320 ms fails there.
# Every run of a form uses seed 1, so an entry gives the same run in every
# form that holds it.
FORM_FORCE_MS = 320.0
FORM_CARRIER_MS = 250.0
FORM_STOP_MS = 10.0      # TRACK on the carrier after the flag, then the end
FORM_HOLD_S = 0.01       # phase lock to the end that counts as a carrier lock
LOCK_BLOCK_S = 0.01
LOG_STEP_S = 64 / R_CH   # one tracking-log sample


def form(kind, entries, one_flag=False):
    return {"kind": kind, "entries": entries, "one_flag": one_flag}


def late(entry, after_ms):
    """A force in TRACK made after_ms after the TRACK entry, within the first
    test."""
    return dict(entry, after_ms=after_ms)


FALSELOCK_LONG = [force(one_tone(1.4), (-1,), 45.0, SUP_TRACK),
                  force(one_tone(1.4), (2,), 60.0, SUP_TRACK),
                  force(PAIR, (1, 1), 60.0, SUP_TRACK),
                  force(PAIR, (0, -2), 60.0, SUP_TRACK)]
SET_SHORT = force(one_tone(1.0), (-1,), 60.0, SUP_PULL_IN)
CARRIER_FORM = force(((100e3, 1.0), (50e3, 1.0)), (0, 0), 60.0, 0)

FORMS = {
    "backend_falselock": form("force", [FALSELOCK_LONG[1]], one_flag=True),
    "backend_falselock_long": form("force", FALSELOCK_LONG, one_flag=True),
    "backend_falselock_set": form("force", [SET_SHORT]),
    "backend_falselock_set_long": form("force", SET_LONG + [SET_SHORT, late(SET_LONG[1], 10.0)]),
    "backend_carrier_lock": form("carrier", [CARRIER_FORM]),
    "backend_carrier_lock_long": form("carrier", CARRIER_LONG),
}


def tone_text(tones):
    if len(tones) == 2 and tones[0][1] == tones[1][1]:
        return (f"{tones[0][0] / 1e3:g} and {tones[1][0] / 1e3:g} kHz at "
                f"{tones[0][1]:g} rad each")
    return " + ".join(f"{f / 1e3:g} kHz at {m:g} rad" for f, m in tones)


def line_text(line):
    return sbtest.combo_name(line) if any(line) else "carrier"


def plusargs(entries):
    words = []
    for c, e in enumerate(entries):
        words += [f"+fl_tones{c}={len(e['tones'])}", f"+fl_index{c}={e['tones'][0][1]:g}",
                  f"+fl_fa{c}={e['tones'][0][0]:g}", f"+fl_cn0{c}={e['cn0']:g}",
                  f"+fl_state{c}={e['state']}", f"+fl_na{c}={e['line'][0]}"]
        if len(e["tones"]) > 1:
            words += [f"+fl_fb{c}={e['tones'][1][0]:g}", f"+fl_nb{c}={e['line'][1]}"]
    return words


def run_args(entry, case_words):
    """Bench plusargs of one entry run alone on channel 0."""
    return plusargs([entry]) + ["+chans=1"] + case_words


# =============================================================================
# Evaluation of one run
# =============================================================================

def planned_match(directory, entries, checker):
    """The run's channels carry the planned tone sets and states, and no other
    channel is enabled."""
    notes = usecases.load_case(directory)
    seen = {int(e[0]): (int(e[1]), float(e[2]), int(e[3])) for e in notes.get("fl_chan", [])}
    enabled = [int(e[0]) for e in notes.get("fl_chans", [])]
    good = checker.equal("enabled channels", enabled, [len(entries)])
    for c, e in enumerate(entries):
        plan = (len(e["tones"]), e["tones"][0][1], e["state"])
        got = seen.get(c)
        good &= checker.true(f"chan {c} set up as planned", got is not None and got[0] == plan[0]
                             and abs(got[1] - plan[1]) < 1e-9 and got[2] == plan[2],
                             f"{got} against {plan}")
    return good


def carrier_return(directory, chan, start, hold_s):
    """First time after start from which the plant's carrier phase stays locked
    to the end of the run for at least hold_s, and the line of the last TRACK
    period, as the falselock case takes them."""
    params = load_plant(directory, f"ch{chan}")
    lines = usecases.line_offsets(params)
    track = load_track(directory, chan)
    after = window(track, start)
    # blocks placed to end with the run, so that the last one is whole
    end = float(track["n"][-1]) / FS
    aligned = start + (end - start) % LOCK_BLOCK_S - 2 * LOG_STEP_S
    found = lock_time(window(track, aligned), block_s=LOCK_BLOCK_S, hold_s=hold_s)
    periods = usecases.track_periods(after)
    last = None
    if periods:
        tail = window(after, max(periods[-1][0], periods[-1][1] - 10e-3), periods[-1][1])
        if len(tail["n"]):
            last = usecases.classify(float(np.median(tail["loop_hz"] - tail["true_hz"])), lines)
    return found, last


def evaluate_forces(directory, entries, checker, target, trials=400, hold_s=0.04,
                    one_flag=False):
    """Every force flagged and back on the carrier within 1 s, with the
    model's expectation printed beside it. The carrier lock must hold for
    hold_s to the end of the run. With one_flag, a force whose first flag
    names the forced line must raise no further flag. Returns one row per
    force."""
    planned_match(directory, entries, checker)
    outcomes = {o["chan"]: o for o in usecases.falselock_outcomes(directory)}
    starts = {int(e[0]): float(e[1]) for e in usecases.load_case(directory).get("force", [])}
    info = load_bench(directory)
    rows = []
    for c, e in enumerate(entries):
        model = model_expectation(e["tones"], e["line"], e["cn0"], trials)
        label = (f"{KIND_NAMES[kind_of(e['line'])]} {line_text(e['line'])}, "
                 f"{tone_text(e['tones'])}, {e['cn0']:g} dB-Hz, {STATE_NAMES[e['state']]}")
        if e.get("after_ms"):
            label += f" {e['after_ms']:g} ms after its entry"
        name = f"seed {int(info['seed'])} chan {c}, {label}"
        print(f"{target}: {name}: model flags the first test in {100 * model['flagged']:.1f} %, "
              f"most often with code {model['code']}, carrier after {TESTS_IN_LIMIT} tests in "
              f"{100 * model['cleared']:.1f} %")
        o = outcomes.get(c)
        if not checker.true(f"{name}: forced", o is not None and c in starts,
                            "" if o is not None else "the channel never reached its state"):
            rows.append({"label": label, "seed": int(info["seed"]), "chan": c, "flagged": False,
                         "clear_s": None, "ok": False})
            continue
        start = starts[c]
        found, last = carrier_return(directory, c, start, hold_s)
        cleared = (o["flagged"] and found is not None and found - start <= CLEAR_LIMIT_S
                   and last == 0)
        end_s = load_bench(directory)["run_cycles"] / FS
        decided = cleared or end_s - start >= CLEAR_LIMIT_S
        where = "carrier" if last == 0 else f"line {last}"
        detail = (f"phase lock held to the end from {(found - start) * 1e3:.0f} ms after the "
                  f"force, last TRACK period on the {where}" if found is not None
                  else f"no phase lock held for {hold_s * 1e3:g} ms to the end")
        print(f"{target}: {name}: path: {o['text']}")
        print(f"{target}: {name}: {detail}")
        good = checker.true(f"{name}: NCO on the forced line after the force", o["on_line"],
                            f"{o['seen']:.0f} Hz against {o['offset']:.0f} Hz")
        good &= checker.equal(f"{name}: code of the forced line", o["code"],
                              force_code(e["line"]))
        good &= checker.true(f"{name}: false lock flagged", o["flagged"], o["text"])
        good &= checker.true(f"{name}: decided within the run", decided, detail)
        good &= checker.true(f"{name}: carrier lock held within 1 s of the force", cleared,
                             detail)
        good &= checker.equal(f"{name}: false-lock flags before the force", o["early_flags"], 0)
        good &= checker.equal(f"{name}: false-lock flags with the NCO on the carrier",
                              o["carrier_flags"], 0)
        if one_flag and o["first_code"] == o["code"]:
            good &= checker.equal(f"{name}: false-lock flags after the force", o["flags"], 1)
        if o["counters"] is not None:
            good &= checker.above(f"{name}: false-lock counter", o["counters"][1], 1)
        clear_s = found - start if cleared else None
        rows.append({"label": label, "seed": int(info["seed"]), "chan": c,
                     "flagged": o["flagged"], "clear_s": clear_s, "ok": good})
    return rows


def force_code(line):
    """Hypothesis code of a forced line of one or two tones (tg_sup 3.5.6.1)."""
    used = [(k, n) for k, n in enumerate(line) if n]
    if len(used) == 2:
        return 16 + (0 if used[0][1] > 0 else 2) + (0 if used[1][1] > 0 else 1)
    k, n = used[0]
    if abs(n) == 2:
        return 56 + 2 * k + (0 if n > 0 else 1)
    return 1 + 2 * k + (0 if n > 0 else 1)


def carrier_hold(track, lines):
    """Longest stay in TRACK with the NCO on the carrier, s."""
    t = track["n"] / FS
    on = (track["state"] == SUP_TRACK) & \
        (np.abs(track["loop_hz"] - track["true_hz"]) <= usecases.LINE_TOLERANCE_HZ)
    best, start = 0.0, None
    for k in range(len(t)):
        if on[k] and start is None:
            start = t[k]
        if start is not None and (not on[k] or k == len(t) - 1):
            best = max(best, t[k] - start)
            start = None
    return best


def tests_in(hold_s):
    """Finished sideband tests that a stay of hold_s in TRACK is sure to hold,
    with the channel alone."""
    return int(hold_s // ALONE_TEST_S)


def evaluate_carriers(directory, entries, tests, checker, target, trials=2000):
    """No false-lock verdict on a carrier lock over the stated number of tests."""
    planned_match(directory, entries, checker)
    events = usecases.load_events(directory)
    info = load_bench(directory)
    rows = []
    for c, e in enumerate(entries):
        model = model_expectation(e["tones"], e["line"], e["cn0"], trials)
        p = model["flagged"]
        label = f"carrier, {tone_text(e['tones'])}, {e['cn0']:g} dB-Hz"
        name = f"seed {int(info['seed'])} chan {c}, {label}"
        print(f"{target}: {name}: model verdict on the carrier in {100 * p:.2f} % of "
              f"{trials} tests, no verdict in {tests} tests with probability "
              f"{(1 - p) ** tests:.3f}")
        params = load_plant(directory, f"ch{c}")
        track = load_track(directory, c)
        lines = usecases.line_offsets(params)
        hold = carrier_hold(track, lines)
        flags = usecases.events_of(events, c, usecases.SRC_SUP, usecases.EV_FALSE_LOCK)
        on_carrier = [int(f[4]) for f in flags
                      if usecases.classify(usecases.offset_before(track, f[0] / FS), lines) == 0]
        other = len(flags) - len(on_carrier)
        print(f"{target}: {name}: TRACK on the carrier for {hold * 1e3:.0f} ms at most "
              f"({tests_in(hold)} tests), {len(on_carrier)} flags on the carrier "
              f"{on_carrier}, {other} flags elsewhere")
        good = checker.above(f"{name}: sideband tests on the carrier", tests_in(hold), tests)
        good &= checker.equal(f"{name}: false-lock flags with the NCO on the carrier",
                              len(on_carrier), 0)
        rows.append({"label": label, "seed": int(info["seed"]), "chan": c,
                     "flagged": bool(on_carrier), "clear_s": None, "tests": tests_in(hold),
                     "ok": good})
    return rows


def print_rows(target, rows, carrier):
    for r in rows:
        if carrier:
            detail = f"tests {r['tests']}, verdict {'yes' if r['flagged'] else 'no'}"
        else:
            clear = f"{r['clear_s'] * 1e3:.0f} ms" if r["clear_s"] is not None else "not cleared"
            detail = f"flagged {'yes' if r['flagged'] else 'no'}, time to clear {clear}"
        print(f"{target}: row seed {r['seed']} chan {r['chan']}: {r['label']}: {detail}: "
              f"{'pass' if r['ok'] else 'FAIL'}")


# =============================================================================
# make test forms, first run by the test and the others from its check
# =============================================================================

def form_args(name, index):
    """Bench plusargs of one run of a form."""
    f = FORMS[name]
    entry = f["entries"][index]
    if f["kind"] == "carrier":
        case = ["+case=fl_carrier", f"+fl_tests={FORM_TESTS}",
                f"+run_ms={FORM_CARRIER_MS:g}"]
    else:
        case = ["+case=fl_force", f"+fl_track_after_ms={entry.get('after_ms', 0.0):g}",
                f"+run_ms={FORM_FORCE_MS:g}", f"+stop_ms={FORM_STOP_MS:g}"]
    return ["+seed=1", "+k_log2=0"] + run_args(entry, case)


def evaluate_form(name, directory, index, checker):
    f = FORMS[name]
    entries = f["entries"][index:index + 1]
    if f["kind"] == "carrier":
        return evaluate_carriers(directory, entries, FORM_TESTS, checker, name)
    return evaluate_forces(directory, entries, checker, name, hold_s=FORM_HOLD_S,
                           one_flag=f["one_flag"])


def form_check(opts):
    """Judges the test's own run of the first entry, then runs every further
    entry of the form alone, one after the other, and judges it."""
    f = FORMS[opts.form]
    checker = Checker(opts.form)
    rows = evaluate_form(opts.form, Path(opts.dir), 0, checker)
    for index in range(1, len(f["entries"])):
        directory = Path(opts.dir) / f"run{index + 1}"
        directory.mkdir(parents=True, exist_ok=True)
        cmd = [opts.bench, "+verilator+rand+reset+2", f"+test_dir={directory.resolve()}"] + \
            form_args(opts.form, index)
        with open(directory / "log", "w") as log:
            code = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT).returncode
        text = (directory / "log").read_text(errors="replace")
        ok = code == 0 and "TEST PASSED" in text and "%Error" not in text
        if not checker.true(f"simulation {directory.name}", ok, f"exit code {code}"):
            rows.append({"label": "simulation failed", "seed": 1, "chan": 0,
                         "flagged": False, "clear_s": None, "tests": 0, "ok": False})
            continue
        rows += evaluate_form(opts.form, directory, index, checker)
    print_rows(opts.form, rows, f["kind"] == "carrier")
    passed = sum(r["ok"] for r in rows)
    checker.equal(f"{opts.form}: runs that pass", passed, len(f["entries"]))
    return checker.finish()


# =============================================================================
# Whole sets, one force or lock per run, runs over the jobs
# =============================================================================

def set_trials(opts):
    carrier = opts.set == "carrier"
    if carrier:
        entries, weak = carrier_list(), []
        case = ["+case=fl_carrier", f"+fl_tests={opts.tests}"]
    else:
        entries, weak = forces_run()
        case = ["+case=fl_force"]
    runs = entries[:opts.runs] if opts.runs else entries
    user = opts.plusargs.split() if opts.plusargs else []
    jobs = [(opts.first_seed + k, entry) for k, entry in enumerate(runs)]
    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        results = list(pool.map(
            lambda job: run_one(opts.bench, case[0][len("+case="):], job[0], opts.out,
                                run_args(job[1], case[1:]) + user), jobs))
    checker = Checker(opts.target)
    rows = []
    for (seed, entry), (directory, ok) in zip(jobs, results):
        if not checker.true(f"simulation {directory.name}", ok):
            rows.append({"label": "simulation failed", "seed": seed, "chan": 0, "flagged": False,
                         "clear_s": None, "tests": 0, "ok": False})
            continue
        if carrier:
            rows += evaluate_carriers(directory, [entry], opts.tests, checker, opts.target)
        else:
            rows += evaluate_forces(directory, [entry], checker, opts.target)
    print_rows(opts.target, rows, carrier)
    for f in weak:
        print(f"{opts.target}: not run: {KIND_NAMES[kind_of(f['line'])]} "
              f"{line_text(f['line'])}, {tone_text(f['tones'])}, {f['cn0']:g} dB-Hz, "
              f"{STATE_NAMES[f['state']]}: line at "
              f"{line_cn0(f['tones'], f['line'], f['cn0']):.1f} dB-Hz, below the "
              f"{sbtest.LOCK_CN0_DB:g} dB-Hz a loop holds")
    passed = sum(r["ok"] for r in rows)
    left = len(entries) - len(runs)
    if carrier:
        print(f"{opts.target}: no verdict over {opts.tests} tests on {passed} of {len(rows)} "
              f"carrier locks (target all){f', {left} runs not started' if left else ''}")
    else:
        print(f"{opts.target}: flagged and back on the carrier within 1 s in {passed} of "
              f"{len(rows)} forces (target all), {len(weak)} forces on lines below "
              f"{sbtest.LOCK_CN0_DB:g} dB-Hz not run"
              f"{f', {left} runs not started' if left else ''}")
    checker.equal(f"{opts.target}: rows that pass", passed, len(rows))
    return checker.finish()


def print_plusargs(opts):
    print(" ".join(form_args(opts.form, 0)))
    return 0


# =============================================================================
# Lock metric after a force in TRACK (tg_cloop 3.4.3 and 3.4.8, tg_sup 3.5.5)
# =============================================================================

LOCK_UPDATE_S = 32 * 1024 / FS
LOCK_SHIFT = 6           # lock filter of the 100 Hz loop
POWER_SHIFT = 8          # xn in PLL
RELEASE = 0.375          # 3/4 of the reset threshold of 0.5
LOCK_COUNT = 16
COAST_PASS = 9 / 16      # power against the reference that ends COAST


def metric_fall(ratio, metric=0.95, updates=4000):
    """Lock filter lm and normalizer Pn after the NCO moves from the carrier
    onto a line of ratio times its power, noise left out. lm follows with
    shift 6 and Pn with shift 8, so lm / Pn dips below its final value
    before it settles. Returns the time to the COAST entry (lock_count
    updates below the release level), s, or None, the lowest metric, and the
    coast reference, the last Pn with the lock high, as a share of the
    carrier's power."""
    lm, pn, low, reference, lowest = metric, 1.0, 0, 1.0, metric
    for k in range(1, updates + 1):
        lm += (ratio * metric - lm) / 2 ** LOCK_SHIFT
        pn += (ratio - pn) / 2 ** POWER_SHIFT
        lowest = min(lowest, lm / pn)
        if lm / pn < RELEASE:
            low += 1
        else:
            low, reference = 0, pn
        if low == LOCK_COUNT:
            return k * LOCK_UPDATE_S, lowest, reference
    return None, lowest, reference


def print_coast(opts):
    """Time from a force in TRACK to the COAST entry for every line of the
    force set, against the end of the first test that sees the line alone."""
    seen = set()
    for f in force_list():
        key = (f["tones"], f["line"])
        if f["state"] != SUP_TRACK or key in seen:
            continue
        seen.add(key)
        zero = (0,) * len(f["tones"])
        ratio = (sbtest.amplitude(f["tones"], f["line"]) /
                 sbtest.amplitude(f["tones"], zero)) ** 2
        coast_s, lowest, reference = metric_fall(ratio, opts.metric)
        held = "holds TRACK" if coast_s is None else \
            f"COAST {coast_s * 1e3:5.1f} ms after the force"
        stays = "" if coast_s is None else \
            (", stays in COAST" if ratio < COAST_PASS * reference else ", returns to PULL_IN")
        print(f"{line_text(f['line']):9s} {tone_text(f['tones']):32s} line "
              f"{10 * np.log10(ratio):6.1f} dB from the carrier, metric down to {lowest:5.3f}: "
              f"{held}{stays}")
    print(f"The first test that sees a forced line alone ends at most "
          f"{2 * ALONE_TEST_S * 1e3:.1f} ms after the force with the channel alone, and "
          f"{5 * ALONE_TEST_S * 1e3:.0f} ms among four tracking channels.")
    return 0


def print_model(opts):
    """Model expectation of every force and carrier lock of the sets."""
    entries, weak = forces_run()
    seen = set()
    for e in entries + weak + carrier_list():
        key = (e["tones"], e["line"], e["cn0"])
        if key in seen:
            continue
        seen.add(key)
        m = model_expectation(e["tones"], e["line"], e["cn0"], opts.trials)
        print(f"{line_text(e['line']):9s} {tone_text(e['tones']):32s} {e['cn0']:4g} dB-Hz "
              f"line {line_cn0(e['tones'], e['line'], e['cn0']):5.1f} dB-Hz  flagged "
              f"{100 * m['flagged']:6.2f} %  code {m['code']}  carrier after "
              f"{TESTS_IN_LIMIT} tests {100 * m['cleared']:6.2f} %")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="tgmodel.badlock")
    sub = parser.add_subparsers(dest="command", required=True)
    run = sub.add_parser("trials", help="run and evaluate seeded back-end trials")
    run.add_argument("--case", required=True, choices=CASES)
    run.add_argument("--n", type=int, default=4)
    run.add_argument("--bench", required=True)
    run.add_argument("--out", required=True)
    run.add_argument("--jobs", type=int, default=2)
    run.add_argument("--first-seed", type=int, default=1000)
    run.add_argument("--plusargs", default="")
    run.add_argument("--target", default="trials")
    sets = sub.add_parser("sets", help="the whole forced or carrier-lock set, one row each")
    sets.add_argument("--set", required=True, choices=("force", "carrier"))
    sets.add_argument("--bench", required=True)
    sets.add_argument("--out", required=True)
    sets.add_argument("--jobs", type=int, default=2)
    sets.add_argument("--first-seed", type=int, default=1000)
    sets.add_argument("--runs", type=int, default=0, help="first entries only, 0 for all")
    sets.add_argument("--tests", type=int, default=CARRIER_TESTS_LONG)
    sets.add_argument("--plusargs", default="")
    sets.add_argument("--target", default="trials")
    args = sub.add_parser("plusargs", help="bench plusargs of the first run of a test form")
    args.add_argument("--form", required=True, choices=sorted(FORMS))
    check = sub.add_parser("check", help="judge a test form's run and run its further entries")
    check.add_argument("--form", required=True, choices=sorted(FORMS))
    check.add_argument("--dir", required=True)
    check.add_argument("--bench", required=True)
    model = sub.add_parser("model", help="model expectation of every case of the sets")
    model.add_argument("--trials", type=int, default=400)
    coast = sub.add_parser("coast", help="lock metric after a force in TRACK, every line")
    coast.add_argument("--metric", type=float, default=0.95, help="lock metric before the force")
    opts = parser.parse_args(argv)
    if opts.command == "sets":
        return set_trials(opts)
    if opts.command == "plusargs":
        return print_plusargs(opts)
    if opts.command == "check":
        return form_check(opts)
    if opts.command == "model":
        return print_model(opts)
    if opts.command == "coast":
        return print_coast(opts)
    return trials(opts)


if __name__ == "__main__":
    sys.exit(main())
