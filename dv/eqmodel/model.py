import re
from dataclasses import dataclass
from pathlib import Path

import numpy as np

INCLUDE = Path(__file__).resolve().parents[2] / "rtl" / "include"


# SHARED CONSTANTS

def _sized(text):
    match = re.fullmatch(r"(\d+)'([hdb])([0-9a-fA-F_]+)", text)
    base = {"h": 16, "d": 10, "b": 2}[match.group(2)]
    return int(match.group(1)), int(match.group(3).replace("_", ""), base)


def _literal(text):
    text = text.strip()
    if text.startswith("{"):
        value = 0
        for part in text.strip("{}").split(","):
            width, number = _sized(part.strip())
            value = (value << width) | number
        return value
    if "'" in text:
        return _sized(text)[1]
    return int(text)


def read_include(name):
    """Every localparam of an include file whose value is a literal or a concatenation of literals."""
    values = {}
    for line in (INCLUDE / name).read_text().splitlines():
        match = re.match(r"\s*localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", line)
        if not match:
            continue
        text = match.group(2).strip()
        try:
            values[match.group(1)] = _literal(text)
        except (AttributeError, ValueError, KeyError):
            # sums and products of earlier names
            if re.fullmatch(r"[\w\s+\-*()]+", text):
                values[match.group(1)] = eval(text, {"__builtins__": {}}, dict(values))
    return values


DEFS = read_include("beq_defs.vh")
REGS = read_include("beq_regs.vh")

# FORMATS
ADC_BITS = DEFS["BEQ_ADC_W"]
ADC_MIN, ADC_MAX = -(1 << (ADC_BITS - 1)), (1 << (ADC_BITS - 1)) - 1
TAP_BITS = DEFS["BEQ_COEF_W"]
TAP_MIN, TAP_MAX = -(1 << (TAP_BITS - 1)), (1 << (TAP_BITS - 1)) - 1
TAP_ONE = 1 << DEFS["BEQ_COEF_FRAC"]
LEVEL_BITS = DEFS["BEQ_LEVEL_W"]
LEVEL_MIN, LEVEL_MAX = 0, (1 << LEVEL_BITS) - 1
LEVEL_FRAC = DEFS["BEQ_LEVEL_FRAC"]
LEVEL_ONE = 1 << LEVEL_FRAC             # L, P, z and e in quarters of a y LSB
H1_BITS = DEFS["BEQ_H1_W"]
H1_MIN, H1_MAX = -(1 << (H1_BITS - 1)), (1 << (H1_BITS - 1)) - 1
H1_ONE = 1 << DEFS["BEQ_H1_FRAC"]
CODE_MIN, CODE_MAX = -(1 << (DEFS["BEQ_CODE_W"] - 1)), (1 << (DEFS["BEQ_CODE_W"] - 1)) - 1
THR_SHIFT = DEFS["BEQ_THR_SHIFT"]
PRE = DEFS["BEQ_FFE_PRE"]
Y_SHIFT = DEFS["BEQ_Y_SHIFT"]
Y_MIN, Y_MAX = -(1 << (DEFS["BEQ_Y_W"] - 1)), (1 << (DEFS["BEQ_Y_W"] - 1)) - 1
STATES = DEFS["BEQ_STATES"]
AMPLITUDE = np.array([-3, -1, 1, 3], dtype=np.int64)

RESET_LEVEL = DEFS["BEQ_LEVEL_RESET"]
RESET_H1 = DEFS["BEQ_H1_RESET"]


def reset_taps(post):
    taps = [0] * (PRE + 1 + post)
    taps[PRE] = TAP_ONE
    return taps


@dataclass(frozen=True)
class Metric:
    diff_max: int = 63
    shift: int = 4
    block: int = 16
    warmup: int = 8
    depth: int = 8
    rounded: bool = False   # compare in whole y LSBs against the target rounded half up

    @property
    def window(self):
        return self.warmup + self.block + self.depth

    @property
    def bm_max(self):
        return (self.diff_max * self.diff_max) >> self.shift

    @property
    def bm_bits(self):
        return int(self.bm_max).bit_length()

    @property
    def pm_bits(self):
        return int(self.window * self.bm_max).bit_length()

    def label(self):
        return f"sat{self.diff_max}_shift{self.shift}" + ("_rounded" if self.rounded else "")


