import argparse
import sys
import time

import numpy as np

from accuracy import crossing, draw, errors, quantized
from tgl_model import channel
from tgl_model.bounds import Z_MAX
from tgl_model.constants import MOD_NAMES, OMEGA, QAM64, QAM256
from tgl_model.context import with_reduction
from tgl_model.detector import detect_contexts, prepare_batch

SWAP_CAP = 16
SHAPES = ((8, 8), (8, 16), (4, 4))  # (layers, ports)
SURVEY_MODULATIONS = (QAM64, QAM256)
WIDE_Z_MAX = 255
BATCH = 500
BER_SNR_DB = (24.0, 26.0, 28.0, 30.0, 32.0)
TARGET_BER = 1e-3
K = 8


def row_bounds(tinv, layers, modulation):
    """Bounds (zmin, zmax) of the leading 2L levels before the clamp, as the model forms them."""
    wmin, wmax = OMEGA[modulation]
    n = 2 * layers
    rows = np.asarray(tinv, dtype=np.int64)[:n, :n]
    low = np.where(rows > 0, rows * wmin, rows * wmax).sum(axis=1)
    high = np.where(rows > 0, rows * wmax, rows * wmin).sum(axis=1)
    return low, high


def reduced_contexts(rng, count, layers, ports, snr_low, snr_high, modulation):
    """Reduced contexts of count Rayleigh channels at SNRs drawn uniformly in dB."""
    snr_db = rng.uniform(snr_low, snr_high, count)
    channels = [channel.pad_channel(*channel.quantize(channel.rayleigh(rng, ports, layers))) for _ in range(count)]
    sigma2 = [channel.quantize_sigma2(10 ** (-snr / 10)) for snr in snr_db]
    contexts = prepare_batch(channels, sigma2, layers, ports)
    return [with_reduction(ctx, modulation, True, SWAP_CAP) for ctx in contexts]


# CLAMP SURVEY

def survey_shape(args, rng, layers, ports):
    """Channels with a bound beyond the clamp, and REs whose transmitted point lies outside the clamped bounds.

    The reduction does not depend on the modulation, so every channel is counted at each modulation of
    SURVEY_MODULATIONS, and the bounds of the first are checked against the model's own.
    """
    n = 2 * layers
    figures = {modulation: {"channels": 0, "beyond": 0, "widest": 0, "res": 0, "outside": 0}
               for modulation in SURVEY_MODULATIONS}
    for start in range(0, args.channels, BATCH):
        size = min(BATCH, args.channels - start)
        contexts = reduced_contexts(rng, size, layers, ports, args.snr[0], args.snr[1], SURVEY_MODULATIONS[0])
        for ctx in contexts:
            tinv = ctx["reduced"]["tinv"][:n, :n]
            for modulation in SURVEY_MODULATIONS:
                low, high = row_bounds(tinv, layers, modulation)
                if modulation == SURVEY_MODULATIONS[0]:
                    same = (np.array_equal(np.maximum(low, -Z_MAX), ctx["zmin"][:n])
                            and np.array_equal(np.minimum(high, Z_MAX), ctx["zmax"][:n]))
                    if not same:
                        raise RuntimeError("row bounds differ from the model's clamped bounds")
                wmin, wmax = OMEGA[modulation]
                points = rng.integers(wmin, wmax + 1, size=(args.res, n))
                z = points @ tinv.T
                outside = ((z < -Z_MAX) | (z > Z_MAX)).any(axis=1)
                entry = figures[modulation]
                entry["channels"] += 1
                entry["beyond"] += bool((low < -Z_MAX).any() or (high > Z_MAX).any())
                entry["widest"] = max(entry["widest"], int(max(-low.min(), high.max())))
                entry["res"] += args.res
                entry["outside"] += int(outside.sum())
    return figures


