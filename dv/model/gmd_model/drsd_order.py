from itertools import permutations

import numpy as np

from . import drsd, packet
from . import drsd_study as study
from .blockfloat import hermitian
from .descriptor import SMALL

# ORDER RULES
RULES = ("full", "reduced", "sequential")
RULE_NAMES = {"full": "V-BLAST order of the full channel",
              "reduced": "order of the reduced problem, one step",
              "sequential": "order of the reduced problem, sequential"}

# BER GRID
RHO = 0.7
STREAMS = 4
GRID_CODES = (1, 2, 3)
GRID_SNRS_DB = (10, 15, 20, 25, 30, 35)
PACKET_SC = 64
PACKET_SYM = 16
MIN_ERRORS = 200
MAX_PACKETS = 64  # 65,536 vectors
BIT_TRUE_SCALE = 255
QAM_NAME = {1: "QPSK", 2: "16-QAM", 3: "64-QAM"}


def determinant(q, rows):
    """Real part of det of the principal submatrix q[rows][:, rows], q as (re, im) pairs."""
    total = 0
    for perm in permutations(range(len(rows))):
        sign = 1
        for a in range(len(perm)):
            for b in range(a + 1, len(perm)):
                if perm[a] > perm[b]:
                    sign = -sign
        re, im = 1, 0
        for a, b in enumerate(perm):
            entry_re, entry_im = q[rows[a]][rows[b]]
            re, im = re * entry_re - im * entry_im, re * entry_im + im * entry_re
        total += sign * re
    return total


def hard_order(q, rot, num_streams, rule):
    """Hard streams of the rotation of soft stream rot, the first one detected first.

    The key of stream i with the streams S known is det Q_{S+i}, which is det Q_S times the MMSE
    error of stream i given S, so no division is needed. Ties go to the lower index.
    """
    hard = [k for k in range(num_streams) if k != rot]
    if rule == "full":
        return sorted(hard, key=lambda k: (q[k][k][0], k))
    if rule == "reduced":
        return sorted(hard, key=lambda k: (determinant(q, [rot, k]), k))
    known = [rot]
    out = []
    while hard:
        best = min(hard, key=lambda k: (determinant(q, known + [k]), k))
        out.append(best)
        known.append(best)
        hard.remove(best)
    return out


def rotation_orders(q, num_streams, rule):
    return [hard_order(q, rot, num_streams, rule) + [rot] for rot in range(num_streams)]


def float_inverse(h_n, lam):
    streams = h_n.shape[1]
    q = np.linalg.inv(np.conj(h_n.T) @ h_n + lam * np.eye(streams))
    return [[(float(q[a, b].real), float(q[a, b].imag)) for b in range(streams)] for a in range(streams)]


def integer_inverse(pre, sc):
    """A-block inverse of the inverter as Python ints, one exponent for the whole block."""
    mant = hermitian(pre.inverter["trace"]["a_inv"][0][sc])
    return [[(int(mant[a, b, 0]), int(mant[a, b, 1])) for b in range(drsd.LAYERS)] for a in range(drsd.LAYERS)]


# BIT-TRUE STATE
def state_words(desc, pre, build, rule, ill_shift=packet.ILL_SHIFT_RESET):
    """DRSD state words with the hard layers of every rotation in the given order rule."""
    num_streams = desc.num_streams
    words = []
    for sc in range(len(pre.words)):
        orders = rotation_orders(integer_inverse(pre, sc), num_streams, rule)
        p = pre.gram[sc, :drsd.LAYERS, :drsd.LAYERS]
        lam = int(pre.ingest["lambda"][sc])
        lambda_d = drsd.floor([drsd.entry(p, k, k)[0] for k in range(drsd.LAYERS)], lam, num_streams)
        ill = int(lambda_d > lam << ill_shift) | int(pre.inverter["ill"][sc])
        rots = []
        for rot in range(drsd.ROTATIONS):
            if rot >= num_streams:
                rots.append(drsd.empty_rotation())
                continue
            perm = drsd.layer_perm(orders[rot], num_streams, rot)
            factor = drsd.factor_rotation(p, perm, num_streams, lambda_d, lambda_d - lam)
            ill |= factor.pop("flagged")
            rots.append(factor)
        hw_mant, hw_exp = drsd.hw_rows(pre.ingest["h_fold"][sc], build.num_rx, num_streams)
        words.append(drsd.pack_state(hw_mant, hw_exp, rots, int(pre.ingest["e"][sc]), lambda_d,
                                     drsd.lambda_reciprocal(lambda_d), ill, build.num_rx))
    return words


# ERROR COUNTS
def mmse_errors(link, desc, bits):
    return int(study.mmse_wrong(link, desc, bits).sum())


def mmse_bit_errors(link, desc, bits):
    """Bit errors (sym, sc) of the bit-true MMSE path slicing its unbiased estimates."""
    return np.sum(study.mmse_wrong(link, desc, bits), axis=-1)


