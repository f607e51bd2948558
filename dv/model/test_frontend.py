import numpy as np
from scipy.stats import norm

from . import channel, frontend, simulator


def synthetic_channel(seed=5):
    rng = np.random.default_rng(seed)
    return channel.Channel(
        name="synthetic",
        pulse_pre=5,
        pulse=[int(v) for v in rng.integers(-300, 300, 60)],
        xtalk=[int(v) for v in rng.integers(-50, 50, 30)],
        noise_mul=1500,
        xtalk_offset=12345,
        notes=["cross-check channel"],
    )


def direct_samples(chan, levels, coefs, seed):
    # symbol by symbol from the channel arithmetic, no vector tricks
    x = [2 * int(v) - 3 for v in np.asarray(levels).reshape(-1)]
    n_sym = len(x)
    word_coef = [list(map(int, coefs[i // 112])) for i in range(n_sym)]

    def level(m):
        return x[m] if 0 <= m < n_sym else 0

    def ffe(m):
        if m < 0 or m >= n_sym:
            return 0
        c = word_coef[m]
        return c[0] * level(m + 2) + c[1] * level(m + 1) + c[2] * level(m) + c[3] * level(m - 1)

    out = []
    for n in range((len(levels) - 1) * 112):
        y = sum(chan.tap(t) * ffe(n - t) for t in range(-chan.pulse_pre, len(chan.pulse) - chan.pulse_pre))
        y += sum(chan.xtalk[k] * int(frontend.aggressor(n - k, chan.xtalk_offset)) for k in range(len(chan.xtalk)) if n - k >= 0)
        y += int(frontend.noise(seed, np.array([n]), chan.noise_mul)[0])
        out.append(y)
    return np.array(out).reshape(-1, 112)


def test_samples_match_direct_sum():
    chan = synthetic_channel()
    rng = np.random.default_rng(1)
    levels = rng.integers(0, 4, (6, 112))
    coefs = np.array([[0, 0, 40, 0], [2, -12, 30, -4], [-8, 8, 16, -20], [0, -6, 38, 0], [0, 0, 40, 0], [1, 1, 1, 1]])
    assert np.array_equal(frontend.samples(chan, levels, coefs, 9), direct_samples(chan, levels, coefs, 9))


def test_noise_mean_and_rms():
    values = frontend.noise(3, np.arange(1 << 22), 1024)
    assert abs(values.mean()) < 2
    assert abs(values.std() / 1024 - 1) < 0.003
    for sigmas, share in ((1, 0.31731), (2, 0.045500), (3, 0.0026998), (4, 6.3342e-5)):
        tail = np.mean(np.abs(values) > sigmas * 1024)
        assert abs(tail / share - 1) < (0.02 if sigmas < 4 else 0.25), sigmas


def test_noise_tail_beyond_six_sigma():
    # Clearing the top bits of the 63-bit tail probability draws evenly from its lowest 2^-k,
    # so a sample of a million reaches six sigma thousands of times.
    top = 24
    z = frontend.uniform64(11, np.arange(1 << 20))
    deep = (z & np.uint64(1 << 63)) | ((z & np.uint64((1 << 63) - 1)) >> np.uint64(top))
    values = np.abs(frontend.gaussian(deep)) / 4096
    assert values.min() >= norm.isf(2.0 ** -(top + 1)) - 0.01
    for sigmas, tolerance in ((5.5, 0.03), (6.0, 0.05), (6.5, 0.1)):
        want = 2 * norm.sf(sigmas) * 2.0 ** top
        got = np.mean(values > sigmas)
        assert abs(got / want - 1) < tolerance, (sigmas, got, want)
    assert np.count_nonzero(values > 7.0) > 0

    # bound of the table
    assert frontend.gaussian(np.array([0], dtype=np.uint64))[0] / 4096 > 7.0
    assert frontend.gaussian(np.array([1 << 63], dtype=np.uint64))[0] / 4096 < -7.0


def test_noise_table_is_monotonic():
    knots = frontend.NOISE_KNOTS.reshape(frontend.NOISE_OCTAVES, frontend.NOISE_STEPS + 1)
    assert np.all(np.diff(knots, axis=1) <= 0)
    assert np.all(knots[1:, -1] == knots[:-1, 0])
    assert knots[0, -1] == 0


def test_aggressor_is_prbs15():
    assert frontend.PRBS15.sum() == 16384
    levels = (frontend.aggressor(np.arange(32767), 0) + 3) // 2
    assert np.array_equal(np.bincount(levels), [8191, 8192, 8192, 8192])


def test_training_frame():
    assert frontend.crc16([0] * 32) == 0x84C0
    levels = frontend.training_levels(24)
    marker = [(frontend.MARKER >> (31 - i)) & 1 for i in range(32)]
    for start in (0, 1344):
        flat = levels.reshape(-1)
        assert list(flat[start:start + 32] // 3) == marker
        assert set(flat[start + 1296:start + 1344]) <= {0, 3}


def test_benign_channel_decisions():
    # PAM4 clean up to preset 2, PAM2 bits clean while c(0) is above the other magnitudes
    chan = channel.benign()
    levels = frontend.training_levels(40)
    msb_only = [[2, -12, 30, -4], [0, 0, 16, 0], [8, 8, 32, 0], [-4, -10, 24, -4]]
    for coef in [[0, 0, 40, 0], [0, -6, 38, 0], [0, -10, 34, -2]] + msb_only:
        coefs = np.tile(coef, (40, 1))
        rec = frontend.record(chan, levels, coefs, np.zeros(40), 1)
        if coef in msb_only:
            pam2 = (levels[:-1] == 0) | (levels[:-1] == 3)
            assert np.array_equal(rec["dec"][1:][pam2] >= 2, levels[:-1][pam2] >= 2), coef
        else:
            assert np.array_equal(rec["dec"][1:], levels[:-1]), coef


def run_selftest(tmp_path, chan, seed, words, builtin=False):
    plusargs = {"INPUTS": tmp_path / "inputs.txt", "AFE_RECORD": tmp_path / "record.txt",
                "NOISE_SEED": seed, "WORDS": words, "GAUSSIAN": tmp_path / "gaussian.txt"}
    if not builtin:
        plusargs["CHANNEL"] = tmp_path / "channel.txt"
        channel.write(chan, plusargs["CHANNEL"])
    tb = simulator.ROOT / "dv" / "tb"
    simulator.run([f"+incdir+{tb}", tb / "blt_afe_model.sv", tb / "blt_afe_selftest.sv"], "blt_afe_selftest", plusargs,
                  tmp_path / "sim")
    levels, coefs, dac = frontend.read_inputs(tmp_path / "inputs.txt")
    got = frontend.read_record(tmp_path / "record.txt")
    want = frontend.record(chan, levels, coefs, dac, seed)
    rows = got["row"]
    assert len(rows) == words - 1
    assert np.array_equal(rows, np.arange(1, words))
    for key in ("samples", "dec", "err"):
        assert np.array_equal(want[key][rows], got[key]), key
    assert np.array_equal(coefs[rows - 1], got["coef"])

    pairs = [line.split() for line in (tmp_path / "gaussian.txt").read_text().splitlines()]
    z = np.array([int(p[0], 16) for p in pairs], dtype=np.uint64)
    assert np.array_equal(frontend.gaussian(z), [int(p[1]) for p in pairs])
    assert np.abs(frontend.gaussian(z)).max() == frontend.NOISE_KNOTS[-frontend.NOISE_STEPS - 1]


def test_sv_model_bit_exact(tmp_path):
    run_selftest(tmp_path, synthetic_channel(), 77, 400)


def test_sv_model_bit_exact_builtin(tmp_path):
    run_selftest(tmp_path, channel.benign(), 1, 300, builtin=True)
