"""State word packer against the model's packer and noise scaling, with live values offered for unused streams and
pairs."""

import random
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import Timer

from common.runner import run
from common.watchdog import WATCHDOG
from gmd_model import inverter
from gmd_model.formats import (CPL_PAIR_W, CPL_SH_W, CPL_W, FMANT_W, G_CPLX_W, G_EXP_W, G_MANT_W, UFLOAT_W,
                               pack_complex, to_unsigned, ufloat_pack, ufloat_unpack)
from gmd_model.state import StreamState, SubcarrierState, pack_words

DIM = 4
ORDER_W = 3
G_LIMIT = 2 ** (G_MANT_W - 1)
CPL_LIMIT = 2 ** (CPL_W - 1)
GNOISE_EXP_W = 12
GNOISE_W = FMANT_W + GNOISE_EXP_W


class Shape:
    """Build of the packer under test, from its parameters."""

    def __init__(self, dut):
        self.num_rx = int(dut.NUM_RX.value)
        self.num_streams = int(dut.NUM_STREAMS.value)
        self.slots = DIM * int(dut.GROUPS.value)  # antenna slots of a G row on the port
        self.half = self.num_streams // 2
        self.pairs = [(k, j) for k in range(self.num_streams) for j in range(k + 1, self.num_streams)]


def random_bias(rng):
    """A bias with b_e of 0 to 31 as beta_k >= 1 gives, now and then a negative b_e or a zero mantissa."""
    kind = rng.random()
    if kind < 0.03:
        return ufloat_pack(0, rng.randrange(-32, 32))
    exp = rng.randrange(-32, 0) if kind < 0.1 else rng.randrange(32)
    return ufloat_pack(rng.randrange(1 << (FMANT_W - 1), 1 << FMANT_W), exp)


def random_noise(rng, bias):
    """Unscaled noise (mant, exp): zero, or an exponent that puts the stored one near or at either clamp,
    or anywhere in gnoise_t."""
    kind = rng.random()
    if kind < 0.08:
        return 0, 0
    mant = rng.choice((1 << (FMANT_W - 1), (1 << FMANT_W) - 1, rng.randrange(1 << (FMANT_W - 1), 1 << FMANT_W)))
    if kind < 0.7:
        edges = (-34, -33, -32, -31, 30, 31, 32, 33)
        stored = rng.choice(edges) if kind < 0.35 else rng.randrange(-40, 40)
        return mant, stored - 2 * ufloat_unpack(bias)[1] - 2
    return mant, rng.randrange(-(1 << (GNOISE_EXP_W - 1)), 1 << (GNOISE_EXP_W - 1))


def random_stream(rng, shape):
    """A stream's state with its stored noise from the model, and the unscaled noise that the packer takes."""
    g = [(rng.randrange(-G_LIMIT, G_LIMIT), rng.randrange(-G_LIMIT, G_LIMIT)) for _ in range(shape.num_rx)]
    bias = random_bias(rng)
    unscaled = random_noise(rng, bias)
    stored = inverter.stored_noise(*unscaled, ufloat_unpack(bias)[1])
    entry = StreamState(g=g, g_exp=rng.randrange(-32, 32), bias=bias, noise=ufloat_pack(*stored))
    return entry, unscaled


def gnoise_pack(mant, exp):
    return (to_unsigned(exp, GNOISE_EXP_W) << FMANT_W) | mant


def random_coupling(rng, shape):
    return {pair: (rng.randrange(-CPL_LIMIT, CPL_LIMIT), rng.randrange(-CPL_LIMIT, CPL_LIMIT))
            for pair in shape.pairs}


