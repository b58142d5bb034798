import sys

import numpy as np

from gmd_model import blockfloat as bf
from gmd_model import channels, demapper, gram, ingest, inverter, packet, priors, theory
from gmd_model.descriptor import LARGE, SMALL, Descriptor
from gmd_model.formats import ufloat_value

SNRS_DB = (10, 15, 20, 25, 30, 35)
CHANNELS = {"iid": 0.0, "rho 0.7": 0.7}
CHANNEL_NAMES = {"iid": "i.i.d.", "rho 0.7": "rho 0.7"}
QAM = (1, 2, 3, 4, 5, 1, 3, 5)  # QPSK to 1024-QAM in one packet
QAM_4X4 = (1, 3, 4, 5)
SIZES = {"8x8": (8, QAM, LARGE), "4x4": (4, QAM_4X4, SMALL)}
PRIOR_KINDS = ("random", "agreeing", "disagreeing")
VECTOR_PRIOR_KINDS = PRIOR_KINDS + ("strong", "saturated")
NUM_SC = 250
NUM_SYM = 8  # 2,000 vectors per point
LLR_SCALE = 16  # 1.0, so the record LLR is the natural max-log LLR
SINR_TOLERANCE_DB = 0.3
LLR_THRESHOLD = 2.0
AGREEMENT_TARGET = 0.999
PRIOR_SCALE = 40  # 2.5, where the soft-symbol table index rounds

# Outside the targets' channels: per-antenna noise spread, and subcarriers at 1, 0.2 and 0.01
# of the packet's peak, which exercise whitening and the block exponent.
STRESS = [("iid", 35, {"spread_db": 10.0}), ("rho 0.7", 35, {"spread_db": 10.0}),
          ("iid", 35, {"sc_gain": (1.0, 0.2, 0.01)}), ("rho 0.7", 35, {"sc_gain": (1.0, 0.2, 0.01)})]


def make_point(name, size, channel, snr_db, num_sc=NUM_SC, num_sym=NUM_SYM, prior=0, llr_scale=LLR_SCALE,
               **link_options):
    """Link, descriptor and build of one study point, 8x8 or 4x4."""
    streams, qam, build = SIZES[size]
    link = channels.make_link(name, streams, streams, qam, num_sc, num_sym, snr_db, rho=CHANNELS[channel],
                              **link_options)
    desc = Descriptor(pkt_id=1, num_streams=streams, num_rx=streams, qam=qam, num_sc=num_sc, num_sym=num_sym,
                      llr_scale=llr_scale, prior=prior)
    return link, desc, build


def score(fixed_est, fixed_llrs, exact, exact_llrs, x):
    """Deviation of the bit-true SINR and sign agreement on confident bits."""
    sinr_fixed = theory.error_sinr(fixed_est, x)
    sinr_exact = theory.error_sinr(exact, x)
    confident = np.abs(exact_llrs) > LLR_THRESHOLD
    agree = np.sign(fixed_llrs) == np.sign(exact_llrs)
    return {
        "sinr_exact_db": 10.0 * np.log10(sinr_exact),
        "delta_db": 10.0 * np.log10(sinr_fixed / sinr_exact),
        "confident_bits": int(confident.sum()),
        "disagreements": int((confident & ~agree).sum()),
        "agreement": float(agree[confident].mean()) if confident.any() else 1.0,
    }


