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
