"""DRSD state packer against the model's layout, field by field, with live values on unused streams."""

import random
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import Timer

from common.runner import run
from common.watchdog import WATCHDOG
from gmd_model import drsd
from gmd_model.formats import CPLX_W, FMANT_W, P_W, pack_complex, ufloat_pack

IQ_MIN = -(1 << 15)
IQ_MAX = (1 << 15) - 1
CORNERS = (0, -1, 1, IQ_MIN, IQ_MAX, -2, 0x4000, -0x4000)


def random_rows(rng, num_rx, style):
    """h_fold as (antenna, stream) pairs, shaped to reach every normalization case."""
    rows = [[(0, 0)] * drsd.LAYERS for _ in range(num_rx)]
    for k in range(drsd.LAYERS):
        case = style if style != "mixed" else rng.choice(["wide", "small", "corner", "zero", "minus"])
        bits = rng.randint(1, 16)
        for j in range(num_rx):
            if case == "wide":
                value = (rng.randint(IQ_MIN, IQ_MAX), rng.randint(IQ_MIN, IQ_MAX))
            elif case == "small":
                top = 1 << (bits - 1)
                value = (rng.randint(-top, top - 1), rng.randint(-top, top - 1))
            elif case == "corner":
                value = (rng.choice(CORNERS), rng.choice(CORNERS))
            elif case == "minus":
                value = (-1, -1)
            else:
                value = (0, 0)
            rows[j][k] = value
    return rows


def random_rotation(rng):
    top = 1 << (drsd.R_MANT_W - 1)
    return {"perm": [rng.randrange(4) for _ in range(drsd.LAYERS)],
            "r_exp": rng.randint(drsd.R_EXP_MIN, drsd.R_EXP_MAX),
            "r_diag": [rng.randrange(1 << drsd.R_MANT_W) for _ in range(drsd.LAYERS)],
            "r_off": [(rng.randint(-top, top - 1), rng.randint(-top, top - 1)) for _ in drsd.PAIRS]}


def drive(dut, word, rows, rots, fields, num_streams):
    h_fold = 0
    for j, row in enumerate(rows):
        for k, (real, imag) in enumerate(row):
            h_fold |= pack_complex(real, imag, 16) << (CPLX_W * (drsd.LAYERS * j + k))
    dut.word.value = word
    dut.h_fold.value = h_fold
    dut.rots.value = sum(drsd.rot_state_bits(rot) << (drsd.ROT_BLOCK_W * r) for r, rot in enumerate(rots))
    dut.e.value = fields["e"]
    dut.lambda_d.value = fields["lambda_d"]
    dut.lambda_inv.value = ufloat_pack(*fields["lambda_inv"])
    dut.ill.value = fields["ill"]
    dut.num_streams.value = num_streams


@cocotb.test(**WATCHDOG)
async def drsd_layout(dut):
    """Every stream count, rows at every normalization case, live rows and rotations past the count."""
    num_rx = int(cocotb.plusargs["num_rx"])
    rng = random.Random(23 + num_rx)
    styles = ["wide", "small", "corner", "zero", "minus", "mixed"]
    for trial in range(240):
        num_streams = 1 + trial % drsd.LAYERS
        rows = random_rows(rng, num_rx, styles[trial % len(styles)])
        rots = [random_rotation(rng) for _ in range(drsd.ROTATIONS)]
        fields = {"e": rng.randrange(16), "lambda_d": rng.randrange(1 << P_W),
                  "lambda_inv": (rng.randrange(1 << FMANT_W), rng.randint(-32, 31)), "ill": rng.getrandbits(1)}

        # model: rows through hw_rows, rotations past the stream count empty
        hw_mant, hw_exp = drsd.hw_rows(rows, num_rx, num_streams)
        kept = [rot if r < num_streams else drsd.empty_rotation() for r, rot in enumerate(rots)]
        expected = drsd.pack_state(hw_mant, hw_exp, kept, fields["e"], fields["lambda_d"], fields["lambda_inv"],
                                   fields["ill"], num_rx)

        seen = []
        for word in (0, 1):
            drive(dut, word, rows, rots, fields, num_streams)
            await Timer(1, unit="ns")
            seen.append(int(dut.data.value))
        got = drsd.unpack_state(*seen, num_rx)
        want = drsd.unpack_state(*expected, num_rx)
        label = f"trial {trial}, {num_streams} streams"
        for name in ("hw_mant", "hw_exp", "e", "lambda_d", "lambda_inv", "ill"):
            assert got[name] == want[name], f"{label}: {name} {got[name]} != model {want[name]}"
        for r in range(drsd.ROTATIONS):
            for name, value in want["rots"][r].items():
                assert got["rots"][r][name] == value, f"{label}: rotation {r} {name} differs"
        assert tuple(seen) == tuple(expected), f"{label}: bits outside the fields differ"


@pytest.mark.parametrize("num_rx", [8, 4])
def test_inv_drsd_pack(num_rx):
    run(f"inv_drsd_pack_{num_rx}", "gmd_inv_drsd_pack",
        ["rtl/gmd_pkg.sv", "rtl/units/drsd/gmd_drsd_pkg.sv", "rtl/units/inverter/gmd_inv_drsd_pack.sv"],
        "test_inv_drsd_pack", Path(__file__).parent, parameters={"NUM_RX": num_rx},
        plusargs=[f"+num_rx={num_rx}"])
