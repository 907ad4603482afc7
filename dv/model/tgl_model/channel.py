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


# An 8 x 8 channel in S4.11 codes, row p for port p, (I, Q) per layer. At sigma^2 code 8 and a cap of
# 16 its loop ends on the cap's last swap without CAP, and the final size reduction pushes rows of R
# past 16 bits before the lower groups bring them back.
WIDE_ROW_CODES = (
    ((-1885, 1331), (-807, -957), (261, 641), (-537, 665), (344, 476), (-1161, 773), (-941, 121), (673, -663)),
    ((534, 904), (1396, -439), (693, -864), (-1882, -225), (327, -275), (188, 984), (4313, 860), (-734, -2075)),
    ((-841, 1497), (227, -2517), (1509, 2640), (2303, -3281), (-1063, -126), (-1428, -2825), (-1583, 560),
     (-736, -221)),
    ((-1355, 293), (512, -2077), (1430, -813), (1413, -1253), (-1963, -2541), (3323, -495), (1003, -634),
     (449, 2541)),
    ((-2302, 815), (729, 497), (-526, -921), (0, -224), (-1294, 1133), (-306, 3222), (-14, -348), (1210, 592)),
    ((-522, 153), (-512, -2007), (325, 995), (243, -786), (-1353, 565), (4202, -419), (2051, -496), (1615, -1580)),
    ((-3217, 271), (-2335, -1211), (1470, -556), (-1027, 1241), (-466, -1134), (640, -558), (-106, -1061),
     (388, 62)),
    ((-1520, 1936), (145, -2349), (2071, 576), (1441, 1810), (1464, 1421), (889, 1230), (1276, 1177),
     (1145, 3354)),
)
WIDE_ROW_SIGMA2 = 8


def wide_row_channel():
    """WIDE_ROW_CODES padded to 16 ports as (h_re, h_im) codes."""
    codes = np.array(WIDE_ROW_CODES, dtype=np.int64)
    return pad_channel(codes[:, :, 0], codes[:, :, 1])
