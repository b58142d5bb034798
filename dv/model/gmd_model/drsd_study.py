import numpy as np

from . import channels, constellation, drsd, ingest, packet, priors
from .descriptor import SMALL, Descriptor
from .formats import ILL_SHIFT_RESET, IQ_FRAC, LLR_MAX, P_FRAC

CHANNELS = {"iid": 0.0, "rho 0.7": 0.7}
SNRS_DB = (10, 15, 20, 25, 30, 35)
STREAMS = (2, 3, 4)
CODES = (1, 2, 3)
LLR_SCALE = 16
AGREEMENT_TARGET = 0.995
WEAK_ONE_PLUS_SINR = 4.0  # the split of wrong signs by stream SINR, 4.8 dB
ILL_SHIFT_SPAN = range(9, 16)


# FLOAT64 INPUTS
def float_inputs(link, pre, sc, floor=packet.REG_FLOOR_RESET, shift=drsd.DRSD_FLOOR_SHIFT):
    """Scaled, whitened float64 channel and vectors of one subcarrier, lambda and lambda_D."""
    noise = np.maximum(link.noise_port, ingest.NOISE_FLOOR) / 2.0**32
    weights = np.sqrt(noise.min() / noise)
    gain = 2.0 ** int(pre.ingest["e"][sc])
    h_n = gain * weights[:, None] * link.h_quantized()[sc]
    y_n = gain * weights * link.y_quantized()[:, sc]
    lam = max(gain**2 * noise.min(), floor / 2.0**30)
    p = np.conj(h_n.T) @ h_n + lam * np.eye(h_n.shape[1])
    lam_d = max(lam, float(np.max(np.real(np.diagonal(p)))) * 2.0**-shift)
    return h_n, y_n, lam, lam_d


def quantized(llrs, llr_scale=LLR_SCALE):
    """sat(round(ls x L)) of float LLRs, the scale of the 8-bit record."""
    return np.clip(np.floor(np.asarray(llrs) * llr_scale / 16.0 + 0.5), -LLR_MAX, LLR_MAX)


def same_sign(a, b):
    """Sign agreement with zero counted as a sign of its own."""
    return np.sign(a) == np.sign(b)


# PACKETS
def make_packet(name, streams, code, num_sc, num_sym, snr_db, rho, counter_hyp=1, **options):
    qam = [code] * streams if np.ndim(code) == 0 else list(code)
    link = channels.make_link(name, streams, streams, qam, num_sc, num_sym, snr_db, rho=rho, **options)
    desc = Descriptor(pkt_id=1, num_streams=streams, num_rx=streams, qam=qam, num_sc=num_sc, num_sym=num_sym,
                      llr_scale=LLR_SCALE, mode=1, counter_hyp=counter_hyp)
    return link, desc


def preprocess_with_shift(desc, noise_port, h_port, build, shift, floor=packet.REG_FLOOR_RESET,
                          ill_shift=ILL_SHIFT_RESET):
    """DRSD state words with another DRSD_FLOOR_SHIFT, composed from the shipped steps."""
    pre = packet.preprocess(desc, noise_port, h_port, build, floor, ill_shift)
    words = []
    ill = np.zeros(len(pre.words), dtype=np.int64)
    for sc in range(len(pre.words)):
        p = pre.gram[sc, :4, :4]
        lam = int(pre.ingest["lambda"][sc])
        lambda_d = max(lam, max(int(p[k, k, 0]) for k in range(desc.num_streams)) >> shift)
        flag = int(lambda_d > lam << ill_shift) | int(pre.inverter["ill"][sc])
        rots = []
        for rot in range(4):
            if rot >= desc.num_streams:
                rots.append(drsd.empty_rotation())
                continue
            perm = drsd.layer_perm(pre.post["order"][sc], desc.num_streams, rot)
            factor = drsd.factor_rotation(p, perm, desc.num_streams, lambda_d, lambda_d - lam)
            flag |= factor.pop("flagged")
            rots.append(factor)
        hw_mant, hw_exp = drsd.hw_rows(pre.ingest["h_fold"][sc], build.num_rx, desc.num_streams)
        words.append(drsd.pack_state(hw_mant, hw_exp, rots, int(pre.ingest["e"][sc]), lambda_d,
                                     drsd.lambda_reciprocal(lambda_d), flag, build.num_rx))
        ill[sc] = flag
    return words, ill, pre