def survey(args):
    rng = np.random.default_rng(args.seed)
    print("Clamp of the bounds to [-{0}, {0}], Rayleigh channels, SNR {1:g} to {2:g} dB, cap {3}, {4} REs per "
          "channel, seed {5}".format(Z_MAX, args.snr[0], args.snr[1], SWAP_CAP, args.res, args.seed))
    print("{:9s} {:8s} {:>9s} {:>14s} {:>13s} {:>12s} {:>16s}".format(
        "layers", "", "channels", "beyond clamp", "widest bound", "REs", "outside clamp"))
    for layers, ports in SHAPES:
        start = time.time()
        figures = survey_shape(args, rng, layers, ports)
        for modulation, entry in figures.items():
            print("{:9s} {:8s} {:9d} {:14d} {:13d} {:12d} {:16d}".format(
                "{} x {}".format(layers, ports), MOD_NAMES[modulation], entry["channels"], entry["beyond"],
                entry["widest"], entry["res"], entry["outside"]))
            tag = "{}x{}_{}".format(layers, ports, MOD_NAMES[modulation].lower())
            print("FIGURE clamp_channels_beyond_{}={} of {}".format(tag, entry["beyond"], entry["channels"]))
            print("FIGURE clamp_res_outside_{}={} of {}".format(tag, entry["outside"], entry["res"]))
        print("  ({:.0f} s)".format(time.time() - start), flush=True)


# BER WITH A WIDER CLAMP

def widened(ctx, modulation):
    """A copy of a context whose bounds are clamped to [-WIDE_Z_MAX, WIDE_Z_MAX] instead."""
    copy = dict(ctx)
    n = 2 * ctx["layers"]
    low, high = row_bounds(ctx["reduced"]["tinv"], ctx["layers"], modulation)
    copy["zmin"] = ctx["zmin"].copy()
    copy["zmax"] = ctx["zmax"].copy()
    copy["zmin"][:n] = np.maximum(low, -WIDE_Z_MAX)
    copy["zmax"][:n] = np.minimum(high, WIDE_Z_MAX)
    return copy


def beyond_only(rng, contexts, wider, h, sigma2, per_channel):
    """Fresh REs on the contexts with a bound beyond the clamp alone, detected with both clamps."""
    layers = ports = 8
    modulation = QAM256
    bits = channel.random_bits(rng, (len(contexts), per_channel, layers), modulation)
    clean = np.einsum("npl,nrl->nrp", h, channel.modulate(bits, modulation))
    y = clean + channel.noise(rng, clean.shape, sigma2)
    _, _, y_re, y_im = quantized(h, y, ports, layers)
    bits = bits.reshape(len(contexts), per_channel, -1)
    clamped_soft = detect_contexts(contexts, y_re, y_im, layers, ports, modulation, K)
    wide_soft = detect_contexts(wider, y_re, y_im, layers, ports, modulation, K)
    clamped, wide = errors(clamped_soft, bits), errors(wide_soft, bits)
    changed = int((clamped_soft != wide_soft).any(axis=-1).sum())
    print("           on those contexts alone, {} REs each: clamped {:.3e} ({} errors)  wider {:.3e} ({} errors)  "
          "bits {}  REs with other LLRs {}".format(per_channel, clamped / bits.size, clamped, wide / bits.size, wide,
                                                   bits.size, changed))


