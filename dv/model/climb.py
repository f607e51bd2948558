import re
from dataclasses import dataclass, field
from pathlib import Path

from . import eye

FIELDS = Path(__file__).resolve().parents[2] / "rtl" / "include" / "blt_fields.vh"
TAP_NAMES = ("c(-2)", "c(-1)", "c(0)", "c(+1)")
CM2, CM1, C0, CP1 = range(4)


def _value(text):
    number = re.fullmatch(r"\s*(-?)\s*\d*'s?d(\d+)\s*", text)
    if number is None:
        raise ValueError(f"cannot read {text!r} in the field include")
    return -int(number.group(2)) if number.group(1) else int(number.group(2))


def _read_fields(path=FIELDS):
    text = path.read_text()
    presets = []
    for p in range(4):
        body = re.search(rf"PRESET{p}_INIT\s*=\s*\{{([^}}]*)\}}", text).group(1)
        cp1, c0, cm1, cm2 = (_value(v) for v in body.split(","))
        presets.append((cm2, cm1, c0, cp1))
    limits = []
    for name in ("CM2", "CM1", "C0", "CP1"):
        low = _value(re.search(rf"{name}_MIN_INIT\s*=\s*([^;]*);", text).group(1))
        high = _value(re.search(rf"{name}_MAX_INIT\s*=\s*([^;]*);", text).group(1))
        limits.append((low, high))
    sum_max = _value(re.search(r"SUM_MAX_INIT\s*=\s*([^;]*);", text).group(1))
    return tuple(presets), tuple(limits), sum_max


PRESETS, LIMITS, SUM_MAX = _read_fields()
WINDOW_BUDGET = 80
HANDSHAKE_BUDGET = 250
START_STEP = 2


class Partner:
    """Partner responder reduced to its coefficient rules."""

    def __init__(self, limits=LIMITS, sum_max=SUM_MAX):
        self.limits = limits
        self.sum_max = sum_max
        self.coef = None

    def preset(self, values):
        self.coef = list(values)
        return "updated"

    def step(self, tap, direction):
        if self.coef is None:
            return "not updated"
        value = self.coef[tap]
        low, high = self.limits[tap]
        total = sum(abs(c) for c in self.coef)
        raises = abs(value + direction) > abs(value)
        if direction > 0 and (value >= high or (raises and total >= self.sum_max)):
            return "maximum"
        if direction < 0 and (value <= low or (raises and total >= self.sum_max)):
            return "minimum"
        self.coef[tap] += direction
        return "updated"


@dataclass
class Result:
    best_preset: int
    offsets: list
    coef: tuple
    metric: tuple
    windows: int
    handshakes: int
    reason: str
    preset_metrics: list
    trajectory: list = field(default_factory=list)


def climb(measure, presets=PRESETS, limits=LIMITS, sum_max=SUM_MAX, start_step=START_STEP, cm2_search=True,
          window_budget=WINDOW_BUDGET, handshake_budget=HANDSHAKE_BUDGET):
    """The specified climb. measure(coef) returns an eye.Window at the partner setting coef."""
    partner = Partner(limits, sum_max)
    trajectory = []
    count = {"windows": 0, "handshakes": 0}

    def preset(index):
        partner.preset(presets[index])
        count["handshakes"] += 1
        trajectory.append(("preset", index, tuple(partner.coef)))

    def step(tap, direction, kind):
        status = partner.step(tap, direction)
        count["handshakes"] += 1
        trajectory.append((kind, tap, direction, status, tuple(partner.coef)))
        return status

    def window():
        result = measure(tuple(partner.coef))
        count["windows"] += 1
        trajectory.append(("window", tuple(partner.coef), tuple(result.heights), result.minimum, result.closed))
        return result.metric()

    # PRESETS
    preset_metrics = []
    best = 0
    for index in range(len(presets)):
        preset(index)
        preset_metrics.append(window())
        if eye.better(preset_metrics[index], preset_metrics[best]):
            best = index
    if best != len(presets) - 1:
        preset(best)
    recorded = preset_metrics[best]
    offsets = [0, 0, 0, 0]

    # COORDINATE DESCENT
    taps = [CM1, CP1] + ([CM2] if cm2_search else [])
    last_direction = {CM1: -1, CP1: -1, CM2: 1}
    size = start_step
    reason = None
    while reason is None:
        accepted_in_pass = False
        for tap in taps:
            for direction in (last_direction[tap], -last_direction[tap]):
                if count["windows"] >= window_budget:
                    reason = "window budget"
                elif count["handshakes"] >= handshake_budget:
                    reason = "handshake budget"
                if reason:
                    break
                taken = 0
                while taken < size and step(tap, direction, "step") == "updated":
                    taken += 1
                if taken == 0:
                    continue
                metric = window()
                if eye.better(metric, recorded):
                    recorded = metric
                    offsets[tap] += taken * direction
                    last_direction[tap] = direction
                    trajectory.append(("accept", tap, direction, taken, metric))
                    accepted_in_pass = True
                    break
                for _ in range(taken):
                    if step(tap, -direction, "revert") != "updated":
                        raise RuntimeError("partner refused a revert")
            if reason:
                break
        if reason is None and not accepted_in_pass:
            if size == 1:
                reason = "converged"
            size //= 2

    return Result(best, [offsets[CM2], offsets[CM1], offsets[CP1]], tuple(partner.coef), recorded,
                  count["windows"], count["handshakes"], reason, preset_metrics, trajectory)
