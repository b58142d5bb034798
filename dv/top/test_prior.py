import random

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

from common.runner import cocotb_tests
from top import packets
from top.env import long_holds, never, random_gaps
from top.packets import LARGE, SMALL, gmd_model, make_repass, with_priors
from top.test_drsd import (ACCURACY_SC, ACCURACY_SYM, ACCURACY_TARGET, DRSD_MAX_STREAMS,
                           DRSD_PERIOD, accuracy_points, arrival, budget, drsd_packet,
                           mmse_packet)
from top.test_top import build_of, collect_estimates, run_build, sinr_db, start

drsd = gmd_model.drsd
priors = gmd_model.priors
formats = gmd_model.formats
theory = gmd_model.theory

# Mean |L_A| in natural units of the decoder-like priors, taken by symbol in turn
RELIABILITIES = (0.5, 1.0, 2.0, 8.0)

# Bit-exact chains: (qam, COUNTER_HYP, LLR scale of the first pass)
EXACT_CHAINS = (
    ([1], 1, 16),
    ([3], 0, 255),
    ([2, 2], 0, 1),
    ([3, 1], 1, 16),
    ([1, 1, 1], 1, 255),
    ([1, 3, 2], 0, 16),
    ([3, 3, 3, 3], 1, 16),
    ([3, 3, 3, 3], 0, 255),
    ([2, 3, 1, 3], 1, 1),
    ([2, 2, 2, 2], 1, 255),
)
EXACT_SCALES = (1, 16, 255)


# PRIORS
def decoder_priors(packet, seed, mean):
    """Consistent Gaussian LLRs of the sent bits (variance twice the mean), quantized at the
    pass's LLR scale as a decoder's extrinsic output would be fed back.

    mean is one value or one per symbol.
    """
    bits = priors.transmitted_bits(packet.link)
    rng = priors.generator(seed)
    mean = np.resize(np.asarray(mean, dtype=np.float64), packet.num_sym)[:, None, None]
    natural = mean * (1 - 2 * bits) + np.sqrt(2.0 * mean) * rng.standard_normal(bits.shape)
    return priors.quantize_extrinsic(natural, packet.llr_scale)


def prior_values(kind, packet, seed):
    bits = priors.transmitted_bits(packet.link)
    if kind == "random":
        return priors.random_priors(seed, bits.shape)
    if kind == "agreeing":
        return priors.agreeing_priors(bits, seed)
    if kind == "disagreeing":
        return priors.disagreeing_priors(bits, seed)
    if kind == "saturated":
        return priors.saturated_priors(seed, bits.shape)
    if kind == "decoder":
        return decoder_priors(packet, seed, 2.0)
    raise ValueError(kind)


# HELPERS
async def start_chains(dut, seed):
    env = await start(dut, seed)
    env.check_chains()
    env.scoreboard.keep = True
    return env


async def wait_for_slot(env, limit=2000):
    """Wait until the chain model has a free slot, which is after the block's own close."""
    for _ in range(limit):
        if len(env.chains.open_slots()) < len(env.chains.slots):
            return
        await ClockCycles(env.dut.clk, 16)
    raise AssertionError("no chain slot came free")


async def chain_problems(env):
    """Completions and chain state against the chain model once every record is in."""
    expected = len(env.chains.completions)
    for _ in range(200):
        await env.completions()
        if len(env.completed) >= expected:
            break
        await ClockCycles(env.dut.clk, 50)
    return env.completion_problems() + await env.state_problems()


def same_llrs(env, packet, other):
    """Positions where two packets' RTL records differ, as a short text, or None."""
    seen, reference = arrival(env, packet), arrival(env, other)
    if seen.shape != reference.shape:
        return f"{seen.shape} against {reference.shape}"
    differ = np.argwhere(seen != reference)
    if not len(differ):
        return None
    sym, sc, bit = differ[0]
    return (f"{len(differ)} LLRs differ, first at symbol {sym} subcarrier {sc} bit {bit}: "
            f"{seen[sym, sc, bit]} against {reference[sym, sc, bit]}")


def empty_partitions(packet):
    """{(sym, sc, bit): LLR} of every bit whose candidates all share its value.

    Candidate selection is prior-free, so the set follows from the bit-true front end alone,
    and the specification gives +127 when every candidate has the bit at 0 and -127 otherwise.
    """
    build = packet.build
    found = {}
    for sym in range(packet.num_sym):
        for sc in range(packet.num_sc):
            state = drsd.unpack_state(*packet.words[sc], build.num_rx)
            y = np.zeros((build.num_rx, 2), dtype=np.int64)
            y[:packet.num_rx] = packet.link.y_port[sym, sc]
            rotations = drsd.front(state, y, packet.qam, packet.num_streams)
            offset = 0
            for stream, rot in enumerate(rotations):
                code = packet.qam[stream]
                cands = drsd.candidates(rot["z"][3], rot["g"][3], code, packet.counter_hyp)
                table = np.array([drsd.point_bits(point, code) for point in cands])
                for bit in np.flatnonzero(np.all(table == table[:1], axis=0)):
                    value = formats.LLR_MAX if table[0, bit] == 0 else -formats.LLR_MAX
                    found[(sym, sc, offset + int(bit))] = value
                offset += 2 * code
    return found


