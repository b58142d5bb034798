import numpy as np

from . import drsd, drsd_order, drsd_pair, packet
from . import drsd_study as study
from .descriptor import SMALL

# PAIRING RULE STUDY
RULE_SNRS_DB = {1: (10, 15, 20), 2: (15, 20, 25, 30), 3: (20, 25, 30, 35)}
RULE_STREAMS = (4, 3, 2)
RULE_MIN_ERRORS = 2000  # errors of the provisional rule per point
RULE_MAX_PACKETS = 24
RULE_MEASURABLE = 50  # a point with fewer errors for every rule is left out of the score
RULE_SIGNIFICANCE = 3.0  # paired z that a replacement must reach against the provisional rule
QAM_NAME = drsd_order.QAM_NAME


def rules_for(streams):
    """Rules that differ at this stream count. At 2 streams the grouping does not matter."""
    if streams == 2:
        return ("SW", "SW weak first")
    return drsd_pair.RULES


def rule_packet(streams, code, snr_db, index, rules):
    """Bit errors of float64 pair DRSD per rule and the wrong-bit masks, on one packet."""
    name = f"drsd pair rule {streams} {QAM_NAME[code]} {snr_db} dB {index}"
    link, desc = study.make_packet(name, streams, code, drsd_order.PACKET_SC, drsd_order.PACKET_SYM, snr_db,
                                   drsd_order.RHO)
    bits = np.concatenate([link.bits[s] for s in range(streams)], axis=-1)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
    wrong = {rule: [] for rule in rules}
    for sc in range(drsd_order.PACKET_SC):
        h_n, y_n, lam, lam_d = study.float_inputs(link, pre, sc)
        order = drsd.float_order(h_n, lam)
        for rule in rules:
            llrs = drsd_pair.float_detect_pair(h_n, y_n, lam_d, desc.qam, 1, order, rule=rule)
            wrong[rule].append((llrs < 0) != (bits[:, sc] == 1))
    return {rule: np.stack(masks, axis=1) for rule, masks in wrong.items()}, int(bits.size)


def rule_point(streams, code, snr_db, min_errors=RULE_MIN_ERRORS, max_packets=RULE_MAX_PACKETS):
    """Errors per rule, and per rule the bits it gets wrong where the provisional rule is right and the reverse."""
    rules = rules_for(streams)
    out = {"vectors": 0, "bits": 0, "errors": dict.fromkeys(rules, 0), "worse": dict.fromkeys(rules, 0),
           "better": dict.fromkeys(rules, 0)}
    for index in range(max_packets):
        masks, bits = rule_packet(streams, code, snr_db, index, rules)
        out["vectors"] += drsd_order.PACKET_SC * drsd_order.PACKET_SYM
        out["bits"] += bits
        base = masks[drsd_pair.PAIR_RULE]
        for rule in rules:
            out["errors"][rule] += int(masks[rule].sum())
            out["worse"][rule] += int(np.sum(masks[rule] & ~base))
            out["better"][rule] += int(np.sum(~masks[rule] & base))
        if out["errors"][drsd_pair.PAIR_RULE] >= min_errors:
            break

    # At 2 streams both groupings make the same pair, so each NB rule takes its SW twin's counts.
    for rule in drsd_pair.RULES:
        twin = rule.replace("NB", "SW")
        for key in ("errors", "worse", "better"):
            out[key].setdefault(rule, out[key][twin])
    return out


def paired_z(worse, better):
    """McNemar's statistic of the bits that only one of two detectors gets wrong, positive when worse."""
    total = worse + better
    return (worse - better) / np.sqrt(total) if total else 0.0


def rule_scores(points):
    """Per rule, the geometric mean over the measurable points of its errors over the provisional rule's."""
    logs = {}
    for result in points:
        errors = result["errors"]
        if max(errors.values()) < RULE_MEASURABLE:
            continue
        base = errors[drsd_pair.PAIR_RULE]
        for rule, value in errors.items():
            logs.setdefault(rule, []).append(np.log(max(value, 1) / max(base, 1)))
    return {rule: float(np.exp(np.mean(values))) for rule, values in logs.items()}


def choose_rule(points):
    """The rule with the lowest score, if it beats the provisional rule significantly on the pooled bits."""
    scores = rule_scores(points)
    best = min(scores, key=lambda rule: (scores[rule], rule != drsd_pair.PAIR_RULE))
    worse = sum(result["worse"].get(best, 0) for result in points)
    better = sum(result["better"].get(best, 0) for result in points)
    z = paired_z(worse, better)
    chosen = best if best != drsd_pair.PAIR_RULE and -z >= RULE_SIGNIFICANCE else drsd_pair.PAIR_RULE
    return chosen, scores, z


