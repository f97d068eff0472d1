import numpy as np


def points(bits):
    """Odd-integer points of one real dimension, most negative first."""
    size = 1 << bits
    return np.arange(size) * 2 - (size - 1)


def labels(bits):
    """NR labels of the points, index k carries ~(k ^ (k >> 1))."""
    index = np.arange(1 << bits)
    return ~(index ^ (index >> 1)) & ((1 << bits) - 1)


def symbol_index(symbols, bits):
    return (np.asarray(symbols) + (1 << bits) - 1) // 2


def layer_bits(real_symbol, imag_symbol, bits):
    """Bits of one layer as an array of 2*bits values, b0 from the real row."""
    real_label = labels(bits)[symbol_index(real_symbol, bits)]
    imag_label = labels(bits)[symbol_index(imag_symbol, bits)]
    real_label = np.asarray(real_label)
    imag_label = np.asarray(imag_label)
    out = np.zeros(real_label.shape + (2 * bits,), dtype=np.int8)
    for u in range(bits):
        shift = bits - 1 - u
        out[..., 2 * u] = (real_label >> shift) & 1
        out[..., 2 * u + 1] = (imag_label >> shift) & 1
    return out


def vector_bits(symbols, mods):
    """Bits of every layer for real symbol vectors (..., 2n), concatenated."""
    symbols = np.asarray(symbols)
    parts = [layer_bits(symbols[..., 2 * l], symbols[..., 2 * l + 1], m)
             for l, m in enumerate(mods)]
    return np.concatenate(parts, axis=-1)
