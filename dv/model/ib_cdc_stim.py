# =============================================================================
# ib_cdc_stim.py : command scripts and expected words for CDC tests
# =============================================================================
"""Builds the command script of the CDC testbench and runs the model on it.

Words are counted as the testbench counts them: every ADC word presented
while the datapath is out of reset is accepted and gets the next index. A
datapath reset starts a new segment, whose first word sees zero history.
"""

import json
from pathlib import Path

import numpy as np

import ib_model as model

# -----------------------------------------------------------------------------
# Packing
# -----------------------------------------------------------------------------
def pack_adc(codes, p):
    """codes (NLANE, P): sample k of lane l at bits [6 (P l + k) +: 6]."""
    value = 0
    mask = (1 << model.W_ADC) - 1
    for lane in range(model.NLANE):
        for k in range(p):
            value |= (int(codes[lane, k]) & mask) << (model.W_ADC * (p * lane + k))
    return value


def pack_complex(re, im, width):
    """re, im (NPOL, L): element [pol][k] {im, re} at bits [2w (L pol + k) +: 2w]."""
    value = 0
    mask = (1 << width) - 1
    length = re.shape[-1]
    for pol in range(re.shape[0]):
        for k in range(length):
            element = ((int(im[pol, k]) & mask) << width) | (int(re[pol, k]) & mask)
            value |= element << (2 * width * (length * pol + k))
    return value


def hex_digits(bits):
    return (bits + 3) // 4