def rule_table_line(rule):
    """The rule in the form of the specification's table, names as V-BLAST positions."""
    parts = []
    for streams in (4, 3, 2):
        names = drsd_pair.NAMES[rule.split(" ")[0]][streams]
        naming = ", ".join(f"{name} = o_{position}" for name, position in names.items())
        position_name = {position: name for name, position in names.items()}
        rotations = []
        for rot, pair in enumerate(drsd_pair.rule_pairs(streams, rule)):
            hard = [position_name[k] for k in range(streams) if k not in pair]
            rotations.append(f"rotation {rot}: {position_name[pair[0]]}, {position_name[pair[1]]} / "
                             f"{', '.join(hard) if hard else 'none'}")
        parts.append(f"{streams} streams: {naming}; " + "; ".join(rotations))
    return " | ".join(parts)


# ACCURACY
def pair_descriptor(desc):
    desc.pair = 1
    return desc


def accuracy_point(channel, snr_db, streams, code, num_sc=40, num_sym=5, exhaustive_sc=0):
    """Bit-true pair DRSD against float64 pair DRSD and exhaustive float64 max-log on one packet."""
    name = f"drsd wordlength {channel} {snr_db} dB {streams} {code}"
    link, desc = study.make_packet(name, streams, code, num_sc, num_sym, snr_db, study.CHANNELS[channel])
    pair_descriptor(desc)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
    fixed, ill = packet.drsd_llrs(desc, pre.words, link.y_port, SMALL)
    count = {"bits": 0, "agree": 0, "exh_bits": 0, "exh_agree": 0, "float_exh_agree": 0, "ill": int(ill.sum()),
             "subcarriers": num_sc}
    for sc in range(num_sc):
        h_n, y_n, lam, lam_d = study.float_inputs(link, pre, sc)
        modelled = study.quantized(drsd_pair.float_detect_pair(h_n, y_n, lam_d, desc.qam, desc.counter_hyp,
                                                               drsd.float_order(h_n, lam)))
        count["bits"] += modelled.size
        count["agree"] += int(study.same_sign(fixed[:, sc], modelled).sum())
        if sc < exhaustive_sc:
            exact = study.quantized(drsd.maxlog_exhaustive(h_n, y_n, lam_d, desc.qam))
            count["exh_bits"] += exact.size
            count["exh_agree"] += int(study.same_sign(fixed[:, sc], exact).sum())
            count["float_exh_agree"] += int(study.same_sign(modelled, exact).sum())
    return count


ACCURACY_POINTS = [(channel, snr_db, streams, code) for code in study.CODES for channel in study.CHANNELS
                   for streams in study.STREAMS for snr_db in study.SNRS_DB]


def exhaustive_subcarriers(streams, code):
    """Subcarriers of a 64-QAM accuracy point that exhaustive max-log covers, as in the one-stream study."""
    if code != 3:
        return 0
    return 4 if streams == 4 else 40


# BER
BER_SCALE = drsd_order.BIT_TRUE_SCALE
MAXLOG_SYMBOLS = {1: drsd_order.PACKET_SYM, 2: drsd_order.PACKET_SYM, 3: 8}


def ber_packet(code, snr_db, index, maxlog=False):
    """Wrong-bit masks of MMSE, one-stream and pair DRSD (bit-true) on a packet of the DRSD BER grid.

    With maxlog the first packet also gets exhaustive float64 max-log on its first MAXLOG_SYMBOLS
    symbols, with MMSE and pair DRSD counted on the same vectors.
    """
    streams = drsd_order.STREAMS
    name = f"drsd order {QAM_NAME[code]} {snr_db} dB {index}"
    link, desc = study.make_packet(name, streams, code, drsd_order.PACKET_SC, drsd_order.PACKET_SYM, snr_db,
                                   drsd_order.RHO)
    desc.llr_scale = BER_SCALE
    bits = np.concatenate([link.bits[s] for s in range(streams)], axis=-1)
    masks = {"MMSE": study.mmse_wrong(link, desc, bits)}
    pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
    fixed, _ = packet.drsd_llrs(desc, pre.words, link.y_port, SMALL)
    masks["DRSD"] = (fixed < 0) != (bits == 1)
    pair = pair_descriptor(desc)
    pair_pre = packet.drsd_state(pair, pre.ingest, pre.gram, SMALL, packet.ILL_SHIFT_RESET)
    fixed, _ = packet.drsd_llrs(pair, pair_pre.words, link.y_port, SMALL)
    masks["pair"] = (fixed < 0) != (bits == 1)
    if maxlog:
        symbols = MAXLOG_SYMBOLS[code]
        wrong = np.zeros((symbols,) + bits.shape[1:], dtype=bool)
        for sc in range(drsd_order.PACKET_SC):
            h_n, y_n, lam, lam_d = study.float_inputs(link, pre, sc)
            llrs = drsd.maxlog_exhaustive(h_n, y_n[:symbols], lam, desc.qam)
            wrong[:, sc] = (llrs < 0) != (bits[:symbols, sc] == 1)
        masks["max-log"] = wrong
    return masks


def compare(masks, first, second):
    """Errors of both and the bits only one of them gets wrong."""
    a, b = masks[first], masks[second]
    return {"first": int(a.sum()), "second": int(b.sum()), "worse": int(np.sum(a & ~b)), "better": int(np.sum(~a & b))}


