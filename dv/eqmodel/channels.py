import argparse
import sys
from multiprocessing import Pool
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
from scipy.stats import norm

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
    import dv.eqmodel  # noqa: F401
    __package__ = "dv.eqmodel"

from . import model

ROOT = Path(__file__).resolve().parents[2]
if str(ROOT) not in sys.path:
    sys.path.append(str(ROOT))

from dv.model import channel as lt_channel  # noqa: E402
from dv.model import frontend  # noqa: E402

GENERATOR = "dv/eqmodel/channels.py"
CASES = ROOT / "dv" / "tests" / "cases" / "eq"
CHANNELS_FILE = CASES / "channels.txt"
GRID_FILE = ROOT / "dv" / "tests" / "cases" / "climb" / "grid.txt"

FRONT_LANES = lt_channel.LANES
OUTER_CODE = 48             # ADC code of the outer level, three quarters of full scale
SYMBOL_BLOCK = 64 * FRONT_LANES
NOISE_SEED = 1000
SYMBOL_SEED = 2000
SOLVE_SEED = 3000
SOLVE_SYMBOLS = 1 << 18
POSTS = (2, 5, 8)
HALF = 0.5
STRESS_POST = 5
STRESS_SER_FIRST = 1e-4     # DFE symbol error ratio aimed at on the first channel of the noise-stressed copy
STRESS_SER_LAST = 1e-2


@dataclass
class Solution:
    post: int
    kind: str               # "mmse" with h1 solved, "half" with h1 = 0.5
    taps: list
    level: int
    h1: int
    mse: float
    level_float: float
    h1_float: float


@dataclass
class EqChannel:
    index: int
    front: lt_channel.Channel
    loss_db: float
    partner: tuple
    main_cursor: int
    stress_noise_mul: int = 0
    solutions: list = field(default_factory=list)

    @property
    def name(self):
        return self.front.name

    def stressed(self):
        """The same channel with the Gaussian noise of its stressed copy."""
        front = lt_channel.Channel(name=self.front.name, pulse_pre=self.front.pulse_pre, pulse=self.front.pulse,
                                   xtalk=self.front.xtalk, noise_mul=self.stress_noise_mul,
                                   xtalk_offset=self.front.xtalk_offset)
        return EqChannel(self.index, front, self.loss_db, self.partner, self.main_cursor, self.stress_noise_mul,
                         self.solutions)

    def solution(self, post, kind):
        for s in self.solutions:
            if s.post == post and s.kind == kind:
                return s
        raise KeyError((self.name, post, kind))


def partner_optimum():
    settings = {}
    for line in GRID_FILE.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        settings[fields[0]] = tuple(int(v) for v in fields[3:7])
    return settings


# SYMBOLS AND ADC RECORDS