# -----------------------------------------------------------------------------
# Scenario
# -----------------------------------------------------------------------------
class Scenario:
    def __init__(self, build, fe_cfg=None):
        self.b = build
        self.lines = []
        self.words = []            # accepted words: dict(adc, segment, version, epoch, cfg)
        self.toggles = []          # the tag changes after these word indices
        self.dp = 0
        self.cfg = 0
        self.segment = 0
        self.epoch = 0
        self.fe_cfg = dict(fe_cfg or model.FeConfig.default(build).__dict__)
        self.banks = [model.bank_reset_value(build)]
        self.tag = 0
        self.pending_swaps = 0
        self.readbacks = []

    # Levels
    def reset(self, dp, cfg=1):
        if dp == 0 and self.dp == 1:
            self.segment += 1
        if cfg == 0:
            self.banks.append(model.bank_reset_value(self.b))
            if self.tag != 0:
                self.toggles.append(len(self.words) - 1)
                self.tag = 0
        self.dp = dp
        self.cfg = cfg
        self.lines.append(f"R {dp} {cfg}")

    def set_fe(self, **fields):
        assert self.dp == 0, "front end settings change only in reset here"
        self.fe_cfg.update({k: (list(v) if isinstance(v, (list, tuple)) else v)
                            for k, v in fields.items()})
        word = model.FeConfig(**self.fe_cfg).pack(self.b)
        self.lines.append(f"F {word:x}")

    # Traffic
    def word(self, codes):
        codes = np.asarray(codes, dtype=np.int64)
        self.lines.append(f"A {pack_adc(codes, self.b.p):x}")
        self._accept(codes)

    def _accept(self, codes):
        if self.dp:
            self.words.append(dict(adc=codes, segment=self.segment,
                                   version=len(self.banks) - 1, epoch=self.epoch,
                                   cfg=dict(self.fe_cfg)))

    def gap(self, cycles):
        if cycles > 0:
            self.lines.append(f"G {cycles}")

    def play(self, name, codes_list, mode="none", *args):
        """Words of a file through the ADC source BFM with a gap pattern."""
        assert self.dp
        self.lines.append(f"L {name}")
        self.lines.append("M " + " ".join([mode] + [str(a) for a in args]))
        self.lines.append(f"P {len(codes_list)}")
        for codes in codes_list:
            self._accept(np.asarray(codes, dtype=np.int64))

    # Banks
    def swap_after(self, index):
        """Swap on the clock the front end delivers accepted word index."""
        assert index >= len(self.words), "the swap must be armed before its word"
        self.lines.append(f"K {index}")
        self.toggles.append(index)
        self.tag ^= 1
        self.pending_swaps += 1

    def swap_now(self):
        """Swap with no word in flight (in reset or after a drained gap)."""
        self.lines.append("B")
        self.toggles.append(len(self.words) - 1)
        self.tag ^= 1

    def wait_seen(self, within=None):
        self.lines.append("Q" if within is None else f"Q {within}")
        self.pending_swaps = 0

    def host_write(self, pol, index, re, im):
        assert self.pending_swaps == 0, "wait for the swap before writing"
        target = self.tag ^ 1
        bank = self.banks[-1].copy()
        bank[target, pol, index] = (int(re), int(im))
        self.banks.append(bank)
        self.lines.append(f"H {pol} {index} {int(re)} {int(im)}")

    def load_bank(self, coef):
        """coef (NPOL, N, 2) integers into the inactive bank."""
        for pol in range(model.NPOL):
            for k in range(self.b.n):
                self.host_write(pol, k, coef[pol, k, 0], coef[pol, k, 1])

    def generate(self, disp, window=0):
        """Generator run, with no word in flight; its swap request toggles the tag."""
        gen = model.Generator(self.b)
        coef, used, clamped = gen.generate(disp, bool(window))
        self.lines.append(f"O 1 {window} {disp}")
        self.lines.append("S")
        self.lines.append(f"J {int(clamped)} {used} {gen.duration()}")
        self.lines.append(f"O 0 {window} {disp}")
        bank = self.banks[-1].copy()
        bank[self.tag ^ 1] = coef
        self.banks.append(bank)
        self.toggles.append(len(self.words) - 1)
        self.tag ^= 1
        return coef, used, clamped

    def ignored_start(self, disp=0):
        """A start with the host as owner, which the generator must ignore."""
        self.lines.append(f"O 0 0 {disp}")
        self.lines.append("Y")

    def readback(self, pol, index):
        value = self.banks[-1][self.tag ^ 1, pol, index]
        self.lines.append(f"C {pol} {index} {int(value[0])} {int(value[1])}")

    # -------------------------------------------------------------------------
    # Model run
    # -------------------------------------------------------------------------
    def tags(self):
        tags = np.zeros(len(self.words), dtype=np.int64)
        for index in self.toggles:
            tags[index + 1:] ^= 1
        return tags

    def run_model(self, exact=False):
        """Expected streams of every accepted word, one dict of arrays."""
        b = self.b
        count = len(self.words)
        tags = self.tags()
        result = dict(
            fe_re=np.zeros((count, model.NPOL, b.p), dtype=np.int64),
            fe_im=np.zeros((count, model.NPOL, b.p), dtype=np.int64),
            fe_sat=np.zeros(count, dtype=np.int64),
            tag=tags,
            epoch=np.array([w["epoch"] for w in self.words], dtype=np.int64),
        )
        segments = sorted(set(w["segment"] for w in self.words))
        streams = {}
        for seg in segments:
            members = [i for i, w in enumerate(self.words) if w["segment"] == seg]
            adc = np.stack([self.words[i]["adc"] for i in members])
            fe = model.FrontEnd(b, model.FeConfig(**self.words[members[0]]["cfg"]))
            fe_re, fe_im, fe_sat = fe.run(adc)
            result["fe_re"][members] = fe_re
            result["fe_im"][members] = fe_im
            result["fe_sat"][members] = fe_sat
            coef = np.stack([self.banks[self.words[i]["version"]][tags[i]] for i in members])
            out = model.cdc_run(b, fe_re, fe_im, coef, exact=exact)
            for key, value in out.items():
                if key not in streams:
                    streams[key] = np.zeros((count,) + value.shape[1:], dtype=value.dtype)
                streams[key][members] = value
        result.update(streams)
        return result

    # -------------------------------------------------------------------------
    # Files
    # -------------------------------------------------------------------------
    def write(self, out, result=None):
        out = Path(out)
        out.mkdir(parents=True, exist_ok=True)
        b = self.b
        if result is None:
            result = self.run_model()
        (out / "script.txt").write_text("\n".join(self.lines) + "\n")
        count = len(self.words)
        with open(out / "exp_fe.txt", "w") as f:
            for i in range(count):
                word = pack_complex(result["fe_re"][i], result["fe_im"][i], b.wd)
                f.write(f"{i} {word:x} {result['fe_sat'][i]}\n")
        with open(out / "exp_spec.txt", "w") as f:
            for i in range(count):
                word = pack_complex(result["spec_re"][i], result["spec_im"][i], b.wd)
                f.write(f"{i} {word:x}\n")
        with open(out / "exp_wspec.txt", "w") as f:
            for i in range(count):
                word = pack_complex(result["wspec_re"][i], result["wspec_im"][i], b.wd)
                f.write(f"{i} {word:x}\n")
        with open(out / "exp_out.txt", "w") as f:
            for i in range(count):
                word = pack_complex(result["out_re"][i], result["out_im"][i], model.WE)
                side = (int(result["tag"][i]) << 1) | int(result["epoch"][i])
                sat = result["sat"][i]
                f.write(f"{i} {side} {word:x} {sat[0]} {sat[1]} {sat[2]} {sat[3]}\n")
        return result


