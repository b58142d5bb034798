"""Bit patterns of rot_t, point_t and the candidate and metric buses of the DRSD back end."""

import sys
from pathlib import Path

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from gmd_model import drsd  # noqa: E402
from gmd_model.formats import pack_complex, pack_lanes, to_unsigned, ufloat_pack  # noqa: E402

MAX_CANDS = 18
LEVEL_W = 4
POINT_W = 2 * LEVEL_W
D_W = 40
DP_W = 46  # D' on the metric bus
MU_W = 32
QAM_W = 3
UFLOAT_W = 22
LLR_W = 8
PRIOR_SLOTS = 6
F_W = 60
LAYER_IDX_W = 2
SLICE_W = 2
PAIR_SLICES = 4


def slot_word(values):
    """slot_prior_t of up to 6 priors in record order, slot 0 in the low bits."""
    values = list(values) + [0] * (PRIOR_SLOTS - len(values))
    return pack_lanes(values, LLR_W)


def rot_word(rot, index, last_rot, lambda_inv, ill, prior=None, prior_scale=0):
    """rot_t pattern of one rotation dict in the model's naming, ill in bit 0.

    prior: per layer, the layer's stream's priors in record order (zero without PRIOR), and
    prior_scale: f. A rotation without "perm" gets layer i's stream as i.
    """
    prior = prior or [[]] * drsd.LAYERS
    fields = [
        (ill, 1),
        (ufloat_pack(*lambda_inv), UFLOAT_W),
        (pack_lanes(rot["mu"], MU_W), drsd.LAYERS * MU_W),
        (pack_lanes([pack_complex(re, im, drsd.COEF_W) for re, im in rot["rho"]], 2 * drsd.COEF_W),
         len(drsd.PAIRS) * 2 * drsd.COEF_W),
        (pack_lanes(rot["s"], drsd.COEF_W), drsd.LAYERS * drsd.COEF_W),
        (pack_lanes(rot["g"], drsd.COEF_W), drsd.LAYERS * drsd.COEF_W),
        (pack_lanes([pack_complex(re, im, drsd.Z_W) for re, im in rot["z"]], 2 * drsd.Z_W),
         drsd.LAYERS * 2 * drsd.Z_W),
        (pack_lanes(rot["layer_qam"], QAM_W), drsd.LAYERS * QAM_W),
        (sum(int(bool(used)) << i for i, used in enumerate(rot["layer_used"])), drsd.LAYERS),
        (last_rot, 1),
        (index, 2),
        (prior_scale, F_W),
        (pack_lanes([slot_word(layer) for layer in prior], PRIOR_SLOTS * LLR_W),
         drsd.LAYERS * PRIOR_SLOTS * LLR_W),
        (perm_word(rot.get("perm", range(drsd.LAYERS))), drsd.LAYERS * LAYER_IDX_W),
    ]
    word = 0
    low = 0
    for value, width in fields:
        word |= (int(value) & ((1 << width) - 1)) << low
        low += width
    return word


def perm_word(perm):
    """Stream of layer i in bits 2i + 1 to 2i."""
    return pack_lanes(list(perm), LAYER_IDX_W)


def point_word(point):
    a_i, a_q = point
    return to_unsigned(a_i, LEVEL_W) | to_unsigned(a_q, LEVEL_W) << LEVEL_W


def cand_words(cands, filler):
    """cand_valid and cand patterns, valid candidates packed from slot 0, filler points after them."""
    points = list(cands) + list(filler)[:MAX_CANDS - len(cands)]
    valid = (1 << len(cands)) - 1
    return valid, pack_lanes([point_word(p) for p in points], POINT_W)


def split_slices(rng, count, spread):
    """Sizes of the PAIR_SLICES slices of a pair rotation with count pairs.

    spread "even" fills the slices in turn, "front" fills each slice before the next, and
    "random" draws the sizes, so that a slice may stay empty.
    """
    assert 1 <= count <= PAIR_SLICES * MAX_CANDS
    if spread == "even":
        return [count // PAIR_SLICES + (1 if k < count % PAIR_SLICES else 0) for k in range(PAIR_SLICES)]
    if spread == "front":
        sizes = []
        for _ in range(PAIR_SLICES):
            sizes.append(min(MAX_CANDS, count - sum(sizes)))
        return sizes
    sizes = [0] * PAIR_SLICES
    weights = [rng.random() for _ in range(PAIR_SLICES)]
    for _ in range(count):
        open_slices = [k for k in range(PAIR_SLICES) if sizes[k] < MAX_CANDS]
        sizes[rng.choices(open_slices, [weights[k] for k in open_slices])[0]] += 1
    return sizes