# The plan's starting point, kept as the margin reference of the gain table
PROVISIONAL = Metric(shift=2)

# The metric of the specification, the narrowest the gain table allows
SPEC = Metric()


@dataclass
class Schedule:
    """Coefficient set of every word, taps (W, NTAPS), level (W,), h1 (W,)."""
    taps: np.ndarray
    level: np.ndarray
    h1: np.ndarray

    @classmethod
    def from_sets(cls, words, sets):
        """sets: list of (first word, taps, level, h1), first word 0 first."""
        assert sets and sets[0][0] == 0
        ntaps = len(sets[0][1])
        taps = np.zeros((words, ntaps), dtype=np.int64)
        level = np.zeros(words, dtype=np.int64)
        h1 = np.zeros(words, dtype=np.int64)
        for n, (first, t, l, h) in enumerate(sets):
            last = sets[n + 1][0] if n + 1 < len(sets) else words
            taps[first:last] = t
            level[first:last] = l
            h1[first:last] = h
        return cls(taps, level, h1)

    @classmethod
    def constant(cls, words, taps, level, h1):
        return cls.from_sets(words, [(0, taps, level, h1)])

    def padded(self):
        """One word of the first set in front and one of the last set behind."""
        return Schedule(np.concatenate([self.taps[:1], self.taps, self.taps[-1:]]),
                        np.concatenate([self.level[:1], self.level, self.level[-1:]]),
                        np.concatenate([self.h1[:1], self.h1, self.h1[-1:]]))


# FFE

def ffe(adc, valid, taps):
    """Equalized samples y (W, lanes) of ADC words adc (W, lanes) with taps (W, NTAPS) per word."""
    adc = np.asarray(adc, dtype=np.int64)
    words, lanes = adc.shape
    post = taps.shape[1] - PRE - 1
    x = np.where(np.asarray(valid, dtype=bool)[:, None], adc, 0).reshape(-1)
    count = x.size
    padded = np.concatenate([np.zeros(post, dtype=np.int64), x, np.zeros(PRE, dtype=np.int64)])
    coef = np.repeat(np.asarray(taps, dtype=np.int64), lanes, axis=0)
    total = np.zeros(count, dtype=np.int64)
    for j in range(-PRE, post + 1):
        start = post - j
        total += coef[:, j + PRE] * padded[start:start + count]
    y = np.clip((total + (1 << (Y_SHIFT - 1))) >> Y_SHIFT, Y_MIN, Y_MAX)
    return y.reshape(words, lanes)


def postcursor(level, h1):
    level = np.asarray(level, dtype=np.int64)
    h1 = np.asarray(h1, dtype=np.int64)
    return (level * h1 + (H1_ONE >> 1)) >> DEFS["BEQ_H1_FRAC"]


# DFE

def compose_scan(maps):
    """Inclusive scan of per-symbol maps (N, 4): row k becomes maps[k] after ... after maps[0]."""
    result = maps.copy()
    offset = 1
    while offset < len(result):
        result[offset:] = np.take_along_axis(result[offset:], result[:-offset], axis=1)
        offset *= 2
    return result


