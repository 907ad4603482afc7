import argparse
import math
import sys
import time

import numpy as np

from tgl_model import channel
from tgl_model.constants import QAM16, QAM64
from tgl_model.detector import detect_channels
from tgl_model.float_model import detect_float, exhaustive_ml

TARGET_BER = 1e-3
TARGET_GAP_DB = 0.3

MODES = {
    "quick": {"snr_db": [17.0, 18.0, 19.0, 20.0, 21.0, 22.0, 23.0], "channels": 2000, "res": 2,
              "bound_channels": 60},
    "full": {"snr_db": [16.0, 17.0, 18.0, 19.0, 20.0, 21.0, 22.0, 23.0, 24.0], "channels": 8000, "res": 2,
             "bound_channels": 200},
}


def draw(rng, count, per_channel, ports, layers, modulation):
    """Channels, bits, noiseless samples and unit-variance noise."""
    h = channel.rayleigh(rng, ports, layers, count=count)
    bits = channel.random_bits(rng, (count, per_channel, layers), modulation)
    clean = np.einsum("npl,nrl->nrp", h, channel.modulate(bits, modulation))
    unit_noise = channel.noise(rng, clean.shape, 1.0)
    return h, bits.reshape(count, per_channel, -1), clean, unit_noise


def bit_true_llr(h, y, sigma2_code, layers, ports, modulation, k):
    count = h.shape[0]
    h_re = np.zeros((count, 16, 8), dtype=np.int64)
    h_im = np.zeros_like(h_re)
    quant_re, quant_im = channel.quantize(h)
    h_re[:, :ports, :layers] = quant_re
    h_im[:, :ports, :layers] = quant_im
    y_re = np.zeros(y.shape[:2] + (16,), dtype=np.int64)
    y_im = np.zeros_like(y_re)
    sample_re, sample_im = channel.quantize(y)
    y_re[:, :, :ports] = sample_re
    y_im[:, :, :ports] = sample_im
    return detect_channels(h_re, h_im, sigma2_code, y_re, y_im, layers, ports, modulation, k)


def float_llr(h, y, sigma2, layers, modulation, k):
    return np.stack([detect_float(h[n], y[n], sigma2, layers, modulation, k) for n in range(h.shape[0])])


def errors(soft, bits):
    return int(((soft < 0).astype(np.int64) != bits).sum())


def crossing(snr_db, ber, target):
    """SNR where a straight line fitted to log10 BER crosses the target.

    The fit takes the points within a decade of the target on either side, so one noisy point
    cannot make the curve cross twice.
    """
    points = [(snr, math.log10(value)) for snr, value in zip(snr_db, ber) if target / 10 <= value <= target * 10]
    if len(points) < 2 or min(ber) > target or max(ber) < target:
        return float("nan")
    slope, offset = np.polyfit([p[0] for p in points], [p[1] for p in points], 1)
    if slope >= 0:
        return float("nan")
    return (math.log10(target) - offset) / slope


def curve(args, settings):
    """BER of both models over the SNR grid.

    Every SNR point reuses the same channels, bits and noise shape, scaled to the SNR, so that the
    two curves and their points differ only by the arithmetic and the noise level.
    """
    layers = ports = 8
    modulation, k = QAM64, 8
    rng = np.random.default_rng(args.seed)
    h, bits, clean, unit_noise = draw(rng, settings["channels"], settings["res"], ports, layers, modulation)
    rows = []
    for snr in settings["snr_db"]:
        start = time.time()
        sigma2 = 10 ** (-snr / 10.0)
        sigma2_code = channel.quantize_sigma2(sigma2)
        y = clean + np.sqrt(sigma2) * unit_noise
        fixed = bit_true_llr(h, y, sigma2_code, layers, ports, modulation, k)
        exact = float_llr(h, y, sigma2, layers, modulation, k)
        total = bits.size
        rows.append((snr, errors(fixed, bits) / total, errors(exact, bits) / total, total))
        print("  {:5.1f} dB  bit-true {:.3e}  double {:.3e}  bits {}  ({:.1f} s)".format(
            snr, rows[-1][1], rows[-1][2], total, time.time() - start), flush=True)
    return rows


def bound(args, settings):
    """4 layers, 16-QAM: bit-true and double-precision K-best against exhaustive max-log ML."""
    layers = ports = 4
    modulation, k = QAM16, 8
    rng = np.random.default_rng(args.seed + 1)
    print("4x4 16-QAM, K = 8, against exhaustive max-log ML")
    for snr in (10.0, 14.0):
        sigma2 = 10 ** (-snr / 10.0)
        h, bits, clean, unit_noise = draw(rng, settings["bound_channels"], 4, ports, layers, modulation)
        y = clean + np.sqrt(sigma2) * unit_noise
        fixed = bit_true_llr(h, y, channel.quantize_sigma2(sigma2), layers, ports, modulation, k)
        exact = float_llr(h, y, sigma2, layers, modulation, k)
        ml = np.stack([exhaustive_ml(h[n], y[n], sigma2, layers, modulation) for n in range(h.shape[0])])
        total = bits.size
        print("  {:5.1f} dB  bit-true {:.3e}  double {:.3e}  ML {:.3e}".format(
            snr, errors(fixed, bits) / total, errors(exact, bits) / total, errors(ml, bits) / total))


def main(argv=None):
    parser = argparse.ArgumentParser(description="Bit-true against double-precision BER, 8x8 64-QAM, K = 8")
    parser.add_argument("--mode", choices=sorted(MODES), default="quick")
    parser.add_argument("--seed", type=int, default=2027)
    parser.add_argument("--bound", action="store_true", help="also run the 4x4 16-QAM ML comparison")
    args = parser.parse_args(argv)
    settings = MODES[args.mode]

    print("8x8 64-QAM, K = 8, Rayleigh, {} mode, seed {}".format(args.mode, args.seed))
    rows = curve(args, settings)
    snr = [row[0] for row in rows]
    fixed_snr = crossing(snr, [row[1] for row in rows], TARGET_BER)
    exact_snr = crossing(snr, [row[2] for row in rows], TARGET_BER)
    gap = fixed_snr - exact_snr
    print("SNR at BER {:g}: bit-true {:.2f} dB, double {:.2f} dB, gap {:.2f} dB (target {:.1f} dB)".format(
        TARGET_BER, fixed_snr, exact_snr, gap, TARGET_GAP_DB))
    print("FIGURE accuracy_gap_db={:.2f} mode={}".format(gap, args.mode))
    if args.bound:
        bound(args, settings)

    if math.isnan(gap):
        print("FAIL: BER 1e-3 is not crossed inside the SNR range")
        return 1
    if gap > TARGET_GAP_DB:
        print("FAIL: gap above target")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