# AGREEMENT
def run_point(channel, snr_db, streams, code, num_sc=40, num_sym=5, exhaustive_sc=None, counter_hyp=1,
              **options):
    """Shipped bit-true DRSD against float64 DRSD and exhaustive float64 max-log on one packet."""
    name = f"drsd wordlength {channel} {snr_db} dB {streams} {code}"
    link, desc = make_packet(name, streams, code, num_sc, num_sym, snr_db, CHANNELS[channel], counter_hyp,
                             **options)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
    fixed, ill = packet.drsd_llrs(desc, pre.words, link.y_port, SMALL)
    count = {"bits": 0, "agree": 0, "exh_bits": 0, "exh_agree": 0, "drsd_exh_agree": 0,
             "raised": 0, "ill": int(ill.sum()), "subcarriers": num_sc}
    exhaustive_sc = num_sc if exhaustive_sc is None else exhaustive_sc
    for sc in range(num_sc):
        h_n, y_n, lam, lam_d = float_inputs(link, pre, sc)
        count["raised"] += int(lam_d > lam)
        modelled = quantized(drsd.float_detect(h_n, y_n, lam_d, desc.qam, counter_hyp,
                                               drsd.float_order(h_n, lam)))
        count["bits"] += modelled.size
        count["agree"] += int(same_sign(fixed[:, sc], modelled).sum())
        if sc < exhaustive_sc:
            exact = quantized(drsd.maxlog_exhaustive(h_n, y_n, lam_d, desc.qam))
            count["exh_bits"] += exact.size
            count["exh_agree"] += int(same_sign(fixed[:, sc], exact).sum())
            count["drsd_exh_agree"] += int(same_sign(modelled, exact).sum())
    return count


# PRIORS
PRIOR_KINDS = ("random", "agreeing", "disagreeing")


def prior_point(channel, snr_db, streams, code, kind, num_sc=40, num_sym=5, exhaustive_sc=0):
    """Bit-true DRSD with priors against float64 DRSD with the same priors on one packet."""
    name = f"drsd priors {channel} {snr_db} dB {streams} {code} {kind}"
    link, desc = make_packet(name, streams, code, num_sc, num_sym, snr_db, CHANNELS[channel])
    pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
    records = priors.link_priors(link, kind, name)
    fixed, ill = packet.drsd_llrs(desc, pre.words, link.y_port, SMALL, records)
    natural = priors.natural(records, desc.llr_scale)
    count = {"bits": 0, "agree": 0, "exh_bits": 0, "exh_agree": 0, "ill": int(ill.sum()), "subcarriers": num_sc,
             "saturated": int(np.sum(np.abs(fixed) == LLR_MAX)), "open_bits": 0, "open_agree": 0}
    for sc in range(num_sc):
        h_n, y_n, lam, lam_d = float_inputs(link, pre, sc)
        modelled = quantized(drsd.float_detect(h_n, y_n, lam_d, desc.qam, desc.counter_hyp,
                                               drsd.float_order(h_n, lam), priors=natural[:, sc]),
                             desc.llr_scale)
        count["bits"] += modelled.size
        agree = same_sign(fixed[:, sc], modelled)
        count["agree"] += int(agree.sum())
        inside = np.abs(fixed[:, sc]) < LLR_MAX
        count["open_bits"] += int(inside.sum())
        count["open_agree"] += int(agree[inside].sum())
        if sc < exhaustive_sc:
            exact = quantized(drsd.maxlog_exhaustive(h_n, y_n, lam_d, desc.qam, natural[:, sc]), desc.llr_scale)
            count["exh_bits"] += exact.size
            count["exh_agree"] += int(same_sign(fixed[:, sc], exact).sum())
    return count


# PARAMETRIZED ARITHMETIC
SPEC_FORMATS = {"sub": (22, 30), "sub_r": (22, 27), "bz": (18, 26), "coef": (18, 23), "e": (18, 24), "mu": (24, None), "d": (24, None),
                "rows": True, "factor": True}
FORMAT_NAMES = {"sub": "b, z in the substitution", "sub_r": "r_ij in the substitution",
                "bz": "z leaving the front end", "coef": "r_ij, g_i, rho_ij, s_i", "e": "e_i", "mu": "mu_i",
                "d": "D (rounding of e_i squared)", "rows": "stored rows of H_n^H W",
                "factor": "stored R, 1 / r_ii and 1 / lambda_D"}
STORED = ("rows", "factor")


def fmt(value, spec):
    """Round half up to spec = (fraction bits, width) and saturate; None leaves the value alone."""
    if spec is None:
        return value
    frac, width = spec
    out = np.floor(np.asarray(value) * 2.0**frac + 0.5) / 2.0**frac
    if width is not None:
        top = 2.0 ** (width - 1 - frac)
        out = np.clip(out, -top, top - 2.0**-frac)
    return out


def cfmt(value, spec):
    return fmt(np.real(value), spec) + 1j * fmt(np.imag(value), spec)


def stored_option(r, exponents, bits):
    """R rounded to mantissas of bits bits (sign included) under one exponent ("rotation") or one per row."""
    out = np.array(r)
    rows = [range(4)] if exponents == "rotation" else [[i] for i in range(4)]
    for group in rows:
        block = r[list(group)]
        largest = max(np.abs(block.real).max(), np.abs(block.imag).max())
        step = 2.0 ** (np.ceil(np.log2(largest)) - bits + 1) if largest > 0 else 1.0
        out[list(group)] = cfmt(block / step, (0, None)) * step
    return out


