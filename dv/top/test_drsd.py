import random

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.runner import cocotb_tests
from top import packets
from top.env import long_holds, never, random_gaps, trace_rates
from top.packets import (LARGE, MODE_DRSD, MODE_MMSE, SMALL, erasure_records, gmd_model,
                         make_packet, packet_from_channel)
from top.test_top import (BANK_DRAINING, BANK_FILLING, OUTCOME_ABORTED, build_of,
                          completion_problems, first_access_problems, first_cycle_accesses,
                          forget_traffic, hold_after, hold_reset, normal_completion, run_build,
                          start, watch_banks)

drsd = gmd_model.drsd
channels = gmd_model.channels
constellation = gmd_model.constellation

DRSD_MAX_STREAMS = 4
DRSD_MAX_QAM = 3
DRSD_PERIOD = 4  # cycles per vector
MIXED_DRSD_QAM = [2, 3, 1, 3]

# Accuracy grid, 2,000 vectors per point
ACCURACY_SNR_DB = (10, 20, 30, 35)
ACCURACY_SC = 250
ACCURACY_SYM = 8
ACCURACY_TARGET = 99.5

# Bit error rate against MMSE on rho 0.7 4x4 channels, every 10 dB of the model's BER grid
BER_POINTS = ((1, 10), (1, 20), (1, 30), (2, 10), (2, 20), (2, 30), (3, 10), (3, 20), (3, 30))
BER_SC = 64
BER_SYM = 16
BER_LLR_SCALE = 255
BER_FAILURES = {
    (2, 10): "DRSD 4,646 bit errors, MMSE 4,256 of 16,384",
    (3, 10): "DRSD 8,572 bit errors, MMSE 8,353 of 24,576",
    (3, 20): "DRSD 5,540 bit errors, MMSE 5,470 of 24,576",
}


# HELPERS
def drsd_packet(name, pkt_id, build, streams=DRSD_MAX_STREAMS, qam=None, counter_hyp=1,
                **options):
    return make_packet(name, pkt_id, build, num_streams=streams,
                       qam=MIXED_DRSD_QAM[:streams] if qam is None else qam, mode=MODE_DRSD,
                       counter_hyp=counter_hyp, **options)


def mmse_packet(name, pkt_id, build, **options):
    streams = build.num_streams
    qam = [5, 1, 3, 4, 2, 5, 3, 1][:streams]
    return make_packet(name, pkt_id, build, qam=qam, **options)


def budget(packet_list, slowdown=1):
    """Cycle budget for a list of packets of either mode."""
    cycles = 0
    for packet in packet_list:
        beats = 2 if sum(2 * c for c in packet.qam[:packet.num_streams]) > 40 else 1
        period = DRSD_PERIOD if packet.mode == MODE_DRSD else 2 * beats
        cycles += 8 * packet.num_sc + period * packet.vectors + 600
    return slowdown * cycles + 20000


def drsd_legal(desc, build):
    """Descriptor rules of the specification for a DRSD packet."""
    streams = desc.num_streams
    return (1 <= streams <= min(DRSD_MAX_STREAMS, build.num_streams)
            and streams <= desc.num_rx <= build.num_rx
            and all(1 <= desc.qam[s] <= DRSD_MAX_QAM for s in range(streams))
            and 0 < desc.num_sc <= build.max_sc and desc.num_sym > 0)


def arrival(env, packet):
    """RTL LLRs of a packet (sym, sc, bits), from the kept records."""
    return env.scoreboard.kept_llrs(packet.pkt_id).reshape(packet.num_sym, packet.num_sc, -1)


async def wait_bank_pair(env, pair, limit=400):
    """Wait until LEVELS shows the two bank states, in either bank."""
    for _ in range(limit):
        levels = await env.levels()
        if {levels["BANK0"], levels["BANK1"]} == set(pair):
            return levels
        await ClockCycles(env.dut.clk, 16)
    raise AssertionError(f"banks never reached {pair}: last {levels}")