def drive(dut, shape, word, streams, unscaled, order, ill, num_streams, c_sh, coupling):
    """Both words of a build with more than four streams take their own four rows, a smaller build
    takes rows by stream index."""
    rows = streams[shape.half * word:shape.half * (word + 1)] if shape.num_streams > DIM else streams
    g_rows = 0
    g_exp = 0
    for row, entry in enumerate(rows):
        for antenna, (real, imag) in enumerate(entry.g):
            g_rows |= pack_complex(real, imag, G_MANT_W) << (G_CPLX_W * (row * shape.slots + antenna))
        g_exp |= to_unsigned(entry.g_exp, G_EXP_W) << (G_EXP_W * row)
    dut.word.value = word
    dut.g_rows.value = g_rows
    dut.g_exp.value = g_exp
    dut.bias.value = sum(entry.bias << (UFLOAT_W * s) for s, entry in enumerate(streams))
    dut.noise.value = sum(gnoise_pack(*noise) << (GNOISE_W * s) for s, noise in enumerate(unscaled))
    dut.c_sh.value = c_sh
    dut.pairs.value = sum(pack_complex(*coupling[pair], CPL_W) << (CPL_PAIR_W * n)
                          for n, pair in enumerate(shape.pairs))
    dut.order.value = sum(stream << (ORDER_W * s) for s, stream in enumerate(order))
    dut.ill.value = ill
    dut.num_streams.value = num_streams


@cocotb.test(**WATCHDOG)
async def unused_streams_are_zero(dut):
    """Every stream count with live values on every input: streams at or above the count pack as zero.

    The pairs are packed as given, because the coupling unit zeroes those of unused streams. Each used
    stream's noise is stored as N_k x 4^(b_e + 1) and clamped.
    """
    shape = Shape(dut)
    rng = random.Random(19)
    stored_exps = set()
    bias_exps = set()
    for trial in range(200):
        num_streams = 1 + trial % shape.num_streams
        drawn = [random_stream(rng, shape) for _ in range(shape.num_streams)]
        streams = [entry for entry, _ in drawn]
        unscaled = [noise for _, noise in drawn]
        for entry, (mant, exp) in drawn[:num_streams]:
            bias_exp = ufloat_unpack(entry.bias)[1]
            bias_exps.add(bias_exp)
            scaled = exp + 2 * bias_exp + 2
            if not mant:
                stored_exps.add("zero with b_e above 15" if bias_exp > 15 else "zero")
            elif scaled < -32:
                stored_exps.add("below the range")
            elif scaled > 31:
                stored_exps.add("above the range")
            else:
                stored_exps.add(scaled)
        order = [rng.randrange(shape.num_streams) for _ in range(shape.num_streams)]
        ill = rng.getrandbits(1)
        c_sh = rng.getrandbits(CPL_SH_W)
        coupling = random_coupling(rng, shape)
        kept = [entry if s < num_streams else StreamState(g=[(0, 0)] * shape.num_rx) for s, entry in
                enumerate(streams)]
        expected = pack_words(SubcarrierState(streams=kept, order=order, ill=ill, c_sh=c_sh, coupling=coupling),
                              shape.num_rx, shape.num_streams)
        for word in (0, 1):
            drive(dut, shape, word, streams, unscaled, order, ill, num_streams, c_sh, coupling)
            await Timer(1, unit="ns")
            seen = int(dut.data.value)
            assert seen == expected[word], \
                f"trial {trial}, {num_streams} streams, word {word}: {seen ^ expected[word]:#x} differs"
    assert set(range(32)) <= bias_exps, f"b_e of {sorted(set(range(32)) - bias_exps)} not drawn"
    for want in ("below the range", -32, 31, "above the range", "zero with b_e above 15"):
        assert want in stored_exps, f"no used stream with stored noise {want}"


@pytest.mark.parametrize("num_rx, num_streams", [(8, 8), (4, 4), (2, 2)])
def test_inv_pack(num_rx, num_streams):
    run(f"inv_pack_{num_rx}x{num_streams}", "gmd_inv_pack",
        ["rtl/gmd_pkg.sv", "rtl/units/inverter/gmd_ldl_pkg.sv", "rtl/units/drsd/gmd_drsd_pkg.sv",
         "rtl/units/inverter/gmd_inv_pkg.sv", "rtl/units/inverter/gmd_inv_pack.sv"],
        "test_inv_pack", Path(__file__).parent,
        parameters={"NUM_RX": num_rx, "NUM_STREAMS": num_streams, "GROUPS": 2 if num_rx > DIM else 1})
