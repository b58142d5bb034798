import random

import cocotb
import pytest
from cocotb.triggers import ClockCycles

from common.runner import cocotb_tests
from top.env import never, random_gaps
from top.packets import (LARGE, MODE_DRSD, MODE_MMSE, SMALL, erasure_records, make_packet,
                         make_repass, with_priors, zero_priors)
from top.test_top import (OUTCOME_ABORTED, budget, build_of, completion_problems, hold_after,
                          normal_completion, run_build, start)

DRSD_MAX_STREAMS = 4
DRSD_MAX_QAM = 3
MMSE_MAX_QAM = 5


# PACKET SHAPES
def shape_packets(build, mode, first_id):
    """One short packet per legal stream and antenna count of a mode, constellations in turn."""
    max_streams = build.num_streams if mode == MODE_MMSE else min(DRSD_MAX_STREAMS,
                                                                  build.num_streams)
    max_qam = MMSE_MAX_QAM if mode == MODE_MMSE else DRSD_MAX_QAM
    packet_list = []
    turn = 0
    for streams in range(1, max_streams + 1):
        for rx in range(streams, build.num_rx + 1):
            qam = [1 + (turn + stream) % max_qam for stream in range(streams)]
            packet_list.append(make_packet(
                f"shape-{mode}-{streams}x{rx}", first_id + len(packet_list), build, num_rx=rx,
                num_streams=streams, qam=qam, num_sc=8, num_sym=1, snr_db=20.0 + turn % 10,
                mode=mode, counter_hyp=turn % 2 if mode == MODE_DRSD else 0))
            turn += 1
    return packet_list


async def run_shapes(dut, mode, seed, first_id):
    env = await start(dut, seed)
    build = build_of(env)
    env.set_output_pause(random_gaps(random.Random(seed), 0.1))
    packet_list = shape_packets(build, mode, first_id)
    for packet in packet_list:
        await env.submit(packet)
    await env.wait_records(budget(packet_list, slowdown=2))
    env.finish(*await completion_problems(env, [normal_completion(p) for p in packet_list]))


@cocotb.test()
async def mmse_shapes(dut):
    await run_shapes(dut, MODE_MMSE, 41, 1)


@cocotb.test()
async def drsd_shapes(dut):
    await run_shapes(dut, MODE_DRSD, 42, 101)