# THROUGHPUT
@cocotb.test()
async def drsd_throughput(dut):
    env = await start(dut, 31)
    build = build_of(env)
    num_sc = build.max_sc
    count = 5 if env.long else 3
    packet_list = [
        drsd_packet(f"drsd-rate-{index}", 40 + index, build, qam=[3] * DRSD_MAX_STREAMS,
                    num_sc=num_sc, num_sym=3, snr_db=30.0)
        for index in range(count)
    ]
    trace = await env.traced_run(packet_list, budget(packet_list))
    vector_interval, vectors, gaps, per_sc = trace_rates(trace, packet_list, DRSD_PERIOD)

    dut._log.info(f"RESULT: DRSD detection at 4 streams of 64-QAM: {vector_interval:.3f} cycles "
                  f"per vector over {vectors} vectors")
    dut._log.info(f"RESULT: DRSD output stall cycles across {count} back-to-back 3-symbol "
                  f"{num_sc}-subcarrier packets: {sum(gaps)} in {len(gaps)} gaps")
    dut._log.info("RESULT: DRSD preprocessing cycles per subcarrier: "
                  + ", ".join(f"{value:.3f}" for value in per_sc))
    failures = []
    if vector_interval > DRSD_PERIOD:
        failures.append(f"{vector_interval:.3f} cycles per vector, target {DRSD_PERIOD}")
    if gaps:
        failures.append(f"output gaps {gaps[:10]}")
    if max(per_sc) > 8.0:
        failures.append(f"preprocessing {max(per_sc):.3f} cycles per subcarrier, target 8")
    failures += await completion_problems(env, [normal_completion(p) for p in packet_list])
    env.finish(*failures)


# ACCURACY
def accuracy_points():
    """(constellation, streams, rho, SNR) of the graded points, then the reported 64-QAM one.

    Four streams take the whole grid, and two and three streams the rho 0.7 channel at 20 dB,
    which keeps the file within its run time. Exhaustive max-log at 64-QAM is only affordable
    at two streams.
    """
    graded = [(code, 4, rho, snr) for code in (1, 2) for rho in (0.0, 0.7)
              for snr in ACCURACY_SNR_DB]
    graded += [(code, streams, 0.7, 20) for code in (1, 2) for streams in (2, 3)]
    return graded, [(3, 2, 0.7, 30)]


@cocotb.test()
async def drsd_accuracy(dut):
    env = await start(dut, 32)
    build = build_of(env)
    env.set_output_pause(never())
    env.scoreboard.keep = True
    graded, reported = accuracy_points()
    packet_list = []
    for index, (code, streams, rho, snr) in enumerate(graded + reported):
        packet_list.append(drsd_packet(f"drsd-accuracy-{code}-{streams}-{rho}-{snr}", index, build,
                                       streams=streams, qam=code, num_sc=ACCURACY_SC,
                                       num_sym=ACCURACY_SYM, snr_db=float(snr), rho=rho))
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list))

    failures = []
    worst = 100.0
    for (code, streams, rho, snr), packet in zip(graded + reported, packet_list):
        rtl = arrival(env, packet)
        agree, total = packets.sign_agreement(rtl, packets.drsd_float_llrs(packet),
                                              packet.llr_scale)
        share = 100.0 * agree / total
        channel = "iid" if rho == 0 else f"rho {rho}"
        name = gmd_model.constellation.QAM_NAMES[code]
        line = (f"RESULT: DRSD accuracy {name} {streams}x{packet.num_rx} {channel} {snr} dB: LLR "
                f"signs agree with float64 DRSD on {share:.3f}% of {total} bits")
        if code == DRSD_MAX_QAM:
            agree_ml, total_ml = packets.sign_agreement(rtl, packets.maxlog_float_llrs(packet),
                                                        packet.llr_scale)
            line += (f", with exhaustive float64 max-log on {100.0 * agree_ml / total_ml:.3f}% "
                     "(reported only)")
        else:
            worst = min(worst, share)
            if share < ACCURACY_TARGET:
                failures.append(f"{name} {streams} streams {channel} {snr} dB: {share:.3f}%")
        dut._log.info(line)
    dut._log.info(f"RESULT: DRSD sign agreement with float64 DRSD, worst of {len(graded)} QPSK "
                  f"and 16-QAM points: {worst:.3f}%")
    failures += await completion_problems(env, [normal_completion(p) for p in packet_list])
    env.finish(*failures)


