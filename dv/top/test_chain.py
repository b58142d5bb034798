import random

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.runner import cocotb_tests
from top.env import random_gaps
from top.packets import (LARGE, MODE_DRSD, SMALL, erasure_records, gmd_model, make_packet,
                         make_repass, run_model, with_priors, zero_priors)
from top.test_top import (RESET_LATENCY, build_of, first_access_problems, first_cycle_accesses,
                          forget_traffic, hold_after, hold_reset, reset_values_problems,
                          run_build, start)

priors = gmd_model.priors

WATCHDOG = {"timeout_time": 2, "timeout_unit": "ms"}
SETTLE_CYCLES = 1500  # a first pass's last subcarrier retires well within this after its last beat
DRSD_CYCLES_PER_VECTOR = 4

# Shapes that both builds take
MMSE_QAM = [5, 3, 1, 4]
DRSD_QAM = [3, 2, 1]


# HELPERS
async def begin(dut, seed):
    env = await start(dut, seed)
    env.check_chains()
    return env


def budget(packet_list):
    """Cycles for a list of passes: preprocessing of first passes, detection and margin."""
    cycles = 0
    for packet in packet_list:
        if not packet.repass:
            cycles += 8 * packet.num_sc * max(1, packet.num_rx // 4)
        cycles += DRSD_CYCLES_PER_VECTOR * 2 * packet.vectors + 400
    return 3 * cycles + 20000


def drsd_packet(name, pkt_id, build, keep=False, num_sc=16, num_sym=2, snr_db=18.0, **options):
    return make_packet(name, pkt_id, build, num_streams=3, qam=DRSD_QAM, num_sc=num_sc,
                       num_sym=num_sym, snr_db=snr_db, rho=0.5, mode=MODE_DRSD, counter_hyp=1,
                       keep=keep, **options)


def mmse_packet(name, pkt_id, build, keep=False, num_sc=16, num_sym=2, **options):
    return make_packet(name, pkt_id, build, num_streams=4, qam=MMSE_QAM, num_sc=num_sc,
                       num_sym=num_sym, snr_db=24.0, keep=keep, **options)


def agreeing(packet, seed):
    return priors.agreeing_priors(priors.transmitted_bits(packet.link), seed)


def drained(packet):
    """Expect erasure records only, as for a pass that a release or an abort drains."""
    packet.records = erasure_records(packet)
    return packet


async def settle(env, cycles=SETTLE_CYCLES):
    await ClockCycles(env.dut.clk, cycles)


async def state_check(env, when):
    problems = await env.state_problems()
    assert not problems, f"{when}: " + " | ".join(problems)


async def finish(env, packet_list, extra=()):
    """Wait for every record, read every completion, then compare all with the chain model."""
    await env.wait_records(budget(packet_list))
    for _ in range(200):
        await env.completions()
        if len(env.completed) >= len(env.chains.completions) and not env.chains.passes:
            break
        await ClockCycles(env.dut.clk, 50)
    problems = list(extra) + env.completion_problems()
    problems += await env.state_problems()
    env.finish(*problems)


async def retained_first_pass(env, packet):
    await env.submit(packet)
    await env.wait_records(budget([packet]))


# DR-26 SEQUENCES
@cocotb.test(**WATCHDOG)
async def release_with_repass_queued(dut):
    env = await begin(dut, 41)
    build = build_of(env)
    first = mmse_packet("dr26a-first", 10, build, keep=True)
    other = mmse_packet("dr26a-other", 11, build, num_sc=24)
    repass = drained(make_repass(first, 12))
    waiting = mmse_packet("dr26a-waiting", 13, build, num_sc=8, num_sym=3)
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
    await finish(env, [first, other, repass, waiting])


@cocotb.test(**WATCHDOG)
async def abort_pre_with_repass_queued(dut):
    env = await begin(dut, 42)
    build = build_of(env)
    num_sc = 64
    first = drained(mmse_packet("dr26b-first", 20, build, keep=True, num_sc=num_sc, model=False))
    repass = drained(make_repass(first, 21, model=False))
    after = mmse_packet("dr26b-after", 22, build, num_sc=8)

    await env.submit(first)
    await hold_after(env, env.chan, "chan_taken", 1 + (num_sc // 2) * first.num_rx)
    await env.submit(repass)
    await ClockCycles(dut.clk, 20)
    assert await env.abort(first.pkt_id, "PRE") == "ABORTED"
    await state_check(env, "after ABORT.PRE of the first pass")

    env.chan.pause = False
    await env.submit(after)
    await finish(env, [first, repass, after])


@cocotb.test(**WATCHDOG)
async def abort_det_of_queued_repass(dut):
    env = await begin(dut, 43)
    build = build_of(env)
    first = mmse_packet("dr26c-first", 30, build, keep=True)
    other = mmse_packet("dr26c-other", 31, build)
    victim = drained(make_repass(first, 32, keep=True))
    waiting = make_repass(first, 33, keep=True, vector_seed=3)
    end = make_repass(first, 34, num_sym=1)
    await retained_first_pass(env, first)
    await drain_queued_repass(env, other, victim, waiting, budget([other, victim, waiting]),
                              "repass", "chain")

    await env.submit(end)
    await finish(env, [first, other, victim, waiting, end])


async def drain_queued_repass(env, other, victim, waiting, timeout_cycles, repass_name,
                              chain_name):
    """Make the queued victim repass a drain with ABORT.DET while the vectors are held.

    The state is checked after the abort and once the chain is retained again. The names go
    into the messages of those checks.
    """
    env.vec.pause = True
    for packet in (other, victim, waiting):
        await env.submit(packet)
    await settle(env)
    assert await env.abort(victim.pkt_id, "DET") == "ABORTED"
    await state_check(env, f"after ABORT.DET of the queued {repass_name}")
    env.vec.pause = False
    await env.wait_records(timeout_cycles)
    await settle(env, 100)
    await state_check(env, f"with the {chain_name} retained after the drain")


@cocotb.test(**WATCHDOG)
async def release_during_pass_then_abort(dut):
    env = await begin(dut, 44)
    build = build_of(env)
    first = mmse_packet("dr26d-first", 40, build, keep=True)
    reading = make_repass(first, 41, keep=True, num_sym=2, vector_seed=5)
    reading.set_erasable()
    other = mmse_packet("dr26d-other", 42, build, num_sc=8)
    waiting = mmse_packet("dr26d-waiting", 43, build, num_sc=12)
    await retained_first_pass(env, first)

    # The repass reads bank 0, bank 1 holds another packet and a third waits for a bank
    await env.submit(reading)
    await hold_after(env, env.vec, "vectors_taken", first.vectors + reading.vectors // 2)
    for packet in (other, waiting):
        await env.submit(packet)
    await settle(env)
    assert await env.release(first.pkt_id) == "RELEASED"
    await state_check(env, "after the release during the repass")
    assert await env.release(first.pkt_id) == "RELEASE_MISS"

    assert await env.abort(reading.pkt_id, "DET") == "ABORTED"
    env.vec.pause = False
    await finish(env, [first, reading, other, waiting])
    erased = env.scoreboard.tally[reading.pkt_id].erasures
    assert 0 < erased < reading.vectors, f"{erased} erasures after a mid-pass ABORT.DET"


@cocotb.test(**WATCHDOG)
async def release_while_first_pass_fills(dut):
    env = await begin(dut, 53)
    build = build_of(env)
    num_sc = 64
    first = drained(mmse_packet("fills-first", 45, build, keep=True, num_sc=num_sc, model=False))
    repass = drained(make_repass(first, 46, keep=True, model=False))
    after = drsd_packet("fills-after", 47, build, num_sc=8)

    await env.submit(first)
    await hold_after(env, env.chan, "chan_taken", 1 + (num_sc // 2) * first.num_rx)
    await env.submit(repass)
    await ClockCycles(dut.clk, 20)
    assert await env.release(first.pkt_id) == "RELEASED"
    await state_check(env, "after the release of a filling chain")
    env.chan.pause = False
    await env.submit(after)
    await finish(env, [first, repass, after])


# DR-27 REFUSALS
@cocotb.test(**WATCHDOG)
async def chain_refusals(dut):
    env = await begin(dut, 45)
    build = build_of(env)
    first = mmse_packet("dr27-first", 50, build, keep=True)
    await retained_first_pass(env, first)

    # The name of a retained chain is taken, by a first pass or by a repass
    same_name = mmse_packet("dr27-same", first.pkt_id, build, model=False)
    await env.submit(same_name, expect_refusal=["DESC_ERR", "CHAIN_ERR"])
    named_repass = make_repass(first, first.pkt_id, model=False)
    await env.submit(named_repass, expect_refusal=["DESC_ERR", "CHAIN_ERR"])
    nowhere = make_repass(first, 51, model=False)
    nowhere.source_id = 0x77
    await env.submit(nowhere, expect_refusal=["DESC_ERR", "CHAIN_ERR"])

    # An abort names a packet, so the chain's name misses once its first pass is complete
    for stage in ("PRE", "DET"):
        assert await env.abort(first.pkt_id, stage) == "ABORT_MISS"
    assert await env.release(0x77) == "RELEASE_MISS"

    # Nothing joins after the end is queued
    end = make_repass(first, 52)
    await env.submit(end)
    late = make_repass(first, 53, model=False)
    await env.submit(late, expect_refusal=["DESC_ERR", "CHAIN_ERR"])
    await env.wait_records(budget([end]))
    await settle(env, 100)
    await state_check(env, "after the end of the chain")

    # A closed chain takes no repass and no release, and its name is free again
    await env.submit(make_repass(first, 53, model=False), expect_refusal=["DESC_ERR", "CHAIN_ERR"])
    assert await env.release(first.pkt_id) == "RELEASE_MISS"
    reuse = mmse_packet("dr27-reuse", first.pkt_id, build, num_sc=8)
    await env.submit(reuse)
    await finish(env, [first, end, reuse])


# PRIOR FRAMING
@cocotb.test(**WATCHDOG)
async def prior_record_dropped_and_added(dut):
    env = await begin(dut, 46)
    build = build_of(env)
    env.set_input_gaps(vec=random_gaps(random.Random(146), 0.2),
                       prior=random_gaps(random.Random(246), 0.3))
    first = drsd_packet("dr28-first", 60, build, keep=True)
    lost = make_repass(first, 61, keep=True, prior=True, priors=agreeing(first, 1),
                       prior_fault="drop")
    clean = make_repass(first, 62, keep=True, prior=True, priors=agreeing(first, 2))
    extra = make_repass(first, 63, keep=True, prior=True,
                        priors=priors.random_priors(3, clean.priors.shape), prior_fault="add")
    last = make_repass(first, 64, prior=True, priors=priors.random_priors(4, clean.priors.shape))

    for packet in (first, lost, clean):
        await env.submit(packet)
    await env.wait_records(budget([first, lost, clean]))
    await settle(env, 100)
    await state_check(env, "after a lost prior record")
    await env.clear_status("PRIOR_FRAME")

    for packet in (extra, last):
        await env.submit(packet)
    await env.wait_records(budget([extra, last]))
    await settle(env, 100)
    await state_check(env, "after an extra prior record")
    await finish(env, [first, lost, clean, extra, last])


@cocotb.test(**WATCHDOG)
async def prior_tlast_one_beat_early(dut):
    env = await begin(dut, 54)
    build = build_of(env)
    first = drsd_packet("early-tlast-first", 140, build, keep=True, num_sc=8)
    early = make_repass(first, 141, keep=True, prior=True, priors=agreeing(first, 21),
                        prior_fault="early")
    shape = early.priors.shape
    follower = make_repass(first, 142, keep=True, prior=True,
                           priors=priors.random_priors(22, shape), model=False)
    clean = make_repass(first, 143, prior=True, priors=priors.random_priors(23, shape))

    # The beat left after the early tlast opens the next pass, whose own last beat by count
    # then lacks tlast, so the block discards through that tlast and the third pass is aligned
    count = early.llr_count
    moved = np.concatenate([np.reshape(early.priors, (-1, count))[-1:],
                            np.reshape(follower.priors, (-1, count))[:-1]])
    follower.detected_priors = moved.reshape(shape)
    follower.prior_frame_expected = True
    run_model(follower)

    for packet in (first, early, follower, clean):
        await env.submit(packet)
    await finish(env, [first, early, follower, clean])


# REPASSES
@cocotb.test(**WATCHDOG)
async def drsd_repass_three_streams(dut):
    env = await begin(dut, 47)
    build = build_of(env)
    env.set_input_gaps(prior=random_gaps(random.Random(147), 0.25))
    env.scoreboard.keep = True
    first = drsd_packet("drsd-repass-first", 70, build, keep=True, num_sc=24)
    informed = make_repass(first, 71, keep=True, prior=True, priors=agreeing(first, 7))
    plain = make_repass(first, 72, keep=True)
    noisy = make_repass(first, 73, prior=True, vector_seed=9, llr_scale=40,
                        priors=priors.random_priors(8, informed.priors.shape))

    for packet in (first, informed, plain, noisy):
        await env.submit(packet)
    await finish(env, [first, informed, plain, noisy])
    assert np.array_equal(env.scoreboard.kept_llrs(plain.pkt_id),
                          env.scoreboard.kept_llrs(first.pkt_id)), "plain repass differs"


@cocotb.test(**WATCHDOG)
async def mmse_repass(dut):
    env = await begin(dut, 48)
    build = build_of(env)
    env.scoreboard.keep = True
    first = mmse_packet("mmse-repass-first", 80, build, keep=True, num_sc=20, num_sym=3)
    again = make_repass(first, 81, keep=True)
    await env.submit(first)
    await env.submit(again)

    # PRIOR is taken on an MMSE chain and on an MMSE first pass. With zero priors both must give
    # the records of the same passes without PRIOR, which the model's plain runs supply.
    informed = make_repass(first, 82, keep=True)
    with_priors(informed, zero_priors(informed), model=False)
    await env.submit(informed)
    mmse_prior = mmse_packet("mmse-prior", 83, build)
    with_priors(mmse_prior, zero_priors(mmse_prior), model=False)
    await env.submit(mmse_prior)
    unscaled = drsd_packet("drsd-prior-unscaled", 84, build, model=False)
    with_priors(unscaled, zero_priors(unscaled), model=False)
    unscaled.llr_scale = 0
    await env.submit(unscaled, expect_refusal="DESC_ERR")

    # The end stages another shape, which a repass ignores
    end = make_repass(first, 85, num_sym=2, llr_scale=0x30)
    end.staged_shape = {"num_streams": 0, "num_rx": 0, "num_sc": 0, "mode": MODE_DRSD}
    await env.submit(end)
    await finish(env, [first, again, informed, mmse_prior, end])
    assert np.array_equal(env.scoreboard.kept_llrs(again.pkt_id),
                          env.scoreboard.kept_llrs(first.pkt_id)), "MMSE repass differs"
    assert np.array_equal(env.scoreboard.kept_llrs(informed.pkt_id),
                          env.scoreboard.kept_llrs(first.pkt_id)), "MMSE zero-prior repass differs"


@cocotb.test(**WATCHDOG)
async def abort_det_repass_while_other_bank_fills(dut):
    env = await begin(dut, 49)
    build = build_of(env)
    first = mmse_packet("abort-repass-first", 90, build, keep=True)
    victim = make_repass(first, 91, keep=True, num_sym=2, vector_seed=11)
    victim.set_erasable()
    num_sc = 128
    filling = mmse_packet("abort-repass-filling", 92, build, num_sc=num_sc, num_sym=1)
    end = make_repass(first, 93)
    await retained_first_pass(env, first)

    await env.submit(victim)
    await env.submit(filling)
    holds = [cocotb.start_soon(hold_after(env, env.vec, "vectors_taken",
                                          first.vectors + victim.vectors // 2)),
             cocotb.start_soon(hold_after(env, env.chan, "chan_taken",
                                          first.num_sc * first.num_rx + 2
                                          + (num_sc // 2) * filling.num_rx))]
    for hold in holds:
        await hold
    await ClockCycles(dut.clk, 20)
    levels = await env.levels()
    assert (levels["BANK0"], levels["BANK1"]) == (3, 1), f"not draining and filling: {levels}"
    assert await env.abort(victim.pkt_id, "PRE") == "ABORT_MISS"
    assert await env.abort(victim.pkt_id, "DET") == "ABORTED"
    env.chan.pause = False
    env.vec.pause = False
    await env.wait_records(budget([victim, filling]))
    await settle(env, 100)
    await state_check(env, "after the aborted repass")

    await env.submit(end)
    await finish(env, [first, victim, filling, end])


# FULL QUEUE AGAINST A REPASS LEAVING
async def watch_handshakes(dut, marks, push_address, pop_address=None):
    """Cycles of channel beats taken and of PUSH and CMPL_POP access phases, sampled once the
    cycle settles."""
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        marks["cycle"] += 1
        if int(dut.s_axis_chan_tvalid.value) and int(dut.s_axis_chan_tready.value):
            marks["chan"].append(marks["cycle"])
        if int(dut.psel.value) and int(dut.penable.value) and int(dut.pwrite.value) \
                and int(dut.pready.value):
            address = int(dut.paddr.value)
            if address == push_address:
                marks["push"].append(marks["cycle"])
            elif address == pop_address:
                marks["pop"].append(marks["cycle"])


async def read_completions_until_idle(env, limit=1000):
    """Software's completion loop, run by the test itself so that no poller shifts the pushes."""
    for _ in range(limit):
        await env.completions()
        if (not env.scoreboard.pending and not env.chains.passes
                and len(env.completed) >= len(env.chains.completions)):
            return
        await ClockCycles(env.dut.clk, 64)
    raise AssertionError(f"passes still outstanding: {env.scoreboard.summary()}")


@cocotb.test(**WATCHDOG)
async def push_against_repass_leaving_full_queue(dut):
    # The push moves one cycle later against the held first pass's noise beat on each round. The
    # first round taken acts in that pass's start, and the next in the cycle the repass leaves.
    env = await start(dut, 58, poll=False)
    env.check_chains()
    build = build_of(env)
    push_address = env.map.reg("PUSH").address
    marks = {"cycle": 0, "chan": [], "push": []}
    cocotb.start_soon(watch_handshakes(dut, marks, push_address))
    overflow_mask = env.map.field("STATUS", "OVERFLOW").mask
    rounds = []

    for delay in range(64):
        base = 20 + 10 * (delay % 20)
        first = mmse_packet(f"leave-{delay}-first", base, build, keep=True, num_sc=4, num_sym=1)
        await env.submit(first)
        await env.wait_records(budget([first]))
        await read_completions_until_idle(env)

        # A first pass held by its noise beat, the chain's end behind it, six first passes
        env.chan.pause = True
        head = mmse_packet(f"leave-{delay}-head", base + 1, build, num_sc=4, num_sym=1)
        repass = make_repass(first, base + 2)
        fill = [mmse_packet(f"leave-{delay}-fill{n}", base + 3 + n, build, num_sc=2, num_sym=1)
                for n in range(6)]
        for packet in [head, repass, *fill]:
            await env.submit(packet)
        levels = await env.levels()
        assert levels["DESC_LEVEL"] == 8, f"round {delay}: queue not full: {levels}"

        # The push, timed from the noise beat
        late = mmse_packet(f"leave-{delay}-late", base + 9, build, num_sc=2, num_sym=1)
        await env.stage_descriptor(late.staged())
        await env.apb.wait()
        env.vec.pause = True
        taken_before = len(marks["chan"])
        env.chan.pause = False
        while len(marks["chan"]) == taken_before:
            await RisingEdge(dut.clk)
        noise_at = marks["chan"][taken_before]
        for _ in range(delay):
            await RisingEdge(dut.clk)
        env.apb.write_nowait(push_address, 1)
        await env.apb.wait()
        push_at = marks["push"][-1]
        status = await env.read("STATUS")

        # X's bank stays ready while its vectors are held, so the passes behind R cannot start
        await ClockCycles(dut.clk, 200)
        level = (await env.levels())["DESC_LEVEL"]
        env.vec.pause = False
        overflow = bool(status & overflow_mask)
        rounds.append((push_at - noise_at, overflow, level))
        assert level == (6 if overflow else 7), f"round {delay}: {rounds[-1]}"
        refused = status & (env.map.field("STATUS", "DESC_ERR").mask
                            | env.map.field("STATUS", "CHAIN_ERR").mask)
        assert not refused, f"round {delay}: STATUS {status:#x}"
        if overflow:
            await env.write("STATUS", overflow_mask)
        else:
            assert env.chains.push(late.staged()) == []
            env.note_pass(late)
            env.queue_beats(late)

        await read_completions_until_idle(env)
        problems = env.completion_problems() + await env.state_problems()
        assert not problems, f"round {delay}: " + " | ".join(problems)
        await env.clear_status()
        taken = [index for index, entry in enumerate(rounds) if not entry[1]]
        if len(taken) == 2:
            break

    dut._log.info(f"push after the noise beat, overflow, level after: {rounds}")
    offsets = [entry[0] for entry in rounds]
    assert offsets == list(range(offsets[0], offsets[0] + len(rounds))), offsets
    outcomes = [entry[1] for entry in rounds]
    assert outcomes[0], "the first push was taken, so the sweep starts too late"
    assert outcomes == [True] * (len(rounds) - 2) + [False, False], outcomes
    env.finish()


@cocotb.test(**WATCHDOG)
async def push_after_pop_frees_repass(dut):
    # The repass at the head of a full queue is held by eight unread completions. Only a pop
    # frees it, and a push written right behind the pop acts in the cycle after the repass left.
    env = await start(dut, 59, poll=False)
    env.check_chains()
    build = build_of(env)
    push_address = env.map.reg("PUSH").address
    pop_address = env.map.reg("CMPL_POP").address
    marks = {"cycle": 0, "chan": [], "push": [], "pop": []}
    cocotb.start_soon(watch_handshakes(dut, marks, push_address, pop_address))

    first = mmse_packet("pop-first", 120, build, keep=True, num_sc=4, num_sym=1)
    others = [mmse_packet(f"pop-other{n}", 121 + n, build, num_sc=2, num_sym=1) for n in range(7)]
    for packet in [first, *others]:
        await env.submit(packet)
    await env.wait_records(budget([first, *others]))
    await settle(env, 200)
    levels = await env.levels()
    assert (levels["STARTED"], levels["CMPL_LEVEL"]) == (0, 8), levels

    # The repass and seven first passes fill the queue, and nothing can start
    repass = make_repass(first, 128)
    fill = [mmse_packet(f"pop-fill{n}", 129 + n, build, num_sc=2, num_sym=1) for n in range(7)]
    for packet in [repass, *fill]:
        await env.submit(packet)
    await settle(env, 200)
    levels = await env.levels()
    assert (levels["DESC_LEVEL"], levels["STARTED"], levels["CMPL_LEVEL"]) == (8, 0, 8), levels

    # The chain model starts passes without the completion reservation, so these two pushes
    # are judged here and given to the model only when taken.
    dropped = mmse_packet("pop-dropped", 136, build, num_sc=2, num_sym=1, model=False)
    await env.stage_descriptor(dropped.staged())
    await env.write("PUSH", 1)
    status = await env.status()
    assert [name for name in ("DESC_ERR", "OVERFLOW", "CHAIN_ERR") if status[name]] == \
        ["OVERFLOW"], status
    await env.write("STATUS", env.map.field("STATUS", "OVERFLOW").mask)

    late = mmse_packet("pop-late", 137, build, num_sc=2, num_sym=1)
    await env.stage_descriptor(late.staged())
    head = await env.regs.fields("CMPL0")
    head.update(await env.regs.fields("CMPL1"))
    head.update(await env.regs.fields("CMPL2"))
    env.completed.append(head)
    await env.apb.wait()
    env.apb.write_nowait(pop_address, 1)
    env.apb.write_nowait(push_address, 1)
    await env.apb.wait()
    assert marks["push"][-1] == marks["pop"][-1] + 2, marks
    status = await env.status()
    assert not any(status[name] for name in ("DESC_ERR", "OVERFLOW", "CHAIN_ERR")), status
    levels = await env.levels()
    assert (levels["DESC_LEVEL"], levels["STARTED"] + levels["CMPL_LEVEL"]) == (8, 8), levels
    assert env.chains.push(late.staged()) == []
    env.note_pass(late)
    env.queue_beats(late)

    await read_completions_until_idle(env)
    problems = env.completion_problems() + await env.state_problems()
    env.finish(*problems)

# RESET
@cocotb.test(**WATCHDOG)
async def reset_mid_repass(dut):
    env = await start(dut, 50, poll=False)
    env.check_chains()
    build = build_of(env)
    first = drsd_packet("reset-first", 100, build, keep=True)
    reading = make_repass(first, 101, keep=True, prior=True, priors=agreeing(first, 12),
                          num_sym=2)
    await env.submit(first)
    await env.submit(reading)
    await hold_after(env, env.vec, "vectors_taken", first.vectors + reading.vectors // 2)
    env.vec.pause = False

    await hold_reset(dut, 7)
    forget_traffic(env)
    env.check_chains()

    # The closed chain's name starts a new first pass with priors
    fresh = with_priors(drsd_packet("reset-fresh", first.pkt_id, build, num_sc=8, model=False),
                        priors.random_priors(13, (2, 8, 12)))
    env.scoreboard.expect(fresh.records)
    problems = first_access_problems(
        env, *await first_cycle_accesses(env, fresh, with_priors=True))
    problems += await reset_values_problems(env, build)
    assert await env.push(fresh.staged()) == []
    env.note_pass(fresh)
    await finish(env, [fresh], problems)


@cocotb.test(**WATCHDOG)
async def reset_with_chain_retained(dut):
    env = await start(dut, 52, poll=False)
    env.check_chains()
    build = build_of(env)
    first = mmse_packet("idle-chain-first", 104, build, keep=True)
    await env.submit(first)
    await env.wait_records(budget([first]))
    await env.completions()
    await settle(env, 200)
    await state_check(env, "with the chain retained")
    problems = env.completion_problems()

    # The shortest reset the interface allows, the block idle with bank 0 retained
    await hold_reset(dut, RESET_LATENCY + 1)
    forget_traffic(env)
    env.check_chains()

    # The chain's name is free again and its repass is refused
    fresh = mmse_packet("idle-chain-fresh", first.pkt_id, build, num_sc=8, keep=True, model=False)
    with_priors(fresh, priors.random_priors(14, zero_priors(fresh).shape))
    env.scoreboard.expect(fresh.records)
    problems += first_access_problems(
        env, *await first_cycle_accesses(env, fresh, with_priors=True))
    problems += await reset_values_problems(env, build)
    stale = make_repass(first, 105, model=False)
    await env.submit(stale, expect_refusal=["DESC_ERR", "CHAIN_ERR"])
    assert await env.push(fresh.staged()) == []
    env.note_pass(fresh)
    end = make_repass(fresh, 106, prior=True, priors=agreeing(fresh, 15))
    await env.submit(end)
    await finish(env, [fresh, end], problems)


# TWO CHAINS
@cocotb.test(**WATCHDOG)
async def two_chains_open(dut):
    env = await begin(dut, 51)
    build = build_of(env)
    first = mmse_packet("two-a", 110, build, keep=True)
    second = drsd_packet("two-b", 111, build, keep=True)
    await env.submit(first)
    await env.submit(second)
    await env.wait_records(budget([first, second]))
    await settle(env, 100)
    await state_check(env, "with two chains retained")

    # Neither chain has its end queued, so no first pass is taken
    blocked = mmse_packet("two-c", 112, build, num_sc=8)
    await env.submit(blocked, expect_refusal=["DESC_ERR", "CHAIN_ERR"])
    third = mmse_packet("two-d", 113, build, keep=True, model=False)
    await env.submit(third, expect_refusal=["DESC_ERR", "CHAIN_ERR"])

    assert await env.release(first.pkt_id) == "RELEASED"
    await state_check(env, "after the release")
    await env.submit(blocked)
    end = make_repass(second, 114, prior=True, priors=agreeing(second, 14))
    await env.submit(end)
    await finish(env, [blocked, end])


# LONG CHAIN
@cocotb.test(**WATCHDOG)
async def long_chain(dut):
    env = await begin(dut, 52)
    build = build_of(env)
    pause = random.Random(152)
    env.set_output_pause(random_gaps(pause, 0.2))
    env.set_input_gaps(chan=random_gaps(pause, 0.1), vec=random_gaps(pause, 0.2),
                       prior=random_gaps(pause, 0.2))
    first = drsd_packet("long-first", 120, build, keep=True, num_sc=32, num_sym=2)
    passes = [first]
    for index in range(3):
        passes.append(mmse_packet(f"long-other-{index}", 130 + index, build, num_sc=24 + 8 * index))
        repass = make_repass(first, 121 + index, keep=index < 2, prior=True, vector_seed=index,
                             priors=priors.random_priors(20 + index, (2, 32, 12)))
        passes.append(repass)
    for packet in passes:
        await env.submit(packet)
    await finish(env, passes)


# RUNNERS
@pytest.mark.parametrize("testcase", cocotb_tests(__file__))
def test_chain_large(testcase):
    run_build(LARGE, "large", testcase, module="top.test_chain")


@pytest.mark.parametrize("testcase", cocotb_tests(__file__))
def test_chain_small(testcase):
    run_build(SMALL, "small", testcase, module="top.test_chain")
