import random
from collections import Counter

import cocotb
import numpy as np
import pytest

from common.runner import cocotb_tests
from top import packets, regs
from top.env import long_holds, random_gaps
from top.packets import LARGE, SMALL, Packet, gmd_model, make_repass, with_priors
from top.test_drsd import budget
from top.test_prior import chain_problems, start_chains, wait_for_slot
from top.test_top import build_of, run_build

channels = gmd_model.channels
formats = gmd_model.formats
model_packet = gmd_model.packet
priors = gmd_model.priors
theory = gmd_model.theory

ZERO_TOLERANCE = 1  # largest |LLR| of a stream without gain, where float64 gives 0
CONFIDENT = 2.0  # float |LLR| above which signs are compared
MAX_EXAMPLES = 4

# REPORTED CASE, AS PORT WORDS
REPORTED_NOISE = 0x028F5C28  # 0.01 in U0.32
REPORTED_ROWS = (0x00004000, 0x20000000, 0x0000E000, 0xF0001000)
REPORTED_ROWS_LARGE = REPORTED_ROWS + (0x10001000, 0x00002000, 0xE000E000, 0x00000800)
REPORTED_VECTORS = (0x00000800, 0x00001000)
REPORTED_DESC = {4: (0x10420001, 0x00000012, 0x00010002),
                 8: (0x10820001, 0x00000012, 0x00010002)}

# SWEEP
SWEEP_FLOORS = (0x1, 0x400, 0x12345, 0x3000000)
SWEEP_SNR_DB = (5, 12, 19, 26, 33, 40)  # one subcarrier each
SWEEP_SHAPES = {8: ((8, 8), (8, 3), (4, 4), (6, 2)),
                4: ((4, 4), (4, 3), (2, 2), (3, 2))}  # (antennas, streams) by build size
ZERO_STREAM_QAM = (2, 3, 4, 5, 1)  # constellation of the zero column, in turn
SWEEP_SYM = 2
SPREAD_DB = 3.0
KINDS = ("zero column", "zero column and two equal columns", "all zero")
QAM_NAMES = {1: "QPSK", 2: "16-QAM", 3: "64-QAM", 4: "256-QAM", 5: "1024-QAM"}


# REPORTED CASE
def reported_packet(pkt_id, build, rows, zero_rows=False):
    """Two subcarriers of one symbol, stream 0 on the given rows and stream 1 zero."""
    num_rx = len(rows)
    h_port = np.zeros((2, num_rx, 2, 2), dtype=np.int64)
    if not zero_rows:
        for antenna, word in enumerate(rows):
            h_port[:, antenna, 0] = formats.unpack_complex(word, formats.IQ_W)
    y_port = np.zeros((1, 2, num_rx, 2), dtype=np.int64)
    for sc, word in enumerate(REPORTED_VECTORS):
        y_port[0, sc, :] = formats.unpack_complex(word, formats.IQ_W)
    noise_port = np.full(num_rx, REPORTED_NOISE, dtype=np.int64)

    # The sent bits are unknown, and no check here reads them
    link = channels.Link(
        qam=np.array([2, 2]), h=(h_port[..., 0] + 1j * h_port[..., 1]) / 2.0**formats.IQ_FRAC,
        noise_var=noise_port / 2.0**formats.NOISE_FRAC, x=np.zeros((1, 2, 2), dtype=complex),
        bits=[np.zeros((1, 2, 4), dtype=np.int8)] * 2,
        y=(y_port[..., 0] + 1j * y_port[..., 1]) / 2.0**formats.IQ_FRAC, scale=1.0,
        h_port=h_port, y_port=y_port, noise_port=noise_port)
    return packets.run_model(Packet(pkt_id, link, build))


def reported_beats(rows, zero_rows=False):
    """Channel and vector beats as the report lists them."""
    lanes = range(len(rows))
    noise = sum(REPORTED_NOISE << (formats.NOISE_W * lane) for lane in lanes)
    chan = [noise] + [0 if zero_rows else word for _ in REPORTED_VECTORS for word in rows]
    vec = [sum(word << (formats.CPLX_W * lane) for lane in lanes) for word in REPORTED_VECTORS]
    return chan, vec


# SWEEP CASES
def zero_gain_link(name, kind, num_rx, streams, qam, zero):
    """Random channel with one zero column, or all zero, and one SNR per subcarrier.

    Each subcarrier's channel is scaled and its noise is not, so subcarrier n is at
    SWEEP_SNR_DB[n].
    """
    num_sc = len(SWEEP_SNR_DB)
    top = max(SWEEP_SNR_DB)
    h = channels.channel_matrices(channels.generator(f"{name}-h"), num_sc, num_rx, streams)
    h *= 10.0 ** ((np.array(SWEEP_SNR_DB) - top) / 20.0)[:, None, None]
    if kind == "all zero":
        h[:] = 0.0
    else:
        h[:, :, zero] = 0.0
    if kind == "zero column and two equal columns":
        gain = [stream for stream in range(streams) if stream != zero]
        h[:, :, gain[1]] = h[:, :, gain[0]]
    return channels.make_link(name, num_rx, streams, qam, num_sc, SWEEP_SYM, float(top),
                              spread_db=SPREAD_DB, h=h)