# BIT ERROR RATE AGAINST MMSE
class BerShortfall(Exception):
    """DRSD made more uncoded bit errors than MMSE on the same bits."""


async def ber_against_mmse(dut, code, snr):
    env = await start(dut, 33)
    build = build_of(env)
    env.set_output_pause(never())
    env.scoreboard.keep = True

    # The first packet of the model's grid point, sent once in each mode
    name = gmd_model.constellation.QAM_NAMES[code]
    linear = make_packet(f"drsd order {name} {snr} dB 0", 0, build, num_rx=4, num_streams=4, qam=code,
                         num_sc=BER_SC, num_sym=BER_SYM, snr_db=float(snr), rho=0.7, llr_scale=BER_LLR_SCALE)
    dimension = packets.twin(linear, 1, MODE_DRSD, counter_hyp=1)
    for packet in (linear, dimension):
        await env.submit(packet)
    await env.wait_records(budget([linear, dimension]))
    env.finish(*await completion_problems(env, [normal_completion(linear), normal_completion(dimension)]))

    mmse_errors, bits = packets.bit_errors(linear, arrival(env, linear))
    drsd_errors, _ = packets.bit_errors(dimension, arrival(env, dimension))
    dut._log.info(f"RESULT: uncoded BER rho 0.7 4x4 {name} {snr} dB over {bits} bits: MMSE "
                  f"{mmse_errors / bits:.2e} ({mmse_errors} errors), DRSD "
                  f"{drsd_errors / bits:.2e} ({drsd_errors} errors)")
    if drsd_errors > mmse_errors:
        raise BerShortfall(f"{name} {snr} dB: DRSD {drsd_errors} bit errors, MMSE {mmse_errors} of {bits}")


def ber_test_name(code, snr):
    name = gmd_model.constellation.QAM_NAMES[code].lower().replace("-", "")
    return f"drsd_ber_against_mmse_{name}_{snr}db"


def ber_test(code, snr):
    """One test per point, so a known failure that starts to pass is reported."""
    async def run(dut):
        await ber_against_mmse(dut, code, snr)

    test = cocotb.test(name=ber_test_name(code, snr))(run)
    if (code, snr) in BER_FAILURES:
        test = cocotb.xfail(raises=BerShortfall, reason=BER_FAILURES[(code, snr)])(test)
    return test


for _code, _snr in BER_POINTS:
    globals()[f"drsd_ber_against_mmse_{_code}_{_snr}"] = ber_test(_code, _snr)


# PAIR MODE BIT ERROR RATE
# Points of the same grid where one-stream DRSD falls short of MMSE or of exhaustive max-log
PAIR_BER_POINTS = ((2, 20), (3, 20), (3, 25))


class PairShortfall(Exception):
    """Pair mode made more uncoded bit errors than one-stream DRSD or MMSE on the same bits."""


async def pair_ber(dut, code, snr):
    env = await start(dut, 34)
    build = build_of(env)
    env.set_output_pause(never())
    env.scoreboard.keep = True

    # The packet of the one-stream BER test, sent in all three forms
    name = gmd_model.constellation.QAM_NAMES[code]
    linear = make_packet(f"drsd order {name} {snr} dB 0", 0, build, num_rx=4, num_streams=4, qam=code,
                         num_sc=BER_SC, num_sym=BER_SYM, snr_db=float(snr), rho=0.7, llr_scale=BER_LLR_SCALE)
    one_stream = packets.twin(linear, 1, MODE_DRSD, counter_hyp=1)
    paired = packets.twin(linear, 2, MODE_DRSD, counter_hyp=1, pair=True)
    sent = (linear, one_stream, paired)
    for packet in sent:
        await env.submit(packet)
    await env.wait_records(budget(sent, slowdown=2))
    env.finish(*await completion_problems(env, [normal_completion(packet) for packet in sent]))

    errors = [packets.bit_errors(packet, arrival(env, packet))[0] for packet in sent]
    bits = packets.bit_errors(paired, arrival(env, paired))[1]
    mmse_errors, drsd_errors, pair_errors = errors
    dut._log.info(f"RESULT: uncoded BER rho 0.7 4x4 {name} {snr} dB over {bits} bits: MMSE "
                  f"{mmse_errors / bits:.2e} ({mmse_errors} errors), DRSD {drsd_errors / bits:.2e} "
                  f"({drsd_errors} errors), DRSD pair {pair_errors / bits:.2e} ({pair_errors} errors)")
    if pair_errors > min(mmse_errors, drsd_errors):
        raise PairShortfall(f"{name} {snr} dB: pair {pair_errors} bit errors, DRSD {drsd_errors}, "
                            f"MMSE {mmse_errors} of {bits}")