def wrong(llrs, bits):
    """A bit counts as 1 when its LLR is negative, so a zero LLR decides for 0."""
    return int(np.sum((np.asarray(llrs) < 0) != (bits == 1)))


def packet_errors(code, snr_db, index, float_rules=RULES, bit_true_rules=RULES):
    name = f"drsd order {QAM_NAME[code]} {snr_db} dB {index}"
    link, desc = study.make_packet(name, STREAMS, code, PACKET_SC, PACKET_SYM, snr_db, RHO)
    desc.llr_scale = BIT_TRUE_SCALE
    bits = np.concatenate([link.bits[s] for s in range(STREAMS)], axis=-1)
    out = {"vectors": PACKET_SC * PACKET_SYM, "bits": int(bits.size), "MMSE bit-true": mmse_errors(link, desc, bits)}

    pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
    for rule in bit_true_rules:
        words = pre.words if rule == "full" else state_words(desc, pre, SMALL, rule)
        fixed, _ = packet.drsd_llrs(desc, words, link.y_port, SMALL)
        out[f"DRSD bit-true, {rule}"] = wrong(fixed, bits)

    for rule in float_rules:
        out[f"DRSD float64, {rule}"] = 0
    for sc in range(PACKET_SC):
        h_n, y_n, lam, lam_d = study.float_inputs(link, pre, sc)
        q = float_inverse(h_n, lam)
        for rule in float_rules:
            llrs = drsd.float_detect(h_n, y_n, lam_d, desc.qam, 1, drsd.float_order(h_n, lam),
                                     rotation_orders=rotation_orders(q, STREAMS, rule))
            out[f"DRSD float64, {rule}"] += wrong(llrs, bits[:, sc])
    return out


def grid_point(code, snr_db, max_packets=MAX_PACKETS, **rules):
    """Error counts of one grid point, packets added until MMSE has MIN_ERRORS bit errors or the cap."""
    total = {}
    for index in range(max_packets):
        for key, value in packet_errors(code, snr_db, index, **rules).items():
            total[key] = total.get(key, 0) + value
        if total["MMSE bit-true"] >= MIN_ERRORS:
            break
    return total


# MAX-LOG BOUND
def bound_errors(code, snr_db, num_sc=PACKET_SC, num_sym=PACKET_SYM):
    """MMSE, exhaustive max-log and float64 DRSD errors on the first packet of a grid point.

    The sign of an exhaustive max-log LLR is the bit of the ML vector, so no hard-detector order can
    make DRSD's decisions better than these on the same vectors.
    """
    name = f"drsd order {QAM_NAME[code]} {snr_db} dB 0"
    link, desc = study.make_packet(name, STREAMS, code, PACKET_SC, PACKET_SYM, snr_db, RHO)
    bits = np.concatenate([link.bits[s] for s in range(STREAMS)], axis=-1)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
    out = {"vectors": num_sc * num_sym, "MMSE bit-true": 0, "max-log": 0, "DRSD float64, full": 0}
    est_errors = mmse_bit_errors(link, desc, bits)
    out["MMSE bit-true"] = int(est_errors[:num_sym, :num_sc].sum())
    for sc in range(num_sc):
        h_n, y_n, lam, lam_d = study.float_inputs(link, pre, sc)
        target = bits[:num_sym, sc]
        out["max-log"] += wrong(drsd.maxlog_exhaustive(h_n, y_n[:num_sym], lam, desc.qam), target)
        out["DRSD float64, full"] += wrong(drsd.float_detect(h_n, y_n[:num_sym], lam_d, desc.qam, 1,
                                                             drsd.float_order(h_n, lam)), target)
    return out


# SIC OVER EVERY ORDER
def sic_metrics(z, r, x3, low, qam, perm, lam_d):
    """Metric (n, C) of the float64 SIC lanes with the soft layer fixed to x3 (n, C)."""
    from .constellation import k_mod
    codes = [qam[perm[i]] if i >= low else 0 for i in range(drsd.LAYERS)]
    scale = [k_mod(code) if code else 0.0 for code in codes]
    x = np.zeros(x3.shape + (drsd.LAYERS,), dtype=np.complex128)
    x[:, :, 3] = x3
    return drsd.float_sic(z, r, x, {}, 2, low, codes, scale, lam_d)


