import argparse
import sys
from dataclasses import dataclass
from multiprocessing import Pool
from pathlib import Path

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
    import dv.eqmodel  # noqa: F401
    __package__ = "dv.eqmodel"

from . import adapt, adapt_cases, adapt_target, channels, gen_cases, model

GENERATOR = "dv/eqmodel/adapt_study.py"
TABLE_FILE = channels.CASES / "adapt_study.txt"
LANES = adapt_target.LANES
POST = adapt_target.POST
LIMIT_DB = adapt_target.LIMIT_DB
NEEDED = adapt_target.CHANNELS_NEEDED
HELD_WORDS = adapt_target.HELD_WORDS
TAP_PLUS1 = model.PRE + 1


# FORMATS

@dataclass(frozen=True)
class Format:
    y_frac: int = 0         # fraction bits of y below today's y LSB
    tap_frac: int = 0       # tap LSB 1/64 divided by 2^tap_frac
    grid_frac: int = 0      # fraction bits of L and P below today's y LSB, at least y_frac

    def label(self):
        return f"y+{self.y_frac} taps/{64 << self.tap_frac} L,P+{self.grid_frac}"

    @property
    def extra(self):
        return self.grid_frac - self.y_frac


TODAY = Format()
FORMATS = [Format(y, t, g) for t in range(3) for y in range(3) for g in range(y, 3)]


def fine_ffe(adc, taps, fmt):
    """y of a whole valid record (flat) on the L/P grid, taps (NTAPS,) in the format's tap LSB."""
    x = np.asarray(adc, dtype=np.int64).reshape(-1)
    padded = np.concatenate([np.zeros(POST, dtype=np.int64), x, np.zeros(model.PRE, dtype=np.int64)])
    total = np.zeros(x.size, dtype=np.int64)
    for j in range(-model.PRE, POST + 1):
        start = POST - j
        total += int(taps[j + model.PRE]) * padded[start:start + x.size]
    shift = model.Y_SHIFT + fmt.tap_frac - fmt.y_frac
    y = np.clip((total + (1 << (shift - 1))) >> shift, model.Y_MIN << fmt.y_frac, model.Y_MAX << fmt.y_frac)
    return y << fmt.extra


def rounded_set(taps, level, h1, fmt):
    """The float set on the format's grids, h1 kept at 1/128."""
    one = model.TAP_ONE << fmt.tap_frac
    fixed = [int(np.clip(round(t * one), -2 * one, 2 * one - 1)) for t in taps]
    return fixed, int(round(level * (1 << fmt.grid_frac))), int(np.clip(round(h1 * model.H1_ONE), -128, 127))