def emulate(state, y, desc, formats, h_n=None, y_n=None):
    """LLRs (n, bits) of the DRSD datapath in float64 with the given formats at its rounding points.

    With formats = SPEC_FORMATS this follows the bit-true model. formats["rows"] = False takes H_n^H y_n
    and formats["factor"] = False takes R and the reciprocals from the float64 channel h_n and vectors
    y_n instead of the stored state.
    """
    num_streams = desc.num_streams
    qam = [int(code) for code in desc.qam]
    lam_d = state["lambda_d"] / 2.0**P_FRAC
    y = (np.asarray(y)[..., 0] + 1j * np.asarray(y)[..., 1]) / 2.0**IQ_FRAC
    count = y.shape[0]
    exact_k = formats["coef"] is None

    # matched filter
    if formats["rows"]:
        hw = np.array([[complex(*v) for v in row] for row in state["hw_mant"]])
        hw = hw * 2.0 ** (np.array(state["hw_exp"])[:, None] - 15)
        b = cfmt(y @ hw.T * 2.0 ** state["e"], formats["sub"])
    else:
        b = np.zeros((count, 4), dtype=np.complex128)
        b[:, :num_streams] = cfmt(y_n @ np.conj(h_n), formats["sub"])

    llrs = []
    for rot in range(num_streams):
        stored = state["rots"][rot]
        perm = stored["perm"]
        if isinstance(formats["factor"], tuple):
            p = np.eye(4, dtype=np.complex128)
            p[:num_streams, :num_streams] = np.conj(h_n.T) @ h_n + lam_d * np.eye(num_streams)
            r = stored_option(drsd.float_factor(p, perm, num_streams, lam_d)[0], *formats["factor"])
            r_inv = 1.0 / np.diag(r).real
        elif formats["factor"]:
            scale = 2.0 ** (stored["r_exp"] - drsd.R_MANT_W + 1)
            r = np.diag(np.array(stored["r_diag"], dtype=np.float64) * scale).astype(np.complex128)
            for m, (i, j) in enumerate(drsd.PAIRS):
                r[i, j] = complex(*stored["r_off"][m]) * scale
            r_inv = np.array([m * 2.0 ** (x - drsd.RINV_W + 1)
                              for m, x in (drsd.diag_reciprocal(v, stored["r_exp"]) for v in stored["r_diag"])])
        else:
            p = np.eye(4, dtype=np.complex128)
            p[:num_streams, :num_streams] = np.conj(h_n.T) @ h_n + lam_d * np.eye(num_streams)
            r = drsd.float_factor(p, perm, num_streams, lam_d)[0]
            r_inv = 1.0 / np.diag(r).real
        r_sub = cfmt(r, formats["sub_r"])
        r = cfmt(r, formats["coef"])
        codes = [qam[perm[i]] if perm[i] < num_streams else 0 for i in range(4)]
        k_mod = [0.0] + [constellation.k_mod(c) if exact_k else drsd.K_MOD[c] / 2.0**18 for c in (1, 2, 3)]
        k_sq = [0.0] + [constellation.k_mod(c) ** 2 if exact_k else drsd.Q_MOD[c] / 2.0**36 for c in (1, 2, 3)]

        # forward substitution
        z = np.zeros((count, 4), dtype=np.complex128)
        z_hat = np.zeros((count, 4), dtype=np.complex128)
        for i in range(4):
            value = (b[:, perm[i]] - z_hat[:, :i] @ np.conj(r_sub[:i, i])) * r_inv[i]
            z_hat[:, i] = cfmt(value, formats["sub"])
            z[:, i] = cfmt(value, formats["bz"])

        # coefficients
        diag = r.real.diagonal()
        g = [fmt(diag[i] * k_mod[codes[i]], formats["coef"]) for i in range(4)]
        mu = [fmt(lam_d * k_sq[codes[i]], formats["mu"]) for i in range(4)]
        s = [fmt(max(diag[i] - fmt(lam_d * r_inv[i], formats["coef"]), 0.0) * k_mod[codes[i]], formats["coef"])
             for i in range(4)]
        rho = {(i, j): cfmt(r[i, j] * k_mod[codes[j]], formats["coef"]) for i, j in drsd.PAIRS}

        # candidates and lanes
        code = qam[rot]
        z3 = np.stack([z[:, 3].real, z[:, 3].imag], axis=-1)
        cands, valid = drsd.candidate_sets(z3, np.full(count, g[3]), code, desc.counter_hyp)
        width = cands.shape[1]
        x = np.zeros((count, width, 4), dtype=np.complex128)
        x[:, :, 3] = cands[..., 0] + 1j * cands[..., 1]
        metric = np.zeros((count, width))
        for i in range(3, 3 - num_streams, -1):
            t = z[:, None, i] - sum(rho[(i, j)] * x[:, :, j] for j in range(i + 1, 4))
            if i < 3:
                levels = 1 << codes[i]
                steps_re = sum((t.real >= s[i] * v).astype(int) for v in range(-(levels - 2), levels - 1, 2))
                steps_im = sum((t.imag >= s[i] * v).astype(int) for v in range(-(levels - 2), levels - 1, 2))
                x[:, :, i] = (2 * steps_re - (levels - 1)) + 1j * (2 * steps_im - (levels - 1))
            err = cfmt(t - g[i] * x[:, :, i], formats["e"])
            metric += fmt(np.abs(err) ** 2, formats["d"]) - mu[i] * np.abs(x[:, :, i]) ** 2

        # minimum tracker
        mant, exp = state["lambda_inv"]
        lambda_inv = mant * 2.0 ** (exp - 15) if formats["factor"] else 1.0 / lam_d
        values = drsd.float_llrs(metric, drsd.level_bits(cands.astype(np.int64), code), valid, 1.0)
        llrs.append(quantized(values * lambda_inv, desc.llr_scale))
    return np.concatenate(llrs, axis=-1)


