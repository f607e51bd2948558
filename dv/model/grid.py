import numpy as np

from . import eye
from .climb import LIMITS, PRESETS, SUM_MAX


def legal_settings(c0, limits=LIMITS, sum_max=SUM_MAX):
    settings = []
    for cm2 in range(limits[0][0], limits[0][1] + 1):
        for cm1 in range(limits[1][0], limits[1][1] + 1):
            for cp1 in range(limits[3][0], limits[3][1] + 1):
                if abs(cm2) + abs(cm1) + abs(c0) + abs(cp1) <= sum_max:
                    settings.append((cm2, cm1, c0, cp1))
    return settings


def evaluate(stats, settings, n, scale=0, batch=512):
    """Statistical window of every setting, as arrays of minimum height and closed-eye figure."""
    minimum = np.zeros(len(settings), dtype=np.int64)
    closed = np.zeros(len(settings), dtype=np.int64)
    for first in range(0, len(settings), batch):
        result = stats.windows(settings[first:first + batch], n, scale)
        minimum[first:first + batch] = result["minimum"]
        closed[first:first + batch] = result["closed"]
    return minimum, closed


def optimum(stats, n, presets=PRESETS, limits=LIMITS, sum_max=SUM_MAX, scale=0):
    """Best setting over every legal (c(-2), c(-1), c(+1)) at each preset's c(0)."""
    best = None
    table = {}
    for c0 in sorted({p[2] for p in presets}):
        settings = legal_settings(c0, limits, sum_max)
        minimum, closed = evaluate(stats, settings, n, scale)
        table[c0] = (settings, minimum, closed)
        for i in range(len(settings)):
            metric = (int(minimum[i]), int(closed[i]))
            if best is None or eye.better(metric, best[0]):
                best = (metric, settings[i])
    return best, table
