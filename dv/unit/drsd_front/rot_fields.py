"""Bit patterns of rot_t and point_t shared by the DRSD front end and candidate generator tests."""

from gmd_model.formats import to_signed, to_unsigned, ufloat_pack, ufloat_unpack

LAYERS = 4
PAIRS = 6
Z_W = 26
COEF_W = 23
MU_W = 32
QAM_W = 3
UFLOAT_W = 22
LEVEL_W = 4
MAX_CANDS = 18
LLR_W = 8
PRIOR_SLOTS = 6
F_W = 60

# rot_t fields, low bits first: (name, element width, count, signed, complex)
ROT_FIELDS = (("ill", 1, 1, False, False), ("lambda_inv", UFLOAT_W, 1, False, False),
              ("mu", MU_W, LAYERS, False, False), ("rho", COEF_W, PAIRS, True, True),
              ("s", COEF_W, LAYERS, True, False), ("g", COEF_W, LAYERS, True, False),
              ("z", Z_W, LAYERS, True, True), ("layer_qam", QAM_W, LAYERS, False, False),
              ("layer_used", 1, LAYERS, False, False), ("last_rot", 1, 1, False, False),
              ("rot", 2, 1, False, False), ("prior_scale", F_W, 1, False, False),
              ("prior", LLR_W, LAYERS * PRIOR_SLOTS, True, False), ("perm", 2, LAYERS, False, False))
ROT_W = sum(width * count * (2 if cplx else 1) for _, width, count, _, cplx in ROT_FIELDS)


def pack_rot(fields):
    """rot_t from a dict of lists (scalars for single fields, (re, im) for complex ones).

    prior (layer-major, slot 0 first), prior_scale and perm (stream of each layer, layer 0 first)
    are zero when left out.
    """
    word = 0
    low = 0
    for name, width, count, _, cplx in ROT_FIELDS:
        default = [0] * count if count > 1 else 0
        value = fields.get(name, default) if name in ("prior", "prior_scale", "perm") else fields[name]
        values = value if count > 1 else [value]
        if name == "lambda_inv":
            values = [ufloat_pack(*fields[name])]
        for value in values:
            parts = value if cplx else (value,)
            for part in parts:
                word |= to_unsigned(int(part), width) << low
                low += width
    return word


def unpack_rot(word):
    word = int(word)
    fields = {}
    low = 0
    for name, width, count, signed, cplx in ROT_FIELDS:
        values = []
        for _ in range(count):
            parts = []
            for _ in range(2 if cplx else 1):
                raw = (word >> low) & ((1 << width) - 1)
                parts.append(to_signed(raw, width) if signed else raw)
                low += width
            values.append(tuple(parts) if cplx else parts[0])
        fields[name] = values if count > 1 else values[0]
    fields["lambda_inv"] = ufloat_unpack(fields["lambda_inv"])
    return fields


def unpack_points(word, count=MAX_CANDS):
    """point_t array, index 0 in the low bits, each as (a_I, a_Q)."""
    word = int(word)
    points = []
    for index in range(count):
        raw = (word >> (2 * LEVEL_W * index)) & ((1 << (2 * LEVEL_W)) - 1)
        points.append((to_signed(raw & 0xF, LEVEL_W), to_signed(raw >> LEVEL_W, LEVEL_W)))
    return points