def run_point(channel, snr_db, num_sc=NUM_SC, num_sym=NUM_SYM, size="8x8", kind=None, llr_scale=LLR_SCALE,
              **link_options):
    """Bit-true model against float64 MMSE on one set of vectors.

    kind None runs a pass without priors against plain MMSE, and a kind of PRIOR_KINDS runs a
    pass with those priors against float64 MMSE with the same priors.
    """
    words = [f"wordlength {channel} {snr_db} dB"] + [f"{k} {v}" for k, v in link_options.items()]
    if size != "8x8":
        words.append(size)
    name = " ".join(words)
    link, desc, build = make_point(name, size, channel, snr_db, num_sc, num_sym, prior=int(kind is not None),
                                   llr_scale=llr_scale, **link_options)
    qam = desc.qam[:desc.num_streams]
    records = None if kind is None else priors.link_priors(link, kind, f"{name} {kind}")

    # bit-true estimates and LLRs
    pre = packet.preprocess(desc, link.noise_port, link.h_port, build)
    est, sinr, ill = packet.estimates(pre.words, link.y_port, build, desc, records)
    fixed = (est[..., :desc.num_streams, 0] + 1j * est[..., :desc.num_streams, 1]) / 2.0**14
    fixed_llrs = np.concatenate(
        [demapper.demap_stream(est[..., s, :], sinr[..., s, 0], sinr[..., s, 1], qam[s], llr_scale)
         for s in range(desc.num_streams)], axis=-1)

    # float64 on the same port values
    if kind is None:
        exact, exact_sinr = theory.unbiased_estimates(link.h_quantized(), link.y_quantized(),
                                                      link.noise_quantized())
    else:
        exact, exact_sinr = theory.mmse_with_priors(link.h_quantized(), link.y_quantized(),
                                                    link.noise_quantized(), records, qam, llr_scale)
    # confidence is judged in natural units, and the sign is the same at any scale
    exact_llrs = theory.maxlog_record(exact, exact_sinr, qam)

    result = score(fixed, fixed_llrs, exact, exact_llrs, link.x)
    reported = ufloat_value(sinr[..., :desc.num_streams, 0], sinr[..., :desc.num_streams, 1])
    result["reported_db"] = np.abs(10.0 * np.log10(reported / exact_sinr)).max()
    result.update(channel=", ".join([channel] + [describe(k, v) for k, v in link_options.items()]),
                  snr_db=snr_db, size=size, kind=kind or "none", llr_scale=llr_scale, ill=int(ill.sum()))
    return result


def vector_sinr_point(channel, snr_db, size, kind, num_sc=NUM_SC, num_sym=NUM_SYM, **link_options):
    """Per-vector SINR given to the demapper against float64 MMSE with the same priors.

    Returns the error in dB (sym, sc, S), bit-true over float64, and the link's noise over
    mu (1 - mu) (sc, S) from float64.
    """
    words = [f"wordlength {channel} {snr_db} dB"] + [f"{k} {v}" for k, v in link_options.items()]
    if size != "8x8":
        words.append(size)
    name = " ".join(words)
    link, desc, build = make_point(name, size, channel, snr_db, num_sc, num_sym, prior=1, **link_options)
    qam = desc.qam[:desc.num_streams]
    records = priors.link_priors(link, kind, f"{name} {kind}")

    pre = packet.preprocess(desc, link.noise_port, link.h_port, build)
    _, sinr, _ = packet.estimates(pre.words, link.y_port, build, desc, records)
    fixed = ufloat_value(sinr[..., :desc.num_streams, 0], sinr[..., :desc.num_streams, 1])

    h, noise = link.h_quantized(), link.noise_quantized()
    _, exact = theory.mmse_with_priors(h, link.y_quantized(), noise, records, qam, LLR_SCALE)
    plain = theory.mmse(h, noise)
    filtered = (np.abs(plain["g"]) ** 2 * noise).sum(axis=-1)
    return 10.0 * np.log10(fixed / exact), filtered / (plain["mu"] * (1.0 - plain["mu"]))


