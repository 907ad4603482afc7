#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of rtl/ and run the row's test against the copy."""

import argparse
import re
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


def prove(row, folder, eqy):
    # An equivalence script in eqy/ID.eqy compares the unit in rtl/ ({gold}) with its faulty copy ({gate}).
    template = Path("dv/mutants/eqy") / f"{row['id']}.eqy"
    if not template.exists():
        return None
    work = folder / row["id"]
    if not apply(row, work):
        return "line-gone", "old text not found on its line"
    script = work / "equivalence.eqy"
    script.write_text(template.read_text().replace("{gold}", str(Path("rtl").resolve()))
                      .replace("{gate}", str((work / "rtl").resolve())))
    output = subprocess.run([eqy, "-f", "-j", "4", "-d", str((work / "eqy").resolve()), str(script.resolve())],
                            cwd=work, capture_output=True, text=True)
    (work / "eqy.log").write_text(output.stdout + output.stderr)
    if output.returncode == 0 and "Successfully proved designs equivalent" in output.stdout:
        return "equivalent", "eqy proved the unit with the fault equivalent to the unit without it"
    return "not-killed", "eqy did not prove equivalence, see eqy.log"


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
        proof = prove(row, folder, args.eqy)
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
    parser.add_argument("--eqy", default="eqy")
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
    if open_rows:
        print(f"mutants: not killed: {' '.join(open_rows)}")
    if set(open_rows) & set(known):
        print(f"mutants: known survivors: {' '.join(sorted(set(open_rows) & set(known)))}")
    if stale:
        print(f"mutants: listed as known survivors but not surviving: {' '.join(stale)}")
    return 1 if unknown or stale else 0


if __name__ == "__main__":
    sys.exit(main())