def float_prior_llrs(packet):
    """Float64 DRSD extrinsic LLRs (sym, sc, bits) with the pass's priors in natural units."""
    natural = priors.natural(packet.priors, packet.llr_scale)
    llrs = []
    for sc in range(packet.num_sc):
        h_n, y_n, lam, lam_d = packets.float_system(packet, sc)
        llrs.append(drsd.float_detect(h_n, y_n, lam_d, packet.qam, packet.counter_hyp,
                                      drsd.float_order(h_n, lam), priors=natural[:, sc]))
    return np.stack(llrs, axis=1)


class Handshakes:
    """Cycles of every vector, prior and last LLR beat, and of vector beats held back."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.vec, self.prior, self.ends = [], [], []
        self.end_ids = []  # packet ID of every record end
        self.vec_held = 0
        self.vec_starved = 0  # held while the prior stream offers nothing
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            vec_valid = int(dut.s_axis_vec_tvalid.value)
            vec_ready = int(dut.s_axis_vec_tready.value)
            prior_valid = int(dut.s_axis_prior_tvalid.value)
            if vec_valid and vec_ready:
                self.vec.append(self.cycle)
            elif vec_valid:
                self.vec_held += 1
                self.vec_starved += not prior_valid
            if prior_valid and int(dut.s_axis_prior_tready.value):
                self.prior.append(self.cycle)
            if int(dut.m_axis_llr_tvalid.value) and int(dut.m_axis_llr_tready.value) \
                    and int(dut.m_axis_llr_tlast.value):
                self.ends.append(self.cycle)
                self.end_ids.append(int(dut.m_axis_llr_tuser.value) & 0xFF)

    def stop(self):
        self.task.cancel()

    def interval(self):
        return (self.vec[-1] - self.vec[0]) / (len(self.vec) - 1)

    def output_gaps(self, period=DRSD_PERIOD):
        return [b - a - period for a, b in zip(self.ends, self.ends[1:]) if b - a > period]

    def gap_places(self, period):
        """(record index, packet ID before, packet ID after, idle cycles) of every output gap."""
        return [(index, self.end_ids[index], self.end_ids[index + 1], b - a - period)
                for index, (a, b) in enumerate(zip(self.ends, self.ends[1:])) if b - a > period]

    def early_vectors(self, beats=1):
        """Vectors taken before the last beat of their prior record."""
        ends = self.prior[beats - 1::beats]
        return [index for index, vec in enumerate(self.vec)
                if index >= len(ends) or vec < ends[index]]


# ZERO PRIORS
@cocotb.test()
async def prior_zero(dut):
    env = await start_chains(dut, 51)
    build = build_of(env)
    env.set_output_pause(random_gaps(random.Random(151), 0.1))
    failures = []

    # DRSD chains: a zero-prior repass with KEEP, then one without
    mixed = drsd_packet("prior-zero-mixed", 1, build, num_sc=24, num_sym=2, snr_db=22.0,
                        keep=True)
    clipped = drsd_packet("prior-zero-clip", 2, build, qam=[3] * DRSD_MAX_STREAMS, counter_hyp=0,
                          num_sc=24, num_sym=2, snr_db=24.0, llr_scale=255, keep=True)
    passes = [mixed,
              make_repass(mixed, 3, keep=True, prior=True),
              make_repass(mixed, 4, prior=True),
              clipped,
              make_repass(clipped, 5, keep=True, prior=True),
              make_repass(clipped, 6, prior=True)]
    for packet in passes:
        await env.submit(packet)
    await env.wait_records(budget(passes))
    for first, repasses in ((mixed, passes[1:3]), (clipped, passes[4:6])):
        for repass in repasses:
            if [r.llrs for r in repass.records] != [r.llrs for r in first.records]:
                failures.append(f"model: zero-prior repass {repass.pkt_id} differs from "
                                f"{first.pkt_id}")
            text = same_llrs(env, repass, first)
            if text:
                failures.append(f"repass {repass.pkt_id} against first pass {first.pkt_id}: "
                                f"{text}")
    assert empty_partitions(clipped), "the clip chain has no bit with an empty partition"

    # A DRSD pass with PRIOR at LLR scale 0
    scale_zero = drsd_packet("prior-zero-scale", 14, build, num_sc=8, num_sym=1, model=False)
    with_priors(scale_zero, np.zeros((1, 8, scale_zero.llr_count), dtype=np.int64), model=False)
    scale_zero.llr_scale = 0
    await env.submit(scale_zero, expect_refusal="DESC_ERR")

    dut._log.info(f"RESULT: zero priors: {len(passes) - 2} DRSD repasses equal to their first "
                  "passes, a DRSD pass with PRIOR at LLR scale 0 refused")
    failures += await chain_problems(env)
    env.finish(*failures)


# BIT-EXACT PASSES
def exact_chain(build, index, qam, counter_hyp, llr_scale, pkt_id):
    """A first pass with random priors and KEEP, then repasses with the other kinds.

    Each repass takes the next LLR scale and flips COUNTER_HYP at 64-QAM, and every second one
    receives the vectors again with new noise.
    """
    streams = len(qam)
    rng = random.Random(60 + index)
    first = drsd_packet(f"prior-exact-{index}", pkt_id, build, streams=streams, qam=qam,
                        counter_hyp=counter_hyp, num_rx=rng.randint(streams, build.num_rx),
                        num_sc=16, num_sym=2, snr_db=rng.choice([15.0, 22.0, 30.0]),
                        llr_scale=llr_scale, keep=True, model=False)
    first.junk_seed = index
    with_priors(first, prior_values("random", first, f"prior-exact-{index}-random"))
    chain = [first]
    kinds = ("agreeing", "disagreeing", "saturated", "decoder")
    for step, kind in enumerate(kinds):
        scale = EXACT_SCALES[(EXACT_SCALES.index(llr_scale) + step + 1) % len(EXACT_SCALES)]
        flip = 1 - counter_hyp if 3 in qam and step % 2 else counter_hyp
        repass = make_repass(first, pkt_id + 1 + step, keep=step < len(kinds) - 1, prior=True,
                             llr_scale=scale, counter_hyp=flip,
                             vector_seed=100 * index + step if step % 2 else None, model=False)
        repass.priors = prior_values(kind, repass, f"prior-exact-{index}-{kind}")
        repass.junk_seed = 50 + index
        chain.append(packets.run_model(repass))
    return chain, kinds


@cocotb.test()
async def prior_bit_exact(dut):
    env = await start_chains(dut, 52)
    build = build_of(env)
    env.set_output_pause(random_gaps(random.Random(152), 0.2))
    env.set_input_gaps(prior=random_gaps(random.Random(252), 0.1))
    chains = [exact_chain(build, index, qam, counter_hyp, scale, 10 + 10 * index)
              for index, (qam, counter_hyp, scale) in enumerate(EXACT_CHAINS)]
    sent = []
    for chain, _ in chains:
        await wait_for_slot(env)
        for packet in chain:
            await env.submit(packet)
        sent += chain
    await env.wait_records(budget(sent, slowdown=2))

    # Priors must reach the records
    failures = []
    moved = {kind: 0 for kind in chains[0][1]}
    for chain, kinds in chains:
        for repass, kind in zip(chain[1:], kinds):
            plain = make_repass(chain[0], 0, llr_scale=repass.llr_scale,
                                counter_hyp=repass.counter_hyp, model=False)
            plain.link = repass.link
            packets.run_model(plain)
            moved[kind] += [r.llrs for r in plain.records] != [r.llrs for r in repass.records]
    dut._log.info(f"RESULT: DRSD passes with priors bit-exact: {len(sent)} passes, "
                  f"{sum(p.vectors for p in sent)} records, {len(chains)} chains; repasses "
                  "whose records differ from the same pass without priors: "
                  + ", ".join(f"{kind} {count} of {len(chains)}" for kind, count in moved.items()))

    # A lone QPSK stream is separable, so its extrinsic LLRs need not move at all
    failures += [f"no pass with {kind} priors differs from the same pass without them"
                 for kind, count in moved.items() if not count]
    failures += await chain_problems(env)
    env.finish(*failures)


# EMPTY PARTITIONS
@cocotb.test()
async def prior_empty_partition(dut):
    env = await start_chains(dut, 53)
    build = build_of(env)
    env.set_output_pause(never())
    first = drsd_packet("prior-clip", 30, build, qam=[3] * DRSD_MAX_STREAMS, counter_hyp=0,
                        num_sc=32, num_sym=2, snr_db=24.0, llr_scale=2, keep=True)
    bits = priors.transmitted_bits(first.link)
    chain = [first]
    for step, (kind, values) in enumerate((
            ("agreeing", priors.agreeing_priors(bits, "prior-clip-agree", low=100)),
            ("disagreeing", priors.disagreeing_priors(bits, "prior-clip-disagree", low=100)),
            ("saturated agreeing", priors.saturated_priors("prior-clip-sat", bits.shape, bits)))):
        chain.append(make_repass(first, 31 + step, keep=step < 2, prior=True, priors=values))
        chain[-1].kind = kind
    for packet in chain:
        await env.submit(packet)
    await env.wait_records(budget(chain))

    failures = []
    expected = empty_partitions(first)
    assert expected, "no vector of the clip packet has an empty partition"
    for repass in chain[1:]:
        seen = arrival(env, repass)
        model = np.array([r.llrs for r in repass.records]).reshape(seen.shape)
        wrong = [(position, seen[position]) for position, value in expected.items()
                 if seen[position] != value]
        wrong_model = [position for position, value in expected.items()
                       if model[position] != value]
        shrunk = sum(abs(int(seen[position])) < formats.LLR_MAX for position in expected)
        dut._log.info(f"RESULT: COUNTER_HYP clear, {repass.kind} priors: {len(expected)} bits "
                      f"with an empty partition, {len(expected) - len(wrong)} at the full-scale "
                      f"value of the present side, {shrunk} below full scale")
        if wrong:
            failures.append(f"{repass.kind}: {len(wrong)} empty-partition bits not at +-127, "
                            f"first {wrong[0]}")
        if wrong_model:
            failures.append(f"{repass.kind}: the model gives {len(wrong_model)} empty-partition "
                            "bits another value")
    failures += await chain_problems(env)
    env.finish(*failures)


# ACCURACY
@cocotb.test()
async def prior_accuracy(dut):
    env = await start_chains(dut, 54)
    build = build_of(env)
    env.set_output_pause(never())
    graded, _ = accuracy_points()
    packet_list = []
    for index, (code, streams, rho, snr) in enumerate(graded):
        packet = drsd_packet(f"drsd-accuracy-{code}-{streams}-{rho}-{snr}", 100 + index, build,
                             streams=streams, qam=code, num_sc=ACCURACY_SC,
                             num_sym=ACCURACY_SYM, snr_db=float(snr), rho=rho, model=False)
        packet_list.append(with_priors(packet, decoder_priors(packet, f"prior-accuracy-{index}",
                                                              RELIABILITIES)))
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list))

    failures = []
    worst = 100.0
    by_mean = np.zeros((len(RELIABILITIES), 2), dtype=np.int64)
    for (code, streams, rho, snr), packet in zip(graded, packet_list):
        seen, reference = arrival(env, packet), float_prior_llrs(packet)
        agree, total = packets.sign_agreement(seen, reference, packet.llr_scale)
        for sym in range(packet.num_sym):
            by_mean[sym % len(RELIABILITIES)] += packets.sign_agreement(
                seen[sym], reference[sym], packet.llr_scale)
        share = 100.0 * agree / total
        worst = min(worst, share)
        channel = "iid" if rho == 0 else f"rho {rho}"
        name = gmd_model.constellation.QAM_NAMES[code]
        dut._log.info(f"RESULT: DRSD with priors, {name} {streams}x{packet.num_rx} {channel} "
                      f"{snr} dB: extrinsic LLR signs agree with float64 DRSD with priors on "
                      f"{share:.3f}% of {total} bits")
        if share < ACCURACY_TARGET:
            failures.append(f"{name} {streams} streams {channel} {snr} dB: {share:.3f}%")
    dut._log.info("RESULT: DRSD with priors, sign agreement by prior mean |L_A| over the grid: "
                  + ", ".join(f"{mean}: {100.0 * agree / total:.3f}%"
                              for mean, (agree, total) in zip(RELIABILITIES, by_mean)))
    dut._log.info(f"RESULT: DRSD with priors, sign agreement with float64, worst of "
                  f"{len(graded)} QPSK and 16-QAM points: {worst:.3f}%")
    failures += await chain_problems(env)
    env.finish(*failures)


# THROUGHPUT
@cocotb.test()
async def prior_throughput(dut):
    env = await start_chains(dut, 55)
    build = build_of(env)
    num_sc = build.max_sc
    env.scoreboard.keep = False

    def rate_packet(index, **options):
        packet = drsd_packet(f"prior-rate-{index}", 40 + index, build, qam=[3] * DRSD_MAX_STREAMS,
                             num_sc=num_sc, num_sym=3, snr_db=30.0, model=False, **options)
        return with_priors(packet, priors.random_priors(f"prior-rate-{index}",
                                                        (3, num_sc, packet.llr_count)))

    # Prior stream keeping up, a repass between first passes
    first = rate_packet(0, keep=True)
    repass = make_repass(first, 41, prior=True,
                         priors=priors.random_priors("prior-rate-repass",
                                                     (3, num_sc, first.llr_count)))
    packet_list = [first, repass, rate_packet(2), rate_packet(3)]
    env.set_output_pause(never())
    watch = Handshakes(dut)
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list))
    watch.stop()
    interval, gaps, early = watch.interval(), watch.output_gaps(), watch.early_vectors()
    dut._log.info(f"RESULT: DRSD with priors at 4 streams of 64-QAM: {interval:.3f} cycles per "
                  f"vector over {len(watch.vec)} vectors, {sum(gaps)} output stall cycles in "
                  f"{len(gaps)} gaps")
    failures = []
    if interval > DRSD_PERIOD:
        failures.append(f"{interval:.3f} cycles per vector, target {DRSD_PERIOD}")
    if gaps:
        failures.append(f"output gaps {gaps[:10]}")
    if len(watch.prior) != len(watch.vec) or early:
        failures.append(f"{len(watch.prior)} prior records for {len(watch.vec)} vectors, "
                        f"{len(early)} vectors taken before their priors")
    failures += await chain_problems(env)

    # Backpressure and a gappy prior stream
    first = rate_packet(4, keep=True)
    chain = [first] + [make_repass(first, 45 + step, keep=step == 0, prior=True,
                                   priors=priors.random_priors(f"prior-rate-gaps-{step}",
                                                               (3, num_sc, first.llr_count)))
                       for step in range(2)]
    rng = random.Random(155)
    env.set_output_pause(long_holds(rng, 0.3, 300))
    env.set_input_gaps(prior=long_holds(rng, 0.3, 200, period=1000))
    watch = Handshakes(dut)
    for packet in chain:
        await env.submit(packet)
    await env.wait_records(budget(chain, slowdown=4))
    watch.stop()
    early = watch.early_vectors()
    dut._log.info(f"RESULT: DRSD with priors under output backpressure and prior gaps: "
                  f"{watch.interval():.3f} cycles per vector over {len(watch.vec)} vectors, "
                  f"{watch.vec_held} cycles with a vector held back, {watch.vec_starved} of them "
                  f"with no prior beat offered, {len(early)} vectors taken before their priors")
    if early:
        failures.append(f"under gaps, vectors {early[:5]} taken before their prior records")
    if not watch.vec_starved:
        failures.append("the vector stream never stalled while the prior stream was idle")
    failures += await chain_problems(env)
    env.finish(*failures)


# MMSE WITH PRIORS
MMSE_PERIOD = 2  # cycles per vector

# Bit-exact MMSE chains: (qam, LLR scale of the first pass), those wider than the build left out
MMSE_EXACT_CHAINS = (
    ([1], 16),
    ([5], 255),
    ([2, 4], 1),
    ([1, 5, 1], 16),
    ([3, 3, 3, 3], 255),
    ([5, 1, 5, 1], 16),
    ([4, 2, 5, 1, 3], 16),
    ([5, 5, 5, 5, 5, 5], 1),
    ([1, 5, 3, 4, 2, 5, 1], 255),
    ([5, 1, 5, 1, 5, 1, 5, 1], 16),
    ([5] * 8, 255),
    ([1] * 8, 1),
)
MMSE_MIXED_QAM = [5, 1, 3, 4, 2, 5, 3, 1]

# Accuracy grid of the MMSE targets, 2,000 vectors per point
MMSE_ACCURACY_SNR_DB = (10, 15, 20, 25, 30, 35)
MMSE_SINR_GAP_DB = 0.3
MMSE_AGREEMENT = 99.9
CONFIDENT = 2.0  # float |LLR| above which hard decisions are counted


def mmse_prior_packet(name, pkt_id, build, streams=None, qam=None, **options):
    streams = streams or build.num_streams
    qam = MMSE_MIXED_QAM[:streams] if qam is None else qam
    return packets.make_packet(name, pkt_id, build, num_streams=streams, qam=qam, **options)


def without_priors(packet):
    """The model's records of the same pass on the same vectors without PRIOR."""
    if packet.repass:
        plain = make_repass(packet.first_pass, 0, llr_scale=packet.llr_scale, model=False)
        plain.link = packet.link
    else:
        plain = packets.twin(packet, 0, packet.mode, model=False)
    return packets.run_model(plain).records