def inverse_residuals(channel, snr_db, num_sc=NUM_SC):
    """Largest |A A^-1 - I| of the core's requests and |P P^-1 - I| of the inverter, as floats."""
    link = channels.make_link(f"residual {channel} {snr_db} dB", 8, 8, QAM, num_sc, 1, snr_db,
                              rho=CHANNELS[channel])
    rows = ingest.ingest(link.noise_port, link.h_port, 8, 8, packet.REG_FLOOR_RESET)
    p = gram.gram(rows["h_norm"], rows["lambda"], 8)
    trace = inverter.invert(p, rows["h_fold"], rows["e"], rows["lambda"], 8, 8, 8)["trace"]
    real_diagonal = np.eye(4, dtype=bool)[..., None] & (np.arange(2) == 1)
    core = []
    for request, response in ((trace["a"], trace["a_inv"]), (trace["e"], trace["e_inv"])):
        a = bf.to_complex((bf.hermitian(np.where(real_diagonal, 0, request[0])), request[1]))
        a_inv = bf.to_complex((bf.hermitian(response[0]), response[1]))
        core.append(np.abs(a @ a_inv - np.eye(4)).max(axis=(-2, -1)) / np.linalg.cond(a))
        core.append(np.abs(a @ a_inv - np.eye(4)).max(axis=(-2, -1)))
    f = bf.to_complex(trace["f"])
    y = bf.to_complex(trace["y"])
    e_inv = bf.to_complex((bf.hermitian(trace["e_inv"][0]), trace["e_inv"][1]))
    p_inv = np.block([[f, -np.conj(np.swapaxes(y, -1, -2))], [-y, e_inv]])
    p_float = (p[..., 0] + 1j * p[..., 1]) / 2.0**30
    full = np.abs(p_float @ p_inv - np.eye(8)).max(axis=(-2, -1))
    cond = np.linalg.cond(p_float)
    return {"core": max(core[1].max(), core[3].max()),
            "core_over_cond": max(core[0].max(), core[2].max()),
            "full": full.max(), "full_over_cond": (full / cond).max(), "cond": cond.max()}


def field_errors(channel, snr_db, num_sc=NUM_SC):
    """Largest relative errors of the zero-prior SINR, the bias and the filtered noise against
    float64 MMSE, and the largest coupling error in steps of its subcarrier's format."""
    link, desc, build = make_point(f"wordlength {channel} {snr_db} dB", "8x8", channel, snr_db, num_sc, 1)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, build)
    fields = packet.unpack_states(pre.words, build)
    _, sinr, _ = packet.estimates(pre.words, np.zeros((1, num_sc, 8, 2), dtype=np.int64), build)
    exact = theory.mmse(link.h_quantized(), link.noise_quantized())
    noise = (np.abs(exact["g"]) ** 2 * link.noise_quantized()).sum(axis=-1)
    step = np.exp2(-10.0 - fields["c_sh"])[:, None, None]
    coupling = (fields["coupling"][..., 0] + 1j * fields["coupling"][..., 1]) * step
    exact_coupling = exact["sigma2"] * exact["p_inv"] * (1.0 - np.eye(8))
    return {
        "sinr": np.abs(ufloat_value(sinr[0, ..., 0], sinr[0, ..., 1]) / exact["sinr"] - 1).max(),
        "bias": np.abs(ufloat_value(fields["bias"][..., 0], fields["bias"][..., 1]) * exact["mu"] - 1).max(),
        "noise": np.abs(inverter.noise_value(fields["noise"], fields["bias"]) / noise - 1).max(),
        "coupling_steps": (np.abs(coupling - exact_coupling) / step).max(),
    }


def quantize_rows(g, width):
    """G rows in float with a width-bit mantissa per component and one exponent per row."""
    largest = np.maximum(np.abs(g.real), np.abs(g.imag)).max(axis=-1, keepdims=True)
    unit = np.exp2(np.floor(np.log2(largest)) + 2 - width)
    top = 2.0 ** (width - 1) - 1
    return (np.clip(np.floor(g.real / unit + 0.5), -top - 1, top)
            + 1j * np.clip(np.floor(g.imag / unit + 0.5), -top - 1, top)) * unit


def quantize_coupling(coupling):
    """Coupling matrices in float with 10-bit mantissas at the subcarrier's shift c_sh."""
    largest = np.maximum(np.abs(coupling.real), np.abs(coupling.imag)).max(axis=(-2, -1))
    level = np.floor(np.log2(np.maximum(largest, 2.0**-40)))
    unit = np.exp2(-10.0 - np.clip(-level - 2, 0, 15))[:, None, None]
    return (np.clip(np.floor(coupling.real / unit + 0.5), -512, 511)
            + 1j * np.clip(np.floor(coupling.imag / unit + 0.5), -512, 511)) * unit


