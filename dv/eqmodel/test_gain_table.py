from . import gain, model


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


def test_chosen_metric_follows_from_the_table():
    rows, label = gain.read_table()
    assert gain.choose(rows).label() == label
    metric = gain.variant_by_label(label)
    assert metric.pm_bits <= model.PROVISIONAL.pm_bits
    assert label == model.SPEC.label()
