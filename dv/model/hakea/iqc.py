"""Bit-exact model of the quadrature-imbalance corrector."""

from collections import deque
from dataclasses import dataclass, field

from . import fp

CHANNELS = 16
COEF_W = 18
COEF_FRAC = 14
WLOG_MIN = 14
WLOG_MAX = 18
LATENCY = 4  # a sample on the ports in cycle t is offered in cycle t+4
TAN40 = 0x3F56CF3C

REJ_NONE, REJ_ZERO_VAR, REJ_GAIN, REJ_DET, REJ_PHASE = range(5)
REJECT_NAMES = ["none", "zero_var", "gain", "det", "phase"]

# the model cannot know the solver's exact cycle count, so stimulus keeps
# chirp markers and register checks this many cycles clear of a window end
SOLVE_GUARD = 8192

IRQ_SEQ = 1 << 4
IRQ_SOLVED = 1 << 5
IRQ_REJECT = 1 << 6
IRQ_OVERRUN = 1 << 7
IRQ_SWAP = 1 << 8
IRQ_DISCARD = 1 << 9
IRQ_IQC_MASK = 0x3F0

REG_IQC_CTRL = 0x040
REG_IQC_STATUS = 0x044
REG_IQC_REJECT0 = 0x048
REG_IQC_REJECT1 = 0x04C
REG_IQC_COEF_SEL = 0x050
REG_IQC_CIQ = 0x054
REG_IQC_CQQ = 0x058
REG_IQC_DC = 0x05C
REG_IQC_DISCARDS = 0x060
REG_IQC_SEQ_ERRORS = 0x064
REG_IQC_WINDOWS = 0x068
REG_IQC_SWAPS = 0x06C
REG_IRQ_STATUS = 0x00C


@dataclass(frozen=True)
class Coef:
    c_iq: int = 0
    c_qq: int = 1 << COEF_FRAC
    dc_i: int = 0
    dc_q: int = 0


IDENTITY = Coef()


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return low if value < low else high if value > high else value


def round_half_even_scaled(bits, frac):
    """A binary32 value times 2^frac rounded to the nearest integer, ties to even."""
    mag = fp.f32_mag(bits)
    shift = -fp.F32_UNIT - frac  # value * 2^frac = mag / 2^shift
    kept = mag >> shift
    rest = mag - (kept << shift)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and (kept & 1)):
        kept += 1
    return -kept if bits & 0x80000000 else kept


def _mul_f32(x, y):
    """RNE32(x * y) of two finite binary32 values, exact product."""
    negative = bool((x ^ y) & 0x80000000)
    return fp.round_f32(negative, fp.f32_mag(x) * fp.f32_mag(y), 2 * fp.F32_UNIT)


def solve_channel(sums, wlog):
    """Solver steps 1 to 11 for one channel.

    sums is (S_I, S_Q, S_II, S_QQ, S_IQ). Returns (reason, Coef or None, detail).
    """
    s_i, s_q, s_ii, s_qq, s_iq = sums
    count = 1 << wlog
    var_i = count * s_ii - s_i * s_i
    var_q = count * s_qq - s_q * s_q
    cov = count * s_iq - s_i * s_q
    detail = {"V_I": var_i, "V_Q": var_q, "C": cov}
    if var_i == 0 or var_q == 0:
        return REJ_ZERO_VAR, None, detail
    if 4 * var_q < var_i or var_q > 4 * var_i:
        return REJ_GAIN, None, detail
    v_i = fp.round_f32(False, var_i, -2 * wlog)
    v_q = fp.round_f32(False, var_q, -2 * wlog)
    c = fp.round_f32(cov < 0, abs(cov), -2 * wlog) if cov else 0
    det_value = fp.f32_int(v_i) * fp.f32_int(v_q) - fp.f32_int(c) * fp.f32_int(c)
    det = fp.round_f32(det_value < 0, abs(det_value), 2 * fp.F32_UNIT) if det_value else 0
    detail.update({"vI": v_i, "vQ": v_q, "c": c, "D": det})
    if fp.f32_class(det) != fp.FINITE or det & 0x80000000:
        return REJ_DET, None, detail
    root = fp.rsqrt(det)
    detail["r"] = root
    if fp.f32_class(root) != fp.FINITE or root & 0x80000000:
        return REJ_DET, None, detail
    c_iq = _mul_f32(c ^ 0x80000000, root)
    c_qq = _mul_f32(v_i, root)
    detail.update({"c_iq_f32": c_iq, "c_qq_f32": c_qq})
    if fp.f32_sort_key(c_iq & 0x7FFFFFFF) > fp.f32_sort_key(TAN40):
        return REJ_PHASE, None, detail
    fixed_iq = sat(round_half_even_scaled(c_iq, COEF_FRAC), COEF_W)
    fixed_qq = sat(round_half_even_scaled(c_qq, COEF_FRAC), COEF_W)
    dc_i = (s_i + (1 << (wlog - 1))) >> wlog
    dc_q = (s_q + (1 << (wlog - 1))) >> wlog
    return REJ_NONE, Coef(fixed_iq, fixed_qq, dc_i, dc_q), detail


