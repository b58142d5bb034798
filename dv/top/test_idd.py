import dataclasses
import random

import cocotb
import numpy as np
import pytest

from common.runner import cocotb_tests
from top.env import random_gaps
from top.packets import LARGE, SMALL, Packet, gmd_model, make_repass, run_model
from top.test_drsd import arrival, budget
from top.test_prior import chain_problems, start_chains, wait_for_slot
from top.test_top import build_of, run_build

from gmd_model import ldpc  # noqa: E402  (on the path once top.packets is imported)

formats = gmd_model.formats
QAM_NAMES = gmd_model.constellation.QAM_NAMES


def points_of(build, mode, pair=0):
    """The loop's points that run on a build: MMSE at the build's own size, DRSD at 4x4."""
    if mode == formats.MODE_MMSE:
        return [point for point in ldpc.IDD_POINTS
                if point.mode == mode and point.build == build]
    return [dataclasses.replace(point, build=build) for point in ldpc.IDD_POINTS
            if point.mode == mode and point.pair == pair and point.build == LARGE]


def describe(point):
    mode = "MMSE" if point.mode == formats.MODE_MMSE else "DRSD pair" if point.pair else "DRSD"
    return (f"{mode} {point.num_streams}x{point.num_rx} {QAM_NAMES[point.qam]} rho {point.rho} "
            f"{point.snr_db} dB")


def rates(result):
    return (f"BER {result.ber:.2e} ({result.bit_errors} of {result.message_bits} bits), "
            f"BLER {result.bler:.3f} ({result.block_errors} of {len(result.decoded.bits)} words)")


# LOOP
async def idd_loop(dut, mode, seed, pair=0):
    env = await start_chains(dut, seed)
    build = build_of(env)
    rng = random.Random(seed)
    env.set_output_pause(random_gaps(rng, 0.1))
    env.set_input_gaps(prior=random_gaps(rng, 0.1))
    points = points_of(build, mode, pair)
    assert points, f"no IDD point for the {build} build"

    failures = []
    low, high = ldpc.IDD_FIRST_PASS_BER
    for index, point in enumerate(points):
        frame = ldpc.idd_frame(point)
        pkt_id = 10 + 2 * index
        first = run_model(Packet(pkt_id, frame.link, build, llr_scale=point.llr_scale,
                                 mode=point.mode, counter_hyp=point.descriptor().counter_hyp,
                                 pair=bool(point.pair), keep=True))
        await wait_for_slot(env)
        await env.submit(first)
        await env.wait_records(budget([first]))

        # The priors come from the block's own records, so the loop runs on the RTL
        first_pass = ldpc.decode_pass(frame, arrival(env, first))
        priors = ldpc.feedback_priors(frame, first_pass)
        second = make_repass(first, pkt_id + 1, prior=True, priors=priors)
        await env.submit(second)
        await env.wait_records(budget([second], slowdown=2))
        second_pass = ldpc.decode_pass(frame, arrival(env, second))

        name = describe(point)
        dut._log.info(f"RESULT: IDD {name}, {point.codewords} codewords: first pass "
                      f"{rates(first_pass)}; second pass with priors {rates(second_pass)}")
        if not low <= first_pass.ber <= high:
            failures.append(f"{name}: first-pass coded BER {first_pass.ber:.2e} outside "
                            f"{low:g} to {high:g}")
        if second_pass.bit_errors >= first_pass.bit_errors and first_pass.bit_errors:
            failures.append(f"{name}: the pass with priors does not lower the coded BER")
        moved = int(np.count_nonzero(arrival(env, second) != arrival(env, first)))
        if not moved:
            failures.append(f"{name}: the priors changed no LLR of the second pass")
    failures += await chain_problems(env)
    env.finish(*failures)


@cocotb.test()
async def idd_mmse(dut):
    await idd_loop(dut, formats.MODE_MMSE, 61)


@cocotb.test()
async def idd_drsd(dut):
    await idd_loop(dut, formats.MODE_DRSD, 62)


@cocotb.test()
async def idd_pair(dut):
    await idd_loop(dut, formats.MODE_DRSD, 63, pair=1)


# RUNNERS
IDD_TESTS = cocotb_tests(__file__)


@pytest.mark.parametrize("testcase", IDD_TESTS)
def test_idd_large(testcase):
    run_build(LARGE, "large", testcase, module="top.test_idd")


@pytest.mark.parametrize("testcase", IDD_TESTS)
def test_idd_small(testcase):
    run_build(SMALL, "small", testcase, module="top.test_idd")
