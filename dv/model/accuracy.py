import argparse
import math
import sys
import time

import numpy as np

from tgl_model import channel
from tgl_model.constants import QAM16, QAM64
from tgl_model.context import with_reduction
from tgl_model.detector import detect_contexts, prepare_batch
from tgl_model.float_model import detect_float, exhaustive_ml

TARGET_BER = 1e-3
TARGET_GAP_DB = 0.3
SWAP_CAP = 16

MODES = {
    "quick": {"snr_db": [16.0, 17.0, 18.0, 19.0, 20.0, 21.0, 22.0], "channels": 1500, "res": 2,
              "bound_channels": 60},
    "full": {"snr_db": [15.0, 16.0, 17.0, 18.0, 19.0, 20.0, 21.0, 22.0, 23.0], "channels": 8000, "res": 2,
             "bound_channels": 200},
}


def draw(rng, count, per_channel, ports, layers, modulation):
    """Channels, bits, noiseless samples and unit-variance noise."""
    h = channel.rayleigh(rng, ports, layers, count=count)
    bits = channel.random_bits(rng, (count, per_channel, layers), modulation)
    clean = np.einsum("npl,nrl->nrp", h, channel.modulate(bits, modulation))
    unit_noise = channel.noise(rng, clean.shape, 1.0)
    return h, bits.reshape(count, per_channel, -1), clean, unit_noise


def quantized(h, y, ports, layers):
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
    return h_re, h_im, y_re, y_im


def bit_true_llr(h, y, sigma2_code, layers, ports, modulation, k):
    """Bit-true LLRs with and without the reduction, from one QR of every channel."""
    h_re, h_im, y_re, y_im = quantized(h, y, ports, layers)
    plain = prepare_batch(list(zip(h_re, h_im)), [sigma2_code] * h.shape[0], layers, ports, modulation)
    reduced = [with_reduction(ctx, modulation, True, SWAP_CAP) for ctx in plain]
    flags = {"cap": sum(ctx["reduced"]["cap_reached"] for ctx in reduced),
             "overflow": sum(ctx["reduced"]["overflow"] for ctx in reduced),
             "degenerate": sum(ctx["reduced"]["degenerate"] for ctx in reduced)}
    return (detect_contexts(reduced, y_re, y_im, layers, ports, modulation, k),
            detect_contexts(plain, y_re, y_im, layers, ports, modulation, k), flags)


def float_llr(h, y, sigma2, layers, modulation, k, lr=True):
    return np.stack([detect_float(h[n], y[n], sigma2, layers, modulation, k, lr, SWAP_CAP)
                     for n in range(h.shape[0])])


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
    """BER over the SNR grid: bit-true and double precision with the reduction, bit-true without.

    Every SNR point reuses the same channels, bits and noise shape, scaled to the SNR, so that the
    curves and their points differ only by the arithmetic, the reduction and the noise level.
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
        fixed, plain, flags = bit_true_llr(h, y, sigma2_code, layers, ports, modulation, k)
        exact = float_llr(h, y, sigma2, layers, modulation, k)
        total = bits.size
        rows.append({"snr": snr, "fixed": errors(fixed, bits) / total, "exact": errors(exact, bits) / total,
                     "plain": errors(plain, bits) / total, "bits": total})
        print("  {:5.1f} dB  bit-true {:.3e}  double {:.3e}  bit-true without reduction {:.3e}  bits {}  "
              "cap {} overflow {} degenerate {} of {}  ({:.1f} s)".format(
                  snr, rows[-1]["fixed"], rows[-1]["exact"], rows[-1]["plain"], total, flags["cap"],
                  flags["overflow"], flags["degenerate"], h.shape[0], time.time() - start), flush=True)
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
        fixed, plain, _ = bit_true_llr(h, y, channel.quantize_sigma2(sigma2), layers, ports, modulation, k)
        exact = float_llr(h, y, sigma2, layers, modulation, k)
        exact_plain = float_llr(h, y, sigma2, layers, modulation, k, lr=False)
        ml = np.stack([exhaustive_ml(h[n], y[n], sigma2, layers, modulation) for n in range(h.shape[0])])
        total = bits.size
        print("  {:5.1f} dB  with reduction: bit-true {:.3e}  double {:.3e}  without: bit-true {:.3e}  double {:.3e}  "
              "ML {:.3e}".format(snr, errors(fixed, bits) / total, errors(exact, bits) / total,
                                 errors(plain, bits) / total, errors(exact_plain, bits) / total,
                                 errors(ml, bits) / total))


def main(argv=None):
    parser = argparse.ArgumentParser(description="Bit-true against double-precision BER, 8x8 64-QAM, K = 8")
    parser.add_argument("--mode", choices=sorted(MODES), default="quick")
    parser.add_argument("--seed", type=int, default=2027)
    parser.add_argument("--bound", action="store_true", help="also run the 4x4 16-QAM ML comparison")
    args = parser.parse_args(argv)
    settings = MODES[args.mode]

    print("8x8 64-QAM, K = 8, Rayleigh, swap cap {}, {} mode, seed {}".format(SWAP_CAP, args.mode, args.seed))
    rows = curve(args, settings)
    snr = [row["snr"] for row in rows]
    fixed_snr = crossing(snr, [row["fixed"] for row in rows], TARGET_BER)
    exact_snr = crossing(snr, [row["exact"] for row in rows], TARGET_BER)
    plain_snr = crossing(snr, [row["plain"] for row in rows], TARGET_BER)
    gap = fixed_snr - exact_snr
    print("SNR at BER {:g} with the reduction: bit-true {:.2f} dB, double {:.2f} dB, gap {:.2f} dB "
          "(target {:.1f} dB)".format(TARGET_BER, fixed_snr, exact_snr, gap, TARGET_GAP_DB))
    print("SNR at BER {:g} of the bit-true model without the reduction: {:.2f} dB".format(TARGET_BER, plain_snr))
    print("FIGURE accuracy_gap_db={:.2f} mode={}".format(gap, args.mode))
    print("FIGURE snr_at_target_ber_lr_db={:.2f} mode={}".format(fixed_snr, args.mode))
    print("FIGURE snr_at_target_ber_no_lr_db={:.2f} mode={}".format(plain_snr, args.mode))
    for row in rows:
        print("FIGURE ber_lr_{:g}db={:.3e} mode={}".format(row["snr"], row["fixed"], args.mode))
        print("FIGURE ber_no_lr_{:g}db={:.3e} mode={}".format(row["snr"], row["plain"], args.mode))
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
