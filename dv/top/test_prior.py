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
from top.test_top import build_of, run_build, start

drsd = gmd_model.drsd
priors = gmd_model.priors
formats = gmd_model.formats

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

    def stop(self):
        self.task.cancel()

    def interval(self):
        return (self.vec[-1] - self.vec[0]) / (len(self.vec) - 1)

    def output_gaps(self):
        return [b - a - DRSD_PERIOD for a, b in zip(self.ends, self.ends[1:])
                if b - a > DRSD_PERIOD]

    def early_vectors(self):
        """Vectors taken before their prior record, each record being one beat."""
        return [index for index, (vec, prior) in enumerate(zip(self.vec, self.prior))
                if vec < prior]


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

    # MMSE: zero priors on a first pass and on a repass give the records of the same passes
    # without PRIOR, from the model's plain runs, and a plain repass
    linear = mmse_packet("prior-zero-mmse", 10, build, num_sc=24, num_sym=2, snr_db=25.0,
                         keep=True)
    zero_first = mmse_packet("prior-zero-mmse-prior", 11, build, num_sc=8, num_sym=1)
    with_priors(zero_first, np.zeros((1, 8, zero_first.llr_count), dtype=np.int64), model=False)
    await env.submit(zero_first)
    await wait_for_slot(env)
    await env.submit(linear)
    zero_repass = make_repass(linear, 12, keep=True)
    with_priors(zero_repass, np.zeros((2, 24, zero_repass.llr_count), dtype=np.int64),
                model=False)
    await env.submit(zero_repass)
    again = make_repass(linear, 13)
    await env.submit(again)

    # A DRSD pass with PRIOR at LLR scale 0
    scale_zero = drsd_packet("prior-zero-scale", 14, build, num_sc=8, num_sym=1, model=False)
    with_priors(scale_zero, np.zeros((1, 8, scale_zero.llr_count), dtype=np.int64), model=False)
    scale_zero.llr_scale = 0
    await env.submit(scale_zero, expect_refusal="DESC_ERR")

    await env.wait_records(budget([zero_first, linear, zero_repass, again]))
    text = same_llrs(env, again, linear)
    if text:
        failures.append(f"MMSE repass against its first pass: {text}")
    text = same_llrs(env, zero_repass, linear)
    if text:
        failures.append(f"MMSE zero-prior repass against its first pass: {text}")
    dut._log.info(f"RESULT: zero priors: {len(passes) - 2} DRSD repasses equal to their first "
                  "passes, MMSE zero-prior first pass and repass equal to plain passes, "
                  "MMSE repass equal")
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


# RUNNERS
PRIOR_TESTS = cocotb_tests(__file__)


@pytest.mark.parametrize("testcase", PRIOR_TESTS)
def test_prior_large(testcase):
    run_build(LARGE, "large", testcase, module="top.test_prior")


@pytest.mark.parametrize("testcase", PRIOR_TESTS)
def test_prior_small(testcase):
    run_build(SMALL, "small", testcase, module="top.test_prior")