def same_records(env, packet, other):
    """same_llrs, and the ill bits of both packets' records."""
    text = same_llrs(env, packet, other)
    ill = [r.ill for r in env.scoreboard.kept[packet.pkt_id]]
    if ill != [r.ill for r in env.scoreboard.kept[other.pkt_id]]:
        text = (text + "; " if text else "") + "ill bits differ"
    return text


def prior_beats_per_record(packet):
    return -(-packet.llr_count // formats.LLR_LANES)


# ZERO PRIORS, MMSE
@cocotb.test()
async def mmse_prior_zero(dut):
    env = await start_chains(dut, 56)
    build = build_of(env)
    env.set_output_pause(random_gaps(random.Random(156), 0.1))
    env.set_input_gaps(prior=random_gaps(random.Random(256), 0.1))
    failures = []

    # A first pass without PRIOR, zero-prior repasses with KEEP, then a plain repass
    linear = mmse_prior_packet("mmse-zero", 60, build, num_sc=24, num_sym=2, snr_db=25.0,
                               keep=True)
    chain = [linear,
             make_repass(linear, 61, keep=True, prior=True),
             make_repass(linear, 62, keep=True, prior=True),
             make_repass(linear, 63)]
    chain[1].junk_seed = 61
    for packet in chain:
        await env.submit(packet)

    # A first pass with PRIOR and every prior zero, on the same link and settings
    twin = packets.twin(linear, 64, linear.mode, model=False)
    twin.junk_seed = 64
    with_priors(twin, packets.zero_priors(twin))
    await wait_for_slot(env)
    await env.submit(twin)

    # QPSK next to 1024-QAM at the largest LLR scale
    extremes = [1 if stream % 2 == 0 else 5 for stream in range(build.num_streams)]
    plain = mmse_prior_packet("mmse-zero-extremes", 65, build, qam=extremes, num_sc=16,
                              num_sym=2, snr_db=32.0, llr_scale=255, keep=True)
    zero = make_repass(plain, 66, prior=True)
    await wait_for_slot(env)
    for packet in (plain, zero):
        await env.submit(packet)
    await env.wait_records(budget(chain + [twin, plain, zero]))

    compared = 0
    for first, other in [(linear, repass) for repass in chain[1:]] + [(linear, twin),
                                                                       (plain, zero)]:
        if [r.llrs for r in other.records] != [r.llrs for r in first.records]:
            failures.append(f"model: zero-prior pass {other.pkt_id} differs from {first.pkt_id}")
        text = same_records(env, other, first)
        if text:
            failures.append(f"pass {other.pkt_id} against pass {first.pkt_id}: {text}")
        compared += 1

    # PRIOR at LLR scale 0 stays refused in MMSE
    scale_zero = mmse_prior_packet("mmse-zero-scale", 67, build, num_sc=8, num_sym=1, model=False)
    with_priors(scale_zero, packets.zero_priors(scale_zero), model=False)
    scale_zero.llr_scale = 0
    await env.submit(scale_zero, expect_refusal="DESC_ERR")

    dut._log.info(f"RESULT: MMSE zero priors: {compared} passes with PRIOR and zero priors, or "
                  "without PRIOR on a retained bank, equal to their first pass bit for bit, "
                  "PRIOR at LLR scale 0 refused")
    failures += await chain_problems(env)
    env.finish(*failures)


# BIT-EXACT MMSE PASSES
def mmse_exact_chain(build, index, qam, llr_scale, pkt_id):
    """A first pass with random priors and KEEP, then repasses with the other kinds.

    Each repass takes the next LLR scale, and every second one receives the vectors again
    with new noise.
    """
    streams = len(qam)
    rng = random.Random(70 + index)
    first = mmse_prior_packet(f"mmse-exact-{index}", pkt_id, build, streams=streams, qam=qam,
                              num_rx=rng.randint(streams, build.num_rx), num_sc=16, num_sym=2,
                              snr_db=rng.choice([12.0, 22.0, 32.0]), rho=rng.choice([0.0, 0.7]),
                              llr_scale=llr_scale, keep=True, model=False)
    first.junk_seed = 200 + index
    with_priors(first, prior_values("random", first, f"mmse-exact-{index}-random"))
    chain = [first]
    kinds = ("agreeing", "disagreeing", "saturated", "decoder")
    for step, kind in enumerate(kinds):
        scale = EXACT_SCALES[(EXACT_SCALES.index(llr_scale) + step + 1) % len(EXACT_SCALES)]
        repass = make_repass(first, pkt_id + 1 + step, keep=step < len(kinds) - 1, prior=True,
                             llr_scale=scale,
                             vector_seed=300 + 10 * index + step if step % 2 else None,
                             model=False)
        repass.priors = prior_values(kind, repass, f"mmse-exact-{index}-{kind}")
        repass.junk_seed = 250 + index
        chain.append(packets.run_model(repass))
    return chain, ("random",) + kinds


@cocotb.test()
async def mmse_prior_bit_exact(dut):
    env = await start_chains(dut, 57)
    build = build_of(env)
    env.set_output_pause(random_gaps(random.Random(157), 0.2))
    env.set_input_gaps(prior=random_gaps(random.Random(257), 0.1))
    shapes = [(qam, scale) for qam, scale in MMSE_EXACT_CHAINS if len(qam) <= build.num_streams]
    chains = [mmse_exact_chain(build, index, qam, scale, 10 + 10 * index)
              for index, (qam, scale) in enumerate(shapes)]

    # First passes with PRIOR that retain nothing, saturated and decoder-like
    lone = []
    for index, kind in enumerate(("saturated", "decoder")):
        packet = mmse_prior_packet(f"mmse-exact-lone-{kind}", 200 + index, build,
                                   qam=[5] * build.num_streams, num_sc=24, num_sym=2,
                                   snr_db=35.0, model=False)
        lone.append(with_priors(packet, prior_values(kind, packet, f"mmse-lone-{kind}")))

    sent = []
    for chain, _ in chains:
        await wait_for_slot(env)
        for packet in chain:
            await env.submit(packet)
        sent += chain
    for packet in lone:
        await env.submit(packet)
    sent += lone
    await env.wait_records(budget(sent, slowdown=2))

    # A lone stream has no interference to cancel, so its records must not move
    failures = []
    moved = {}
    for chain, kinds in chains:
        for packet, kind in zip(chain, kinds):
            differs = [r.llrs for r in without_priors(packet)] != [r.llrs for r in packet.records]
            if packet.num_streams == 1:
                if differs:
                    failures.append(f"model: one-stream pass {packet.pkt_id} with {kind} priors "
                                    "differs from the same pass without them")
                continue
            count, total = moved.get(kind, (0, 0))
            moved[kind] = (count + differs, total + 1)
    failures += [f"no MMSE pass with {kind} priors differs from the same pass without them"
                 for kind, (count, _) in moved.items() if not count]
    dut._log.info(f"RESULT: MMSE passes with priors bit-exact: {len(sent)} passes, "
                  f"{sum(p.vectors for p in sent)} records, {len(chains)} chains of 1 to "
                  f"{max(len(qam) for qam, _ in shapes)} streams and 2 lone first passes; "
                  "passes of 2 or more streams whose records differ from the same pass without "
                  "priors: " + ", ".join(f"{kind} {count} of {total}"
                                         for kind, (count, total) in moved.items()))
    failures += await chain_problems(env)
    env.finish(*failures)


# MMSE ACCURACY WITH PRIORS
def float_prior_mmse(packet):
    """Float64 MMSE with priors: unbiased estimates and per-vector SINR (sym, sc, streams)."""
    link = packet.link
    return theory.mmse_with_priors(link.h_quantized(), link.y_quantized(), link.noise_quantized(),
                                   packet.effective_priors(), link.qam, packet.llr_scale)


def prior_accuracy_of(packet, rtl_estimates, rtl_llrs):
    """SINR gap per stream in dB, hard-decision agreement and vectors off the bit-true model."""
    link = packet.link
    streams = packet.num_streams
    shape = (packet.num_sym, packet.num_sc, streams)
    codes = np.asarray(rtl_estimates)[:, :streams].reshape(shape)
    exact = packets.model_estimates(packet)[..., :streams]
    differ = int(np.count_nonzero(np.any(codes != exact, axis=-1)))
    est = codes / 2.0 ** formats.EST_FRAC
    float_est, float_sinr = float_prior_mmse(packet)
    gap = sinr_db(float_est, link.x) - sinr_db(est, link.x)
    float_llrs = theory.maxlog_record(float_est, float_sinr, link.qam)
    hard = theory.hard_bits(np.asarray(rtl_llrs).reshape(float_llrs.shape))
    confident = np.abs(float_llrs) > CONFIDENT
    agree = np.count_nonzero(hard[confident] == theory.hard_bits(float_llrs)[confident])
    return gap, int(agree), int(np.count_nonzero(confident)), differ


@cocotb.test()
async def mmse_prior_accuracy(dut):
    env = await start_chains(dut, 58)
    build = build_of(env)
    env.set_output_pause(never())
    store = []
    cocotb.start_soon(collect_estimates(env, store))
    num_sc = 250 if build.max_sc >= 250 else 200
    num_sym = 2000 // num_sc
    points = [(snr, rho) for rho in (0.0, 0.7) for snr in MMSE_ACCURACY_SNR_DB]
    packet_list = []
    for index, (snr, rho) in enumerate(points):
        packet = mmse_prior_packet(f"mmse-prior-accuracy-{snr}-{rho}", 100 + index, build,
                                   num_sc=num_sc, num_sym=num_sym, snr_db=float(snr), rho=rho,
                                   model=False)
        packet_list.append(with_priors(packet, decoder_priors(
            packet, f"mmse-prior-accuracy-{index}", RELIABILITIES)))
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list))

    labels = []
    for (snr, rho), packet in zip(points, packet_list):
        channel = "iid" if rho == 0 else f"rho {rho}"
        labels.append((f"{channel} {snr} dB",
                       f"MMSE with priors {packet.num_streams}x{packet.num_rx} {channel} {snr} dB"))
    failures, worst_gap, worst_share = mmse_prior_grades(env, store, packet_list, labels)
    dut._log.info(f"RESULT: MMSE with priors over {len(points)} points: worst SINR gap "
                  f"{worst_gap:.3f} dB, worst hard-decision agreement {worst_share:.3f}%")
    failures += await chain_problems(env)
    env.finish(*failures)


