import argparse
import sys
import time

import numpy as np

from tgl_model import channel
from tgl_model import iter as iter_pass
from tgl_model.constants import QAM64
from tgl_model.detector import detect_stacked, prepare_batch, stack_contexts, to_nr_order

LAYERS = PORTS = 8
MODULATION = QAM64
K = 8

# Mean a priori magnitudes in quarter nats of the consistent Gaussian model, lowest first. Above about 16
# the BER settles at the floor of the list, so those points are printed and not held to a fall.
MODES = {
    "quick": {"snr_db": 14.0, "channels": 1500, "res": 4, "magnitudes": [0, 2, 4, 8, 16], "plateau": [32, 96]},
    "full": {"snr_db": 14.0, "channels": 8000, "res": 4, "magnitudes": [0, 1, 2, 4, 6, 8, 12, 16],
             "plateau": [24, 32, 64, 96, 128]},
}


def first_pass(rng, settings, lr):
    """Transmitted bits (N, 48) in NR order, window entries and first-pass LLRs of N REs."""
    count, per_channel = settings["channels"], settings["res"]
    sigma2 = 10 ** (-settings["snr_db"] / 10.0)
    sigma2_code = channel.quantize_sigma2(sigma2)
    h = channel.rayleigh(rng, PORTS, LAYERS, count=count)
    bits = channel.random_bits(rng, (count, per_channel, LAYERS), MODULATION)
    y = np.stack([channel.receive(rng, h[n], bits[n], MODULATION, sigma2) for n in range(count)])

    contexts = prepare_batch([channel.pad_channel(*channel.quantize(h[n])) for n in range(count)],
                             [sigma2_code] * count, LAYERS, PORTS, MODULATION, lr)
    fields = stack_contexts(contexts, np.repeat(np.arange(count), per_channel))
    y_re, y_im = channel.pad_samples(*channel.quantize(y.reshape(-1, PORTS)))
    soft, found = detect_stacked(fields, y_re, y_im, LAYERS, PORTS, MODULATION, K)
    perm = np.repeat(np.array([ctx["perm"] for ctx in contexts]), per_channel, axis=0)

    first = np.concatenate([to_nr_order(soft[n:n + 1], perm[n], LAYERS) for n in range(soft.shape[0])])
    lists = iter_pass.list_entries(found["valid"], found["metric"], found["z"], LAYERS, MODULATION, sigma2_code,
                                   fields["inv_s2"], fields["t"])
    entries = iter_pass.make_entries(lists, LAYERS, MODULATION, K, perm)
    return bits.reshape(count * per_channel, -1), entries, first


def bit_errors(soft, bits):
    return int(((np.asarray(soft) < 0).astype(np.int64) != bits).sum())


def main(argv=None):
    parser = argparse.ArgumentParser(description="BER after rescoring against a priori reliability, 8x8 64-QAM")
    parser.add_argument("--mode", choices=sorted(MODES), default="quick")
    parser.add_argument("--seed", type=int, default=2029)
    parser.add_argument("--lr", type=int, choices=(0, 1), default=1, help="detect with the lattice reduction")
    args = parser.parse_args(argv)
    settings = MODES[args.mode]
    rng = np.random.default_rng(args.seed)

    start = time.time()
    bits, entries, first = first_pass(rng, settings, bool(args.lr))
    total = bits.size
    first_ber = bit_errors(first, bits) / total
    print("8x8 64-QAM, K = 8, Rayleigh, {:.1f} dB, {} REs, {} reduction, {} mode, seed {}".format(
        settings["snr_db"], len(entries), "with" if args.lr else "without", args.mode, args.seed))
    print("first pass: BER {:.3e} ({:.1f} s)".format(first_ber, time.time() - start))
    print("FIGURE rescore_ber_first_pass {:.4e}".format(first_ber))

    rows = []
    for magnitude in settings["magnitudes"] + settings["plateau"]:
        apriori = iter_pass.apriori_values(rng, bits, {"kind": "gaussian", "magnitude": magnitude})
        soft, erased, marked = iter_pass.rescore(entries, list(apriori), LAYERS, MODULATION)
        assert not erased.any() and not marked.any()
        ber = bit_errors(soft, bits) / total
        apriori_ber = bit_errors(apriori, bits) / total
        if magnitude in settings["magnitudes"]:
            rows.append((magnitude, ber))
        if magnitude == 0:
            assert np.array_equal(np.array(soft), first), "zero a priori LLRs do not give the first pass"
        print("  mean |A| {:3d} quarter nats  a priori BER {:.3e}  rescored BER {:.3e}".format(
            magnitude, apriori_ber, ber))
        print("FIGURE rescore_ber_apriori_{} {:.4e}".format(magnitude, ber))

    failures = [(low, high) for low, high in zip(rows, rows[1:]) if high[1] >= low[1]]
    for low, high in failures:
        print("FAIL: BER {:.3e} at mean |A| {} does not fall below {:.3e} at {}".format(high[1], high[0], low[1],
                                                                                       low[0]))
    print("run time {:.1f} s".format(time.time() - start))
    if failures:
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
