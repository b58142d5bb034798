"""Row normalization and filtered noise of G against the model, with calls 4 and 8 cycles apart."""

import random
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from common.runner import run
from common.watchdog import WATCHDOG
from gmd_model import inverter
from gmd_model.formats import FMANT_W, G_EXP_W, G_MANT_W, pack_complex, to_signed, to_unsigned

DIM = 4
MANT_W = 24
MEXP_W = 8
EXP_W = 4
NOISE_W = 32
LATENCY = 11  # call to rows and noise, GNORM_LATENCY of the inverter section
G_CPLX_W = 2 * G_MANT_W
GNOISE_EXP_W = 12
GNOISE_W = FMANT_W + GNOISE_EXP_W
UFLOAT_EXP_RANGE = range(-32, 32)


class Call:
    """One call: GROUPS blocks of 4x4 mantissas (re, im) with their exponents, e and the antennas' variances."""

    def __init__(self, mants, exps, e, variances):
        self.mants = mants  # int64 (GROUPS, 4, 4, 2)
        self.exps = exps
        self.e = e
        self.variances = variances  # 4 GROUPS U0.32 values

    def blocks(self):
        return [[(self.mants[g][None], np.array([self.exps[g]], dtype=np.int64)) for g in range(len(self.exps))]]

    def norms(self):
        """(n_k, weight) of each row from the model."""
        aligned, x, p = inverter.aligned_rows(self.blocks())
        return [inverter.row_norm(aligned[0, row], x[0, row], p[0, row], self.e, self.variances)
                for row in range(DIM)]

    def expected(self):
        """Rows, exponents and unclamped noise (mant, exp) from the model, row by row."""
        mant, g_exp = inverter.g_rows(self.blocks(), np.array([self.e], dtype=np.int64))
        noise = [inverter.noise_float(n, weight) for n, weight in self.norms()]
        return mant[0], g_exp[0], noise


def random_variances(rng, groups):
    """Floored variances of every kind, with unused antennas at zero and the widest product reached."""
    kind = rng.random()
    if kind < 0.04:
        return [0] * (DIM * groups)
    if kind < 0.1:
        return [(1 << NOISE_W) - 1] * (DIM * groups)
    used = rng.randrange(1, DIM * groups + 1)
    values = [rng.choice((16, 17, (1 << NOISE_W) - 1, rng.getrandbits(NOISE_W), rng.getrandbits(12),
                          rng.getrandbits(24))) for _ in range(used)]
    return [max(16, v) for v in values] + [0] * (DIM * groups - used)


def random_call(rng, groups):
    """Blocks of random scale, so that alignment shifts, small rows and zero rows all occur."""
    mants = np.zeros((groups, DIM, DIM, 2), dtype=np.int64)
    for g in range(groups):
        for row in range(DIM):
            kind = rng.random()
            if kind < 0.08:
                continue
            if kind < 0.14:
                mants[g, row] = [[rng.choice((0, -1)) for _ in range(2)] for _ in range(DIM)]
                continue
            if kind < 0.2:
                # every component -1.0 gives |q| = 2^16 and the largest a_ki
                mants[g, row] = -(1 << (MANT_W - 1))
                continue
            bits = rng.randrange(1, MANT_W)
            limit = 1 << (bits - 1)
            mants[g, row] = [[rng.randrange(-limit, limit) for _ in range(2)] for _ in range(DIM)]
    exps = [rng.randrange(-128, 128) if rng.random() < 0.2 else rng.randrange(-12, 12) for _ in range(groups)]
    return Call(mants, exps, rng.randrange(1 << EXP_W), random_variances(rng, groups))


