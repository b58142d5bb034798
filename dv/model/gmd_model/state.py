from dataclasses import dataclass, field

import numpy as np

from .formats import (CPL_PAIR_W, CPL_SH_W, CPL_W, G_CPLX_W, G_EXP_W, G_MANT_W, UFLOAT_W, build_widths,
                      get_field, pack_complex, put_field, to_signed, to_unsigned, unpack_complex)

ORDER_W = 3


@dataclass
class StreamState:
    """MMSE state of one stream: G row mantissas (rx, 2), row exponent and two ufloat_t patterns."""

    g: list = field(default_factory=list)  # [(real, imag)] per antenna, 12-bit mantissas
    g_exp: int = 0
    bias: int = 0  # ufloat_t pattern
    noise: int = 0  # ufloat_t pattern of N_k


@dataclass
class SubcarrierState:
    streams: list  # StreamState per build stream
    order: list  # stream index per V-BLAST position
    ill: int = 0
    c_sh: int = 0
    coupling: dict = field(default_factory=dict)  # (k, j) with k < j: (real, imag) mantissas


def block_offsets(num_rx):
    """Low bit of each field inside a stream block."""
    return {"g": 0, "g_exp": G_CPLX_W * num_rx, "bias": G_CPLX_W * num_rx + G_EXP_W,
            "noise": G_CPLX_W * num_rx + G_EXP_W + UFLOAT_W}


def pair_lists(num_streams):
    """Coupling pairs (k, j) of word 0 and of word 1, in stored order."""
    half = num_streams // 2
    split = (num_streams + 3) // 4
    inner = [[(k, j) for k in range(word * half, (word + 1) * half) for j in range(k + 1, (word + 1) * half)]
             for word in range(2)]
    cross = [[(k, j) for k in range(split) for j in range(half, num_streams)],
             [(k, j) for k in range(split, half) for j in range(half, num_streams)]]
    return [inner[0] + cross[0], inner[1] + cross[1]]


def coupling_base(num_rx, num_streams):
    """Low bit of the coupling block in either word."""
    _, block_w = build_widths(num_rx)
    return (num_streams // 2) * block_w


def order_base(num_rx, num_streams):
    """Low bit of ``order`` in word 1."""
    return coupling_base(num_rx, num_streams) + CPL_SH_W + CPL_PAIR_W * len(pair_lists(num_streams)[1])


def ill_bit(num_rx, num_streams):
    """Position of the ill-conditioned flag in word 1."""
    return order_base(num_rx, num_streams) + ORDER_W * num_streams


def pack_words(state, num_rx, num_streams):
    """Both state words of a subcarrier as Python ints, word 0 first.

    Pairs missing from state.coupling are stored as zero.
    """
    word_w, block_w = build_widths(num_rx)
    offsets = block_offsets(num_rx)
    half = num_streams // 2
    words = [0, 0]

    # STREAM BLOCKS
    for stream, entry in enumerate(state.streams):
        word = stream // half
        base = (stream % half) * block_w
        value = words[word]
        for antenna in range(num_rx):
            real, imag = entry.g[antenna] if antenna < len(entry.g) else (0, 0)
            value = put_field(value, base + G_CPLX_W * antenna, G_CPLX_W, pack_complex(real, imag, G_MANT_W))
        value = put_field(value, base + offsets["g_exp"], G_EXP_W, to_unsigned(entry.g_exp, G_EXP_W))
        value = put_field(value, base + offsets["bias"], UFLOAT_W, entry.bias)
        value = put_field(value, base + offsets["noise"], UFLOAT_W, entry.noise)
        words[word] = value

    # COUPLING BLOCKS
    base = coupling_base(num_rx, num_streams)
    for word, pairs in enumerate(pair_lists(num_streams)):
        words[word] = put_field(words[word], base, CPL_SH_W, state.c_sh)
        for index, pair in enumerate(pairs):
            real, imag = state.coupling.get(pair, (0, 0))
            words[word] = put_field(words[word], base + CPL_SH_W + CPL_PAIR_W * index, CPL_PAIR_W,
                                    pack_complex(real, imag, CPL_W))

    # ORDER AND FLAG
    tail = order_base(num_rx, num_streams)
    for position, stream in enumerate(state.order):
        words[1] = put_field(words[1], tail + ORDER_W * position, ORDER_W, stream)
    words[1] = put_field(words[1], ill_bit(num_rx, num_streams), 1, state.ill)
    assert all(word >> word_w == 0 for word in words)
    return words


def unpack_words(words, num_rx, num_streams):
    """SubcarrierState of two state words, with every pair of the layout in coupling.

    c_sh is read from word 0.
    """
    _, block_w = build_widths(num_rx)
    offsets = block_offsets(num_rx)
    half = num_streams // 2
    streams = []
    for stream in range(num_streams):
        word = words[stream // half]
        base = (stream % half) * block_w
        g = [unpack_complex(get_field(word, base + G_CPLX_W * antenna, G_CPLX_W), G_MANT_W)
             for antenna in range(num_rx)]
        streams.append(StreamState(
            g=g,
            g_exp=to_signed(get_field(word, base + offsets["g_exp"], G_EXP_W), G_EXP_W),
            bias=get_field(word, base + offsets["bias"], UFLOAT_W),
            noise=get_field(word, base + offsets["noise"], UFLOAT_W)))

    base = coupling_base(num_rx, num_streams)
    coupling = {}
    for word, pairs in enumerate(pair_lists(num_streams)):
        for index, pair in enumerate(pairs):
            coupling[pair] = unpack_complex(get_field(words[word], base + CPL_SH_W + CPL_PAIR_W * index,
                                                      CPL_PAIR_W), CPL_W)

    tail = order_base(num_rx, num_streams)
    order = [get_field(words[1], tail + ORDER_W * position, ORDER_W) for position in range(num_streams)]
    ill = get_field(words[1], ill_bit(num_rx, num_streams), 1)
    return SubcarrierState(streams=streams, order=order, ill=ill, c_sh=get_field(words[0], base, CPL_SH_W),
                           coupling=coupling)


def coupling_matrix(coupling, num_streams):
    """int64 (S, S, 2) of c_kj for every k != j: the stored pair above the diagonal, its conjugate below."""
    matrix = np.zeros((num_streams, num_streams, 2), dtype=np.int64)
    for (k, j), (real, imag) in coupling.items():
        matrix[k, j] = (real, imag)
        matrix[j, k] = (real, -imag)
    return matrix
