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


def setting(preset, cm2=0, cm1=0, cp1=0):
    return (preset, cm2, cm1, cp1)


def test_loss_marks_the_farthest_setting_and_the_retry_rejects_it():
    bowl = Bowl((0, -2, 40, 0))
    blocked = (0, -2, 40, 0)
    result = climb.climb(bowl, breaks=[blocked])
    kinds = [entry[0] for entry in result.trajectory]
    loss = kinds.index("loss")
    assert result.trajectory[loss] == ("loss", blocked)
    assert result.trajectory[loss + 1] == ("mark",) + setting(0, cm1=-2)
    assert result.trajectory[loss + 2] == ("restart", 1, 0)
    rejected = [entry for entry in result.trajectory[loss:] if entry[0] == "reject"]
    assert ("reject", climb.CM1, -1, 2) in rejected
    assert result.requested[blocked] == 1
    assert result.restarts == 1
    assert result.marked == [setting(0, cm1=-2)]
    assert result.reason == "converged"
    assert result.offsets == [0, -1, 0]
    assert result.windows <= climb.WINDOW_BUDGET and result.handshakes <= climb.HANDSHAKE_BUDGET


def test_loss_on_the_first_step_marks_that_step():
    bowl = Bowl((0, -2, 40, 0))
    result = climb.climb(bowl, breaks=[(0, -1, 40, 0)])
    assert result.marked == [setting(0, cm1=-1)]
    assert result.requested[(0, -1, 40, 0)] == 1
    retry = result.trajectory[[e[0] for e in result.trajectory].index("restart"):]
    assert ("reject", climb.CM1, -1, 2) in retry
    assert ("reject", climb.CM1, -1, 1) in retry
    assert result.offsets[1] == 0


def test_rejected_move_takes_no_handshake_and_no_window():
    bowl = Bowl((0, -2, 40, 0))
    result = climb.climb(bowl, breaks=[(0, -2, 40, 0)])
    after = result.trajectory[[e[0] for e in result.trajectory].index("restart") + 1:]
    handshakes = sum(1 for e in after if e[0] in ("preset", "step", "revert"))
    windows = sum(1 for e in after if e[0] == "window")
    assert handshakes == result.handshakes
    assert windows == result.windows
    for before, entry in zip(after, after[1:]):
        if before[0] == "reject":
            assert entry[0] in ("reject", "step")


def test_a_fifth_mark_replaces_the_oldest():
    base = climb.PRESETS[0]
    bowl = Bowl(base)
    neighbours = [(climb.CM1, -1), (climb.CM1, 1), (climb.CP1, -1), (climb.CP1, 1), (climb.CM2, 1)]
    breaks = []
    for tap, direction in neighbours:
        coef = list(base)
        coef[tap] += direction
        breaks.append(tuple(coef))
    result = climb.climb(bowl, breaks=breaks)
    marks = [entry[1:] for entry in result.trajectory if entry[0] == "mark"]
    assert marks[:5] == [setting(0, cm1=-1), setting(0, cm1=1), setting(0, cp1=-1), setting(0, cp1=1),
                         setting(0, cm2=1)]
    assert marks[5] == setting(0, cm1=-1)
    assert len(result.marked) == climb.MARKS_KEPT
    assert result.requested[breaks[0]] == 2
    assert result.reason == "failed"
    assert result.restarts == climb.MAX_RESTARTS + 1


def test_lock_breaking_preset_is_skipped_after_the_restart():
    bowl = Bowl((0, -4, 40, 0))
    result = climb.climb(bowl, breaks=[climb.PRESETS[2]])
    assert result.preset_mask == 1 << 2
    assert ("mark preset", 2) in result.trajectory
    assert result.requested[climb.PRESETS[2]] == 1
    assert result.preset_metrics[2] is None
    assert result.reason == "converged"
    assert result.coef == (0, -4, 40, 0)
