import dataclasses
import os
import random

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

from common.runner import cocotb_tests
from top import packets
from top.env import long_holds, random_gaps
from top.packets import (LARGE, MODE_DRSD, MODE_MMSE, SMALL, Packet, gmd_model, make_repass,
                         run_model, with_priors)
from top.scoreboard import QUEUED
from top.test_chain import settle
from top.test_pair import (EDGE_LEVEL, PAIR_MAX_STREAMS, budget, differing_records, drsd_packet,
                           edge_bits, mmse_packet, pair_packet)
from top.test_prior import chain_problems, prior_values, start_chains, wait_for_slot
from top.test_top import build_of, run_build

channels = gmd_model.channels
drsd = gmd_model.drsd
drsd_pair = gmd_model.drsd_pair

# Seed of the soak, GMD_SOAK_SEED to reproduce another
SOAK_SEED = int(os.environ.get("GMD_SOAK_SEED", "1"))
SOAK_ROUNDS = 2
SOAK_ROUNDS_LONG = 8
ROUND_STEPS = 14  # first passes and chains per round

# ILL_SHIFT of each round in turn, the reset value first
ROUND_SHIFTS = (10, 2, 3, 4)
PRIOR_KINDS = ("random", "agreeing", "disagreeing", "saturated", "decoder")
LLR_SCALES = (1, 16, 40, 255)
SUBCARRIERS = (8, 12, 16, 24, 32)
HOLD_SETTLE = 300  # cycles with the vector stream held before an abort or a release

# Far-outside packets
FAR_SNR_DB = 5.0
FAR_UNDERREPORT_DB = 20.0  # the noise beat claims this much less noise than the channel has
FAR_LEVEL = 9  # grid units, two levels beyond the last point of 64-QAM
FAR_SHARE = 0.25  # of the layer-3 estimates, on either axis

ZERO_EVERY = 3  # every third subcarrier has an all-zero channel


# STIMULUS
def random_shape(rng, build, kind):
    if kind == "MMSE":
        streams = rng.randint(1, build.num_streams)
        qam = [rng.randint(1, 5) for _ in range(streams)]
    else:
        streams = rng.randint(2, PAIR_MAX_STREAMS)
        qam = [rng.randint(1, 3) for _ in range(streams)]
    return qam


def random_first_pass(rng, build, pkt_id, kind, shift, keep=False):
    qam = random_shape(rng, build, kind)
    # Square channels half of the time, whose noise enhancement a low ILL_SHIFT flags
    num_rx = len(qam) if rng.random() < 0.5 else rng.randint(len(qam), build.num_rx)
    options = dict(num_rx=num_rx, num_sc=rng.choice(SUBCARRIERS),
                   num_sym=rng.randint(1, 2), snr_db=rng.uniform(8.0, 32.0),
                   rho=rng.choice([0.0, 0.7]), llr_scale=rng.choice(LLR_SCALES),
                   ill_shift=shift, keep=keep, model=False)
    name = f"pair-soak-{SOAK_SEED}-{pkt_id}-{rng.getrandbits(24)}"
    if kind == "MMSE":
        packet = mmse_packet(name, pkt_id, build, qam, **options)
    elif kind == "DRSD":
        packet = drsd_packet(name, pkt_id, build, qam, counter_hyp=rng.randint(0, 1), **options)
    else:
        packet = pair_packet(name, pkt_id, build, qam, counter_hyp=rng.randint(0, 1), **options)
    packet.junk_seed = rng.getrandbits(16)
    packet.prior_kind = None
    if rng.random() < 0.4:
        packet.prior_kind = rng.choice(PRIOR_KINDS)
        with_priors(packet, prior_values(packet.prior_kind, packet,
                                         f"{name}-{packet.prior_kind}"), model=False)
    return run_model(packet)