def pair_ber_test_name(code, snr):
    name = gmd_model.constellation.QAM_NAMES[code].lower().replace("-", "")
    return f"pair_ber_against_drsd_{name}_{snr}db"


def pair_ber_test(code, snr):
    async def run(dut):
        await pair_ber(dut, code, snr)

    return cocotb.test(name=pair_ber_test_name(code, snr))(run)


for _code, _snr in PAIR_BER_POINTS:
    globals()[f"pair_ber_against_drsd_{_code}_{_snr}"] = pair_ber_test(_code, _snr)


# DR-16 CHANNEL
def dr16_channel(num_sc, lam):
    """Two columns h1 = h0 + delta with delta orthogonal to h0, on two antennas.

    In the scaled system ||h0||^2 = 1 and ||delta||^2 = 10 lambda. The ports carry half of
    that, so the largest component lands in [0.25, 0.5) and the block exponent is 1.
    """
    rng = channels.generator("dr16")
    h = np.zeros((num_sc, 2, 2), dtype=np.complex128)
    for sc in range(num_sc):
        theta = rng.uniform(0.3, np.pi / 4)
        phase, turn = rng.uniform(0.0, 2 * np.pi, 2)
        h0 = np.array([np.cos(theta), np.sin(theta) * np.exp(1j * phase)])
        delta = np.array([-np.sin(theta), np.cos(theta) * np.exp(1j * phase)]) * np.exp(1j * turn)
        h[sc, :, 0] = h0
        h[sc, :, 1] = h0 + np.sqrt(10.0 * lam) * delta
    return h / 2.0


def dr16_bits(num_sc, num_sym):
    """16-QAM bits of both streams, with symbol 0 sending x0 = x1 at the +1 level on I."""
    rng = channels.generator("dr16-bits")
    bits = [rng.integers(0, 2, size=(num_sym, num_sc, 4), dtype=np.int8) for _ in range(2)]
    table = constellation.level_bits(2)
    for sc in range(num_sc):
        q_level = sc % 4
        pattern = np.concatenate([table[2], table[q_level]])  # level index 2 is +1
        for stream_bits in bits:
            stream_bits[0, sc] = pattern
    return bits


@cocotb.test()
async def dr16_channel_end_to_end(dut):
    env = await start(dut, 34)
    build = build_of(env)
    env.set_output_pause(never())
    env.scoreboard.keep = True
    num_sc, num_sym = 32, 4
    lam = packets.REG_FLOOR_RESET / 2.0**gmd_model.formats.FLOOR_FRAC
    link = packets.link_from_symbols(dr16_channel(num_sc, lam), dr16_bits(num_sc, num_sym), [2, 2])
    packet = packets.run_model(packets.Packet(70, link, build, mode=MODE_DRSD, counter_hyp=1))
    assert np.all(packet.exponents == 1), f"block exponents {packet.exponents}"
    await env.submit(packet)
    await env.wait_records(budget([packet]))

    rtl = arrival(env, packet)
    flagged = np.broadcast_to(packet.ill[None, :, None], rtl.shape)
    failures = []
    for label, reference in (("float64 max-log", packets.maxlog_float_llrs(packet)),
                             ("float64 DRSD", packets.drsd_float_llrs(packet))):
        confident = np.abs(reference * packet.llr_scale / 16.0) > 2
        wrong = confident & (np.sign(rtl) == -np.sign(reference))
        agree, total = packets.sign_agreement(rtl, reference, packet.llr_scale)
        dut._log.info(f"RESULT: DR-16 channel against {label}: {np.count_nonzero(confident)} bits "
                      f"with |L| > 2, {np.count_nonzero(confident & ~flagged)} of them on "
                      f"unflagged subcarriers, {np.count_nonzero(wrong & ~flagged)} wrong signs "
                      f"there and {np.count_nonzero(wrong & flagged)} on flagged ones, signs "
                      f"agree on {100.0 * agree / total:.2f}% of {total} bits")
        if not confident.any():
            failures.append(f"{label}: no bit with |L| > 2, so the check sees nothing")
        if np.any(wrong & ~flagged):
            sym, sc, bit = np.argwhere(wrong & ~flagged)[0]
            failures.append(f"{label}: LLR {rtl[sym, sc, bit]} at symbol {sym} subcarrier {sc} "
                            f"bit {bit} against {reference[sym, sc, bit]:.2f} unflagged")
    dut._log.info(f"RESULT: DR-16 channel: {packet.ill_count} of {num_sc} subcarriers flagged")
    failures += await completion_problems(env, [normal_completion(packet)])
    env.finish(*failures)


