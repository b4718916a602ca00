# =============================================================================
# ib_eq_adapt_model.py : clock-exact model of the equalizer adaptation
# =============================================================================
"""ib_eq with its adaptation, clock by clock.

The model follows the equalizer datasheet: filtering and rounding (section
3), the tap write priority (4.2), gradient lanes, error factors, error mode,
tap update with rounding, leakage and saturation, discarded words,
singularity check over the tap lags and recovery, error and signal power,
mode switch, freezing, the step gear, the polarization start and the
separation level (5.1 to 5.13), and the status fields (7).

Every call of step() is one rising edge. Its inputs are the values held at
that edge, and its result is what the outputs show in the following clock,
so a testbench compares them at the falling edge after the same edge.
"""

from dataclasses import dataclass, field, replace
import math

import numpy as np

NPOL = 2
WE = 10
W_INTERP = 8
W_SYM = 10
W_TAP = 16
W_TAP_OP = 10
LOG2_SYM_UNIT = W_SYM - 4
LOG2_IN_UNIT = W_INTERP - 4
IN_ALIGN = WE - W_INTERP
TAP_ONE = 1 << (W_TAP - 2)

# Output shift of the filter, and the shifts that bring a squared magnitude
# to Q8.8 (error factor), to the power average and to the separation sums
EQ_SHIFT = (W_TAP_OP - 2) - (LOG2_SYM_UNIT - LOG2_IN_UNIT)
P_SHIFT = 2 * LOG2_SYM_UNIT - 8
POWER_SHIFT = 2 * LOG2_SYM_UNIT - 6
SEP_SHIFT = 2 * LOG2_SYM_UNIT - 4
SEP_Q_MAX = 2 ** (2 * W_SYM - 1 - SEP_SHIFT) - 1  # q saturates at 11 bits
LMS_BASE = 13 - (8 - LOG2_SYM_UNIT)
LATENCY = 7
UPDATE_AT = 11
POWER_AT = 10
MODE_AT = 7
AGE_MAX = 64
IN_WORDS = 16
GEAR_LOW = (0x0600, 0x0300)
CMA, RDE = 1, 2
EST_LOG = {64: 8, 256: 6, 448: 5}
SEP_STAGES = 4
COST_CLOCKS = 12

# Centre taps of the nine polarization starts in Q2.14, xx, xy, yx, yy
STARTS = (
    (16384, 0, 0, 16384),
    (11585, 11585, -11585, 11585),
    (11585, -11585j, -11585j, 11585),
    (15137, 6270, -6270, 15137),
    (15137, -6270, 6270, 15137),
    (15137, -6270j, -6270j, 15137),
    (15137, 6270j, 6270j, 15137),
    (11585, 8192 - 8192j, -8192 - 8192j, 11585),
    (11585, 8192 + 8192j, -8192 + 8192j, 11585),
)


def round_shift(x, k):
    return (x + (1 << (k - 1))) >> k if k > 0 else x


def saturate(x, width):
    hi = (1 << (width - 1)) - 1
    lo = -(1 << (width - 1))
    return np.clip(x, lo, hi)


def tap_operand(taps):
    """Stored taps to the filter operand, range kept."""
    drop = W_TAP - W_TAP_OP
    if drop <= 0:
        return taps
    return saturate(round_shift(taps, drop), W_TAP_OP)


def trunc_shift(x, k):
    """x / 2^k truncated toward zero."""
    return np.where(x < 0, -((-x) >> k), x >> k)


@dataclass
class EqConfig:
    freeze: int = 0
    load_taps: int = 0
    mode: int = 0
    mu_cma: int = 10
    mu_rde: int = 12
    leak: int = 0
    sing_k: int = 6
    switch_words: int = 256
    switch_err: int = 0x0100
    cma_r2: int = 0x0D33
    rde_r2: tuple = (0x0200, 0x0A00, 0x1200)
    sing_thr: int = 0x4000
    sep_thr: int = 0x1000
    est: int = 0


