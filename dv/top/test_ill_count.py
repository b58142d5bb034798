import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

from common.runner import cocotb_tests
from top.packets import LARGE, SMALL, erasure_records, gmd_model, packet_from_channel
from top.test_top import build_of, hold_after, run_build, start

channels = gmd_model.channels
formats = gmd_model.formats

WATCHDOG = {"timeout_time": 4, "timeout_unit": "ms"}
OUTCOME_OK = formats.OUTCOME_OK
OUTCOME_ABORTED = formats.OUTCOME_ABORTED
OUTCOME_DRAINED = 2
BANK_READY = 2

PACKET_SC = 48
PACKET_SYM = 2
HELD_SC = PACKET_SC // 2
SNR_DB = 50.0
QAM = [2, 3, 1, 4]
DUPLICATE_EVERY = 3  # column 1 copies column 0 on every third subcarrier

# A subcarrier retires well within this many cycles after its last channel beat
SETTLE_CYCLES = 1500


# STIMULUS
def flagged_packet(name, pkt_id, build, keep=False):
    """A packet whose duplicated columns flag every third subcarrier, spread over the packet
    so that any prefix of it holds flagged and unflagged subcarriers."""
    streams = min(len(QAM), build.num_streams)
    rng = channels.generator(name)
    h = channels.channel_matrices(rng, PACKET_SC, build.num_rx, streams)
    h[1::DUPLICATE_EVERY, :, 1] = h[1::DUPLICATE_EVERY, :, 0]
    noise = channels.noise_variances(rng, build.num_rx, streams, SNR_DB)
    return packet_from_channel(name, pkt_id, build, h, noise, QAM[:streams], PACKET_SYM,
                               keep=keep)


def erased(packet):
    """Expect erasure records only, keeping the model's flags for the completion."""
    packet.records = erasure_records(packet)
    return packet


def chan_beats(packet):
    return 1 + packet.num_sc * packet.num_rx


def flagged_in(packet, subcarriers):
    return int(np.count_nonzero(packet.ill[:subcarriers]))


# CHECKS
async def completion_of(env, pkt_id, limit=400):
    for _ in range(limit):
        for entry in env.completed:
            if entry["PKT_ID"] == pkt_id:
                return entry
        await env.completions()
        await ClockCycles(env.dut.clk, 32)
    raise AssertionError(f"no completion entry for packet {pkt_id}")


async def check_entry(env, label, packet, outcome, ill_count, erasures=None):
    entry = await completion_of(env, packet.pkt_id)
    erasures = packet.vectors if erasures is None else erasures
    expected = {"OUTCOME": outcome, "RECORDS": packet.vectors, "ERASURES": erasures,
                "ILL_COUNT": ill_count, "RETAINED": 0, "REPASS": 0, "PRIOR_FRAME": 0}
    env.log.info(f"RESULT: {label}: ILL_COUNT {entry['ILL_COUNT']}, expected {ill_count} of "
                 f"{packet.ill_count} flagged in the packet, outcome {entry['OUTCOME']}, "
                 f"{entry['ERASURES']} of {entry['RECORDS']} records erased")
    return [f"{label}: {name} {entry[name]}, expected {value}"
            for name, value in expected.items() if entry[name] != value]


async def normal_entry(env, label, packet):
    return await check_entry(env, label, packet, OUTCOME_OK, packet.ill_count, 0)


# SEQUENCES
async def wait_channel(env, target, limit=200000):
    for _ in range(limit):
        if env.chan_taken >= target:
            return
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"{env.chan_taken} channel beats taken, waiting for {target}")


