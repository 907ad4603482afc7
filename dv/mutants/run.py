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
# Equivalence proofs, one per row id: ID.ys is a state-matched proof, ID.sby a sequential miter.
PROOF_DIR = "dv/mutants/equiv"
EQUIV_COUNT = re.compile(r"Of those cells (\d+) are proven and (\d+) are unproven")
PROOF_HEADER = re.compile(r"#\s*proof:\s*(bounded|unbounded)\b")
BMC_TASK = re.compile(r"^\s*(?:(\w+)\s*:\s*)?mode\s+bmc\b", re.MULTILINE)

# OUTCOMES AND CLASSES
# Only a row that survived its tests without an unbounded proof can be waived or listed as a known survivor.
# Any other outcome but killed and equivalent means the row could not be applied, built, run or proved.
SURVIVED = ("survived", "bounded")
CLASSES = {
    "killed": "killed",
    "equivalent": "proved equivalent",
    "waived": "waived",
    "known-survivor": "known survivors",
    "not-killed": "not killed",
}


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
    kind = proof_kind(template)
    if kind is None:
        return "not-proved", f"first line of {template} says neither '# proof: bounded' nor '# proof: unbounded'"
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
        return "not-proved", f"proof timed out after {args.proof_timeout} s, see {proof}"
    if template.suffix == ".sby":
        log.write_text(stdout)
    title = template.read_text().splitlines()[0].split("proof:", 1)[1].strip()
    if kind == "bounded" and not title.startswith("bounded"):
        title += " (bounded, a task runs in bmc mode)"

    # A state-matched proof must end with every $equiv cell proved, and there must be some.
    if template.suffix == ".ys":
        counts = EQUIV_COUNT.findall(log.read_text(errors="replace") if log.exists() else "")
        if process.returncode == 0 and counts and int(counts[-1][0]) > 0 and counts[-1][1] == "0":
            return proved(kind, f"{title}, {counts[-1][0]} equivalence points proved")
        return "not-proved", f"{title} not proved, see {log}"

    # Every task of an SBY proof must end in PASS, the cover task included.
    tasks = [line.strip() for line in template.read_text().split("[tasks]")[1].split("[")[0].splitlines()
             if line.strip()] if "[tasks]" in template.read_text() else [""]
    results = []
    for task in tasks:
        status = proof / (f"{template.stem}_{task}" if task else template.stem) / "status"
        result = status.read_text().split()[0] if status.exists() and status.read_text().split() else "NONE"
        results.append(f"{task or 'proof'} {result}")
    if process.returncode == 0 and all(result.endswith(" PASS") for result in results):
        return proved(kind, f"{title}: {', '.join(results)}")
    return "not-proved", f"{title} not proved ({', '.join(results)}), see {log}"


def proved(kind, evidence):
    return ("equivalent", evidence) if kind == "unbounded" else ("bounded", evidence)


def proof_kind(template):
    """bounded or unbounded from the first line of a proof script, or None if it says neither.

    A proof that runs a task in bmc mode is bounded whatever its first line says."""
    text = template.read_text()
    header = PROOF_HEADER.match(text.splitlines()[0] if text else "")
    if not header:
        return None
    if template.suffix == ".sby" and BMC_TASK.search(text.split("[options]", 1)[-1].split("[engines]", 1)[0]):
        return "bounded"
    return header.group(1)


def run_row(row, args):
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
        start = time.monotonic()
        proof = prove(row, folder, args)
        elapsed += time.monotonic() - start
        if proof:
            outcome, evidence = proof
    return row, outcome, test, evidence, elapsed


def classify(outcomes, waivers, known):
    """Class of every row id in outcomes, a map from row id to outcome."""
    classes = {}
    for row_id, outcome in outcomes.items():
        if outcome in ("killed", "equivalent"):
            classes[row_id] = outcome
        elif outcome in SURVIVED and row_id in waivers:
            classes[row_id] = "waived"
        elif outcome in SURVIVED and row_id in known:
            classes[row_id] = "known-survivor"
        else:
            classes[row_id] = "not-killed"
    return classes


def list_problems(classes, table_ids, waivers, known, max_waived, waiver_file="waivers"):
    """Reasons for a run to fail, apart from rows that are not killed."""
    problems = []
    for name, listing in (("waivers", waivers), ("known survivors", known)):
        silent = sorted(row_id for row_id, reason in listing.items() if not (reason or "").strip())
        if silent:
            problems.append(f"{name} without a reason: {' '.join(silent)}")
        orphans = sorted(set(listing) - set(table_ids))
        if orphans:
            problems.append(f"{name} without a row in the table: {' '.join(orphans)}")
        stale = sorted(row_id for row_id in listing if classes.get(row_id) in ("killed", "equivalent"))
        if stale:
            problems.append(f"{name} of rows that are killed or proved equivalent: {' '.join(stale)}")
    waived = [row_id for row_id, name in classes.items() if name == "waived"]
    if len(waived) > max_waived:
        problems.append(f"{len(waived)} rows waived, at most {max_waived} may be: {' '.join(waived)}")
    if len(waivers) > max_waived:
        problems.append(f"{waiver_file} holds {len(waivers)} waivers, at most {max_waived} may be")
    return problems


