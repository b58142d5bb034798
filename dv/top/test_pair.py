import dataclasses
import random

import cocotb
import numpy as np
import pytest

from common.runner import cocotb_tests
from top import packets
from top.env import never, random_gaps, trace_rates
from top.packets import (LARGE, MODE_DRSD, MODE_MMSE, SMALL, erasure_records, gmd_model,
                         make_packet, make_repass, with_priors)
from top.scoreboard import field_error
from top.test_chain import (drain_queued_repass, drained, finish, retained_first_pass, settle,
                             state_check)
from top.test_drsd import abort_pre_mid_packet, wait_bank_pair
from top.test_prior import Handshakes, chain_problems, prior_values, start_chains, wait_for_slot
from top.test_top import (BANK_DRAINING, BANK_FILLING, OUTCOME_ABORTED, build_of,
                          completion_problems, hold_after, normal_completion, run_build, start)

channels = gmd_model.channels
constellation = gmd_model.constellation
formats = gmd_model.formats
priors = gmd_model.priors

PAIR_PERIOD = 8  # cycles per vector
DRSD_PERIOD = 4
PRE_PERIOD = 8  # preprocessing cycles per subcarrier
PAIR_MAX_STREAMS = 4
IGNORED_STATUS = ("CMPL_AVAIL", "ILL")

# Bit-exact chains: (qam, COUNTER_HYP, LLR scale, priors of the first pass)
EXACT_CHAINS = (
    ([1, 1], 1, 16, None),
    ([2, 2], 0, 255, "random"),
    ([3, 3], 1, 16, None),
    ([3, 1], 0, 1, "saturated"),
    ([1, 3, 2], 1, 255, None),
    ([3, 3, 3], 0, 16, "random"),
    ([1, 1, 1], 1, 16, None),
    ([3, 3, 3, 3], 1, 16, "random"),
    ([3, 3, 3, 3], 0, 255, None),
    ([2, 3, 1, 3], 1, 1, None),
    ([1, 1, 1, 1], 0, 16, "agreeing"),
    ([2, 2, 2, 2], 1, 255, None),
)
REPASS_KINDS = ("random", "agreeing", "disagreeing", "saturated")
EXACT_SCALES = (1, 16, 255)

# Rate packets: 2 symbols of 1,024 subcarriers, and 1,024 vectors at the least
RATE_SYMBOLS = 2
RATE_VECTORS = 1024
RATE_SNR_DB = 22.0
EDGE_LEVEL = 6  # grid units, the last decision boundary of 64-QAM
EDGE_SHARE = 0.75


# HELPERS
def pair_packet(name, pkt_id, build, qam, counter_hyp=1, **options):
    return make_packet(name, pkt_id, build, num_streams=len(qam), qam=qam, mode=MODE_DRSD,
                       counter_hyp=counter_hyp, pair=True, **options)


def drsd_packet(name, pkt_id, build, qam, counter_hyp=1, **options):
    return make_packet(name, pkt_id, build, num_streams=len(qam), qam=qam, mode=MODE_DRSD,
                       counter_hyp=counter_hyp, **options)


def mmse_packet(name, pkt_id, build, qam, **options):
    return make_packet(name, pkt_id, build, num_streams=len(qam), qam=qam, **options)


def period_of(packet):
    if packet.mode == MODE_MMSE:
        return 4 if packet.llr_count > formats.LLR_LANES else 2
    return PAIR_PERIOD if packet.pair else DRSD_PERIOD


def budget(packet_list, slowdown=1):
    """Cycles for a list of passes of any kind: preprocessing, detection and margin."""
    cycles = 0
    for packet in packet_list:
        if not packet.repass:
            cycles += PRE_PERIOD * packet.num_sc
        cycles += period_of(packet) * packet.vectors + 600
    return slowdown * cycles + 20000


def one_stream_form(packet):
    """Model records of the same pass with PAIR clear."""
    return packets.run_model(dataclasses.replace(packet, pair=False, records=[])).records


def differing_records(packet):
    """Records of a pair pass that differ from the one-stream form of the same pass.

    A pass with none cannot tell pair mode from the other form, so every test that checks
    pair records counts these and fails when it has too few.
    """
    return sum(a.llrs != b.llrs for a, b in zip(packet.records, one_stream_form(packet)))