def solve_set(sums, wlog):
    """All channels of one window. Returns (reasons, coefs, mask)."""
    reasons = []
    coefs = []
    mask = 0
    for chan in range(CHANNELS):
        reason, coef, _ = solve_channel(sums[chan], wlog)
        reasons.append(reason)
        coefs.append(coef)
        if reason == REJ_NONE:
            mask |= 1 << chan
    return reasons, coefs, mask


def correct(coef, x_i, x_q, enabled=True):
    """One corrected sample (yI, yQ)."""
    if not enabled:
        return x_i, x_q
    d_i = x_i - coef.dc_i
    d_q = x_q - coef.dc_q
    y_q = (coef.c_iq * d_i + coef.c_qq * d_q + (1 << (COEF_FRAC - 1))) >> COEF_FRAC
    return sat(d_i, 16), sat(y_q, 16)


def pack_beat(y_i, y_q):
    return ((y_q & 0xFFFF) << 16) | (y_i & 0xFFFF)


def ctrl_word(correct_en, estimate_en, wlog):
    return (1 if correct_en else 0) | (2 if estimate_en else 0) | ((wlog & 0x1F) << 8)


@dataclass
class Beat:
    cycle: int      # cycle in which the beat is accepted
    tdata: int
    tuser: int


@dataclass
class Solved:
    end_cycle: int
    wlog: int
    sums: list
    reasons: list
    coefs: list
    mask: int


class StimulusError(Exception):
    """Stimulus that leaves the expected outcome open under the specification."""


