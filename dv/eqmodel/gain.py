import argparse
import sys
import time
from dataclasses import dataclass, replace
from multiprocessing import Pool
from pathlib import Path

import numpy as np
from scipy.stats import norm

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
    import dv.eqmodel  # noqa: F401
    __package__ = "dv.eqmodel"

from . import channels, gen_cases, model

GENERATOR = "dv/eqmodel/gain.py"
TABLE_FILE = channels.CASES / "gain_table.txt"

LANES = 112
POST = 5
LADDER_WORDS = (2000, 4000, 8000, 17858)    # the last is about 2e6 symbols
DFE_ERRORS_WANTED = 200
WIDTHS = ((63, 2), (63, 3), (63, 4), (47, 2), (47, 3), (31, 2), (31, 3), (31, 4))
VARIANTS = tuple(model.Metric(diff_max, shift, rounded=rounded) for rounded in (False, True)
                 for diff_max, shift in WIDTHS)

# TARGETS
MIN_ERRORS = 100
LOSS_LIMIT = 1.10
HALF_H1 = 0.4
HALF_SER = 1e-3
MARGIN_LOSS = 1.05          # a proposed narrower metric keeps this much of the sliding-block allowance
MARGIN_GROWTH = 1.05        # and makes at most this many times the provisional metric's MLSD errors

CONDITIONS = ("nominal", "stress", "ideal")
SETTINGS = ("mmse", "half")
IDEAL_SEED = 4000
IDEAL_LEVEL = 32            # y LSBs
IDEAL_SER = (1e-4, 1e-3, 1e-2)
IDEAL_H1 = {"h03": 38, "h05": 64}


@dataclass
class Row:
    channel: str
    condition: str
    setting: str
    loss_db: float
    h1: float
    symbols: int
    dfe: int
    variant: str
    bm_bits: int
    pm_bits: int
    mlsd: int
    viterbi: int

    def line(self):
        return (f"{self.channel} {self.condition} {self.setting} {self.loss_db:.2f} {self.h1:.4f} {self.symbols}"
                f" {self.dfe} {self.variant} {self.bm_bits} {self.pm_bits} {self.mlsd} {self.viterbi}")

    @classmethod
    def parse(cls, line):
        f = line.split()
        return cls(f[0], f[1], f[2], float(f[3]), float(f[4]), int(f[5]), int(f[6]), f[7], int(f[8]), int(f[9]),
                   int(f[10]), int(f[11]))


def variant_by_label(label):
    for v in VARIANTS:
        if v.label() == label:
            return v
    raise KeyError(label)


# MEASUREMENT

def score(y, sent, level, post, code, variants):
    """Symbol errors of the DFE and of each metric's MLSD and Viterbi, first and last word not counted."""
    words = y.shape[0]
    valid = np.ones(words, dtype=bool)
    levels = np.full(words, level, dtype=np.int64)
    posts = np.full(words, post, dtype=np.int64)
    dec = model.dfe(y, valid, levels, posts, code)["dec"]
    dfe = int(np.count_nonzero(dec[1:-1] != sent[1:-1]))
    y_padded = np.zeros((words + 2, LANES), dtype=np.int64)
    y_padded[1:-1] = y
    result = []
    for metric in variants:
        mlsd = model.mlsd(y_padded, levels, posts, LANES, metric)
        path = model.viterbi(y.reshape(-1), level, post, metric).reshape(words, LANES)
        result.append((metric, int(np.count_nonzero(mlsd[1:-1] != sent[1:-1])),
                       int(np.count_nonzero(path[1:-1] != sent[1:-1]))))
    return dfe, result


def channel_record(chan, solution, words):
    levels, adc = channels.record(chan, words * LANES)
    schedule = model.Schedule.constant(words, solution.taps, solution.level, solution.h1)
    out = model.run(adc.reshape(words, LANES), np.ones(words, dtype=bool), schedule, 0, LANES, with_mlsd=False)
    return out["y"], levels.reshape(words, LANES)


def ideal_record(index, h1, words):
    """Exact partial response L*(a(k) + h1*a(k-1)) with white Gaussian noise, no channel or FFE."""
    rng = np.random.default_rng([IDEAL_SEED, index, h1])
    levels = rng.integers(0, 4, (words, LANES))
    a = (2 * levels - 3).reshape(-1)
    before = np.concatenate([[-3], a[:-1]])
    post = int(model.postcursor(IDEAL_LEVEL * model.LEVEL_ONE, h1)) / model.LEVEL_ONE
    sigma = IDEAL_LEVEL / norm.isf(IDEAL_SER[index] / 1.5)
    y = np.round(IDEAL_LEVEL * a + post * before + sigma * rng.standard_normal(a.size)).astype(np.int64)
    return np.clip(y, model.Y_MIN, model.Y_MAX).reshape(words, LANES), levels


