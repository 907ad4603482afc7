#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of rtl/ and run the row's test against the copy."""

import argparse
import os
import re
import signal
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

COMPILE_ERROR = re.compile(r"^\S+:\d+: error: .*$", re.MULTILINE)
CHECK_FAILED = re.compile(r"^(ERROR: .*|.*TEST FAILED.*)$", re.MULTILINE)
FATAL = re.compile(r"^FATAL: .*$", re.MULTILINE)
# Fatal messages of the testbenches that are cycle limits, not a missing setup
CYCLE_LIMIT = re.compile(r"timeout after \d+ cycles|watchdog")
SETUP_FAILED = re.compile(r"cannot be opened|cannot open|is missing|no vectors|holds fewer|bad line|runs in")
KILLING = ("killed", "equivalent", "waived")
# Equivalence proofs, one per row id: ID.ys is a state-matched proof, ID.sby a sequential miter.
PROOF_DIR = "dv/mutants/equiv"
EQUIV_COUNT = re.compile(r"Of those cells (\d+) are proven and (\d+) are unproven")


def read_table(path):
    lines = [line for line in Path(path).read_text().splitlines() if line and not line.startswith("#")]
    columns = lines[0].split("\t")
    return [dict(zip(columns, line.split("\t"))) for line in lines[1:]]


def read_waivers(path):
    if not Path(path).exists():
        return {}
    return {row["id"]: row["reason"] for row in read_table(path)}


def apply(row, work):
    rtl = work / "rtl"
    if rtl.exists():
        shutil.rmtree(rtl)
    shutil.copytree("rtl", rtl)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    # The file lists name rtl/ from the repository root, so they are pointed at the copy.
    for listing in rtl.glob("*.f"):
        text = re.sub(r"^rtl/", f"{rtl}/", listing.read_text(), flags=re.MULTILINE)
        listing.write_text(text)
    return True


def run_test(test, work, timeout, make):
    build = work / "build"
    if build.exists():
        shutil.rmtree(build)
    command = [
        make, "--no-print-directory", f"run-{test}",
        f"RTL_LIST={work}/rtl/tgl_rtl.f", f"MACRO_LIST={work}/rtl/tgl_macros_sim.f",
        f"CHECK_LIST={work}/rtl/tgl_checks.f", f"BUILD_DIR={build}", f"TEST_TIMEOUT={timeout}",
    ]
    start = time.monotonic()
    output = subprocess.run(command, capture_output=True, text=True)
    elapsed = time.monotonic() - start
    (work / f"{test}.make.log").write_text(output.stdout + output.stderr)
    logs = sorted((build / "tests").glob(f"{test}*/sim.log"))
    text = "\n".join(log.read_text(errors="replace") for log in logs)

    if (build / "results" / f"{test}.pass").exists():
        return "survived", "test passed", elapsed
    if not logs:
        return "not-killed", "no simulation log", elapsed
    compile_error = COMPILE_ERROR.search(text)
    if compile_error:
        return "no-build", compile_error.group(0), elapsed
    if test.startswith("top_") and "cannot be opened" in text:
        return "not-killed", "case files missing", elapsed
    fatal = FATAL.search(text)
    if fatal and SETUP_FAILED.search(fatal.group(0)):
        return "not-killed", fatal.group(0), elapsed

    # The make recipe kills a simulation at the wall-clock limit, which is never a kill.
    if elapsed >= timeout:
        return "not-killed", f"wall-clock limit of {timeout} s reached", elapsed
    failed = CHECK_FAILED.search(text)
    if failed:
        return "killed", failed.group(0), elapsed
    if fatal and CYCLE_LIMIT.search(fatal.group(0)):
        return "killed", fatal.group(0), elapsed
    return "not-killed", "test failed without a check message (crash?)", elapsed