def format_loss(channel, snr_db, size="8x8"):
    """SINR loss in dB, largest over streams, of float64 MMSE with only one stored format applied.

    G rows at 12 and at 16 bits without priors, and the coupling terms at 10 bits with each kind
    of prior. The loss is float64 SINR over the SINR with the format.
    """
    name = f"wordlength {channel} {snr_db} dB" + ("" if size == "8x8" else f" {size}")
    link, desc, _ = make_point(name, size, channel, snr_db)
    qam = desc.qam[:desc.num_streams]
    h, y, noise = link.h_quantized(), link.y_quantized(), link.noise_quantized()
    exact = theory.mmse(h, noise)
    reference = theory.error_sinr(np.einsum("csr,ncr->ncs", exact["g"], y) / exact["mu"], link.x)
    loss = {}
    for width in (12, 16):
        est = np.einsum("csr,ncr->ncs", quantize_rows(exact["g"], width), y) / exact["mu"]
        loss[f"g{width}"] = np.max(10.0 * np.log10(reference / theory.error_sinr(est, link.x)))
    for kind in PRIOR_KINDS:
        records = priors.link_priors(link, kind, f"{name} {kind}")
        est, _ = theory.mmse_with_priors(h, y, noise, records, qam, LLR_SCALE)
        rounded, _ = theory.mmse_with_priors(h, y, noise, records, qam, LLR_SCALE, quantize_coupling)
        loss[kind] = np.max(10.0 * np.log10(theory.error_sinr(est, link.x) / theory.error_sinr(rounded, link.x)))
    return loss


def describe(option, value):
    if option == "spread_db":
        return f"noise spread {value:g} dB"
    return "subcarrier gains " + ", ".join(f"{gain:g}" for gain in value)


def rst_table(results, lead=()):
    """List table of run_point() results, with the named result fields in front."""
    titles = {"size": "size", "kind": "priors", "llr_scale": "LLR scale"}
    lines = [".. list-table::", "   :header-rows: 1", ""]
    heads = [titles[name] for name in lead] + ["channel", "SNR (dB)", "float64 SINR, mean over streams (dB)",
                                                "largest stream deviation (dB)", "bits with abs(LLR) > 2",
                                                "hard-decision agreement"]
    lines += [("   * - " if index == 0 else "     - ") + head for index, head in enumerate(heads)]
    for result in results:
        cells = [str(result[name]) for name in lead] + [
            result["channel"], str(result["snr_db"]), f"{np.mean(result['sinr_exact_db']):.2f}",
            f"{result['delta_db'][np.argmax(np.abs(result['delta_db']))]:+.3f}",
            f"{result['confident_bits']:,}", f"{100.0 * result['agreement']:.3f} %"]
        lines += [("   * - " if index == 0 else "     - ") + cell for index, cell in enumerate(cells)]
    return "\n".join(lines)


def prior_summary(results):
    """List table of passes with priors, one row per size, kind, scale and channel over the SNR points."""
    groups = {}
    for result in results:
        key = (result["size"], result["kind"], result["llr_scale"], result["channel"])
        groups.setdefault(key, []).append(result)
    heads = ["size", "priors", "LLR scale", "channel", "largest stream deviation (dB)",
             "lowest agreement", "fewest confident bits", "largest reported SINR error (dB)"]
    lines = [".. list-table::", "   :header-rows: 1", ""]
    lines += [("   * - " if index == 0 else "     - ") + head for index, head in enumerate(heads)]
    for (size, kind, scale, channel), points in groups.items():
        deviation = max(points, key=lambda r: np.max(np.abs(r["delta_db"])))
        worst = deviation["delta_db"][np.argmax(np.abs(deviation["delta_db"]))]
        lowest = min(points, key=lambda r: r["agreement"])
        reported = max(points, key=lambda r: r["reported_db"])
        cells = [size, kind, f"{scale / 16:g}", CHANNEL_NAMES[channel], f"{worst:+.3f} ({deviation['snr_db']} dB)",
                 f"{100.0 * lowest['agreement']:.3f} % ({lowest['snr_db']} dB)",
                 f"{min(r['confident_bits'] for r in points):,}",
                 f"{reported['reported_db']:.3f} ({reported['snr_db']} dB)"]
        lines += [("   * - " if index == 0 else "     - ") + cell for index, cell in enumerate(cells)]
    return "\n".join(lines)