def format_effects(link, desc, build, spec=None):
    """Sign agreement, and LLRs within one step, with float64 DRSD of the emulated datapath at the
    spec formats (or those given) and with one format at a time (or all) made ideal."""
    spec = spec or SPEC_FORMATS
    pre = packet.preprocess(desc, link.noise_port, link.h_port, build)
    fixed, _ = packet.drsd_llrs(desc, pre.words, link.y_port, build)
    variants = {"shipped": None, "spec": dict(spec)}
    for key in spec:
        variants[key] = dict(spec, **{key: False if key in STORED else None})
    variants["all"] = {key: (False if key in STORED else None) for key in spec}
    agree = {key: 0 for key in variants}
    close = {key: 0 for key in variants}
    identical = total = 0
    y = np.zeros((link.num_sym, link.num_sc, build.num_rx, 2), dtype=np.int64)
    y[:, :, :link.num_rx] = link.y_port
    for sc in range(link.num_sc):
        state = drsd.unpack_state(*pre.words[sc], build.num_rx)
        h_n, y_n, lam, lam_d = float_inputs(link, pre, sc)
        modelled = quantized(drsd.float_detect(h_n, y_n, lam_d, desc.qam, desc.counter_hyp,
                                               drsd.float_order(h_n, lam)))
        total += modelled.size
        for key, formats in variants.items():
            out = fixed[:, sc] if formats is None else emulate(state, y[:, sc], desc, formats, h_n=h_n, y_n=y_n)
            agree[key] += int(same_sign(out, modelled).sum())
            close[key] += int(np.sum(np.abs(out - modelled) <= 1))
            if key == "spec":
                identical += int((out == fixed[:, sc]).sum())
    return {"total": total, "identical": identical, "agree": agree, "close": close}


def format_point(channel, snr_db, streams, code, num_sc=30, num_sym=4):
    name = f"drsd formats {channel} {snr_db} dB {streams} {code}"
    link, desc = make_packet(name, streams, code, num_sc, num_sym, snr_db, CHANNELS[channel])
    return format_effects(link, desc, SMALL)


STORED_OPTIONS = (("rotation", 16), ("row", 16), ("rotation", 18), ("rotation", 20))


def stored_options(corner):
    """Sign agreement and confident wrong signs on unflagged subcarriers with float64 R rounded to each
    option of STORED_OPTIONS, 1 / r_ii exact from it and the detection formats as specified."""
    link, build = corner_link(corner)
    desc = corner_descriptor(link)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, build)
    y = np.zeros((link.num_sym, link.num_sc, build.num_rx, 2), dtype=np.int64)
    y[:, :, :link.num_rx] = link.y_port
    out = {option: {"agree": 0, "wrong": 0} for option in STORED_OPTIONS}
    total = 0
    for sc in range(link.num_sc):
        state = drsd.unpack_state(*pre.words[sc], build.num_rx)
        h_n, y_n, lam, lam_d = float_inputs(link, pre, sc)
        modelled = drsd.float_detect(h_n, y_n, lam_d, desc.qam, desc.counter_hyp, drsd.float_order(h_n, lam))
        total += modelled.size
        for option in STORED_OPTIONS:
            llrs = emulate(state, y[:, sc], desc, dict(SPEC_FORMATS, factor=option), h_n=h_n, y_n=y_n)
            out[option]["agree"] += int(same_sign(llrs, quantized(modelled)).sum())
            if not state["ill"]:
                out[option]["wrong"] += confident_wrong(llrs, modelled)
    return out, total


def format_corner(corner, spec=None):
    link, build = corner_link(corner)
    return format_effects(link, corner_descriptor(link), build, spec)