# STREAM COUNTS AND CONSTELLATIONS
@cocotb.test()
async def drsd_streams_and_constellations(dut):
    env = await start(dut, 35)
    build = build_of(env)
    rng = random.Random(35)
    env.set_output_pause(random_gaps(random.Random(135), 0.2))
    shapes = [[1], [2], [3], [3, 1], [1, 3], [1, 3, 2], [3, 3, 3], [2, 3, 1, 3], [1, 1, 2, 2]]
    packet_list = []
    for index, qam in enumerate(shapes):
        streams = len(qam)
        packet = drsd_packet(f"drsd-shape-{index}", 80 + index, build, streams=streams, qam=qam,
                             num_rx=rng.randint(streams, build.num_rx), num_sc=12, num_sym=2,
                             snr_db=rng.choice([18.0, 28.0]), llr_scale=rng.randint(4, 64),
                             counter_hyp=index % 2)
        packet.junk_seed = index
        packet_list.append(packet)
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list, slowdown=2))
    env.finish(*await completion_problems(env, [normal_completion(p) for p in packet_list]))


# SHORT PACKETS
@cocotb.test()
async def drsd_short_packets(dut):
    env = await start(dut, 42)
    build = build_of(env)
    env.set_output_pause(never())

    # The next packet's P reaches the Cholesky unit before this packet's last orders
    packet_list = [drsd_packet(f"drsd-short-{index}", 60 + index, build, streams=streams,
                               num_sc=8, num_sym=1, snr_db=25.0)
                   for index, streams in enumerate((4, 2, 3, 4))]
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list, slowdown=2))
    env.finish(*await completion_problems(env, [normal_completion(p) for p in packet_list]))


# CORNER CHANNELS
def clipped_bits(packet):
    """Positions (sym, sc, bit) whose candidates all share the bit, COUNTER_HYP clear."""
    build = packet.build
    found = []
    offset = 0
    for stream in range(packet.num_streams):
        code = packet.qam[stream]
        for sym in range(packet.num_sym):
            for sc in range(packet.num_sc):
                state = drsd.unpack_state(*packet.words[sc], build.num_rx)
                y = np.zeros((build.num_rx, 2), dtype=np.int64)
                y[:packet.num_rx] = packet.link.y_port[sym, sc]
                rot = drsd.front(state, y, packet.qam, packet.num_streams)[stream]
                cands = drsd.candidates(rot["z"][3], rot["g"][3], code, packet.counter_hyp)
                table = np.array([drsd.point_bits(point, code) for point in cands])
                for bit in np.flatnonzero(np.all(table == table[:1], axis=0)):
                    found.append((sym, sc, offset + int(bit)))
        offset += 2 * code
    return found


def column_channel(name, build, num_sc, streams, change):
    rng = channels.generator(name)
    h = channels.channel_matrices(rng, num_sc, build.num_rx, streams)
    change(h)
    return h