def ber(args):
    """8 x 8 256-QAM, K = 8: BER of the bit-true model against the same model with the bounds clamped wider.

    Only a context with a bound beyond the clamp can detect differently, so the wider model runs on those
    contexts alone and takes the other results of the model as they are. The same channels, bits and noise
    shape serve every SNR point.
    """
    layers = ports = 8
    modulation = QAM256
    rng = np.random.default_rng(args.seed + 1)
    h, bits, clean, unit_noise = draw(rng, args.ber_channels, args.ber_res, ports, layers, modulation)
    print("8 x 8 256-QAM, K = {}, cap {}, {} channels with {} REs each, bounds clamped to {} against {}, "
          "seed {}".format(K, SWAP_CAP, args.ber_channels, args.ber_res, Z_MAX, WIDE_Z_MAX, args.seed))
    rows = []
    for snr in args.ber_snr:
        start = time.time()
        sigma2 = 10 ** (-snr / 10.0)
        y = clean + np.sqrt(sigma2) * unit_noise
        h_re, h_im, y_re, y_im = quantized(h, y, ports, layers)
        plain = prepare_batch(list(zip(h_re, h_im)), [channel.quantize_sigma2(sigma2)] * h.shape[0], layers, ports,
                              modulation)
        contexts = [with_reduction(ctx, modulation, True, SWAP_CAP) for ctx in plain]
        soft = detect_contexts(contexts, y_re, y_im, layers, ports, modulation, K)
        clamped_errors = errors(soft, bits)

        wider = [widened(ctx, modulation) for ctx in contexts]
        beyond = [index for index, (ctx, wide_ctx) in enumerate(zip(contexts, wider))
                  if any(not np.array_equal(wide_ctx[key], ctx[key]) for key in ("zmin", "zmax"))]
        wide_errors = clamped_errors
        if beyond:
            wide = detect_contexts([wider[index] for index in beyond], y_re[beyond], y_im[beyond], layers, ports,
                                   modulation, K)
            wide_errors += errors(wide, bits[beyond]) - errors(soft[beyond], bits[beyond])
        total = bits.size
        rows.append({"snr": snr, "clamped": clamped_errors / total, "wide": wide_errors / total})
        print("  {:5.1f} dB  clamped {:.3e} ({} errors)  wider {:.3e} ({} errors)  bits {}  contexts beyond the "
              "clamp {}  ({:.0f} s)".format(snr, rows[-1]["clamped"], clamped_errors, rows[-1]["wide"], wide_errors,
                                            total, len(beyond), time.time() - start), flush=True)
        print("FIGURE clamp_ber_{:g}db={:.3e} wide={:.3e} errors={} wide_errors={} beyond={}".format(
            snr, rows[-1]["clamped"], rows[-1]["wide"], clamped_errors, wide_errors, len(beyond)))
        if beyond and args.beyond_res:
            beyond_only(rng, [contexts[index] for index in beyond], [wider[index] for index in beyond], h[beyond],
                        sigma2, args.beyond_res)

    snr = [row["snr"] for row in rows]
    clamped_snr = crossing(snr, [row["clamped"] for row in rows], TARGET_BER)
    wide_snr = crossing(snr, [row["wide"] for row in rows], TARGET_BER)
    print("SNR at BER {:g}: clamped {:.2f} dB, wider {:.2f} dB".format(TARGET_BER, clamped_snr, wide_snr))
    print("FIGURE clamp_snr_at_target_ber_db={:.2f} wide={:.2f}".format(clamped_snr, wide_snr))
    if np.isnan(clamped_snr) or np.isnan(wide_snr):
        print("FAIL: BER {:g} is not crossed inside the SNR range".format(TARGET_BER))
        return 1
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="What the clamp of the lattice bounds costs the search")
    parser.add_argument("--channels", type=int, default=20000, help="channels per shape in the survey")
    parser.add_argument("--res", type=int, default=1000, help="REs per channel in the survey")
    parser.add_argument("--snr", type=float, nargs=2, default=[10.0, 35.0], help="survey SNR range in dB")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ber", action="store_true", help="also run the 8 x 8 256-QAM BER comparison")
    parser.add_argument("--ber-channels", type=int, default=20000)
    parser.add_argument("--ber-res", type=int, default=2)
    parser.add_argument("--ber-snr", type=float, nargs="+", default=list(BER_SNR_DB))
    parser.add_argument("--beyond-res", type=int, default=2000,
                        help="fresh REs per context with a bound beyond the clamp, at each SNR")
    args = parser.parse_args(argv)
    survey(args)
    if args.ber:
        return ber(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