# FLOOR SHIFT
def floor_sweep(channel, snr_db, streams, code, shift, num_sc=40, num_sym=4):
    name = f"drsd floor {channel} {snr_db} dB {streams} {code}"
    link, desc = make_packet(name, streams, code, num_sc, num_sym, snr_db, CHANNELS[channel])
    words, ill, pre = preprocess_with_shift(desc, link.noise_port, link.h_port, SMALL, shift)
    fixed, _ = packet.drsd_llrs(desc, words, link.y_port, SMALL)
    raised = agree = exact_agree = total = 0
    for sc in range(num_sc):
        h_n, y_n, lam, lam_d = float_inputs(link, pre, sc, shift=shift)
        raised += int(lam_d > lam)
        order = drsd.float_order(h_n, lam)
        modelled = quantized(drsd.float_detect(h_n, y_n, lam_d, desc.qam, 1, order))
        exact = quantized(drsd.maxlog_exhaustive(h_n, y_n, lam, desc.qam))
        agree += int(same_sign(fixed[:, sc], modelled).sum())
        exact_agree += int(same_sign(fixed[:, sc], exact).sum())
        total += modelled.size
    return {"raised": raised, "ill": int(ill.sum()), "subcarriers": num_sc, "agree": agree,
            "exact_agree": exact_agree, "bits": total}


def dr16_case(q_level, shift):
    """The DR-16 channel: returns (ill, bit-true LLRs, float64 max-log LLRs on lambda)."""
    lam = packet.REG_FLOOR_RESET / 2.0**30
    h0 = np.array([1.0, 1.0]) / np.sqrt(2.0)
    delta = np.sqrt(5.0 * lam) * np.array([1.0, -1.0])
    h = np.stack([h0, h0 + delta], axis=1)
    point = constellation.k_mod(2) * complex(1, q_level)
    y = h @ np.array([point, point])
    h_port = np.zeros((1, 4, 2, 2), dtype=np.int64)
    h_port[0, :2, :, 0] = np.round(h * 2**IQ_FRAC)
    y_port = np.zeros((1, 1, 4, 2), dtype=np.int64)
    y_port[0, 0, :2, 0] = np.round(y.real * 2**IQ_FRAC)
    y_port[0, 0, :2, 1] = np.round(y.imag * 2**IQ_FRAC)
    desc = Descriptor(pkt_id=1, num_streams=2, num_rx=2, qam=[2, 2], num_sc=1, num_sym=1, mode=1, counter_hyp=1)
    words, ill, _ = preprocess_with_shift(desc, np.zeros(4, dtype=np.int64), h_port, SMALL, shift)
    fixed, _ = packet.drsd_llrs(desc, words, y_port, SMALL)
    h_q = h_port[0, :2, :, 0] / 2.0**IQ_FRAC + 0j
    y_q = (y_port[0, 0, :2, 0] + 1j * y_port[0, 0, :2, 1]) / 2.0**IQ_FRAC
    return int(ill[0]), fixed[0, 0], drsd.maxlog_exhaustive(h_q, y_q, lam, [2, 2])


def confident_wrong(fixed, exact, threshold=2.0):
    return int(np.sum((np.abs(exact) > threshold) & (np.sign(fixed) == -np.sign(exact))))


# SLICING AND BER
def ber_point(code, snr_db, num_sc=100, num_sym=10, streams=4, rho=0.7):
    """Bit errors of DRSD (bit-true, and float64 with each slicing rule) and of bit-true MMSE.

    The bit-true DRSD runs at the largest LLR scale, because a record LLR that rounds to zero
    decides for bit 0 and would count the rounding as detection errors.
    """
    name = f"drsd ber {code} {snr_db} dB"
    link, desc = make_packet(name, streams, code, num_sc, num_sym, snr_db, rho)
    bits = np.concatenate([link.bits[s] for s in range(streams)], axis=-1)
    errors = {}

    desc.llr_scale = 255
    pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
    fixed, _ = packet.drsd_llrs(desc, pre.words, link.y_port, SMALL)
    errors["DRSD bit-true, unbiased"] = int(np.sum((fixed < 0) != (bits == 1)))

    variants = {"DRSD float64, unbiased": {}, "DRSD float64, biased": {"slicing": "biased"}}
    if code == 3:
        variants["DRSD float64, unbiased, all 64 candidates"] = {"full_set": True}
    for label, options in variants.items():
        wrong = 0
        for sc in range(num_sc):
            h_n, y_n, lam, lam_d = float_inputs(link, pre, sc)
            llrs = drsd.float_detect(h_n, y_n, lam_d, desc.qam, 1, drsd.float_order(h_n, lam), **options)
            wrong += int(np.sum((llrs < 0) != (bits[:, sc] == 1)))
        errors[label] = wrong

    errors["MMSE bit-true"] = int(mmse_wrong(link, desc, bits).sum())
    return {"bits": int(bits.size), "errors": errors}


