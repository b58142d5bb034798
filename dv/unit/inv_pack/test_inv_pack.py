"""State word packer against the model's packer, with live values offered for unused streams and pairs."""

import random
from pathlib import Path

import cocotb
from cocotb.triggers import Timer

from common.runner import run
from common.watchdog import WATCHDOG
from gmd_model.formats import (CPL_PAIR_W, CPL_SH_W, CPL_W, G_CPLX_W, G_EXP_W, G_MANT_W, UFLOAT_W,
                               pack_complex, to_unsigned)
from gmd_model.state import StreamState, SubcarrierState, pack_words

NUM_RX = 8
NUM_STREAMS = 8
DIM = 4
ANTENNA_SLOTS = 8  # DIM x GROUPS
HALF = NUM_STREAMS // 2
ORDER_W = 3


PAIRS = [(k, j) for k in range(NUM_STREAMS) for j in range(k + 1, NUM_STREAMS)]  # row-major, as on the port
G_LIMIT = 2 ** (G_MANT_W - 1)
CPL_LIMIT = 2 ** (CPL_W - 1)


def random_stream(rng):
    g = [(rng.randrange(-G_LIMIT, G_LIMIT), rng.randrange(-G_LIMIT, G_LIMIT)) for _ in range(NUM_RX)]
    return StreamState(g=g, g_exp=rng.randrange(-32, 32), bias=rng.getrandbits(UFLOAT_W),
                       noise=rng.getrandbits(UFLOAT_W))


def random_coupling(rng):
    return {pair: (rng.randrange(-CPL_LIMIT, CPL_LIMIT), rng.randrange(-CPL_LIMIT, CPL_LIMIT)) for pair in PAIRS}


def drive(dut, word, streams, order, ill, num_streams, c_sh, coupling):
    rows = streams[HALF * word:HALF * (word + 1)]
    g_rows = 0
    g_exp = 0
    for row, entry in enumerate(rows):
        for antenna, (real, imag) in enumerate(entry.g):
            g_rows |= pack_complex(real, imag, G_MANT_W) << (G_CPLX_W * (row * ANTENNA_SLOTS + antenna))
        g_exp |= to_unsigned(entry.g_exp, G_EXP_W) << (G_EXP_W * row)
    dut.word.value = word
    dut.g_rows.value = g_rows
    dut.g_exp.value = g_exp
    dut.bias.value = sum(entry.bias << (UFLOAT_W * s) for s, entry in enumerate(streams))
    dut.noise.value = sum(entry.noise << (UFLOAT_W * s) for s, entry in enumerate(streams))
    dut.c_sh.value = c_sh
    dut.pairs.value = sum(pack_complex(*coupling[pair], CPL_W) << (CPL_PAIR_W * n) for n, pair in enumerate(PAIRS))
    dut.order.value = sum(stream << (ORDER_W * s) for s, stream in enumerate(order))
    dut.ill.value = ill
    dut.num_streams.value = num_streams


@cocotb.test(**WATCHDOG)
async def unused_streams_are_zero(dut):
    """Every stream count with live values on every input: streams at or above the count pack as zero.

    The pairs are packed as given, because the coupling unit zeroes those of unused streams.
    """
    rng = random.Random(19)
    for trial in range(200):
        num_streams = 1 + trial % NUM_STREAMS
        streams = [random_stream(rng) for _ in range(NUM_STREAMS)]
        order = [rng.randrange(NUM_STREAMS) for _ in range(NUM_STREAMS)]
        ill = rng.getrandbits(1)
        c_sh = rng.getrandbits(CPL_SH_W)
        coupling = random_coupling(rng)
        kept = [entry if s < num_streams else StreamState(g=[(0, 0)] * NUM_RX) for s, entry in
                enumerate(streams)]
        expected = pack_words(SubcarrierState(streams=kept, order=order, ill=ill, c_sh=c_sh, coupling=coupling),
                              NUM_RX, NUM_STREAMS)
        for word in (0, 1):
            drive(dut, word, streams, order, ill, num_streams, c_sh, coupling)
            await Timer(1, unit="ns")
            seen = int(dut.data.value)
            assert seen == expected[word], \
                f"trial {trial}, {num_streams} streams, word {word}: {seen ^ expected[word]:#x} differs"


def test_inv_pack():
    run("inv_pack", "gmd_inv_pack", ["rtl/gmd_pkg.sv", "rtl/units/inverter/gmd_ldl_pkg.sv",
                                     "rtl/units/drsd/gmd_drsd_pkg.sv", "rtl/units/inverter/gmd_inv_pkg.sv",
                                     "rtl/units/inverter/gmd_inv_pack.sv"],
        "test_inv_pack", Path(__file__).parent)
