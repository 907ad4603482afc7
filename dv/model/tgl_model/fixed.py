import math

import numpy as np

CORDIC_W = 28
CORDIC_ITER = 16
CORDIC_KINV = 39797


class WordOverflow(AssertionError):
    pass


# SCALAR HELPERS

def rnd(x, n):
    if n == 0:
        return x
    return (x + (1 << (n - 1))) >> n


def sat(x, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    if isinstance(x, np.ndarray):
        return np.clip(x, low, high)
    return max(low, min(high, x))


def usat(x, width):
    high = (1 << width) - 1
    if isinstance(x, np.ndarray):
        return np.clip(x, 0, high)
    return max(0, min(high, x))


def to_signed(code, width):
    code &= (1 << width) - 1
    return code - (1 << width) if code >> (width - 1) else code


# RECIPROCAL

RECIP_SEED = tuple(((1 << 23) + (129 + 2 * idx) // 2) // (129 + 2 * idx) for idx in range(64))


def recip(v, frac_in, frac_out, width_out):
    v = int(v)
    assert v >= 0, "recip of a negative code"
    if v == 0:
        return (1 << width_out) - 1

    p = v.bit_length() - 1
    m = v >> (p - 15) if p >= 15 else v << (15 - p)
    idx = (m >> 9) & 63
    x = RECIP_SEED[idx]

    for _ in range(2):
        e = (m * x) >> 15
        t = (1 << 17) - e
        assert t >= 0, "negative Newton-Raphson correction"
        x = usat((x * t) >> 16, 17)

    shift = frac_in + frac_out - p - 16
    if shift >= 0:
        return usat(x << shift, width_out)
    return usat(x >> -shift, width_out)


def isqrt(v):
    return math.isqrt(int(v))


def check_word(*arrays):
    high = (1 << (CORDIC_W - 1)) - 1
    low = -(1 << (CORDIC_W - 1))
    for array in arrays:
        if array.size and (array.max() > high or array.min() < low):
            raise WordOverflow("CORDIC word leaves S13.14")


def comp(u):
    return rnd(u * CORDIC_KINV, 16)


# CORDIC

def cordic_vector(x, y):
    x = np.array(x, dtype=np.int64)
    y = np.array(y, dtype=np.int64)
    directions = np.empty(x.shape + (CORDIC_ITER,), dtype=np.int64)
    check_word(x, y)
    for i in range(CORDIC_ITER):
        d = np.where(y < 0, 1, -1)
        directions[..., i] = d
        x, y = x - d * (y >> i), y + d * (x >> i)
        check_word(x, y)
    return x, y, directions


def cordic_rotate(x, y, directions):
    x = np.array(x, dtype=np.int64)
    y = np.array(y, dtype=np.int64)
    check_word(x, y)
    for i in range(CORDIC_ITER):
        d = directions[..., i]
        x, y = x - d * (y >> i), y + d * (x >> i)
        check_word(x, y)
    return x, y
