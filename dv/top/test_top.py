import os
import random
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.runner import checker_files, cocotb_tests, rtl_files, run
from top import packets
from top.env import TopEnv, long_holds, never, random_gaps, trace_rates
from top.packets import (LARGE, SMALL, erasure_records, gmd_model, make_packet,
                         packet_from_channel)

theory = gmd_model.theory
OUTCOME_OK = gmd_model.formats.OUTCOME_OK
OUTCOME_ABORTED = gmd_model.formats.OUTCOME_ABORTED
BANK_FILLING = 1
BANK_DRAINING = 3

# Every constellation within one packet
MIXED_QAM = [5, 1, 3, 4, 2, 5, 3, 1]


# HELPERS
async def start(dut, seed, poll=True):
    random.seed(seed)
    env = TopEnv(dut)
    await env.reset()
    if poll:
        cocotb.start_soon(env.poll_completions())
    return env


def build_of(env):
    return packets.Build(env.num_rx, env.num_streams, env.max_subcarriers)


def mixed_qam(streams):
    return MIXED_QAM[:streams]


def budget(packet_list, slowdown=1):
    """Cycle budget for a list of packets: preprocessing, detection and margin."""
    cycles = 0
    for packet in packet_list:
        beats = 2 if sum(2 * c for c in packet.qam[:packet.num_streams]) > 40 else 1
        cycles += 8 * packet.num_sc + 2 * beats * packet.vectors + 400
    return slowdown * cycles + 20000


async def completion_problems(env, expected):
    """Read completions until the expected ones are all in, and compare them in order.

    An expected field of None matches any value.
    """
    for _ in range(200):
        await env.completions()
        if len(env.completed) >= len(expected):
            break
        await ClockCycles(env.dut.clk, 50)
    got = [(e["PKT_ID"], e["OUTCOME"], e["RECORDS"], e["ERASURES"], e["ILL_COUNT"])
           for e in env.completed]
    env.completed.clear()
    same = len(got) == len(expected) and all(
        all(want is None or want == have for want, have in zip(entry, seen))
        for entry, seen in zip(expected, got))
    return [] if same else [f"completions {got}, expected {expected}"]


async def expect_completions(env, expected):
    problems = await completion_problems(env, expected)
    assert not problems, problems[0]


def normal_completion(packet):
    """Completion of a packet without abort, from the model."""
    entry = packet.completion
    assert entry.outcome == OUTCOME_OK and entry.records == packet.vectors
    return (entry.pkt_id, entry.outcome, entry.records, entry.erasures, entry.ill_count)


async def watch_banks(env, seen, period=97):
    """Poll LEVELS and note every pair of bank states seen."""
    while True:
        levels = await env.levels()
        seen.add((levels["BANK0"], levels["BANK1"]))
        await ClockCycles(env.dut.clk, period)


# BACK TO BACK
@cocotb.test()
async def back_to_back(dut):
    env = await start(dut, 11)
    build = build_of(env)
    num_sc = 1024 if env.long else 128
    num_sc = min(num_sc, build.max_sc)
    count = 4 if env.long else 3
    packet_list = [
        make_packet(f"b2b-{index}", 20 + index, build, qam=mixed_qam(build.num_streams),
                    num_sc=num_sc, num_sym=3 if env.long else 2, snr_db=22.0 + 4 * index,
                    rho=0.7 if index % 2 else 0.0)
        for index in range(count)
    ]

    pause = random.Random(111)
    env.set_output_pause(long_holds(pause, 0.35, 300))
    env.set_input_gaps(chan=random_gaps(pause, 0.15), vec=random_gaps(pause, 0.25))
    seen = set()
    cocotb.start_soon(watch_banks(env, seen))
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list, slowdown=3))

    overlap = {(BANK_FILLING, BANK_DRAINING), (BANK_DRAINING, BANK_FILLING)} & seen
    assert overlap, f"no cycle seen with one bank filling and the other draining: {seen}"
    env.finish(*await completion_problems(env, [normal_completion(p) for p in packet_list]))