def mmse_prior_grades(env, store, packet_list, labels):
    """Grade each MMSE prior packet against float64 MMSE with the same priors.

    store holds the estimates of every packet in turn, and labels gives each packet's name in
    the failures and the head of its RESULT line. Returns the failures, the worst SINR gap and
    the worst hard-decision agreement.
    """
    failures = []
    offset = 0
    worst_gap, worst_share = 0.0, 100.0
    for (label, head), packet in zip(labels, packet_list):
        rtl_estimates = store[offset:offset + packet.vectors]
        offset += packet.vectors
        gap, agree, confident, differ = prior_accuracy_of(packet, rtl_estimates,
                                                          arrival(env, packet))
        worst = int(np.argmax(np.abs(gap)))
        share = 100.0 * agree / confident
        worst_gap, worst_share = max(worst_gap, abs(gap[worst])), min(worst_share, share)
        env.dut._log.info(f"RESULT: {head}: SINR gap to float64 MMSE with priors max "
                          f"{abs(gap[worst]):.3f} dB (stream {worst}), hard decisions agree on "
                          f"{share:.3f}% of {confident} bits with |LLR| > {CONFIDENT:g}, "
                          f"estimates off the bit-true model in {differ} of {packet.vectors} "
                          "vectors")
        if abs(gap[worst]) > MMSE_SINR_GAP_DB:
            failures.append(f"{label}: SINR gap {gap[worst]:.3f} dB")
        if share < MMSE_AGREEMENT:
            failures.append(f"{label}: hard-decision agreement {share:.3f}%")
        if differ:
            failures.append(f"{label}: {differ} vectors with estimates off the model")
    if len(store) != offset:
        failures.append(f"{len(store)} estimates for {offset} vectors")
    return failures, worst_gap, worst_share