def pair_form_problems(packet_list):
    if any(differing_records(packet) for packet in packet_list):
        return []
    return [f"no record of packets {[p.pkt_id for p in packet_list]} differs from the "
            "one-stream form"]


async def push_status(env, desc):
    """Stage and push a descriptor, and return the STATUS bits it set, clearing them."""
    await env.write("STATUS", sum(env.map.field("STATUS", name).mask
                                  for name in env.map.reg("STATUS").fields))
    await env.stage_descriptor(desc)
    await env.write("PUSH", 1)
    status = await env.status()
    raised = sorted(name for name, value in status.items()
                    if value and name not in IGNORED_STATUS)
    if raised:
        await env.clear_status(*raised)
    return raised


# DESCRIPTOR RULES
def refused_pair_descriptors(build):
    """(reason, packet) of descriptors with PAIR that the registers section refuses."""
    pkt_ids = iter(range(1, 64))

    def refused(name, mode, qam, **options):
        return make_packet(f"pair-refused-{name}", next(pkt_ids), build, num_streams=len(qam),
                           qam=qam, mode=mode, pair=True, model=False, num_sc=8, num_sym=1,
                           **options)

    cases = [
        ("MMSE at 2 streams", refused("mmse-2", MODE_MMSE, [1, 1])),
        ("MMSE at 4 streams of 64-QAM", refused("mmse-4", MODE_MMSE, [3, 3, 3, 3])),
        ("MMSE at the build's streams", refused("mmse-all", MODE_MMSE,
                                                [2] * build.num_streams)),
        ("DRSD at 1 stream of QPSK", refused("drsd-1-qpsk", MODE_DRSD, [1])),
        ("DRSD at 1 stream of 64-QAM", refused("drsd-1", MODE_DRSD, [3], counter_hyp=1)),
        ("DRSD at 1 stream with KEEP", refused("drsd-1-keep", MODE_DRSD, [2], keep=True)),
        ("DRSD with 256-QAM", refused("drsd-256", MODE_DRSD, [3, 4])),
    ]
    if build.num_streams > PAIR_MAX_STREAMS:
        cases.append(("DRSD at 5 streams", refused("drsd-5", MODE_DRSD, [1] * 5)))
    mmse_prior = refused("mmse-prior", MODE_MMSE, [2, 2])
    with_priors(mmse_prior, packets.zero_priors(mmse_prior), model=False)
    cases.append(("MMSE with PRIOR", mmse_prior))
    return cases


@cocotb.test()
async def pair_descriptor_rules(dut):
    env = await start(dut, 71)
    build = build_of(env)
    env.set_output_pause(never())
    failures = []

    # Refused with DESC_ERR alone, nothing queued or claimed
    refused = refused_pair_descriptors(build)
    for reason, packet in refused:
        desc = packet.descriptor()
        assert field_error(desc, build), reason
        raised = await push_status(env, desc)
        if raised != ["DESC_ERR"]:
            failures.append(f"{reason}: STATUS raised {raised}, expected DESC_ERR alone")
    levels = await env.levels()
    if levels["DESC_LEVEL"] or levels["STARTED"]:
        failures.append(f"levels after the refusals {levels}")

    # A refusal taken as a packet would claim the beats of the packets below
    assert not failures, " | ".join(failures)

    # Accepted at 2 to 4 streams in mixes, each one bit-exact
    shapes = [[1, 1], [3, 2], [2, 1, 3], [3, 3, 3], [1, 3, 2, 3], [2, 2, 2, 2], [3, 1, 1, 2]]
    accepted = []
    for index, qam in enumerate(shapes):
        packet = pair_packet(f"pair-accepted-{index}", 100 + index, build, qam,
                             counter_hyp=index % 2, num_sc=8, num_sym=2, snr_db=24.0,
                             num_rx=random.Random(index).randint(len(qam), build.num_rx))
        packet.junk_seed = index
        accepted.append(packet)
    for packet in accepted:
        raised = await push_status(env, packet.descriptor())
        if raised:
            failures.append(f"PAIR at {packet.qam[:packet.num_streams]}: STATUS raised {raised}")
            continue
        env.queue_beats(packet)
    await env.wait_records(budget(accepted, slowdown=2))
    failures += await completion_problems(env, [normal_completion(p) for p in accepted])
    moved = sum(differing_records(p) for p in accepted)
    dut._log.info(f"RESULT: PAIR refused with DESC_ERR alone in {len(refused)} cases, "
                  f"accepted at "
                  f"{len(accepted)} shapes of 2 to 4 streams, {env.scoreboard.summary()}, "
                  f"{moved} records differ from the one-stream form")
    if not moved:
        failures.append("no accepted record differs from the one-stream form")
    env.finish(*failures)


