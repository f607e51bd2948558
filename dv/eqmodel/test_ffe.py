import numpy as np

from . import model


def direct_ffe(adc, valid, taps):
    words, lanes = len(adc), len(adc[0])
    post = len(taps[0]) - 3
    x = [adc[w][l] if valid[w] else 0 for w in range(words) for l in range(lanes)]
    y = []
    for k in range(len(x)):
        total = 0
        for j in range(-2, post + 1):
            if 0 <= k - j < len(x):
                total += int(taps[k // lanes][j + 2]) * int(x[k - j])
        y.append(max(-256, min(255, (total + 16) // 32)))
    return np.array(y).reshape(words, lanes)


def test_ffe_matches_direct_sum():
    rng = np.random.default_rng(11)
    for post in (2, 5, 8):
        words, lanes = 9, 16
        adc = rng.integers(-64, 64, (words, lanes))
        valid = rng.integers(0, 4, words) > 0
        taps = rng.integers(-128, 128, (words, post + 3))
        taps[::3] = rng.integers(-8, 9, (len(taps[::3]), post + 3))
        assert np.array_equal(model.ffe(adc, valid, taps), direct_ffe(adc.tolist(), valid, taps.tolist()))


def test_ffe_rounds_half_up_and_saturates():
    taps = np.array([[0, 0, 1, 0, 0, 0, 0, 0]])
    samples = np.array([[-17, -16, -15, 15, 16, 17, 0, 0]]) * 1
    y = model.ffe(samples * 1, [True], taps)
    assert y.tolist() == [[-1, 0, 0, 0, 1, 1, 0, 0]]
    big = np.full((1, 16), 63)
    assert model.ffe(big, [True], np.full((1, 8), 127)).max() == 255
    assert model.ffe(-big - 1, [True], np.full((1, 8), 127)).min() == -256


def test_invalid_word_is_zero_samples():
    rng = np.random.default_rng(3)
    adc = rng.integers(-64, 64, (4, 16))
    taps = np.tile([5, -9, 64, 30, -7, 3, 2, 1], (4, 1))
    zeroed = adc.copy()
    zeroed[2] = 0
    valid = np.array([True, True, False, True])
    assert np.array_equal(model.ffe(adc, valid, taps), model.ffe(zeroed, np.ones(4, bool), taps))
