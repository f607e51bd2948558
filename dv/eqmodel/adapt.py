from dataclasses import dataclass, field
import numpy as np

from . import model


# SHARED CONSTANTS

DEFS = model.DEFS
REGS = model.REGS

FRAC = DEFS["BEQ_ADAPT_FRAC"]
TAP_SHIFT = DEFS["BEQ_TAP_GRAD_SHIFT"]
STRIDE = DEFS["BEQ_SAMPLE_STRIDE"]
LAT_UPDATE = DEFS["BEQ_LAT_UPDATE"]
LAT_MON = DEFS["BEQ_LAT_MON"]
LAT_MSE = DEFS["BEQ_LAT_MSE"]
LAT_DATA_DFE = DEFS["BEQ_LAT_DFE"] + 1
LAT_DATA_MLSD = DEFS["BEQ_LAT_MLSD"] + 1
LAT_DISAGREE = LAT_DATA_MLSD + 2
ERR_SAT = DEFS["BEQ_ERR_SAT"]
MSE_MAX = (1 << DEFS["BEQ_MSE_W"]) - 1
SETTLE_MAX = (1 << DEFS["BEQ_SETTLE_W"]) - 1
WINDOWS_MASK = (1 << DEFS["BEQ_WINDOWS_W"]) - 1
FILL = DEFS["BEQ_SWITCH_FILL"]
GAP = LAT_DATA_MLSD - LAT_DATA_DFE

COEFS = DEFS["BEQ_COEFS"]
MAIN = model.PRE
LEVEL = DEFS["BEQ_COEF_L"]
H1 = DEFS["BEQ_COEF_H1"]
PLUS1 = MAIN + 1

UPPER_LSB = REGS["BEQ_LIMIT_UPPER_LSB"]

GEAR_RESET = REGS["BEQ_GEAR_RESET"]
MU_FAST_RESET = GEAR_RESET & 0xF
MU_SLOW_RESET = (GEAR_RESET >> 4) & 0xF
FAST_SETS_RESET = GEAR_RESET >> 16
SETTLE_RESET = REGS["BEQ_SETTLE_RESET"]
WIN_RESET = REGS["BEQ_MON_WIN_RESET"]
PERIOD_RESET = REGS["BEQ_MON_PERIOD_RESET"]
MSE_THR_RESET = REGS["BEQ_MSE_THR_RESET"]

# register offsets by name, without the BEQ_REG_ prefix
ADDR = {k[len("BEQ_REG_"):]: v for k, v in REGS.items() if k.startswith("BEQ_REG_")}

IRQ_SETTLED = 1 << REGS["BEQ_IRQ_SETTLED"]
IRQ_LIMIT = 1 << REGS["BEQ_IRQ_LIMIT"]
IRQ_MSE = 1 << REGS["BEQ_IRQ_MSE"]


# COEFFICIENT FORMATS

def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def coef_bits(index):
    return model.H1_BITS if index == H1 else model.TAP_BITS


def coef_value(index, field):
    """A register field of coefficient index in its own format, L unsigned and the others signed."""
    if index == LEVEL:
        return field & model.LEVEL_MAX
    return signed(field, coef_bits(index))


def reset_coefs():
    coefs = [0] * COEFS
    coefs[MAIN] = model.TAP_ONE
    coefs[LEVEL] = model.RESET_LEVEL
    coefs[H1] = model.RESET_H1
    return coefs


def limit_reset(index):
    if index == MAIN:
        return 0
    if index == LEVEL:
        return REGS["BEQ_LIMIT_LEVEL_RESET"]
    return REGS["BEQ_LIMIT_H1_RESET"] if index == H1 else REGS["BEQ_LIMIT_TAP_RESET"]


def limit_mask(index):
    field = (1 << coef_bits(index)) - 1
    return (field << UPPER_LSB) | field


def limit_pair(index, word):
    return coef_value(index, word), coef_value(index, word >> UPPER_LSB)


def limit_word(lo, hi, index=0):
    field = (1 << coef_bits(index)) - 1
    return ((hi & field) << UPPER_LSB) | (lo & field)


def set_to_coefs(taps, level, h1):
    coefs = [0] * COEFS
    coefs[:len(taps)] = [int(t) for t in taps]
    coefs[LEVEL] = int(level)
    coefs[H1] = int(h1)
    return coefs


def gear_word(mu_fast, mu_slow, fast_sets):
    return (fast_sets << 16) | (mu_slow << 4) | mu_fast