def write_codes(path, codes_list, p):
    Path(path).parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w") as f:
        for codes in codes_list:
            f.write(f"{pack_adc(codes, p):x}\n")


def write_json(path, data):
    Path(path).write_text(json.dumps(data, indent=2, default=float) + "\n")


# -----------------------------------------------------------------------------
# Independent convolution check
# -----------------------------------------------------------------------------
ROUNDING_TOLERANCE = 4.0


def unclipped_words(scn, result):
    """Words whose block saw no clipping anywhere, so linear theory holds."""
    keep = set()
    for i, w in enumerate(scn.words):
        prev_ok = i == 0 or scn.words[i - 1]["segment"] != w["segment"] \
            or result["fe_sat"][i - 1] == 0
        if prev_ok and result["fe_sat"][i] == 0 and not result["sat"][i].any():
            keep.add(i)
    return keep


def conv_expect(scn, result, words=None, rounding=ROUNDING_TOLERANCE):
    """Expected output samples from scipy.signal.oaconvolve of the front-end
    stream with the causal taps of each word's bank.

    Returns rows (index, pol, sample, re, im, tolerance). The taps beyond
    N - P that rounding the bank to WF bits leaves are outside the linear
    response and bound the tolerance, together with the datapath rounding.
    """
    from scipy.signal import oaconvolve

    b = scn.b
    gain = model.cdc_gain(b)
    tags = result["tag"]
    rows = []
    segments = sorted(set(w["segment"] for w in scn.words))
    for seg in segments:
        members = [i for i, w in enumerate(scn.words) if w["segment"] == seg]
        stream = (result["fe_re"][members] + 1j * result["fe_im"][members])
        stream = stream.transpose(1, 0, 2).reshape(model.NPOL, -1)
        peak = np.abs(stream.real).max() + np.abs(stream.imag).max()
        cache = {}
        for position, index in enumerate(members):
            if words is not None and index not in words:
                continue
            key = (scn.words[index]["version"], int(tags[index]))
            if key not in cache:
                coef = scn.banks[key[0]][key[1]]
                taps = model.bank_taps(b, coef)
                spill = np.abs(taps[:, b.cd_taps_max:]).sum(axis=-1)
                conv = np.stack([oaconvolve(stream[pol], taps[pol, :b.cd_taps_max])
                                 [:stream.shape[1]] for pol in range(model.NPOL)])
                cache[key] = (conv * gain, rounding + gain * spill * peak)
            conv, tol = cache[key]
            for pol in range(model.NPOL):
                for k in range(b.p):
                    value = conv[pol, position * b.p + k]
                    rows.append((index, pol, k, value.real, value.imag, tol[pol]))
    return rows


