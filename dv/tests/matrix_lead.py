import argparse
import json
import os

# One PRB of seven symbols per job, the REs of one matrix at the target rate. Cap-heavy channels take the
# longest to prepare.
JOBS = 48


def job(tag):
    return {"tag": tag + 1, "first_prb": tag, "prb_count": 1, "symbols": 7, "layers": 8, "ports": 16,
            "modulation": "64QAM", "k": 8, "bank": tag % 2, "channel": "cap_heavy", "snr_db": 25, "swap_cap": 16}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases"))
    args = parser.parse_args()
    case = {"name": "matrix_lead", "seed": 321, "measure": "throughput", "sink": {"ready_percent": 100, "seed": 1},
            "jobs": [job(tag) for tag in range(JOBS)]}
    with open(os.path.join(args.out, "matrix_lead.json"), "w") as handle:
        json.dump(case, handle, indent=2)
        handle.write("\n")


if __name__ == "__main__":
    main()