def random_repass(rng, first, pkt_id, keep):
    options = dict(keep=keep, llr_scale=rng.choice(LLR_SCALES), model=False,
                   counter_hyp=rng.randint(0, 1) if first.mode == MODE_DRSD else None,
                   num_sym=rng.randint(1, first.num_sym),
                   vector_seed=rng.getrandbits(16) if rng.random() < 0.5 else None)
    repass = make_repass(first, pkt_id, prior=rng.random() < 0.75, **options)
    repass.prior_kind = None
    if repass.prior:
        repass.prior_kind = rng.choice(PRIOR_KINDS)
        repass.priors = prior_values(repass.prior_kind, repass,
                                     f"pair-soak-{pkt_id}-{rng.getrandbits(24)}")
    repass.junk_seed = rng.getrandbits(16)
    return run_model(repass)


def random_kind(rng):
    return rng.choices(("PAIR", "DRSD", "MMSE"), weights=(2, 1, 1))[0]


@dataclasses.dataclass
class Step:
    action: str  # push, release, abort_det or abort_pre
    packet: Packet = None
    chain_id: int = None
    share: float = 0.5  # where in the victim's stream the abort lands


def round_steps(rng, build, shift, pkt_ids):
    """A random sequence of pushes, releases and aborts that the registers section accepts.

    At most two chains are open and at most one of them has its end still to come, so every
    first pass is accepted. A chain ends with a repass without KEEP or a release, and every
    round has a release and one or two aborts.
    """
    steps = []
    ends = []  # index of every chain's end step
    open_chain = None  # (first pass, repasses left, ends by release)

    def end_chain():
        nonlocal open_chain
        first, _, by_release = open_chain
        ends.append(len(steps))
        if by_release:
            steps.append(Step("release", chain_id=first.pkt_id))
        else:
            steps.append(Step("push", random_repass(rng, first, next(pkt_ids), keep=False)))
        open_chain = None

    for _ in range(ROUND_STEPS):
        roll = rng.random()
        if open_chain is not None and roll < 0.4:
            first, left, by_release = open_chain
            if left:
                steps.append(Step("push", random_repass(rng, first, next(pkt_ids), keep=True)))
                open_chain = (first, left - 1, by_release)
            else:
                end_chain()
            continue
        if open_chain is None and roll < 0.6:
            first = random_first_pass(rng, build, next(pkt_ids), random_kind(rng), shift,
                                      keep=True)
            steps.append(Step("push", first))
            open_chain = (first, rng.randint(1, 3), rng.random() < 0.35)
            continue
        steps.append(Step("push", random_first_pass(rng, build, next(pkt_ids),
                                                    random_kind(rng), shift)))
    if open_chain is not None:
        first, left, by_release = open_chain
        for _ in range(left):
            steps.append(Step("push", random_repass(rng, first, next(pkt_ids), keep=True)))
        end_chain()

    # A chain that ends by a repass ends by a release instead, which is as legal
    if ends and not any(steps[index].action == "release" for index in ends):
        index = rng.choice(ends)
        steps[index] = Step("release", chain_id=steps[index].packet.source_id)

    # Saturated priors in every round, on a pair pass where there is one
    pushed = [step.packet for step in steps if step.action == "push"]
    if not any(packet.prior_kind == "saturated" for packet in pushed):
        chosen = rng.choice([packet for packet in pushed if packet.pair] or pushed)
        chosen.prior = True
        chosen.prior_kind = "saturated"
        chosen.priors = prior_values("saturated", chosen, f"pair-soak-{chosen.pkt_id}-saturated")
        run_model(chosen)

    # Aborts right behind their victims, which are first passes outside chains
    victims = [step for step in steps if step.action == "push" and not step.packet.keep
               and not step.packet.repass and step.packet.vectors >= 16]
    for victim in rng.sample(victims, min(len(victims), rng.randint(1, 2))):
        stage = rng.choice(("abort_det", "abort_pre"))
        steps.insert(steps.index(victim) + 1, Step(stage, victim.packet,
                                                   share=rng.uniform(0.25, 0.75)))
    return steps


def packet_ids():
    """IDs 1 to 255 in turn. A round holds fewer, so no ID is outstanding twice."""
    while True:
        yield from range(1, 256)


def flag_differences(packet, records):
    """Subcarriers whose ill bit in a pair pass's records differs from the one-stream form.

    Both forms flag on the inverter's rule and the DRSD floor, and differ only by a clamped
    pivot, which no channel of the soak comes near.
    """
    other = run_model(dataclasses.replace(packet, pair=False, records=[]))
    return sorted({record.sc for record in records
                   if not record.erasure and record.ill != bool(other.ill[record.sc])})