@dataclass
class EqInputs:
    rst_n: int = 1
    valid: int = 0
    data: np.ndarray = None        # (NPOL, S, 2) complex integers
    side_epoch: int = 0
    side_bank: int = 0
    cfg: EqConfig = field(default_factory=EqConfig)
    epoch: int = 0
    window: np.ndarray = None      # (4, EQ_TAPS) complex integers
    restart: int = 0
    run: int = 1
    lock_loss: int = 0


@dataclass
class Word:
    k: int
    t: int
    y: np.ndarray                  # (NPOL, S) complex
    uq: np.ndarray                 # (NPOL in, G, T) complex samples of the gradient lanes
    lanes: np.ndarray
    check: bool
    run: int = 1
    singular: bool = False
    discarded: bool = False
    mode: int = CMA
    gear: int = 0
    d: np.ndarray = None           # (NPOL, G)
    d_rde: np.ndarray = None
    p: np.ndarray = None


class EqAdapt:
    def __init__(self, n=64, eq_taps=15):
        self.n = n
        self.p = n // 2
        self.s = 7 * self.p // 8
        self.g = self.s // 7
        self.taps_n = eq_taps
        self.c = (eq_taps - 1) // 2
        self.dly = (eq_taps - 1) // 4
        self.shift_lms = LMS_BASE + math.ceil(math.ceil(math.log2(self.g)) / 2)
        self.nlag = eq_taps
        self.sing_lat = 9 + self.nlag
        self.w_est = 2 ** EST_LOG[n]
        self.clock = 0
        self.reset_state(EqInputs(rst_n=0))

    # -------------------------------------------------------------------------
    # State
    # -------------------------------------------------------------------------
    def spike(self):
        w = np.zeros((4, self.taps_n), dtype=complex)
        w[0, self.c] = TAP_ONE
        w[3, self.c] = TAP_ONE
        return w

    def window_or_spike(self, load, window):
        if load:
            return np.array(window, dtype=complex).copy()
        return self.spike()

    def reset_state(self, inp):
        self.cfg = replace(inp.cfg)
        self.epoch = inp.epoch
        self.wr = np.zeros((4, self.taps_n), dtype=np.int64)
        self.wi = np.zeros((4, self.taps_n), dtype=np.int64)
        self.set_taps(self.window_or_spike(inp.cfg.load_taps, inp.window))
        pad = 2 * self.taps_n + 2 * self.s
        self.u = [np.zeros(pad, dtype=np.int64) for _ in range(4)]
        self.base = -pad
        self.words = {}
        self.count = 0
        self.state = CMA
        self.age = 0
        self.cma_words = 0
        self.acc = np.zeros((2, NPOL), dtype=np.int64)      # sig, err
        self.acc_in = 0
        self.in_words = 0
        self.singular_pulse = 0
        self.cma_met_pulse = 0
        self.outputs = {}
        self.checks = []               # [t_k, singular, cancelled]
        self.last_check = None
        self.est_reset(bool(inp.cfg.est) and not inp.cfg.load_taps)
        self.sep_reset()
        self.sep_pipe = [0] * SEP_STAGES

    def est_reset(self, pending):
        self.est_pending = pending
        self.est_words = 0
        self.est_m = np.zeros((3, 3), dtype=np.int64)
        self.est_done = None           # clock c of the last word added

    def sep_reset(self):
        self.sep_acc = np.zeros(3, dtype=np.int64)
        self.sep_words = 0

    def sep_level(self):
        """Separation test on the averages held now."""
        if self.sep_words < self.w_est:
            return 0
        xm, ym, zm = (int(v) // self.w_est for v in self.sep_acc)
        prod = xm * ym
        diff = self.g * zm - prod
        return int(abs(diff) * 2**15 < int(self.cfg.sep_thr) * prod)

    def start_choice(self):
        """First start of the smallest cost."""
        m = self.est_m
        costs = (2 * m[0, 0], 2 * m[1, 1], 2 * m[2, 2],
                 m[0, 0] + m[1, 1] + 2 * m[0, 1], m[0, 0] + m[1, 1] - 2 * m[0, 1],
                 m[0, 0] + m[2, 2] + 2 * m[0, 2], m[0, 0] + m[2, 2] - 2 * m[0, 2],
                 m[1, 1] + m[2, 2] + 2 * m[1, 2], m[1, 1] + m[2, 2] - 2 * m[1, 2])
        best = int(np.argmin(np.array([int(v) for v in costs], dtype=object)))
        w = np.zeros((4, self.taps_n), dtype=complex)
        for f in range(4):
            w[f, self.c] = STARTS[best][f]
        return best, w

    def set_taps(self, w):
        self.wr = np.rint(np.real(w)).astype(np.int64)
        self.wi = np.rint(np.imag(w)).astype(np.int64)

    def taps(self):
        """Live taps as an int array (4, T, 2)."""
        return np.stack([self.wr, self.wi], axis=-1)

    def powers(self):
        return self.acc // 16

    def gear(self):
        """Step gear from the input power average held now."""
        if self.in_words < IN_WORDS:
            return 0
        p_in = self.acc_in >> 4
        return 0 if p_in >= GEAR_LOW[0] else 1 if p_in >= GEAR_LOW[1] else 2

    def sig_floor(self):
        r1 = int(self.cfg.rde_r2[1])
        return r1 - (r1 >> 2)

    def status_mode(self):
        if self.cfg.mode in (1, 2):
            return self.cfg.mode
        return self.state

    # -------------------------------------------------------------------------
    # Filter
    # -------------------------------------------------------------------------
    def filter_word(self, k, data):
        """Append word k and form its S outputs with the live taps."""
        s, t_n, c, d = self.s, self.taps_n, self.c, self.dly
        for pol in range(NPOL):
            seq = np.asarray(data[pol]).reshape(-1)
            self.u[2 * pol] = np.concatenate([self.u[2 * pol], np.real(seq).astype(np.int64)])
            self.u[2 * pol + 1] = np.concatenate([self.u[2 * pol + 1], np.imag(seq).astype(np.int64)])
        n = s * k + np.arange(s) - d
        idx = 2 * n[:, None] + c - np.arange(t_n)[None, :] - self.base   # (S, T)
        ur = np.stack([self.u[0][idx], self.u[2][idx]])                  # (in, S, T)
        ui = np.stack([self.u[1][idx], self.u[3][idx]])
        acc_r = np.zeros((NPOL, s), dtype=np.int64)
        acc_i = np.zeros((NPOL, s), dtype=np.int64)
        op_r = tap_operand(self.wr)
        op_i = tap_operand(self.wi)
        for o in range(NPOL):
            for i in range(NPOL):
                f = 2 * o + i
                acc_r[o] += ur[i] @ op_r[f] - ui[i] @ op_i[f]
                acc_i[o] += ui[i] @ op_r[f] + ur[i] @ op_i[f]
        yr_raw = round_shift(acc_r, EQ_SHIFT)
        yi_raw = round_shift(acc_i, EQ_SHIFT)
        yr = saturate(yr_raw, W_SYM)
        yi = saturate(yi_raw, W_SYM)
        clips = int(np.count_nonzero(yr != yr_raw) + np.count_nonzero(yi != yi_raw))
        lanes = (k % 7) + 7 * np.arange(self.g)
        # The gradient lanes take the samples back to the CDC output scale
        uq = (ur[:, lanes, :] << IN_ALIGN) + 1j * (ui[:, lanes, :] << IN_ALIGN)  # (in, G, T)

        # Only the last word and its history are read again
        keep = 4 * s + 2 * t_n
        extra = len(self.u[0]) - keep
        if extra > 0:
            self.u = [v[extra:] for v in self.u]
            self.base += extra
        return yr, yi, clips, lanes, uq

    # -------------------------------------------------------------------------
    # Adaptation arithmetic
    # -------------------------------------------------------------------------
    def error_factors(self, y, mode):
        p = np.real(y).astype(np.int64) ** 2 + np.imag(y).astype(np.int64) ** 2
        r0, r1, r2 = (int(v) for v in self.cfg.rde_r2)
        radius = np.where(2 * p > (r1 + r2) << P_SHIFT, r2, np.where(2 * p <= (r0 + r1) << P_SHIFT, r0, r1))
        d_rde = saturate(round_shift(p - (radius << P_SHIFT), P_SHIFT), 16)
        d_cma = saturate(round_shift(p - (int(self.cfg.cma_r2) << P_SHIFT), P_SHIFT), 16)
        return (d_cma if mode == CMA else d_rde), d_rde, p

    def delta(self, word):
        """Rounded gradient of a word, (4, T) complex integers."""
        mu = self.cfg.mu_cma if word.mode == CMA else self.cfg.mu_rde
        m = mu + self.shift_lms - word.gear
        yl = word.y[:, word.lanes]                                       # (out, G)
        yr = np.real(yl).astype(np.int64)
        yi = np.imag(yl).astype(np.int64)
        ur = np.real(word.uq).astype(np.int64)                           # (in, G, T)
        ui = np.imag(word.uq).astype(np.int64)
        out_r = np.zeros((4, self.taps_n), dtype=np.int64)
        out_i = np.zeros((4, self.taps_n), dtype=np.int64)
        for o in range(NPOL):
            for i in range(NPOL):
                qr = yr[o][:, None] * ur[i] + yi[o][:, None] * ui[i]     # (G, T)
                qi = yi[o][:, None] * ur[i] - yr[o][:, None] * ui[i]
                gr = np.sum(word.d[o][:, None] * qr, axis=0) + (1 << (m - 1))
                gi = np.sum(word.d[o][:, None] * qi, axis=0) + (1 << (m - 1))
                out_r[2 * o + i] = gr >> m
                out_i[2 * o + i] = gi >> m
        return out_r, out_i

    def singular_test(self):
        """Cross-correlation of the X and Y rows at every lag -L to L."""
        wr, wi, n = self.wr, self.wi, self.taps_n
        half = (n - 1) // 2
        ex = round_shift(int(np.sum(wr[0] ** 2 + wi[0] ** 2 + wr[1] ** 2 + wi[1] ** 2)), 14)
        ey = round_shift(int(np.sum(wr[2] ** 2 + wi[2] ** 2 + wr[3] ** 2 + wi[3] ** 2)), 14)
        thr = int(self.cfg.sing_thr)
        ax = round_shift(thr * ex, 15)
        ay = round_shift(thr * ey, 15)
        for lag in range(-half, half + 1):
            x = slice(max(0, -lag), n - max(0, lag))
            y = slice(max(0, lag), n - max(0, -lag))
            cr_full = 0
            ci_full = 0
            for a, b in ((0, 2), (1, 3)):
                cr_full += int(np.sum(wr[a, x] * wr[b, y] + wi[a, x] * wi[b, y]))
                ci_full += int(np.sum(wi[a, x] * wr[b, y] - wr[a, x] * wi[b, y]))
            cr = round_shift(cr_full, 14)
            ci = round_shift(ci_full, 14)
            if cr * cr + ci * ci > ax * ay:
                return True
        return False

    def recover(self):
        neg = lambda v: np.minimum(-v, (1 << (W_TAP - 1)) - 1)
        new_r2 = neg(self.wr[1, ::-1])
        new_i2 = self.wi[1, ::-1].copy()
        new_r3 = self.wr[0, ::-1].copy()
        new_i3 = neg(self.wi[0, ::-1])
        self.wr[2], self.wi[2] = new_r2, new_i2
        self.wr[3], self.wi[3] = new_r3, new_i3

    # -------------------------------------------------------------------------
    # One clock
    # -------------------------------------------------------------------------
    def step(self, inp):
        t = self.clock
        self.clock += 1
        self.singular_pulse = 0
        self.cma_met_pulse = 0
        if not inp.rst_n:
            self.reset_state(inp)
            return self.snapshot(None)

        cfg = self.cfg
        new_epoch = bool(inp.valid and inp.side_epoch != self.epoch)
        restart = bool(inp.restart)
        start = restart or bool(inp.lock_loss)
        w_mode = self.words.get(t - MODE_AT)
        w_power = self.words.get(t - POWER_AT)
        w_update = self.words.get(t - UPDATE_AT)
        held_pow = self.powers()
        held_state = self.state
        held_gear = self.gear()

        # Error mode and factors, fixed at t_k + 7
        if w_mode is not None:
            if cfg.mode == 1:
                w_mode.mode = CMA
            elif cfg.mode == 2:
                w_mode.mode = RDE
            else:
                w_mode.mode = held_state
            w_mode.gear = held_gear
            w_mode.d, w_mode.d_rde, w_mode.p = self.error_factors(w_mode.y[:, w_mode.lanes], w_mode.mode)

        # Chosen start due from c + 12, at the first clock without a restart
        # or a new epoch
        new_load = new_epoch and bool(inp.cfg.load_taps)
        write_start = (self.est_pending and self.est_done is not None and t >= self.est_done + COST_CLOCKS
                       and not restart and not new_epoch)
        if write_start:
            self.est_pending = False

        # Recovery due at t_k + SING_LAT
        due = [ch for ch in self.checks if ch[0] + self.sing_lat == t]
        recovery = (bool(due) and due[0][1] and not due[0][2] and not restart and not new_epoch
                    and not write_start and not cfg.freeze and inp.run and not self.est_pending)

        # Update due at t_k + 11
        update = (w_update is not None and not w_update.discarded and not restart and not new_epoch
                  and not write_start and not recovery and not cfg.freeze and inp.run
                  and not self.est_pending)

        # Tap writes by priority
        if restart:
            load = inp.cfg.load_taps if new_epoch else cfg.load_taps
            self.set_taps(self.window_or_spike(load, inp.window))
            est = inp.cfg.est if new_epoch else cfg.est
            self.est_reset(bool(est) and not load)
        elif new_epoch:
            if inp.cfg.load_taps:
                self.set_taps(np.array(inp.window, dtype=complex))
                self.est_reset(False)
        elif write_start:
            self.set_taps(self.start_choice()[1])
        elif recovery:
            self.recover()
            self.singular_pulse = 1
        elif update:
            dr, di = self.delta(w_update)
            leak_r = trunc_shift(self.wr, cfg.leak) if cfg.leak else 0
            leak_i = trunc_shift(self.wi, cfg.leak) if cfg.leak else 0
            self.wr = saturate(self.wr - leak_r - dr, W_TAP)
            self.wi = saturate(self.wi - leak_i - di, W_TAP)

        # Words and checks discarded by an event of this clock add nothing from
        # this clock on. The word due for its update now entered before the
        # discarded range, so it keeps every contribution but the tap update
        # that the event overrides. A restart is also a start, which drops it.
        event = restart or new_epoch or write_start or recovery
        if event:
            for tw, word in self.words.items():
                if t - UPDATE_AT + 1 <= tw <= t - 1:
                    word.discarded = True
            for ch in self.checks:
                if ch[0] + 1 <= t <= ch[0] + self.sing_lat - 1:
                    ch[2] = True
        kept_update = w_update is not None and not w_update.discarded and not restart

        # Start estimate at t_k + 11
        if kept_update and w_update.run and self.est_pending and self.est_words < self.w_est:
            on_time = w_update.uq[:, :, self.c]
            xr = np.real(on_time[0]).astype(np.int64)
            xi = np.imag(on_time[0]).astype(np.int64)
            yr = np.real(on_time[1]).astype(np.int64)
            yi = np.imag(on_time[1]).astype(np.int64)
            stokes = np.stack([xr * xr + xi * xi - yr * yr - yi * yi, 2 * (xr * yr + xi * yi),
                               2 * (xr * yi - xi * yr)])
            sv = saturate(stokes >> 8, 12)
            self.est_m += sv @ sv.T
            self.est_words += 1
            if self.est_words == self.w_est:
                self.est_done = t

        # Separation averages at t_k + 11. The pipe holds the tests of the
        # averages of the last four clocks, and its head is the level shown.
        self.sep_pipe = self.sep_pipe[1:] + [self.sep_level()]
        if start or new_load or write_start or recovery:
            # The level reads 0 from the next clock, not after the pipe drains
            self.sep_reset()
            self.sep_pipe = [0] * SEP_STAGES
        elif kept_update:
            q = np.minimum(w_update.p >> SEP_SHIFT, SEP_Q_MAX)
            x = np.array([np.sum(q[0]), np.sum(q[1]), np.sum(q[0] * q[1])], dtype=np.int64)
            if self.sep_words < self.w_est:
                self.sep_acc += x
                self.sep_words += 1
            else:
                self.sep_acc += x - self.sep_acc // self.w_est

        # Power averages at t_k + 10
        if w_power is not None and not w_power.discarded and not start:
            p4 = w_power.p[:, :4]
            x_sig = np.sum(p4, axis=1) >> POWER_SHIFT
            x_err = np.minimum(np.sum(w_power.d_rde[:, :4].astype(np.int64) ** 2, axis=1) >> 12, 65535)
            self.acc[0] = self.acc[0] + x_sig - (self.acc[0] >> 4)
            self.acc[1] = self.acc[1] + x_err - (self.acc[1] >> 4)

        # Input power at t_k + 10 from every valid word that entered with the
        # run bit set, discarded or not
        if w_power is not None and w_power.run:
            on_time = w_power.uq[:, :4, self.c]
            x_in = int(np.sum(np.real(on_time).astype(np.int64) ** 2 + np.imag(on_time).astype(np.int64) ** 2)) >> 7
            if self.in_words < IN_WORDS:
                self.acc_in += x_in
                self.in_words += 1
            else:
                self.acc_in += x_in - (self.acc_in >> 4)

        # Counters and switch at t_k + 11
        if kept_update and not start:
            self.age = min(self.age + 1, AGE_MAX)
            if update and self.state == CMA:
                self.cma_words = min(self.cma_words + 1, 0xFFFF)
            low_err = all(held_pow[1] < cfg.switch_err)
            met = self.age == AGE_MAX and low_err and all(held_pow[0] >= self.sig_floor())
            if self.state == CMA and (met or self.cma_words >= cfg.switch_words):
                self.state = RDE
                self.cma_met_pulse = 1

        # Starts
        if start:
            self.state = CMA
            self.age = 0
            self.cma_words = 0
            self.acc[:] = 0

        # Settings with a new epoch
        if new_epoch:
            self.cfg = replace(inp.cfg)
            self.epoch = inp.side_epoch

        # Word entry, filtered with the taps written in this clock
        if inp.valid:
            k = self.count
            yr, yi, clips, lanes, uq = self.filter_word(k, inp.data)
            mask = (1 << self.cfg.sing_k) - 1
            due_check = ((k % (1 << 15)) & mask) == mask
            check = due_check and (self.last_check is None or self.last_check <= t - self.nlag)
            word = Word(k=k, t=t, y=yr + 1j * yi, uq=uq, lanes=lanes, check=check, run=int(inp.run))
            if check:
                word.singular = bool(self.singular_test())
                self.last_check = t
                self.checks.append([t, word.singular, False])
            self.words[t] = word
            self.outputs[t + LATENCY] = (yr, yi, clips, inp.side_epoch, inp.side_bank)
            self.count += 1
        for tw in [tw for tw in self.words if tw < t - UPDATE_AT]:
            del self.words[tw]
        self.checks = [ch for ch in self.checks if ch[0] + self.sing_lat > t]
        out = self.outputs.pop(t + 1, None)
        return self.snapshot(out)

    def snapshot(self, out):
        pw = self.powers()
        return dict(taps=self.taps(), out=out, mode=self.status_mode(), singular=self.singular_pulse,
                    cma_met=self.cma_met_pulse, sep=0 if self.est_pending else self.sep_pipe[0], sig_pow=pw[0].copy(),
                    err_pow=pw[1].copy())
