import numpy as np

from . import climb, eye


class Bowl:
    """Metric that falls away from one setting, one code per code of distance."""

    def __init__(self, centre, top=30):
        self.centre = centre
        self.top = top
        self.calls = []

    def __call__(self, coef):
        self.calls.append(coef)
        distance = sum(abs(a - b) for a, b in zip(coef, self.centre))
        height = max(self.top - distance, 0)
        closed = 0 if height else 100 * distance
        return eye.Window([0, 0, 0], [0, 0, 0], [height] * 3, height, 0, closed)


def test_partner_rules():
    partner = climb.Partner()
    assert partner.step(climb.CM1, -1) == "not updated"
    partner.preset((2, -12, 30, -4))
    assert partner.step(climb.CM1, -1) == "minimum"       # sum at 48
    assert partner.step(climb.CM1, 1) == "updated"        # lowers the magnitude
    assert partner.step(climb.CM1, -1) == "updated"
    partner.preset((8, 0, 16, 0))
    assert partner.step(climb.CM2, 1) == "maximum"
    assert partner.step(climb.CM2, -1) == "updated"
    partner.preset((0, 8, 40, 0))
    assert partner.step(climb.CM1, 1) == "maximum"


def test_presets_are_inside_the_limits():
    assert len(climb.PRESETS) == 4
    for preset in climb.PRESETS:
        assert sum(abs(c) for c in preset) <= climb.SUM_MAX
        for value, (low, high) in zip(preset, climb.LIMITS):
            assert low <= value <= high


def test_climb_reaches_bowl_centre():
    base = climb.PRESETS[0]
    centre = (base[0] + 1, base[1] - 3, base[2], base[3])
    bowl = Bowl(centre)
    result = climb.climb(bowl)
    assert result.reason == "converged"
    assert result.coef == centre
    assert result.metric == (30, 0)
    assert result.best_preset == 0
    assert result.offsets == [1, -3, 0]
    assert result.windows == len(bowl.calls)


def test_counts_and_accepted_moves_never_lower_the_metric():
    bowl = Bowl((0, -8, 34, -6))
    result = climb.climb(bowl)
    recorded = None
    handshakes = 0
    for entry in result.trajectory:
        if entry[0] in ("preset", "step", "revert"):
            handshakes += 1
        if entry[0] == "accept":
            assert recorded is None or eye.better(entry[4], recorded)
            recorded = entry[4]
    assert handshakes == result.handshakes
    assert result.windows == sum(1 for e in result.trajectory if e[0] == "window")


def test_window_budget_stops_before_a_move():
    bowl = Bowl((0, -20, 16, -12), top=60)
    result = climb.climb(bowl, window_budget=6)
    assert result.reason == "window budget"
    assert result.windows == 6


def test_handshake_budget_stops_before_a_move():
    bowl = Bowl((0, -20, 16, -12), top=60)
    result = climb.climb(bowl, handshake_budget=10)
    assert result.reason == "handshake budget"
    assert 10 <= result.handshakes <= 10 + 2 * climb.START_STEP


def test_window_only_after_a_step():
    # from preset 3, on the sum limit, decrements that raise a magnitude are refused and never measured
    bowl = Bowl((2, -12, 30, -4))
    result = climb.climb(bowl)
    assert result.best_preset == 3
    refused = [e for e in result.trajectory if e[0] == "step" and e[3] != "updated"]
    assert refused
    moved = True
    for entry in result.trajectory:
        if entry[0] == "window":
            assert moved
            moved = False
        elif entry[0] == "preset" or (entry[0] == "step" and entry[3] == "updated"):
            moved = True
        elif entry[0] == "revert":
            moved = False