# THROUGHPUT
@cocotb.test()
async def throughput(dut):
    env = await start(dut, 12)
    build = build_of(env)
    num_sc = build.max_sc
    count = 5 if env.long else 3
    packet_list = [
        make_packet(f"rate-{index}", 40 + index, build, qam=5, num_sc=num_sc, num_sym=5,
                    snr_db=30.0)
        for index in range(count)
    ]
    trace = await env.traced_run(packet_list, budget(packet_list))
    vector_interval, vectors, gaps, per_sc = trace_rates(trace, packet_list, 2)
    idle = sum(gaps)

    streams = build.num_streams
    dut._log.info(f"RESULT: MMSE detection at {streams} streams of 1024-QAM: "
                  f"{vector_interval:.3f} cycles per vector over {vectors} vectors")
    dut._log.info(f"RESULT: output stall cycles across {count} back-to-back 5-symbol "
                  f"{num_sc}-subcarrier packets: {idle} in {len(gaps)} gaps")
    dut._log.info("RESULT: preprocessing cycles per subcarrier: "
                  + ", ".join(f"{value:.3f}" for value in per_sc))
    failures = []
    if vector_interval > 2.0:
        failures.append(f"{vector_interval:.3f} cycles per vector, target 2")
    if gaps:
        failures.append(f"output gaps {gaps[:10]}")
    if max(per_sc) > 8.0:
        failures.append(f"preprocessing {max(per_sc):.3f} cycles per subcarrier, target 8")
    failures += await completion_problems(env, [normal_completion(p) for p in packet_list])
    env.finish(*failures)


# ACCURACY
async def collect_estimates(env, store):
    """Unbiased estimates at the linear detector's output registers, one list per vector."""
    det = env.dut.u_linear_det
    half_streams = env.num_streams // 2
    width = 2 * gmd_model.formats.EST_W
    pending = None
    while True:
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if not int(det.est_valid_q.value):
            continue
        word = int(det.est_q.value)
        lanes = [(word >> (lane * width)) & ((1 << width) - 1) for lane in range(half_streams)]
        values = [complex(*gmd_model.formats.unpack_complex(lane, gmd_model.formats.EST_W))
                  for lane in lanes]
        if int(det.est_half_q.value) == 0:
            pending = values
        else:
            assert pending is not None, "estimate half 1 without half 0"
            store.append(pending + values)
            pending = None


def sinr_db(estimates, x):
    return 10 * np.log10(theory.error_sinr(estimates, x))


def accuracy_of(packet, rtl_estimates, rtl_llrs):
    """SINR gap per stream in dB and LLR sign agreement against float64 MMSE.

    Also counts the vectors whose estimates differ from the bit-true model.
    """
    link = packet.link
    streams = packet.num_streams
    shape = (packet.num_sym, packet.num_sc, streams)
    codes = np.asarray(rtl_estimates)[:, :streams].reshape(shape)
    exact = packets.model_estimates(packet)[..., :streams]
    differ = int(np.count_nonzero(np.any(codes != exact, axis=-1)))
    est = codes / 2.0 ** gmd_model.formats.EST_FRAC
    float_est, float_sinr = theory.unbiased_estimates(link.h_quantized(), link.y_quantized(),
                                                      link.noise_quantized())
    gap = sinr_db(float_est, link.x) - sinr_db(est, link.x)

    sinr = np.broadcast_to(float_sinr[None], float_est.shape)
    float_llrs = theory.maxlog_record(float_est, sinr, link.qam)
    hard = theory.hard_bits(np.asarray(rtl_llrs).reshape(float_llrs.shape))
    confident = np.abs(float_llrs) > 2
    agree = np.count_nonzero(hard[confident] == theory.hard_bits(float_llrs)[confident])
    return gap, agree, int(np.count_nonzero(confident)), differ


@cocotb.test()
async def accuracy(dut):
    env = await start(dut, 13)
    build = build_of(env)
    env.set_output_pause(never())
    env.scoreboard.keep = True
    store = []
    cocotb.start_soon(collect_estimates(env, store))
    streams = build.num_streams
    num_sc = 250 if build.max_sc >= 250 else 200
    num_sym = 2000 // num_sc
    points = [(snr, rho) for rho in (0.0, 0.7) for snr in (10, 15, 20, 25, 30, 35)]
    packet_list = []
    for index, (snr, rho) in enumerate(points):
        packet_list.append(make_packet(f"accuracy-{snr}-{rho}", 60 + index, build,
                                       qam=mixed_qam(streams), num_sc=num_sc, num_sym=num_sym,
                                       snr_db=float(snr), rho=rho))
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list))

    failures = []
    offset = 0
    for (snr, rho), packet in zip(points, packet_list):
        rtl_estimates = store[offset:offset + packet.vectors]
        offset += packet.vectors
        llrs = [record.llrs for record in env.scoreboard.kept[packet.pkt_id]]
        gap, agree, confident, differ = accuracy_of(packet, rtl_estimates, llrs)
        channel = "iid" if rho == 0 else f"rho {rho}"
        worst = int(np.argmax(np.abs(gap)))
        share = 100.0 * agree / confident
        dut._log.info(f"RESULT: accuracy {streams}x{streams} {channel} {snr} dB: SINR gap to "
                      f"float64 MMSE max {abs(gap[worst]):.3f} dB (stream {worst}), LLR signs "
                      f"agree on {share:.3f}% of {confident} bits with |LLR| > 2, estimates "
                      f"off the bit-true model in {differ} of {packet.vectors} vectors")
        if abs(gap[worst]) > 0.3:
            failures.append(f"{channel} {snr} dB: SINR gap {gap[worst]:.3f} dB")
        if share < 99.9:
            failures.append(f"{channel} {snr} dB: LLR agreement {share:.3f}%")
        if differ:
            failures.append(f"{channel} {snr} dB: {differ} vectors with estimates off the model")
    if len(store) != offset:
        failures.append(f"{len(store)} estimates for {offset} vectors")
    failures += await completion_problems(env, [normal_completion(p) for p in packet_list])
    env.finish(*failures)