def every_order_llrs(h_n, y_n, lam_d, qam, lam, every=True):
    """Float64 DRSD LLRs with the SIC run in every order of the hard layers, the smallest metric kept.

    The candidate set is the one of the shipped order, so only the hard detector changes. With
    every=False only the shipped order runs, which is float_detect().
    """
    from .constellation import k_mod
    num_streams = np.shape(h_n)[1]
    p, b = drsd.float_system(h_n, y_n, lam_d)
    count = b.shape[0]
    qam = [int(code) for code in qam]
    low = drsd.LAYERS - num_streams
    single = drsd.float_order(h_n, lam)
    llrs = []
    for rot in range(num_streams):
        best = cands = valid = None
        hard = [k for k in single if k != rot]
        for index, hard_order in enumerate(permutations(hard) if every else [hard]):
            perm = drsd.layer_perm(list(hard_order) + [rot], num_streams, rot)
            r = drsd.float_factor(p, perm, num_streams, lam_d)[0]
            z = drsd.float_forward(b, r, perm)
            if index == 0:
                z3 = np.stack([z[:, 3].real, z[:, 3].imag], axis=-1)
                gain = np.full(count, r[3, 3].real * k_mod(qam[rot]))
                cands, valid = drsd.candidate_sets(z3, gain, qam[rot], 1)
            x3 = k_mod(qam[rot]) * (cands[..., 0] + 1j * cands[..., 1])
            metric = sic_metrics(z, r, x3, low, qam, perm, lam_d)
            best = metric if best is None else np.minimum(best, metric)
        llrs.append(drsd.float_llrs(best, drsd.level_bits(np.asarray(cands, dtype=np.int64), qam[rot]), valid, lam_d))
    return np.concatenate(llrs, axis=-1)


def every_order_errors(code, snr_db, packets=1):
    """MMSE, float64 DRSD and float64 DRSD with the SIC in every order, on the grid point's packets."""
    out = {"vectors": 0, "MMSE bit-true": 0, "DRSD float64, full": 0, "DRSD float64, every order": 0}
    for index in range(packets):
        name = f"drsd order {QAM_NAME[code]} {snr_db} dB {index}"
        link, desc = study.make_packet(name, STREAMS, code, PACKET_SC, PACKET_SYM, snr_db, RHO)
        bits = np.concatenate([link.bits[s] for s in range(STREAMS)], axis=-1)
        pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
        out["vectors"] += PACKET_SC * PACKET_SYM
        out["MMSE bit-true"] += mmse_errors(link, desc, bits)
        for sc in range(PACKET_SC):
            h_n, y_n, lam, lam_d = study.float_inputs(link, pre, sc)
            out["DRSD float64, full"] += wrong(drsd.float_detect(h_n, y_n, lam_d, desc.qam, 1,
                                                                 drsd.float_order(h_n, lam)), bits[:, sc])
            out["DRSD float64, every order"] += wrong(every_order_llrs(h_n, y_n, lam_d, desc.qam, lam), bits[:, sc])
    return out


# REPORT
EVERY_ORDER_POINTS = ((2, 10), (2, 15), (2, 20), (3, 10), (3, 15), (3, 20), (3, 25))
BOUND_POINTS = ((1, 10, PACKET_SYM), (2, 10, PACKET_SYM), (2, 15, PACKET_SYM), (3, 10, 8), (3, 15, 8), (3, 20, 8))


def main():
    import sys
    sections = sys.argv[1:] or ["grid", "bound"]
    if "grid" in sections:
        lead = ["MMSE bit-true", "DRSD bit-true, full", "DRSD float64, full"]
        others = [f"DRSD {kind}, {rule}" for kind in ("bit-true", "float64") for rule in RULES[1:]]
        rows = []
        for code in GRID_CODES:
            for snr_db in GRID_SNRS_DB:
                result = grid_point(code, snr_db)
                print(code, snr_db, result, flush=True)
                passed = "yes" if result["DRSD bit-true, full"] <= result["MMSE bit-true"] else "no"
                rows.append([QAM_NAME[code], snr_db, f"{result['vectors']:,}", f"{result['bits']:,}"]
                            + [f"{result[key]:,}" for key in lead] + [passed]
                            + [f"{result[key]:,}" for key in others])
        header = ["QAM", "SNR (dB)", "vectors", "bits", "MMSE bit-true", "DRSD bit-true", "DRSD float64",
                  "DRSD <= MMSE", "bit-true, reduced order", "bit-true, sequential order", "float64, reduced order",
                  "float64, sequential order"]
        print(study.table(header, rows))
    if "every" in sections:
        rows = []
        for code, snr_db in EVERY_ORDER_POINTS:
            result = every_order_errors(code, snr_db)
            print(code, snr_db, result, flush=True)
            rows.append([QAM_NAME[code], snr_db, f"{result['vectors']:,}"]
                        + [f"{result[key]:,}" for key in ("MMSE bit-true", "DRSD float64, full",
                                                          "DRSD float64, every order")])
        print(study.table(["QAM", "SNR (dB)", "vectors", "MMSE bit-true", "DRSD float64",
                           "DRSD float64, SIC in every order"], rows))
    if "bound" in sections:
        rows = []
        for code, snr_db, num_sym in BOUND_POINTS:
            result = bound_errors(code, snr_db, num_sym=num_sym)
            print(code, snr_db, result, flush=True)
            rows.append([QAM_NAME[code], snr_db, f"{result['vectors']:,}"]
                        + [f"{result[key]:,}" for key in ("MMSE bit-true", "max-log", "DRSD float64, full")])
        print(study.table(["QAM", "SNR (dB)", "vectors", "MMSE bit-true", "max-log", "DRSD float64"], rows))
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
