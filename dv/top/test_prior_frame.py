import random

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles

from common.runner import cocotb_tests
from top.env import random_gaps
from top.packets import LARGE, SMALL, gmd_model, make_packet, run_model, with_priors
from top.test_top import build_of, run_build, start

priors = gmd_model.priors
formats = gmd_model.formats

WATCHDOG = {"timeout_time": 4, "timeout_unit": "ms"}
PASS_SC = 8
PASS_SYM = 2
SNR_DB = 30.0

# Two-beat records: 80 LLRs fill both beats, 68 leave 12 lanes of the second beat unused
FULL_QAM = [5] * 8
PART_QAM = [5, 5, 5, 5, 5, 4, 3, 2]

SMALL_BUILD_SKIP = ("the small build has at most 4 streams and 40 LLRs per record, so no prior "
                    "record takes two beats")


# STIMULUS
def prior_pass(name, pkt_id, build, qam, seed):
    packet = make_packet(name, pkt_id, build, num_streams=len(qam), qam=qam, num_sc=PASS_SC,
                         num_sym=PASS_SYM, snr_db=SNR_DB, model=False)
    shape = (packet.num_sym, packet.num_sc, packet.llr_count)
    return with_priors(packet, priors.random_priors(seed, shape), model=False)


def beats_per_record(packet):
    return -(-packet.llr_count // formats.LLR_LANES)


def records_of(packet):
    """The pass's prior records as lists of beat words."""
    beats = packet.prior_beats()
    size = beats_per_record(packet)
    return [beats[index:index + size] for index in range(0, len(beats), size)]


def flat(records):
    beats = [word for record in records for word in record]
    return beats, [index == len(beats) - 1 for index in range(len(beats))]


def clean_stream(packet):
    return flat(records_of(packet))


def record_lost(packet):
    records = records_of(packet)
    del records[len(records) // 2]
    return flat(records)


def record_added(packet, seed):
    records = records_of(packet)
    extra = priors.random_priors(seed, (1, packet.llr_count))
    spare = packet.prior_beats(extra)
    records.insert(len(records) // 2, spare)
    return flat(records)


def tlast_one_beat_early(packet):
    beats, tlasts = clean_stream(packet)
    tlasts[-1], tlasts[-2] = False, True
    return beats, tlasts


def beat_lost(packet):
    """The second beat of the middle record is lost, so tlast lands on the first beat of the
    pass's last record by count."""
    records = records_of(packet)
    middle = len(records) // 2
    records[middle] = records[middle][:1]
    return flat(records)


def extra_tlast_on_first_beat(packet):
    """tlast on the first beat of the middle record as well as on the last beat."""
    beats, tlasts = clean_stream(packet)
    tlasts[beats_per_record(packet) * (packet.vectors // 2)] = True
    return beats, tlasts


def cut_on_first_beat(packet):
    """The stream ends with tlast on the first beat of the middle record."""
    records = records_of(packet)
    middle = len(records) // 2
    return flat(records[:middle] + [records[middle][:1]])


# PRIOR STREAM RULES
def realign(stream, passes):
    """Prior records each pass's vectors are detected with, and whether the pass sees a
    framing fault, from the stream as sent (word, tlast) and the passes in order.

    Records are taken by count. A tlast before the pass's last beat ends its priors, and a
    record it leaves incomplete counts as lost, so every vector from there on gets zeros. A
    pass whose last beat by count has no tlast discards beats through the next tlast.
    """
    position = 0
    results = []
    for packet in passes:
        size = beats_per_record(packet)
        records = np.zeros((packet.vectors, packet.llr_count), dtype=np.int64)
        fault = False
        for vector in range(packet.vectors):
            words = []
            last = False
            while len(words) < size and not last:
                word, last = stream[position]
                position += 1
                words.append(word)
            complete = len(words) == size
            final = vector == packet.vectors - 1
            if complete:
                records[vector] = priors.record_of_beats(words, packet.llr_count)
            if last and not (final and complete):
                fault = True
                break
            if final and not last:
                fault = True
                while not stream[position][1]:
                    position += 1
                position += 1
        results.append((records.reshape(packet.num_sym, packet.num_sc, -1), fault))
    assert position == len(stream), f"{len(stream) - position} prior beats left over"
    return results


def expect_realigned(passes, streams):
    """Run the model of every pass on the priors that the stream rules give it."""
    stream = [pair for beats, tlasts in streams for pair in zip(beats, tlasts)]
    results = realign(stream, passes)
    for packet, (detected, fault) in zip(passes, results):
        packet.detected_priors = detected
        packet.prior_frame_expected = fault
        run_model(packet)
    return results


def own_priors(packet, detected):
    return np.array_equal(detected, packet.priors)


def zero_from(detected, vector):
    flat_records = detected.reshape(-1, detected.shape[-1])
    return not flat_records[vector:].any() and flat_records[:vector].any()


# DRIVER
def budget(passes):
    cycles = sum(16 * packet.num_sc + 8 * packet.vectors + 400 for packet in passes)
    return 4 * cycles + 20000


def queue_pass(env, packet, beats, tlasts):
    """Queue a pass's channel and vector streams, a prior stream given beat by beat, and the
    pass's expected records."""
    env.send_beats(env.chan, *packet.chan_stream())
    env.send_beats(env.vec, *packet.vec_stream())
    env.send_beats(env.prior, beats, tlasts)
    env.priors_sent += len(beats)
    env.scoreboard.expect(packet.records)


async def push_pass(env, packet, beats, tlasts):
    raised = await env.push(packet.staged())
    assert not raised, f"pass {packet.pkt_id} refused: {raised}"
    queue_pass(env, packet, beats, tlasts)


async def completion_of(env, pkt_id, limit=400):
    for _ in range(limit):
        for entry in env.completed:
            if entry["PKT_ID"] == pkt_id:
                return entry
        await env.completions()
        await ClockCycles(env.dut.clk, 32)
    raise AssertionError(f"no completion entry for pass {pkt_id}")


def completion_problems(entry, packet):
    want = packet.completion
    expected = {"OUTCOME": want.outcome, "RECORDS": want.records, "ERASURES": want.erasures,
                "ILL_COUNT": want.ill_count, "PRIOR_FRAME": int(packet.prior_framing_error)}
    return [f"pass {packet.pkt_id}: CMPL0/1/2.{name} {entry[name]}, expected {value}"
            for name, value in expected.items() if entry[name] != value]


async def status_problems(env, label, fault, prior_id):
    status = await env.status()
    problems = []
    if status["PRIOR_FRAME"] != int(fault):
        problems.append(f"{label}: STATUS.PRIOR_FRAME {status['PRIOR_FRAME']}, expected "
                        f"{int(fault)}")
    frame_id = (await env.regs.fields("FRAME_ID"))["PRIOR_ID"]
    if frame_id != prior_id:
        problems.append(f"{label}: FRAME_ID.PRIOR_ID {frame_id}, expected {prior_id}")
    return problems


async def one_by_one(env, passes, streams):
    """Send each pass alone and check its records, completion, STATUS.PRIOR_FRAME and
    FRAME_ID.PRIOR_ID before the next is pushed."""
    problems = []
    prior_id = (await env.regs.fields("FRAME_ID"))["PRIOR_ID"]
    for packet, (beats, tlasts) in zip(passes, streams):
        await push_pass(env, packet, beats, tlasts)
        await env.wait_records(budget([packet]))
        problems += completion_problems(await completion_of(env, packet.pkt_id), packet)
        if packet.prior_framing_error:
            prior_id = packet.pkt_id
        problems += await status_problems(env, f"after pass {packet.pkt_id}",
                                          packet.prior_framing_error, prior_id)
        await env.clear_status("PRIOR_FRAME")
    return problems


async def back_to_back(env, passes, streams):
    """Push every pass at once with gaps on the input streams, then check each completion and
    the STATUS and FRAME_ID that the last faulty pass leaves."""
    problems = []
    prior_id = (await env.regs.fields("FRAME_ID"))["PRIOR_ID"]
    for packet, (beats, tlasts) in zip(passes, streams):
        await push_pass(env, packet, beats, tlasts)
    await env.wait_records(budget(passes))
    for packet in passes:
        problems += completion_problems(await completion_of(env, packet.pkt_id), packet)
    faulty = [packet.pkt_id for packet in passes if packet.prior_framing_error]
    problems += await status_problems(env, f"after passes {[p.pkt_id for p in passes]}",
                                      bool(faulty), faulty[-1] if faulty else prior_id)
    await env.clear_status("PRIOR_FRAME")
    return problems


async def begin(dut, seed):
    env = await start(dut, seed)
    await env.clear_status()
    return env


def gaps(env, seed):
    pause = random.Random(seed)
    env.set_input_gaps(vec=random_gaps(pause, 0.2), prior=random_gaps(pause, 0.3))


def report(env, label, passes):
    faults = ", ".join(f"{p.pkt_id}: PRIOR_FRAME {int(p.prior_framing_error)}" for p in passes)
    env.log.info(f"RESULT: {label}: {len(passes)} MMSE passes with two-beat prior records, "
                 f"{sum(p.vectors for p in passes)} records against the model ({faults})")


# LOST AND ADDED RECORDS
@cocotb.test(**WATCHDOG)
async def mmse_prior_record_lost(dut):
    env = await begin(dut, 71)
    build = build_of(env)
    problems = []
    for round_index, (run, qam) in enumerate(((one_by_one, FULL_QAM), (back_to_back, PART_QAM))):
        if run is back_to_back:
            gaps(env, 171)
        base = 10 + 10 * round_index
        faulty = prior_pass(f"frame-lost-{round_index}", base, build, qam, base)
        after = prior_pass(f"frame-lost-next-{round_index}", base + 1, build, qam, base + 1)
        streams = [record_lost(faulty), clean_stream(after)]
        (first, _), (second, second_fault) = expect_realigned([faulty, after], streams)

        # The records after the lost one move up a vector and the last vector gets zeros
        middle = faulty.vectors // 2
        moved = np.reshape(faulty.priors, (faulty.vectors, -1))[middle + 1:]
        assert np.array_equal(first.reshape(faulty.vectors, -1)[middle:-1], moved)
        assert zero_from(first, faulty.vectors - 1)
        assert own_priors(after, second) and not second_fault

        problems += await run(env, [faulty, after], streams)
        report(env, f"record lost upstream, {run.__name__}", [faulty, after])
    env.finish(*problems)


@cocotb.test(**WATCHDOG)
async def mmse_prior_record_added(dut):
    env = await begin(dut, 72)
    build = build_of(env)
    problems = []
    for round_index, (run, qam) in enumerate(((one_by_one, FULL_QAM), (back_to_back, PART_QAM))):
        if run is back_to_back:
            gaps(env, 172)
        base = 30 + 10 * round_index
        faulty = prior_pass(f"frame-added-{round_index}", base, build, qam, base)
        after = prior_pass(f"frame-added-next-{round_index}", base + 1, build, qam, base + 1)
        streams = [record_added(faulty, base + 5), clean_stream(after)]
        (first, first_fault), (second, second_fault) = expect_realigned([faulty, after], streams)

        # The vectors from the added record on take their priors one record late
        middle = faulty.vectors // 2
        assert own_priors(after, second) and not second_fault and first_fault
        assert not own_priors(faulty, first)
        assert np.array_equal(first.reshape(faulty.vectors, -1)[:middle],
                              np.reshape(faulty.priors, (faulty.vectors, -1))[:middle])

        problems += await run(env, [faulty, after], streams)
        report(env, f"record added upstream, {run.__name__}", [faulty, after])
    env.finish(*problems)


# TLAST ON THE WRONG BEAT
@cocotb.test(**WATCHDOG)
async def mmse_prior_tlast_one_beat_early(dut):
    env = await begin(dut, 73)
    build = build_of(env)
    problems = []
    for round_index, (run, qam) in enumerate(((one_by_one, FULL_QAM), (back_to_back, PART_QAM))):
        if run is back_to_back:
            gaps(env, 173)
        base = 50 + 10 * round_index
        passes = [prior_pass(f"frame-early-{round_index}-{index}", base + index, build, qam,
                             base + index) for index in range(3)]
        faulty, shifted, aligned = passes
        streams = [tlast_one_beat_early(faulty), clean_stream(shifted), clean_stream(aligned)]
        results = expect_realigned(passes, streams)

        # The beat left over opens the next pass, which is one beat out of step and lacks
        # tlast on its last beat by count, and the pass after it is aligned again
        (first, first_fault), (second, second_fault), (third, third_fault) = results
        assert first_fault and zero_from(first, faulty.vectors - 1)
        leftover = np.reshape(faulty.priors, (faulty.vectors, -1))[-1, formats.LLR_LANES:]
        count = len(leftover)
        assert np.array_equal(second.reshape(shifted.vectors, -1)[0, :count], leftover)
        assert second_fault and not own_priors(shifted, second)
        assert own_priors(aligned, third) and not third_fault

        problems += await run(env, passes, streams)
        report(env, f"tlast one beat early, {run.__name__}", passes)
    env.finish(*problems)


@cocotb.test(**WATCHDOG)
async def mmse_prior_tlast_on_first_beat(dut):
    env = await begin(dut, 74)
    build = build_of(env)
    problems = []
    cases = ((beat_lost, one_by_one, FULL_QAM), (cut_on_first_beat, one_by_one, PART_QAM),
             (beat_lost, back_to_back, PART_QAM), (cut_on_first_beat, back_to_back, FULL_QAM))
    for round_index, (fault, run, qam) in enumerate(cases):
        if run is back_to_back:
            gaps(env, 174 + round_index)
        base = 80 + 10 * round_index
        faulty = prior_pass(f"frame-first-beat-{round_index}", base, build, qam, base)
        after = prior_pass(f"frame-first-beat-next-{round_index}", base + 1, build, qam, base + 1)
        streams = [fault(faulty), clean_stream(after)]
        (first, first_fault), (second, second_fault) = expect_realigned([faulty, after], streams)

        # The record left incomplete is lost, so zeros run from it to the end of the pass
        incomplete = faulty.vectors - 1 if fault is beat_lost else faulty.vectors // 2
        assert first_fault and zero_from(first, incomplete)
        assert own_priors(after, second) and not second_fault

        problems += await run(env, [faulty, after], streams)
        report(env, f"tlast on the first beat of a record, {fault.__name__}, {run.__name__}",
               [faulty, after])

    # With the beat count right the rest of the pass opens the next one, whose own tlast is
    # then early, so the pass after that takes the next pass's records and the stream stays a
    # pass behind. A last pass pushed without beats of its own takes up the slack.
    for round_index, run in enumerate((one_by_one, back_to_back)):
        if run is back_to_back:
            gaps(env, 178)
        base = 130 + 10 * round_index
        passes = [prior_pass(f"frame-extra-tlast-{round_index}-{index}", base + index, build,
                             FULL_QAM, base + index) for index in range(4)]
        streams = [extra_tlast_on_first_beat(passes[0])]
        streams += [clean_stream(packet) for packet in passes[1:3]] + [([], [])]
        results = expect_realigned(passes, streams)
        assert [fault for _, fault in results] == [True, True, False, False]
        assert zero_from(results[0][0], passes[0].vectors // 2)
        assert own_priors(passes[1], results[2][0]) and own_priors(passes[2], results[3][0])

        problems += await run(env, passes, streams)
        report(env, f"tlast on the first beat of a record, beat count right, {run.__name__}",
               passes)
    env.finish(*problems)


# RUNNERS
FRAME_TESTS = cocotb_tests(__file__)


@pytest.mark.parametrize("testcase", FRAME_TESTS)
def test_prior_frame_large(testcase):
    run_build(LARGE, "large", testcase, module="top.test_prior_frame")


@pytest.mark.skip(reason=SMALL_BUILD_SKIP)
@pytest.mark.parametrize("testcase", FRAME_TESTS)
def test_prior_frame_small(testcase):
    run_build(SMALL, "small", testcase, module="top.test_prior_frame")
