import numpy as np

from . import model

AMPLITUDE = (-3, -1, 1, 3)


def serial_dfe(y, valid, level, post, code, thr_en):
    previous = 0
    dec, err, esign = [], [], []
    for w, row in enumerate(y):
        for sample in row:
            if not valid[w]:
                dec.append(0), err.append(0), esign.append(0)
                continue
            z = 4 * int(sample) - int(post[w]) * AMPLITUDE[previous]
            two_l = 2 * int(level[w])
            d = 0
            if z >= -two_l:
                d += 1
            if z >= 0:
                d += 1
            if z >= two_l:
                d += 1
            dec.append(d)
            esign.append(1 if z - int(level[w]) * AMPLITUDE[d] < 0 else 0)
            err.append(1 if thr_en and z > 8 * code else 0)
            previous = d
    shape = np.shape(y)
    return [np.array(v).reshape(shape) for v in (dec, err, esign)]


def test_postcursor_rounding():
    for level in range(0, 1024, 17):
        for h1 in range(-128, 128, 7):
            assert model.postcursor(level, h1) == (level * h1 + 64) // 128
    assert model.postcursor(1023, -128) == -1023
    assert model.postcursor(1023, 127) == 1015


def test_dfe_matches_serial_recursion():
    rng = np.random.default_rng(21)
    for trial in range(6):
        words, lanes = 20, 16 * (1 + trial % 2)
        y = rng.integers(-256, 256, (words, lanes)) if trial % 3 == 0 else rng.integers(-120, 121, (words, lanes))
        valid = rng.integers(0, 5, words) > 0
        valid[0] = trial % 2 == 0
        level = rng.integers(0, 1024, words) if trial == 0 else rng.integers(80, 180, words)
        post = model.postcursor(level, rng.integers(-128, 128, words))
        code = int(rng.integers(-64, 64))
        thr_en = trial != 4
        out = model.dfe(y, valid, level, post, code, thr_en)
        dec, err, esign = serial_dfe(y, valid, level, post, code, thr_en)
        assert np.array_equal(out["dec"], dec)
        assert np.array_equal(out["err"], err)
        assert np.array_equal(out["esign"], esign)


def test_previous_decision_crosses_gap():
    level = np.full(3, 120)
    post = np.full(3, 120)
    y = np.zeros((3, 16), dtype=np.int64)
    y[0, -1] = 200
    y[2, 0] = 80
    out = model.dfe(y, np.array([True, False, True]), level, post, 0)
    assert out["dec"][0, -1] == 3
    # z = 4 * 80 - 120 * 3 = -40 after the gap, not 320 + 360 from a reset decision
    assert out["dec"][2, 0] == 1
    assert out["z"][2, 0] == -40 and out["e"][2, 0] == -40 + 120 and out["esign"][2, 0] == 0


def test_error_slicer_bit_compares_z_with_eight_codes():
    y = np.array([[10, 10, 10, 11]])
    out = model.dfe(y, [True], [128], [0], 5)
    # z = 40 and 44 against 8 * 5 = 40: strictly above only
    assert out["err"].tolist() == [[0, 0, 0, 1]]
    assert model.dfe(y, [True], [128], [0], 5, thr_en=0)["err"].tolist() == [[0, 0, 0, 0]]
