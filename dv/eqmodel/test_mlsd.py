import numpy as np

from . import model, reference


def random_windows(rng, count, steps):
    level = rng.integers(0, 280, count)
    post = model.postcursor(level, rng.integers(-128, 128, count))
    a = rng.integers(0, 4, (count, steps + 1)) * 2 - 3
    y = (level[:, None] * a[:, 1:] + post[:, None] * a[:, :-1]) // 4 + rng.integers(-40, 41, (count, steps))
    y = np.clip(y, -256, 255)
    y[:4] = rng.integers(-256, 256, (4, steps))
    level[4], post[4] = 0, 0
    return y, level, post


def test_windows_match_plain_viterbi():
    rng = np.random.default_rng(31)
    for metric in (model.PROVISIONAL, model.Metric(31, 3), model.Metric(47, 4), model.Metric(rounded=True)):
        y, level, post = random_windows(rng, 60, metric.window)
        path, metrics = model.windows(y, level, post, metric)
        for n in range(len(y)):
            expected, best = reference.window_viterbi(y[n].tolist(), int(level[n]), int(post[n]), metric.diff_max,
                                                      metric.shift, metric.rounded)
            assert path[n].tolist() == expected
            assert metrics[n].min() == best


def test_short_windows_find_the_best_sequence():
    rng = np.random.default_rng(32)
    metric = model.Metric(block=2, warmup=1, depth=2)
    y, level, post = random_windows(rng, 40, metric.window)
    path, metrics = model.windows(y, level, post, metric)
    for n in range(len(y)):
        candidates = sorted(reference.brute_force(y[n].tolist(), int(level[n]), int(post[n])))
        assert metrics[n].min() == candidates[0][0]
        if candidates[1][0] > candidates[0][0]:
            assert tuple(path[n]) == candidates[0][1]


def test_ties_go_to_the_smallest_state():
    path, metrics = model.windows(np.zeros((1, 32), dtype=np.int64), np.array([0]), np.array([0]))
    assert path.tolist() == [[0] * 32]
    assert metrics.tolist() == [[0, 0, 0, 0]]


