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
HELD_WORDS = adapt_target.HELD_WORDS
RESET_GEARS = (adapt.MU_FAST_RESET, adapt.MU_SLOW_RESET, adapt.FAST_SETS_RESET)


# ADAPTATION RULES

@dataclass(frozen=True)
class Rule:
    name: str
    error_bits: int = 0         # 0 for the error sign, else the error saturated to this many bits
    drop: int = 0               # error LSBs dropped before the saturation
    gears: tuple = RESET_GEARS
    tap_shift: int = adapt.TAP_SHIFT
    u_log2: int = 0
    residual: bool = True       # c(+1) on 8x(k-1) - L a(k-1), else on x(k-1)

    def label(self):
        mu_fast, mu_slow, fast_sets = self.gears
        kind = "sign-error" if not self.error_bits else f"LMS e>>{self.drop} sat{self.error_bits}"
        regressor = "residual" if self.residual else "x(k-1)"
        return f"{kind}, c(+1) {regressor}, G {self.tap_shift}, MU {mu_fast}/{mu_slow}, FAST_SETS {fast_sets}"


class StudyEngine(adapt.Engine):
    """The model's engine with the error sign replaceable by a saturated error value and G adjustable."""

    def __init__(self, stim, rule, **kwargs):
        self.rule = rule
        super().__init__(stim, **kwargs)
        self.tap_shift = rule.tap_shift
        self.residual = rule.residual

    def update_sums(self, error, a0, a1, x, position, level):
        if not self.rule.error_bits:
            return super().update_sums(error, a0, a1, x, position, level)
        top = 1 << (self.rule.error_bits - 1)
        value = np.clip(np.asarray(error) >> self.rule.drop, -top, top - 1)
        counts = [0] * adapt.COEFS
        for index, regressor in self.regressors(x, position, a1, level).items():
            counts[index] = int(np.sum(-value * regressor))
        counts[adapt.LEVEL] = int(np.sum(value * a0))
        counts[adapt.H1] = int(np.sum(value * a1))
        return counts, int(np.sum(-value * x[position - 1]))


def conv_record(chan):
    return gen_cases.channel_words(chan, f"conv_{chan.name}", adapt_cases.conv_words(LANES), LANES)


def adapt_task(task):
    """dB over the MMSE of the last window ending at or before 2^20 symbols, and the final set."""
    index, rule, start_level = task
    chan = channels.read()[index]
    adc = conv_record(chan)[0]
    words = adc.shape[0]
    writes = {
        0: (adapt.ADDR["ADAPT_CTRL"], adapt.ctrl_word(1, rule.u_log2)),
        2: (adapt.ADDR["ADAPT_GEAR"], adapt.gear_word(*rule.gears)),
        4: (adapt.ADDR["MON_CTRL"], adapt.mon_word(1, adapt_cases.CONV_WIN, adapt_cases.CONV_WIN)),
    }
    taps, level, h1 = adapt_cases.reset_set(POST)
    set0 = adapt.set_to_coefs(taps, level if start_level is None else start_level, h1)
    stim = adapt.Stimulus(LANES, POST, adapt_cases.code_for(chan, POST), adc, np.ones(words, dtype=bool), set0, 0,
                          writes, [], [])
    engine = StudyEngine(stim, rule, tail=adapt.LAT_MSE + 1)
    result = engine.run()
    last = [w for w in result.windows if (w[0] + 1) * LANES <= adapt_cases.CONV_SYMBOLS][-1]
    mse = last[1] / adapt_target.window_samples()
    excess = 10 * np.log10(mse / gen_cases.solution(chan, POST, "mmse").mse)
    final = engine.used[words - 1]
    return index, rule, start_level, excess, [int(v) for v in final[:POST + 3]] + [int(final[adapt.LEVEL]),
                                                                               int(final[adapt.H1])]


def floor_task(index):
    chan = channels.read()[index]
    adc = conv_record(chan)[0][:HELD_WORDS]
    mmse = gen_cases.solution(chan, POST, "mmse").mse
    return index, 10 * np.log10(adapt_target.held_mse(chan, adc) / mmse)


# H1 HELD BY A LIMIT

HELD_LOWER = 100              # above the value that h1 settles at on the pulse
HELD_ROWS = (
    ("mask", "upper", "c(+1) on x(k-1) while h1 is masked"),
    ("pointing", "upper", "also while h1 is at a limit and its update points beyond it"),
    ("limit", "upper", "also while h1 is at either limit (specified)"),
    ("limit", "upper masked", "h1 masked at the limit value"),
    ("mask", "lower", "c(+1) on x(k-1) while h1 is masked"),
    ("pointing", "lower", "also while h1 is at a limit and its update points beyond it"),
    ("limit", "lower", "also while h1 is at either limit (specified)"),
    ("limit", "lower masked", "h1 masked at the limit value"),
)