# Kinds of prior that the accuracy test above leaves to the bit-exact tests
MMSE_KINDS = ("random", "agreeing", "disagreeing", "saturated")
MMSE_KIND_SNR_DB = (10, 25, 35)


@cocotb.test()
async def mmse_prior_kinds_accuracy(dut):
    env = await start_chains(dut, 60)
    build = build_of(env)
    env.set_output_pause(never())
    store = []
    cocotb.start_soon(collect_estimates(env, store))
    num_sc = 250 if build.max_sc >= 250 else 200
    num_sym = 1000 // num_sc
    points = [(kind, snr, rho) for kind in MMSE_KINDS for rho in (0.0, 0.7) for snr in MMSE_KIND_SNR_DB]
    packet_list = []
    for index, (kind, snr, rho) in enumerate(points):
        name = f"mmse-prior-kinds-{kind}-{snr}-{rho}"
        packet = mmse_prior_packet(name, 100 + index, build, num_sc=num_sc, num_sym=num_sym,
                                   snr_db=float(snr), rho=rho, model=False)
        packet_list.append(with_priors(packet, prior_values(kind, packet, name)))
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list))

    labels = []
    for (kind, snr, rho), packet in zip(points, packet_list):
        label = f"{kind} priors, {'iid' if rho == 0 else f'rho {rho}'} {snr} dB"
        labels.append((label, f"MMSE with {label}, {packet.num_streams}x{packet.num_rx}"))
    failures, worst_gap, worst_share = mmse_prior_grades(env, store, packet_list, labels)
    dut._log.info(f"RESULT: MMSE with {', '.join(MMSE_KINDS)} priors over {len(points)} points: worst "
                  f"SINR gap {worst_gap:.3f} dB, worst hard-decision agreement {worst_share:.3f}%")
    failures += await chain_problems(env)
    env.finish(*failures)