def dfe(y, valid, level, post, code, thr_en=1, previous=0):
    """DFE decisions, error bits and error signs of words y (W, lanes); level and post per word, in quarter LSBs.

    Invalid words keep the previous decision and give zero outputs."""
    y = np.asarray(y, dtype=np.int64)
    words, lanes = y.shape
    valid_sym = np.repeat(np.asarray(valid, dtype=bool), lanes)
    ys = y.reshape(-1)
    ls = np.repeat(np.asarray(level, dtype=np.int64), lanes)
    ps = np.repeat(np.asarray(post, dtype=np.int64), lanes)

    z_all = LEVEL_ONE * ys[:, None] - ps[:, None] * AMPLITUDE[None, :]
    maps = ((z_all >= -2 * ls[:, None]).astype(np.int8) + (z_all >= 0) + (z_all >= 2 * ls[:, None])).astype(np.int8)
    identity = np.arange(STATES, dtype=np.int8)
    maps[~valid_sym] = identity
    chain = compose_scan(maps)[:, previous]

    before = np.concatenate([[previous], chain[:-1]]).astype(np.int64)
    z = LEVEL_ONE * ys - ps * AMPLITUDE[before]
    dec = chain.astype(np.int64)
    e = z - ls * AMPLITUDE[dec]
    esign = (e < 0).astype(np.int64)
    err = ((z > (int(code) << THR_SHIFT)) & bool(thr_en)).astype(np.int64)
    keep = valid_sym.astype(np.int64)
    shape = (words, lanes)
    return {
        "dec": (dec * keep).reshape(shape),
        "err": (err * keep).reshape(shape),
        "esign": (esign * keep).reshape(shape),
        "z": z.reshape(shape),
        "e": e.reshape(shape),
        "last": int(chain[-1]) if len(chain) else previous,
    }


# VITERBI STEPS

def branch_metrics(y, level, post, metric):
    """Branch metric (..., p, q) of samples y (...) with per-sample level and post in quarter LSBs."""
    y = np.asarray(y, dtype=np.int64)
    level = np.asarray(level, dtype=np.int64)
    post = np.asarray(post, dtype=np.int64)
    target = level[..., None, None] * AMPLITUDE[None, :] + post[..., None, None] * AMPLITUDE[:, None]
    if metric.rounded:
        rounded = (target + (LEVEL_ONE >> 1)) >> LEVEL_FRAC
        e = np.minimum(np.abs(y[..., None, None] - rounded), metric.diff_max).astype(np.int32)
        return (e * e) >> metric.shift
    e = np.minimum(np.abs(LEVEL_ONE * y[..., None, None] - target), metric.diff_max << LEVEL_FRAC).astype(np.int32)
    return (e * e) >> (metric.shift + 2 * LEVEL_FRAC)


def acs(metrics, bm):
    """One add-compare-select step over a batch: metrics (N, 4), bm (N, 4, 4)."""
    best = metrics[:, 0, None] + bm[:, 0]
    survivor = np.zeros(best.shape, dtype=np.int8)
    for p in range(1, STATES):
        candidate = metrics[:, p, None] + bm[:, p]
        better = candidate < best
        best = np.where(better, candidate, best)
        survivor[better] = p
    return best, survivor


def windows(y, level, post, metric=SPEC):
    """Path states (N, S) of independent windows y (N, S), each with its own level and post (N,)."""
    y = np.asarray(y, dtype=np.int64)
    count, steps = y.shape
    metrics = np.zeros((count, STATES), dtype=np.int64)
    survivors = np.zeros((count, steps, STATES), dtype=np.int8)
    for s in range(steps):
        bm = branch_metrics(y[:, s], level, post, metric)
        metrics, survivors[:, s] = acs(metrics, bm)
    state = np.argmin(metrics, axis=1)
    path = np.zeros((count, steps), dtype=np.int64)
    rows = np.arange(count)
    for s in range(steps - 1, -1, -1):
        path[:, s] = state
        state = survivors[rows, s, state]
    return path, metrics


def mlsd(y_padded, level, post, lanes, metric=SPEC):
    """MLSD decisions (W, lanes) of the words between one padding word in front and one behind.

    y_padded is (W + 2, lanes) and level, post are those of the W decided words."""
    y_padded = np.asarray(y_padded, dtype=np.int64)
    words = y_padded.shape[0] - 2
    blocks = lanes // metric.block
    flat = y_padded.reshape(-1)
    start = lanes + metric.block * np.arange(words * blocks) - metric.warmup
    assert start[0] >= 0 and start[-1] + metric.window <= flat.size
    index = start[:, None] + np.arange(metric.window)[None, :]
    word = np.repeat(np.arange(words), blocks)
    path, _ = windows(flat[index], np.asarray(level)[word], np.asarray(post)[word], metric)
    decided = path[:, metric.warmup:metric.warmup + metric.block]
    return decided.reshape(words, lanes)