@cocotb.test()
async def pair_repass_takes_chain_form(dut):
    env = await start_chains(dut, 72)
    build = build_of(env)
    env.set_output_pause(random_gaps(random.Random(172), 0.1))
    failures = []

    # A pair chain whose repasses stage PAIR clear, and another shape
    paired = pair_packet("pair-chain-form", 20, build, [3, 1, 2], num_sc=16, num_sym=2,
                         snr_db=22.0, keep=True)
    plain_stage = make_repass(paired, 21, keep=True, prior=True,
                              priors=prior_values("agreeing", paired, "pair-chain-form-a"))
    plain_stage.staged_shape = {"pair": 0}
    other_stage = make_repass(paired, 22, vector_seed=22)
    other_stage.staged_shape = {"pair": 0, "mode": MODE_MMSE, "num_streams": 1, "qam": [5] * 8}

    # A one-stream DRSD chain and a one-stream MMSE chain whose repasses stage PAIR set
    single = drsd_packet("pair-chain-single", 30, build, [2, 3], num_sc=16, num_sym=2,
                         snr_db=22.0, keep=True)
    single_stage = make_repass(single, 31)
    single_stage.staged_shape = {"pair": 1}
    linear = mmse_packet("pair-chain-mmse", 40, build, [5], num_sc=16, num_sym=2, snr_db=30.0,
                         keep=True)
    linear_stage = make_repass(linear, 41, prior=True,
                               priors=prior_values("random", linear, "pair-chain-mmse"))
    linear_stage.staged_shape = {"pair": 1}

    first_round = [paired, plain_stage, single, single_stage, other_stage]
    for packet in first_round:
        await env.submit(packet)

    # The block frees a bank at the last state read, before the chain model sees the last
    # record, so the MMSE chain starts only once both banks are free in both.
    await env.wait_records(budget(first_round, slowdown=2))
    await settle(env, 200)
    for packet in (linear, linear_stage):
        await env.submit(packet)
    sent = first_round + [linear, linear_stage]
    await env.wait_records(budget(sent, slowdown=2))

    moved = sum(differing_records(p) for p in (paired, plain_stage, other_stage))
    dut._log.info(f"RESULT: repasses staging another PAIR bit: {len(sent) - 3} repasses, "
                  f"{env.scoreboard.summary()}, {moved} pair records differ from the "
                  "one-stream form")
    if not moved:
        failures.append("no pair repass record differs from the one-stream form")
    failures += await chain_problems(env)
    env.finish(*failures)


# BIT-EXACT CHAINS
def exact_chain(build, index, qam, counter_hyp, llr_scale, first_kind, pkt_id):
    """A first pass with KEEP, then one repass for each kind of prior.

    Each repass takes the next LLR scale, every second one flips COUNTER_HYP and receives the
    vectors again with new noise.
    """
    streams = len(qam)
    rng = random.Random(70 + index)
    name = f"pair-exact-{index}"
    first = pair_packet(name, pkt_id, build, qam, counter_hyp=counter_hyp,
                        num_rx=rng.randint(streams, build.num_rx), num_sc=16, num_sym=2,
                        snr_db=rng.choice([15.0, 22.0, 30.0]), llr_scale=llr_scale, keep=True,
                        model=first_kind is None)
    first.junk_seed = index
    if first_kind is not None:
        with_priors(first, prior_values(first_kind, first, f"{name}-{first_kind}"))
    chain = [first]
    for step, kind in enumerate(REPASS_KINDS):
        scale = EXACT_SCALES[(EXACT_SCALES.index(llr_scale) + step + 1) % len(EXACT_SCALES)]
        flip = 1 - counter_hyp if step % 2 else counter_hyp
        repass = make_repass(first, pkt_id + 1 + step, keep=step < len(REPASS_KINDS) - 1,
                             prior=True, llr_scale=scale, counter_hyp=flip,
                             vector_seed=100 * index + step if step % 2 else None, model=False)
        repass.priors = prior_values(kind, repass, f"{name}-{kind}")
        repass.junk_seed = 50 + index
        chain.append(packets.run_model(repass))
    return chain


