import numpy as np

from .labels import points


def rayleigh(rng, receive, layers):
    """i.i.d. CN(0, 1) channel, receive x layers."""
    shape = (receive, layers)
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)


def to_real(matrix):
    """Real-valued model with row and column 2l real and 2l+1 imaginary."""
    rows, cols = matrix.shape
    out = np.zeros((2 * rows, 2 * cols))
    out[0::2, 0::2] = matrix.real
    out[0::2, 1::2] = -matrix.imag
    out[1::2, 0::2] = matrix.imag
    out[1::2, 1::2] = matrix.real
    return out


def to_real_vector(vector):
    vector = np.asarray(vector)
    out = np.zeros(vector.shape[:-1] + (2 * vector.shape[-1],))
    out[..., 0::2] = vector.real
    out[..., 1::2] = vector.imag
    return out


def qr_nonnegative(matrix):
    """Thin QR with the diagonal of R made non-negative."""
    q, r = np.linalg.qr(matrix)
    sign = np.where(np.diag(r) < 0, -1.0, 1.0)
    return q * sign, r * sign[:, None]


def symbol_energy(bits):
    """Mean energy of one complex symbol with bits per real dimension."""
    return 2.0 * float(np.mean(points(bits) ** 2))


def noise_variance(snr_bit_db, mods, receive):
    """Noise variance per real dimension at an SNR per bit.

    Follows equation (4) in section IV of Jin, Tsui and Mow, "A threshold-based
    algorithm and VLSI architecture of a K-best lattice decoder for MIMO
    systems": sigma^2 = N/2 * Es/log2|Omega| * 10^(-SNR/10), N receive antennas.
    Mixed modulations use the mean symbol energy and mean bits per symbol.
    """
    energy = np.mean([symbol_energy(m) for m in mods])
    bits = np.mean([2 * m for m in mods])
    return 0.5 * receive * energy / bits * 10.0 ** (-snr_bit_db / 10.0)


def random_symbols(rng, mods, count):
    """Real symbol vectors (count, 2n), each row from its layer's points."""
    columns = []
    for m in mods:
        for _ in range(2):
            columns.append(rng.choice(points(m), size=count))
    return np.stack(columns, axis=1)
