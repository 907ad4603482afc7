import argparse
import json
import os

# One PRB of two symbols per job, so every context is prepared before s_re starts. Modulation is the outer
# loop, so the layer count changes at every job boundary.
MODULATIONS = ["QPSK", "16QAM", "64QAM", "256QAM"]
SYMBOLS = 2


def job(tag, layers, modulation, k, ports=16):
    return {"tag": tag, "first_prb": tag, "prb_count": 1, "symbols": SYMBOLS, "layers": layers, "ports": ports,
            "modulation": modulation, "k": k, "bank": tag % 2, "snr_db": 12.0 + 2.0 * (tag % 6)}


def configurations():
    shapes = [(layers, modulation, 8) for modulation in MODULATIONS for layers in range(1, 9)]
    shapes += [(8, "64QAM", k) for k in range(1, 8)]
    shapes += [(1, "QPSK", 1), (2, "256QAM", 4), (4, "16QAM", 2)]
    jobs = [job(tag, layers, modulation, k) for tag, (layers, modulation, k) in enumerate(shapes)]

    # fewer ports than 16
    jobs[-3]["ports"] = 1
    jobs[-2]["ports"] = 2
    jobs[-1]["ports"] = 7
    return jobs


def case(name, seed, gap_percent):
    out = {"name": name, "seed": seed, "measure": "latency", "sink": {"ready_percent": 100, "seed": 1},
           "jobs": configurations()}
    if gap_percent:
        out["s_re_gap_percent"] = gap_percent
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases"))
    args = parser.parse_args()
    for name, seed, gap_percent in (("latency_configs", 241, 0), ("latency_configs_gaps", 242, 60)):
        with open(os.path.join(args.out, name + ".json"), "w") as handle:
            json.dump(case(name, seed, gap_percent), handle, indent=2)
            handle.write("\n")


if __name__ == "__main__":
    main()