def sampled_mse(y, level, h1, fmt, words):
    """MSE per sample of the monitor's lanes over words, today's y LSBs squared, from the DFE's own decisions."""
    post = int(model.postcursor(level, h1))
    out = model.dfe(y.reshape(words, LANES), np.ones(words, dtype=bool), [level] * words, [post] * words, 0)
    phase = np.arange(words) % adapt.STRIDE
    lane = phase[:, None] + adapt.STRIDE * np.arange(LANES // adapt.STRIDE)[None, :]
    z = np.take_along_axis(out["z"], lane, axis=1)
    dec = np.take_along_axis(out["dec"], lane, axis=1)
    error = np.minimum(np.abs(z - level * model.AMPLITUDE[dec]), adapt.ERR_SAT << fmt.grid_frac)
    return float(np.mean(error.astype(np.float64) ** 2)) / (1 << 2 * fmt.grid_frac)


def float_set(chan):
    """The float MMSE set of the channel file, solved again on its own record."""
    levels = channels.symbols(channels.SOLVE_SEED + chan.index, channels.SOLVE_SYMBOLS)
    adc = channels.adc_record(chan, levels, channels.SOLVE_SEED + chan.index)
    taps, level, h1, _ = channels.solve(levels, adc, POST)
    return taps, level, h1


def conv_record(chan):
    words = adapt_cases.conv_words(LANES)
    return gen_cases.channel_words(chan, f"conv_{chan.name}", words, LANES)


def floor_task(index):
    chan = channels.read()[index]
    adc = conv_record(chan)[0][:HELD_WORDS]
    taps, level, h1 = float_set(chan)
    mmse = chan.solution(POST, "mmse").mse
    excess = {}
    for fmt in FORMATS:
        fixed, fixed_level, fixed_h1 = rounded_set(taps, level, h1, fmt)
        y = fine_ffe(adc, fixed, fmt)
        excess[fmt] = 10 * np.log10(sampled_mse(y, fixed_level, fixed_h1, fmt, HELD_WORDS) / mmse)
    return index, excess


# ADAPTATION VARIANTS

class StudyEngine(adapt.Engine):
    """The model's engine with its tap formats widened and the c(+1) regressor replaceable."""

    def __init__(self, stim, fmt=TODAY, regressor="x", **kwargs):
        self.fmt = fmt
        self.regressor = regressor
        super().__init__(stim, **kwargs)

    def word(self, n, coefs, previous):
        if self.fmt == TODAY:
            self.last_word = super().word(n, coefs, previous)
            return self.last_word
        first = max(n - 1, 0)
        block = np.zeros((3, self.lanes), dtype=np.int64)
        block[first - n + 1:] = self.adc[first:n + 2]
        y = fine_ffe(block, coefs[:self.ntaps], self.fmt).reshape(3, self.lanes)[1]
        level = coefs[adapt.LEVEL]
        post = int(model.postcursor(level, coefs[adapt.H1]))
        out = model.dfe(y[None, :], [self.valid[n]], [level], [post], 0, 1, previous)
        self.last_word = y, out, block.reshape(-1)
        return self.last_word

    def sampled(self, n, phase, coefs, previous):
        info, last = super().sampled(n, phase, coefs, previous)
        if self.regressor == "x":
            return info, last
        _, out, x = self.last_word
        lane = info["lane"]
        chain = np.concatenate([[previous], out["dec"][0][:-1]])
        se = np.where(out["esign"][0][lane] == 1, -1, 1)

        # x(k-1) in y LSBs less the target's own share of a(k-1)
        share = coefs[adapt.LEVEL] * model.AMPLITUDE[chain[lane]]
        residual = (2 * x[self.lanes + lane - 1] << self.fmt.grid_frac) - share
        sr = np.where(residual < 0, -1, 1)
        info["counts"][TAP_PLUS1] = int(np.sum(-se * sr))
        return info, last


def wide_limits(fmt):
    def limit_pair(index, word):
        if index == adapt.LEVEL:
            return 0, (256 << fmt.grid_frac) - 1
        if index == adapt.H1:
            return model.H1_MIN, model.H1_MAX
        return model.TAP_MIN << fmt.tap_frac, (model.TAP_MAX << fmt.tap_frac) + (1 << fmt.tap_frac) - 1
    return limit_pair


@dataclass(frozen=True)
class Variant:
    name: str
    mask: int = 0
    regressor: str = "x"
    gears: tuple = (adapt.MU_FAST_RESET, adapt.MU_SLOW_RESET, adapt.FAST_SETS_RESET)
    fmt: Format = TODAY


SLOW = (adapt.MU_FAST_RESET, 10, 4096)
SPECIFIED = Variant("specified")
VARIANTS = [
    SPECIFIED,
    Variant("c(+1) masked at 0", mask=1 << TAP_PLUS1),
    Variant("h1 masked at 0", mask=1 << adapt.H1),
    Variant("c(+1) on 2x(k-1) - L a(k-1)", regressor="residual"),
    Variant("MU_SLOW 10, FAST_SETS 4096", gears=SLOW),
]
FINER = [
    Variant("taps/128", fmt=Format(0, 1, 0)),
    Variant("taps/256", fmt=Format(0, 2, 0)),
    Variant("taps/256, MU_SLOW 10, FAST_SETS 4096", gears=SLOW, fmt=Format(0, 2, 0)),
    Variant("taps/256, c(+1) on the residual", regressor="residual", fmt=Format(0, 2, 0)),
    Variant("y+1 taps/256 L,P+2, MU_SLOW 10", gears=SLOW, fmt=Format(1, 2, 2)),
]


def adapt_task(task):
    index, variant = task
    chan = channels.read()[index]
    fmt = variant.fmt
    adc = conv_record(chan)[0]
    words = adc.shape[0]
    writes = {
        0: (adapt.ADDR["ADAPT_CTRL"], adapt.ctrl_word(1, 0)),
        1: (adapt.ADDR["ADAPT_GEAR"], adapt.gear_word(*variant.gears)),
        2: (adapt.ADDR["MON_CTRL"], adapt.mon_word(1, adapt_cases.CONV_WIN, adapt_cases.CONV_WIN)),
        3: (adapt.ADDR["ADAPT_MASK"], variant.mask),
    }
    taps, level, h1 = adapt_cases.reset_set(POST)
    taps = [t << fmt.tap_frac for t in taps]
    set0 = adapt.set_to_coefs(taps, level << fmt.grid_frac, h1)
    stim = adapt.Stimulus(LANES, POST, 0, adc, np.ones(words, dtype=bool), set0, 0, writes, [], [])

    # saturation and limits follow the grid, restored after the run
    saved = adapt.ERR_SAT, adapt.limit_pair
    if fmt != TODAY:
        adapt.ERR_SAT, adapt.limit_pair = saved[0] << fmt.grid_frac, wide_limits(fmt)
    try:
        engine = StudyEngine(stim, fmt, variant.regressor, tail=adapt.LAT_MSE + 1)
        result = engine.run()
    finally:
        adapt.ERR_SAT, adapt.limit_pair = saved

    samples = (1 << adapt_cases.CONV_WIN) * LANES // adapt.STRIDE
    last = [w for w in result.windows if (w[0] + 1) * LANES <= adapt_cases.CONV_SYMBOLS][-1]
    mse = last[1] / samples / (1 << 2 * fmt.grid_frac)
    final = engine.used[words - 1]
    pair = int(final[TAP_PLUS1]), int(final[adapt.H1])
    excess = 10 * np.log10(mse / chan.solution(POST, "mmse").mse)
    return index, variant, excess, pair


# TABLES

def row(label, values):
    within = sum(v <= LIMIT_DB for v in values)
    return f"{label:<40s} " + " ".join(f"{v:5.2f}" for v in values) + f"  {within:2d}"


def main(argv=None):
    parser = argparse.ArgumentParser(description="adaptation target: rounding floor and adaptation variants")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--channels", type=int, default=None, help="first channels only")
    parser.add_argument("--write", action="store_true", help="write the study table")
    args = parser.parse_args(argv)
    channel_set = channels.read()
    count = len(channel_set) if args.channels is None else args.channels
    indices = range(count)
    names = " ".join(f"{c.name:>5s}" for c in channel_set[:count])
    lines = []

    with Pool(args.jobs) as pool:
        floor = dict(pool.map(floor_task, indices))
        lines += ["", "# A. float MMSE set on finer grids, not adapted, dB over the MMSE, then channels within"
                  f" {LIMIT_DB} dB", f"{'format':<40s} {names}  in"]
        for fmt in FORMATS:
            lines.append(row(fmt.label(), [floor[i][fmt] for i in indices]))
        print("\n".join(lines), flush=True)

        variants = VARIANTS + FINER
        results = pool.map(adapt_task, [(i, v) for v in variants for i in indices])

    part = ["", f"# B, C. adaptation from the reset set, dB over the MMSE after {adapt_cases.CONV_SYMBOLS} symbols,"
            " then channels within; final c(+1) in its LSB and h1 in 1/128 per channel",
            f"{'variant':<40s} {names}  in"]
    for variant in variants:
        rows = sorted((r for r in results if r[1] == variant), key=lambda r: r[0])
        part.append(row(variant.name, [r[2] for r in rows]))
        part.append(f"{'  c(+1), h1':<40s} " + " ".join(f"{r[3][0]}/{r[3][1]}" for r in rows))
    print("\n".join(part))
    lines += part

    if args.write:
        header = [f"# generated by {GENERATOR}, do not edit",
                  f"# conv records of the adaptation target, MMSE of the channel file, {count} channels;"
                  f" A on the first {HELD_WORDS} words, monitor lanes"]
        TABLE_FILE.write_text("\n".join(header + lines) + "\n")


if __name__ == "__main__":
    main()