def ber_point(code, snr_db, max_packets=drsd_order.MAX_PACKETS, maxlog=False):
    """Error counts of a grid point, packets added until MMSE has MIN_ERRORS bit errors or the cap.

    Keys: errors per detector, the discordant bits of pair DRSD against one-stream DRSD and
    against MMSE, and with maxlog the counts of the max-log subset.
    """
    out = {"vectors": 0, "bits": 0, "errors": {"MMSE": 0, "DRSD": 0, "pair": 0},
           "against DRSD": {"worse": 0, "better": 0}, "against MMSE": {"worse": 0, "better": 0}}
    for index in range(max_packets):
        masks = ber_packet(code, snr_db, index, maxlog=maxlog and index == 0)
        if "max-log" in masks:
            symbols = MAXLOG_SYMBOLS[code]
            subset = {key: value[:symbols] for key, value in masks.items()}
            out["subset"] = {"vectors": symbols * drsd_order.PACKET_SC,
                             "errors": {key: int(value.sum()) for key, value in subset.items()},
                             "against MMSE": compare(subset, "pair", "MMSE"),
                             "max-log against MMSE": compare(subset, "max-log", "MMSE")}
        out["vectors"] += drsd_order.PACKET_SC * drsd_order.PACKET_SYM
        out["bits"] += int(masks["MMSE"].size)
        for key in ("MMSE", "DRSD", "pair"):
            out["errors"][key] += int(masks[key].sum())
        for other in ("DRSD", "MMSE"):
            result = compare(masks, "pair", other)
            out[f"against {other}"]["worse"] += result["worse"]
            out[f"against {other}"]["better"] += result["better"]
        if out["errors"]["MMSE"] >= drsd_order.MIN_ERRORS:
            break
    return out


def main():
    import sys
    sections = sys.argv[1:] or ["rules"]
    if "rules" in sections:
        points = []
        rows = []
        for streams in RULE_STREAMS:
            for code, snrs in RULE_SNRS_DB.items():
                for snr_db in snrs:
                    result = rule_point(streams, code, snr_db)
                    points.append(result)
                    print(streams, code, snr_db, result, flush=True)
                    rules = drsd_pair.RULES
                    rows.append([streams, QAM_NAME[code], snr_db, f"{result['vectors']:,}", f"{result['bits']:,}"]
                                + [f"{result['errors'][rule]:,}" for rule in rules]
                                + [f"{paired_z(result['worse'][rule], result['better'][rule]):+.1f}"
                                   for rule in rules[1:]])
        chosen, scores, z = choose_rule(points)
        print(study.table(["streams", "QAM", "SNR (dB)", "vectors", "bits"] + list(drsd_pair.RULES)
                          + [f"z, {rule}" for rule in drsd_pair.RULES[1:]], rows))
        print("scores", scores, "chosen", chosen, "z of the best against the provisional rule", f"{z:+.2f}")
        print(rule_table_line(chosen))
    if "accuracy" in sections:
        rows = []
        for channel, snr_db, streams, code in ACCURACY_POINTS:
            result = accuracy_point(channel, snr_db, streams, code,
                                    exhaustive_sc=exhaustive_subcarriers(streams, code))
            print(channel, snr_db, streams, code, result, flush=True)
            rows.append([channel, QAM_NAME[code], streams, snr_db, study.percent(result["agree"], result["bits"]),
                         study.percent(result["exh_agree"], result["exh_bits"]),
                         study.percent(result["float_exh_agree"], result["exh_bits"]), f"{result['bits']:,}",
                         f"{result['ill']} of {result['subcarriers']}"])
        print(study.table(["channel", "QAM", "streams", "SNR (dB)", "vs float64 pair DRSD", "bit-true vs max-log",
                           "float64 pair DRSD vs max-log", "bits", "flagged"], rows))
    if "ber" in sections:
        rows = []
        for code in drsd_order.GRID_CODES:
            for snr_db in drsd_order.GRID_SNRS_DB:
                result = ber_point(code, snr_db, maxlog=True)
                print(code, snr_db, result, flush=True)
                errors, subset = result["errors"], result["subset"]
                rows.append([QAM_NAME[code], snr_db, f"{result['vectors']:,}", f"{result['bits']:,}"]
                            + [f"{errors[key]:,}" for key in ("MMSE", "DRSD", "pair")]
                            + [f"{paired_z(**result['against DRSD']):+.1f}",
                               f"{paired_z(**result['against MMSE']):+.1f}",
                               f"{subset['vectors']:,}"]
                            + [f"{subset['errors'][key]:,}" for key in ("MMSE", "pair", "max-log")])
        print(study.table(["QAM", "SNR (dB)", "vectors", "bits", "MMSE", "DRSD", "pair DRSD", "z against DRSD",
                           "z against MMSE", "max-log vectors", "MMSE there", "pair DRSD there", "max-log"], rows))
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