def prove(row, folder, args):
    """Run the equivalence proof of a row, if it has one, on the unit with and without its fault."""
    scripts = [Path(PROOF_DIR) / f"{row['id']}{suffix}" for suffix in (".ys", ".sby")]
    scripts = [script for script in scripts if script.exists()]
    if not scripts:
        return None
    work = folder / row["id"]
    work.mkdir(parents=True, exist_ok=True)
    if not apply(row, work):
        return "line-gone", "old text not found on its line"
    template = scripts[0]
    text = (template.read_text().replace("{gold}", str(Path("rtl").resolve()))
            .replace("{gate}", str((work / "rtl").resolve()))
            .replace("{equiv}", str(Path(PROOF_DIR).resolve())))
    proof = work / "proof"
    if proof.exists():
        shutil.rmtree(proof)
    proof.mkdir()
    script = proof / template.name
    script.write_text(text)
    log = proof / "proof.log"

    if template.suffix == ".ys":
        command = [args.yosys, "-q", "-l", str(log.resolve()), str(script.resolve())]
    else:
        command = [args.sby, "-f", str(script.resolve())]
    # The solvers run as children of the proof tool, so a time-out ends the whole process group.
    process = subprocess.Popen(command, cwd=proof, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        stdout, _ = process.communicate(timeout=args.proof_timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return "not-killed", f"proof timed out after {args.proof_timeout} s, see {proof}"
    if template.suffix == ".sby":
        log.write_text(stdout)
    kind = proof_kind(template)

    # A state-matched proof must end with every $equiv cell proved, and there must be some.
    if template.suffix == ".ys":
        counts = EQUIV_COUNT.findall(log.read_text(errors="replace"))
        if process.returncode == 0 and counts and int(counts[-1][0]) > 0 and counts[-1][1] == "0":
            return "equivalent", f"{kind}, {counts[-1][0]} equivalence points proved"
        return "not-killed", f"{kind} not proved, see {log}"

    # Every task of an SBY proof must end in PASS, the cover task included.
    tasks = [line.strip() for line in template.read_text().split("[tasks]")[1].split("[")[0].splitlines()
             if line.strip()] if "[tasks]" in template.read_text() else [""]
    results = []
    for task in tasks:
        status = proof / (f"{template.stem}_{task}" if task else template.stem) / "status"
        result = status.read_text().split()[0] if status.exists() and status.read_text().split() else "NONE"
        results.append(f"{task or 'proof'} {result}")
    if process.returncode == 0 and all(result.endswith(" PASS") for result in results):
        return "equivalent", f"{kind}: {', '.join(results)}"
    return "not-killed", f"{kind} not proved ({', '.join(results)}), see {log}"


def proof_kind(template):
    """The kind of a proof, from the first line of its script."""
    first = template.read_text().splitlines()[0] if template.read_text() else ""
    return first.split("proof:", 1)[1].strip() if "proof:" in first else "proof"


def run_row(row, args, waivers):
    folder = Path(args.build)
    work = folder / row["id"]
    work.mkdir(parents=True, exist_ok=True)
    if not apply(row, work):
        return row, "line-gone", row["test"], "old text not found on its line", 0.0

    outcome, evidence, elapsed, test = "not-killed", "no test", 0.0, row["test"]
    for test in row["test"].split(","):
        outcome, evidence, seconds = run_test(test, work, args.timeout, args.make)
        elapsed += seconds
        if outcome in ("killed", "no-build"):
            break
    if outcome == "survived":
        proof = prove(row, folder, args)
        if proof:
            outcome, evidence = proof
        elif row["id"] in waivers:
            outcome, evidence = "waived", waivers[row["id"]]
    return row, outcome, test, evidence, elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--survivors", default="dv/mutants/survivors.tsv",
                        help="known survivors, each with its reason, which still need a test or a proof")
    parser.add_argument("--only", nargs="*", default=None, help="row ids to run")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per simulation")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--results", default="build/mutants/results.tsv")
    parser.add_argument("--make", default="make")
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--proof-timeout", type=int, default=600, help="wall-clock seconds per proof")
    parser.add_argument("--proofs-only", action="store_true",
                        help="run only the equivalence proofs, with no simulation, and fail unless all pass")
    args = parser.parse_args()

    rows = read_table(args.table)
    if args.only:
        unknown = set(args.only) - {row["id"] for row in rows}
        if unknown:
            print(f"mutants: no rows {' '.join(sorted(unknown))} in {args.table}")
            return 1
        rows = [row for row in rows if row["id"] in args.only]
    waivers = read_waivers(args.waivers)
    known = read_waivers(args.survivors) if Path(args.survivors).exists() else {}
    if args.proofs_only:
        return run_proofs(rows, args, known)

    # Shared inputs are made once, so parallel rows do not write them at the same time.
    subprocess.run([args.make, "--no-print-directory", "build/header/tb_regs_header_pkg.sv",
                    "build/unit_vectors/rotllr/count.hex"], check=True, capture_output=True)

    start = time.monotonic()
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, test, evidence, elapsed in pool.map(lambda row: run_row(row, args, waivers), rows):
            results.append((row["id"], outcome, test, f"{elapsed:.0f}", evidence))
            print(f"{row['id']} {test} {outcome} ({elapsed:.0f} s): {evidence[:120]}", flush=True)

    Path(args.results).parent.mkdir(parents=True, exist_ok=True)
    lines = ["id\toutcome\ttest\tseconds\tevidence"] + ["\t".join(result) for result in results]
    Path(args.results).write_text("\n".join(lines) + "\n")

    # A known survivor is listed in the README's known issues. It does not fail the run, but it is never
    # counted as killed, and a row that is killed again must leave the list.
    open_rows = [result[0] for result in results if result[1] not in KILLING]
    unknown = [row for row in open_rows if row not in known]
    stale = [result[0] for result in results if result[0] in known and result[1] in KILLING]
    print(f"mutants: {len(results) - len(open_rows)} of {len(results)} killed, proved equivalent or waived "
          f"in {time.monotonic() - start:.0f} s")
    proved = [result[0] for result in results if result[1] == "equivalent"]
    if proved:
        print(f"mutants: proved equivalent: {' '.join(proved)}")
    if open_rows:
        print(f"mutants: not killed: {' '.join(open_rows)}")
    if set(open_rows) & set(known):
        print(f"mutants: known survivors: {' '.join(sorted(set(open_rows) & set(known)))}")
    if stale:
        print(f"mutants: listed as known survivors but not surviving: {' '.join(stale)}")
    return 1 if unknown or stale else 0