def viterbi(y, level, post, metric=SPEC, chunk=2048):
    """Whole-record Viterbi states of the sample sequence y with per-sample level and post.

    The record is cut into chunks only to vectorise: chunk transfer matrices give the exact state
    metrics at every chunk start, the chunks then run their add-compare-select steps side by side,
    and the traceback is joined chunk by chunk, so the result is that of one serial pass. Zero
    branch metrics pad the last chunk because a step with all metrics equal keeps the best final
    state and its tie rule."""
    y = np.asarray(y, dtype=np.int64)
    count = y.size
    if count == 0:
        return np.zeros(0, dtype=np.int64)
    chunk = max(1, min(chunk, count))
    chunks = -(-count // chunk)
    total = chunks * chunk
    bm = np.zeros((total, STATES, STATES), dtype=np.int32)
    level = np.broadcast_to(np.asarray(level, dtype=np.int64), y.shape)
    post = np.broadcast_to(np.asarray(post, dtype=np.int64), y.shape)
    for first in range(0, count, 1 << 18):
        last = min(count, first + (1 << 18))
        bm[first:last] = branch_metrics(y[first:last], level[first:last], post[first:last], metric)
    bm = np.ascontiguousarray(bm.reshape(chunks, chunk, STATES, STATES).transpose(1, 0, 2, 3))

    # CHUNK TRANSFER MATRICES
    transfer = bm[0].astype(np.int64)
    for s in range(1, chunk):
        step = bm[s]
        best = transfer[:, :, 0, None] + step[:, None, 0, :]
        for r in range(1, STATES):
            np.minimum(best, transfer[:, :, r, None] + step[:, None, r, :], out=best)
        transfer = best

    # STATE METRICS AT CHUNK STARTS
    start = np.zeros((chunks, STATES), dtype=np.int64)
    for c in range(1, chunks):
        start[c] = np.min(start[c - 1][:, None] + transfer[c - 1], axis=0)

    # SURVIVORS
    metrics = start
    survivors = np.zeros((chunk, chunks, STATES), dtype=np.int8)
    for s in range(chunk):
        metrics, survivors[s] = acs(metrics, bm[s])
    best = int(np.argmin(metrics[-1]))

    # TRACEBACK
    select = np.zeros((chunk, chunks, STATES), dtype=np.int8)
    current = np.tile(np.arange(STATES, dtype=np.int8), (chunks, 1))
    for s in range(chunk - 1, -1, -1):
        select[s] = current
        current = np.take_along_axis(survivors[s], current.astype(np.int64), axis=1)
    path = np.zeros((chunks, chunk), dtype=np.int64)
    end = best
    for c in range(chunks - 1, -1, -1):
        path[c] = select[:, c, end]
        end = int(survivors[0, c, path[c, 0]])
    return path.reshape(-1)[:count]


# WHOLE BLOCK

def run(adc, valid, schedule, code, lanes=None, metric=SPEC, thr_en=1, with_mlsd=True):
    """Every output of a stream: adc (W, lanes), valid (W,), the coefficient set of every word.

    The stream is taken to follow words of zero samples that use the first set, and to be followed
    by one such word of the last set, so the first and last windows have their neighbours."""
    adc = np.asarray(adc, dtype=np.int64)
    words = adc.shape[0]
    lanes = adc.shape[1] if lanes is None else lanes
    valid = np.asarray(valid, dtype=bool)
    padded = schedule.padded()
    adc_padded = np.zeros((words + 2, lanes), dtype=np.int64)
    adc_padded[1:-1] = adc
    valid_padded = np.concatenate([[False], valid, [False]])
    y_padded = ffe(adc_padded, valid_padded, padded.taps)
    post = postcursor(schedule.level, schedule.h1)
    out = dfe(y_padded[1:-1], valid, schedule.level, post, code, thr_en)
    out["y"] = y_padded[1:-1]
    out["post"] = post
    if with_mlsd:
        dec = mlsd(y_padded, schedule.level, post, lanes, metric)
        out["mlsd"] = np.where(valid[:, None], dec, 0)
    return out