def held_task(task):
    """Final c(+1) and h1, and the MSE of the last window of the pulse record, with h1 held by a limit or its mask."""
    rule, held, _ = task
    words = adapt_cases.conv_words(LANES)
    adc = adapt_cases.pulse_words("held_h1", words, LANES)[0]
    lo, hi = (-128, adapt_cases.PULSE_H1_UPPER) if held.startswith("upper") else (HELD_LOWER, 127)
    writes = {
        0: (adapt.ADDR["LIMIT0"] + 4 * adapt.H1, adapt.limit_word(lo, hi, adapt.H1)),
        2: (adapt.ADDR["COMMIT"], 1),
        4: (adapt.ADDR["ADAPT_CTRL"], adapt.ctrl_word(1, 0)),
        6: (adapt.ADDR["MON_CTRL"], adapt.mon_word(1, adapt_cases.CONV_WIN, adapt_cases.CONV_WIN)),
    }
    if held.endswith("masked"):
        writes[0] = (adapt.ADDR["H1"], hi if held.startswith("upper") else lo)
        writes[8] = (adapt.ADDR["ADAPT_MASK"], 1 << adapt.H1)
    set0 = adapt.set_to_coefs(*adapt_cases.reset_set(POST))
    stim = adapt.Stimulus(LANES, POST, 11, adc, np.ones(words, dtype=bool), set0, 0, writes, [], [])
    engine = adapt.Engine(stim, tail=adapt.LAT_MSE + 1)
    engine.h1_held_rule = rule
    result = engine.run()
    mse = result.windows[-1][1] / adapt_target.window_samples()
    final = engine.used[words - 1]
    return int(final[adapt.PLUS1]), int(final[adapt.H1]), mse


def held_table(pool):
    rows = pool.map(held_task, HELD_ROWS)
    reference = {held: mse for (_, held, _), (_, _, mse) in zip(HELD_ROWS, rows) if held.endswith("masked")}
    lines = ["", f"# h1 held on the pulse {list(adapt_cases.PULSE_H1)} x {adapt_cases.PULSE_H1_CODES:.3f} codes, noise"
             f" {adapt_cases.PULSE_H1_NOISE} codes, from the reset set, by limits [-128, {adapt_cases.PULSE_H1_UPPER}]"
             f" (upper) or [{HELD_LOWER}, 127] (lower); c(+1) and h1 after {adapt_cases.CONV_SYMBOLS} symbols, MSE of"
             " the last window (y LSBs squared) and its dB over h1 masked at the limit value",
             f"{'rule':<68s} limit  c(+1)    h1     MSE     dB"]
    for (_, held, label), (plus1, h1, mse) in zip(HELD_ROWS, rows):
        side = held.split()[0]
        excess = 10 * np.log10(mse / reference[f"{side} masked"])
        lines.append(f"{label:<68s} {side:5s} {plus1:6d} {h1:5d} {mse:7.3f} {excess:6.2f}")
    return lines


# RULES OF THE TABLE

# The first row is the rule before this study, the next three the best settings that we found for their kinds.
RULES = [
    Rule("previous", gears=(4, 8, 2048), tap_shift=5, residual=False),
    Rule("sign-error on x(k-1)", gears=(5, 9, 8000), tap_shift=3, residual=False),
    Rule("LMS on x(k-1)", error_bits=4, drop=2, gears=(2, 9, 1024), tap_shift=3, residual=False),
    Rule("LMS on the residual", error_bits=4, drop=2, gears=(6, 8, 4096), tap_shift=3),
    Rule("specified"),
]
SPECIFIED = RULES[-1]
START_LEVELS = (adapt_cases.START_LEVEL_LOW, adapt_cases.START_LEVEL_HIGH, 224)


# TABLES

def row(label, values):
    within = sum(v <= LIMIT_DB for v in values)
    return f"{label:<68s} " + " ".join(f"{v:5.2f}" for v in values) + f"  {within:2d}"


def main(argv=None):
    parser = argparse.ArgumentParser(description="adaptation rules against the MMSE after 2^20 symbols")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--channels", type=int, default=None, help="first channels only")
    parser.add_argument("--write", action="store_true", help="write the study table")
    parser.add_argument("--held", action="store_true", help="only the runs with h1 held at a limit")
    args = parser.parse_args(argv)
    if args.held:
        with Pool(args.jobs) as pool:
            print("\n".join(held_table(pool)))
        return
    channel_set = channels.read()
    count = len(channel_set) if args.channels is None else args.channels
    indices = range(count)
    names = " ".join(f"{c.name:>5s}" for c in channel_set[:count])
    header = f"{'rule':<68s} {names}  in"

    with Pool(args.jobs) as pool:
        floor = dict(pool.map(floor_task, indices))
        results = pool.map(adapt_task, [(i, r, None) for r in RULES for i in indices])
        starts = pool.map(adapt_task, [(i, SPECIFIED, level) for level in START_LEVELS for i in indices])
        held = held_table(pool)

    lines = ["", f"# MSE in dB over the MMSE of the channel file, then the channels within {LIMIT_DB} dB", header,
             row("MMSE set rounded to the formats, not adapted", [floor[i] for i in indices])]
    for rule in RULES:
        rows = sorted((r for r in results if r[1] == rule), key=lambda r: r[0])
        lines.append(row(rule.label(), [r[3] for r in rows]))
    lines += ["", "# the specified rule from a starting L committed before the adaptation, MMSE levels"
              + " ".join(f" {gen_cases.solution(c, POST, 'mmse').level}" for c in channel_set[:count]), header]
    for level in START_LEVELS:
        rows = sorted((r for r in starts if r[2] == level), key=lambda r: r[0])
        lines.append(row(f"starting L {level}", [r[3] for r in rows]))
    lines += held
    print("\n".join(lines))

    if args.write:
        top = [f"# generated by {GENERATOR}, do not edit",
               f"# conv records of the adaptation target, from the reset set, last {1 << adapt_cases.CONV_WIN}-word"
               f" monitor window ending at or before {adapt_cases.CONV_SYMBOLS} symbols; the rounded MMSE set on the"
               f" first {HELD_WORDS} words"]
        TABLE_FILE.write_text("\n".join(top + lines) + "\n")


if __name__ == "__main__":
    main()