def measure(index, condition, setting, variants=VARIANTS, ladder=LADDER_WORDS):
    if condition == "ideal":
        h1 = IDEAL_H1[setting]
        level, name, loss = IDEAL_LEVEL * model.LEVEL_ONE, f"id{index + 1}", 0.0
        make = lambda words: ideal_record(index, h1, words)  # noqa: E731
    else:
        chan = channels.read()[index]
        if condition == "stress":
            chan = chan.stressed()
            solution = gen_cases.solution(chan, POST, "stress_" + setting)
        else:
            solution = gen_cases.solution(chan, POST, setting)
        h1, level, name, loss = solution.h1, solution.level, chan.name, chan.loss_db
        make = lambda words: channel_record(chan, solution, words)  # noqa: E731
    post = int(model.postcursor(level, h1))
    code = gen_cases.code_of(channels.Solution(POST, setting, [], level, h1, 0.0, 0.0, 0.0))

    for words in ladder:
        y, sent = make(words)
        dfe, _ = score(y, sent, level, post, code, ())
        if dfe >= DFE_ERRORS_WANTED:
            break
    dfe, result = score(y, sent, level, post, code, variants)
    symbols = (words - 2) * LANES
    return [Row(name, condition, setting, loss, h1 / model.H1_ONE, symbols, dfe, metric.label(), metric.bm_bits,
                metric.pm_bits, mlsd, viterbi) for metric, mlsd, viterbi in result]


# TARGET CHECKS

def check(rows):
    """Failures of the sliding-block loss and MLSD gain targets, and the count of records each applies to."""
    failures = []
    applied = {"loss": 0, "gain": 0, "half": 0}
    for r in rows:
        if r.viterbi >= MIN_ERRORS:
            applied["loss"] += 1
            if r.mlsd > LOSS_LIMIT * r.viterbi:
                failures.append(f"{r.channel} {r.condition} {r.setting} {r.variant}: loss {r.mlsd}/{r.viterbi}")
        if r.dfe >= MIN_ERRORS:
            applied["gain"] += 1
            if r.mlsd > r.dfe:
                failures.append(f"{r.channel} {r.condition} {r.setting} {r.variant}: gain {r.mlsd}/{r.dfe}")
            if r.h1 >= HALF_H1 and r.dfe <= HALF_SER * r.symbols:
                applied["half"] += 1
                if 2 * r.mlsd > r.dfe:
                    failures.append(f"{r.channel} {r.condition} {r.setting} {r.variant}: half {r.mlsd}/{r.dfe}")
    return failures, applied


def margin_failures(rows, reference_rows):
    """Where a variant leaves the margin: loss above MARGIN_LOSS, or MLSD errors grown past MARGIN_GROWTH."""
    reference = {(r.channel, r.condition, r.setting): r for r in reference_rows}
    failures = []
    for r in rows:
        base = reference[(r.channel, r.condition, r.setting)]
        base_loss_ok = base.mlsd <= MARGIN_LOSS * base.viterbi
        if r.viterbi >= MIN_ERRORS and base_loss_ok and r.mlsd > MARGIN_LOSS * r.viterbi:
            failures.append(f"{r.channel} {r.condition} {r.setting}: loss {r.mlsd}/{r.viterbi}")
        if base.mlsd >= MIN_ERRORS and r.mlsd > MARGIN_GROWTH * base.mlsd:
            failures.append(f"{r.channel} {r.condition} {r.setting}: growth {r.mlsd}/{base.mlsd}")
    return failures


def unchanged_by_rounding(rows, variant):
    """Whether the rounded variant makes exactly the MLSD and Viterbi errors of its quarter-LSB twin."""
    if not variant.rounded:
        return True
    twin = replace(variant, rounded=False).label()
    quarter = {(r.channel, r.condition, r.setting): (r.mlsd, r.viterbi) for r in rows if r.variant == twin}
    return all(quarter[(r.channel, r.condition, r.setting)] == (r.mlsd, r.viterbi)
               for r in rows if r.variant == variant.label())