def symbols(seed, count):
    """Level indices of a record, drawn in fixed blocks so a shorter record is a prefix of a longer one."""
    blocks = -(-count // SYMBOL_BLOCK)
    out = [np.random.default_rng([seed, b]).integers(0, 4, SYMBOL_BLOCK) for b in range(blocks)]
    return np.concatenate(out)[:count].astype(np.int64)


def quantize(samples, main_cursor):
    """ADC codes of front-end samples, gain putting the outer level at OUTER_CODE, round half up."""
    scale = OUTER_CODE // 3
    codes = (2 * scale * np.asarray(samples, dtype=np.int64) + main_cursor) // (2 * main_cursor)
    return np.clip(codes, model.ADC_MIN, model.ADC_MAX)


def adc_record(chan, levels, noise_seed):
    """ADC codes of the symbol sequence levels (flat), the partner at its optimum."""
    count = levels.size
    words = -(-count // FRONT_LANES) + 1
    padded = np.zeros(words * FRONT_LANES, dtype=np.int64)
    padded[:count] = levels
    coefs = np.tile(np.asarray(chan.partner, dtype=np.int64), (words, 1))
    samples = frontend.samples(chan.front, padded.reshape(words, FRONT_LANES), coefs, noise_seed)
    return quantize(samples.reshape(-1)[:count], chan.main_cursor)


def record(chan, count, symbol_seed=None, noise_seed=None):
    symbol_seed = SYMBOL_SEED + chan.index if symbol_seed is None else symbol_seed
    noise_seed = NOISE_SEED + chan.index if noise_seed is None else noise_seed
    levels = symbols(symbol_seed, count)
    return levels, adc_record(chan, levels, noise_seed)


# MMSE

def solve(levels, adc, post, h1_fixed=None):
    """Floating-point MMSE taps (main 1.0), level and h1 for the target L*(a(k) + h1*a(k-1))."""
    x = np.asarray(adc, dtype=np.float64)
    a = 2.0 * np.asarray(levels, dtype=np.float64) - 3.0
    edge = max(model.PRE, post) + 1
    k = np.arange(edge, x.size - edge)
    columns = [-2.0 * x[k - j] for j in range(-model.PRE, post + 1) if j != 0]
    if h1_fixed is None:
        columns += [a[k], a[k - 1]]
    else:
        columns += [a[k] + h1_fixed * a[k - 1]]
    matrix = np.stack(columns, axis=1)
    response = 2.0 * x[k]
    fit, *_ = np.linalg.lstsq(matrix, response, rcond=None)
    mse = float(np.mean((response - matrix @ fit) ** 2))
    taps = list(fit[:model.PRE]) + [1.0] + list(fit[model.PRE:model.PRE + post])
    level = float(fit[model.PRE + post])
    h1 = float(fit[model.PRE + post + 1] / level) if h1_fixed is None else h1_fixed
    return taps, level, h1, mse


def quantized(post, kind, taps, level, h1, mse):
    return Solution(
        post=post,
        kind=kind,
        taps=[int(np.clip(round(t * model.TAP_ONE), model.TAP_MIN, model.TAP_MAX)) for t in taps],
        level=int(np.clip(round(level * model.LEVEL_ONE), model.LEVEL_MIN, model.LEVEL_MAX)),
        h1=int(np.clip(round(h1 * model.H1_ONE), model.H1_MIN, model.H1_MAX)),
        mse=mse,
        level_float=level,
        h1_float=h1,
    )


def stress_noise(chan, nominal):
    """Noise multiplier that brings the DFE symbol error ratio near the stressed copy's aim.

    PAM4 slices make about 1.5 Q(L / sigma) errors, sigma of the error in y LSBs. The added ADC noise
    reaches y through the FFE taps, twice its ADC value."""
    count = lt_channel.CHANNELS - 1
    ratio = STRESS_SER_FIRST * (STRESS_SER_LAST / STRESS_SER_FIRST) ** (chan.index / count)
    sigma_y = nominal.level_float / norm.isf(ratio / 1.5)
    gain = sum((t / model.TAP_ONE) ** 2 for t in nominal.taps)
    extra_adc = np.sqrt(max(sigma_y ** 2 - nominal.mse, 0.0) / (4 * gain))
    extra = extra_adc * chan.main_cursor * 3 / OUTER_CODE
    return int(round(np.hypot(chan.front.noise_mul, extra / lt_channel.noise_sigma(1))))


def build(index, partners=None):
    partners = partner_optimum() if partners is None else partners
    front = lt_channel.generate(index)
    partner = partners[front.name]
    main_cursor = int(frontend.main_cursors(front, [partner])[0])
    chan = EqChannel(index, front, lt_channel.nyquist_loss(index), partner, main_cursor)
    levels = symbols(SOLVE_SEED + index, SOLVE_SYMBOLS)
    adc = adc_record(chan, levels, SOLVE_SEED + index)
    for post in POSTS:
        chan.solutions.append(quantized(post, "mmse", *solve(levels, adc, post)))
        chan.solutions.append(quantized(post, "half", *solve(levels, adc, post, HALF)))

    chan.stress_noise_mul = stress_noise(chan, chan.solution(STRESS_POST, "mmse"))
    adc = adc_record(chan.stressed(), levels, SOLVE_SEED + index)
    chan.solutions.append(quantized(STRESS_POST, "stress_mmse", *solve(levels, adc, STRESS_POST)))
    chan.solutions.append(quantized(STRESS_POST, "stress_half", *solve(levels, adc, STRESS_POST, HALF)))
    return chan


# CHANNEL FILE

def write(channels, path=CHANNELS_FILE):
    lines = [
        f"# generated by {GENERATOR}, do not edit",
        f"# Bataan-LT channel generator, partner at its grid optimum, ADC outer level at {OUTER_CODE} codes",
        f"# MMSE on {SOLVE_SYMBOLS} symbols: taps c(-2)..c(+post) in 1/{model.TAP_ONE}, level in 1/{model.LEVEL_ONE}"
        f" y LSB, h1 in 1/{model.H1_ONE}, mse in y LSBs squared",
        f"# stress: the same channel with its Gaussian noise raised to stress_noise_mul, aimed at DFE symbol error"
        f" ratios {STRESS_SER_FIRST:g} (first) to {STRESS_SER_LAST:g} (last), log-spaced",
    ]
    for chan in channels:
        f = chan.front
        lines += [
            f"channel {f.name}",
            f"loss_db {chan.loss_db:.2f}",
            "partner " + " ".join(str(v) for v in chan.partner),
            f"main_cursor {chan.main_cursor}",
            f"pulse_pre {f.pulse_pre}",
            "pulse " + " ".join(str(v) for v in f.pulse),
            "xtalk " + " ".join(str(v) for v in f.xtalk),
            f"xtalk_offset {f.xtalk_offset}",
            f"noise_mul {f.noise_mul}",
            f"stress_noise_mul {chan.stress_noise_mul}",
        ]
        for s in chan.solutions:
            lines.append(f"solution {s.post} {s.kind} taps " + " ".join(str(t) for t in s.taps)
                         + f" level {s.level} h1 {s.h1} mse {s.mse:.3f} level_float {s.level_float:.4f}"
                         f" h1_float {s.h1_float:.4f}")
    Path(path).write_text("\n".join(lines) + "\n")


def read(path=CHANNELS_FILE):
    channels = []
    current = None
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        key, values = fields[0], fields[1:]
        if key == "channel":
            current = {"name": values[0], "solutions": [], "xtalk": []}
            channels.append(current)
        elif key in ("pulse", "xtalk", "partner"):
            current[key] = [int(v) for v in values]
        elif key == "loss_db":
            current[key] = float(values[0])
        elif key == "solution":
            post, kind = int(values[0]), values[1]
            taps = [int(v) for v in values[3:3 + post + 3]]
            rest = dict(zip(values[3 + post + 3::2], values[4 + post + 3::2]))
            current["solutions"].append(Solution(post, kind, taps, int(rest["level"]), int(rest["h1"]),
                                                 float(rest["mse"]), float(rest["level_float"]),
                                                 float(rest["h1_float"])))
        else:
            current[key] = int(values[0])
    result = []
    for index, c in enumerate(channels):
        front = lt_channel.Channel(name=c["name"], pulse_pre=c["pulse_pre"], pulse=c["pulse"], xtalk=c["xtalk"],
                                   noise_mul=c["noise_mul"], xtalk_offset=c["xtalk_offset"])
        result.append(EqChannel(index, front, c["loss_db"], tuple(c["partner"]), c["main_cursor"],
                                c["stress_noise_mul"], c["solutions"]))
    return result


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the Bataan-EQ channel set and its MMSE solutions")
    parser.add_argument("--out", default=str(CHANNELS_FILE))
    args = parser.parse_args(argv)
    partners = partner_optimum()
    with Pool(min(6, lt_channel.CHANNELS)) as pool:
        channels = pool.starmap(build, [(i, partners) for i in range(lt_channel.CHANNELS)])
    write(channels, args.out)
    for chan in channels:
        free, half = chan.solution(5, "mmse"), chan.solution(5, "half")
        stress = chan.solution(STRESS_POST, "stress_mmse")
        print(f"{chan.name} {chan.loss_db:5.2f} dB taps {free.taps} L {free.level} h1 {free.h1_float:.3f} "
              f"mse {free.mse:.2f} | half L {half.level} mse {half.mse:.2f} | stress noise {chan.stress_noise_mul} "
              f"h1 {stress.h1_float:.3f} mse {stress.mse:.2f}")


if __name__ == "__main__":
    main()