# CONSTELLATIONS AND STREAM COUNTS
@cocotb.test()
async def streams_and_constellations(dut):
    env = await start(dut, 14)
    build = build_of(env)
    rng = random.Random(14)
    env.set_output_pause(random_gaps(random.Random(114), 0.2))
    packet_list = []

    # Extreme constellations and stream counts
    extremes = [1 if s % 2 == 0 else 5 for s in range(build.num_streams)]
    packet_list.append(make_packet("qpsk-1024", 80, build, qam=extremes, num_sc=24, num_sym=2,
                                   snr_db=32.0))
    for streams in range(1, build.num_streams + 1):
        antennas = rng.randint(streams, build.num_rx)
        qam = [rng.randint(1, 5) for _ in range(streams)]
        packet = make_packet(f"streams-{streams}", 81 + streams, build, num_rx=antennas,
                             num_streams=streams, qam=qam, num_sc=12, num_sym=2, snr_db=28.0,
                             llr_scale=rng.randint(4, 64))
        packet.junk_seed = streams
        packet_list.append(packet)
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list, slowdown=2))
    env.finish(*await completion_problems(env, [normal_completion(p) for p in packet_list]))


# CORNER CHANNELS
def rank_deficient(build, num_sc, streams):
    rng = gmd_model.channels.generator("rank-deficient")
    h = gmd_model.channels.channel_matrices(rng, num_sc, build.num_rx, streams)
    h[:, :, 1] = h[:, :, 0]
    return h


def one_strong_antenna(build, num_sc):
    rng = gmd_model.channels.generator("one-antenna")
    h = gmd_model.channels.channel_matrices(rng, num_sc, build.num_rx, build.num_streams)
    h[:, 1:, :] *= 1e-3
    return h


@cocotb.test()
async def corner_channels(dut):
    env = await start(dut, 15)
    build = build_of(env)
    env.set_output_pause(never())
    await env.clear_status()
    streams = build.num_streams

    rank = packet_from_channel("rank-deficient", 100, build, rank_deficient(build, 8, streams),
                               np.full(build.num_rx, 1e-9), mixed_qam(streams), 2)
    strong = packet_from_channel("one-antenna", 101, build, one_strong_antenna(build, 8),
                                 np.full(build.num_rx, 1e-6), mixed_qam(streams), 2, peak=1.0)
    scaled = make_packet("peaks", 102, build, qam=mixed_qam(streams), num_sc=12, num_sym=2,
                         snr_db=30.0, peak=0.999, sc_gain=[1.0, 0.2, 0.01])
    counts = (5, 6, 7) if streams == 8 else range(2, streams)
    wide = [make_packet(f"streams-35dB-{count}", 103 + count, build, num_streams=count,
                        qam=mixed_qam(count), num_sc=250, num_sym=8, snr_db=35.0)
            for count in counts]

    assert rank.ill_count > 0, "the model flags no subcarrier of the rank-deficient channel"
    env.scoreboard.keep = True
    store = []
    cocotb.start_soon(collect_estimates(env, store))
    packet_list = [rank, strong, scaled] + wide
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list))

    failures = []
    offset = sum(p.vectors for p in packet_list[:3])
    for packet in wide:
        estimates = store[offset:offset + packet.vectors]
        offset += packet.vectors
        est = np.asarray(estimates)[:, :packet.num_streams] / 2.0 ** gmd_model.formats.EST_FRAC
        est = est.reshape(packet.num_sym, packet.num_sc, packet.num_streams)
        link = packet.link
        float_est, _ = theory.unbiased_estimates(link.h_quantized(), link.y_quantized(),
                                                 link.noise_quantized())
        gap = np.abs(sinr_db(float_est, link.x) - sinr_db(est, link.x)).max()
        flagged = {r.sc for r in env.scoreboard.kept.get(packet.pkt_id, []) if r.ill}
        dut._log.info(f"RESULT: {packet.num_streams} streams at 35 dB: SINR gap to float64 "
                      f"MMSE max {gap:.3f} dB, {len(flagged)} subcarriers flagged")
        if gap > 0.3:
            failures.append(f"{packet.num_streams} streams: SINR gap {gap:.3f} dB")
        if flagged or packet.ill_count:
            failures.append(f"{packet.num_streams} streams: {len(flagged)} subcarriers flagged, "
                            f"{packet.ill_count} by the model")

    status = await env.status()
    if not status["ILL"]:
        failures.append("STATUS.ILL not set after a flagged subcarrier")
    failures += await completion_problems(env, [normal_completion(p) for p in packet_list])
    env.finish(*failures)