# MMSE THROUGHPUT WITH PRIORS
@cocotb.test()
async def mmse_prior_throughput(dut):
    env = await start_chains(dut, 59)
    build = build_of(env)
    env.scoreboard.keep = False
    streams = build.num_streams

    def rate_packet(index, num_sc, num_sym, **options):
        packet = mmse_prior_packet(f"mmse-prior-rate-{index}", 80 + index, build,
                                   qam=[5] * streams, num_sc=num_sc, num_sym=num_sym,
                                   snr_db=30.0, model=False, **options)
        return with_priors(packet, priors.random_priors(
            f"mmse-prior-rate-{index}", (num_sym, num_sc, packet.llr_count)))

    # Five symbols of the largest packet outlast the next packet's preprocessing. The repass
    # follows another packet, as in a detection and decoding loop, so its bank is retained
    # well before it is taken.
    num_sc, num_sym = build.max_sc, 5
    first = rate_packet(0, num_sc, num_sym, keep=True)
    beats = prior_beats_per_record(first)
    repass = make_repass(first, 82, prior=True, priors=priors.random_priors(
        "mmse-prior-rate-repass", (num_sym, num_sc, first.llr_count)))
    packet_list = [first, rate_packet(1, num_sc, num_sym), repass,
                   rate_packet(3, num_sc, num_sym), rate_packet(4, num_sc, num_sym)]
    env.set_output_pause(never())
    watch = Handshakes(dut)
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list))
    watch.stop()
    interval, gaps = watch.interval(), watch.output_gaps(MMSE_PERIOD)
    early = watch.early_vectors(beats)
    dut._log.info(f"RESULT: MMSE with priors at {streams} streams of 1024-QAM ({beats} prior "
                  f"beats a record): {interval:.4f} cycles per vector over {len(watch.vec)} "
                  f"vectors in {len(packet_list)} packets, {sum(gaps)} output stall cycles in "
                  f"{len(gaps)} gaps")
    failures = []
    if interval > MMSE_PERIOD:
        failures.append(f"{interval:.3f} cycles per vector, target {MMSE_PERIOD}")
    if gaps:
        failures.append("output gaps (record, packet before, packet after, cycles) "
                        f"{watch.gap_places(MMSE_PERIOD)[:10]}")
    if len(watch.prior) != beats * len(watch.vec) or early:
        failures.append(f"{len(watch.prior)} prior beats for {len(watch.vec)} vectors, "
                        f"{len(early)} vectors taken before their priors")
    failures += await chain_problems(env)

    # A repass right behind its own first pass is ready only once the sequencer has released
    # the bank after the last state read, so the cycles lost there are reported alone
    first = rate_packet(5, 64, 2, keep=True)
    own = [first, make_repass(first, 86, prior=True, priors=priors.random_priors(
        "mmse-prior-rate-own", (2, 64, first.llr_count)))]
    watch = Handshakes(dut)
    for packet in own:
        await env.submit(packet)
    await env.wait_records(budget(own))
    watch.stop()
    dut._log.info("RESULT: MMSE with priors, a repass right behind its own first pass: "
                  f"{sum(watch.output_gaps(MMSE_PERIOD))} output stall cycles at the boundary, "
                  f"no target")
    failures += await chain_problems(env)

    # Backpressure and a gappy prior stream
    first = rate_packet(7, 64, 4, keep=True)
    chain = [first] + [make_repass(first, 88 + step, keep=step == 0, prior=True,
                                   priors=priors.random_priors(f"mmse-prior-rate-gaps-{step}",
                                                               (4, 64, first.llr_count)))
                       for step in range(2)]
    rng = random.Random(159)
    env.set_output_pause(long_holds(rng, 0.3, 300))
    env.set_input_gaps(prior=long_holds(rng, 0.3, 200, period=1000))
    watch = Handshakes(dut)
    for packet in chain:
        await env.submit(packet)
    await env.wait_records(budget(chain, slowdown=4))
    watch.stop()
    early = watch.early_vectors(beats)
    dut._log.info(f"RESULT: MMSE with priors under output backpressure and prior gaps: "
                  f"{watch.interval():.3f} cycles per vector over {len(watch.vec)} vectors, "
                  f"{watch.vec_held} cycles with a vector held back, {watch.vec_starved} of them "
                  f"with no prior beat offered, {len(early)} vectors taken before their priors")
    if early:
        failures.append(f"under gaps, vectors {early[:5]} taken before their prior records")
    if not watch.vec_starved:
        failures.append("the vector stream never stalled while the prior stream was idle")
    failures += await chain_problems(env)
    env.finish(*failures)


# RUNNERS
PRIOR_TESTS = cocotb_tests(__file__)


@pytest.mark.parametrize("testcase", PRIOR_TESTS)
def test_prior_large(testcase):
    run_build(LARGE, "large", testcase, module="top.test_prior")


@pytest.mark.parametrize("testcase", PRIOR_TESTS)
def test_prior_small(testcase):
    run_build(SMALL, "small", testcase, module="top.test_prior")