@cocotb.test()
async def pair_bit_exact(dut):
    env = await start_chains(dut, 73)
    build = build_of(env)
    env.set_output_pause(random_gaps(random.Random(173), 0.2))
    env.set_input_gaps(prior=random_gaps(random.Random(273), 0.1))
    chains = [exact_chain(build, index, *shape, 100 + 10 * index)
              for index, shape in enumerate(EXACT_CHAINS)]
    sent = []
    for chain in chains:
        await wait_for_slot(env)
        for packet in chain:
            await env.submit(packet)
        sent += chain
    await env.wait_records(budget(sent, slowdown=2))

    # Every stream count must hold records that only pair mode gives
    failures = []
    moved = {}
    for chain in chains:
        streams = chain[0].num_streams
        count, total = moved.get(streams, (0, 0))
        moved[streams] = (count + sum(differing_records(p) for p in chain),
                          total + sum(p.vectors for p in chain))
    dut._log.info(f"RESULT: pair chains: {len(sent)} passes in {len(chains)} chains, "
                  f"{env.scoreboard.summary()}; records that "
                  "differ from the one-stream form by stream count: "
                  + ", ".join(f"{streams}: {count} of {total}"
                              for streams, (count, total) in sorted(moved.items())))
    failures += [f"at {streams} streams no record differs from the one-stream form"
                 for streams, (count, _) in moved.items() if not count]
    failures += await chain_problems(env)
    env.finish(*failures)


# RATE
def edge_bits(name, num_sym, num_sc, streams):
    """64-QAM bits whose every point lies on the edge of the constellation.

    One axis takes level -7 or +7 and the other any level, so a quarter of the points are
    corners, and the noise then puts about half of the edge estimates outside the grid.
    """
    rng = channels.generator(name)
    table = constellation.level_bits(3)
    top = (1 << 3) - 1
    bits = []
    for _ in range(streams):
        edge = rng.choice([0, top], size=(num_sym, num_sc))
        free = rng.integers(0, top + 1, size=(num_sym, num_sc))
        swap = rng.integers(0, 2, size=(num_sym, num_sc)) == 1
        index_i = np.where(swap, free, edge)
        index_q = np.where(swap, edge, free)
        bits.append(np.concatenate([table[index_i], table[index_q]], axis=-1))
    return bits


def edge_packet(name, pkt_id, build, num_sc, num_sym, **options):
    rng = channels.generator(name)
    h = channels.channel_matrices(rng, num_sc, build.num_rx, PAIR_MAX_STREAMS)
    noise_var = channels.noise_variances(rng, build.num_rx, PAIR_MAX_STREAMS, RATE_SNR_DB)
    return packets.packet_from_channel(name, pkt_id, build, h, noise_var, [3] * PAIR_MAX_STREAMS,
                                       num_sym, bits=edge_bits(name, num_sym, num_sc,
                                                               PAIR_MAX_STREAMS),
                                       mode=MODE_DRSD, counter_hyp=1, pair=True, **options)


def edge_share(packet):
    """Shares of zero-forcing estimates at or beyond the last decision boundary on an axis,
    on both axes, and outside the grid, in grid units of the float64 channel."""
    link = packet.link
    inverse = np.linalg.pinv(link.h_quantized())
    estimates = np.einsum("csr,ncr->ncs", inverse, link.y_quantized())
    estimates = estimates / constellation.k_mod(3)
    level = np.maximum(np.abs(estimates.real), np.abs(estimates.imag))
    corner = np.minimum(np.abs(estimates.real), np.abs(estimates.imag))
    top = (1 << 3) - 1
    return (float(np.mean(level >= EDGE_LEVEL)), float(np.mean(corner >= EDGE_LEVEL)),
            float(np.mean(level > top)))


