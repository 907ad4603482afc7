#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table.

Every row of the table is a deliberate test bug. It is applied only to a copy of rtl/ in the build
folder and is never a switch in the product. Lines are drawn once with shuf from a seeded random
source, half from control logic and half from data paths, and each line gets one fault from the fixed
operator list below. A later draw only appends rows, and lines that already have a row are not drawn
again. A draw given line ranges takes every candidate line in them instead of a random sample, for logic
that is added after the first draw and named by a rule of the verification notes.
"""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

UNITS = [
    ("regs", ["rtl/tgl_regs.sv", "rtl/tgl_job_table.sv"], "unit_regs"),
    ("ingress", ["rtl/tgl_ingress.sv", "rtl/tgl_ingress_re.sv", "rtl/tgl_ingress_re_rsc.sv", "rtl/tgl_ingress_ch.sv",
                 "rtl/tgl_ingress_ch_rows.sv", "rtl/tgl_sort8.sv"], "top_random_mixed_a"),
    ("qrd", ["rtl/tgl_qrd.sv", "rtl/tgl_qrd_boundary.sv", "rtl/tgl_qrd_unit.sv", "rtl/tgl_cordic_chain.sv",
             "rtl/tgl_cordic_stage.sv",
             "rtl/tgl_gain_comp.sv", "rtl/tgl_nr_recip.sv", "rtl/tgl_isqrt.sv"], "unit_qrd"),
    ("ctx", ["rtl/tgl_ctx.sv", "rtl/tgl_ctx_readback.sv", "rtl/tgl_ctx_sched.sv", "rtl/tgl_ctx_state.sv",
             "rtl/tgl_ctx_write.sv"],
     "top_bank_reuse_short"),
    ("rot", ["rtl/tgl_rot.sv"], "unit_rotllr"),
    ("kbest", ["rtl/tgl_kbest.sv", "rtl/tgl_kbest_stage.sv", "rtl/tgl_kbest_child.sv", "rtl/tgl_kbest_enum.sv",
               "rtl/tgl_kbest_cache.sv"], "unit_kbest"),
    ("llr", ["rtl/tgl_llr.sv", "rtl/tgl_llr_back.sv"], "unit_rotllr"),
    ("egress", ["rtl/tgl_egress.sv"], "top_random_mixed_a"),
    ("ram", ["rtl/tgl_ram_sp.sv"], "unit_ram"),
    ("lll", ["rtl/tgl_lll.sv", "rtl/tgl_lll_engine.sv", "rtl/tgl_lll_loop.sv", "rtl/tgl_lll_final.sv",
             "rtl/tgl_lll_qrot.sv", "rtl/tgl_lll_qstore.sv", "rtl/tgl_invsqrt.sv"], "unit_lll"),
    ("bounds", ["rtl/tgl_bounds.sv"], "top_lll_corner"),
    ("iter", ["rtl/tgl_iter.sv", "rtl/tgl_iter_rescore.sv", "rtl/tgl_ingress_apr.sv"], "top_iter_store_rescore"),
    ("fifo", ["rtl/tgl_fifo.sv"], "top_random_mixed_a"),
]

# FIXED OPERATOR LIST
OPERATORS = [
    ("eq-to-ne", r"==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("le-to-lt", r"<=", "<"),
    ("lt-to-le", r"(?<![<=!])<(?![<=])", "<="),
    ("ge-to-gt", r"(?<![>])>=", ">"),
    ("gt-to-ge", r"(?<![>=\-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<![+])\+(?![+:=])", "-"),
    ("minus-to-plus", r"(?<![\-:])-(?![\-:>=])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?![&|^])", ""),
    ("shift-off-by-one", r"(>>>?|<<<?) *([0-9]+)", None),
    ("const-off-by-one", r"(?<![\w'$.])([1-9][0-9]*)(?![\w'.])", None),
]

CONTROL_TOKENS = {
    "state", "phase", "valid", "ready", "vld", "rdy", "count", "cnt", "ptr", "credit", "credits", "last",
    "first", "owner", "claim", "release", "trigger", "advance", "grant", "full", "empty", "flush", "rst",
    "reset", "done", "pending", "busy", "start", "stall", "req", "ack", "head", "tail", "fsm", "idle", "en",
    "we", "beat", "tvalid", "tready", "tlast", "next", "wait", "hold", "fire", "accept", "issue", "push",
    "pop", "tag", "slot", "occupied", "free", "alloc", "sel", "mode", "pass", "error", "err", "drain", "kill",
}
CONTROL_PARTS = re.compile(r"valid|ready|state|count|ptr|credit|phase", re.IGNORECASE)

SKIP = re.compile(r"^(`|import\b|module\b|endmodule\b|package\b|interface\b|function\b|endfunction\b|task\b|"
                  r"endtask\b|logic\b|bit\b|int\b|integer\b|typedef\b|localparam\b|parameter\b|input\b|"
                  r"output\b|inout\b|genvar\b|modport\b|initial\b|assert\b|assume\b|cover\b|property\b|"
                  r"bind\b|\$|\.|\)|\(|#)")
SIMULATION_ONLY = re.compile(r"\$(error|fatal|warning|display|info)|\bassert\b|\bgenvar\b")


def code_of(line):
    return line.split("//", 1)[0].rstrip()


def is_control(code):
    for word in re.findall(r"[A-Za-z_]\w*", code):
        if set(word.lower().split("_")) & CONTROL_TOKENS or CONTROL_PARTS.search(word):
            return True
    return False


def assignment_at(code):
    # The nonblocking assignment is the first <= at bracket depth zero with no = in front of it.
    depth = 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and code.startswith("<=", index):
            return index
        elif depth == 0 and char == "=" and code[index - 1:index] not in ("<", ">", "!", "="):
            return None
    return None


def applicable(code):
    found = []
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            if name == "le-to-lt" and match.start() == assignment_at(code):
                continue
            found.append((name, match, replacement))
            break
    return found


def mutate(code, name, match, replacement):
    if name == "shift-off-by-one":
        text = f"{match.group(1)} {int(match.group(2)) + 1}"
    elif name == "const-off-by-one":
        text = str(int(match.group(1)) + 1)
    else:
        text = replacement
    return code[:match.start()] + text + code[match.end():]


def candidate_lines(files):
    control, data = [], []
    for path in files:
        for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
            code = code_of(line).strip()
            if not code or SKIP.match(code) or SIMULATION_ONLY.search(code):
                continue
            if code.startswith("end") and not re.match(r"end\s+else\s+if\b", code):
                continue
            # Loop headers only walk arrays, and a changed bound mostly indexes past the end.
            if re.match(r"for\s*\(", code):
                continue
            if re.match(r"\w+_t\s+\w+\s*[\[;=]", code):
                continue
            if not applicable(code):
                continue
            (control if is_control(code) else data).append(f"{path}:{number}")
    return control, data


def shuf(items, count, seed, folder):
    # shuf reads its randomness from a file derived from the seed, so the draw can be repeated.
    source = folder / "random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(b"".join(hashlib.sha256(f"{seed}:{n}".encode()).digest() for n in range(4096)))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def pick(options, seed, entry):
    # The operator is one of those that apply to the line, chosen by a hash of the seed and the line.
    digest = hashlib.sha256(f"{seed}:{entry}".encode()).digest()
    return options[int.from_bytes(digest[:4], "big") % len(options)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default="tangelo-mimo-1")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--units", default="", help="comma-separated unit names to draw from, all when empty")
    parser.add_argument("--lines", default="",
                        help="comma-separated FILE:FIRST-LAST ranges whose candidate lines are all taken, in place "
                             "of the random draw")
    parser.add_argument("--tests", default="", help="comma-separated tests that follow the unit's own test")
    args = parser.parse_args()

    table = Path(args.table)
    header = ("# Deliberate test bugs. Each row is applied to a copy of rtl/ and run against its test, "
              "never to the product RTL.")
    columns = "id\ttest\tfile\tline\tlogic\toperator\told\tnew"
    lines = table.read_text().splitlines() if table.exists() else [header, columns]
    rows = [line.split("\t") for line in lines if line and not line.startswith("#")][1:]
    taken = {(row[2], row[3]) for row in rows}

    test_of = {}
    files = []
    wanted = {name for name in args.units.split(",") if name}
    for unit, unit_files, test in UNITS:
        if wanted and unit not in wanted:
            continue
        for path in unit_files:
            files.append(path)
            test_of[path] = test

    control, data = candidate_lines(files)
    control = [entry for entry in control if tuple(entry.rsplit(":", 1)) not in taken]
    data = [entry for entry in data if tuple(entry.rsplit(":", 1)) not in taken]
    if args.lines:
        ranges = []
        for item in args.lines.split(","):
            path, span = item.rsplit(":", 1)
            first, _, last = span.partition("-")
            ranges.append((path, int(first), int(last or first)))
        if any(path not in test_of for path, _, _ in ranges):
            print("draw: a line range names a file outside the units drawn from")
            return 1
        inside = {entry for entry in control + data
                  if any(entry.rsplit(":", 1)[0] == path and first <= int(entry.rsplit(":", 1)[1]) <= last
                         for path, first, last in ranges)}
        drawn = [(entry, "control" if entry in control else "data") for entry in control + data if entry in inside]
        drawn.sort(key=lambda item: (files.index(item[0].rsplit(":", 1)[0]), int(item[0].rsplit(":", 1)[1])))
    else:
        half = args.count // 2
        folder = Path(args.build)
        drawn = [(entry, "control") for entry in shuf(control, half, args.seed + ":control", folder)]
        drawn += [(entry, "data") for entry in shuf(data, args.count - half, args.seed + ":data", folder)]
    tests = [test for test in args.tests.split(",") if test]

    next_id = max([int(row[0][1:]) for row in rows], default=0) + 1
    for entry, logic in drawn:
        path, number = entry.rsplit(":", 1)
        code = code_of(Path(path).read_text().splitlines()[int(number) - 1]).strip()
        name, match, replacement = pick(applicable(code), args.seed, entry)
        new = mutate(code, name, match, replacement)
        test = ",".join([test_of[path]] + [extra for extra in tests if extra != test_of[path]])
        lines.append("\t".join([f"M{next_id:02d}", test, path, number, logic, name, code, new]))
        next_id += 1

    table.write_text("\n".join(lines) + "\n")
    print(f"{len(drawn)} rows drawn into {table}, {next_id - 1} in all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