class Case:
    """One channel, sent as a plain pass or as a first pass and a repass, both with PRIOR."""

    def __init__(self, kind, label, link, build, floor, pkt_id, chain, seed):
        self.kind = kind
        self.label = label
        self.floor = floor
        if not chain:
            self.passes = [packets.run_model(Packet(pkt_id, link, build, reg_floor=floor))]
            return
        first = Packet(pkt_id, link, build, reg_floor=floor, keep=True)
        with_priors(first, random_priors_of(first, f"{seed}-first"))
        repass = make_repass(first, pkt_id + 1, prior=True, vector_seed=seed, model=False)
        repass.priors = random_priors_of(repass, f"{seed}-repass")
        self.passes = [first, packets.run_model(repass)]


def random_priors_of(packet, seed):
    return priors.random_priors(seed, (packet.num_sym, packet.num_sc, packet.llr_count))


def sweep_groups(build, chain):
    """Cases by REG_FLOOR: a zero column, a zero column beside two equal columns, all zero.

    The channels are the same with and without chains, and the equal columns get some
    subcarriers flagged.
    """
    shapes = SWEEP_SHAPES[build.num_rx]
    groups = []
    pkt_id = 1
    turn = 0
    for floor_index, floor in enumerate(SWEEP_FLOORS):
        rng = np.random.default_rng([floor_index, build.num_rx])
        group = []
        for kind_index, kind in enumerate(KINDS):
            num_rx, streams = shapes[(floor_index + kind_index) % len(shapes)]
            if kind == "zero column and two equal columns" and streams < 3:
                num_rx, streams = shapes[0]
            zero = int(rng.integers(streams))
            qam = [int(code) for code in rng.integers(1, 6, streams)]
            if kind != "all zero":
                qam[zero] = ZERO_STREAM_QAM[turn % len(ZERO_STREAM_QAM)]
                turn += 1
            name = f"zero-gain-{build.num_rx}-{floor_index}-{kind_index}"
            link = zero_gain_link(name, kind, num_rx, streams, qam, zero)
            label = (f"{kind}, REG_FLOOR {floor:#x}, {streams} streams on {num_rx} antennas, "
                     f"qam {qam}")
            if kind != "all zero":
                label += f", stream {zero} zero"
            group.append(Case(kind, label, link, build, floor, pkt_id, chain,
                              100 * floor_index + kind_index))
            pkt_id += 2
        groups.append(group)
    return groups


def lambdas(packet):
    pre = model_packet.preprocess(packet.descriptor(), packet.link.noise_port, packet.link.h_port,
                                  packet.build, packet.reg_floor, packet.ill_shift)
    return [int(value) for value in pre.ingest["lambda"]]


# FLOAT64 REFERENCE
def float_llrs(packet):
    """Float64 MMSE and max-log LLRs (sym, sc, bits), zero on a stream without gain.

    A zero column leaves P block diagonal, so the other streams are solved without it.
    """
    streams = packet.num_streams
    found = []
    for sc in range(packet.num_sc):
        h, y, lam, _ = packets.float_system(packet, sc)
        gain = np.any(h != 0, axis=0)
        estimates = np.zeros((packet.num_sym, streams), dtype=np.complex128)
        sinr = np.zeros((packet.num_sym, streams))
        if gain.any():
            used = h[:, gain]
            p_inv = np.linalg.inv(np.conj(used.T) @ used + lam * np.eye(used.shape[1]))
            mu = 1.0 - lam * np.real(np.diagonal(p_inv))
            estimates[:, gain] = (y @ (p_inv @ np.conj(used.T)).T) / mu
            sinr[:, gain] = mu / (1.0 - mu)
        found.append(theory.maxlog_record(estimates, sinr, packet.qam[:streams]))
    return np.stack(found, axis=1)


def no_gain(packet):
    """(sc, streams) True where the stream's channel column is zero on every antenna."""
    h = packet.link.h_port[:, :packet.num_rx, :packet.num_streams]
    return ~np.any(h != 0, axis=(1, 3))


def bit_ranges(packet):
    ranges = []
    start = 0
    for code in packet.qam[:packet.num_streams]:
        ranges.append(slice(start, start + 2 * code))
        start += 2 * code
    return ranges


