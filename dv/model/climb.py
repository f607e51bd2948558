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
    restarts: int = 0
    marked: list = field(default_factory=list)
    preset_mask: int = 0
    requested: dict = field(default_factory=dict)


class LockLost(Exception):
    pass


MARKS_KEPT = 4
MAX_RESTARTS = 8


def climb(measure, presets=PRESETS, limits=LIMITS, sum_max=SUM_MAX, start_step=START_STEP, cm2_search=True,
          window_budget=WINDOW_BUDGET, handshake_budget=HANDSHAKE_BUDGET, breaks=(), max_restarts=MAX_RESTARTS):
    """The specified climb. measure(coef) returns an eye.Window at the partner setting coef.

    breaks holds the partner settings (c(-2), c(-1), c(0), c(+1)) at which our
    frame lock is lost. A loss restarts training: the supervisor counts a
    restart, the request engine runs a blind pass with the recovery index and
    the climber starts again from the presets, skipping the marked presets
    and rejecting moves onto marked settings. The counts in the result are
    those of the last attempt, as HCL_COUNT shows them.
    """
    breaks = {tuple(b) for b in breaks}
    partner = Partner(limits, sum_max)
    trajectory = []
    count = {"windows": 0, "handshakes": 0}
    requested = {}
    marked = []
    preset_mask = 0
    recovery_index = 0
    restarts = 0

    def apply(coef):
        coef = tuple(coef)
        requested[coef] = requested.get(coef, 0) + 1
        if coef in breaks:
            trajectory.append(("loss", coef))
            raise LockLost()

    def preset(index):
        partner.preset(presets[index])
        count["handshakes"] += 1
        trajectory.append(("preset", index, tuple(partner.coef)))
        apply(partner.coef)

    def step(tap, direction, kind):
        status = partner.step(tap, direction)
        count["handshakes"] += 1
        trajectory.append((kind, tap, direction, status, tuple(partner.coef)))
        if status == "updated":
            apply(partner.coef)
        return status

    def window():
        result = measure(tuple(partner.coef))
        count["windows"] += 1
        trajectory.append(("window", tuple(partner.coef), tuple(result.heights), result.minimum, result.closed))
        return result.metric()

    def mark(setting):
        if setting in marked:
            return
        marked.append(setting)
        if len(marked) > MARKS_KEPT:
            marked.pop(0)
        trajectory.append(("mark",) + setting)

    state = {"move": None}

    def attempt():
        nonlocal preset_mask
        count["windows"] = 0
        count["handshakes"] = 0

        # PRESETS
        if preset_mask == (1 << len(presets)) - 1:
            preset_mask = 0
            marked.clear()
        preset_metrics = [None] * len(presets)
        best = None
        for index in range(len(presets)):
            if preset_mask >> index & 1:
                continue
            state["move"] = ("preset", index)
            preset(index)
            preset_metrics[index] = window()
            if best is None or eye.better(preset_metrics[index], preset_metrics[best]):
                best = index
        state["move"] = ("preset", best)
        if best != len(presets) - 1:
            preset(best)
        state["move"] = None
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
                    settings = []
                    for k in range(1, size + 1):
                        moved = list(offsets)
                        moved[tap] += k * direction
                        settings.append((best, moved[CM2], moved[CM1], moved[CP1]))
                    if any(s in marked for s in settings):
                        trajectory.append(("reject", tap, direction, size))
                        continue
                    taken = 0
                    while taken < size:
                        state["move"] = ("move", settings, taken + 1)
                        if step(tap, direction, "step") != "updated":
                            break
                        taken += 1
                    # A refused step was not applied and is never marked.
                    state["move"] = ("move", settings, taken) if taken else None
                    if taken == 0:
                        continue
                    metric = window()
                    if eye.better(metric, recorded):
                        recorded = metric
                        offsets[tap] += taken * direction
                        last_direction[tap] = direction
                        trajectory.append(("accept", tap, direction, taken, metric))
                        state["move"] = None
                        accepted_in_pass = True
                        break
                    for _ in range(taken):
                        if step(tap, -direction, "revert") != "updated":
                            raise RuntimeError("partner refused a revert")
                    state["move"] = None
                if reason:
                    break
            if reason is None and not accepted_in_pass:
                if size == 1:
                    reason = "converged"
                size //= 2
        return best, offsets, recorded, reason, preset_metrics

    # RESTARTS
    while True:
        try:
            best, offsets, recorded, reason, preset_metrics = attempt()
            break
        except LockLost:
            pass
        kind, *detail = state["move"] or (None,)
        if kind is None:
            trajectory.append(("no mark",))
        elif kind == "preset":
            preset_mask |= 1 << detail[0]
            trajectory.append(("mark preset", detail[0]))
        else:
            settings, farthest = detail
            mark(settings[farthest - 1])
        restarts += 1
        if restarts > max_restarts:
            return Result(None, None, tuple(partner.coef), None, count["windows"], count["handshakes"], "failed",
                          [], trajectory, restarts, list(marked), preset_mask, requested)
        index = recovery_index
        if preset_mask != (1 << len(presets)) - 1:
            while preset_mask >> index & 1:
                index = (index + 1) % len(presets)
        partner.preset(presets[index])
        trajectory.append(("restart", restarts, index))
        recovery_index = (index + 1) % len(presets)
        requested[tuple(partner.coef)] = requested.get(tuple(partner.coef), 0) + 1
        if tuple(partner.coef) in breaks:
            raise RuntimeError("the blind preset breaks lock as well")

    return Result(best, [offsets[CM2], offsets[CM1], offsets[CP1]], tuple(partner.coef), recorded,
                  count["windows"], count["handshakes"], reason, preset_metrics, trajectory, restarts,
                  list(marked), preset_mask, requested)
