import itertools

LEVELS = (-3, -1, 1, 3)


def postcursor(level, h1):
    return (level * h1 + 64) // 128


def branch_metric(y, level, post, p, q, diff_max, shift, rounded=False):
    target = level * LEVELS[q] + post * LEVELS[p]
    if rounded:
        return min(abs(y - (target + 2) // 4), diff_max) ** 2 >> shift
    return min(abs(4 * y - target), 4 * diff_max) ** 2 >> (shift + 4)


def window_viterbi(y, level, post, diff_max=63, shift=4, rounded=False):
    """Plain Viterbi over one window: metrics 0 at the start, ties to the smallest state."""
    metrics = [0, 0, 0, 0]
    survivors = []
    for sample in y:
        new, back = [], []
        for q in range(4):
            best, arg = None, None
            for p in range(4):
                value = metrics[p] + branch_metric(sample, level, post, p, q, diff_max, shift, rounded)
                if best is None or value < best:
                    best, arg = value, p
            new.append(best)
            back.append(arg)
        metrics = new
        survivors.append(back)
    state = min(range(4), key=lambda s: (metrics[s], s))
    path = []
    for back in reversed(survivors):
        path.append(state)
        state = back[state]
    return path[::-1], min(metrics)


def brute_force(y, level, post, diff_max=63, shift=4):
    """Every state sequence of a short window with its total metric."""
    result = []
    for states in itertools.product(range(4), repeat=len(y)):
        total = 0
        for s, sample in enumerate(y):
            best = None
            if s == 0:
                # the state before the window is free, as all metrics start at 0
                best = min(branch_metric(sample, level, post, p, states[0], diff_max, shift) for p in range(4))
            else:
                best = branch_metric(sample, level, post, states[s - 1], states[s], diff_max, shift)
            total += best
        result.append((total, states))
    return result