@cocotb.test()
async def pair_throughput(dut):
    env = await start(dut, 74)
    build = build_of(env)
    num_sc = build.max_sc
    num_sym = max(RATE_SYMBOLS, RATE_VECTORS // num_sc)
    plain = edge_packet("pair-rate-plain", 50, build, num_sc, num_sym)
    informed = edge_packet("pair-rate-prior", 51, build, num_sc, num_sym, model=False)
    with_priors(informed, priors.random_priors("pair-rate-prior",
                                               (num_sym, num_sc, informed.llr_count)))
    packet_list = [plain, informed]
    shares = [edge_share(packet) for packet in packet_list]

    env.set_output_pause(never())
    env.trace = []
    watch = Handshakes(dut)
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list))
    watch.stop()
    trace = env.trace
    env.trace = None

    # Vector rate over both packets, never faster than one pair vector per period
    interval, _, gaps, per_sc = trace_rates(trace, packet_list, PAIR_PERIOD)
    vec_cycles = [cycle for cycle, vec, _, _, _ in trace if vec]
    shortest = min(b - a for a, b in zip(vec_cycles, vec_cycles[1:]))

    prior_vectors = watch.vec[plain.vectors:]
    early = [index for index, (vector, prior) in enumerate(zip(prior_vectors, watch.prior))
             if vector < prior]
    dut._log.info(f"RESULT: pair detection at 4 streams of 64-QAM, {num_sym} symbols of "
                  f"{num_sc} subcarriers without and with priors: {interval:.3f} cycles per "
                  f"vector over {len(vec_cycles)} vectors, {shortest} cycles between vectors at "
                  f"the least, {sum(gaps)} output stall cycles in {len(gaps)} gaps")
    dut._log.info("RESULT: pair preprocessing cycles per subcarrier: "
                  + ", ".join(f"{value:.3f}" for value in per_sc))
    for packet, (edge, corner, outside) in zip(packet_list, shares):
        dut._log.info(f"RESULT: pair rate packet {packet.pkt_id}: zero-forcing estimates with "
                      f"an axis at or beyond level {EDGE_LEVEL}: {100 * edge:.1f}%, both axes: "
                      f"{100 * corner:.1f}%, outside the grid: {100 * outside:.1f}%")
    failures = []
    if any(edge < EDGE_SHARE for edge, _, _ in shares):
        failures.append(f"edge shares {shares}, the stimulus misses its edges")
    if round(interval, 3) != PAIR_PERIOD:
        failures.append(f"{interval:.3f} cycles per vector, target {PAIR_PERIOD}.000")
    if shortest < PAIR_PERIOD:
        failures.append(f"two pair vectors taken {shortest} cycles apart")
    if gaps:
        failures.append(f"output gaps {gaps[:10]}")
    if max(per_sc) > PRE_PERIOD:
        failures.append(f"preprocessing {max(per_sc):.3f} cycles per subcarrier, "
                        f"target {PRE_PERIOD}")
    if len(watch.prior) != informed.vectors or early:
        failures.append(f"{len(watch.prior)} prior records for {len(prior_vectors)} vectors, "
                        f"vectors {early[:5]} taken before their priors")
    moved = sum(differing_records(p) for p in packet_list)
    dut._log.info(f"RESULT: pair rate packets: {moved} of {plain.vectors + informed.vectors} "
                  "records differ from the one-stream form")
    if not moved:
        failures.append("no record differs from the one-stream form")
    failures += await completion_problems(env, [normal_completion(p) for p in packet_list])
    env.finish(*failures)


# MODE ORDERS
def kind_of(packet):
    if packet.mode == MODE_MMSE:
        return "MMSE"
    return "PAIR" if packet.pair else "DRSD"


def transitions(packet_list):
    return {(kind_of(a), kind_of(b)) for a, b in zip(packet_list, packet_list[1:])}


def vector_gaps(watch, packet_list):
    """Idle cycles on the vector stream between each pass's last vector and the next one's first."""
    gaps = []
    position = 0
    for packet, after in zip(packet_list, packet_list[1:]):
        position += packet.vectors
        gaps.append((kind_of(packet), kind_of(after),
                     watch.vec[position] - watch.vec[position - 1] - 1))
    return gaps


