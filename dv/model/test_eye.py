import re

import numpy as np
import pytest

from . import channel, eye, frontend
from .channel import DAC_STEP, LANES


def synthetic_record(rows, spread=3):
    """Levels 0 to 3 at -45, -15, 15, 45 codes with integer offsets uniform in +-spread codes."""
    rng = np.random.default_rng(4)
    dec = rng.integers(0, 4, (rows, LANES))
    centre = (2 * dec - 3) * 15
    offset = rng.integers(-spread, spread + 1, (rows, LANES))
    return {"row": np.arange(rows), "dec": dec, "samples": (centre + offset) * DAC_STEP}


def test_search_on_known_clouds():
    # level k+1 never below 15 * (2k - 1) - 3, so the upper edge is one code below it, likewise the lower
    record = synthetic_record(eye.window_rows(10, 16) + 10)
    w = eye.replay(record, 5, 10, settle=16)
    assert w.upper == [-19, 11, 41]
    assert w.lower == [-42, -12, 18]
    assert w.heights == [23, 23, 23]
    assert (w.minimum, w.worst, w.closed) == (23, 0, 0)
    assert len(w.dwells) == 42


def test_search_threshold_is_strict():
    # one hit in 2^n class symbols is not above the target, two are
    for extra, expected in ((1, -19), (2, -20)):
        record = synthetic_record(eye.window_rows(10, 16) + 10)
        samples = record["samples"]
        dec = record["dec"]
        dwell = eye.dwell_cycles(10, 0)
        period = eye.dwell_period(10, 0, 16)
        # dwell 6 is the last step of eye 0 upper, at code -19 when nothing is planted
        begin = 5 + 6 * period + 16
        cls = np.argwhere(dec[begin:begin + dwell] == 1)
        count = len(cls)
        planted = 0
        for r, lane in cls:
            if planted == (count >> 10) + extra - 1:
                break
            samples[begin + r, lane] = -19 * DAC_STEP
            planted += 1
        w = eye.replay(record, 5, 10, settle=16)
        assert w.upper[0] == expected


def test_closed_eye_figure():
    rng = np.random.default_rng(2)
    rows = eye.window_rows(10, 16) + 10
    dec = rng.integers(1, 3, (rows, LANES))
    samples = rng.integers(-4, 5, (rows, LANES)) * DAC_STEP
    w = eye.replay({"row": np.arange(rows), "dec": dec, "samples": samples}, 0, 10, settle=16)
    # eye 0 has no class below it, so only eye 1 closes
    assert w.heights == [59, 0, 59] and w.minimum == 0 and w.worst == 1
    assert (w.upper[1], w.lower[1]) == (-5, 4)
    assert len(w.dwells) == 44
    assert w.dwells[-2][:3] == (1, "upper", -1) and w.dwells[-1][:3] == (1, "lower", 0)
    assert w.closed == w.dwells[-2][4] + w.dwells[-1][4]

    # the two dwells see the level 2 samples at or below -1 code and the level 1 samples above 0
    begin = [eye.dwell_period(10, 0, 16) * i + 16 for i in (42, 43)]
    rows = [slice(b, b + eye.dwell_cycles(10, 0)) for b in begin]
    hits_upper = np.count_nonzero((dec[rows[0]] == 2) & (samples[rows[0]] <= -DAC_STEP))
    hits_lower = np.count_nonzero((dec[rows[1]] == 1) & (samples[rows[1]] > 0))
    assert w.closed == hits_upper + hits_lower > 0


def test_closed_eye_codes_are_clamped():
    # eye 2 closed above the DAC range (its dwell at 63 + 4 clamps to 63), then eye 0 closed below it
    rng = np.random.default_rng(6)
    rows = eye.window_rows(10, 16) + 10
    dec = rng.integers(0, 4, (rows, LANES))
    for centres, worst, codes in (((-45, -15, 70, 70), 2, (63, 59)), ((-70, -70, 15, 45), 0, (-60, -64))):
        samples = (np.array(centres)[dec] + rng.integers(-3, 4, (rows, LANES))) * DAC_STEP
        w = eye.replay({"row": np.arange(rows), "dec": dec, "samples": samples}, 0, 10, settle=16)
        assert w.minimum == 0 and w.worst == worst
        assert (w.dwells[-2][2], w.dwells[-1][2]) == codes
        begin = [eye.dwell_period(10, 0, 16) * i + 16 for i in (42, 43)]
        span = [slice(b, b + eye.dwell_cycles(10, 0)) for b in begin]
        if worst == 2:
            # every level 2 sample is above 59, no level 3 sample is at or below 63
            assert w.closed == np.count_nonzero(dec[span[1]] == 2)
        else:
            # every level 1 sample is at or below -60, no level 0 sample is above -64
            assert w.closed == np.count_nonzero(dec[span[0]] == 1)