@dataclass
class Corrector:
    correct_en: bool = False
    estimate_en: bool = False
    wlog: int = 14
    active: list = field(default_factory=lambda: [IDENTITY] * CHANNELS)
    reasons: list = field(default_factory=lambda: [REJ_NONE] * CHANNELS)
    strict: bool = True

    def __post_init__(self):
        self.expected = None
        self.window = None        # (wlog, frames, sums) of the window in progress
        self.pending = None       # Solved waiting for a chirp marker
        self.solved = []          # every Solved, in order
        self.last_window_end = None
        self.discards = 0
        self.seq_errors = 0
        self.windows = 0
        self.swaps = 0
        self.irq = 0
        self.out_valid = False
        self.out_beat = None
        self.in_flight = deque()  # (cycle at the output register edge, tdata, tuser)
        self.beats = []
        self.cycle = 0
        self.swap_log = []        # (cycle, mask)
        self.discard_log = []

    # CONFIGURATION

    def write_ctrl(self, word):
        wlog = (word >> 8) & 0x1F
        if wlog < WLOG_MIN or wlog > WLOG_MAX:
            return False
        self.correct_en = bool(word & 1)
        estimate = bool(word & 2)
        if self.estimate_en and not estimate:
            self.window = None
        self.estimate_en = estimate
        self.wlog = wlog
        return True

    def ctrl(self):
        return ctrl_word(self.correct_en, self.estimate_en, self.wlog)

    # CYCLE STEP

    def _guard_check(self, what):
        if self.strict and self.last_window_end is not None and \
                self.cycle - self.last_window_end <= SOLVE_GUARD:
            raise StimulusError("%s in cycle %d is within %d cycles of the window end in "
                                "cycle %d" % (what, self.cycle, SOLVE_GUARD,
                                              self.last_window_end))

    def _finish_window(self):
        wlog, _, sums = self.window
        reasons, coefs, mask = solve_set(sums, wlog)
        solved = Solved(self.cycle, wlog, [tuple(s) for s in sums], reasons, coefs, mask)
        self.solved.append(solved)
        if self.pending is not None:
            self.irq |= IRQ_OVERRUN
        self.pending = solved
        self.reasons = list(reasons)
        self.windows += 1
        self.irq |= IRQ_SOLVED
        if mask != (1 << CHANNELS) - 1:
            self.irq |= IRQ_REJECT
        self.last_window_end = self.cycle
        self.window = None

    def _sample(self, chan, x_i, x_q, chirp):
        if self.expected is not None and chan != self.expected:
            self.seq_errors += 1
            self.irq |= IRQ_SEQ
            self.window = None
        self.expected = (chan + 1) % CHANNELS
        marker = bool(chirp) and chan == 0
        if marker:
            self._guard_check("chirp marker")
            if self.pending is not None:
                for c in range(CHANNELS):
                    if self.pending.mask >> c & 1:
                        self.active[c] = self.pending.coefs[c]
                self.swap_log.append((self.cycle, self.pending.mask))
                self.pending = None
                self.swaps += 1
                self.irq |= IRQ_SWAP
        y_i, y_q = correct(self.active[chan], x_i, x_q, self.correct_en)
        tuser = (chan & 0xF) | (0x10 if marker else 0)
        self.in_flight.append((self.cycle + LATENCY - 1, pack_beat(y_i, y_q), tuser))
        if self.estimate_en:
            if self.window is None and chan == 0:
                self.window = (self.wlog, 0, [[0, 0, 0, 0, 0] for _ in range(CHANNELS)])
            if self.window is not None:
                wlog, frames, sums = self.window
                acc = sums[chan]
                acc[0] += x_i
                acc[1] += x_q
                acc[2] += x_i * x_i
                acc[3] += x_q * x_q
                acc[4] += x_i * x_q
                if chan == CHANNELS - 1:
                    frames += 1
                    self.window = (wlog, frames, sums)
                    if frames == 1 << wlog:
                        self._finish_window()

    def step(self, valid, chan=0, x_i=0, x_q=0, chirp=0, tready=1):
        """One clock cycle of ADC input and stream ready."""
        if valid:
            self._sample(chan, x_i, x_q, chirp)
        accepted = self.out_valid and bool(tready)
        if accepted:
            self.beats.append(Beat(self.cycle, self.out_beat[0], self.out_beat[1]))
        arriving = None
        if self.in_flight and self.in_flight[0][0] == self.cycle:
            arriving = self.in_flight.popleft()
        if arriving is not None:
            if self.out_valid and not accepted:
                self.discards += 1
                self.irq |= IRQ_DISCARD
                self.discard_log.append((self.cycle, arriving[1], arriving[2]))
            else:
                self.out_beat = (arriving[1], arriving[2])
                self.out_valid = True
        elif accepted:
            self.out_valid = False
        self.cycle += 1

    # REGISTER VIEW

    def registers(self):
        """Expected readback: list of (offset, select, value, mask)."""
        self._guard_check("register check")
        regs = [
            (REG_IQC_CTRL, 0, self.ctrl(), 0xFFFFFFFF),
            (REG_IQC_STATUS, 0, 1 if self.pending is not None else 0, 0x1),
        ]
        reject0 = 0
        reject1 = 0
        for c in range(8):
            reject0 |= self.reasons[c] << (4 * c)
            reject1 |= self.reasons[c + 8] << (4 * c)
        regs.append((REG_IQC_REJECT0, 0, reject0, 0xFFFFFFFF))
        regs.append((REG_IQC_REJECT1, 0, reject1, 0xFFFFFFFF))
        for c in range(CHANNELS):
            coef = self.active[c]
            regs.append((REG_IQC_CIQ, c, coef.c_iq & 0xFFFFFFFF, 0xFFFFFFFF))
            regs.append((REG_IQC_CQQ, c, coef.c_qq & 0xFFFFFFFF, 0xFFFFFFFF))
            regs.append((REG_IQC_DC, c, ((coef.dc_q & 0xFFFF) << 16) | (coef.dc_i & 0xFFFF),
                         0xFFFFFFFF))
        regs.append((REG_IQC_DISCARDS, 0, self.discards & 0xFFFFFFFF, 0xFFFFFFFF))
        regs.append((REG_IQC_SEQ_ERRORS, 0, self.seq_errors & 0xFFFFFFFF, 0xFFFFFFFF))
        regs.append((REG_IQC_WINDOWS, 0, self.windows & 0xFFFFFFFF, 0xFFFFFFFF))
        regs.append((REG_IQC_SWAPS, 0, self.swaps & 0xFFFFFFFF, 0xFFFFFFFF))
        regs.append((REG_IRQ_STATUS, 0, self.irq, IRQ_IQC_MASK))
        return regs