def write_conv(out, rows):
    with open(Path(out) / "exp_conv.txt", "w") as f:
        for index, pol, k, re, im, tol in rows:
            f.write(f"{index} {pol} {k} {re:.4f} {im:.4f} {tol:.4f}\n")


def conv_margin(rows, result):
    """Largest error of the model against the rows, as a fraction of tolerance."""
    worst = 0.0
    for index, pol, k, re, im, tol in rows:
        got_re = result["out_re"][index, pol, k]
        got_im = result["out_im"][index, pol, k]
        err = max(abs(got_re - re), abs(got_im - im))
        worst = max(worst, err / tol)
    return worst


# -----------------------------------------------------------------------------
# Channel stimulus
# -----------------------------------------------------------------------------
def channel_words(b, words, seed, **channel_args):
    """ADC words (words, NLANE, P) from the channel generator, and its result."""
    import channel

    result = channel.generate(n=b.n, words=words, seed=seed, **channel_args)
    codes = result["codes"].reshape(model.NLANE, words, b.p).transpose(1, 0, 2)
    return np.ascontiguousarray(codes), result


def standard_start(scn, coef=None, fe=None):
    """Chip reset, settings, a bank loaded and made active, then release."""
    scn.reset(0, 0)
    if fe is None:
        scn.set_fe()
    else:
        scn.set_fe(**fe)
    scn.gap(3)
    scn.reset(0, 1)
    scn.gap(2)
    if coef is not None:
        scn.load_bank(coef)
        scn.swap_now()
        scn.wait_seen()
    scn.reset(1, 1)


# -----------------------------------------------------------------------------
# Host-loaded banks on channel data
# -----------------------------------------------------------------------------
def host_bank_test(out, n=64, wd=11, wt=9, wf=6, seed=1, words=48, fe=None):
    """Channel data through two host banks, the second loaded during traffic.

    Bank A compensates 80 % of the build limit and bank B 40 %. Bank B is
    written with the stream running, one word every four writes, and swapped
    in on a word chosen ahead. Returns the scenario and the model result.
    """
    b = model.Build(n=n, wd=wd, wt=wt, wf=wf)
    disp = 0.8 * b.cd_limit
    codes, _ = channel_words(b, 3 * words + 2 * b.n, seed, disp=disp, snr=18.0, theta=30.0,
                             phi=15.0, dc=(1, 0, -1, 0), iq_phase=2.0)
    bank_a = model.cd_bank(b, disp)
    bank_b = model.cd_bank(b, 0.4 * b.cd_limit)

    scn = Scenario(b)
    standard_start(scn, bank_a, fe or model.FeConfig.adaptive().__dict__)
    position = 0

    def take(count):
        nonlocal position
        chunk = codes[position:position + count]
        position += count
        return chunk

    first = take(words)
    write_codes(Path(out) / "adc_first.hex", first, b.p)
    scn.play("adc_first.hex", first, "periodic", 22, 23)

    writes = 0
    for pol in range(model.NPOL):
        for k in range(b.n):
            scn.host_write(pol, k, bank_b[pol, k, 0], bank_b[pol, k, 1])
            writes += 1
            if writes % 4 == 0:
                scn.word(take(1)[0])
    for pol, k in ((0, 3), (1, b.n - 2)):
        scn.readback(pol, k)

    # Swap on a word ahead, then more traffic with the new bank
    swap = len(scn.words) + 2
    scn.swap_after(swap)
    for _ in range(4):
        scn.word(take(1)[0])
    scn.wait_seen()
    last = take(words)
    write_codes(Path(out) / "adc_last.hex", last, b.p)
    scn.play("adc_last.hex", last, "random", seed + 3, 957000)
    scn.gap(2)

    result = scn.write(out)
    keep = unclipped_words(scn, result)
    rows = conv_expect(scn, result, words=keep)
    write_conv(out, rows)
    margin = conv_margin(rows, result)
    print(f"N {n} WD {wd} WT {wt} WF {wf}: {len(scn.words)} words, {len(keep)} unclipped, "
          f"model error {margin:.3f} of the tolerance, swap after word {swap}")
    print("clipped components: front end", int(result["fe_sat"].sum()), "fft, cmul, ifft, ifo",
          result["sat"].sum(axis=0).tolist())
    if margin > 1.0:
        raise SystemExit("the model itself misses the convolution check")
    if not rows:
        raise SystemExit("no unclipped word for the convolution check")
    return scn, result