def test_lane_mask_counts_only_its_groups():
    record = synthetic_record(eye.window_rows(10, 16) + 10)
    w = eye.replay(record, 5, 10, settle=16, mask=0x0001)
    counts = [d[3] for d in w.dwells]
    assert max(counts) < 8 * eye.dwell_cycles(10, 0) * 0.4


@pytest.mark.parametrize("coef", [(0, 0, 40, 0), (0, -4, 40, 0), (2, -12, 30, -4)])
def test_statistics_agree_with_replay(coef):
    chan = channel.generate(6)
    stats = eye.Statistics(chan)
    rows = eye.window_rows(10)
    record = frontend.constant_record(chan, coef, 5, 300, rows)
    exact = eye.replay(record, 300, 10)
    model = stats.window(coef, 10)
    assert np.all(np.abs(np.array(exact.heights) - model.heights) <= 2), (coef, exact.heights, model.heights)


@pytest.mark.parametrize("index", [0, 6, 11])
def test_statistics_agree_with_replay_on_uniform_data(index):
    chan = channel.generate(index)
    stats = eye.Statistics(chan, frame=False)
    rows = eye.window_rows(10) + 400
    levels = np.random.default_rng(index).integers(0, 4, (rows, LANES))
    for coef in ((0, 0, 40, 0), (0, -6, 40, 0), (2, -12, 30, -4)):
        record = frontend.record(chan, levels, np.tile(coef, (rows, 1)), np.zeros(rows), 5)
        record["row"] = np.arange(rows)
        exact = eye.replay(record, 300, 10)
        model = stats.window(coef, 10)
        assert np.all(np.abs(np.array(exact.heights) - model.heights) <= 2), (coef, exact.heights, model.heights)


def test_statistical_closed_figure_follows_replay():
    # the figure ranks closed settings, so the two modes must agree on the order and roughly on the value
    chan = channel.generate(11)
    stats = eye.Statistics(chan)
    rows = eye.window_rows(10)
    figures = []
    for coef in ((0, 4, 40, 0), (0, 2, 40, 2), (0, 0, 40, 0)):
        exact = eye.replay(frontend.constant_record(chan, coef, 5, 300, rows), 300, 10)
        model = stats.window(coef, 10)
        assert exact.minimum == model.minimum == 0
        assert abs(exact.closed - model.closed) <= 0.1 * exact.closed, (coef, exact.closed, model.closed)
        figures.append((exact.closed, model.closed))
    assert sorted(figures) == sorted(figures, key=lambda f: f[1])


def test_record_rows_anywhere_match_the_full_record():
    chan = channel.generate(11)
    coef = (0, -6, 38, 0)
    full = frontend.record(chan, frontend.training_levels(200), np.tile(coef, (200, 1)), np.zeros(200), 3)
    part = frontend.constant_record(chan, coef, 3, 120, 60)
    assert np.array_equal(full["samples"][120:180], part["samples"])
    assert np.array_equal(full["dec"][120:180], part["dec"])


def test_case_files_are_current():
    from . import gen_cases
    for index in range(channel.CHANNELS):
        written = channel.read(gen_cases.channel_path(f"ch{index + 1:02d}"))
        made = channel.generate(index)
        assert (written.pulse_pre, written.pulse, written.xtalk, written.noise_mul, written.xtalk_offset) == (
            made.pulse_pre, made.pulse, made.xtalk, made.noise_mul, made.xtalk_offset)
    lines = (gen_cases.CASES / "eye" / "ch01.txt").read_text().splitlines()
    assert lines == gen_cases.eye_cases(channel.generate(0))


def test_second_set_is_current():
    # the peaking search is slow, so the written peaking is taken and the rest is rebuilt
    from . import gen_cases
    for index in range(channel.CHANNELS):
        written = channel.read(gen_cases.channel_path(f"chb{index + 1:02d}", "b"))
        peaking = float(re.search(r"peaking ([\d.]+) dB", written.notes[0]).group(1))
        made = channel.make(channel.build_b(index, peaking_db=peaking))
        assert (written.pulse_pre, written.pulse, written.xtalk, written.noise_mul, written.xtalk_offset) == (
            made.pulse_pre, made.pulse, made.xtalk, made.noise_mul, made.xtalk_offset)
        loss = float(re.search(r"Nyquist ([\d.]+) dB", written.notes[0]).group(1))
        assert channel.LOSS_FIRST_DB <= loss <= channel.LOSS_LAST_DB
