from dataclasses import dataclass, field

import numpy as np

from . import frontend
from .channel import DAC_STEP, LANES

CODE_MIN = -64
CODE_MAX = 63
CLOSED_MAX = (1 << 24) - 1
CLOSED_OFFSET = 4
EYES = 3


@dataclass
class Window:
    upper: list
    lower: list
    heights: list
    minimum: int
    worst: int
    closed: int
    dwells: list = field(default_factory=list)  # (eye, edge, code, count, hits)

    def metric(self):
        return (self.minimum, self.closed)


def better(a, b):
    """Metric a = (minimum height, closed-eye figure) is better than metric b."""
    if a[0] != b[0]:
        return a[0] > b[0]
    return a[0] == 0 and a[1] < b[1]


def dwell_cycles(n, scale):
    return 1 << (n - 1 + scale)


def dwell_period(n, scale, settle):
    return settle + dwell_cycles(n, scale) + 8


def closed_codes(upper, lower):
    """Codes of the two closed-eye dwells, four codes beyond the worst eye's edges and inside the DAC range."""
    return (np.clip(upper + CLOSED_OFFSET, CODE_MIN, CODE_MAX), np.clip(lower - CLOSED_OFFSET, CODE_MIN, CODE_MAX))


def run_window(measure, n):
    """The specified search. measure(eye, edge, code) returns (count, hits) of one dwell, in dwell order."""
    upper, lower, dwells = [], [], []

    def above(eye, edge, code):
        count, hits = measure(eye, edge, code)
        dwells.append((eye, edge, code, count, hits))
        return hits * (1 << n) > count

    for eye in range(EYES):
        u = CODE_MIN
        for b in range(6, -1, -1):
            if not above(eye, "upper", u + (1 << b)):
                u += 1 << b
        l = CODE_MAX
        for b in range(6, -1, -1):
            if not above(eye, "lower", l - (1 << b)):
                l -= 1 << b
        upper.append(u)
        lower.append(l)
    heights = [max(u - l, 0) for u, l in zip(upper, lower)]
    minimum = min(heights)
    worst = heights.index(minimum)
    closed = 0
    if minimum == 0:
        code = [int(c) for c in closed_codes(upper[worst], lower[worst])]
        _, hits_upper = measure(worst, "upper", code[0])
        dwells.append((worst, "upper", code[0], None, hits_upper))
        _, hits_lower = measure(worst, "lower", code[1])
        dwells.append((worst, "lower", code[1], None, hits_lower))
        closed = min(hits_upper + hits_lower, CLOSED_MAX)
    return Window(upper, lower, heights, minimum, worst, closed, dwells)


# BIT-EXACT REPLAY