async def hold_channel(env, packet, base):
    """Hold the packet's channel stream halfway through a subcarrier past HELD_SC, let what
    came in retire, and return the number of whole subcarriers taken.

    The prefix is checked to split the packet's flags, so the count tells a stopped count
    from an exact one and from zero.
    """
    half_row = max(1, packet.num_rx // 2)
    await hold_after(env, env.chan, "chan_taken", base + 1 + HELD_SC * packet.num_rx + half_row)
    await ClockCycles(env.dut.clk, SETTLE_CYCLES)
    whole = (env.chan_taken - base - 1) // packet.num_rx
    assert whole < packet.num_sc, f"the whole channel stream of {packet.pkt_id} went in"
    partial = flagged_in(packet, whole)
    assert 0 < partial < packet.ill_count, (
        f"packet {packet.pkt_id}: {partial} of {packet.ill_count} flags in the first {whole} "
        "subcarriers, so the prefix does not split the flags")
    return whole


async def rest_of_channel(env, packet, base, flagged):
    """Clear STATUS.ILL, let the held channel stream go on, and check that the subcarriers
    after the hold set ILL when they retire and leave it clear when they are dropped."""
    await env.clear_status("ILL")
    env.chan.pause = False
    await wait_channel(env, base + chan_beats(packet))
    await ClockCycles(env.dut.clk, SETTLE_CYCLES)
    seen = (await env.status())["ILL"]
    if seen != int(flagged):
        return [f"packet {packet.pkt_id}: STATUS.ILL {seen} after the rest of its channel "
                f"stream, expected {int(flagged)}"]
    return []


async def blocked_behind(env, ahead, packet):
    """Push a packet that holds detection with its vectors held, then the packet under test,
    and wait until the second packet's channel stream has retired into its bank."""
    env.vec.pause = True
    base = env.chan_taken
    await env.submit(ahead)
    await env.submit(packet)
    await wait_channel(env, base + chan_beats(ahead) + chan_beats(packet))
    await ClockCycles(env.dut.clk, SETTLE_CYCLES)
    levels = await env.levels()
    states = (levels["BANK0"], levels["BANK1"])
    assert BANK_READY in states, f"bank states {states} with both channel streams in"


async def finish(env, packet_list, problems):
    await env.wait_records(sum(8 * p.num_sc * p.num_rx + 8 * p.vectors + 400
                               for p in packet_list) * 4 + 20000)
    env.finish(*problems)


# DRAINED FIRST PASS
@cocotb.test(**WATCHDOG)
async def ill_count_drained_first_pass(dut):
    env = await start(dut, 81)
    build = build_of(env)
    problems = []

    # Released while its channel stream is held halfway, so the drain completes first
    filling = erased(flagged_packet("ill-count-drain-filling", 10, build, keep=True))
    after = flagged_packet("ill-count-drain-after", 11, build)
    base = env.chan_taken
    await env.submit(filling)
    whole = await hold_channel(env, filling, base)
    assert await env.release(filling.pkt_id) == "RELEASED"
    problems += await check_entry(env, f"drained with {whole} of {PACKET_SC} subcarriers in",
                                  filling, OUTCOME_DRAINED, flagged_in(filling, whole))
    problems += await rest_of_channel(env, filling, base, True)
    await env.submit(after)
    await env.wait_records(40000)
    problems += await normal_entry(env, "packet after the drained one", after)

    # Released with its bank ready while the packet before it holds detection
    ahead = flagged_packet("ill-count-drain-ahead", 12, build)
    ready = erased(flagged_packet("ill-count-drain-ready", 13, build, keep=True))
    await blocked_behind(env, ahead, ready)
    assert await env.release(ready.pkt_id) == "RELEASED"
    env.vec.pause = False
    problems += await normal_entry(env, "packet ahead of the drained one", ahead)
    problems += await check_entry(env, "drained with its bank ready", ready, OUTCOME_DRAINED,
                                  ready.ill_count)
    await finish(env, [filling, after, ahead, ready], problems)


# ABORTED FIRST PASS
@cocotb.test(**WATCHDOG)
async def ill_count_aborted_first_pass(dut):
    env = await start(dut, 82)
    build = build_of(env)
    problems = []

    # ABORT.PRE with half the channel stream in: the subcarriers after it are dropped
    squashed = erased(flagged_packet("ill-count-abort-pre", 20, build))
    base = env.chan_taken
    await env.submit(squashed)
    whole = await hold_channel(env, squashed, base)
    assert await env.abort(squashed.pkt_id, "PRE") == "ABORTED"
    problems += await rest_of_channel(env, squashed, base, False)
    problems += await check_entry(env, f"ABORT.PRE with {whole} of {PACKET_SC} subcarriers in",
                                  squashed, OUTCOME_ABORTED, flagged_in(squashed, whole))

    # ABORT.DET while filling: preprocessed in full, but the count stops at the completion
    marked = erased(flagged_packet("ill-count-abort-det-filling", 21, build))
    after = flagged_packet("ill-count-abort-det-after", 22, build)
    base = env.chan_taken
    await env.submit(marked)
    whole = await hold_channel(env, marked, base)
    assert await env.abort(marked.pkt_id, "DET") == "ABORTED"
    problems += await check_entry(env, f"ABORT.DET with {whole} of {PACKET_SC} subcarriers in",
                                  marked, OUTCOME_ABORTED, flagged_in(marked, whole))
    problems += await rest_of_channel(env, marked, base, True)
    await env.submit(after)
    await env.wait_records(40000)
    problems += await normal_entry(env, "packet after the aborted one", after)

    # ABORT.DET with the bank ready, before detection takes the packet
    ahead = flagged_packet("ill-count-abort-det-ahead", 23, build)
    ready = erased(flagged_packet("ill-count-abort-det-ready", 24, build))
    await blocked_behind(env, ahead, ready)
    assert await env.abort(ready.pkt_id, "DET") == "ABORTED"
    env.vec.pause = False
    problems += await normal_entry(env, "packet ahead of the aborted one", ahead)
    problems += await check_entry(env, "ABORT.DET with the bank ready", ready, OUTCOME_ABORTED,
                                  ready.ill_count)

    # ABORT.DET halfway through detection: the count is exact
    running = flagged_packet("ill-count-abort-det-running", 25, build)
    running.set_erasable()
    vectors = env.vectors_taken
    await env.submit(running)
    await hold_after(env, env.vec, "vectors_taken", vectors + running.vectors // 2)
    assert await env.abort(running.pkt_id, "DET") == "ABORTED"
    env.vec.pause = False
    await env.wait_records(40000)
    erasures = env.scoreboard.tally[running.pkt_id].erasures
    if not 0 < erasures < running.vectors:
        problems.append(f"{erasures} erasures after ABORT.DET halfway through detection")
    problems += await check_entry(env, "ABORT.DET halfway through detection", running,
                                  OUTCOME_ABORTED, running.ill_count, erasures)
    await finish(env, [squashed, marked, after, ahead, ready, running], problems)


# RUNNERS
@pytest.mark.parametrize("testcase", cocotb_tests(__file__))
def test_ill_count_large(testcase):
    run_build(LARGE, "large", testcase, module="top.test_ill_count")


@pytest.mark.parametrize("testcase", cocotb_tests(__file__))
def test_ill_count_small(testcase):
    run_build(SMALL, "small", testcase, module="top.test_ill_count")
