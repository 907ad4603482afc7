import numpy as np
from py3gpp import nrSymbolModulate

from .constants import H_FRAC, MOD_NAMES, SIGMA2_FRAC, bits_per_symbol


def quantize(values, frac=H_FRAC, width=16):
    """Complex array to (I, Q) two's-complement codes with round-to-nearest and saturation."""
    values = np.asarray(values)
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    re = np.clip(np.round(values.real * (1 << frac)), low, high).astype(np.int64)
    im = np.clip(np.round(values.imag * (1 << frac)), low, high).astype(np.int64)
    return re, im


def quantize_sigma2(sigma2):
    return int(min(max(round(sigma2 * (1 << SIGMA2_FRAC)), 0), (1 << 16) - 1))


def rayleigh(rng, ports, layers, count=None, gain=1.0):
    shape = (ports, layers) if count is None else (count, ports, layers)
    return gain * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2.0)


def modulate(bits, modulation):
    """NR symbols of a bit array (..., Qm), one symbol per last axis."""
    bits = np.asarray(bits, dtype=np.int64)
    flat = bits.reshape(-1)
    symbols = np.asarray(nrSymbolModulate(flat.astype(np.int8), MOD_NAMES[modulation]))
    return symbols.reshape(bits.shape[:-1])


def random_bits(rng, shape, modulation):
    return rng.integers(0, 2, size=tuple(shape) + (bits_per_symbol(modulation),), dtype=np.int64)


def noise(rng, shape, sigma2):
    return np.sqrt(sigma2 / 2.0) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def receive(rng, h, bits, modulation, sigma2):
    """Received samples y (REs, ports) for channel h (ports, layers) and bits (REs, layers, Qm)."""
    symbols = modulate(bits, modulation)
    clean = symbols @ h.T
    return clean + noise(rng, clean.shape, sigma2)


def pad_channel(h_re, h_im):
    out_re = np.zeros((16, 8), dtype=np.int64)
    out_im = np.zeros((16, 8), dtype=np.int64)
    out_re[:h_re.shape[0], :h_re.shape[1]] = h_re
    out_im[:h_im.shape[0], :h_im.shape[1]] = h_im
    return out_re, out_im


def pad_samples(y_re, y_im):
    out_re = np.zeros((y_re.shape[0], 16), dtype=np.int64)
    out_im = np.zeros((y_im.shape[0], 16), dtype=np.int64)
    out_re[:, :y_re.shape[1]] = y_re
    out_im[:, :y_im.shape[1]] = y_im
    return out_re, out_im


# DIRECTED CHANNELS FOR THE REDUCTION

def cap_heavy(rng, ports, layers, column_norm=6.0):
    """A Rayleigh channel times a unimodular matrix of Gaussian integers, so LLL needs many swaps.

    The columns are scaled to a largest norm of column_norm, which keeps R inside S5.10.
    """
    def gaussian_integers(shape):
        return rng.integers(-1, 2, shape) + 1j * rng.integers(-1, 2, shape)

    eye = np.eye(layers)
    lower = eye + np.tril(gaussian_integers((layers, layers)), -1)
    upper = eye + np.triu(gaussian_integers((layers, layers)), 1)
    h = rayleigh(rng, ports, layers) @ lower @ upper
    return h * (column_norm / np.linalg.norm(h, axis=0).max())


def overflow_channel(rng, ports, layers):
    """A channel whose weakest column is tiny and nearly parallel to a strong one.

    Size reduction then needs a multiplier far above 127. Use it with sigma^2 = 0 or a high SNR.
    """
    h = rayleigh(rng, ports, layers, gain=0.5)
    h[:, 0] = 0.0
    h[0, 0] = 0.002
    if layers >= 2:
        h[:, 1] = 0.05 * h[:, 1]
        h[0, 1] = 4.0j
    return h