# -----------------------------------------------------------------------------
# Output SNR against the double-precision filter
# -----------------------------------------------------------------------------
def snr_test(out, n=64, words=200, seed=1, snr=17.0, skip=4):
    """Realistic channel, generator coefficients, front end settled.

    The reference is the double-precision filter applied to the noise-free
    field at the ADC scale, and the double-precision filter is applied to the
    front-end output words of the model with the same bank.
    """
    import channel

    b = model.Build(n=n)
    disp = 0.9 * b.cd_limit
    args = dict(disp=disp, theta=30.0, phi=20.0, cfo=300e6, linewidth=100e3)
    codes, noisy = channel_words(b, words, seed, snr=snr, **args)
    clean = channel.generate(n=n, words=words, seed=seed, snr=None, **args)
    if not np.allclose(clean["field"], noisy["field"], atol=10.0):
        raise SystemExit("the clean field does not follow the noisy one")

    # Front-end gain that puts the output RMS at the reset target of the build, held
    target_rms = model.agc_target_reset(b) * 2.0 ** (b.wd - 17)
    code_rms = np.sqrt(np.mean(codes.astype(float) ** 2))
    gain = target_rms / (code_rms * 2.0 ** (b.wd - model.W_ADC))
    fe = dict(model.FeConfig().__dict__, agc_init=[int(round(gain * 4096))] * model.NLANE)

    coef, used, _ = model.Generator(b).generate(int(round(disp)))
    scn = Scenario(b)
    standard_start(scn, coef, fe)
    write_codes(Path(out) / "adc.hex", codes, b.p)
    scn.play("adc.hex", codes, "periodic", 22, 23)
    scn.gap(2)
    result = scn.write(out)

    count = len(scn.words)
    coefs = np.broadcast_to(coef, (count,) + coef.shape)
    exact = model.cdc_run(b, result["fe_re"], result["fe_im"], coefs, exact=True)
    g = int(round(gain * 4096)) / 4096 * 2.0 ** (b.wd - model.W_ADC)
    field = clean["field"] * clean["scale"] * g
    field = field.reshape(model.NPOL, count, b.p).transpose(1, 0, 2)
    ideal = model.cdc_run(b, field.real, field.imag, coefs, exact=True)

    with open(Path(out) / "exp_snr.txt", "w") as f:
        for i in range(skip, count):
            for pol in range(model.NPOL):
                for k in range(b.p):
                    f.write(f"{i} {pol} {k} {ideal['out_re'][i, pol, k]:.5f} "
                            f"{ideal['out_im'][i, pol, k]:.5f} {exact['out_re'][i, pol, k]:.5f} "
                            f"{exact['out_im'][i, pol, k]:.5f}\n")

    for pol in range(model.NPOL):
        ref = (ideal["out_re"] + 1j * ideal["out_im"])[skip:, pol].ravel()
        flt = (exact["out_re"] + 1j * exact["out_im"])[skip:, pol].ravel()
        fix = (result["out_re"] + 1j * result["out_im"])[skip:, pol].ravel()
        a = model.snr_db(flt, ref)
        c = model.snr_db(fix, ref)
        print(f"model, polarization {pol}: fixed {c:.3f} dB, double precision {a:.3f} dB, "
              f"penalty {a - c:.3f} dB")
    print(f"N {n}, {count} words, dispersion {used} ps/nm, Es/N0 {snr} dB, front-end gain "
          f"{gain:.3f}; clipped components: front end {int(result['fe_sat'].sum())}, "
          f"fft, cmul, ifft, ifo {result['sat'].sum(axis=0).tolist()}")
    return scn, result