# DESCRIPTOR ERRORS
def illegal_descriptors(build, legal):
    """(reason, descriptor) for every illegal field value."""
    def variant(**changes):
        fields = dict(pkt_id=legal.pkt_id, num_streams=legal.num_streams, num_rx=legal.num_rx,
                      qam=list(legal.qam), num_sc=legal.num_sc, num_sym=legal.num_sym,
                      llr_scale=legal.llr_scale, mode=legal.mode, counter_hyp=legal.counter_hyp)
        fields.update(changes)
        return gmd_model.descriptor.Descriptor(**fields)

    cases = [
        ("no streams", variant(num_streams=0)),
        ("more streams than the build", variant(num_streams=build.num_streams + 1,
                                                num_rx=build.num_rx)),
        ("fewer antennas than streams", variant(num_rx=legal.num_streams - 1)),
        ("more antennas than the build", variant(num_rx=build.num_rx + 1)),
        ("no subcarriers", variant(num_sc=0)),
        ("too many subcarriers", variant(num_sc=build.max_sc + 1)),
        ("no symbols", variant(num_sym=0)),
        ("DRSD above 64-QAM", variant(mode=1, num_streams=min(4, legal.num_streams), qam=[4] * 8)),
    ]
    for code in (0, 6, 7):
        for stream in (0, legal.num_streams - 1):
            qam = list(legal.qam)
            qam[stream] = code
            cases.append((f"code {code} on stream {stream}", variant(qam=qam)))
    return cases


@cocotb.test()
async def descriptor_errors(dut):
    env = await start(dut, 16)
    build = build_of(env)
    env.set_output_pause(never())
    first = make_packet("desc-first", 1, build, qam=3, num_sc=16, num_sym=2)
    legal = first.descriptor()
    legal.pkt_id = 2

    # Start one packet and keep it outstanding by holding its vectors
    assert await env.push(first.descriptor()) == []
    env.send_beats(env.chan, *first.chan_stream())
    env.scoreboard.expect(first.records)
    for _ in range(100):
        if (await env.levels())["STARTED"] == 1:
            break
        await ClockCycles(dut.clk, 20)

    # Illegal fields
    for reason, desc in illegal_descriptors(build, legal):
        assert gmd_model.descriptor.descriptor_error(desc, build), f"model accepts {reason}"
        raised = await env.push(desc)
        assert raised == ["DESC_ERR"], f"{reason}: status raised {raised}"
    levels = await env.levels()
    assert levels["DESC_LEVEL"] == 0 and levels["STARTED"] == 1, f"levels {levels}"

    # Duplicate of a started packet
    assert await env.push(first.descriptor()) == ["DESC_ERR"], "duplicate of a started ID"

    # Codes of unused streams are ignored, then a duplicate of a queued packet
    second = make_packet("desc-unused", 3, build, num_rx=1, num_streams=1, qam=2, num_sc=4,
                         num_sym=1)
    unused = second.descriptor()
    unused.qam = [2, 7, 0, 6, 7, 7, 7, 7]
    assert await env.push(unused) == [], "junk codes of unused streams refused"
    assert await env.push(second.descriptor()) == ["DESC_ERR"], "duplicate of a queued ID"
    assert (await env.levels())["DESC_LEVEL"] == 1

    env.send_beats(env.vec, *first.vec_stream())
    env.queue_beats(second)
    await env.wait_records(budget([first, second]))
    await expect_completions(env, [normal_completion(first), normal_completion(second)])

    # Reuse of a completed ID
    again = make_packet("desc-again", 1, build, qam=2, num_sc=4, num_sym=1)
    await env.submit(again)
    await env.wait_records(budget([again]))
    env.finish(*await completion_problems(env, [normal_completion(again)]))