def summary_lines(classes, table_size):
    """The counts line of the run, then the ids of every class but killed that holds any."""
    members = {name: [row_id for row_id, member in classes.items() if member == name] for name in CLASSES}
    scope = f"{len(classes)} rows" if len(classes) == table_size else f"{len(classes)} of {table_size} rows"
    counts = ", ".join(f"{len(members[name])} {label}" for name, label in CLASSES.items())
    lines = [f"mutants: {scope}, {counts}"]
    lines += [f"mutants: {CLASSES[name]}: {' '.join(members[name])}" for name in CLASSES
              if name != "killed" and members[name]]
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--survivors", default="dv/mutants/survivors.tsv",
                        help="known survivors, each with its reason, which still need a test or a proof")
    parser.add_argument("--max-waived", type=int, default=2, help="rows of the whole table that may be waived")
    parser.add_argument("--only", nargs="*", default=None, help="row ids to run")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per simulation")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--results", default="build/mutants/results.tsv")
    parser.add_argument("--summary", default="build/mutants/summary.txt")
    parser.add_argument("--make", default="make")
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--proof-timeout", type=int, default=600, help="wall-clock seconds per proof")
    parser.add_argument("--proofs-only", action="store_true",
                        help="run only the equivalence proofs, with no simulation, and fail unless all prove "
                             "the rows equivalent without a bound")
    args = parser.parse_args(argv)

    table = read_table(args.table)
    table_ids = [row["id"] for row in table]
    rows = table
    if args.only:
        unknown = set(args.only) - set(table_ids)
        if unknown:
            print(f"mutants: no rows {' '.join(sorted(unknown))} in {args.table}")
            return 1
        rows = [row for row in rows if row["id"] in args.only]
    waivers = read_waivers(args.waivers)
    known = read_waivers(args.survivors)
    if args.proofs_only:
        return run_proofs(rows, table_ids, args, waivers, known)

    # A summary left by an earlier run must not stand for this one.
    Path(args.summary).unlink(missing_ok=True)

    # Shared inputs are made once, so parallel rows do not write them at the same time.
    subprocess.run([args.make, "--no-print-directory", "build/header/tb_regs_header_pkg.sv",
                    "build/unit_vectors/rotllr/count.hex"], check=True, capture_output=True)

    start = time.monotonic()
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, test, evidence, elapsed in pool.map(lambda row: run_row(row, args), rows):
            results.append((row["id"], outcome, test, f"{elapsed:.0f}", evidence))
            print(f"{row['id']} {test} {outcome} ({elapsed:.0f} s): {evidence[:120]}", flush=True)
    print(f"mutants: {len(results)} rows ran in {time.monotonic() - start:.0f} s")

    # Waivers and known survivors are checked against the rows that ran, so a row outside the selection
    # is neither stale nor counted.
    classes = classify({result[0]: result[1] for result in results}, waivers, known)
    problems = list_problems(classes, table_ids, waivers, known, args.max_waived, args.waivers)
    Path(args.results).parent.mkdir(parents=True, exist_ok=True)
    lines = ["id\toutcome\tclass\ttest\tseconds\tevidence"]
    lines += ["\t".join(result[:2] + (classes[result[0]],) + result[2:]) for result in results]
    Path(args.results).write_text("\n".join(lines) + "\n")
    summary = summary_lines(classes, len(table)) + [f"mutants: {problem}" for problem in problems]
    Path(args.summary).parent.mkdir(parents=True, exist_ok=True)
    Path(args.summary).write_text("\n".join(summary) + "\n")
    print("\n".join(summary))
    return 1 if problems or "not-killed" in classes.values() else 0


def run_proofs(rows, table_ids, args, waivers, known):
    """Run the proof of every selected row that has one. A bounded proof, one that fails, times out or ends
    undecided fails the run, and so does a selection without any proof or a proof without a row."""
    scripts = sorted(Path(PROOF_DIR).glob("M*.ys")) + sorted(Path(PROOF_DIR).glob("M*.sby"))
    orphans = sorted({script.stem for script in scripts} - set(table_ids))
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
    outcomes = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, (outcome, evidence), seconds in pool.map(lambda row: timed_proof(row, folder, args), rows):
            print(f"{row['id']} {row['file']} {outcome} ({seconds:.0f} s): {evidence}", flush=True)
            outcomes[row["id"]] = outcome
    passed = [row_id for row_id, outcome in outcomes.items() if outcome == "equivalent"]
    bounded = [row_id for row_id, outcome in outcomes.items() if outcome == "bounded"]
    failed = [row_id for row_id, outcome in outcomes.items() if outcome not in ("equivalent", "bounded")]
    print(f"mutant proofs: {len(passed)} of {len(rows)} proved equivalent in {time.monotonic() - start:.0f} s"
          + (f", proved: {' '.join(passed)}" if passed else "")
          + (f", bounded only: {' '.join(bounded)}" if bounded else "")
          + (f", failed: {' '.join(failed)}" if failed else ""))

    # A proved row must leave the waivers and the known survivors.
    problems = list_problems(classify(outcomes, {}, {}), table_ids, waivers, known, args.max_waived, args.waivers)
    for problem in problems:
        print(f"mutant proofs: {problem}")
    return 1 if failed or bounded or problems else 0


def timed_proof(row, folder, args):
    start = time.monotonic()
    return row, prove(row, folder, args), time.monotonic() - start


if __name__ == "__main__":
    sys.exit(main())
