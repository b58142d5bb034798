import sys

import numpy as np

from gmd_model import blockfloat as bf
from gmd_model import channels, demapper, gram, ingest, inverter, packet, theory
from gmd_model.descriptor import LARGE, Descriptor
from gmd_model.formats import ufloat_value

SNRS_DB = (10, 15, 20, 25, 30, 35)
CHANNELS = {"iid": 0.0, "rho 0.7": 0.7}
QAM = (1, 2, 3, 4, 5, 1, 3, 5)  # QPSK to 1024-QAM in one packet
NUM_SC = 250
NUM_SYM = 8  # 2,000 vectors per point
LLR_SCALE = 16  # 1.0, so the record LLR is the natural max-log LLR
SINR_TOLERANCE_DB = 0.3
LLR_THRESHOLD = 2.0
AGREEMENT_TARGET = 0.999

# Outside the targets' channels: per-antenna noise spread, and subcarriers at 1, 0.2 and 0.01
# of the packet's peak, which exercise whitening and the block exponent.
STRESS = [("iid", 35, {"spread_db": 10.0}), ("rho 0.7", 35, {"spread_db": 10.0}),
          ("iid", 35, {"sc_gain": (1.0, 0.2, 0.01)}), ("rho 0.7", 35, {"sc_gain": (1.0, 0.2, 0.01)})]


def run_point(channel, snr_db, num_sc=NUM_SC, num_sym=NUM_SYM, **link_options):
    """Bit-true model against float64 MMSE on one set of 8x8 vectors."""
    name = " ".join([f"wordlength {channel} {snr_db} dB"] + [f"{k} {v}" for k, v in link_options.items()])
    link = channels.make_link(name, 8, 8, QAM, num_sc, num_sym, snr_db, rho=CHANNELS[channel],
                              **link_options)
    desc = Descriptor(pkt_id=1, num_streams=8, num_rx=8, qam=QAM, num_sc=num_sc, num_sym=num_sym,
                      llr_scale=LLR_SCALE)

    # bit-true estimates and LLRs
    pre = packet.preprocess(desc, link.noise_port, link.h_port, LARGE)
    est, sinr_field, ill = packet.estimates(pre.words, link.y_port, LARGE)
    fixed = (est[..., 0] + 1j * est[..., 1]) / 2.0**14
    fixed_llrs = np.concatenate(
        [demapper.demap_stream(est[..., s, :], sinr_field[None, :, s, 0], sinr_field[None, :, s, 1],
                               QAM[s], LLR_SCALE) for s in range(8)], axis=-1)

    # float64 on the same port values
    exact, exact_sinr = theory.unbiased_estimates(link.h_quantized(), link.y_quantized(),
                                                  link.noise_quantized())
    exact_llrs = theory.scale_llrs(theory.maxlog_record(exact, exact_sinr, QAM), LLR_SCALE)

    sinr_fixed = theory.error_sinr(fixed, link.x)
    sinr_exact = theory.error_sinr(exact, link.x)
    delta_db = 10.0 * np.log10(sinr_fixed / sinr_exact)
    confident = np.abs(exact_llrs) > LLR_THRESHOLD
    agree = np.sign(fixed_llrs) == np.sign(exact_llrs)
    return {
        "channel": ", ".join([channel] + [describe(k, v) for k, v in link_options.items()]),
        "snr_db": snr_db,
        "sinr_exact_db": 10.0 * np.log10(sinr_exact),
        "delta_db": delta_db,
        "confident_bits": int(confident.sum()),
        "disagreements": int((confident & ~agree).sum()),
        "agreement": float(agree[confident].mean()) if confident.any() else 1.0,
        "ill": int(ill.sum()),
    }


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
    """Largest relative errors of the stored SINR and bias fields against float64 MMSE."""
    link = channels.make_link(f"wordlength {channel} {snr_db} dB", 8, 8, QAM, num_sc, 1, snr_db,
                              rho=CHANNELS[channel])
    desc = Descriptor(pkt_id=1, num_streams=8, num_rx=8, qam=QAM, num_sc=num_sc, num_sym=1)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, LARGE)
    _, _, bias, sinr, _ = packet.unpack_states(pre.words, LARGE)
    exact = theory.mmse(link.h_quantized(), link.noise_quantized())
    sinr_error = np.abs(ufloat_value(sinr[..., 0], sinr[..., 1]) / exact["sinr"] - 1)
    bias_error = np.abs(ufloat_value(bias[..., 0], bias[..., 1]) * exact["mu"] - 1)
    return sinr_error.max(), bias_error.max()


def describe(option, value):
    if option == "spread_db":
        return f"noise spread {value:g} dB"
    return "subcarrier gains " + ", ".join(f"{gain:g}" for gain in value)


def rst_table(results):
    lines = [".. list-table::", "   :header-rows: 1", "",
             "   * - channel", "     - SNR (dB)", "     - float64 SINR, mean over streams (dB)",
             "     - largest stream deviation (dB)", "     - bits with abs(LLR) > 2",
             "     - hard-decision agreement"]
    for result in results:
        lines += [f"   * - {result['channel']}", f"     - {result['snr_db']}",
                  f"     - {np.mean(result['sinr_exact_db']):.2f}",
                  f"     - {result['delta_db'][np.argmax(np.abs(result['delta_db']))]:+.3f}",
                  f"     - {result['confident_bits']:,}",
                  f"     - {100.0 * result['agreement']:.3f} %"]
    return "\n".join(lines)


def main():
    results = [run_point(channel, snr) for channel in CHANNELS for snr in SNRS_DB]
    print(rst_table(results))
    print()
    print(rst_table([run_point(channel, snr, **options) for channel, snr, options in STRESS]))
    print()
    for channel in CHANNELS:
        for snr in SNRS_DB:
            sinr_error, bias_error = field_errors(channel, snr)
            print(f"{channel:8} {snr:3} dB  SINR field {sinr_error:.1e}  bias field {bias_error:.1e}")
    print()
    for channel in CHANNELS:
        for snr in SNRS_DB:
            res = inverse_residuals(channel, snr)
            print(f"{channel:8} {snr:3} dB  core {res['core']:.1e} ({res['core_over_cond'] * 2**16:.3f}"
                  f" x 2^-16 cond)  P {res['full']:.1e} ({res['full_over_cond'] * 2**16:.3f} x 2^-16"
                  f" cond, cond up to {res['cond']:.0f})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
