import numpy as np

# BUILD CEILINGS
MAX_RX = 8
MAX_STREAMS = 8
MAX_SUBCARRIERS = 1024

# PORT FORMATS
IQ_W = 16
IQ_FRAC = 15
CPLX_W = 2 * IQ_W
NOISE_W = 32
NOISE_FRAC = 32
LLR_W = 8
LLR_LANES = 40
LLR_MAX = 127

# DESCRIPTOR FIELDS
PKT_ID_W = 8
SC_W = 10
SC_CNT_W = 11
SYM_W = 12
STREAM_CNT_W = 4
QAM_W = 3
LLR_SCALE_W = 8
LLR_SCALE_FRAC = 4
MAX_AXIS_BITS = 5
MAX_SYM_BITS = 2 * MAX_AXIS_BITS
DESC_DEPTH = 8
CMPL_DEPTH = 8

# PREPROCESSING FORMATS
EXP_W = 4
P_W = 38
P_FRAC = 30
FLOOR_W = 32
FLOOR_FRAC = 30
ILL_SHIFT_W = 4
ILL_SHIFT_RESET = 10
SC_PERIOD = 8

# INVERTER MATRIX FORMAT
INV_MANT_W = 24
INV_EXP_W = 8

# STATE FIELD FORMATS
G_MANT_W = 12
G_FRAC = G_MANT_W - 1
G_CPLX_W = 2 * G_MANT_W
G_EXP_W = 6
FMANT_W = 16
FEXP_W = 6
UFLOAT_W = FMANT_W + FEXP_W
CPL_W = 10  # coupling term mantissa per component
CPL_FRAC = 10  # before the subcarrier's shift c_sh
CPL_SH_W = 4
CPL_PAIR_W = 2 * CPL_W

# DETECTION FORMATS
EST_W = 18
EST_FRAC = 14
XBAR_W = 16
XBAR_FRAC = 14
VAR_W = 16
VAR_FRAC = 14

# ENCODINGS
MODE_MMSE = 0
MODE_DRSD = 1
OUTCOME_OK = 0
OUTCOME_ABORTED = 1


def build_widths(num_rx):
    """State word width and MMSE stream block width of a build."""
    word_w = 1280 if num_rx > 4 else 1024
    block_w = G_CPLX_W * num_rx + G_EXP_W + 2 * UFLOAT_W
    return word_w, block_w


# TWO'S COMPLEMENT
def to_unsigned(value, width):
    """Two's complement bit pattern of a signed value (array or int)."""
    if isinstance(value, (int, np.integer)):
        return int(value) & ((1 << width) - 1)
    return np.asarray(value, dtype=np.int64) & ((1 << width) - 1)


def to_signed(value, width):
    """Signed value of a width-bit pattern (array or int)."""
    if isinstance(value, (int, np.integer)):
        value = int(value) & ((1 << width) - 1)
        return value - (1 << width) if value >> (width - 1) else value
    value = np.asarray(value, dtype=np.int64) & ((1 << width) - 1)
    return np.where(value >> (width - 1), value - (1 << width), value)


def saturate(value, width):
    """Clip to the signed range of width bits."""
    top = (1 << (width - 1)) - 1
    if isinstance(value, (int, np.integer)):
        return max(-top - 1, min(top, int(value)))
    return np.clip(np.asarray(value, dtype=np.int64), -top - 1, top)


def saturate_unsigned(value, width):
    """Clip to the unsigned range of width bits."""
    top = (1 << width) - 1
    if isinstance(value, (int, np.integer)):
        return max(0, min(top, int(value)))
    return np.clip(np.asarray(value, dtype=np.int64), 0, top)


def shift_round(value, shift):
    """Arithmetic right shift with rounding half up (left shift when shift < 0)."""
    if isinstance(value, (int, np.integer)):
        value = int(value)
        if shift <= 0:
            return value << -shift
        return (value + (1 << (shift - 1))) >> shift
    value = np.asarray(value, dtype=np.int64)
    shift = np.asarray(shift, dtype=np.int64)
    left = value << np.clip(-shift, 0, 63)

    # Right shifts stop at 62, which gives the same result for |value| < 2^61.
    positive = np.clip(shift, 1, 62)
    right = (value + (np.int64(1) << (positive - 1))) >> positive
    return np.where(shift > 0, right, left)


def shift_floor(value, shift):
    """Arithmetic right shift truncating toward minus infinity."""
    if isinstance(value, (int, np.integer)):
        value = int(value)
        return value >> shift if shift >= 0 else value << -shift
    value = np.asarray(value, dtype=np.int64)
    shift = np.asarray(shift, dtype=np.int64)
    return np.where(shift >= 0, value >> np.clip(shift, 0, 63), value << np.clip(-shift, 0, 63))


def quantize(value, frac, width):
    """Round a float (array) to the nearest step of 2^-frac and saturate to width bits."""
    scaled = np.floor(np.asarray(value, dtype=np.float64) * 2.0**frac + 0.5)
    top = 2.0 ** (width - 1) - 1
    return np.clip(scaled, -top - 1, top).astype(np.int64)


def leading_zeros(value, width):
    """Leading zeros of an unsigned width-bit value, width for zero."""
    value = np.asarray(value, dtype=np.int64)
    count = np.full(value.shape, width, dtype=np.int64)
    for bit in range(width):
        hit = (value >> bit) & 1 == 1
        count = np.where(hit, width - 1 - bit, count)
    return count


# COMPLEX PACKING
def pack_complex(real, imag, width):
    """One complex value as {imag, real}, real in the low half."""
    return (to_unsigned(int(imag), width) << width) | to_unsigned(int(real), width)


def unpack_complex(word, width):
    """Real and imaginary parts of a {imag, real} pattern."""
    word = int(word)
    real = to_signed(word & ((1 << width) - 1), width)
    imag = to_signed(word >> width, width)
    return real, imag


def pack_lanes(values, width):
    """Concatenate unsigned lane values, lane 0 in the low bits, into one Python int."""
    word = 0
    for index, value in enumerate(values):
        word |= to_unsigned(int(value), width) << (index * width)
    return word


def unpack_lanes(word, width, count, signed=True):
    """Split a Python int into count lanes of width bits, lane 0 from the low bits."""
    word = int(word)
    mask = (1 << width) - 1
    lanes = [(word >> (index * width)) & mask for index in range(count)]
    if signed:
        lanes = [to_signed(lane, width) for lane in lanes]
    return lanes


def get_field(word, low, width):
    """Unsigned field of a Python int."""
    return (int(word) >> low) & ((1 << width) - 1)


def put_field(word, low, width, value):
    """Python int with a field replaced."""
    mask = ((1 << width) - 1) << low
    return (int(word) & ~mask) | ((int(value) << low) & mask)


# UNSIGNED FLOAT
def ufloat_pack(mant, exp):
    """ufloat_t pattern {exp, mant}."""
    return (to_unsigned(int(exp), FEXP_W) << FMANT_W) | (int(mant) & ((1 << FMANT_W) - 1))


def ufloat_unpack(word):
    """Mantissa and signed exponent of a ufloat_t pattern."""
    word = int(word)
    return word & ((1 << FMANT_W) - 1), to_signed(word >> FMANT_W, FEXP_W)


def ufloat_value(mant, exp):
    """Real value of an unsigned float, mant x 2^(exp - 15)."""
    return np.asarray(mant, dtype=np.float64) * np.exp2(np.asarray(exp, dtype=np.float64) - 15)
