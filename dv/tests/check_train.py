#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import shlex
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.model import channel as channel_model  # noqa: E402
from dv.model import climb as climb_model  # noqa: E402
from dv.model import eye  # noqa: E402
from dv.model import frontend  # noqa: E402
from dv.model import grid  # noqa: E402

EDGE_TOLERANCE = 2          # threshold codes, eye heights and edges
OPTIMUM_SHARE = 0.9         # final minimum height against the grid optimum
CHANNELS_NEEDED = 11
WINDOW_BUDGET = 80
HANDSHAKE_BUDGET = 250
CLIMB_DIR = ROOT / "dv" / "tests" / "cases" / "climb"
REASONS = {0: "running", 1: "converged", 2: "window budget", 3: "handshake budget"}


def signed8(value):
    value &= 0xFF
    return value - 256 if value & 0x80 else value


# RUN LIST AND RESULT FILES

def list_runs(list_path):
    runs = []
    for line in Path(list_path).read_text().splitlines():
        words = shlex.split(line.split("#", 1)[0]) if not line.lstrip().startswith("#") else []
        if not words:
            continue
        known = words[0] == "xfail"
        if known:
            words = words[1:]
        name, seed, options = words[0], words[1], words[2:]
        plusargs = {}
        for option in options:
            if option.startswith("+") and "=" in option:
                key, value = option[1:].split("=", 1)
                plusargs[key] = value
        builds = [option for option in options if option.startswith("-G")]
        runs.append({"test": name, "seed": int(seed), "plusargs": plusargs, "known": known, "builds": builds})
    return runs


def read_results(prefix):
    path = ROOT / (prefix + ".txt")
    if not path.exists():
        return None
    values = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if words:
            values[words[0]] = words[1:]
    return values


def word(values, key):
    return int(values[key][0], 16)


class Report:
    def __init__(self, echo=True):
        self.failures = []
        self.lines = []
        self.output = []
        self.echo = echo

    def fail(self, run, what):
        self.failures.append(f"{run}: {what}")
        self.write(f"FAIL {run}: {what}")

    def note(self, text):
        self.lines.append(text)
        self.write(text)

    def write(self, text):
        self.output.append(text)
        if self.echo:
            print(text)

    def add(self, other):
        self.failures += other.failures
        self.lines += other.lines
        for text in other.output:
            self.write(text)


