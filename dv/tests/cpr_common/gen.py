#!/usr/bin/env python3
# =============================================================================
# gen.py : phase recovery stimulus, expected words and true phases
# =============================================================================
"""Usage: gen.py CASE N BUILD_DIR

Writes params.txt, stim.txt, expect.txt and truth.txt for tb_cpr, in
BUILD_DIR, or in BUILD_DIR/NAME for every case when CASE is "all". Expected
words come from the bit-exact model. The accuracy of the model estimate
against the true phase is checked here as well, and the testbench repeats
the check on the design output."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cpr_model as m  # noqa: E402

A = m.SYM_UNIT
LEVELS = np.array([-3, -1, 1, 3])


def words_for(n):
    return 7 * (n // 2) // 8


def qam(rng, count):
    return (rng.choice(LEVELS, count) + 1j * rng.choice(LEVELS, count))


def channel(rng, theta_deg, snr_db):
    """16-QAM at the grid unit A, rotated by theta, with AWGN at snr_db."""
    count = len(theta_deg)
    s = qam(rng, count)
    z = A * s * np.exp(1j * np.deg2rad(theta_deg))
    sigma = A * np.sqrt(10.0 / (2.0 * 10 ** (snr_db / 10.0)))
    z = z + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    lim = (1 << (m.W_SYM - 1))
    xr = np.clip(np.floor(z.real + 0.5), -lim, lim - 1).astype(np.int64)
    xi = np.clip(np.floor(z.imag + 0.5), -lim, lim - 1).astype(np.int64)
    return xr, xi


def wrap(v, period):
    return (v + period / 2) % period - period / 2


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def case_static(s_word):
    nwords = 90
    t = np.arange(nwords * s_word)
    theta = [np.full(len(t), 8.4), np.full(len(t), 87.3)]
    rng = np.random.default_rng(1101)
    x = [channel(rng, th, 30.0) for th in theta]
    check = [t >= 2 * s_word for _ in theta]
    cfg = m.Settings(0, 32, 0)
    return dict(x=x, theta=theta, check=check, tol=m.FINE_STEP_DEG, continuity=0,
                pending=[cfg] * nwords, epochs=[0] * nwords, reset_cfg=cfg)


def case_track(s_word):
    nwords = 140
    t = np.arange(nwords * s_word)
    step_at = 50 * s_word + 5
    theta_x = np.where(t < step_at, 80.0, 30.0)
    theta_y = 30.0 + 0.03 * t
    rng = np.random.default_rng(2202)
    x = [channel(rng, theta_x, 30.0), channel(rng, theta_y, 30.0)]
    settle = 24
    check_x = (t >= 2 * s_word) & (np.abs(t - step_at) > settle)
    check_y = t >= 2 * s_word
    cfg = m.Settings(0, 64, 0)
    return dict(x=x, theta=[theta_x, theta_y], check=[check_x, check_y], tol=m.FINE_STEP_DEG,
                continuity=0, pending=[cfg] * nwords, epochs=[0] * nwords, reset_cfg=cfg)


def case_seam(s_word):
    """Residual frequency near the tracking edge with laser phase noise. The
    start phase is moved in steps until a quadrant step of the model falls on
    lane 0 of a word on both polarizations."""
    nwords = 150
    t = np.arange(nwords * s_word)
    freq = [0.45, -0.4]
    walk_deg = 0.15
    cfg = m.Settings(0, 24, 0)
    for attempt in range(40):
        rng = np.random.default_rng(3303 + attempt)
        theta = []
        for p in range(2):
            walk = np.cumsum(rng.standard_normal(len(t)) * walk_deg)
            theta.append(10.0 + 2.0 * attempt + freq[p] * t + walk)
        x = [channel(rng, th, 24.0) for th in theta]
        res, _, _ = m.run(x, s_word, [cfg] * nwords, [0] * nwords, cfg)
        seam_steps = []
        for r in res:
            lane0 = r["step"].reshape(nwords, s_word)[:, 0]
            seam_steps.append(int(np.count_nonzero(lane0[1:])))
        if all(n > 0 for n in seam_steps):
            break
    else:
        raise SystemExit("no start phase puts a quadrant step on a word seam")
    print(f"seam: attempt {attempt}, quadrant steps on lane 0: {seam_steps}")
    check = [t >= 2 * s_word for _ in theta]
    return dict(x=x, theta=theta, check=check, tol=3 * m.FINE_STEP_DEG, continuity=1,
                pending=[cfg] * nwords, epochs=[0] * nwords, reset_cfg=cfg)


def case_bypass(s_word):
    nwords = 120
    t = np.arange(nwords * s_word)
    rng = np.random.default_rng(4404)
    theta = [25.0 + 0.01 * t, 95.0 - 0.03 * t]
    x = [list(channel(rng, th, 20.0)) for th in theta]
    # full-scale corners in a few words for the clip count
    for w in (5, 37, 66, 100):
        for p in range(2):
            lanes = rng.choice(s_word, 6, replace=False) + w * s_word
            full = 1 << (m.W_SYM - 1)
            x[p][0][lanes] = rng.choice([-full, full - 1], 6)
            x[p][1][lanes] = rng.choice([-full, full - 1], 6)
    normal = m.Settings(0, 48, 0x7777)
    fixed_a = m.Settings(1, 48, 0x1234)
    fixed_b = m.Settings(1, 200, 0xE00F)
    ignored = m.Settings(1, 0, 0x4000)
    slip_all = m.Settings(0, 255, 0)
    pending, epochs = [], []
    for w in range(nwords):
        if w < 30:
            pending.append(normal); epochs.append(0)
        elif w < 45:
            pending.append(fixed_a); epochs.append(1)
        elif w < 60:
            pending.append(ignored); epochs.append(1)   # same epoch: not loaded
        elif w < 90:
            pending.append(fixed_b); epochs.append(0)
        else:
            pending.append(slip_all); epochs.append(1)
    check = [np.zeros(len(t), bool) for _ in theta]
    return dict(x=x, theta=theta, check=check, tol=0.0, continuity=0,
                pending=pending, epochs=epochs, reset_cfg=normal)


def case_reset(s_word):
    """Datapath reset in mid-traffic; the words after it see a fresh unit."""
    nwords = 100
    t = np.arange(nwords * s_word)
    rng = np.random.default_rng(5505)
    theta = [40.0 + 0.05 * t, 10.0 - 0.04 * t]
    x = [channel(rng, th, 22.0) for th in theta]
    first = m.Settings(0, 40, 0)
    second = m.Settings(0, 120, 0)
    pending = [first] * 55 + [second] * 45
    epochs = [0] * 55 + [1] * 45
    check = [np.zeros(len(t), bool) for _ in theta]
    return dict(x=x, theta=theta, check=check, tol=0.0, continuity=0,
                pending=pending, epochs=epochs, reset_cfg=first, reset_at=50)


CASES = dict(static=case_static, track=case_track, seam=case_seam, bypass=case_bypass,
             reset=case_reset)


# -----------------------------------------------------------------------------
# Model accuracy
# -----------------------------------------------------------------------------
def model_accuracy(name, res, theta, check, tol, continuity):
    ok = True
    for p, r in enumerate(res):
        est = r["phi"] * 360.0 / m.TURN
        centre = np.arange(len(est)) - m.HALF
        valid = check[p] & (centre >= 0)
        true = theta[p][np.clip(centre, 0, None)]
        err = wrap(est - true, 90.0)[valid]
        if len(err):
            print(f"{name} pol {p}: estimate error max {np.max(np.abs(err)):.3f} deg,"
                  f" rms {np.sqrt(np.mean(err ** 2)):.3f} deg, {len(err)} centres")
            if np.max(np.abs(err)) > tol:
                ok = False
        if continuity and valid.any():
            off = wrap(est - true, 360.0)[valid]
            ref = 90.0 * np.round(off[0] / 90.0)
            jump = np.max(np.abs(wrap(off - ref, 360.0)))
            print(f"{name} pol {p}: largest offset from the first quadrant {jump:.3f} deg")
            if jump > tol:
                ok = False
        print(f"{name} pol {p}: slip candidates {int(r['slip'].sum())},"
              f" quadrant steps {int(np.count_nonzero(r['step']))}")
    return ok


def expected(c, s_word):
    """Model outputs per word; a reset at word r starts a fresh unit whose
    reset settings are the pending ones of word r."""
    x = c["x"]
    nwords = len(x[0][0]) // s_word
    cut = c.get("reset_at", -1)
    parts = [(0, nwords, c["reset_cfg"], 0)]
    if cut > 0:
        parts = [(0, cut, c["reset_cfg"], 0), (cut, nwords, c["pending"][cut], c["epochs"][cut])]
    yr = [np.zeros(nwords * s_word, np.int64) for _ in x]
    yi = [np.zeros(nwords * s_word, np.int64) for _ in x]
    satw = np.zeros(nwords, np.int64)
    slipw = np.zeros((len(x), nwords), np.int64)
    phi = [np.zeros(nwords * s_word, np.int64) for _ in x]
    results = []
    for w0, w1, cfg, epoch in parts:
        sl = slice(w0 * s_word, w1 * s_word)
        xs = [(xp[0][sl], xp[1][sl]) for xp in x]
        res, sat_part, slip_part = m.run(xs, s_word, c["pending"][w0:w1], c["epochs"][w0:w1],
                                         cfg, epoch)
        for p, r in enumerate(res):
            yr[p][sl] = r["yr"]
            yi[p][sl] = r["yi"]
            phi[p][sl] = r["phi"]
        satw[w0:w1] = sat_part
        slipw[:, w0:w1] = slip_part
        results.append(res)
    return yr, yi, satw, slipw, phi, results[0]


def write_case(name, n, out):
    os.makedirs(out, exist_ok=True)
    s_word = words_for(n)
    c = CASES[name](s_word)
    x = c["x"]
    nsym = len(x[0][0])
    nwords = nsym // s_word
    yr, yi, satw, slipw, phi, res = expected(c, s_word)

    with open(os.path.join(out, "params.txt"), "w") as f:
        rc = c["reset_cfg"]
        f.write(f"{nwords} {s_word} {c['tol']:.6f} {c['continuity']} "
                f"{rc.bypass} {rc.slip_thr} {rc.phase} 0 {c.get('reset_at', -1)}\n")

    with open(os.path.join(out, "stim.txt"), "w") as f:
        for w in range(nwords):
            cfg = c["pending"][w]
            vals = [c["epochs"][w], cfg.bypass, cfg.slip_thr, cfg.phase]
            for p in range(2):
                for s in range(s_word):
                    vals += [int(x[p][0][w * s_word + s]), int(x[p][1][w * s_word + s])]
            f.write(" ".join(str(v) for v in vals) + "\n")

    with open(os.path.join(out, "expect.txt"), "w") as f:
        for w in range(nwords):
            vals = [int(satw[w]), int(slipw[0][w]), int(slipw[1][w])]
            for p in range(2):
                for s in range(s_word):
                    vals += [int(yr[p][w * s_word + s]), int(yi[p][w * s_word + s])]
            f.write(" ".join(str(v) for v in vals) + "\n")

    # Unwrapped phase of the last centre of every segment, to the frequency loop
    nseg = -(-s_word // m.WINDOW)
    seg = s_word // nseg
    with open(os.path.join(out, "phase.txt"), "w") as f:
        for w in range(nwords):
            vals = [int(phi[p][w * s_word + (i + 1) * seg - 1]) for p in range(2) for i in range(nseg)]
            f.write(" ".join(str(v) for v in vals) + "\n")

    with open(os.path.join(out, "truth.txt"), "w") as f:
        for w in range(nwords):
            vals = []
            for p in range(2):
                for s in range(s_word):
                    cidx = w * s_word + s - m.HALF
                    chk = int(cidx >= 0 and bool(c["check"][p][cidx]))
                    th = float(c["theta"][p][cidx]) if cidx >= 0 else 0.0
                    vals.append(f"{chk} {th:.6f}")
            f.write(" ".join(vals) + "\n")

    print(f"{name}: {nwords} words, clipped components {int(satw.sum())},"
          f" slip words {slipw.sum(axis=1).tolist()}")
    if c["tol"] > 0 and not model_accuracy(name, res, c["theta"], c["check"], c["tol"],
                                           c["continuity"]):
        raise SystemExit(f"{name}: model estimate misses the accuracy bound")


def main():
    name, n, out = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    names = list(CASES) if name == "all" else [name]
    for case in names:
        write_case(case, n, os.path.join(out, case) if name == "all" else out)


if __name__ == "__main__":
    main()