@cocotb.test()
async def queue_overflow(dut):
    env = await start(dut, 17)
    build = build_of(env)
    env.set_output_pause(never())
    depth = env.map.const("DESC_DEPTH")
    packet_list = [make_packet(f"full-{index}", 30 + index, build, qam=2, num_sc=8, num_sym=1)
                   for index in range(depth)]

    # Nothing starts without its noise beat, so the queue fills
    for packet in packet_list:
        assert await env.push(packet.descriptor()) == []
    assert (await env.levels())["DESC_LEVEL"] == depth
    extra = make_packet("full-extra", 99, build, qam=2, num_sc=8, num_sym=1)
    assert await env.push(extra.descriptor(), wait_room=False) == ["OVERFLOW"]
    assert (await env.levels())["DESC_LEVEL"] == depth

    for packet in packet_list:
        env.queue_beats(packet)
    await env.wait_records(budget(packet_list))
    env.finish(*await completion_problems(env, [normal_completion(p) for p in packet_list]))


# COMPLETION BACKLOG
@cocotb.test()
async def completion_backlog(dut):
    env = await start(dut, 18, poll=False)
    build = build_of(env)
    env.set_output_pause(never())
    depth = env.map.const("CMPL_DEPTH")
    packet_list = [make_packet(f"backlog-{index}", 120 + index, build, qam=mixed_qam(
        build.num_streams), num_sc=8, num_sym=1) for index in range(12)]

    for packet in packet_list[:depth]:
        await env.submit(packet)
    await env.wait_records(budget(packet_list[:depth]))

    # Eight unread completions hold back every later packet
    for packet in packet_list[depth:]:
        await env.submit(packet)
    await ClockCycles(dut.clk, 2000)
    levels = await env.levels()
    assert levels["CMPL_LEVEL"] == depth and levels["STARTED"] == 0, f"levels {levels}"
    assert env.scoreboard.pending == sum(p.vectors for p in packet_list[depth:]), (
        "a packet started with the completion queue full")

    # Outcomes in push order
    got = []
    for _ in range(400):
        entry = await env.completion()
        if entry is not None:
            got.append((entry["PKT_ID"], entry["OUTCOME"], entry["RECORDS"],
                        entry["ERASURES"], entry["ILL_COUNT"]))
        elif len(got) == len(packet_list):
            break
        else:
            await ClockCycles(dut.clk, 50)
    assert got == [normal_completion(p) for p in packet_list], f"completions {got}"
    await env.wait_records(budget(packet_list))
    env.finish()


# FRAMING
@cocotb.test()
async def framing(dut):
    env = await start(dut, 19)
    build = build_of(env)
    env.set_output_pause(random_gaps(random.Random(119), 0.1))
    pkt_id = 140
    for stream in ("chan", "vec"):
        for fault in ("missing", "early", "late"):
            await env.clear_status()
            trio = []
            for index in range(3):
                trio.append(make_packet(f"frame-{stream}-{fault}-{index}", pkt_id, build,
                                        qam=mixed_qam(build.num_streams), num_sc=6, num_sym=2))
                pkt_id += 1
            faults = [fault if fault != "late" else "missing", "first" if fault == "late" else None,
                      None]
            for packet, packet_fault in zip(trio, faults):
                raised = await env.push(packet.descriptor())
                assert raised == []
                env.queue_beats(packet, **{f"{stream}_fault": packet_fault})
            await env.wait_records(budget(trio))
            status = await env.status()
            frame_id = await env.regs.fields("FRAME_ID")
            bit = "CHAN_FRAME" if stream == "chan" else "VEC_FRAME"
            other = "VEC_FRAME" if stream == "chan" else "CHAN_FRAME"
            field = "CHAN_ID" if stream == "chan" else "VEC_ID"
            culprit = trio[1].pkt_id if fault == "late" else trio[0].pkt_id
            assert status[bit] and not status[other], f"{stream} {fault}: status {status}"
            assert frame_id[field] == culprit, f"{stream} {fault}: FRAME_ID {frame_id}"
            await expect_completions(env, [normal_completion(p) for p in trio])
    env.finish()


# ABORTS
async def hold_after(env, source, count_attribute, target, limit=200000):
    """Pause a source once the given handshake count reaches target."""
    for _ in range(limit):
        if getattr(env, count_attribute) >= target:
            source.pause = True
            return
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"{count_attribute} stuck at {getattr(env, count_attribute)}, "
                         f"waiting for {target}")