# CHECKS
class Tally:
    """Counts and first examples of the checks on the records of one test."""

    def __init__(self, snr_db=None):
        self.snr_db = snr_db
        self.records = 0
        self.zero_records = 0
        self.zero_llrs = 0
        self.bad = 0
        self.largest = 0
        self.flagged = 0
        self.flag_differ = 0
        self.missing = 0
        self.streams = Counter()  # streams without gain checked, by constellation
        self.streams_off = Counter()  # and those off zero
        self.off_by = {"pass": Counter(), "case": Counter()}
        if snr_db is not None:
            self.off_by["subcarrier SNR"] = Counter({f"{snr} dB": 0 for snr in snr_db})
        self.examples = []

    def check(self, env, label, packet, kind=None):
        """Streams without gain within ZERO_TOLERANCE of zero, and ill as the model has it."""
        kept = env.scoreboard.kept.get(packet.pkt_id, [])
        self.missing += len(kept) != packet.vectors
        ranges = bit_ranges(packet)
        zero = no_gain(packet)
        model = {record.key(): record for record in packet.records}
        pass_kind = "repass" if packet.repass else "first pass" if packet.prior else "plain"
        for record in kept:
            self.records += 1
            self.flagged += int(record.ill)
            self.flag_differ += int(record.ill) != int(packet.ill[record.sc])
            streams = [int(stream) for stream in np.flatnonzero(zero[record.sc])]
            if not streams:
                continue
            self.zero_records += 1
            off = []
            for stream in streams:
                name = QAM_NAMES[packet.qam[stream]]
                values = record.llrs[ranges[stream]]
                largest = max(abs(value) for value in values)
                self.streams[name] += 1
                self.zero_llrs += len(values)
                self.largest = max(self.largest, largest)
                if largest > ZERO_TOLERANCE:
                    self.streams_off[name] += 1
                    off.append(stream)
            if not off:
                continue
            self.bad += 1
            self.off_by["pass"][pass_kind] += 1
            self.off_by["case"][kind or label] += 1
            if self.snr_db is not None:
                self.off_by["subcarrier SNR"][f"{self.snr_db[record.sc]} dB"] += 1
            if len(self.examples) < MAX_EXAMPLES:
                want = model.get(record.key())
                self.examples.append(
                    f"{label}, {pass_kind}: packet {packet.pkt_id} symbol {record.sym} subcarrier "
                    f"{record.sc}, streams {off} off zero: seen {list(record.llrs)}, model "
                    f"{list(want.llrs) if want else None}, ill {int(record.ill)}")

    def report(self, log, name):
        log.info(f"RESULT: {name}: {self.records} records, {self.zero_records} with a stream "
                 f"without gain ({self.zero_llrs} LLRs), {self.bad} of them with |LLR| > "
                 f"{ZERO_TOLERANCE} there (largest {self.largest}), ill on {self.flagged} "
                 f"records, {self.flag_differ} off the model")
        log.info(f"RESULT: {name}: streams without gain off zero by constellation: "
                 + ", ".join(f"{qam} {self.streams_off[qam]} of {self.streams[qam]}"
                             for qam in QAM_NAMES.values() if self.streams[qam]))
        for key, counts in self.off_by.items():
            if counts:
                log.info(f"RESULT: {name}: records off zero by {key}: "
                         + ", ".join(f"{value} {count}" for value, count in counts.items()))
        for text in self.examples:
            log.info(f"RESULT: {name} example: {text}")

    def failures(self, name):
        found = []
        if not self.zero_records:
            found.append(f"{name}: no record with a stream without gain was checked")
        if self.bad:
            found.append(f"{name}: {self.bad} of {self.zero_records} records have a stream "
                         f"without gain at |LLR| > {ZERO_TOLERANCE}; first: {self.examples[0]}")
        if self.flag_differ:
            found.append(f"{name}: {self.flag_differ} records with ill off the model")
        if self.missing:
            found.append(f"{name}: {self.missing} passes without all their records")
        return found


def backpressure(env, seed):
    rng = random.Random(seed)
    env.set_output_pause(long_holds(rng, 0.25, 100, period=500))
    env.set_input_gaps(vec=random_gaps(rng, 0.1), prior=random_gaps(rng, 0.2))