# HOLDS
def erase_expected(packet):
    """Turn a pass's expected records into erasures in place, also those already queued."""
    for record in packet.records:
        record.llrs = (0,) * len(record.llrs)
        record.ill = False
        record.erasure = True


async def records_out(env, limit=200000):
    """Wait until every vector taken has its record at the output."""
    for _ in range(limit // 16):
        if env.scoreboard.received >= env.vectors_taken:
            return
        await ClockCycles(env.dut.clk, 16)
    raise AssertionError(f"{env.vectors_taken} vectors taken, {env.scoreboard.received} records")


async def passes_done(env, limit=400000):
    """Wait until every pass pushed so far has completed and its channel stream is in.

    A chain's first pass is pushed only then, so it takes the bank that the block takes. The
    model frees a bank at the last record and the block at the last state read, and with two
    frees close together the two can pick different banks for a waiting pass. A pass drained
    by ABORT.PRE completes before its channel stream ends, and the block frees its bank only
    some cycles after the last beat, so the wait covers the channel stream too.
    """
    for _ in range(limit // 32):
        env.chains.channel_taken(env.chan_taken)
        env.chains.advance(env.vectors_taken)
        if not env.chains.passes and env.chan_taken >= env.chains.chan_claimed:
            await settle(env, HOLD_SETTLE)
            return
        await ClockCycles(env.dut.clk, 32)
    raise AssertionError(f"passes {[item.pkt_id for item in env.chains.passes]} never completed")


async def model_started(env, item, limit=200000):
    """Wait until the chain model has started a pass whose channel beats the block takes.

    The model frees a bank at the last record of the pass before, which under output holds
    can come long after the block has started the next pass in it.
    """
    for _ in range(limit // 16):
        env.chains.channel_taken(env.chan_taken)
        env.chains.advance(env.vectors_taken)
        if item.state != QUEUED:
            return
        await ClockCycles(env.dut.clk, 16)
    raise AssertionError(f"the chain model never started {item.pkt_id}")


async def hold_at(env, source, count_attribute, target, limit=400000):
    """Stop a source once the handshake count reaches target, overriding its gaps."""
    for _ in range(limit):
        if getattr(env, count_attribute) >= target:
            break
        await RisingEdge(env.dut.clk)
    else:
        raise AssertionError(f"{count_attribute} stuck at {getattr(env, count_attribute)}, "
                             f"waiting for {target}")
    source.set_pause_generator(None)
    source.pause = True


def resume(source, gaps):
    source.pause = False
    source.set_pause_generator(gaps)


async def held_release(env, gaps, chain_id, sent):
    """Release a chain with the vector stream held, so the chain model sees what the block sees.

    The chain model moves a bank at the last record of a pass, and the block at its last state
    read, so the release waits until every vector taken has its record, to avoid judging it
    on banks the block has already moved. Every pass the model then turns into a drain is
    expected as erasures.
    """
    env.vec.set_pause_generator(None)
    env.vec.pause = True
    await settle(env, HOLD_SETTLE)
    await records_out(env)
    await settle(env, HOLD_SETTLE)
    answer = await env.release(chain_id)
    drains = [item.pkt_id for item in env.chains.passes if item.drained]
    for packet in sent:
        if packet.pkt_id in drains and not packet.records[0].erasure:
            erase_expected(packet)
    resume(env.vec, gaps["vec"])
    return answer


async def held_abort(env, gaps, step):
    """ABORT.DET with the victim's vectors held part way, or ABORT.PRE with its channel held."""
    item = env.chains.outstanding(step.packet.pkt_id)
    assert item is not None, f"victim {step.packet.pkt_id} is not outstanding"
    if step.action == "abort_det":
        target = item.vec_start + max(2, int(step.share * item.vectors))
        step.packet.set_erasable()
        await hold_at(env, env.vec, "vectors_taken", target)
        await settle(env, HOLD_SETTLE)
        await records_out(env)
        answer = await env.abort(step.packet.pkt_id, "DET")
        resume(env.vec, gaps["vec"])
    else:
        target = item.chan_start + 1 + int(step.share * (item.chan_end - item.chan_start - 1))
        await hold_at(env, env.chan, "chan_taken", target)
        await model_started(env, item)
        await settle(env, 50)
        answer = await env.abort(step.packet.pkt_id, "PRE")
        if answer == "ABORTED":
            erase_expected(step.packet)
        resume(env.chan, gaps["chan"])
    return answer


# SOAK
def kind_of(packet):
    if packet.mode == MODE_MMSE:
        return "MMSE"
    return "PAIR" if packet.pair else "DRSD"


def round_gaps(rng):
    gaps = {name: random_gaps(random.Random(rng.getrandbits(32)), rng.choice((0.0, 0.05, 0.2)))
            for name in ("chan", "vec", "prior")}
    output = rng.choice(("gaps", "holds"))
    seed = random.Random(rng.getrandbits(32))
    if output == "gaps":
        gaps["llr"] = random_gaps(seed, rng.choice((0.1, 0.3, 0.5)))
    else:
        gaps["llr"] = long_holds(seed, 0.1, rng.choice((200, 800)))
    return gaps


@cocotb.test()
async def pair_soak(dut):
    env = await start_chains(dut, 81)

    # The chain model learns the channel beats taken only when asked. A first pass drained by
    # ABORT.PRE frees its bank at its last beat, so the model is brought up to date before
    # each record, or the next pass's first record would find it still waiting for a bank.
    env.scoreboard.listeners.insert(0, lambda record: env.chains.channel_taken(env.chan_taken))
    build = build_of(env)
    rng = random.Random(SOAK_SEED)
    rounds = SOAK_ROUNDS_LONG if env.long else SOAK_ROUNDS
    pkt_ids = packet_ids()
    failures = []
    totals = {"passes": 0, "records": 0, "pair records": 0, "moved": 0, "flagged pair": 0,
              "pair with priors": 0, "saturated": 0, "repasses": 0, "releases": 0, "aborts": 0}
    transitions = set()

    for index in range(rounds):
        shift = ROUND_SHIFTS[index % len(ROUND_SHIFTS)]
        steps = round_steps(rng, build, shift, pkt_ids)
        gaps = round_gaps(rng)
        await env.write("CONFIG", ILL_SHIFT=shift)
        env.set_input_gaps(gaps["chan"], gaps["vec"], gaps["prior"])
        env.set_output_pause(gaps["llr"])

        sent = []
        victims = []
        for step in steps:
            if step.action == "push":
                if step.packet.keep and not step.packet.repass:
                    await passes_done(env)
                    await wait_for_slot(env)
                await env.submit(step.packet)
                sent.append(step.packet)
            elif step.action == "release":
                answer = await held_release(env, gaps, step.chain_id, sent)
                if answer != "RELEASED":
                    failures.append(f"round {index}: release of chain {step.chain_id} {answer}")
                totals["releases"] += 1
            else:
                answer = await held_abort(env, gaps, step)
                if answer != "ABORTED":
                    failures.append(f"round {index}: {step.action} of {step.packet.pkt_id} "
                                    f"{answer}")
                victims.append(step)
                totals["aborts"] += 1
        await env.wait_records(budget(sent, slowdown=4))
        await settle(env, 200)
        problems = await chain_problems(env)

        # An ABORT.DET part way leaves records before the hit and erasures after it
        for step in victims:
            tally = env.scoreboard.tally[step.packet.pkt_id]
            if step.action == "abort_det" and not 0 < tally.erasures < step.packet.vectors:
                problems.append(f"{tally.erasures} erasures of {step.packet.vectors} after "
                                f"ABORT.DET of {step.packet.pkt_id} part way")
        failures += [f"round {index} (seed {SOAK_SEED}): {text}" for text in problems]

        # Stimulus reached, from the model and from the records that came out
        pairs = [packet for packet in sent if packet.pair]
        kept = env.scoreboard.kept
        totals["passes"] += len(sent)
        totals["records"] += sum(packet.vectors for packet in sent)
        totals["pair records"] += sum(packet.vectors for packet in pairs)
        totals["moved"] += sum(differing_records(packet) for packet in pairs)
        totals["flagged pair"] += sum(record.ill and not record.erasure
                                      for packet in pairs
                                      for record in kept.get(packet.pkt_id, []))
        for packet in pairs:
            if packet.repass:
                continue
            differ = flag_differences(packet, kept.get(packet.pkt_id, []))
            if differ:
                failures.append(f"round {index}: pair packet {packet.pkt_id} flags subcarriers "
                                f"{differ[:8]} unlike its one-stream form")
        totals["pair with priors"] += sum(packet.prior for packet in pairs)
        totals["saturated"] += sum(packet.prior_kind == "saturated" for packet in sent)
        totals["repasses"] += sum(packet.repass for packet in sent)
        transitions |= {(kind_of(a), kind_of(b)) for a, b in zip(sent, sent[1:])
                        if kind_of(a) != kind_of(b)}
        env.scoreboard.kept.clear()
        env.scoreboard.tally.clear()
        dut._log.info(f"RESULT: pair soak seed {SOAK_SEED} round {index}, ILL_SHIFT {shift}: "
                      f"{len(sent)} passes, {env.scoreboard.summary()}")

    dut._log.info("RESULT: pair soak: " + ", ".join(f"{value} {name}"
                                                    for name, value in totals.items())
                  + ", changes of kind " + " ".join(f"{a}-{b}" for a, b in sorted(transitions)))
    for name in totals:
        if not totals[name]:
            failures.append(f"the soak had no {name}, the stimulus missed it")
    if not any("PAIR" in change for change in transitions):
        failures.append("no pair pass next to a pass of another kind")
    env.finish(*failures)


# FAR OUTSIDE THE CONSTELLATION
def far_packet(name, pkt_id, build, streams, counter_hyp, underreport_db):
    """64-QAM pair packet of the build's largest size, every point on an edge of the grid.

    The channel is square, to keep the noise enhancement of the small build in the large one.
    The noise beat claims underreport_db less noise than the channel adds, so lambda stays
    small and the estimates spread far beyond the grid instead of shrinking towards it.
    """
    num_sc = build.max_sc
    rng = channels.generator(name)
    h = channels.channel_matrices(rng, num_sc, streams, streams)
    noise = np.full(streams, streams * 10.0 ** (-FAR_SNR_DB / 10))
    bits = edge_bits(name, 1, num_sc, streams)
    link = packets.link_from_channel(name, h, noise, [3] * streams, 1, bits=bits)
    claimed = np.floor(link.noise_port * 10.0 ** (-underreport_db / 10))
    link = dataclasses.replace(link, noise_port=claimed.astype(np.int64))
    packet = Packet(pkt_id, link, build, mode=MODE_DRSD, counter_hyp=counter_hyp, pair=True)
    packet.junk_seed = pkt_id
    return run_model(packet)


def far_estimates(packet):
    """Layer-3 estimate in grid units and the candidate count of every pair rotation."""
    build = packet.build
    found = []
    for sc in range(packet.num_sc):
        state = drsd.unpack_state(*packet.words[sc], build.num_rx)
        y = np.zeros((build.num_rx, 2), dtype=np.int64)
        y[:packet.num_rx] = packet.link.y_port[0, sc]
        for rot in drsd_pair.front_pair(state, y, packet.qam, packet.num_streams):
            gain = rot["g"][3]
            if gain <= 0:
                continue
            cands, _ = drsd_pair.candidate_pairs(rot, 3, 3, packet.counter_hyp)
            found.append((rot["z"][3][0] / gain, rot["z"][3][1] / gain, len(cands)))
    return np.array(found)


@cocotb.test()
async def pair_far_outside(dut):
    env = await start_chains(dut, 82)
    build = build_of(env)
    env.set_output_pause(random_gaps(random.Random(182), 0.2))
    shapes = [(PAIR_MAX_STREAMS, 1, FAR_UNDERREPORT_DB)]
    if env.long:
        shapes += [(3, 0, FAR_UNDERREPORT_DB), (4, 0, 30.0), (2, 1, 0.0)]
    sent = [far_packet(f"pair-far-{index}", 90 + index, build, *shape)
            for index, shape in enumerate(shapes)]
    for packet in sent:
        await env.submit(packet)
    await env.wait_records(budget(sent, slowdown=2))

    failures = []
    for packet, (streams, counter_hyp, underreport) in zip(sent, shapes):
        found = far_estimates(packet)
        level = np.maximum(np.abs(found[:, 0]), np.abs(found[:, 1]))
        far = float(np.mean(level > FAR_LEVEL))
        edge = float(np.mean(level >= EDGE_LEVEL))
        widest = int(found[:, 2].max())
        dut._log.info(f"RESULT: pair far outside, {streams} streams of 64-QAM, COUNTER_HYP "
                      f"{counter_hyp}, noise beat {underreport:.0f} dB low, {packet.num_sc} "
                      f"subcarriers: layer-3 estimates at or beyond level {EDGE_LEVEL} "
                      f"{100 * edge:.1f}%, beyond {FAR_LEVEL} {100 * far:.1f}%, largest "
                      f"{level.max():.1f}, up to {widest} pairs in a rotation, "
                      f"{differing_records(packet)} of {packet.vectors} records differ from "
                      "the one-stream form")
        if underreport and far < FAR_SHARE:
            failures.append(f"packet {packet.pkt_id}: {100 * far:.1f}% of the estimates beyond "
                            f"level {FAR_LEVEL}, the stimulus misses its target")
        if counter_hyp and widest <= 64:
            failures.append(f"packet {packet.pkt_id}: no rotation with a counter-hypothesis")
    failures += await chain_problems(env)
    env.finish(*failures)


# ZERO SUBCARRIERS
def zero_pair_packet(name, pkt_id, build, qam):
    """Pair packet whose every third subcarrier has an all-zero channel, the noise beat at zero."""
    h = channels.channel_matrices(channels.generator(name), 24, build.num_rx, len(qam))
    h[::ZERO_EVERY] = 0.0
    link = packets.link_from_channel(name, h, np.zeros(build.num_rx), qam, 2)
    link.noise_port = np.zeros(build.num_rx, dtype=np.int64)
    return run_model(Packet(pkt_id, link, build, mode=MODE_DRSD, counter_hyp=1, reg_floor=0,
                            pair=True))


@cocotb.test()
async def pair_zero_subcarriers(dut):
    env = await start_chains(dut, 83)
    build = build_of(env)
    env.set_output_pause(random_gaps(random.Random(183), 0.1))
    sent = [zero_pair_packet(f"pair-zero-{index}", 60 + index, build, qam)
            for index, qam in enumerate(([2, 3, 1, 3], [3, 1, 2], [3, 3], [1, 1]))]
    await env.write("REG_FLOOR", 0)
    for packet in sent:
        await env.submit(packet)
    await env.wait_records(budget(sent, slowdown=2))

    # Every pair of a zero subcarrier has the same metric, and COUNTER_HYP fills every
    # partition, so each LLR must be zero whatever the ranking's ties
    failures = []
    for packet in sent:
        zero = np.arange(packet.num_sc) % ZERO_EVERY == 0
        records = env.scoreboard.kept.get(packet.pkt_id, [])
        nonzero = sum(any(record.llrs) for record in records if zero[record.sc])
        flagged = sum(record.ill for record in records if zero[record.sc])
        dut._log.info(f"RESULT: pair zero subcarriers, streams {packet.qam[:packet.num_streams]}:"
                      f" {nonzero} records of zero subcarriers with a nonzero LLR, {flagged} "
                      "flagged")
        if nonzero or flagged:
            failures.append(f"packet {packet.pkt_id}: {nonzero} records of zero subcarriers "
                            f"with a nonzero LLR, {flagged} flagged")
    failures += await chain_problems(env)
    env.finish(*failures)


# RUNNERS
SOAK_TESTS = cocotb_tests(__file__)


@pytest.mark.parametrize("testcase", SOAK_TESTS)
def test_pair_soak_large(testcase):
    run_build(LARGE, "large", testcase, module="top.test_pair_soak")


@pytest.mark.parametrize("testcase", SOAK_TESTS)
def test_pair_soak_small(testcase):
    run_build(SMALL, "small", testcase, module="top.test_pair_soak")