@cocotb.test()
async def abort_det_after_last_vector(dut):
    env = await start(dut, 20)
    build = build_of(env)
    env.llr.pause = True
    first = make_packet("abort-det-a", 150, build, qam=2, num_sc=8, num_sym=2)
    second = make_packet("abort-det-b", 151, build, qam=mixed_qam(build.num_streams), num_sc=8,
                         num_sym=2)
    await env.submit(first)
    for _ in range(400):
        if env.vectors_taken >= first.vectors:
            break
        await ClockCycles(dut.clk, 10)
    assert env.vectors_taken >= first.vectors, "vectors not taken under held backpressure"
    await env.submit(second)

    assert await env.abort(first.pkt_id, "DET") == "ABORT_MISS"
    await ClockCycles(dut.clk, 200)
    env.llr.pause = False
    await env.wait_records(budget([first, second]))
    env.finish(*await completion_problems(env, [normal_completion(first),
                                                normal_completion(second)]))


@cocotb.test()
async def abort_det_mid_packet(dut):
    env = await start(dut, 21)
    build = build_of(env)
    env.set_output_pause(never())
    victim = make_packet("abort-det-mid", 155, build, qam=mixed_qam(build.num_streams),
                         num_sc=16, num_sym=4)
    after = make_packet("abort-det-next", 156, build, qam=3, num_sc=8, num_sym=2)
    victim.set_erasable()
    await env.submit(victim)
    await hold_after(env, env.vec, "vectors_taken", victim.vectors // 2)
    assert await env.abort(victim.pkt_id, "DET") == "ABORTED"
    env.vec.pause = False
    await env.submit(after)
    await env.wait_records(budget([victim, after]))
    erased = env.scoreboard.tally[victim.pkt_id].erasures
    assert 0 < erased < victim.vectors, f"{erased} erasures after a mid-packet ABORT.DET"
    env.finish(*await completion_problems(env, [
        (victim.pkt_id, OUTCOME_ABORTED, victim.vectors, erased, victim.ill_count),
        normal_completion(after),
    ]))


@cocotb.test()
async def abort_pre_mid_packet(dut):
    env = await start(dut, 22)
    build = build_of(env)
    env.set_output_pause(never())
    num_sc = min(256, build.max_sc)
    draining = make_packet("abort-pre-a", 160, build, qam=mixed_qam(build.num_streams),
                           num_sc=num_sc, num_sym=2)
    victim = make_packet("abort-pre-b", 161, build, qam=3, num_sc=num_sc, num_sym=2,
                         model=False)
    victim.records = erasure_records(victim)
    after = make_packet("abort-pre-c", 162, build, qam=4, num_sc=16, num_sym=2)

    # Hold the first packet in detection and the second in preprocessing
    await env.submit(draining)
    await hold_after(env, env.vec, "vectors_taken", draining.vectors // 2)
    chan_target = 1 + num_sc * build.num_rx + 1 + (num_sc // 2) * build.num_rx
    await env.submit(victim)
    await hold_after(env, env.chan, "chan_taken", chan_target)
    await ClockCycles(dut.clk, 50)
    levels = await env.levels()
    assert {levels["BANK0"], levels["BANK1"]} == {BANK_FILLING, BANK_DRAINING}, f"{levels}"

    assert await env.abort(victim.pkt_id, "PRE") == "ABORTED"
    env.chan.pause = False
    env.vec.pause = False
    await env.submit(after)
    await env.wait_records(budget([draining, victim, after]))
    env.finish(*await completion_problems(env, [
        normal_completion(draining),
        (victim.pkt_id, OUTCOME_ABORTED, victim.vectors, victim.vectors, None),
        normal_completion(after),
    ]))


@cocotb.test()
async def abort_pre_after_last_beat(dut):
    env = await start(dut, 26)
    build = build_of(env)
    env.set_output_pause(never())
    late = make_packet("abort-pre-late", 165, build, qam=mixed_qam(build.num_streams),
                       num_sc=32, num_sym=2)
    after = make_packet("abort-pre-late-next", 166, build, qam=4, num_sc=16, num_sym=2)

    # Channel input complete, vectors held back
    env.vec.pause = True
    await env.submit(late)
    await hold_after(env, env.chan, "chan_taken", 1 + late.num_sc * late.num_rx)
    await ClockCycles(dut.clk, 20)
    assert await env.abort(late.pkt_id, "PRE") == "ABORT_MISS"
    env.chan.pause = False
    env.vec.pause = False
    await env.submit(after)
    await env.wait_records(budget([late, after]))
    env.finish(*await completion_problems(env, [normal_completion(late),
                                                normal_completion(after)]))


@cocotb.test()
async def abort_stale_id(dut):
    env = await start(dut, 23)
    build = build_of(env)
    env.set_output_pause(never())
    done = make_packet("stale-a", 170, build, qam=2, num_sc=8, num_sym=1)
    busy = make_packet("stale-b", 171, build, qam=mixed_qam(build.num_streams), num_sc=64,
                       num_sym=2)
    await env.submit(done)
    await env.wait_records(budget([done]))
    await expect_completions(env, [normal_completion(done)])

    await env.submit(busy)
    await hold_after(env, env.vec, "vectors_taken", done.vectors + busy.vectors // 2)
    before = await env.levels()
    for pkt_id in (done.pkt_id, 0xEE):
        for stage in ("PRE", "DET"):
            assert await env.abort(pkt_id, stage) == "ABORT_MISS", f"abort {pkt_id} {stage}"
    assert await env.levels() == before
    env.vec.pause = False
    await env.wait_records(budget([busy]))
    env.finish(*await completion_problems(env, [normal_completion(busy)]))


@cocotb.test()
async def drain_then_other_size(dut):
    env = await start(dut, 24)
    build = build_of(env)
    env.set_output_pause(never())
    drained = make_packet("drain-a", 180, build, qam=mixed_qam(build.num_streams),
                          num_sc=build.max_sc, num_sym=1, model=False)
    drained.records = erasure_records(drained)
    after = make_packet("drain-b", 181, build, qam=mixed_qam(build.num_streams), num_sc=24,
                        num_sym=3)

    # Aborted while still queued, so the packet is preprocessed and drained unread
    assert await env.push(drained.descriptor()) == []
    assert await env.abort(drained.pkt_id, "DET") == "ABORTED"
    env.queue_beats(drained)
    await env.submit(after)
    await env.wait_records(budget([drained, after]))
    env.finish(*await completion_problems(env, [
        (drained.pkt_id, OUTCOME_ABORTED, drained.vectors, drained.vectors, None),
        normal_completion(after),
    ]))


# RESET
RESET_LATENCY = 1  # cycles after rst_n rises in which every handshake output stays low
HANDSHAKE_OUTPUTS = ("s_axis_chan_tready", "s_axis_vec_tready", "s_axis_prior_tready", "pready",
                     "m_axis_llr_tvalid", "irq")


def handshakes_high(dut):
    return [name for name in HANDSHAKE_OUTPUTS
            if hasattr(dut, name) and int(getattr(dut, name).value)]


async def hold_reset(dut, cycles):
    """Drive rst_n low for the given number of clock edges, checking the handshake outputs in
    every cycle of reset from the one in which rst_n falls. Call it just after a rising edge."""
    dut.rst_n.value = 0
    for _ in range(cycles):
        await ReadOnly()
        high = handshakes_high(dut)
        assert not high, f"in reset: {high} high"
        await RisingEdge(dut.clk)


def forget_traffic(env):
    """Drop what the testbench sent or expected before a reset."""
    for source in (env.chan, env.vec, env.prior):
        if source is not None:
            source.clear()
    env.pending.clear()
    env.scoreboard.expected.clear()
    env.scoreboard.received = 0
    env.vectors_taken = env.chan_taken = env.priors_taken = env.priors_sent = 0


async def first_cycle_accesses(env, packet, with_priors=False):
    """Release reset with a transfer already offered on every port.

    Returns the handshake outputs seen high in the reset latency, the ID read and the access
    cycles it took. The sources send the remaining beats and leave the first ones alone until
    they are taken.
    """
    dut = env.dut
    streams = {"s_axis_chan": (env.chan, *packet.chan_stream()),
               "s_axis_vec": (env.vec, *packet.vec_stream())}
    if with_priors:
        streams["s_axis_prior"] = (env.prior, *packet.prior_stream())
    dut.rst_n.value = 1
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = env.map.reg("ID").address
    dut.pstrb.value = 0
    for prefix, (source, beats, lasts) in streams.items():
        getattr(dut, f"{prefix}_tdata").value = beats[0]
        getattr(dut, f"{prefix}_tlast").value = int(lasts[0])
        getattr(dut, f"{prefix}_tvalid").value = 1
        env.send_beats(source, beats[1:], lasts[1:])
    if with_priors:
        env.priors_sent += len(streams["s_axis_prior"][1])
    dut.m_axis_llr_tready.value = 1

    # Every handshake output low in cycle 1, whatever is offered
    await ReadOnly()
    held = [f"{name} in cycle 1" for name in handshakes_high(dut)]

    # Access phase in cycle 2, which must complete at once
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    cycles = 0
    while True:
        await ReadOnly()
        cycles += 1
        ready = int(dut.pready.value)
        data = int(dut.prdata.value)
        await RisingEdge(dut.clk)
        if ready:
            break
        assert cycles < 4, "APB read after reset not answered"
    dut.psel.value = 0
    dut.penable.value = 0
    return held, data, cycles


async def reset_values_problems(env, build):
    problems = []
    for name, register in env.map.registers.items():
        if name in ("PUSH", "ABORT", "RELEASE", "CMPL_POP", "BUILD"):
            continue
        value = await env.read(name)
        if value != (register.reset or 0):
            problems.append(f"{name} reads {value:#x} after reset")
    build_fields = await env.regs.fields("BUILD")
    if (build_fields["NUM_RX"], build_fields["NUM_STREAMS"],
            build_fields["MAX_SUBCARRIERS"]) != (build.num_rx, build.num_streams, build.max_sc):
        problems.append(f"BUILD reads {build_fields}")
    return problems


def first_access_problems(env, held, ident, cycles):
    problems = list(held)
    if ident != env.map.reg("ID").reset:
        problems.append(f"ID read {ident:#x} in cycle 2")
    if cycles != 1:
        problems.append(f"APB read set up in cycle 1 took {cycles} access cycles")
    return problems


@cocotb.test()
async def reset_mid_traffic(dut):
    env = await start(dut, 25, poll=False)
    build = build_of(env)
    env.set_output_pause(random_gaps(random.Random(125), 0.3))
    busy = [make_packet(f"reset-{index}", 190 + index, build, qam=mixed_qam(build.num_streams),
                        num_sc=64, num_sym=3) for index in range(3)]
    for packet in busy:
        await env.submit(packet)
    await hold_after(env, env.vec, "vectors_taken", 100)
    env.vec.pause = False

    # The shortest reset the interface allows, with every stream busy
    await hold_reset(dut, RESET_LATENCY + 1)
    forget_traffic(env)
    env.set_output_pause(never())

    fresh = make_packet("reset-after", 199, build, qam=mixed_qam(build.num_streams), num_sc=16,
                        num_sym=2)
    env.scoreboard.expect(fresh.records)
    problems = first_access_problems(env, *await first_cycle_accesses(env, fresh))
    problems += await reset_values_problems(env, build)
    assert await env.push(fresh.descriptor()) == []
    await env.wait_records(budget([fresh]))
    env.finish(*problems, *await completion_problems(env, [normal_completion(fresh)]))


@cocotb.test()
async def reset_when_idle(dut):
    env = await start(dut, 26, poll=False)
    build = build_of(env)
    before = make_packet("idle-before", 196, build, qam=mixed_qam(build.num_streams), num_sc=16,
                         num_sym=2)
    await env.submit(before)
    await env.wait_records(budget([before]))
    problems = await completion_problems(env, [normal_completion(before)])
    await ClockCycles(dut.clk, 200)

    # The shortest reset the interface allows, with nothing in flight
    await hold_reset(dut, RESET_LATENCY + 1)
    forget_traffic(env)
    fresh = make_packet("idle-after", 196, build, qam=mixed_qam(build.num_streams), num_sc=16,
                        num_sym=2, snr_db=30.0)
    env.scoreboard.expect(fresh.records)
    problems += first_access_problems(env, *await first_cycle_accesses(env, fresh))
    problems += await reset_values_problems(env, build)
    assert await env.push(fresh.descriptor()) == []
    await env.wait_records(budget([fresh]))
    env.finish(*problems, *await completion_problems(env, [normal_completion(fresh)]))


# RUNNERS
def top_model(build, name):
    """Build name, sources and parameters of the top-level model of a build."""
    parameters = {"NUM_RX": build.num_rx, "NUM_STREAMS": build.num_streams,
                  "MAX_SUBCARRIERS": build.max_sc}
    return f"top_{name}", rtl_files("rtl/gmd.f") + checker_files(), parameters


def run_build(build, name, testcase=None, module="test_top"):
    long_run = os.environ.get("GMD_LONG", "0") not in ("", "0")
    model_name, sources, parameters = top_model(build, name)
    plusargs = [f"+{key}={value}" for key, value in parameters.items()]
    plusargs.append(f"+GMD_LONG={int(long_run)}")
    run(model_name, "gmd_top", sources, module, Path(__file__).parent, parameters=parameters,
        plusargs=plusargs, testcase=testcase)


@pytest.mark.parametrize("testcase", cocotb_tests(__file__))
def test_top_large(testcase):
    run_build(LARGE, "large", testcase)


@pytest.mark.parametrize("testcase", cocotb_tests(__file__))
def test_top_small(testcase):
    run_build(SMALL, "small", testcase)