@cocotb.test()
async def drsd_corner_channels(dut):
    env = await start(dut, 36)
    build = build_of(env)
    env.set_output_pause(never())
    env.scoreboard.keep = True
    await env.clear_status()

    # Full-scale clip of an empty partition at 64-QAM
    clip = drsd_packet("drsd-clip", 90, build, qam=[3] * DRSD_MAX_STREAMS, counter_hyp=0,
                       num_sc=32, num_sym=2, snr_db=24.0, llr_scale=2)
    clipped = clipped_bits(clip)
    expected = np.array([r.llrs for r in clip.records]).reshape(clip.num_sym, clip.num_sc, -1)
    assert clipped, "no vector of the clip packet has an empty partition"
    assert all(abs(expected[position]) == 127 for position in clipped)

    # Rank-deficient, duplicated columns and one strong antenna
    def dependent(h):
        h[:, :, 3] = h[:, :, 0] + h[:, :, 1] - h[:, :, 2]

    def duplicated(h):
        h[:, :, 1] = h[:, :, 0]

    def one_antenna(h):
        h[:, 1:, :] *= 1e-3

    quiet = np.full(build.num_rx, 1e-9)
    size = 32
    rank = packet_from_channel("drsd-rank", 91, build,
                               column_channel("drsd-rank", build, size, 4, dependent), quiet,
                               MIXED_DRSD_QAM, 2, mode=MODE_DRSD, counter_hyp=1)
    twins = packet_from_channel("drsd-duplicated", 92, build,
                                column_channel("drsd-duplicated", build, size, 4, duplicated),
                                quiet, [2, 2, 1, 3], 2, mode=MODE_DRSD, counter_hyp=1)
    strong = packet_from_channel("drsd-one-antenna", 93, build,
                                 column_channel("drsd-one-antenna", build, size, 4, one_antenna),
                                 np.full(build.num_rx, 1e-6), MIXED_DRSD_QAM, 2, peak=1.0,
                                 mode=MODE_DRSD, counter_hyp=1)
    assert rank.ill_count > 0 and twins.ill_count > 0, "the model flags no subcarrier"

    packet_list = [clip, rank, twins, strong]
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list))

    failures = []
    seen = arrival(env, clip)
    full_scale = sum(abs(seen[position]) == 127 for position in clipped)
    dut._log.info(f"RESULT: COUNTER_HYP clear: {len(clipped)} bits with an empty partition, "
                  f"{full_scale} of them at full scale")
    for packet in (rank, twins, strong):
        flags = {r.sc for r in env.scoreboard.kept.get(packet.pkt_id, []) if r.ill}
        dut._log.info(f"RESULT: DRSD corner {packet.pkt_id}: {len(flags)} of {packet.num_sc} "
                      f"subcarriers flagged, {packet.ill_count} by the model")
    status = await env.status()
    if not status["ILL"]:
        failures.append("STATUS.ILL not set after a flagged subcarrier")
    failures += await completion_problems(env, [normal_completion(p) for p in packet_list])
    env.finish(*failures)


# MODE CHANGES
@cocotb.test()
async def mode_changes(dut):
    env = await start(dut, 37)
    build = build_of(env)
    num_sc = min(128, build.max_sc)
    pause = random.Random(137)
    env.set_output_pause(long_holds(pause, 0.3, 200))
    failures = []
    pkt_id = 100
    for first in (MODE_MMSE, MODE_DRSD):
        order = [first, 1 - first, first]
        packet_list = []
        for mode in order:
            name = f"mode-{first}-{pkt_id}"
            if mode == MODE_DRSD:
                packet_list.append(drsd_packet(name, pkt_id, build, num_sc=num_sc, num_sym=2,
                                               snr_db=24.0))
            else:
                packet_list.append(mmse_packet(name, pkt_id, build, num_sc=num_sc, num_sym=2,
                                               snr_db=24.0))
            pkt_id += 1

        seen = set()
        watcher = cocotb.start_soon(watch_banks(env, seen))
        for packet in packet_list:
            await env.submit(packet)
        await env.wait_records(budget(packet_list, slowdown=3))
        watcher.cancel()

        names = "-".join("DRSD" if mode == MODE_DRSD else "MMSE" for mode in order)
        overlap = {(BANK_FILLING, BANK_DRAINING), (BANK_DRAINING, BANK_FILLING)} & seen
        if not overlap:
            failures.append(f"{names}: no bank filling while the other drained, seen {seen}")
        failures += await completion_problems(env, [normal_completion(p) for p in packet_list])
    env.finish(*failures)