def mon_word(enable, win, period):
    return (period << 12) | (win << 8) | int(enable)


def ctrl_word(enable, u_log2):
    return (u_log2 << 4) | int(enable)


# STIMULUS AND RESULT

@dataclass
class Stimulus:
    lanes: int
    post: int
    code: int
    adc: np.ndarray             # (W, lanes), the case's words
    valid: np.ndarray           # (W,)
    set0: list                  # coefficient values by index, loaded and committed before word 0
    mode: int = 0
    writes: dict = field(default_factory=dict)     # edge -> (addr, data)
    reads: list = field(default_factory=list)      # addresses read, (edge, addr)
    freeze: list = field(default_factory=list)     # (word, level)


@dataclass
class Result:
    schedule: model.Schedule    # set in use for every word of the run
    reads: list                 # (edge, addr, data)
    irq: list                   # irq level after every edge
    edges: int
    windows: list               # (last word, MSE value, load edge)
    updates: int
    boundaries: int


class Engine:
    """Edge-by-edge model of the coefficient set, adaptation, monitors, interrupts and registers."""

    def __init__(self, stim, tail=LAT_DISAGREE + 4):
        self.stim = stim
        self.lanes = stim.lanes
        self.ntaps = stim.post + 3
        self.adapted = [c for c in range(self.ntaps) if c != MAIN] + [LEVEL, H1]
        self.tap_shift = TAP_SHIFT
        self.residual = True
        self.h1_held_rule = "limit"     # study alternatives: "mask", "pointing"
        words = stim.adc.shape[0]
        last_read = max([e for e, _ in stim.reads] + [max(stim.writes, default=0)])
        self.edges = max(words, last_read + 1) + tail
        self.adc = np.zeros((self.edges + 2, self.lanes), dtype=np.int64)
        self.valid = np.zeros(self.edges + 2, dtype=bool)
        self.adc[:words] = np.where(stim.valid[:, None], stim.adc, 0)
        self.valid[:words] = stim.valid
        self.freeze = np.zeros(self.edges + 1, dtype=bool)
        for word, level in sorted(stim.freeze):
            self.freeze[word:] = bool(level)
        self.reset_registers()

    def built(self, index):
        return index < self.ntaps or index in (LEVEL, H1)

    def reset_registers(self):
        self.en = 0
        self.u_log2 = 0
        self.mu_fast, self.mu_slow, self.fast_sets = MU_FAST_RESET, MU_SLOW_RESET, FAST_SETS_RESET
        self.mask = 0
        self.limit_flags = 0
        self.settle_sets = SETTLE_RESET
        self.mon_en, self.win, self.period = 0, WIN_RESET, PERIOD_RESET
        self.irq_status = 0
        self.irq_enable = 0
        self.mse_thr = MSE_THR_RESET
        self.limits = [limit_reset(c) if self.built(c) else 0 for c in range(COEFS)]
        self.limit_shadow = list(self.limits)
        self.limit_written = [False] * COEFS
        self.mode_reg = self.stim.mode
        self.mode_use = self.stim.mode
        self.switch_end = -1
        self.switches = []
        self.drop_count = 0
        self.thr_en = 1

        # set 0 committed before word 0
        self.active = list(self.stim.set0)
        self.integ = [v << FRAC for v in self.active]
        self.shadow = list(self.active)
        self.written = [False] * COEFS
        self.set_count = 0
        self.fast_count = 0
        self.settle_count = 0
        self.settled = 0
        self.refs = list(self.active)
        self.mon_count = 0
        self.mon_sum = 0
        self.window_words = []
        self.windows_done = 0
        self.mse = 0
        self.mu_next = self.mu_fast
        self.adapting = 0
        self.irq = 0
        self.update_edges = []
        self.boundary_edges = []

    # DATAPATH OF ONE WORD

    def word(self, n, coefs, previous):
        lanes = self.lanes
        taps = np.array(coefs[:self.ntaps], dtype=np.int64)
        first = max(n - 1, 0)
        block = np.zeros((3, lanes), dtype=np.int64)
        block[first - n + 1:] = self.adc[first:n + 2]
        vblock = np.zeros(3, dtype=bool)
        vblock[first - n + 1:] = self.valid[first:n + 2]
        y = model.ffe(block, vblock, np.tile(taps, (3, 1)))[1]
        level = coefs[LEVEL]
        post = int(model.postcursor(level, coefs[H1]))
        out = model.dfe(y[None, :], [self.valid[n]], [level], [post], self.stim.code, 1, previous)
        return y, out, np.where(vblock[:, None], block, 0).reshape(-1)

    def sampled(self, n, phase, coefs, previous):
        y, out, x = self.word(n, coefs, previous)
        lanes = self.lanes
        lane = np.arange(phase, lanes, STRIDE)
        dec = out["dec"][0]
        chain = np.concatenate([[previous], dec[:-1]])
        error = out["e"][0][lane]
        a1 = model.AMPLITUDE[chain[lane]]

        # After reset or a gap lane 0 pairs a zero x(k-1) with the held decision, so it drops out of the
        # sums of c(+1) and h1; its x(k-1) is already 0.
        if self.valid[n] and (n == 0 or not self.valid[n - 1]):
            a1 = np.where(lane == 0, 0, a1)
        counts, held = self.update_sums(error, model.AMPLITUDE[dec[lane]], a1, x, lanes + lane, coefs[LEVEL])
        square = int(np.sum(np.minimum(np.abs(error), ERR_SAT) ** 2))
        last = out["last"] if self.valid[n] else previous
        return {"counts": counts, "held": held, "square": square, "lane": lane, "dec": dec[lane], "y": y}, last

    def regressors(self, x, position, a1, level):
        """Regressor of every tap index (j + PRE) at the sampled symbols.

        x is the flat record of the previous, the current and the next word, and position the sampled
        symbols' places in it. c(+1) takes the residual 8x(k-1) - L a(k-1) in quarter LSBs, because x(k-1)
        itself is nearly a multiple of a(k-1): c(+1) and h1 would then move along one slow direction only.
        While h1 is masked or at a limit the run uses the sum on x(k-1) instead."""
        out = {}
        for j in range(-model.PRE, self.stim.post + 1):
            if j == 0:
                continue
            sample = x[position - j]
            if j == 1 and self.residual:
                sample = (sample << (model.LEVEL_FRAC + 1)) - level * a1
            out[j + model.PRE] = sample
        return out

    def update_sums(self, error, a0, a1, x, position, level):
        """Update sums u of every coefficient index from the sampled lanes' errors, decisions and samples, and
        the sum of c(+1) on x(k-1) that replaces its own while h1 is held."""
        se = np.where(error < 0, -1, 1)
        counts = [0] * COEFS
        for index, regressor in self.regressors(x, position, a1, level).items():
            counts[index] = int(np.sum(-se * regressor))
        counts[LEVEL] = int(np.sum(se * a0))
        counts[H1] = int(np.sum(se * a1))
        return counts, int(np.sum(-se * x[position - 1]))

    def h1_held(self, mask, limits, count):
        """Whether h1 is held, so that c(+1) takes its sum on x(k-1): masked, or its integrator at a limit."""
        if mask >> H1 & 1:
            return True
        lo, hi = limit_pair(H1, limits[H1])
        value = self.integ[H1] >> FRAC
        if self.h1_held_rule == "limit":
            return value in (lo, hi)
        if self.h1_held_rule == "pointing":
            return value == hi and count > 0 or value == lo and count < 0
        return False

    # REGISTER READ, VALUE AFTER THE PREVIOUS EDGE

    def read(self, addr):
        a = ADDR
        if addr == a["ID"]:
            return REGS["BEQ_ID_VALUE"]
        if addr == a["BUILD"]:
            return self.lanes | (self.stim.post << 8) | (1 << 12) | ((self.stim.post + 3) << 16)
        if addr == a["CTRL"]:
            return self.thr_en
        if addr == a["MODE"]:
            return self.mode_reg
        if addr == a["STATUS"]:
            return self.mode_use | (int(self.switching) << 1)
        if addr == a["DROP_COUNT"]:
            return self.drop_count
        if addr == a["COMMIT"]:
            return 0
        if addr == a["ADAPT_CTRL"]:
            return ctrl_word(self.en, self.u_log2)
        if addr == a["ADAPT_GEAR"]:
            return gear_word(self.mu_fast, self.mu_slow, self.fast_sets)
        if addr == a["ADAPT_MASK"]:
            return self.mask
        if addr == a["ADAPT_STATUS"]:
            slow = int(self.fast_count >= self.fast_sets)
            return self.adapting | (slow << 1) | (self.settled << 2)
        if addr == a["LIMIT_FLAGS"]:
            return self.limit_flags
        if addr == a["SETTLE_CTRL"]:
            return self.settle_sets
        if addr == a["MON_CTRL"]:
            return mon_word(self.mon_en, self.win, self.period)
        if a["TAP0"] <= addr < a["TAP0"] + 4 * 11:
            c = (addr - a["TAP0"]) // 4
            return self.active[c] & 0xFFFFFFFF if c < self.ntaps else 0
        if addr == a["LEVEL"]:
            return self.active[LEVEL]
        if addr == a["H1"]:
            return self.active[H1] & 0xFFFFFFFF
        if addr == a["IRQ_STATUS"]:
            return self.irq_status
        if addr == a["IRQ_ENABLE"]:
            return self.irq_enable
        if addr == a["MSE"]:
            return self.mse
        if addr == a["DISAGREE"]:
            return None             # filled in once the MLSD decisions are known
        if addr == a["MSE_THR"]:
            return self.mse_thr
        if addr == a["MON_STATUS"]:
            return self.windows_done
        if a["LIMIT0"] <= addr < a["LIMIT0"] + 4 * COEFS:
            return self.limits[(addr - a["LIMIT0"]) // 4]
        raise ValueError(f"unmapped read {addr:#x}")

    @property
    def switching(self):
        return self.edge <= self.switch_end

    # REGISTER WRITE, AT ITS EDGE

    def write(self, addr, data, events):
        a = ADDR
        mask_built = sum(1 << c for c in range(COEFS) if self.built(c) and c != MAIN)
        if addr == a["CTRL"]:
            self.thr_en = data & 1
        elif addr == a["MODE"]:
            self.mode_reg = data & 1
        elif addr == a["DROP_COUNT"]:
            self.drop_count = 0
        elif addr == a["COMMIT"]:
            events["commit"] = data & 3
        elif addr == a["ADAPT_CTRL"]:
            self.en, self.u_log2 = data & 1, (data >> 4) & 7
        elif addr == a["ADAPT_GEAR"]:
            self.mu_fast, self.mu_slow, self.fast_sets = data & 0xF, (data >> 4) & 0xF, data >> 16
            events["gear"] = True
        elif addr == a["ADAPT_MASK"]:
            self.mask = data & mask_built
        elif addr == a["LIMIT_FLAGS"]:
            events["flags_clear"] = data & mask_built
        elif addr == a["SETTLE_CTRL"]:
            self.settle_sets = data & 0xFFFF
        elif addr == a["MON_CTRL"]:
            self.mon_en, self.win, self.period = data & 1, (data >> 8) & 0xF, (data >> 12) & 0xF
        elif a["TAP0"] <= addr < a["TAP0"] + 4 * 11:
            c = (addr - a["TAP0"]) // 4
            if c < self.ntaps:
                self.shadow[c] = coef_value(c, data)
                self.written[c] = True
        elif addr == a["LEVEL"]:
            self.shadow[LEVEL] = coef_value(LEVEL, data)
            self.written[LEVEL] = True
        elif addr == a["H1"]:
            self.shadow[H1] = coef_value(H1, data)
            self.written[H1] = True
        elif addr == a["IRQ_STATUS"]:
            events["irq_clear"] = data & 7
        elif addr == a["IRQ_ENABLE"]:
            self.irq_enable = data & 7
        elif addr == a["MSE_THR"]:
            self.mse_thr = data & 0xFFFFFFFF
        elif a["LIMIT0"] <= addr < a["LIMIT0"] + 4 * COEFS:
            c = (addr - a["LIMIT0"]) // 4
            if self.built(c) and c != MAIN:
                self.limit_shadow[c] = data & limit_mask(c)
                self.limit_written[c] = True
        else:
            raise ValueError(f"write to {addr:#x} not modelled")

    def load_limits(self):
        """Written limits into force, then every adapted coefficient of the new set and every integrator clamped
        to them, so that no integrator, masked or not, lies outside the limits in force."""
        for c in range(COEFS):
            if self.limit_written[c]:
                self.limits[c] = self.limit_shadow[c]
                self.limit_written[c] = False
        clamped = 0
        for c in self.adapted:
            lo, hi = limit_pair(c, self.limits[c])
            value = max(min(self.active[c], hi), lo)
            if value != self.active[c]:
                self.active[c] = value
                self.integ[c] = value << FRAC
                clamped |= 1 << c
                continue
            integ = max(min(self.integ[c], (hi << FRAC) + (1 << FRAC) - 1), lo << FRAC)
            if integ != self.integ[c]:
                self.integ[c] = integ
                clamped |= 1 << c
        return clamped

    # THE RUN

    def run(self):
        edges = self.edges
        pending = {}
        later = lambda edge, key, value: pending.setdefault(edge, []).append((key, value))  # noqa: E731
        used = np.zeros((edges, COEFS), dtype=np.int64)
        adapt_word = np.zeros(edges, dtype=bool)
        info = [None] * edges
        reads, irq = [], []
        windows = []
        writes = self.stim.writes
        read_at = dict(self.stim.reads)
        previous = 0
        valid_count = 0
        updates = boundaries = 0

        for e in range(edges):
            self.edge = e

            # reads see the state after edge e - 1
            if e in read_at:
                reads.append((e, read_at[e], self.read(read_at[e])))
            irq.append(int(bool(self.irq_status & self.irq_enable)))
            seen_en, seen_mask, seen_u = self.en, self.mask, self.u_log2
            seen_limits = list(self.limits)
            seen_gear = (self.mu_fast, self.mu_slow, self.fast_sets)
            seen_fast = self.fast_count
            seen_mon = (self.mon_en, self.win, max(self.win, self.period))
            seen_sets, seen_thr = self.settle_sets, self.mse_thr
            seen_active = list(self.active)
            seen_irq = self.irq_status
            seen_mode = self.mode_reg

            # word e
            used[e] = self.active
            phase = valid_count % STRIDE
            info[e], previous = self.sampled(e, phase, self.active, previous)
            valid_count += int(self.valid[e])
            adapt_word[e] = self.valid[e] and not self.freeze[e] and seen_en
            self.adapting = int(seen_en and not self.freeze[e])

            # update of word e - 11
            n = e - LAT_UPDATE
            clamped = 0
            boundary = False
            new_integ = list(self.integ)
            if n >= 0 and adapt_word[n]:
                updates += 1
                self.update_edges.append(e)
                mu = self.mu_next
                h1_held = self.h1_held(seen_mask, seen_limits, info[n]["counts"][H1])
                for c in self.adapted:
                    if seen_mask >> c & 1:
                        continue
                    lo, hi = limit_pair(c, seen_limits[c])
                    shift = mu + (self.tap_shift if c < self.ntaps else 0)
                    count = info[n]["counts"][c]
                    if c == PLUS1 and h1_held:
                        count = info[n]["held"]
                    value = self.integ[c] + ((count << FRAC) >> shift)
                    if value > (hi << FRAC) + (1 << FRAC) - 1:
                        value = (hi << FRAC) + (1 << FRAC) - 1
                        clamped |= 1 << c
                    if value < lo << FRAC:
                        value = lo << FRAC
                        clamped |= 1 << c
                    new_integ[c] = value
                if self.set_count + 1 >= 1 << seen_u:
                    boundary = True
                    self.set_count = 0
                else:
                    self.set_count += 1
            self.integ = new_integ
            if boundary:
                boundaries += 1
                self.boundary_edges.append(e)
                for c in self.adapted:
                    self.active[c] = self.integ[c] >> FRAC
                if self.fast_count < seen_gear[2]:
                    self.fast_count += 1

            # register writes at edge e
            events = {}
            if e in writes:
                self.write(*writes[e], events)
            commit = events.get("commit", 0)
            if commit == 1 and not any(self.written) and not any(self.limit_written):
                commit = 0
            if commit & 2:
                self.active = reset_coefs()
                self.integ = [v << FRAC for v in self.active]
                self.shadow = list(self.active)
                self.written = [False] * COEFS
                self.fast_count = 0
                self.set_count = 0
                clamped = 0
            elif commit & 1:
                for c in range(COEFS):
                    if self.written[c]:
                        self.active[c] = self.shadow[c]
                        self.integ[c] = self.shadow[c] << FRAC
                        self.written[c] = False
                        clamped &= ~(1 << c)
            if commit:
                clamped |= self.load_limits()
            if events.get("gear"):
                self.fast_count = 0
            if boundary or commit:
                later(e + 1, "settle", bool(commit))
            if clamped:
                later(e + 1, "limit", clamped)

            # step of the update at the next edge, the gear as seen at this edge
            mu_fast, mu_slow, fast_sets = seen_gear
            self.mu_next = mu_fast if seen_fast < fast_sets else mu_slow

            # mode switch
            if e > self.switch_end and seen_mode != self.mode_use:
                self.mode_use = seen_mode
                self.switches.append((e, seen_mode))
                if seen_mode:
                    self.switch_end = e + FILL + GAP - 1
                else:
                    self.switch_end = e + GAP - 1
                    for i in range(GAP):
                        word = e - LAT_DATA_MLSD + i
                        if word >= 0 and self.valid[word]:
                            later(e + i, "drop", 1)

            # monitor takes word e - 10
            m = e - LAT_MON
            mon_en, win, period = seen_mon
            if m >= 0:
                if not mon_en:
                    self.mon_count = 0
                elif self.valid[m]:
                    q = self.mon_count % (1 << period)
                    self.mon_count += 1
                    if q < 1 << win:
                        if q == 0:
                            self.mon_sum = 0
                            self.window_words = []
                        self.mon_sum += info[m]["square"]
                        self.window_words.append(m)
                        if q == (1 << win) - 1:
                            total = min(self.mon_sum, MSE_MAX)
                            later(e + 2, "mse", total)
                            windows.append((m, total, e + 2, list(self.window_words), win))

            # settle, limit, window results and interrupts of earlier edges
            sets = limit_sets = 0
            for key, value in pending.pop(e, []):
                if key == "settle":
                    if value:
                        self.refs = list(seen_active)
                        self.settle_count = 0
                        self.settled = 0
                    elif all(abs(seen_active[c] - self.refs[c]) <= 1 for c in self.adapted):
                        self.settle_count = min(self.settle_count + 1, SETTLE_MAX)
                        if self.settle_count >= seen_sets and not self.settled:
                            self.settled = 1
                            later(e + 1, "settled", 1)
                    else:
                        self.refs = list(seen_active)
                        self.settle_count = 0
                        self.settled = 0
                elif key == "limit":
                    limit_sets |= value
                    sets |= IRQ_LIMIT
                elif key == "mse":
                    self.mse = value
                    self.windows_done = (self.windows_done + 1) & WINDOWS_MASK
                    if value > seen_thr:
                        later(e + 1, "mse_irq", 1)
                elif key == "mse_irq":
                    sets |= IRQ_MSE
                elif key == "settled":
                    sets |= IRQ_SETTLED
                elif key == "drop":
                    self.drop_count = min(self.drop_count + 1, 0xFFFFFFFF)
            self.limit_flags = (self.limit_flags & ~events.get("flags_clear", 0)) | limit_sets
            self.irq_status = (seen_irq & ~events.get("irq_clear", 0)) | sets

        self.used = used
        self.info = info
        schedule = model.Schedule(used[:, :self.ntaps], used[:, LEVEL], used[:, H1])
        return Result(schedule, reads, irq, edges, windows, updates, boundaries)


# MLSD-CARRIED WORDS AND DISAGREEMENT

def mlsd_words(mode, switches, words):
    """Words that the data port carries from the MLSD path, by the switch rules of the mode register."""
    carried = np.zeros(words, dtype=bool)
    start = 0 if mode else None
    for edge, to in switches:
        if to and start is None:
            start = edge + FILL + GAP - LAT_DATA_MLSD
        elif not to and start is not None:
            carried[max(start, 0):max(edge - LAT_DATA_MLSD, 0)] = True
            start = None
    if start is not None:
        carried[max(start, 0):] = True
    return carried


def disagreements(engine, result, mlsd_dec):
    """DISAGREE value of every complete window, with its load edge, from the MLSD decisions (W, lanes)."""
    words = mlsd_dec.shape[0]
    carried = mlsd_words(engine.stim.mode, engine.switches, engine.edges) & engine.valid[:engine.edges]
    loads = []
    for last, _, _, window_words, _ in result.windows:
        count = 0
        for w in window_words:
            if w < words and carried[w]:
                lane = engine.info[w]["lane"]
                count += int(np.count_nonzero(mlsd_dec[w][lane] != engine.info[w]["dec"]))
        loads.append((last + LAT_DISAGREE, count))
    return loads


def resolve_reads(result, loads):
    """Reads with the DISAGREE values filled in: the last load at or before the previous edge."""
    out = []
    for edge, addr, data in result.reads:
        if data is None:
            data = 0
            for load, value in loads:
                if load <= edge - 1:
                    data = value
        out.append((edge, addr, data))
    return out