# REPORTED CASE
@cocotb.test()
async def reported_case(dut):
    """Stream 1 of the reported packet has no gain, so its LLRs must be zero."""
    env = await start_chains(dut, 81)
    build = build_of(env)
    backpressure(env, 181)
    variants = [(REPORTED_ROWS, False), (REPORTED_ROWS, True)]
    if build.num_rx >= len(REPORTED_ROWS_LARGE):
        variants += [(REPORTED_ROWS_LARGE, False), (REPORTED_ROWS_LARGE, True)]

    failures = []
    sent = []
    for rows, zero_rows in variants:
        pkt_id = 1 + len(sent)
        packet = reported_packet(pkt_id, build, rows, zero_rows)
        words = list(regs.descriptor_words(env.map, packet.descriptor()))
        want = list(REPORTED_DESC[len(rows)])
        want[0] += pkt_id - 1
        if words != want:
            failures.append(f"descriptor {[hex(word) for word in words]}, report "
                            f"{[hex(word) for word in want]}")
        if (packet.chan_beats(), packet.vec_beats()) != reported_beats(rows, zero_rows):
            failures.append(f"packet {pkt_id}: beats differ from the report")
        label = f"{len(rows)} antennas, {'every row zero' if zero_rows else 'stream 1 zero'}"
        sent.append((label, packet))
        await env.submit(packet)
    await env.wait_records(budget([packet for _, packet in sent], slowdown=4))

    tally = Tally()
    confident = 0
    for label, packet in sent:
        tally.check(env, label, packet)
        kept = env.scoreboard.kept.get(packet.pkt_id, [])
        for record in kept:
            dut._log.info(f"RESULT: reported case, {label}: subcarrier {record.sc} LLRs "
                          f"{' '.join(str(v) for v in record.llrs)}, ill {int(record.ill)}")
        if len(kept) != packet.vectors:
            continue

        # Signs of the streams with gain against float64
        seen = np.array([record.llrs for record in kept])
        seen = seen.reshape(packet.num_sym, packet.num_sc, -1)
        reference = float_llrs(packet) * packet.llr_scale / 2.0**formats.LLR_SCALE_FRAC
        for stream, bits in enumerate(bit_ranges(packet)):
            checked = np.zeros(seen.shape, dtype=bool)
            checked[:, ~no_gain(packet)[:, stream], bits] = True
            checked &= np.abs(reference) > CONFIDENT
            wrong = checked & (np.sign(seen) != np.sign(reference))
            confident += int(np.count_nonzero(checked))
            for sym, sc, bit in np.argwhere(wrong)[:MAX_EXAMPLES]:
                failures.append(f"{label}: subcarrier {sc} LLR {bit}: seen {seen[sym, sc, bit]}, "
                                f"float64 {reference[sym, sc, bit]:.2f}")
    tally.report(dut._log, "reported case")
    dut._log.info(f"RESULT: reported case: {confident} bits of streams with gain at float64 "
                  f"|LLR| > {CONFIDENT} compared in sign")
    if not confident:
        failures.append("no bit of a stream with gain was compared in sign")
    failures += tally.failures("reported case")
    failures += await chain_problems(env)
    env.finish(*failures)


# SWEEPS
async def sweep(dut, seed, name, chain):
    env = await start_chains(dut, seed)
    build = build_of(env)
    backpressure(env, 100 + seed)
    groups = sweep_groups(build, chain)

    failures = []
    for group in groups:
        for case in group:
            if case.kind == "all zero":
                continue
            powers = [value for value in lambdas(case.passes[0]) if not value & (value - 1)]
            if powers:
                failures.append(f"{case.label}: lambda {powers[0]:#x} is a power of two")

    # REG_FLOOR is taken when a packet starts, so every floor runs alone
    for group in groups:
        await env.write("REG_FLOOR", group[0].floor)
        sent = []
        for case in group:
            if chain:
                await wait_for_slot(env)
            for packet in case.passes:
                await env.submit(packet)
            sent += case.passes
        await env.wait_records(budget(sent, slowdown=3))

    tally = Tally(SWEEP_SNR_DB)
    for group in groups:
        for case in group:
            for packet in case.passes:
                tally.check(env, case.label, packet, case.kind)
    passes = sum(len(case.passes) for group in groups for case in group)
    dut._log.info(f"RESULT: {name}: {passes} passes, {env.scoreboard.received} records against "
                  f"the model, {env.scoreboard.mismatched} mismatched")
    tally.report(dut._log, name)
    failures += tally.failures(name)
    failures += await chain_problems(env)
    env.finish(*failures)


@cocotb.test()
async def zero_gain_sweep(dut):
    """Streams without gain in plain passes, at every floor and SNR."""
    await sweep(dut, 82, "sweep without priors", chain=False)


@cocotb.test()
async def zero_gain_prior_sweep(dut):
    """The same channels as a first pass with PRIOR and KEEP, then a repass with PRIOR."""
    await sweep(dut, 83, "sweep with priors", chain=True)


# RUNNERS
ZERO_GAIN_TESTS = cocotb_tests(__file__)


@pytest.mark.parametrize("testcase", ZERO_GAIN_TESTS)
def test_zero_gain_large(testcase):
    run_build(LARGE, "large", testcase, module="top.test_zero_gain")


@pytest.mark.parametrize("testcase", ZERO_GAIN_TESTS)
def test_zero_gain_small(testcase):
    run_build(SMALL, "small", testcase, module="top.test_zero_gain")
