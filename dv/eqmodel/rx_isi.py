import argparse
import sys
import time
from dataclasses import dataclass
from multiprocessing import Pool
from pathlib import Path

import numpy as np
from scipy.stats import norm

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
    import dv.eqmodel  # noqa: F401
    __package__ = "dv.eqmodel"

from . import adapt, channels, gain, gen_cases, model
from .channels import frontend, lt_channel

GENERATOR = "dv/eqmodel/rx_isi.py"
TABLE_FILE = channels.CASES / "rx_isi_table.txt"

LANES = 112
POST = 5
SETTINGS = ("adapted", "h05")
HEADROOM_SIGMAS = 5             # noise standard deviations kept above the ISI peak at full scale
Y_PER_CODE = model.TAP_ONE >> model.Y_SHIFT
HALF_H1 = model.H1_ONE // 2
SEED = 7000

# RECORD
SETTLE_WORDS = -(-(1 << 20) // LANES)       # adaptation runs over these words, then the freeze port rises
GUARD_WORDS = 16                            # updates of the last adaptation words land here
MEASURE_SYMBOLS = 1 << 22
MEASURE_WORDS = -(-MEASURE_SYMBOLS // LANES)
SLICE_WORDS = 400

# NOISE SEARCH
CALIBRATE_WORDS = -(-(1 << 21) // LANES)
SOLVE_SYMBOLS = 1 << 17
DFE_AIM = 2000                  # DFE errors aimed at in the measured words
DFE_LOW = 1000
RATIO_HIGH = 1e-3
SEARCH_STEPS = 6
SEARCH_TOLERANCE = 0.15
RETRIES = 2

# TARGETS
CLIP_LIMIT = 1e-6


@dataclass
class Copy:
    index: int
    name: str
    loss_db: float
    front: lt_channel.Channel   # the channel with the raised noise
    main: int                   # partner main tap, the other partner taps are 0
    full_scale: int             # sample value that the ADC puts at ADC_MAX

    @property
    def cursor(self):
        return self.main * self.front.pulse[self.front.pulse_pre]

    @property
    def cursor_codes(self):
        return model.ADC_MAX * self.cursor / self.full_scale

    def start_level(self):
        """L that software commits from the ADC gain: the main cursor in quarter y LSBs, the FFE at 1.0."""
        return int(round(self.cursor_codes * Y_PER_CODE * model.LEVEL_ONE))

    def code(self):
        """Threshold code at the +1 level of the start set."""
        return int(np.clip(round(self.start_level() / (1 << model.THR_SHIFT)), model.CODE_MIN, model.CODE_MAX))


def interference_sigma(front):
    """Standard deviation of noise and crosstalk in sample units, the crosstalk symbols of variance 5."""
    xtalk = np.asarray(front.xtalk, dtype=np.float64)
    return float(np.sqrt(lt_channel.noise_sigma(front.noise_mul) ** 2 + 5 * np.sum(xtalk ** 2)))


def make_copy(chan, noise_mul):
    f = chan.front
    front = lt_channel.Channel(name=f.name, pulse_pre=f.pulse_pre, pulse=f.pulse, xtalk=f.xtalk,
                               noise_mul=int(noise_mul), xtalk_offset=f.xtalk_offset)
    main = chan.partner[2]
    peak = 3 * main * int(np.sum(np.abs(f.pulse)))
    full_scale = int(round(peak + HEADROOM_SIGMAS * interference_sigma(front)))
    return Copy(chan.index, f.name, chan.loss_db, front, main, full_scale)


def seeds(index, setting):
    base = SEED + 16 * index + SETTINGS.index(setting)
    return base, base + 8


# ADC RECORD

def quantize(samples, full_scale):
    """ADC codes, rounded half up, and the count of samples beyond the ADC range."""
    codes = (2 * model.ADC_MAX * np.asarray(samples, dtype=np.int64) + full_scale) // (2 * full_scale)
    clipped = int(np.count_nonzero((codes > model.ADC_MAX) | (codes < model.ADC_MIN)))
    return np.clip(codes, model.ADC_MIN, model.ADC_MAX), clipped


def stream(copy, setting, first, words):
    """Level indices (words, LANES), ADC codes and clip count of words first to first + words - 1."""
    symbol_seed, noise_seed = seeds(copy.index, setting)
    history = min(first, 3)
    start = first - history
    levels = channels.symbols(symbol_seed, (first + words) * LANES)[start * LANES:]
    padded = np.zeros((words + history + 1) * LANES, dtype=np.int64)
    padded[:levels.size] = levels
    blocks = padded.reshape(-1, LANES)
    coefs = np.tile(np.array([0, 0, copy.main, 0], dtype=np.int64), (blocks.shape[0], 1))
    samples = frontend.samples(copy.front, blocks, coefs, noise_seed, start)[history:]
    codes, clipped = quantize(samples, copy.full_scale)
    return levels.reshape(-1, LANES)[history:], codes, clipped


# COEFFICIENT SETS

def start_set(copy, setting):
    """Set committed before the first word: reset taps and L from the gain, for h05 also h1 and c(+1) at 0.5.

    The channel has almost no first post-cursor, so with h1 written alone the DFE would subtract a
    post-cursor that the FFE does not yet make and decide on a closed eye."""
    taps = model.reset_taps(POST)
    h1 = 0
    if setting == "h05":
        taps[model.PRE + 1] = model.TAP_ONE // 2
        h1 = HALF_H1
    return taps, copy.start_level(), h1


def mmse_set(copy, setting, levels, adc):
    fixed = None if setting == "adapted" else HALF_H1 / model.H1_ONE
    taps, level, h1, _ = channels.solve(levels.reshape(-1)[:SOLVE_SYMBOLS], adc.reshape(-1)[:SOLVE_SYMBOLS], POST,
                                        fixed)
    solution = gen_cases.quantized(POST, setting, taps, level, h1, 0.0)
    return solution.taps, solution.level, solution.h1


def dfe_errors(adc, sent, coefficients, code):
    words = adc.shape[0]
    schedule = model.Schedule.constant(words, *coefficients)
    out = model.run(adc, np.ones(words, dtype=bool), schedule, code, LANES, with_mlsd=False)
    return int(np.count_nonzero(out["dec"][1:] != sent[1:]))


def adapt_settle(copy, setting, adc, settle_words=SETTLE_WORDS):
    """Active set of every edge with the adaptation on from word 1 and adapt_freeze high from settle_words."""
    set0 = adapt.set_to_coefs(*start_set(copy, setting))
    writes = {0: (adapt.ADDR["ADAPT_CTRL"], adapt.ctrl_word(1, 0))}
    if setting == "h05":
        writes[2] = (adapt.ADDR["ADAPT_MASK"], 1 << adapt.H1)
    words = settle_words + 2
    stim = adapt.Stimulus(LANES, POST, copy.code(), adc[:words], np.ones(words, dtype=bool), set0, 0, writes, [],
                          [(settle_words, 1)])
    engine = adapt.Engine(stim, tail=GUARD_WORDS)
    engine.run()
    return engine.used


def schedule_of(used, words, settle_words=SETTLE_WORDS):
    ntaps = POST + 3
    columns = np.concatenate([used[:, :ntaps], used[:, [adapt.LEVEL, adapt.H1]]], axis=1)
    full = np.repeat(columns[-1:], words, axis=0)
    count = min(words, columns.shape[0])
    full[:count] = columns[:count]
    assert np.all(columns[settle_words + GUARD_WORDS - 4:] == columns[-1])
    return model.Schedule(full[:, :ntaps], full[:, ntaps], full[:, ntaps + 1])


# NOISE SEARCH

def guess_noise(chan, setting):
    """Noise that gives the aimed DFE error ratio if the equalized noise were the ADC noise alone."""
    ratio = DFE_AIM / MEASURE_SYMBOLS
    enhancement = 1.0 if setting == "adapted" else np.sqrt(1.25)
    return chan.partner[2] * chan.front.pulse[chan.front.pulse_pre] / norm.isf(ratio / 1.5) / enhancement


def calibrate(chan, setting):
    """Noise at which the MMSE set of the setting makes about DFE_AIM errors in MEASURE_SYMBOLS symbols.

    log(errors) is close to linear in 1/sigma^2, so the search steps along that line."""
    aim = np.log(DFE_AIM * CALIBRATE_WORDS * LANES / MEASURE_SYMBOLS)
    points = []
    sigma = guess_noise(chan, setting)
    for _ in range(SEARCH_STEPS):
        copy = make_copy(chan, sigma)
        sent, adc, _ = stream(copy, setting, 0, CALIBRATE_WORDS)
        errors = dfe_errors(adc, sent, mmse_set(copy, setting, sent, adc), copy.code())
        points.append((sigma ** -2, np.log(max(errors, 1)), errors))
        if abs(np.log(max(errors, 1)) - aim) < SEARCH_TOLERANCE:
            break
        sigma = next_sigma(points, aim, chan)
    return int(round(sigma)), slope_of(points, chan)


def slope_of(points, chan):
    if len(points) >= 2:
        (x0, y0, _), (x1, y1, _) = points[-2:]
        if x1 != x0 and (y1 - y0) / (x1 - x0) < 0:
            return (y1 - y0) / (x1 - x0)
    distance = chan.partner[2] * chan.front.pulse[chan.front.pulse_pre]
    return -distance ** 2 / 2


def next_sigma(points, aim, chan):
    x, y, _ = points[-1]
    step = (aim - y) / slope_of(points, chan)
    x = min(max(x + step, 0.5 * x), 2.0 * x)
    return x ** -0.5


# MEASUREMENT

@dataclass
class Row:
    channel: str
    setting: str
    loss_db: float
    noise_mul: int
    full_scale: int
    cursor_codes: float
    start_level: int
    clipped: int
    samples: int
    coefficients: list          # taps, L, h1 of the measured words
    symbols: int
    dfe: int
    mlsd: int
    viterbi: int

    @property
    def h1(self):
        return self.coefficients[-1] / model.H1_ONE

    @property
    def ratio(self):
        return self.dfe / self.symbols

    @property
    def clip_rate(self):
        return self.clipped / self.samples

    def line(self):
        return (f"{self.channel} {self.setting} {self.loss_db:.2f} {self.noise_mul} {self.full_scale}"
                f" {self.cursor_codes:.2f} {self.start_level} {self.clipped} {self.samples} "
                + ",".join(str(v) for v in self.coefficients)
                + f" {self.symbols} {self.dfe} {self.mlsd} {self.viterbi}")

    @classmethod
    def parse(cls, line):
        f = line.split()
        return cls(f[0], f[1], float(f[2]), int(f[3]), int(f[4]), float(f[5]), int(f[6]), int(f[7]), int(f[8]),
                   [int(v) for v in f[9].split(",")], int(f[10]), int(f[11]), int(f[12]), int(f[13]))

    def gain_row(self):
        return gain.Row(self.channel, "rx_isi", self.setting, self.loss_db, self.h1, self.symbols, self.dfe,
                        model.SPEC.label(), model.SPEC.bm_bits, model.SPEC.pm_bits, self.mlsd, self.viterbi)


def measure_once(chan, setting, noise_mul, measure_words=MEASURE_WORDS, settle_words=SETTLE_WORDS):
    copy = make_copy(chan, noise_mul)
    first = settle_words + GUARD_WORDS
    words = first + measure_words + 1
    sent, adc, clipped = stream(copy, setting, 0, words)
    schedule = schedule_of(adapt_settle(copy, setting, adc, settle_words), words, settle_words)
    out = model.run(adc, np.ones(words, dtype=bool), schedule, copy.code(), LANES)
    kept = slice(first, first + measure_words)
    y = out["y"][kept].reshape(-1)
    level, post = int(schedule.level[first]), int(out["post"][first])
    path = model.viterbi(y, level, post)
    coefficients = [int(v) for v in schedule.taps[first]] + [level, int(schedule.h1[first])]
    return Row(copy.name, setting, copy.loss_db, int(noise_mul), copy.full_scale, copy.cursor_codes,
               copy.start_level(), clipped, adc.size, coefficients, measure_words * LANES,
               int(np.count_nonzero(out["dec"][kept] != sent[kept])),
               int(np.count_nonzero(out["mlsd"][kept] != sent[kept])),
               int(np.count_nonzero(path != sent[kept].reshape(-1))))


def in_band(row):
    return DFE_LOW * 1.1 <= row.dfe <= 0.9 * RATIO_HIGH * row.symbols


def measure(index, setting):
    chan = channels.read()[index]
    noise_mul, slope = calibrate(chan, setting)
    row = measure_once(chan, setting, noise_mul)
    for _ in range(RETRIES):
        if in_band(row):
            break
        x = noise_mul ** -2 + (np.log(DFE_AIM) - np.log(max(row.dfe, 1))) / slope
        noise_mul = int(round(x ** -0.5))
        row = measure_once(chan, setting, noise_mul)
    return row


# TARGET CHECKS

def check(rows):
    """Target failures of the copy, the clip rate included, and the records each target applies to."""
    failures, applied = gain.check([r.gain_row() for r in rows])
    applied["clip"] = len(rows)
    for r in rows:
        if r.clip_rate > CLIP_LIMIT:
            failures.append(f"{r.channel} rx_isi {r.setting}: clip {r.clipped}/{r.samples}")
    return failures, applied


# TABLE

def read_table(path=TABLE_FILE):
    return [Row.parse(line) for line in Path(path).read_text().splitlines() if line.strip() and line[0] != "#"]


def write_table(rows, path=TABLE_FILE):
    failures, applied = check(rows)
    lines = [
        f"# generated by {GENERATOR}, do not edit",
        f"# receiver-ISI copy: partner FFE at its main tap alone, ADC full scale at 3*(h0 + sum |h(i)|) plus"
        f" {HEADROOM_SIGMAS} noise and crosstalk standard deviations, lanes {LANES}, FFE_POST {POST}",
        "# start set: reset taps, L from the ADC gain; h05 also h1 and c(+1) at 0.5, h1 held by ADAPT_MASK",
        f"# adaptation from the start set over words 0 to {SETTLE_WORDS - 1}, adapt_freeze high from word"
        f" {SETTLE_WORDS}, errors counted over words {SETTLE_WORDS + GUARD_WORDS} to"
        f" {SETTLE_WORDS + GUARD_WORDS + MEASURE_WORDS - 1}",
        f"# noise raised per record towards {DFE_AIM} DFE errors; records under loss {applied['loss']},"
        f" gain {applied['gain']}, half {applied['half']}, target failures {len(failures)}",
    ]
    lines += [f"# miss {f}" for f in failures]
    lines.append("# channel setting loss_db noise_mul full_scale cursor_codes start_level clipped samples"
                 " taps,L,h1 symbols dfe_errors mlsd_errors viterbi_errors")
    lines += [r.line() for r in rows]
    Path(path).write_text("\n".join(lines) + "\n")


def report(rows):
    lines = ["ch    set      noise  clip/samples  L0   h1      DFE   MLSD  Viterbi  MLSD/DFE  loss   ratio"]
    for r in rows:
        lines.append(f"{r.channel}  {r.setting:7s} {r.noise_mul:6d}  {r.clipped}/{r.samples}  {r.start_level:3d}"
                     f"  {r.h1:6.3f}  {r.dfe:5d}  {r.mlsd:5d}  {r.viterbi:5d}  {r.mlsd / max(r.dfe, 1):6.3f}"
                     f"  {r.mlsd / max(r.viterbi, 1):5.3f}  {r.ratio:.2e}")
    return lines


# RTL SLICES

def slice_name(channel, setting):
    return f"rx_isi_{channel}" if setting == "adapted" else f"rx_isi_h05_{channel}"


def slice_case(row, first=None):
    """The first SLICE_WORDS measured words of a record, with the measured set committed before them."""
    chan = next(c for c in channels.read() if c.name == row.channel)
    copy = make_copy(chan, row.noise_mul)
    assert copy.full_scale == row.full_scale and copy.start_level() == row.start_level
    first = SETTLE_WORDS + GUARD_WORDS if first is None else first
    sent, adc, _ = stream(copy, row.setting, first, SLICE_WORDS)
    taps, level, h1 = row.coefficients[:-2], row.coefficients[-2], row.coefficients[-1]
    held = "h1 and" if row.setting == "adapted" else "h1 held at 0.5 and"
    notes = [f"receiver-ISI copy of {chan.name}, {chan.loss_db:.2f} dB at Nyquist, partner main tap alone,"
             f" noise_mul {row.noise_mul}, ADC full scale {copy.full_scale}, words {first} to"
             f" {first + SLICE_WORDS - 1} of its record, {held} the taps as the adaptation left them"]
    return gen_cases.Case(slice_name(row.channel, row.setting), LANES, POST, copy.code(), [(0, taps, level, h1)], adc,
                np.ones(SLICE_WORDS, dtype=bool), sent, notes)


def slice_specs(path=TABLE_FILE):
    """Builders of the slice cases by name, for the case writer."""
    return {slice_name(r.channel, r.setting): (lambda r=r: slice_case(r)) for r in read_table(path)}


def main(argv=None):
    parser = argparse.ArgumentParser(description="MLSD gain on the receiver-ISI copy of the channel set")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", default=str(TABLE_FILE))
    parser.add_argument("--channels", type=int, nargs="*", help="channel indices, all by default")
    args = parser.parse_args(argv)
    started = time.time()
    indices = range(len(channels.read())) if args.channels is None else args.channels
    tasks = [(i, s) for i in indices for s in SETTINGS]
    tasks.sort(key=lambda t: -t[0])
    with Pool(args.jobs) as pool:
        rows = pool.starmap(measure, tasks)
    rows.sort(key=lambda r: (r.channel, SETTINGS.index(r.setting)))
    write_table(rows, args.out)
    for line in report(rows):
        print(line)
    failures, _ = check(rows)
    for f in failures:
        print("miss", f)
    print(f"{time.time() - started:.0f} s")


if __name__ == "__main__":
    main()
