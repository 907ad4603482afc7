import argparse
import json
import os

# Thirty one-PRB jobs on their own contexts, then a job of eight PRBs. s_re is held after the first RE of
# the first job, so every job stays in the table while the channel side prepares the contexts of all 31.
SMALL_JOBS = 30
LAST_PRBS = 8


def small(tag):
    return {"tag": tag, "first_prb": 100 + (tag - 1) // 2, "prb_count": 1, "symbols": 1, "layers": 1, "ports": 2,
            "modulation": "QPSK", "k": 2, "bank": (tag - 1) % 2, "snr_db": 10.0}


def last(tag):
    return {"tag": tag, "first_prb": 0, "prb_count": LAST_PRBS, "symbols": 1, "layers": 4, "ports": 8,
            "modulation": "16QAM", "k": 4, "bank": 0, "snr_db": 20.0}


def case():
    tag = SMALL_JOBS + 1
    jobs = [small(n) for n in range(1, SMALL_JOBS + 1)] + [last(tag)]
    steps = [{"hold": "s_re", "tag": 1, "units": 1},
             {"ready": tag, "prbs": list(range(LAST_PRBS))},
             {"status": "s_re", "steady": 1},
             {"release": "s_re"}]
    return {"name": "read_ahead", "seed": 243, "sink": {"ready_percent": 90, "seed": 11},
            "phases": [{"jobs": jobs, "readback": steps}]}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases",
                                                      "read_ahead.json"))
    args = parser.parse_args()
    with open(args.out, "w") as handle:
        json.dump(case(), handle, indent=2)
        handle.write("\n")


if __name__ == "__main__":
    main()