def choose(rows):
    """Narrowest variant that fails no target the provisional metric meets and keeps the margin.

    Candidates are ordered by path metric bits, then branch metric bits, then the wider saturation, and
    a target rounded to whole y LSBs comes before the quarter-LSB one of the same widths, but only where
    it changes no record's counts."""
    by_variant = {v.label(): [r for r in rows if r.variant == v.label()] for v in VARIANTS}
    provisional = by_variant[model.PROVISIONAL.label()]
    allowed = {key_of(f) for f in check(provisional)[0]}
    passing = []
    for v in VARIANTS:
        failures, _ = check(by_variant[v.label()])
        if (all(key_of(f) in allowed for f in failures) and not margin_failures(by_variant[v.label()], provisional)
                and unchanged_by_rounding(rows, v)):
            passing.append(v)
    return min(passing or [model.PROVISIONAL], key=lambda v: (v.pm_bits, v.bm_bits, -v.diff_max, not v.rounded))


def key_of(failure):
    record, what = failure.split(": ")
    fields = record.split()
    return (fields[0], fields[1], fields[2], what.split()[0])


# TABLE

def read_table(path=TABLE_FILE):
    rows, chosen = [], None
    for line in Path(path).read_text().splitlines():
        if line.startswith("# chosen "):
            chosen = line.split()[2]
        if not line.strip() or line.startswith("#"):
            continue
        rows.append(Row.parse(line))
    return rows, chosen


def summary(rows):
    lines = []
    provisional = [r for r in rows if r.variant == model.PROVISIONAL.label()]
    for v in VARIANTS:
        own = [r for r in rows if r.variant == v.label()]
        failures, applied = check(own)
        margin = margin_failures(own, provisional)
        lines.append(f"# {v.label()}: bm {v.bm_bits} bits, pm {v.pm_bits} bits, mlsd errors {sum(r.mlsd for r in own)},"
                     f" viterbi errors {sum(r.viterbi for r in own)}, records under loss {applied['loss']},"
                     f" gain {applied['gain']}, half {applied['half']}, target failures {len(failures)},"
                     f" margin failures {len(margin)}"
                     + ("" if unchanged_by_rounding(rows, v) else ", counts changed by rounding"))
    return lines


def write_table(rows, chosen, path=TABLE_FILE):
    lines = [
        f"# generated by {GENERATOR}, do not edit",
        f"# lanes {LANES}, FFE_POST {POST}, record ladder {' '.join(str(w) for w in LADDER_WORDS)} words, stop at"
        f" {DFE_ERRORS_WANTED} DFE errors, first and last word not counted",
        f"# targets: loss mlsd <= {LOSS_LIMIT} viterbi where viterbi >= {MIN_ERRORS}; gain mlsd <= dfe where dfe >="
        f" {MIN_ERRORS}, 2 mlsd <= dfe where also h1 >= {HALF_H1} and dfe/symbols <= {HALF_SER:g}",
        f"# margin for a narrower metric: mlsd <= {MARGIN_LOSS} viterbi, mlsd <= {MARGIN_GROWTH} times the"
        f" provisional metric's; a target rounded to whole y LSBs only where it changes no record's counts",
    ]
    lines += summary(rows)
    lines.append(f"# chosen {chosen.label() if chosen else 'none'}")
    lines.append("# channel condition set loss_db h1 symbols dfe_errors variant bm_bits pm_bits mlsd_errors"
                 " viterbi_errors")
    lines += [r.line() for r in rows]
    Path(path).write_text("\n".join(lines) + "\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description="measure the MLSD metric variants on the channel set")
    parser.add_argument("--out", default=str(TABLE_FILE))
    parser.add_argument("--jobs", type=int, default=6)
    args = parser.parse_args(argv)
    started = time.time()
    count = len(channels.read())
    tasks = [(i, c, s) for c in CONDITIONS[:2] for i in range(count) for s in SETTINGS]
    tasks += [(i, "ideal", s) for i in range(len(IDEAL_SER)) for s in IDEAL_H1]
    tasks.sort(key=lambda t: (t[1] != "nominal", t[1] == "ideal", -t[0]))
    with Pool(args.jobs) as pool:
        results = pool.starmap(measure, tasks)
    ranked = sorted(tasks, key=lambda t: (CONDITIONS.index(t[1]), t[0], t[2]))
    order = {t: n for n, t in enumerate(ranked)}
    rows = [r for _, result in sorted(zip(tasks, results), key=lambda p: order[p[0]]) for r in result]
    chosen = choose(rows)
    write_table(rows, chosen, args.out)
    for line in summary(rows):
        print(line)
    print(f"chosen {chosen.label() if chosen else 'none'}, {time.time() - started:.0f} s")


if __name__ == "__main__":
    main()