# ABORT PHASES
@cocotb.test()
async def abort_pre_outside_input(dut):
    env = await start(dut, 43)
    build = build_of(env)
    env.set_output_pause(never())
    queued = make_packet("pre-queued", 60, build, qam=2, num_sc=16, num_sym=2)
    running = make_packet("pre-running", 61, build, qam=2, num_sc=16, num_sym=2)

    # In the descriptor queue, because nothing starts before its noise beat
    assert await env.push(queued.descriptor()) == []
    assert (await env.levels())["DESC_LEVEL"] == 1
    assert await env.abort(queued.pkt_id, "PRE") == "ABORT_MISS"
    env.queue_beats(queued)
    await env.wait_records(budget([queued]))

    # In detection with its channel stream complete
    await env.submit(running)
    await hold_after(env, env.vec, "vectors_taken", queued.vectors + running.vectors // 2)
    await ClockCycles(dut.clk, 20)
    assert await env.abort(running.pkt_id, "PRE") == "ABORT_MISS"

    # Every vector taken, records held at the output
    env.llr.pause = True
    env.vec.pause = False
    for _ in range(400):
        if env.vectors_taken >= queued.vectors + running.vectors:
            break
        await ClockCycles(dut.clk, 10)
    assert env.vectors_taken == queued.vectors + running.vectors, "vectors not all taken"
    assert await env.abort(running.pkt_id, "PRE") == "ABORT_MISS"
    env.llr.pause = False
    await env.wait_records(budget([queued, running]))
    env.finish(*await completion_problems(env, [normal_completion(queued),
                                                normal_completion(running)]))


@cocotb.test()
async def abort_det_before_detection(dut):
    env = await start(dut, 44)
    build = build_of(env)
    env.set_output_pause(never())
    num_sc = min(128, build.max_sc)
    in_input = make_packet("det-in-input", 70, build, qam=4, num_sc=num_sc, num_sym=2,
                           model=False)
    in_input.records = erasure_records(in_input)
    waiting = make_packet("det-waiting", 71, build, qam=2, num_sc=16, num_sym=2, model=False)
    waiting.records = erasure_records(waiting)
    after = make_packet("det-after", 72, build, qam=3, num_sc=16, num_sym=2)

    # Channel stream half taken
    env.vec.pause = True
    await env.submit(in_input)
    await hold_after(env, env.chan, "chan_taken", 1 + (num_sc // 2) * build.num_rx)
    await ClockCycles(dut.clk, 20)
    assert await env.abort(in_input.pkt_id, "DET") == "ABORTED"
    env.chan.pause = False

    # Channel stream complete, no vector taken
    await env.submit(waiting)
    await hold_after(env, env.chan, "chan_taken",
                     in_input.num_sc * build.num_rx + 1 + waiting.num_sc * build.num_rx + 1)
    await ClockCycles(dut.clk, 200)
    assert await env.abort(waiting.pkt_id, "DET") == "ABORTED"
    env.chan.pause = False
    env.vec.pause = False
    await env.submit(after)
    await env.wait_records(budget([in_input, waiting, after]))
    env.finish(*await completion_problems(env, [
        (in_input.pkt_id, OUTCOME_ABORTED, in_input.vectors, in_input.vectors, None),
        (waiting.pkt_id, OUTCOME_ABORTED, waiting.vectors, waiting.vectors, None),
        normal_completion(after),
    ]))


# ORDER QUEUE
@cocotb.test()
async def order_queue_full(dut):
    env = await start(dut, 45)
    build = build_of(env)
    env.set_output_pause(never())
    depth = env.map.const("CMPL_DEPTH")
    head = make_packet("order-head", 80, build, qam=2, num_sc=8, num_sym=2)
    drains = []
    for index in range(depth - 1):
        packet = make_packet(f"order-drain-{index}", 81 + index, build, qam=1, num_rx=2,
                             num_streams=2, num_sc=4, num_sym=1, model=False)
        packet.records = erasure_records(packet)
        drains.append(packet)
    last = make_packet("order-last", 90, build, qam=3, num_sc=4, num_sym=1)

    # The head packet waits for its vectors, and drained packets line up behind it without banks
    env.vec.pause = True
    await env.submit(head)
    for packet in drains:
        assert await env.push(packet.descriptor()) == []
        assert await env.abort(packet.pkt_id, "DET") == "ABORTED"
        env.queue_beats(packet)
    levels = None
    for _ in range(200):
        levels = await env.levels()
        if levels["STARTED"] == depth:
            break
        await ClockCycles(dut.clk, 50)
    assert levels["STARTED"] == depth, f"levels with the vectors held {levels}"

    # A full order holds back the next start
    await env.submit(last)
    await ClockCycles(dut.clk, 500)
    levels = await env.levels()
    assert levels["STARTED"] == depth and levels["DESC_LEVEL"] == 1, f"levels {levels}"
    env.vec.pause = False
    packet_list = [head] + drains + [last]
    await env.wait_records(budget(packet_list))
    env.finish(*await completion_problems(env, [normal_completion(head)] + [
        (packet.pkt_id, OUTCOME_ABORTED, packet.vectors, packet.vectors, None)
        for packet in drains] + [normal_completion(last)]))


# CHAIN RULES
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def chain_rule_corners(dut):
    env = await start(dut, 46)
    env.check_chains()
    build = build_of(env)
    first = make_packet("corner-first", 140, build, num_streams=2, qam=3, num_sc=16, num_sym=2,
                        mode=MODE_DRSD, keep=True)
    running = make_repass(first, 141, keep=True, num_sym=2, vector_seed=3)
    await env.submit(first)
    await env.wait_records(budget([first]))

    # A release with a pass running leaves the chain open and released, and no repass joins it
    await env.submit(running)
    await hold_after(env, env.vec, "vectors_taken", first.vectors + running.vectors // 2)
    assert await env.release(first.pkt_id) == "RELEASED"
    late = make_repass(first, 142, model=False)
    await env.submit(late, expect_refusal=["DESC_ERR", "CHAIN_ERR"])
    env.vec.pause = False
    await env.wait_records(budget([first, running]))

    # The prior rule names no chain and sets DESC_ERR alone. An MMSE pass with zero priors is
    # taken and gives the records of the same pass without PRIOR.
    scale_zero = make_packet("corner-scale", 143, build, num_streams=2, qam=2, num_sc=8,
                             num_sym=1, mode=MODE_DRSD, model=False)
    scale_zero.prior, scale_zero.llr_scale = True, 0
    await env.submit(scale_zero, expect_refusal="DESC_ERR")
    mmse_prior = make_packet("corner-mmse", 144, build, qam=2, num_sc=8, num_sym=1)
    with_priors(mmse_prior, zero_priors(mmse_prior), model=False)
    await env.submit(mmse_prior)
    await env.wait_records(budget([mmse_prior]))

    for _ in range(100):
        await env.completions()
        if len(env.completed) >= len(env.chains.completions) and not env.chains.passes:
            break
        await ClockCycles(dut.clk, 50)
    problems = env.completion_problems()
    problems += await env.state_problems()
    env.finish(*problems)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def drained_end_closes_chain(dut):
    env = await start(dut, 47)
    env.check_chains()
    build = build_of(env)
    first = make_packet("drained-first", 150, build, num_streams=2, qam=2, num_sc=16, num_sym=1,
                        mode=MODE_DRSD, keep=True)
    busy = make_packet("drained-busy", 152, build, qam=2, num_sc=8, num_sym=1)
    end = make_repass(first, 151, model=False)
    end.records = erasure_records(end)
    await env.submit(first)
    await env.wait_records(budget([first]))

    # The sequencer waits on the vectors of another packet, so the chain's end stays queued
    # when it is aborted, and taking it as a drain releases the chain
    env.vec.pause = True
    await env.submit(busy)
    await env.submit(end)
    await ClockCycles(dut.clk, 400)
    assert await env.abort(end.pkt_id, "DET") == "ABORTED"
    env.vec.pause = False
    await env.wait_records(budget([first, busy, end]))

    for _ in range(100):
        await env.completions()
        if len(env.completed) >= len(env.chains.completions) and not env.chains.passes:
            break
        await ClockCycles(dut.clk, 50)
    problems = env.completion_problems()
    problems += await env.state_problems()
    env.finish(*problems)


# RUNNERS
@pytest.mark.parametrize("testcase", cocotb_tests(__file__))
def test_cover_large(testcase):
    run_build(LARGE, "large", testcase, module="top.test_cover")


@pytest.mark.parametrize("testcase", cocotb_tests(__file__))
def test_cover_small(testcase):
    run_build(SMALL, "small", testcase, module="top.test_cover")