@cocotb.test()
async def pair_mode_orders(dut):
    env = await start_chains(dut, 75)
    build = build_of(env)
    env.set_output_pause(random_gaps(random.Random(175), 0.1))
    num_sc = 32
    mixed_mmse = [5, 1, 3, 4, 2, 5, 3, 1][:build.num_streams]
    failures = []

    def prior_pass(packet, kind):
        return with_priors(packet, prior_values(kind, packet, f"pair-order-{packet.pkt_id}"))

    # First passes back to back, every ordered pair of kinds
    first_passes = [
        pair_packet("pair-order-p0", 1, build, [3, 3, 3, 3], num_sc=num_sc, num_sym=4),
        prior_pass(drsd_packet("pair-order-d0", 2, build, [2, 3, 1], num_sc=num_sc,
                               num_sym=6, model=False), "random"),
        prior_pass(mmse_packet("pair-order-m0", 3, build, mixed_mmse, num_sc=num_sc,
                               num_sym=12, model=False), "agreeing"),
        drsd_packet("pair-order-d1", 4, build, [3, 3, 3, 3], counter_hyp=0, num_sc=num_sc,
                    num_sym=6),
        prior_pass(pair_packet("pair-order-p1", 5, build, [1, 2, 3], counter_hyp=0,
                               num_sc=num_sc, num_sym=4, model=False), "saturated"),
        mmse_packet("pair-order-m1", 6, build, mixed_mmse, num_sc=num_sc, num_sym=12),
        prior_pass(pair_packet("pair-order-p2", 7, build, [2, 2], num_sc=num_sc, num_sym=4,
                               model=False), "disagreeing"),
    ]
    kinds = {"PAIR", "DRSD", "MMSE"}
    wanted = {(a, b) for a in kinds for b in kinds if a != b}
    assert transitions(first_passes) == wanted, transitions(first_passes)

    # Repasses of a pair chain between those of a one-stream DRSD chain, then of an MMSE chain
    pair_chain = pair_packet("pair-order-chain-p", 10, build, [3, 2, 3], num_sc=num_sc,
                             num_sym=2, keep=True)
    drsd_chain = drsd_packet("pair-order-chain-d", 20, build, [3, 3, 2, 1], num_sc=num_sc,
                             num_sym=2, keep=True)
    second_round = [
        pair_chain, drsd_chain,
        make_repass(pair_chain, 11, keep=True, prior=True,
                    priors=prior_values("random", pair_chain, "pair-order-11")),
        make_repass(drsd_chain, 21, keep=True, prior=True, vector_seed=21,
                    priors=prior_values("random", drsd_chain, "pair-order-21")),
        make_repass(pair_chain, 12, keep=True, vector_seed=12),
        make_repass(drsd_chain, 22, prior=True,
                    priors=prior_values("agreeing", drsd_chain, "pair-order-22")),
        make_repass(pair_chain, 13, prior=True, vector_seed=13,
                    priors=prior_values("disagreeing", pair_chain, "pair-order-13")),
    ]
    linear_chain = mmse_packet("pair-order-chain-m", 30, build, mixed_mmse, num_sc=num_sc,
                               num_sym=4, keep=True)
    pair_chain_2 = pair_packet("pair-order-chain-q", 40, build, [1, 3], num_sc=num_sc,
                               num_sym=2, keep=True, counter_hyp=0)
    third_round = [
        linear_chain, pair_chain_2,
        make_repass(linear_chain, 31, keep=True, prior=True,
                    priors=prior_values("random", linear_chain, "pair-order-31")),
        make_repass(pair_chain_2, 41, keep=True, prior=True,
                    priors=prior_values("saturated", pair_chain_2, "pair-order-41")),
        make_repass(linear_chain, 32, prior=True,
                    priors=prior_values("agreeing", linear_chain, "pair-order-32")),
        make_repass(pair_chain_2, 42, prior=True,
                    priors=prior_values("agreeing", pair_chain_2, "pair-order-42")),
    ]

    # Each round starts with both banks free in the block and in the chain model
    watch = Handshakes(dut)
    sent = []
    for round_list in (first_passes, second_round, third_round):
        for packet in round_list:
            await env.submit(packet)
        sent += round_list
        await env.wait_records(budget(round_list, slowdown=3))
        await settle(env, 200)
    watch.stop()

    covered = transitions(first_passes) | transitions(second_round) | transitions(third_round)
    gaps = vector_gaps(watch, sent)
    dut._log.info(f"RESULT: pair, DRSD and MMSE passes in every order: {len(sent)} passes, "
                  f"{env.scoreboard.summary()}, "
                  f"{len(covered)} ordered pairs of kinds, idle vector cycles at each change: "
                  + ", ".join(f"{a}-{b} {gap}" for a, b, gap in gaps if a != b))
    moved = sum(differing_records(p) for p in sent if p.pair)
    if not moved:
        failures.append("no pair record differs from the one-stream form")
    failures += await chain_problems(env)
    env.finish(*failures)