def carry_call(rng, groups):
    """Rows whose n_k has 17 leading ones, so that the mantissa rounds up to 2^16.

    Every component has at most 16 bits and both blocks share one exponent, so q equals m'. Only
    antenna 0 has a variance, chosen from a_00 so that a_00 X_0' has 17 leading ones.
    """
    mants = np.zeros((groups, DIM, DIM, 2), dtype=np.int64)
    for g in range(groups):
        for row in range(DIM):
            mants[g, row] = [[rng.randrange(-(1 << 15), 1 << 15) for _ in range(2)] for _ in range(DIM)]
    mants[0, :, 0, 0] = (1 << 15) + rng.randrange(1 << 14)
    a = int(mants[0, 0, 0, 0]) ** 2 + int(mants[0, 0, 0, 1]) ** 2
    top = a.bit_length() + 31
    variance = -(-((1 << top) - (1 << (top - 18))) // a)
    assert 16 <= variance < 1 << NOISE_W
    call = Call(mants, [10] * groups, rng.randrange(1 << EXP_W), [variance] + [0] * (DIM * groups - 1))
    n = a * variance
    assert n >> (top - 17) == (1 << 17) - 1 and n.bit_length() == top, "row 0 does not round up"
    return call


def pack_call(dut, call, groups):
    block = 0
    for g in range(groups):
        for i in range(DIM):
            for j in range(DIM):
                real, imag = (int(v) for v in call.mants[g, i, j])
                block |= pack_complex(real, imag, MANT_W) << (2 * MANT_W * (DIM * (DIM * g + i) + j))
    dut.in_block.value = block
    dut.in_x.value = sum(to_unsigned(x, MEXP_W) << (MEXP_W * g) for g, x in enumerate(call.exps))
    dut.in_e.value = call.e
    dut.in_vars.value = sum(v << (NOISE_W * i) for i, v in enumerate(call.variances))


def unpack_rows(dut, groups):
    rows = int(dut.out_g.value)
    exps = int(dut.out_exp.value)
    noise = int(dut.out_noise.value)
    slots = DIM * groups
    mant = np.zeros((DIM, slots, 2), dtype=np.int64)
    for row in range(DIM):
        for antenna in range(slots):
            field = (rows >> (G_CPLX_W * (row * slots + antenna))) & ((1 << G_CPLX_W) - 1)
            for part in range(2):
                value = (field >> (G_MANT_W * part)) & ((1 << G_MANT_W) - 1)
                mant[row, antenna, part] = value - (1 << G_MANT_W) if value >> (G_MANT_W - 1) else value
    g_exp = []
    for row in range(DIM):
        value = (exps >> (G_EXP_W * row)) & ((1 << G_EXP_W) - 1)
        g_exp.append(value - (1 << G_EXP_W) if value >> (G_EXP_W - 1) else value)
    fields = [(noise >> (GNOISE_W * row)) & ((1 << GNOISE_W) - 1) for row in range(DIM)]
    return mant, g_exp, [(field & ((1 << FMANT_W) - 1), to_signed(field >> FMANT_W, GNOISE_EXP_W)) for field in fields]


async def run_calls(dut, calls, spacing):
    """Drive the calls spacing cycles apart and check each result from LATENCY to LATENCY + spacing - 1."""
    groups = int(dut.GROUPS.value)
    cycle = 0
    starts = {}
    seen = []
    for index in range(len(calls) * spacing + LATENCY + spacing):
        if index % spacing == 0 and index // spacing < len(calls):
            call = calls[index // spacing]
            pack_call(dut, call, groups)
            dut.in_en.value = 1
            starts[cycle] = call
        else:
            dut.in_en.value = 0
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycle += 1
        for start, call in starts.items():
            age = cycle - start
            if LATENCY <= age < LATENCY + spacing:
                assert int(dut.out_en.value) == (age == LATENCY), f"out_en at {age} cycles"
                want_mant, want_exp, want_noise = call.expected()
                mant, g_exp, noise = unpack_rows(dut, groups)
                assert np.array_equal(mant, want_mant), f"call at {start}, {age} cycles: G rows"
                assert g_exp == [int(v) for v in want_exp], f"call at {start}, {age} cycles: g_exp"
                assert noise == want_noise, f"call at {start}, {age} cycles: noise {noise} != {want_noise}"
                seen.append(call)
        await FallingEdge(dut.clk)
    assert len(set(map(id, seen))) == len(calls), "a call was never checked"


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.in_en.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test(**WATCHDOG)
async def random_calls(dut):
    """Random blocks, 4 cycles apart as in the large build and 8 apart as with four streams or fewer."""
    groups = int(dut.GROUPS.value)
    rng = random.Random(23)
    calls = [random_call(rng, groups) for _ in range(210)]
    norms = [(n, inverter.noise_float(n, weight)) for call in calls for n, weight in call.norms()]
    assert any(exp > UFLOAT_EXP_RANGE[-1] for _, (_, exp) in norms), "no noise above the ufloat_t range"
    assert any(n > 0 and exp < UFLOAT_EXP_RANGE[0] for n, (_, exp) in norms), "no nonzero noise below it"
    assert any(not any(call.variances) for call in calls), "no call without variances"
    widest = Call(np.full((groups, DIM, DIM, 2), -(1 << (MANT_W - 1)), dtype=np.int64), [0] * groups, 15,
                  [(1 << NOISE_W) - 1] * (DIM * groups))
    largest = DIM * groups * (1 << 33) * ((1 << NOISE_W) - 1)
    assert all(n == largest for n, _ in widest.norms()), "the widest call does not reach the largest n_k"
    calls.insert(75, widest)
    await start(dut)
    await run_calls(dut, calls[:150], 4)
    await run_calls(dut, calls[150:], 8)


@cocotb.test(**WATCHDOG)
async def mantissa_carry(dut):
    """Noise mantissas that round up to 2^16 and take the exponent one higher."""
    groups = int(dut.GROUPS.value)
    rng = random.Random(29)
    await start(dut)
    await run_calls(dut, [carry_call(rng, groups) for _ in range(20)], 4)


def exponent_call(rng, groups, target):
    """A call whose row 0 has N_k with exponent target, from one component of 1 and a power-of-two variance.

    With p = 1, q = 2^15 and X_0' = 2^(L - 1), n_k = 2^(29 + L) and the exponent is L + 2x + 2e - 77.
    The other rows are random.
    """
    while True:
        e = rng.randrange(1 << EXP_W)
        length = rng.randrange(5, NOISE_W + 1)
        twice_x = target + 77 - length - 2 * e
        if twice_x % 2 == 0 and -128 <= twice_x // 2 < 128:
            break
    call = random_call(rng, groups)
    call.mants[:, 0] = 0
    call.mants[0, 0, 0] = (1, 0)
    call.exps = [twice_x // 2] * groups
    call.e = e
    call.variances[0] = 1 << (length - 1)
    return call


@cocotb.test(**WATCHDOG)
async def exponent_range(dut):
    """N_k exponents across the whole gnoise_t range, on both sides of the ufloat_t range and at its edges."""
    groups = int(dut.GROUPS.value)
    rng = random.Random(31)
    targets = [-328, -250, -120, -64, -34, -33, -32, -31, 0, 30, 31, 32, 33, 64, 120, 200]
    calls = []
    for target in targets:
        for _ in range(3):
            call = exponent_call(rng, groups, target)
            assert call.expected()[2][0][1] == target, f"row 0 does not reach exponent {target}"
            calls.append(call)
    for x, e in ((127, 15), (-128, 0)):
        calls.append(Call(np.full((groups, DIM, DIM, 2), -(1 << (MANT_W - 1)), dtype=np.int64), [x] * groups, e,
                          [(1 << NOISE_W) - 1] * (DIM * groups)))
    exps = [exp for call in calls for _, exp in call.expected()[2]]
    assert max(exps) > 280, "the largest exponent is not reached"
    await start(dut)
    await run_calls(dut, calls, 4)


@pytest.mark.parametrize("groups", [2, 1])
def test_inv_gnorm(groups):
    run(f"inv_gnorm_{groups}", "gmd_inv_gnorm",
        ["rtl/gmd_pkg.sv", "rtl/units/inverter/gmd_ldl_pkg.sv", "rtl/units/drsd/gmd_drsd_pkg.sv",
         "rtl/units/inverter/gmd_inv_pkg.sv",
         "rtl/units/inverter/gmd_ldl_mul.sv", "rtl/units/inverter/gmd_cmat_norm.sv",
         "rtl/units/inverter/gmd_inv_gnoise.sv", "rtl/units/inverter/gmd_inv_gnorm.sv",
         "dv/checkers/gmd_inv_gnorm_chk.sv"],
        "test_inv_gnorm", Path(__file__).parent, parameters={"GROUPS": groups})
