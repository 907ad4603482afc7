import importlib.util
import os
import subprocess
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent


def load(name):
    spec = importlib.util.spec_from_file_location(f"mutant_{name}", HERE / f"{name}.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


run = load("run")
reanchor = load("reanchor")

# FAKE TOOLS
# The test unit_sharp fails only when the copy of rtl/ differs from rtl/, unit_blind always passes,
# unit_broken does not compile and unit_lost leaves no log.
FAKE_MAKE = """\
import filecmp
import sys
from pathlib import Path

options = dict(arg.split("=", 1) for arg in sys.argv[1:] if "=" in arg)
targets = [arg[4:] for arg in sys.argv[1:] if arg.startswith("run-")]
if not targets:
    sys.exit(0)
test, build = targets[0], Path(options["BUILD_DIR"])
copy = Path(options["RTL_LIST"]).parent
faulty = any(not filecmp.cmp(path, Path("rtl") / path.name, shallow=False) for path in copy.glob("*.sv"))
log = build / "tests" / test / "sim.log"
log.parent.mkdir(parents=True)
(build / "results").mkdir(parents=True)
if test == "unit_broken":
    log.write_text(f"{copy}/a.sv:1: error: syntax error\\n")
elif test == "unit_sharp" and faulty:
    log.write_text("ERROR: a.sv: value differs\\nTEST FAILED\\n")
elif test != "unit_lost":
    log.write_text("TEST PASSED\\n")
    (build / "results" / f"{test}.pass").touch()
"""

FAKE_SBY = """\
import sys
from pathlib import Path

script = Path(sys.argv[sys.argv.index("-f") + 1])
text = script.read_text()
tasks = [line.strip() for line in text.split("[tasks]")[1].split("[")[0].splitlines() if line.strip()]
for task in tasks:
    Path(f"{script.stem}_{task}").mkdir()
    Path(f"{script.stem}_{task}/status").write_text("PASS\\n")
"""

RTL = """\
module a;
  assign w1 = 1'b0;
  assign w2 = p & q;
  assign w3 = p | q;
  assign w4 = p ^ q;
  assign w5 = p + q;
  assign w6 = p - q;
  assign w7 = p << 1;
  assign w8 = p >> 1;
  assign w9 = p == q;
endmodule
"""

ROWS = [
    ("M01", "unit_sharp", 2, "assign w1 = 1'b0;", "assign w1 = 1'b1;"),
    ("M02", "unit_blind", 3, "p & q", "p | q"),
    ("M03", "unit_blind", 4, "p | q", "p & q"),
    ("M04", "unit_blind", 5, "p ^ q", "p | q"),
    ("M05", "unit_sharp", 6, "p + q", "p - q"),
    ("M06", "unit_blind", 7, "p - q", "p + q"),
    ("M07", "unit_blind", 8, "p << 1", "p << 2"),
    ("M08", "unit_blind", 9, "p >> 1", "p >> 2"),
    ("M09", "unit_sharp", 10, "p != q", "p == q"),
    ("M10", "unit_broken", 10, "p == q", "p != q"),
    ("M11", "unit_lost", 2, "1'b0", "1'b1"),
]

BOUNDED = """\
# proof: bounded, bmc to 20 cycles from a reset
[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
"""

UNBOUNDED = """\
# proof: unbounded, k-induction
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
"""


def write_listing(path, rows):
    path.write_text("id\treason\n" + "".join(f"{row_id}\tfixture reason\n" for row_id in rows))


@pytest.fixture
def project(tmp_path, monkeypatch):
    monkeypatch.chdir(tmp_path)
    (tmp_path / "rtl").mkdir()
    (tmp_path / "rtl/a.sv").write_text(RTL)
    lines = ["# fixture", "id\ttest\tfile\tline\tlogic\toperator\told\tnew"]
    lines += [f"{row_id}\t{test}\trtl/a.sv\t{line}\tcontrol\top\t{old}\t{new}" for row_id, test, line, old, new in ROWS]
    (tmp_path / "mutants.tsv").write_text("\n".join(lines) + "\n")
    write_listing(tmp_path / "waivers.tsv", ["M02", "M03", "M04", "M05", "M99"])
    write_listing(tmp_path / "clean_waivers.tsv", ["M02", "M03"])
    write_listing(tmp_path / "survivors.tsv", ["M06"])
    equiv = tmp_path / "dv/mutants/equiv"
    equiv.mkdir(parents=True)
    (equiv / "M07.sby").write_text(BOUNDED)
    (equiv / "M08.sby").write_text(UNBOUNDED)
    for name, text in (("make", FAKE_MAKE), ("sby", FAKE_SBY)):
        tool = tmp_path / f"fake_{name}"
        tool.write_text(f"#!{sys.executable}\n{text}")
        tool.chmod(0o755)
    return tmp_path


def run_flow(project, *options, waivers="waivers.tsv"):
    return run.main(["--table", "mutants.tsv", "--waivers", waivers, "--survivors", "survivors.tsv",
                     "--jobs", "2", "--build", "build/mutants", "--results", "build/mutants/results.tsv",
                     "--summary", "build/mutants/summary.txt", "--make", str(project / "fake_make"),
                     "--sby", str(project / "fake_sby"), *options])


def read_results(project):
    return {row["id"]: (row["outcome"], row["class"]) for row in run.read_table(project / "build/mutants/results.tsv")}


# WHOLE TABLE
def test_whole_table_classes_and_counts(project):
    assert run_flow(project) == 1
    assert read_results(project) == {
        "M01": ("killed", "killed"),
        "M02": ("survived", "waived"),
        "M03": ("survived", "waived"),
        "M04": ("survived", "waived"),
        "M05": ("killed", "killed"),
        "M06": ("survived", "known-survivor"),
        "M07": ("bounded", "not-killed"),
        "M08": ("equivalent", "equivalent"),
        "M09": ("line-gone", "not-killed"),
        "M10": ("no-build", "not-killed"),
        "M11": ("not-killed", "not-killed"),
    }
    summary = (project / "build/mutants/summary.txt").read_text().splitlines()
    assert summary[:5] == [
        "mutants: 11 rows, 2 killed, 1 proved equivalent, 3 waived, 1 known survivors, 4 not killed",
        "mutants: proved equivalent: M08",
        "mutants: waived: M02 M03 M04",
        "mutants: known survivors: M06",
        "mutants: not killed: M07 M09 M10 M11",
    ]
    problems = "\n".join(summary[5:])
    assert "3 rows waived, at most 2 may be" in problems
    assert "waivers of rows that are killed or proved equivalent: M05" in problems
    assert "waivers without a row in the table: M99" in problems


def test_clean_selection_passes(project):
    assert run_flow(project, "--only", "M01", "M02", "M03", "M08", waivers="clean_waivers.tsv") == 0
    summary = (project / "build/mutants/summary.txt").read_text().splitlines()
    assert summary == [
        "mutants: 4 of 11 rows, 1 killed, 1 proved equivalent, 2 waived, 0 known survivors, 0 not killed",
        "mutants: proved equivalent: M08",
        "mutants: waived: M02 M03",
    ]


@pytest.mark.parametrize("row_id", ["M07", "M09", "M10", "M11"])
def test_row_not_killed_fails_alone(project, row_id):
    assert run_flow(project, "--only", "M01", row_id, waivers="clean_waivers.tsv") == 1
    summary = (project / "build/mutants/summary.txt").read_text().splitlines()
    assert summary == [
        "mutants: 2 of 11 rows, 1 killed, 0 proved equivalent, 0 waived, 0 known survivors, 1 not killed",
        f"mutants: not killed: {row_id}",
    ]


def test_bounded_proof_with_a_waiver(project):
    write_listing(project / "bounded_waiver.tsv", ["M07"])
    assert run_flow(project, "--only", "M07", waivers="bounded_waiver.tsv") == 0
    assert read_results(project) == {"M07": ("bounded", "waived")}


def test_waiver_limit_is_a_setting(project):
    write_listing(project / "three_waivers.tsv", ["M02", "M03", "M04"])
    assert run_flow(project, "--only", "M02", "M03", "M04", waivers="three_waivers.tsv") == 1
    assert run_flow(project, "--only", "M02", "M03", "M04", "--max-waived", "3", waivers="three_waivers.tsv") == 0


def test_stale_summary_is_removed(project):
    summary = project / "build/mutants/summary.txt"
    summary.parent.mkdir(parents=True)
    summary.write_text("mutants: 11 rows, 11 killed, 0 proved equivalent, 0 waived, 0 known survivors, 0 not killed\n")
    with pytest.raises(subprocess.CalledProcessError):
        run_flow(project, "--make", "false")
    assert not summary.exists()


# CLASSES
@pytest.mark.parametrize("outcome, waived, known, expected", [
    ("killed", False, False, "killed"),
    ("equivalent", False, False, "equivalent"),
    ("survived", True, False, "waived"),
    ("survived", False, True, "known-survivor"),
    ("survived", False, False, "not-killed"),
    ("bounded", True, False, "waived"),
    ("bounded", False, True, "known-survivor"),
    ("bounded", False, False, "not-killed"),
    ("line-gone", True, True, "not-killed"),
    ("no-build", True, False, "not-killed"),
    ("not-proved", True, True, "not-killed"),
    ("not-killed", False, True, "not-killed"),
])
def test_class_of_an_outcome(outcome, waived, known, expected):
    listing = {"M01": "reason"}
    classes = run.classify({"M01": outcome}, listing if waived else {}, listing if known else {})
    assert classes == {"M01": expected}


def test_stale_known_survivor_and_missing_reason():
    classes = {"M01": "equivalent", "M02": "waived"}
    problems = run.list_problems(classes, ["M01", "M02"], {"M02": " "}, {"M01": "reason"}, 2)
    assert "waivers without a reason: M02" in problems
    assert "known survivors of rows that are killed or proved equivalent: M01" in problems


# PROOFS
def test_proof_kind(project):
    equiv = project / "dv/mutants/equiv"
    (equiv / "M20.sby").write_text(UNBOUNDED.replace("prove: mode prove", "prove: mode bmc"))
    (equiv / "M21.ys").write_text("# proof: unbounded, state-matched\nequiv_induct\n")
    (equiv / "M22.ys").write_text("# equivalence of a unit\nequiv_induct\n")
    assert run.proof_kind(equiv / "M07.sby") == "bounded"
    assert run.proof_kind(equiv / "M08.sby") == "unbounded"
    assert run.proof_kind(equiv / "M20.sby") == "bounded"
    assert run.proof_kind(equiv / "M21.ys") == "unbounded"
    assert run.proof_kind(equiv / "M22.ys") is None


def test_proofs_target_fails_on_a_bounded_proof(project, capsys):
    assert run_flow(project, "--proofs-only", "--only", "M07", "M08", waivers="clean_waivers.tsv") == 1
    output = capsys.readouterr().out
    assert "M07 rtl/a.sv bounded" in output
    assert "mutant proofs: 1 of 2 proved equivalent" in output
    assert "proved: M08, bounded only: M07" in output
    assert run_flow(project, "--proofs-only", "--only", "M08", waivers="clean_waivers.tsv") == 0


def test_proofs_target_fails_on_a_proved_waiver(project, capsys):
    write_listing(project / "proved_waiver.tsv", ["M08"])
    assert run_flow(project, "--proofs-only", "--only", "M08", waivers="proved_waiver.tsv") == 1
    assert "waivers of rows that are killed or proved equivalent: M08" in capsys.readouterr().out


# ANCHORS
ANCHORED = """\
module b;
  assign v1 = p & q;
  assign v2 = r | s;
endmodule
"""


@pytest.fixture
def anchored(tmp_path, monkeypatch):
    monkeypatch.chdir(tmp_path)
    (tmp_path / "rtl").mkdir()
    (tmp_path / "rtl/b.sv").write_text(ANCHORED)
    (tmp_path / "dv/mutants").mkdir(parents=True)
    (tmp_path / "dv/coverage").mkdir(parents=True)
    (tmp_path / "dv/mutants/mutants.tsv").write_text(
        "# fixture\nid\ttest\tfile\tline\tlogic\toperator\told\tnew\n"
        "M01\tunit_b\trtl/b.sv\t2\tcontrol\tand-to-or\tassign v1 = p & q;\tassign v1 = p | q;\n"
        "M02\tunit_b\trtl/b.sv\t3\tcontrol\tor-to-and\tassign v2 = r | s;\tassign v2 = r & s;\n")
    (tmp_path / "dv/mutants/retired.tsv").write_text("id\ttest\tfile\tline\tlogic\toperator\told\tnew\treason\n")
    (tmp_path / "dv/coverage/exclusions.txt").write_text("# none\n")
    (tmp_path / "dv/coverage/known_misses.txt").write_text("# none\n")
    identity = {"GIT_AUTHOR_NAME": "fixture", "GIT_AUTHOR_EMAIL": "fixture@example.invalid",
                "GIT_COMMITTER_NAME": "fixture", "GIT_COMMITTER_EMAIL": "fixture@example.invalid"}
    for command in (["init", "-q"], ["add", "-A"], ["-c", "commit.gpgsign=false", "commit", "-q", "-m", "base"]):
        subprocess.run(["git", *command], check=True, env=dict(os.environ, **identity))
    return tmp_path


def test_reanchor_moves_a_row(anchored):
    (anchored / "rtl/b.sv").write_text(ANCHORED.replace("module b;\n", "module b;\n  logic v1, v2;\n"))
    retired = (anchored / "dv/mutants/retired.tsv").read_text()
    assert reanchor.main(["--base", "HEAD", "--check"]) == 1
    assert reanchor.main(["--base", "HEAD"]) == 0
    rows = {row["id"]: row["line"] for row in run.read_table(anchored / "dv/mutants/mutants.tsv")}
    assert rows == {"M01": "3", "M02": "4"}
    assert (anchored / "dv/mutants/retired.tsv").read_text() == retired


@pytest.mark.parametrize("check", [False, True])
def test_reanchor_stops_on_a_row_whose_text_is_gone(anchored, capsys, check):
    (anchored / "rtl/b.sv").write_text(ANCHORED.replace("module b;\n", "module b;\n  logic v1, v2;\n")
                                       .replace("r | s", "r ^ s"))
    before = {path: path.read_text() for path in (anchored / "dv").rglob("*") if path.is_file()}
    assert reanchor.main(["--base", "HEAD"] + (["--check"] if check else [])) == 1
    error = capsys.readouterr().err
    assert "cannot place M02 rtl/b.sv:3: text gone from every RTL file" in error
    assert "old text: assign v2 = r | s;" in error
    assert "M01" not in error
    assert {path: path.read_text() for path in (anchored / "dv").rglob("*") if path.is_file()} == before