def prior_points():
    """(size, kind, llr_scale, channel, snr_db) of the study's passes with priors."""
    points = [(size, kind, LLR_SCALE, channel, snr) for size in SIZES for kind in PRIOR_KINDS
              for channel in CHANNELS for snr in SNRS_DB]
    return points + [("8x8", "random", PRIOR_SCALE, channel, snr) for channel in CHANNELS for snr in SNRS_DB]


SECTIONS = ("plain", "stress", "fields", "residual", "loss", "priors", "vectors")
SPREADS_DB = (10.0, 20.0)


def main(sections=SECTIONS):
    if "plain" in sections:
        print(rst_table([run_point(channel, snr, size=size) for size in SIZES for channel in CHANNELS
                         for snr in SNRS_DB], lead=("size",)))
        print()
    if "stress" in sections:
        print(rst_table([run_point(channel, snr, **options) for channel, snr, options in STRESS]))
        print()
    if "fields" in sections:
        for channel in CHANNELS:
            for snr in SNRS_DB:
                errors = field_errors(channel, snr)
                print(f"{channel:8} {snr:3} dB  SINR {errors['sinr']:.1e}  bias {errors['bias']:.1e}"
                      f"  noise {errors['noise']:.1e}  coupling {errors['coupling_steps']:.1f} steps")
        print()
    if "residual" in sections:
        for channel in CHANNELS:
            for snr in SNRS_DB:
                res = inverse_residuals(channel, snr)
                print(f"{channel:8} {snr:3} dB  core {res['core']:.1e} ({res['core_over_cond'] * 2**16:.3f}"
                      f" x 2^-16 cond)  P {res['full']:.1e} ({res['full_over_cond'] * 2**16:.3f} x 2^-16"
                      f" cond, cond up to {res['cond']:.0f})")
        print()
    if "loss" in sections:
        for size in SIZES:
            for channel in CHANNELS:
                for snr in SNRS_DB:
                    loss = format_loss(channel, snr, size)
                    print(f"{size} {channel:8} {snr:3} dB  " + "  ".join(f"{k} {v:.4f}" for k, v in loss.items()))
        print()
    if "priors" in sections:
        results = [run_point(channel, snr, size=size, kind=kind, llr_scale=scale)
                   for size, kind, scale, channel, snr in prior_points()]
        print(prior_summary(results))
        print()
    if "vectors" in sections:
        worst = (0.0, "")
        for size in SIZES:
            for channel in CHANNELS:
                for snr in SNRS_DB:
                    for kind in VECTOR_PRIOR_KINDS:
                        error, _ = vector_sinr_point(channel, snr, size, kind)
                        label = f"{size} {CHANNEL_NAMES[channel]} {snr} dB {kind} priors"
                        print(f"{label:40} largest {np.abs(error).max():.3f} dB  range {error.min():+.3f} to "
                              f"{error.max():+.3f} dB")
                        worst = max(worst, (np.abs(error).max(), label))
        print(f"worst {worst[0]:.3f} dB ({worst[1]})")
        for spread_db in SPREADS_DB:
            for size in SIZES:
                for channel in CHANNELS:
                    for snr in (30, 35):
                        for kind in ("zero", "saturated"):
                            error, _ = vector_sinr_point(channel, snr, size, kind, spread_db=spread_db)
                            label = f"{size} {CHANNEL_NAMES[channel]} {snr} dB {kind} priors, spread {spread_db:g} dB"
                            print(f"{label:52} largest {np.abs(error).max():.3f} dB  range {error.min():+.3f} to "
                                  f"{error.max():+.3f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:] or SECTIONS))