def run_proofs(rows, args, known):
    """Run the proof of every selected row that has one. A proof that fails, times out or ends
    undecided fails the run, and so does a selection without any proof or a proof without a row."""
    scripts = sorted(Path(PROOF_DIR).glob("M*.ys")) + sorted(Path(PROOF_DIR).glob("M*.sby"))
    orphans = sorted({script.stem for script in scripts} - {row["id"] for row in read_table(args.table)})
    if orphans:
        print(f"mutant proofs: proofs without a row in {args.table}: {' '.join(orphans)}")
        return 1
    rows = [row for row in rows if any((Path(PROOF_DIR) / f"{row['id']}{suffix}").exists()
                                       for suffix in (".ys", ".sby"))]
    if not rows:
        print(f"mutant proofs: no selected row has a proof in {PROOF_DIR}")
        return 1
    folder = Path(args.build)
    start = time.monotonic()
    failed = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, (outcome, evidence), seconds in pool.map(lambda row: timed_proof(row, folder, args), rows):
            print(f"{row['id']} {row['file']} {outcome} ({seconds:.0f} s): {evidence}", flush=True)
            if outcome != "equivalent":
                failed.append(row["id"])
    passed = [row["id"] for row in rows if row["id"] not in failed]
    print(f"mutant proofs: {len(passed)} of {len(rows)} proved equivalent in {time.monotonic() - start:.0f} s"
          + (f", proved: {' '.join(passed)}" if passed else "") + (f", failed: {' '.join(failed)}" if failed else ""))

    # A proved row must leave the list of known survivors.
    stale = [row for row in passed if row in known]
    if stale:
        print(f"mutant proofs: proved but listed as known survivors: {' '.join(stale)}")
    return 1 if failed or stale else 0


def timed_proof(row, folder, args):
    start = time.monotonic()
    return row, prove(row, folder, args), time.monotonic() - start


if __name__ == "__main__":
    sys.exit(main())