def mmse_wrong(link, desc, bits):
    """Wrong bits (sym, sc, bits) of the bit-true MMSE path slicing its unbiased estimates."""
    mmse = Descriptor(pkt_id=1, num_streams=desc.num_streams, num_rx=desc.num_rx, qam=desc.qam[:desc.num_streams],
                      num_sc=desc.num_sc, num_sym=desc.num_sym, llr_scale=LLR_SCALE)
    words = packet.preprocess(mmse, link.noise_port, link.h_port, SMALL).words
    est, _, _ = packet.estimates(words, link.y_port, SMALL)
    hard = []
    for s in range(desc.num_streams):
        code = int(desc.qam[s])
        table = constellation.level_bits(code)
        levels = constellation.slice_levels(est[..., s, :] / 2.0**14, code)
        hard.append(np.concatenate([table[levels[..., 0]], table[levels[..., 1]]], axis=-1))
    return np.concatenate(hard, axis=-1) != bits


BER_COLUMNS = ("DRSD bit-true, unbiased", "DRSD float64, unbiased", "DRSD float64, biased",
               "DRSD float64, unbiased, all 64 candidates", "MMSE bit-true")


# CORNER CHANNELS
def one_antenna_link(weak, snr_db, streams=4, code=2):
    """Antenna 0 of 8 raised 8 times and the others divided by weak, large build."""
    from .descriptor import LARGE
    h = channels.channel_matrices(channels.generator("drsd one antenna"), 32, 8, streams)
    h[:, 0] *= 8.0
    h[:, 1:] /= weak
    return channels.make_link("drsd one antenna", 8, streams, code, 32, 6, snr_db, h=h), LARGE


def corner_link(corner):
    """(link, build) of a corner channel of the requirements, 16-QAM."""
    if corner.startswith("one antenna"):
        weak, snr_db = {"one antenna, others 1/64, 30 dB": (64.0, 30.0),
                        "one antenna, others 1/8, 30 dB": (8.0, 30.0),
                        "one antenna, others 1/16, 35 dB": (16.0, 35.0)}[corner]
        return one_antenna_link(weak, snr_db)
    rng = channels.generator(corner)
    h = channels.channel_matrices(rng, 32, 4, 4)
    if corner == "duplicated columns, noise at zero":
        h[:, :, 1] = h[:, :, 0]
    else:
        h[:, :, 3] = h[:, :, 0] + h[:, :, 1] - h[:, :, 2]
    link = channels.make_link(corner, 4, 4, 2, 32, 6, 30.0, h=h)
    link.noise_port = np.zeros(4, dtype=np.int64)
    return link, SMALL


CORNERS = ("one antenna, others 1/64, 30 dB", "one antenna, others 1/8, 30 dB", "one antenna, others 1/16, 35 dB",
           "duplicated columns, noise at zero", "rank 3 of 4, noise at zero")


ONE_ANTENNA_WEAK = (8.0, 16.0, 64.0)
ONE_ANTENNA_GRID = [(weak, snr_db, streams, code) for weak in ONE_ANTENNA_WEAK for snr_db in (30, 35)
                    for streams in STREAMS for code in (1, 2)]


def corner_descriptor(link, code=2):
    streams = link.num_streams
    return Descriptor(pkt_id=1, num_streams=streams, num_rx=link.num_rx, qam=[code] * streams,
                      num_sc=link.num_sc, num_sym=link.num_sym, llr_scale=LLR_SCALE, mode=1, counter_hyp=1)


def corner_point(corner, shift=drsd.DRSD_FLOOR_SHIFT, ill_shift=ILL_SHIFT_RESET):
    link, build = corner_link(corner)
    return corner_counts(link, build, corner_descriptor(link), shift, ill_shift)


def one_antenna_point(weak, snr_db, streams, code, ill_shift=ILL_SHIFT_RESET):
    link, build = one_antenna_link(weak, snr_db, streams, code)
    return corner_counts(link, build, corner_descriptor(link, code), ill_shift=ill_shift)


def corner_counts(link, build, desc, shift=drsd.DRSD_FLOOR_SHIFT, ill_shift=ILL_SHIFT_RESET):
    """Sign agreement with float64 DRSD, and confident wrong signs on unflagged subcarriers."""
    words, ill, pre = preprocess_with_shift(desc, link.noise_port, link.h_port, build, shift, ill_shift=ill_shift)
    fixed, _ = packet.drsd_llrs(desc, words, link.y_port, build)
    out = {"subcarriers": link.num_sc, "ill": int(ill.sum()), "bits": 0, "agree": 0, "confident": 0,
           "wrong": 0, "wrong_low_sinr": 0, "wrong_order": 0}
    streams = desc.num_streams
    for sc in range(link.num_sc):
        h_n, y_n, lam, lam_d = float_inputs(link, pre, sc, shift=shift)
        order = drsd.float_order(h_n, lam)
        llrs = drsd.float_detect(h_n, y_n, lam_d, desc.qam, 1, order)
        out["bits"] += llrs.size
        out["agree"] += int(same_sign(fixed[:, sc], quantized(llrs)).sum())
        if not ill[sc]:
            wrong = confident_wrong(fixed[:, sc], llrs)
            out["confident"] += int(np.sum(np.abs(llrs) > 2))
            out["wrong"] += wrong

            # Wrong signs where float64 puts some 1 + SINR_k at or below WEAK_ONE_PLUS_SINR, and
            # where the fixed-point V-BLAST order differs from float64's.
            p = np.conj(h_n.T) @ h_n + lam * np.eye(streams)
            if np.any(1.0 / (lam * np.real(np.diag(np.linalg.inv(p)))) <= WEAK_ONE_PLUS_SINR):
                out["wrong_low_sinr"] += wrong
            if [int(k) for k in pre.post["order"][sc]][:streams] != order:
                out["wrong_order"] += wrong
    return out


