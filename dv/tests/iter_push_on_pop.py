import argparse
import json
import os

# Each rescore job's a priori LLRs are held until the first detect job behind it streams, and the next
# rescore job is pushed about 145 cycles later, when the second one starts. A decoding time of 123 cycles
# puts the head job's last window read within a few cycles of that push, and the s_apr gaps spread it
# over the groups, so some pushes land exactly on the pop.
GROUPS = 40
DECODER_DELAY = 123
SHAPE = {"layers": 1, "ports": 2, "modulation": "QPSK", "k": 2}


def store():
    return dict(SHAPE, tag=1, first_prb=0, prb_count=1, symbols=1, bank=0, snr_db=8.0, window_base=0, **{"pass": 1})


def rescore(tag, hold):
    job = dict(SHAPE, tag=tag, first_prb=0, prb_count=1, symbols=1, bank=0, window_base=0,
               apriori={"kind": "weak", "magnitude": 8}, **{"pass": 2})
    if hold is not None:
        job["apr_hold_until"] = hold
    return job


def detect(tag, bank, symbols):
    return {"tag": tag, "first_prb": tag, "prb_count": 1, "symbols": symbols, "layers": 1, "ports": 1,
            "modulation": "QPSK", "k": 1, "bank": bank, "snr_db": 10.0}


def case():
    jobs = [store()]
    for group in range(GROUPS):
        first = 2 + 3 * group
        jobs.append(rescore(128 + group, first))
        jobs += [detect(first, 1, 1), detect(first + 1, 0, 1), detect(first + 2, 1, 3)]
    jobs.append(rescore(128 + GROUPS, None))
    return {"name": "iter_push_on_pop", "seed": 731, "sink": {"ready_percent": 100, "seed": 9},
            "decoder": {"delay": DECODER_DELAY, "gap_percent": 30}, "jobs": jobs}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases",
                                                      "iter_push_on_pop.json"))
    args = parser.parse_args()
    with open(args.out, "w") as handle:
        json.dump(case(), handle, indent=2)
        handle.write("\n")


if __name__ == "__main__":
    main()