def test_block_windows_take_their_place_in_the_stream():
    rng = np.random.default_rng(33)
    for lanes in (16, 48):
        words = 5
        y_padded = rng.integers(-150, 151, (words + 2, lanes))
        level = rng.integers(10, 60, words)
        post = model.postcursor(level, rng.integers(-128, 128, words))
        dec = model.mlsd(y_padded, level, post, lanes)
        flat = y_padded.reshape(-1).tolist()
        for w in range(words):
            for b in range(lanes // 16):
                k0 = lanes * w + 16 * b - 8
                window = flat[lanes + k0:lanes + k0 + 32]
                path, _ = reference.window_viterbi(window, int(level[w]), int(post[w]))
                assert dec[w, 16 * b:16 * b + 16].tolist() == path[8:24]


def serial_viterbi(y, level, post, metric):
    metrics = [0, 0, 0, 0]
    survivors = []
    for sample in y:
        new, back = [], []
        for q in range(4):
            values = [metrics[p] + reference.branch_metric(sample, level, post, p, q, metric.diff_max, metric.shift,
                                                           metric.rounded)
                      for p in range(4)]
            back.append(values.index(min(values)))
            new.append(min(values))
        metrics = new
        survivors.append(back)
    state = metrics.index(min(metrics))
    path = []
    for back in reversed(survivors):
        path.append(state)
        state = back[state]
    return path[::-1]


def test_branch_metric_compares_in_quarter_lsbs():
    # (L, P, a, b, y, bm): e4 = 4y - (L a + P b), clipped at 252, squared, >> 8
    cases = [
        (130, -25, 1, 1, 40, 11),       # e4 55; the rounded target 26 would give 12
        (130, -25, 1, 1, 26, 0),        # e4 -1
        (130, -25, -1, 1, -30, 4),      # e4 35; the rounded target -39 would give 5
        (130, -25, 3, -1, 120, 16),     # e4 65
        (130, -25, 1, 1, -100, 248),    # e4 -505, clipped
        (5, 0, 1, -3, 64, 246),         # e4 251
        (4, 0, 1, 3, 64, 248),          # e4 252
        (4, 0, 1, 3, 65, 248),          # e4 256, clipped
        (1023, -1023, 3, -3, -256, 248),
    ]
    for level, post, a, b, y, expected in cases:
        q, p = (a + 3) // 2, (b + 3) // 2
        bm = model.branch_metrics(np.array([y]), np.array([level]), np.array([post]), model.SPEC)
        assert bm[0, p, q] == expected
        assert reference.branch_metric(y, level, post, p, q, 63, 4) == expected
    assert model.SPEC.bm_max == 248 and model.SPEC.bm_bits == 8 and model.SPEC.pm_bits == 13


def test_rounded_option_rounds_half_up_to_whole_lsbs():
    # (L, P, a, b) and the target in whole y LSBs: 26.25, 38.75, -38.75, 91.25, 0.5 and -0.5
    cases = [(130, -25, 1, 1, 26), (130, -25, 1, -1, 39), (130, -25, -1, 1, -39), (130, -25, 3, 1, 91),
             (2, 0, 1, 1, 1), (2, 0, -1, 1, 0)]
    metric = model.Metric(rounded=True)
    for level, post, a, b, target in cases:
        q, p = (a + 3) // 2, (b + 3) // 2
        for y in (target - 20, target, target + 9):
            bm = model.branch_metrics(np.array([y]), np.array([level]), np.array([post]), metric)
            assert bm[0, p, q] == (y - target) ** 2 >> 4


def test_record_viterbi_of_one_window_is_the_window():
    rng = np.random.default_rng(34)
    y, level, post = random_windows(rng, 12, 32)
    path, _ = model.windows(y, level, post)
    for n in range(len(y)):
        for chunk in (1, 5, 32):
            states = model.viterbi(y[n], np.full(32, level[n]), np.full(32, post[n]), chunk=chunk)
            assert states.tolist() == path[n].tolist()


def test_record_viterbi_matches_serial_pass():
    rng = np.random.default_rng(35)
    count = 1500
    a = rng.integers(0, 4, count + 1) * 2 - 3
    y = np.clip(32 * a[1:] + 16 * a[:-1] + rng.integers(-30, 31, count), -256, 255)
    metric = model.Metric(47, 3)
    expected = serial_viterbi(y.tolist(), 129, 62, metric)
    for chunk in (7, 64, 333, count):
        assert model.viterbi(y, np.full(count, 129), np.full(count, 62), metric, chunk).tolist() == expected


def test_run_joins_the_units():
    rng = np.random.default_rng(36)
    words, lanes = 6, 32
    adc = rng.integers(-64, 64, (words, lanes))
    valid = np.array([True, True, False, True, True, True])
    schedule = model.Schedule.from_sets(words, [(0, [12, -21, 256, 81, -12, 3, 0, 9], 121, 40),
                                                (3, [0, 7, 240, -41, 17, 0, 0, 0], 99, -20)])
    out = model.run(adc, valid, schedule, 12, lanes)

    # the stream is framed by zero-sample words of the first and last sets
    padded_adc = np.concatenate([np.zeros((1, lanes), int), np.where(valid[:, None], adc, 0),
                                 np.zeros((1, lanes), int)])
    padded_taps = np.concatenate([schedule.taps[:1], schedule.taps, schedule.taps[-1:]])
    y_padded = model.ffe(padded_adc, np.ones(words + 2, bool), padded_taps)
    post = model.postcursor(schedule.level, schedule.h1)
    assert np.array_equal(out["y"], y_padded[1:-1])
    flat = y_padded.reshape(-1).tolist()
    for w in range(words):
        for b in range(lanes // 16):
            k0 = lanes * w + 16 * b - 8
            path, _ = reference.window_viterbi(flat[lanes + k0:lanes + k0 + 32], int(schedule.level[w]), int(post[w]))
            expected = path[8:24] if valid[w] else [0] * 16
            assert out["mlsd"][w, 16 * b:16 * b + 16].tolist() == expected


def test_metric_follows_the_include_file():
    assert model.DEFS["BEQ_DIFF_MAX"] == model.SPEC.diff_max << model.LEVEL_FRAC
    assert model.DEFS["BEQ_BM_SHIFT"] == model.SPEC.shift + 2 * model.LEVEL_FRAC
    assert model.DEFS["BEQ_BM_W"] == model.SPEC.bm_bits and model.DEFS["BEQ_PM_W"] == model.SPEC.pm_bits