def lane_mask(mask):
    return np.array([(mask >> (lane // 8)) & 1 for lane in range(LANES)], dtype=bool)


def replay(record, start, n, settle=16, scale=0, mask=0x3FFF, first_row=None):
    """Window on a record whose dwell 0 drives its code at row start.

    Dwell i drives its code at row start + i * (settle + dwell + 8), skips settle rows and counts the
    next 2^(n-1+scale) rows. Error bits are recomputed from the samples at the dwell's code."""
    samples, dec = record["samples"], record["dec"]
    if first_row is None:
        first_row = int(record["row"][0]) if "row" in record else 0
    lanes = lane_mask(mask)
    length = dwell_cycles(n, scale)
    period = dwell_period(n, scale, settle)
    index = [0]

    def measure(eye, edge, code):
        begin = start + index[0] * period + settle - first_row
        index[0] += 1
        if begin < 0 or begin + length > len(samples):
            raise ValueError("record does not cover the window")
        y = samples[begin:begin + length][:, lanes]
        d = dec[begin:begin + length][:, lanes]
        above_code = y > code * DAC_STEP
        if edge == "upper":
            cls = d == eye + 1
            hits = np.count_nonzero(cls & ~above_code)
        else:
            cls = d == eye
            hits = np.count_nonzero(cls & above_code)
        return int(np.count_nonzero(cls)), int(hits)

    window = run_window(measure, n)
    window.rows = (start, start + index[0] * period)
    return window


def window_rows(n, settle=16, scale=0, closed=True):
    dwells = 6 * 7 + (2 if closed else 0)
    return dwells * dwell_period(n, scale, settle)


# STATISTICAL MODE

MARKER_SYMS = 32
TRAILER_SYMS = 48


def frame_amplitudes(request=0, status=0):
    """Amplitude of every symbol position of a training frame, 0 where it is PRBS31."""
    levels = frontend.training_levels(frontend.FRAME_WORDS, request, status).reshape(-1)
    position = np.arange(frontend.FRAME_SYMS)
    pam2 = (position < MARKER_SYMS) | (position >= frontend.FRAME_SYMS - TRAILER_SYMS)
    return np.where(pam2, 2 * levels - 3, 0)


class Statistics:
    """Sample distribution of a channel from its characteristic function, on a grid of bins.

    PRBS31 and aggressor symbols are taken as independent and uniform over the four levels. With frame set,
    the data symbols follow the training frame, whose PAM2 marker and trailer are a fixed pattern for the
    given request and status fields. Without it every data symbol is uniform PAM4."""

    def __init__(self, channel, bin_width=256, bins=1024, frame=True, request=0, status=0):
        self.channel = channel
        self.bin_width = bin_width
        self.bins = bins
        self.amplitude = frame_amplitudes(request, status) if frame else None
        self.omega = 2 * np.pi * np.arange(bins // 2 + 1) / (bins * bin_width)
        cf = np.ones(len(self.omega))
        for q in channel.xtalk:
            cf *= _level_cf(q * self.omega)
        cf *= self._noise_cf()
        self.fixed_cf = cf

    def _noise_cf(self):
        mul = self.channel.noise_mul
        if mul == 0:
            return np.ones(len(self.omega))

        # every table segment spreads its probability evenly between its two knots
        scale = mul / (1 << frontend.NOISE_SCALE_BITS)
        knots = frontend.NOISE_KNOTS.reshape(frontend.NOISE_OCTAVES, frontend.NOISE_STEPS + 1) * scale
        octave = np.arange(frontend.NOISE_OCTAVES)[:, None]
        weight = np.broadcast_to(2.0 ** -(octave + 1) / frontend.NOISE_STEPS, knots[:, 1:].shape).reshape(-1)
        centre = ((knots[:, 1:] + knots[:, :-1]) / 2).reshape(-1)
        half = (np.abs(knots[:, 1:] - knots[:, :-1]) / 2).reshape(-1)
        phase = np.outer(self.omega, centre)
        spread = np.sinc(np.outer(self.omega, half) / np.pi)
        cf = (np.cos(phase) * spread) @ weight
        cf += 2.0 ** -frontend.NOISE_OCTAVES * np.cos(self.omega * knots[-1, 0])
        return cf

    def contexts(self, taps, main):
        """Weight, level probabilities and neighbour amplitudes (0 for PRBS31) of the symbol contexts.

        Every position whose own symbol and neighbours within reach are PRBS31 shares the first context."""
        uniform = np.full(4, 0.25)
        if self.amplitude is None:
            return [(1.0, uniform, np.zeros(taps, dtype=np.int64))]
        size = len(self.amplitude)
        shared = 0
        found = []
        for p in range(size):
            neighbours = self.amplitude[(p + main - np.arange(taps)) % size]
            if self.amplitude[p] == 0 and not np.any(neighbours):
                shared += 1
                continue
            levels = uniform
            if self.amplitude[p]:
                levels = np.zeros(4)
                levels[(self.amplitude[p] + 3) // 2] = 1
            found.append((1 / size, levels, neighbours))
        return [(shared / size, uniform, np.zeros(taps, dtype=np.int64))] + found

    def residual_cdf(self, coefs):
        """Main cursors, level probabilities (4) and CDF tables per level (4, settings, bins + 1) of ISI,
        crosstalk and noise."""
        coefs = np.atleast_2d(np.asarray(coefs, dtype=np.int64))
        pulse = np.array(self.channel.pulse, dtype=np.int64)
        g = np.stack([np.convolve(pulse, c) for c in coefs])
        main = self.channel.pulse_pre + 2
        g0 = g[:, main].copy()
        g[:, main] = 0
        taps = g.shape[1]
        shape = (len(coefs), len(self.omega))

        # running products of the PRBS31 factors over the taps, from either end
        factor = [_level_cf(np.outer(g[:, k], self.omega)) for k in range(taps)]
        head = [np.ones(shape)]
        for f in factor:
            head.append(head[-1] * f)
        tail = [np.ones(shape)]
        for f in reversed(factor):
            tail.append(tail[-1] * f)
        tail.reverse()

        # mixture over the frame contexts, per decided level
        mixed = np.zeros((4,) + shape, dtype=complex)
        share = np.zeros(4)
        for weight, levels, neighbours in self.contexts(taps, main):
            random = neighbours == 0
            if random.all():
                cf = head[taps].astype(complex)
            elif random[0] and random[-1]:
                raise ValueError("pattern shorter than the pulse response")
            else:
                cf = head[np.argmin(random)] * tail[taps - np.argmin(random[::-1])]

                # irfft takes the transform of a pmf, so a fixed offset d enters as exp(-i w d)
                cf = cf * np.exp(-1j * np.outer(g @ neighbours, self.omega))
            for x in np.flatnonzero(levels):
                mixed[x] += weight * levels[x] * cf
                share[x] += weight * levels[x]

        cdf = np.zeros((4, len(coefs), self.bins + 1))
        for x in np.flatnonzero(share):
            pmf = np.fft.fftshift(np.fft.irfft(mixed[x] * self.fixed_cf / share[x], n=self.bins, axis=1), axes=1)
            pmf = np.clip(pmf, 0, None)
            pmf /= pmf.sum(axis=1, keepdims=True)
            cdf[x, :, 1:] = np.cumsum(pmf, axis=1)
        return g0, share, cdf

    def mixture_cdf(self, share, cdf, g0, z):
        """CDF of the sample over the four levels at points z (settings, points)."""
        total = np.zeros(z.shape)
        for index, x in enumerate((-3, -1, 1, 3)):
            if share[index] == 0:
                continue

            # bin j is centred on (j - bins/2) * bin_width and spread over its width
            position = (z - (g0 * x)[:, None]) / self.bin_width + self.bins / 2 + 0.5
            position = np.clip(position, 0, self.bins)
            low = np.minimum(np.floor(position).astype(np.int64), self.bins - 1)
            frac = position - low
            total += share[index] * (np.take_along_axis(cdf[index], low, axis=1) * (1 - frac)
                                     + np.take_along_axis(cdf[index], low + 1, axis=1) * frac)
        return total

    def windows(self, coefs, n, scale=0, lanes=LANES):
        """Statistical windows of many settings: upper, lower, heights, minimum, worst and closed figure."""
        g0, share, cdf = self.residual_cdf(coefs)
        count = len(g0)
        g0f = g0.astype(float)
        codes = np.arange(CODE_MIN, CODE_MAX + 1)
        f_code = self.mixture_cdf(share, cdf, g0f, np.tile(codes * float(DAC_STEP), (count, 1)))
        f_data = self.mixture_cdf(share, cdf, g0f, np.stack([-2 * g0f, 0 * g0f, 2 * g0f], axis=1))
        bounds = np.concatenate([np.zeros((count, 1)), f_data, np.ones((count, 1))], axis=1)
        rows = np.arange(count)

        def hit_and_class(eye, edge, code):
            level = eye + 1 if edge == "upper" else eye
            low, high = bounds[:, level], bounds[:, level + 1]
            f = f_code[rows, code - CODE_MIN]
            if edge == "upper":
                hits = np.clip(np.minimum(f, high) - low, 0, None)
            else:
                hits = np.clip(high - np.maximum(f, low), 0, None)
            return hits, high - low

        upper = np.zeros((count, EYES), dtype=np.int64)
        lower = np.zeros((count, EYES), dtype=np.int64)
        for eye in range(EYES):
            u = np.full(count, CODE_MIN)
            l = np.full(count, CODE_MAX)
            for b in range(6, -1, -1):
                hits, cls = hit_and_class(eye, "upper", u + (1 << b))
                u = np.where(hits * (1 << n) > cls, u, u + (1 << b))
                hits, cls = hit_and_class(eye, "lower", l - (1 << b))
                l = np.where(hits * (1 << n) > cls, l, l - (1 << b))
            upper[:, eye] = u
            lower[:, eye] = l
        heights = np.maximum(upper - lower, 0)
        minimum = heights.min(axis=1)
        worst = heights.argmin(axis=1)
        code_upper, code_lower = closed_codes(upper[rows, worst], lower[rows, worst])
        per_dwell = dwell_cycles(n, scale) * lanes
        closed = np.zeros(count)
        for eye in range(EYES):
            hits_upper, _ = hit_and_class(eye, "upper", code_upper)
            hits_lower, _ = hit_and_class(eye, "lower", code_lower)
            closed = np.where(worst == eye, hits_upper + hits_lower, closed)
        closed = np.where(minimum == 0, np.minimum(np.round(per_dwell * closed), CLOSED_MAX), 0).astype(np.int64)
        return {"g0": g0, "upper": upper, "lower": lower, "heights": heights, "minimum": minimum,
                "worst": worst, "closed": closed}

    def window(self, coef, n, scale=0):
        result = self.windows([coef], n, scale)
        window = Window([int(v) for v in result["upper"][0]], [int(v) for v in result["lower"][0]],
                        [int(v) for v in result["heights"][0]], int(result["minimum"][0]),
                        int(result["worst"][0]), int(result["closed"][0]))
        window.g0 = int(result["g0"][0])
        return window


def _level_cf(phase):
    return (np.cos(phase) + np.cos(3 * phase)) / 2
