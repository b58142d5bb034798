from dataclasses import dataclass, field

from .formats import (CPLX_W, G_EXP_W, IQ_W, UFLOAT_W, build_widths, get_field, pack_complex,
                      put_field, to_signed, to_unsigned, unpack_complex)

ORDER_W = 3


@dataclass
class StreamState:
    """MMSE state of one stream: G row mantissas (rx, 2), row exponent and two ufloat_t patterns."""

    g: list = field(default_factory=list)  # [(real, imag)] per antenna, Q1.15 mantissas
    g_exp: int = 0
    bias: int = 0  # ufloat_t pattern
    sinr: int = 0  # ufloat_t pattern


@dataclass
class SubcarrierState:
    streams: list  # StreamState per build stream
    order: list  # stream index per V-BLAST position
    ill: int = 0


def block_offsets(num_rx):
    """Low bit of each field inside a stream block."""
    return {"g": 0, "g_exp": CPLX_W * num_rx, "bias": CPLX_W * num_rx + G_EXP_W,
            "sinr": CPLX_W * num_rx + G_EXP_W + UFLOAT_W}


def pack_words(state, num_rx, num_streams):
    """Both state words of a subcarrier as Python ints, word 0 first."""
    word_w, block_w = build_widths(num_rx)
    offsets = block_offsets(num_rx)
    half = num_streams // 2
    words = [0, 0]
    for stream, entry in enumerate(state.streams):
        word = stream // half
        base = (stream % half) * block_w
        value = words[word]
        for antenna in range(num_rx):
            real, imag = entry.g[antenna] if antenna < len(entry.g) else (0, 0)
            value = put_field(value, base + CPLX_W * antenna, CPLX_W, pack_complex(real, imag, IQ_W))
        value = put_field(value, base + offsets["g_exp"], G_EXP_W, to_unsigned(entry.g_exp, G_EXP_W))
        value = put_field(value, base + offsets["bias"], UFLOAT_W, entry.bias)
        value = put_field(value, base + offsets["sinr"], UFLOAT_W, entry.sinr)
        words[word] = value
    tail = half * block_w
    for position, stream in enumerate(state.order):
        words[1] = put_field(words[1], tail + ORDER_W * position, ORDER_W, stream)
    words[1] = put_field(words[1], tail + ORDER_W * num_streams, 1, state.ill)
    assert all(word >> word_w == 0 for word in words)
    return words


def unpack_words(words, num_rx, num_streams):
    """SubcarrierState of two state words."""
    _, block_w = build_widths(num_rx)
    offsets = block_offsets(num_rx)
    half = num_streams // 2
    streams = []
    for stream in range(num_streams):
        word = words[stream // half]
        base = (stream % half) * block_w
        g = [unpack_complex(get_field(word, base + CPLX_W * antenna, CPLX_W), IQ_W)
             for antenna in range(num_rx)]
        streams.append(StreamState(
            g=g,
            g_exp=to_signed(get_field(word, base + offsets["g_exp"], G_EXP_W), G_EXP_W),
            bias=get_field(word, base + offsets["bias"], UFLOAT_W),
            sinr=get_field(word, base + offsets["sinr"], UFLOAT_W)))
    tail = half * block_w
    order = [get_field(words[1], tail + ORDER_W * position, ORDER_W) for position in range(num_streams)]
    ill = get_field(words[1], tail + ORDER_W * num_streams, 1)
    return SubcarrierState(streams=streams, order=order, ill=ill)


def ill_bit(num_rx, num_streams):
    """Position of the ill-conditioned flag in word 1."""
    _, block_w = build_widths(num_rx)
    return (num_streams // 2) * block_w + ORDER_W * num_streams
