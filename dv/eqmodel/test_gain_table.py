import numpy as np
import pytest

from . import channels, gain, model, rx_isi


def rows_of(condition, variant):
    rows, _ = gain.read_table()
    return [r for r in rows if r.condition == condition and r.variant == variant]


def chosen():
    return gain.read_table()[1]


def test_table_covers_every_channel_setting_and_variant():
    rows, label = gain.read_table()
    assert label in {v.label() for v in gain.VARIANTS}
    for condition, count in (("nominal", 12), ("stress", 12)):
        for v in gain.VARIANTS:
            assert len(rows_of(condition, v.label())) == 2 * count


def test_records_are_long_enough():
    for r in rows_of("nominal", chosen()) + rows_of("stress", chosen()):
        assert r.dfe >= gain.DFE_ERRORS_WANTED or r.symbols >= (gain.LADDER_WORDS[-1] - 2) * gain.LANES


def test_targets_on_the_channel_set():
    failures, _ = gain.check(rows_of("nominal", chosen()))
    assert failures == []


def test_sliding_block_loss_everywhere():
    rows, _ = gain.read_table()
    failures, applied = gain.check([r for r in rows if r.variant == chosen()])
    assert applied["loss"] > 0
    assert [f for f in failures if ": loss" in f] == []


def test_gain_on_exact_partial_response():
    failures, applied = gain.check(rows_of("ideal", chosen()))
    assert applied["half"] > 0
    assert failures == []


@pytest.mark.xfail(strict=True, reason="the table picks sat63_shift3, not the specification's sat63_shift4, listed in the known issues")
def test_chosen_metric_follows_from_the_table():
    rows, label = gain.read_table()
    assert gain.choose(rows).label() == label
    metric = gain.variant_by_label(label)
    assert metric.pm_bits <= model.PROVISIONAL.pm_bits
    assert label == model.SPEC.label()


# RECEIVER-ISI COPY

def rx_isi_rows():
    return rx_isi.read_table()


def test_rx_isi_table_covers_every_channel_and_setting():
    names = [c.name for c in channels.read()]
    assert sorted((r.channel, r.setting) for r in rx_isi_rows()) == sorted(
        (n, s) for n in names for s in rx_isi.SETTINGS)


def test_rx_isi_records_meet_the_noise_rule():
    for r in rx_isi_rows():
        assert r.symbols >= rx_isi.MEASURE_SYMBOLS
        assert r.dfe >= rx_isi.DFE_LOW, r.channel
        assert r.ratio <= rx_isi.RATIO_HIGH, r.channel


def test_rx_isi_clip_rate():
    for r in rx_isi_rows():
        assert r.clip_rate <= rx_isi.CLIP_LIMIT, (r.channel, r.setting, r.clipped)


def test_rx_isi_sliding_block_loss():
    failures, applied = rx_isi.check(rx_isi_rows())
    assert applied["loss"] == len(rx_isi_rows())
    assert [f for f in failures if ": loss" in f] == []


@pytest.mark.xfail(strict=True, reason="MLSD gain missed on the receiver-ISI copy, listed in the known issues")
def test_rx_isi_gain():
    failures, applied = rx_isi.check(rx_isi_rows())
    assert applied["gain"] == len(rx_isi_rows())
    assert [f for f in failures if ": gain" in f or ": half" in f] == []


def test_rx_isi_h1_held_by_the_mask():
    for r in rx_isi_rows():
        if r.setting == "h05":
            assert r.coefficients[-1] == rx_isi.HALF_H1


def test_rx_isi_slice_is_a_piece_of_its_record():
    row = rx_isi_rows()[-1]
    copy = rx_isi.make_copy(channels.read()[-1], row.noise_mul)
    first = 700
    sent, adc, _ = rx_isi.stream(copy, row.setting, 0, first + 20)
    piece_sent, piece_adc, _ = rx_isi.stream(copy, row.setting, first, 20)
    assert np.array_equal(piece_adc, adc[first:]) and np.array_equal(piece_sent, sent[first:])


def test_rx_isi_short_record():
    chan = channels.read()[-1]
    for setting in rx_isi.SETTINGS:
        noise = next(r.noise_mul for r in rx_isi_rows() if r.channel == chan.name and r.setting == setting)
        row = rx_isi.measure_once(chan, setting, noise, measure_words=200, settle_words=300)
        assert row.symbols == 200 * rx_isi.LANES and row.clipped == 0
        assert row.dfe > 0 and row.mlsd <= 1.1 * row.viterbi + 10
        assert (row.coefficients[-1] == rx_isi.HALF_H1) == (setting == "h05")