def read_record(path):
    """The fields of the model's record reader, parsed by NumPy.

    The model reads row by row in Python, which took most of the check's time on the long records."""
    numbers = np.loadtxt(path, dtype=np.int64, usecols=[0, 1] + list(range(5, 5 + frontend.LANES)), ndmin=2)
    words = np.loadtxt(path, dtype=str, usecols=(2, 3, 4), ndmin=2)
    count = len(numbers)
    packed = np.array([int(value, 16) for value in words[:, 0]], dtype=np.int64).reshape(count, 1)
    coefs = (packed >> (7 * np.arange(4, dtype=np.int64))) & 0x7F
    coefs = np.where(coefs >= 64, coefs - 128, coefs)

    # Hex words are MSB first: bytes reversed, bits unpacked LSB first give lane order.
    def lane_bits(column, width):
        digits = width // 4
        raw = bytes.fromhex("".join(np.char.zfill(words[:, column], digits)))
        packed_bits = np.frombuffer(raw, dtype=np.uint8).reshape(count, digits // 2)[:, ::-1]
        return np.unpackbits(packed_bits, axis=1, bitorder="little").astype(np.int64)

    dec_bits = lane_bits(1, 2 * frontend.LANES)
    return {
        "row": numbers[:, 0].copy(),
        "dac": numbers[:, 1].copy(),
        "coef": coefs,
        "dec": dec_bits[:, 0::2] + 2 * dec_bits[:, 1::2],
        "err": lane_bits(2, frontend.LANES),
        "samples": numbers[:, 2:].copy(),
    }


def load_channel(plusargs):
    path = plusargs.get("CHANNEL")
    if path is None:
        return channel_model.benign()
    return channel_model.read(ROOT / path)


# EYE MATCH

def check_alignment(record, start, period, window, settle):
    """Code changes on afe_dac_code must fall on dwell boundaries, and the counted rows of the first dwell of
    every edge (fixed codes 0 and -1) must carry that code."""
    rows, codes = record["row"], record["dac"]
    problems = []
    end = start + len(window.dwells) * period
    inside = (rows >= start) & (rows < end)
    changes = rows[1:][(codes[1:] != codes[:-1]) & inside[1:]]
    off_grid = [int(r) for r in changes if (r - start) % period != 0]
    if off_grid:
        shift = (off_grid[0] - start) % period
        problems.append(f"code changes off the dwell grid at rows {off_grid[:4]} (offset {shift} rows from S_i)")
    for index in range(0, 42, 7):
        code = 0 if (index // 7) % 2 == 0 else -1
        first = start + index * period + settle
        span = codes[(rows >= first) & (rows < first + period - settle - 8)]
        if len(span) == 0 or np.any(span != code):
            problems.append(f"dwell {index} counted rows do not all carry code {code}")
    return problems


def check_eye(run, values, plusargs, report, regenerate=False, done_key="done", mapper=map):
    n, scale, settle, mask = (int(values["eye_cfg"][0]), int(values["eye_cfg"][1]), int(values["eye_cfg"][2]),
                              int(values["eye_cfg"][3], 16))
    start = int(values["start_row"][0])
    if values.get(done_key, ["0"])[0] != "1":
        report.fail(run, "window did not finish")
        return
    coef = [int(v) for v in values["coef"]]
    if regenerate:
        path = plusargs.get("AFE_RECORD")
        if path is None or not (ROOT / path).exists():
            report.fail(run, f"record head {path} missing, the regeneration cannot be checked")
            return
        record = read_record(ROOT / path)
        problems = compare_head(record, load_channel(plusargs), coef, int(values["seed"][0]))
        window = regenerated_window(load_channel(plusargs), coef, int(values["seed"][0]), start, n, scale, settle,
                                    mask, mapper)
    else:
        path = plusargs.get("AFE_RECORD")
        if path is None or not (ROOT / path).exists():
            report.fail(run, f"symbol record {path} missing")
            return
        record = read_record(ROOT / path)
        try:
            window = eye.replay(record, start, n, settle=settle, scale=scale, mask=mask,
                                first_row=int(record["row"][0]))
        except ValueError as error:
            report.fail(run, str(error))
            return
        problems = check_alignment(record, start, eye.dwell_period(n, scale, settle), window, settle)
        if np.any(record["coef"] != np.array(coef)):
            problems.append(f"partner coefficients change inside the window, {coef} expected")
    for problem in problems:
        report.fail(run, problem)

    height = word(values, "eye_height")
    closed = word(values, "eye_closed")
    rtl_heights = [(height >> (8 * k)) & 0xFF for k in range(3)]
    rtl_minimum = (height >> 24) & 0xFF
    rtl_upper, rtl_lower = [], []
    for k in range(3):
        edge = word(values, f"eye_edge{k}")
        rtl_upper.append(signed8(edge))
        rtl_lower.append(signed8(edge >> 8))
    pairs = [(f"eye {k} upper", rtl_upper[k], window.upper[k]) for k in range(3)]
    pairs += [(f"eye {k} lower", rtl_lower[k], window.lower[k]) for k in range(3)]
    pairs += [(f"eye {k} height", rtl_heights[k], window.heights[k]) for k in range(3)]
    pairs += [("minimum", rtl_minimum, window.minimum)]
    worst = 0
    for what, seen, expected in pairs:
        worst = max(worst, abs(seen - expected))
        if abs(seen - expected) > EDGE_TOLERANCE:
            report.fail(run, f"{what} {seen}, model {expected}")
    same_edges = rtl_upper == window.upper and rtl_lower == window.lower
    if same_edges and (closed & 0xFFFFFF) != window.closed:
        report.fail(run, f"closed-eye figure {closed & 0xFFFFFF}, model {window.closed} with the same edges")
    report.note(f"{run}: coef {coef} n {n} heights rtl {rtl_heights} model {window.heights}, "
                f"edges rtl {list(zip(rtl_upper, rtl_lower))} model {list(zip(window.upper, window.lower))}, "
                f"closed rtl {closed & 0xFFFFFF} model {window.closed}, largest difference {worst} codes")
    return window


# LONG WINDOWS FROM A REGENERATED RECORD

def regenerated_rows(chan, coef, seed, first_row, rows):
    """Rows of the front-end record for partner training frames at one setting, request and status 0.

    The partner's first word after reset reaches the front end at its edge 1 (its reset word, level 0 on
    every lane, is word 0), so frame word j is front-end word j + 1 and row j + 2."""
    first_word = max(1, first_row - 4)
    words = first_row + rows - first_word
    levels = np.zeros((words, frontend.LANES), dtype=np.int64)
    levels[:] = frontend.training_levels(words, first_word=first_word - 1)
    if first_word == 1:
        levels = np.concatenate([np.zeros((1, frontend.LANES), dtype=np.int64), levels])
        first_word = 0
        words += 1
    coefs = np.tile(np.asarray(coef, dtype=np.int64), (words, 1))
    y = frontend.samples(chan, levels, coefs, seed, first_word=first_word)
    skip = first_row - 1 - first_word
    y = y[skip:skip + rows]
    g0 = int(frontend.main_cursors(chan, [coef])[0])
    return y, frontend.slice_levels(y, np.full(len(y), g0))


def compare_head(record, chan, coef, seed):
    """The regeneration must give the recorded rows bit for bit."""
    first = int(record["row"][0])
    y, dec = regenerated_rows(chan, coef, seed, first, len(record["row"]))
    if not np.array_equal(y, record["samples"]) or not np.array_equal(dec, record["dec"]):
        return [f"regenerated rows {first} to {first + len(y) - 1} differ from the record"]
    lanes = np.arange(frontend.LANES)
    y, dec = regenerated_lanes(chan, coef, seed, first, len(record["row"]), lanes)
    if not np.array_equal(y, record["samples"]) or not np.array_equal(dec, record["dec"]):
        return [f"lane regeneration of rows {first} to {first + len(y) - 1} differs from the record"]
    return []


def training_symbols(symbols):
    """Partner level indices of training frames started at symbol 0, at the given symbol indices.

    The PRBS31 bits are made for the span of the indices only, and the fixed marker and trailer symbols
    are taken from one frame of the model's own."""
    first, last = int(symbols.min()), int(symbols.max())
    bits = frontend.prbs31_bits(2 * (last - first + 1), 2 * first).astype(np.int64)
    local = symbols - first
    levels = frontend.GRAY_TO_LEVEL[2 * bits[2 * local] + bits[2 * local + 1]]
    frame = frontend.training_levels(frontend.FRAME_WORDS).reshape(-1)
    position = symbols % frontend.FRAME_SYMS
    fixed = (position < eye.MARKER_SYMS) | (position >= frontend.FRAME_SYMS - eye.TRAILER_SYMS)
    return np.where(fixed, frame[position], levels)


def regenerated_lanes(chan, coef, seed, first_row, rows, lanes):
    """Samples and decisions of the given lanes only, for long windows.

    Row r holds partner frame word r - 2. Only the symbols within the response's reach of the lanes are
    made."""
    response = np.convolve(np.array(chan.pulse, dtype=np.int64), np.array(coef, dtype=np.int64))
    lead = chan.pulse_pre + 2
    taps = np.arange(len(response))
    reach = np.unique(lanes[:, None] + lead - taps[None, :])
    symbols = (np.arange(rows)[:, None] + first_row - 2) * frontend.LANES + reach[None, :]
    x = 2 * training_symbols(symbols) - 3
    column = np.searchsorted(reach, lanes[:, None] + lead - taps[None, :])
    y = np.zeros((rows, len(lanes)), dtype=np.int64)
    for m, value in enumerate(response):
        y += int(value) * x[:, column[:, m]]
    index = (np.arange(rows)[:, None] + first_row - 1) * frontend.LANES + lanes[None, :]
    if chan.xtalk:
        for j, value in enumerate(chan.xtalk):
            y += int(value) * frontend.aggressor(index - j, chan.xtalk_offset)
    if chan.noise_mul:
        y += frontend.noise(seed, index, chan.noise_mul)
    g0 = int(response[lead])
    return y, frontend.slice_levels(y, np.full(rows, g0))


def dwell_counts(task):
    """Rows of each decided level in one dwell, and how many of them lie above each DAC code."""
    chan, coef, seed, first, length, lanes, chunk = task
    thresholds = np.arange(eye.CODE_MIN, eye.CODE_MAX + 1) * frontend.DAC_STEP
    counts = np.zeros(4, dtype=np.int64)
    above = np.zeros((4, len(thresholds)), dtype=np.int64)
    for offset in range(0, length, chunk):
        y, dec = regenerated_lanes(chan, coef, seed, first + offset, min(chunk, length - offset), lanes)
        for level in range(4):
            values = np.sort(y[dec == level])
            counts[level] += len(values)
            above[level] += len(values) - np.searchsorted(values, thresholds, side="right")
    return counts, above


def regenerated_window(chan, coef, seed, start, n, scale, settle, mask, mapper=map, chunk=1 << 16):
    """Window on regenerated rows. Every dwell's rows are known before the search, so the dwells, closed-eye
    dwells included, are counted first and in parallel through mapper."""
    lanes = np.flatnonzero(eye.lane_mask(mask))
    length = eye.dwell_cycles(n, scale)
    period = eye.dwell_period(n, scale, settle)
    dwells = 6 * 7 + 2
    tasks = [(chan, coef, seed, start + i * period + settle, length, lanes, chunk) for i in range(dwells)]
    counted = list(mapper(dwell_counts, tasks))
    index = [0]

    def measure(which, edge, code):
        counts, above = counted[index[0]]
        index[0] += 1
        level = which + 1 if edge == "upper" else which
        count = int(counts[level])
        hits = above[level][code - eye.CODE_MIN]
        return count, int(count - hits if edge == "upper" else hits)

    return eye.run_window(measure, n)


# CONVERGENCE

def grid_optimum(chan, n, presets=None):
    """Grid optimum from the model's tables for the default presets at n = 10, else computed."""
    for path in (CLIMB_DIR / "grid.txt", CLIMB_DIR / "grid_b.txt"):
        if presets is not None or n != 10 or not path.exists():
            continue
        for line in path.read_text().splitlines():
            words = line.split()
            if words and words[0] == chan.name:
                return int(words[1]), [int(v) for v in words[3:7]], "table"
    stats = eye.Statistics(chan)
    (metric, setting), _ = grid.optimum(stats, n, presets=presets or climb_model.PRESETS)
    return metric[0], list(setting), "computed"


def model_window(chan, coef, n):
    return eye.Statistics(chan).window(tuple(coef), n)


def check_climb(run, values, plusargs, report, table):
    chan = load_channel(plusargs)
    check_eye(run + " final window", values, plusargs, report, done_key="window_done")
    if values.get("done", ["0"])[0] != "1":
        report.fail(run, "hill climber did not finish")
    result = word(values, "hcl_result")
    offsets = word(values, "hcl_offset")
    counts = word(values, "hcl_count")
    best = result & 3
    reason = (result >> 2) & 3
    rtl_final = (result >> 8) & 0xFF
    windows = counts & 0xFF
    handshakes = (counts >> 8) & 0xFFFF
    final = [int(v) for v in values["partner_coef"]]
    n = int(values.get("eye_n", ["10"])[0])
    optimum, optimum_coef, source = grid_optimum(chan, n)
    at_final = model_window(chan, final, n)
    share = at_final.minimum / optimum if optimum > 0 else (1.0 if at_final.minimum == 0 else 0.0)
    close = at_final.minimum >= OPTIMUM_SHARE * optimum
    within = reason == 1 and windows <= WINDOW_BUDGET and handshakes <= HANDSHAKE_BUDGET
    partner_handshakes = int(values.get("partner_handshakes", ["-1"])[0])
    if not within:
        report.fail(run, f"{chan.name}: reason {REASONS[reason]}, {windows} windows, {handshakes} handshakes")
    if partner_handshakes >= 0 and partner_handshakes != handshakes:
        report.fail(run, f"{chan.name}: HCL_COUNT has {handshakes} handshakes, the partner saw {partner_handshakes}")
    table.append({
        "channel": chan.name, "optimum": optimum, "optimum_coef": optimum_coef, "source": source,
        "final_coef": final, "model_final": at_final.minimum, "rtl_final": rtl_final, "share": share,
        "close": close, "windows": windows, "handshakes": handshakes, "reason": REASONS[reason], "best": best,
        "offsets": [signed8(offsets), signed8(offsets >> 8), signed8(offsets >> 16)], "within": within,
    })


def write_table(table, path, report, title):
    lines = [
        f"Convergence at n = 10, {title}",
        "",
        f"{'channel':8} {'optimum':>7} {'final':>5} {'share':>6} {'rtl':>4} {'windows':>7} {'hshakes':>7} "
        f"{'reason':<16} {'preset':>6} {'final setting':<18} {'optimum setting':<18}",
    ]
    for row in table:
        lines.append(
            f"{row['channel']:8} {row['optimum']:7d} {row['model_final']:5d} {100 * row['share']:5.1f}% "
            f"{row['rtl_final']:4d} {row['windows']:7d} {row['handshakes']:7d} {row['reason']:<16} "
            f"{row['best']:6d} {str(tuple(row['final_coef'])):<18} {str(tuple(row['optimum_coef'])):<18}")
    close = sum(1 for row in table if row["close"])
    lines += ["", f"{close} of {len(table)} channels within 10% of the grid optimum (target {CHANNELS_NEEDED} of 12)",
              f"{sum(1 for row in table if row['within'])} of {len(table)} converged within 80 windows and 250 "
              "handshakes",
              "optimum and final are the model's statistical minimum height; rtl is HCL_RESULT's final minimum"]
    Path(path).parent.mkdir(parents=True, exist_ok=True)
    Path(path).write_text("\n".join(lines) + "\n")
    for line in lines:
        report.note(line)
    return close


# PARTNER LIMITS AND CLOSED START

def check_offsets(run, values, report):
    result = word(values, "hcl_result")
    offsets = word(values, "hcl_offset")
    best = result & 3
    presets = [[int(v) for v in values[f"partner_preset{p}"]] for p in range(4)]
    final = [int(v) for v in values["partner_coef"]]
    expected = list(presets[best])
    expected[0] += signed8(offsets)
    expected[1] += signed8(offsets >> 8)
    expected[3] += signed8(offsets >> 16)
    if final != expected:
        report.fail(run, f"partner ends at {final}, best preset {best} plus HCL_OFFSET gives {expected}")
    return best, final


def check_partner_max(run, values, plusargs, report):
    check_offsets(run, values, report)
    refusals, maxima = (int(v) for v in values["partner_refusals"][:2])
    if maxima == 0:
        report.fail(run, "the partner never answered maximum, the case was not exercised")
    report.note(f"{run}: partner refusals {refusals} ({maxima} maximum), final {values['partner_coef']}, "
                f"HCL_RESULT {values['hcl_result'][0]} HCL_OFFSET {values['hcl_offset'][0]}")


def check_closed_start(run, values, plusargs, report):
    chan = load_channel(plusargs)
    n = int(values.get("eye_n", ["10"])[0])
    best, final = check_offsets(run, values, report)
    presets = [[int(v) for v in values[f"partner_preset{p}"]] for p in range(4)]
    starts = [model_window(chan, p, n) for p in presets]
    if any(w.minimum > 0 for w in starts):
        report.fail(run, f"a start preset is open in the model ({[w.minimum for w in starts]}), not a closed start")
    figures = [w.closed for w in starts]
    if best != figures.index(min(figures)):
        report.fail(run, f"best preset {best}, the model's lowest closed-eye figure is preset "
                         f"{figures.index(min(figures))} ({figures})")
    optimum, optimum_coef, _ = grid_optimum(chan, n, presets=[tuple(p) for p in presets])
    at_final = model_window(chan, final, n)
    rtl_final = (word(values, "hcl_result") >> 8) & 0xFF
    if optimum > 0 and (at_final.minimum == 0 or rtl_final == 0):
        report.fail(run, f"eye not opened: model {at_final.minimum} at {final}, HCL_RESULT final {rtl_final}, "
                         f"optimum {optimum} at {optimum_coef}")
    report.note(f"{run}: start presets closed (figures {[w.closed for w in starts]}), final {final} model "
                f"{at_final.minimum} rtl {rtl_final}, optimum {optimum} at {optimum_coef}")


# MISSION POWER

def check_power(run, values, report, power):
    measured = {key: value for key, value in values.items() if key.startswith("active_")}
    if not measured:
        report.fail(run, "no gated-enable measurement in the results")
    for key, fields in measured.items():
        figures = dict(zip(fields[0::2], fields[1::2]))
        power.append(f"{run:22} {values.get('build', ['?', '?'])[0]:>5} {values.get('bg_en', ['?'])[0]:>5} "
                     f"{key[7:]:8} {figures['cycles']:>9} {figures['deframer']:>8} {figures['framer']:>8} "
                     f"{figures['groups']:>8} {figures['group_max']:>9} {figures['tree']:>8}")


def check_run(run, mapper=map):
    """Report, convergence rows and power lines of one run."""
    report = Report(echo=False)
    rows, power = [], []
    prefix = run["plusargs"].get("OUT")
    label = f"{run['test']}_{run['seed']}"
    if prefix is None:
        report.fail(label, "no +OUT in the list line")
        return report, rows, power
    values = read_results(prefix)
    if values is None:
        report.fail(label, f"results {prefix}.txt missing")
        return report, rows, power
    if int(values.get("errors", ["1"])[0]) != 0:
        report.fail(label, "the simulation reported errors")
    try:
        if run["test"] == "eye_match":
            check_eye(label, values, run["plusargs"], report)
        elif run["test"] == "eye_edge20":
            check_eye(label, values, run["plusargs"], report, regenerate=True, mapper=mapper)
        elif run["test"] == "converge" and not run["builds"]:
            check_climb(label, values, run["plusargs"], report, rows)
        elif run["test"] == "converge":
            reduced = []
            check_climb(label, values, run["plusargs"], report, reduced)
            row = reduced[0]
            report.note(f"{label} ({' '.join(run['builds'])}): {row['channel']} final {row['model_final']} of "
                        f"optimum {row['optimum']}, {row['windows']} windows, {row['handshakes']} handshakes, "
                        f"{row['reason']}")
        elif run["test"] == "partner_max":
            check_partner_max(label, values, run["plusargs"], report)
        elif run["test"] == "closed_start":
            check_closed_start(label, values, run["plusargs"], report)
        elif run["test"] == "mission_power":
            check_power(label, values, report, power)
    except (KeyError, IndexError, ValueError) as error:
        report.fail(label, f"incomplete results ({error!r})")
    return report, rows, power


def main():
    parser = argparse.ArgumentParser(description="Compare training test results with the reference model.")
    parser.add_argument("--list", default=str(ROOT / "dv" / "tests" / "train.list"))
    parser.add_argument("--table", default=str(ROOT / "build" / "train" / "convergence.txt"))
    parser.add_argument("--table-b", default=str(ROOT / "build" / "train" / "convergence_b.txt"))
    parser.add_argument("--only", help="check only runs of this test")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS") or os.cpu_count()),
                        help="worker processes (default JOBS, else every core)")
    args = parser.parse_args()

    # RUNS IN PARALLEL
    # The runs are checked in worker processes and reported in list order. A regenerated window is
    # checked here, because its dwells are counted by the same workers.
    runs = [run for run in list_runs(args.list) if not args.only or run["test"] == args.only]
    with multiprocessing.get_context("fork").Pool(max(args.jobs, 1)) as pool:
        pending = [None if run["test"] == "eye_edge20" else pool.apply_async(check_run, (run,)) for run in runs]
        checked = [check_run(run, pool.imap) if job is None else None for run, job in zip(runs, pending)]
        checked = [job.get() if job is not None else result for job, result in zip(pending, checked)]

    report = Report()
    tables = {"a": [], "b": []}
    power = []
    for run, (run_report, rows, run_power) in zip(runs, checked):
        report.add(run_report)
        which = "b" if "/channels_b/" in run["plusargs"].get("CHANNEL", "") else "a"
        tables[which] += rows
        power += run_power
    titles = {"a": "first channel set", "b": "second channel set, kept out of the choice of presets"}
    paths = {"a": args.table, "b": args.table_b}
    for which, table in tables.items():
        if not table:
            continue
        close = write_table(table, paths[which], report, titles[which])
        if close < CHANNELS_NEEDED:
            report.fail("converge", f"{titles[which]}: only {close} channels within 10% of the grid optimum")

    if power:
        lines = ["Gated enables in mission mode, percent of cycles", "",
                 f"{'run':22} {'bgmon':>5} {'bg_en':>5} {'span':8} {'cycles':>9} {'deframer':>8} {'framer':>8} "
                 f"{'groups':>8} {'group_max':>9} {'tree':>8}"] + power
        Path(args.table).with_name("power.txt").write_text("\n".join(lines) + "\n")
        for line in lines:
            report.note(line)

    print(f"{len(report.failures)} failures")
    return 1 if report.failures else 0


if __name__ == "__main__":
    sys.exit(main())