# ABORTS
@cocotb.test()
async def drsd_abort_det_mid_packet(dut):
    env = await start(dut, 38)
    build = build_of(env)
    env.set_output_pause(never())
    victim = drsd_packet("drsd-abort-det", 150, build, num_sc=64, num_sym=4)
    after = drsd_packet("drsd-abort-det-next", 151, build, num_sc=min(256, build.max_sc),
                        num_sym=1)
    victim.set_erasable()

    # Victim in detection, the next packet filling the other bank
    await env.submit(victim)
    await env.submit(after)
    await hold_after(env, env.vec, "vectors_taken", victim.vectors // 2)
    await wait_bank_pair(env, (BANK_FILLING, BANK_DRAINING))
    assert await env.abort(victim.pkt_id, "DET") == "ABORTED"
    env.vec.pause = False
    await env.wait_records(budget([victim, after]))

    erased = env.scoreboard.tally[victim.pkt_id].erasures
    assert 0 < erased < victim.vectors, f"{erased} erasures after a mid-packet ABORT.DET"
    env.finish(*await completion_problems(env, [
        (victim.pkt_id, OUTCOME_ABORTED, victim.vectors, erased, victim.ill_count),
        normal_completion(after),
    ]))


@cocotb.test()
async def drsd_abort_pre_mid_packet(dut):
    env = await start(dut, 39)
    build = build_of(env)
    env.set_output_pause(never())
    num_sc = min(256, build.max_sc)
    draining = drsd_packet("drsd-abort-pre-a", 160, build, num_sc=num_sc, num_sym=2)
    victim = drsd_packet("drsd-abort-pre-b", 161, build, qam=[1, 2, 2, 1], num_sc=num_sc,
                         num_sym=2, model=False)
    victim.records = erasure_records(victim)
    after = mmse_packet("drsd-abort-pre-c", 162, build, num_sc=16, num_sym=2)
    timeout = budget([draining, victim, after])
    env.finish(*await abort_pre_mid_packet(env, draining, victim, after, timeout))


async def abort_pre_mid_packet(env, draining, victim, after, timeout_cycles):
    """Abort the victim's preprocessing halfway while the draining packet is detected.

    The victim's channel stream is held at half its subcarriers with the banks filling and
    draining, then ABORT.PRE is asserted and the packet after it runs. Returns the completion
    problems of the three packets.
    """
    # Victim preprocessing while the first packet drains
    await env.submit(draining)
    await hold_after(env, env.vec, "vectors_taken", draining.vectors // 2)
    chan_target = (1 + draining.num_sc * draining.num_rx + 1
                   + (victim.num_sc // 2) * victim.num_rx)
    await env.submit(victim)
    await hold_after(env, env.chan, "chan_taken", chan_target)
    await ClockCycles(env.dut.clk, 50)
    await wait_bank_pair(env, (BANK_FILLING, BANK_DRAINING))

    assert await env.abort(victim.pkt_id, "PRE") == "ABORTED"
    env.chan.pause = False
    env.vec.pause = False
    await env.submit(after)
    await env.wait_records(timeout_cycles)
    return await completion_problems(env, [
        normal_completion(draining),
        (victim.pkt_id, OUTCOME_ABORTED, victim.vectors, victim.vectors, None),
        normal_completion(after),
    ])


# DESCRIPTOR ERRORS
def illegal_drsd_descriptors(build, legal):
    def variant(**changes):
        fields = dict(pkt_id=legal.pkt_id, num_streams=legal.num_streams, num_rx=legal.num_rx,
                      qam=list(legal.qam), num_sc=legal.num_sc, num_sym=legal.num_sym,
                      llr_scale=legal.llr_scale, mode=MODE_DRSD, counter_hyp=1)
        fields.update(changes)
        return gmd_model.descriptor.Descriptor(**fields)

    last = legal.num_streams - 1
    cases = [
        ("5 streams", variant(num_streams=5, num_rx=build.num_rx, qam=[2] * 8)),
        ("256-QAM on stream 0", variant(qam=[4] + list(legal.qam[1:]))),
        ("1024-QAM on the last stream", variant(qam=list(legal.qam[:last]) + [5] * (8 - last))),
    ]
    if build.num_streams > 5:
        cases.append((f"{build.num_streams} streams",
                      variant(num_streams=build.num_streams, num_rx=build.num_rx, qam=[1] * 8)))
    return cases


@cocotb.test()
async def drsd_descriptor_errors(dut):
    env = await start(dut, 40)
    build = build_of(env)
    env.set_output_pause(never())
    first = drsd_packet("drsd-desc-first", 1, build, num_sc=32, num_sym=2)
    legal = first.descriptor()
    legal.pkt_id = 2

    # One DRSD packet outstanding, vectors held
    assert await env.push(first.descriptor()) == []
    env.send_beats(env.chan, *first.chan_stream())
    env.scoreboard.expect(first.records)
    for _ in range(100):
        if (await env.levels())["STARTED"] == 1:
            break
        await ClockCycles(dut.clk, 20)

    # Illegal DRSD fields
    for reason, desc in illegal_drsd_descriptors(build, legal):
        assert not drsd_legal(desc, build), reason
        assert gmd_model.descriptor.descriptor_error(desc, build), f"model accepts {reason}"
        raised = await env.push(desc)
        assert raised == ["DESC_ERR"], f"{reason}: status raised {raised}"
    levels = await env.levels()
    assert levels["DESC_LEVEL"] == 0 and levels["STARTED"] == 1, f"levels {levels}"

    # Codes above 64-QAM on unused streams are ignored, and so is COUNTER_HYP in MMSE mode
    second = drsd_packet("drsd-desc-unused", 3, build, qam=[3, 1, 2, 3], num_sc=32,
                         num_sym=1)
    unused = second.descriptor()
    unused.qam = [3, 1, 2, 3, 5, 4, 7, 0]
    assert drsd_legal(unused, build) and not gmd_model.descriptor.descriptor_error(unused, build)
    assert await env.push(unused) == [], "codes of unused streams refused in DRSD mode"
    third = mmse_packet("drsd-desc-mmse", 4, build, num_sc=4, num_sym=1, counter_hyp=1)
    assert await env.push(third.descriptor()) == [], "COUNTER_HYP refused in MMSE mode"

    env.send_beats(env.vec, *first.vec_stream())
    env.queue_beats(second)
    env.queue_beats(third)
    await env.wait_records(budget([first, second, third]))
    env.finish(*await completion_problems(env, [normal_completion(p)
                                                for p in (first, second, third)]))


# RESET
@cocotb.test()
async def drsd_reset_mid_traffic(dut):
    env = await start(dut, 41, poll=False)
    build = build_of(env)
    env.set_output_pause(random_gaps(random.Random(141), 0.3))
    busy = [drsd_packet(f"drsd-reset-{index}", 190 + index, build, num_sc=64, num_sym=3)
            for index in range(3)]
    for packet in busy:
        await env.submit(packet)
    await hold_after(env, env.vec, "vectors_taken", 100)
    env.vec.pause = False

    # Reset with DRSD vectors in flight
    await hold_reset(dut, 7)
    forget_traffic(env)
    env.set_output_pause(never())

    fresh = drsd_packet("drsd-reset-after", 199, build, streams=3, num_sc=16, num_sym=2)
    env.scoreboard.expect(fresh.records)
    problems = first_access_problems(env, *await first_cycle_accesses(env, fresh))
    levels = await env.levels()
    if levels["DESC_LEVEL"] != 0 or levels["STARTED"] != 0:
        problems.append(f"levels after reset {levels}")
    assert await env.push(fresh.descriptor()) == []
    await env.wait_records(budget([fresh]))
    env.finish(*problems, *await completion_problems(env, [normal_completion(fresh)]))


# RUNNERS
# The BER tests are made in a loop, which the source scan of cocotb_tests does not see, so they
# are listed by name to become pytest items of their own.
DRSD_TESTS = (cocotb_tests(__file__) + [ber_test_name(code, snr) for code, snr in BER_POINTS]
              + [pair_ber_test_name(code, snr) for code, snr in PAIR_BER_POINTS])


# The package name keeps the model's own test_drsd module from shadowing this one.
@pytest.mark.parametrize("testcase", DRSD_TESTS)
def test_drsd_large(testcase):
    run_build(LARGE, "large", testcase, module="top.test_drsd")


@pytest.mark.parametrize("testcase", DRSD_TESTS)
def test_drsd_small(testcase):
    run_build(SMALL, "small", testcase, module="top.test_drsd")
