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
        y.append(max(-256, min(255, (total + 64) // 128)))
    return np.array(y).reshape(words, lanes)


def test_ffe_matches_direct_sum():
    rng = np.random.default_rng(11)
    for post in (2, 5, 8):
        words, lanes = 9, 16
        adc = rng.integers(-64, 64, (words, lanes))
        valid = rng.integers(0, 4, words) > 0
        taps = rng.integers(-512, 512, (words, post + 3))
        taps[::3] = rng.integers(-32, 33, (len(taps[::3]), post + 3))
        assert np.array_equal(model.ffe(adc, valid, taps), direct_ffe(adc.tolist(), valid, taps.tolist()))


def test_ffe_rounds_half_up_and_saturates():
    # a tap of 2/256 gives S = 2x, so y = (2x + 64) >>> 7 steps at x = -33, -32 and 32
    taps = np.array([[0, 0, 2, 0, 0, 0, 0, 0]])
    samples = np.array([[-33, -32, -31, 31, 32, 33, 0, 0]])
    y = model.ffe(samples, [True], taps)
    assert y.tolist() == [[-1, 0, 0, 0, 1, 1, 0, 0]]
    big = np.full((1, 16), 63)
    assert model.ffe(big, [True], np.full((1, 8), 511)).max() == 255
    assert model.ffe(-big - 1, [True], np.full((1, 8), 511)).min() == -256
    # the main tap at 1.0 doubles the sample, one y LSB being half an ADC LSB
    assert model.ffe(big, [True], np.array([[0, 0, 256, 0, 0, 0, 0, 0]])).max() == 126


def test_invalid_word_is_zero_samples():
    rng = np.random.default_rng(3)
    adc = rng.integers(-64, 64, (4, 16))
    taps = np.tile([20, -36, 256, 120, -28, 12, 8, 4], (4, 1))
    zeroed = adc.copy()
    zeroed[2] = 0
    valid = np.array([True, True, False, True])
    assert np.array_equal(model.ffe(adc, valid, taps), model.ffe(zeroed, np.ones(4, bool), taps))