# REPORT
def table(header, rows):
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in [header] + rows:
        lines += [f"   * - {row[0]}"] + [f"     - {cell}".rstrip() for cell in row[1:]]
    return "\n".join(lines)


def percent(part, whole):
    return f"{100.0 * part / whole:.2f} %" if whole else "none"


def main():
    import sys
    sections = sys.argv[1:] or ["agreement", "formats", "floor", "corners", "options", "grid", "ber", "ill",
                                "priors"]
    qam_name = {1: "QPSK", 2: "16-QAM", 3: "64-QAM"}
    if "agreement" in sections:
        rows = []
        for code in CODES:
            for channel in CHANNELS:
                for streams in STREAMS:
                    worst = None
                    totals = dict(bits=0, agree=0, exh_bits=0, exh_agree=0, drsd_exh_agree=0, ill=0, raised=0,
                                  subcarriers=0)
                    for snr_db in SNRS_DB:
                        limit = 4 if (streams, code) == (4, 3) else None
                        result = run_point(channel, snr_db, streams, code, exhaustive_sc=limit)
                        for key in totals:
                            totals[key] += result[key]
                        rate = result["agree"] / result["bits"]
                        if worst is None or rate < worst[0]:
                            worst = (rate, snr_db)
                        print(channel, snr_db, streams, code, result, flush=True)
                    rows.append([channel, qam_name[code], streams, f"{100 * worst[0]:.2f} % ({worst[1]} dB)",
                                 percent(totals["agree"], totals["bits"]),
                                 percent(totals["exh_agree"], totals["exh_bits"]),
                                 percent(totals["drsd_exh_agree"], totals["exh_bits"]),
                                 f"{totals['bits']:,}", f"{totals['ill']} of {totals['subcarriers']}",
                                 totals["raised"]])
        print(table(["channel", "QAM", "streams", "worst point", "all points", "bit-true vs max-log",
                     "float64 DRSD vs max-log", "bits", "flagged", "lambda_D > lambda"], rows))
    if "formats" in sections:
        rows = []
        keys = ["shipped"] + list(SPEC_FORMATS) + ["all"]
        points = [("rho 0.7", 20, 4, 2), ("rho 0.7", 35, 4, 2), ("rho 0.7", 35, 4, 3), ("iid", 35, 4, 3)]
        for label, run in [(f"{c}, {s} dB, {n} x {qam_name[q]}", (format_point, (c, s, n, q))) for c, s, n, q in points] \
                + [(corner, (format_corner, (corner,))) for corner in CORNERS[1:3]]:
            result = run[0](*run[1])
            print(label, result, flush=True)
            total = result["total"]
            rows.append([label, f"{total:,}", percent(result["identical"], total)]
                        + [f"{percent(result['agree'][key], total)} / {percent(result['close'][key], total)}"
                           for key in keys])
        print(table(["point", "bits", "emulation = bit-true", "bit-true"]
                    + [f"{FORMAT_NAMES[k]} ideal" for k in SPEC_FORMATS] + ["all ideal"], rows))
    if "floor" in sections:
        rows = []
        for shift in range(12, 21):
            parts = [floor_sweep(channel, 35, streams, code, shift) for channel in CHANNELS
                     for streams, code in ((4, 2), (3, 3))]
            cases = [dr16_case(q, shift) for q in (-3, -1, 1, 3)]
            wrong = sum(confident_wrong(fixed, exact) for ill, fixed, exact in cases if not ill)
            print(shift, parts, [(ill, list(fixed)) for ill, fixed, _ in cases], flush=True)
            rows.append([shift, sum(p["raised"] for p in parts), sum(p["ill"] for p in parts),
                         percent(sum(p["agree"] for p in parts), sum(p["bits"] for p in parts)),
                         percent(sum(p["exact_agree"] for p in parts), sum(p["bits"] for p in parts)),
                         sum(ill for ill, _, _ in cases), wrong])
        print(table(["DRSD_FLOOR_SHIFT", "lambda_D > lambda (of 160)", "flagged (of 160)",
                     "vs float64 DRSD", "vs max-log on lambda", "DR-16 flagged (of 4)",
                     "DR-16 confident wrong signs"], rows))
    if "corners" in sections:
        rows = []
        for corner in CORNERS:
            result = corner_point(corner)
            print(corner, result, flush=True)
            rows.append([corner, f"{result['ill']} of {result['subcarriers']}", percent(result["agree"], result["bits"]),
                         result["confident"], result["wrong"]])
        print(table(["channel", "flagged", "vs float64 DRSD", "confident bits, unflagged", "wrong signs"], rows))
        for shift in range(13, 17):
            result = corner_point(CORNERS[2], shift)
            print(f"{CORNERS[2]}, DRSD_FLOOR_SHIFT {shift}: {result['ill']} flagged, {result['wrong']} wrong signs")
    if "options" in sections:
        rows = []
        results = {corner: stored_options(corner) for corner in CORNERS[1:3]}
        for option in STORED_OPTIONS:
            row = [f"{option[1]} bits, one exponent per {option[0]}"]
            for corner in CORNERS[1:3]:
                counts, total = results[corner]
                row.append(f"{percent(counts[option]['agree'], total)}, {counts[option]['wrong']} wrong")
            print(row, flush=True)
            rows.append(row)
        print(table(["stored R (float64 R rounded)"] + list(CORNERS[1:3]), rows))
        coarse = dict(SPEC_FORMATS, sub=SPEC_FORMATS["bz"], sub_r=SPEC_FORMATS["coef"])
        for corner in CORNERS[1:3]:
            result = format_corner(corner, coarse)
            print(f"{corner}, substitution at 18 fraction bits: {percent(result['agree']['spec'], result['total'])}")
    if "grid" in sections:
        rows = []
        for weak, snr_db, streams, code in ONE_ANTENNA_GRID:
            result = one_antenna_point(weak, snr_db, streams, code)
            print(weak, snr_db, streams, code, result, flush=True)
            rows.append([f"1/{weak:g}", snr_db, streams, qam_name[code], f"{result['ill']} of {result['subcarriers']}",
                         percent(result["agree"], result["bits"]), result["confident"], result["wrong"],
                         result["wrong_low_sinr"], result["wrong_order"]])
        print(table(["others", "SNR (dB)", "streams", "QAM", "flagged", "vs float64 DRSD",
                     "confident bits, unflagged", "wrong signs", "of them at low SINR", "of them with another order"],
                    rows))
    if "ber" in sections:
        rows = []
        for code, snrs in ((2, (15, 20, 25)), (3, (20, 25, 30))):
            for snr_db in snrs:
                result = ber_point(code, snr_db, num_sc=100, num_sym=20)
                print(code, snr_db, result, flush=True)
                errors = result["errors"]
                rows.append([qam_name[code], snr_db, f"{result['bits']:,}"]
                            + [f"{errors[key]:,}" if key in errors else "" for key in BER_COLUMNS])
        print(table(["QAM", "SNR (dB)", "bits"] + list(BER_COLUMNS), rows))
    if "ill" in sections:
        rows = []
        for ill_shift in ILL_SHIFT_SPAN:
            grid = [one_antenna_point(*point, ill_shift=ill_shift) for point in ONE_ANTENNA_GRID]
            corners = [corner_point(corner, ill_shift=ill_shift) for corner in CORNERS]
            rows.append([ill_shift, f"{sum(r['ill'] for r in grid)} of {sum(r['subcarriers'] for r in grid)}",
                         sum(r["wrong"] for r in grid), sum(1 for r in grid if r["wrong"]),
                         f"{sum(r['ill'] for r in corners)} of {sum(r['subcarriers'] for r in corners)}",
                         sum(r["wrong"] for r in corners)])
            print(rows[-1], flush=True)
        print(table(["ILL_SHIFT", "one-antenna grid flagged", "grid wrong signs, unflagged", "grid points with any",
                     "corners flagged", "corner wrong signs, unflagged"], rows))
    if "priors" in sections:
        rows = []
        for kind in PRIOR_KINDS:
            for code in CODES:
                for channel in CHANNELS:
                    worst = None
                    totals = dict(bits=0, agree=0, exh_bits=0, exh_agree=0, saturated=0, open_bits=0, open_agree=0)
                    for streams in STREAMS:
                        for snr_db in SNRS_DB:
                            limit = 0 if (streams, code) == (4, 3) else 4
                            result = prior_point(channel, snr_db, streams, code, kind, exhaustive_sc=limit)
                            for key in totals:
                                totals[key] += result[key]
                            rate = result["agree"] / result["bits"]
                            if worst is None or rate < worst[0]:
                                worst = (rate, streams, snr_db)
                            print(kind, channel, snr_db, streams, code, result, flush=True)
                    rows.append([kind, channel, qam_name[code],
                                 f"{100 * worst[0]:.2f} % ({worst[1]} streams, {worst[2]} dB)",
                                 percent(totals["agree"], totals["bits"]),
                                 percent(totals["saturated"], totals["bits"]),
                                 percent(totals["open_agree"], totals["open_bits"]),
                                 percent(totals["exh_agree"], totals["exh_bits"]), f"{totals['bits']:,}"])
        print(table(["priors", "channel", "QAM", "worst point", "all points", "saturated", "unsaturated",
                     "bit-true vs max-log with priors", "bits"], rows))
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