# ABORTS AND DRAINS
@cocotb.test()
async def pair_abort_det_mid_packet(dut):
    env = await start(dut, 76)
    build = build_of(env)
    env.set_output_pause(never())
    victim = pair_packet("pair-abort-det", 150, build, [3, 3, 3, 3], num_sc=64, num_sym=4)
    after = pair_packet("pair-abort-det-next", 151, build, [2, 3, 1],
                        num_sc=min(256, build.max_sc), num_sym=1)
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
    dut._log.info(f"RESULT: pair ABORT.DET mid-packet: {victim.vectors - erased} records, "
                  f"then {erased} erasures, then the next pair packet, "
                  f"{env.scoreboard.summary()}")
    env.finish(*await completion_problems(env, [
        (victim.pkt_id, OUTCOME_ABORTED, victim.vectors, erased, victim.ill_count),
        normal_completion(after),
    ]), *pair_form_problems([after]))


@cocotb.test()
async def pair_abort_pre_mid_packet(dut):
    env = await start(dut, 77)
    build = build_of(env)
    env.set_output_pause(never())
    num_sc = min(256, build.max_sc)
    draining = pair_packet("pair-abort-pre-a", 160, build, [3, 1, 3, 2], num_sc=num_sc,
                           num_sym=2)
    victim = pair_packet("pair-abort-pre-b", 161, build, [1, 2, 2, 1], num_sc=num_sc,
                         num_sym=2, model=False)
    victim.records = erasure_records(victim)
    after = drsd_packet("pair-abort-pre-c", 162, build, [3, 3], num_sc=16, num_sym=2)
    timeout = budget([draining, victim, after])
    env.finish(*await abort_pre_mid_packet(env, draining, victim, after, timeout),
               *pair_form_problems([draining]))


@cocotb.test()
async def pair_abort_det_of_queued_repass(dut):
    env = await start_chains(dut, 78)
    build = build_of(env)
    first = pair_packet("pair-drain-first", 30, build, [3, 2, 3, 1], num_sc=16, num_sym=2,
                        keep=True)
    other = drsd_packet("pair-drain-other", 31, build, [3, 2, 3, 1], num_sc=16, num_sym=2)
    victim = drained(make_repass(first, 32, keep=True, prior=True,
                                 priors=prior_values("random", first, "pair-drain-victim")))
    waiting = make_repass(first, 33, keep=True, vector_seed=3)
    end = make_repass(first, 34, num_sym=1, prior=True,
                      priors=prior_values("agreeing", first, "pair-drain-end")[:1])
    await retained_first_pass(env, first)

    # The repass is made a drain while it waits behind a packet with held vectors
    await drain_queued_repass(env, other, victim, waiting, budget([other, victim, waiting]),
                              "pair repass", "pair chain")

    await env.submit(end)
    await finish(env, [first, other, victim, waiting, end], pair_form_problems([first, waiting]))


@cocotb.test()
async def pair_release_with_repass_queued(dut):
    env = await start_chains(dut, 79)
    build = build_of(env)
    first = pair_packet("pair-release-first", 10, build, [2, 2, 2], num_sc=16, num_sym=2,
                        keep=True)
    other = pair_packet("pair-release-other", 11, build, [3, 3], num_sc=24, num_sym=2)
    repass = drained(make_repass(first, 12))
    waiting = mmse_packet("pair-release-waiting", 13, build, [5, 3, 1, 4], num_sc=8,
                          num_sym=3)
    await retained_first_pass(env, first)

    # Bank 1 ready with its vectors held, the repass queued behind it, a first pass waiting
    env.vec.pause = True
    for packet in (other, repass, waiting):
        await env.submit(packet)
    await settle(env)
    await state_check(env, "before the release")

    assert await env.release(first.pkt_id) == "RELEASED"
    await settle(env)
    await state_check(env, "after the release")
    env.vec.pause = False
    await finish(env, [first, other, repass, waiting], pair_form_problems([first, other]))


# RUNNERS
PAIR_TESTS = cocotb_tests(__file__)


@pytest.mark.parametrize("testcase", PAIR_TESTS)
def test_pair_large(testcase):
    run_build(LARGE, "large", testcase, module="top.test_pair")


@pytest.mark.parametrize("testcase", PAIR_TESTS)
def test_pair_small(testcase):
    run_build(SMALL, "small", testcase, module="top.test_pair")
