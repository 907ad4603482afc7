import subprocess
import sys
from pathlib import Path

SCRIPT = Path(__file__).resolve().parent / "reanchor.py"
COLUMNS = "id\ttest\tfile\tline\tlogic\toperator\told\tnew"

BEFORE = """module tgl_demo (
    input logic clk
);
  always_ff @(posedge clk) begin
    if (!rst_n || dp_reset) begin
      a <= 1'b0;
    end
  end
  always_ff @(posedge clk) begin
    if (!rst_n || dp_reset) begin
      b <= 1'b0;
    end
  end
  assign long_name = first_operand && second_operand;
  assign gone = 1'b0;
endmodule
"""

# Two lines come in at the top, the long assignment is wrapped and one statement is deleted.
AFTER = """module tgl_demo (
    input logic clk
);
  logic extra;
  logic other;
  always_ff @(posedge clk) begin
    if (!rst_n || dp_reset) begin
      a <= 1'b0;
    end
  end
  always_ff @(posedge clk) begin
    if (!rst_n   ||   dp_reset) begin
      b <= 1'b0;
    end
  end
  assign long_name = first_operand &&
      second_operand;
endmodule
"""


def setup(folder, rows, after=AFTER):
    subprocess.run(["git", "init", "-q"], cwd=folder, check=True)
    (folder / "rtl").mkdir()
    (folder / "rtl" / "tgl_demo.sv").write_text(BEFORE)
    (folder / "mutants.tsv").write_text("\n".join(["# table", COLUMNS] + rows) + "\n")
    (folder / "exclusions.txt").write_text("# FILE LINES KIND REASON\nrtl/tgl_demo.sv 9-12 line a reason\n")
    (folder / "misses.txt").write_text("# FILE:LINE INSTANCE REASON\nrtl/tgl_demo.sv:14 * a reason\n")
    subprocess.run(["git", "add", "-A"], cwd=folder, check=True)
    subprocess.run(["git", "-c", "user.name=t", "-c", "user.email=t@t", "commit", "-q", "-m", "base"],
                   cwd=folder, check=True)
    (folder / "rtl" / "tgl_demo.sv").write_text(after)


def run(folder):
    return subprocess.run([sys.executable, str(SCRIPT), "--table", "mutants.tsv", "--retired", "retired.tsv",
                           "--exclusions", "exclusions.txt", "--known-misses", "misses.txt"],
                          cwd=folder, capture_output=True, text=True)


def rows_of(folder):
    lines = (folder / "mutants.tsv").read_text().splitlines()[2:]
    return {line.split("\t")[0]: line.split("\t") for line in lines}


def test_moves_rewraps_and_retires(tmp_path):
    setup(tmp_path, [
        "M01\tt\trtl/tgl_demo.sv\t10\tcontrol\tor-to-and\tif (!rst_n || dp_reset) begin\tif (!rst_n && dp_reset) begin",
        "M02\tt\trtl/tgl_demo.sv\t14\tcontrol\tand-to-or\tassign long_name = first_operand && second_operand;\t"
        "assign long_name = first_operand || second_operand;",
        "M03\tt\trtl/tgl_demo.sv\t15\tdata\tzero-to-one\tassign gone = 1'b0;\tassign gone = 1'b1;",
    ])
    result = run(tmp_path)
    assert result.returncode == 0, result.stderr
    rows = rows_of(tmp_path)
    # The second of two equal statements stays the second, with the formatter's spacing.
    assert rows["M01"][3] == "12"
    assert rows["M01"][6] == "if (!rst_n   ||   dp_reset) begin"
    assert rows["M01"][7] == "if (!rst_n   &&   dp_reset) begin"
    # A wrapped statement is anchored on the line that holds the edit.
    assert rows["M02"][3] == "16"
    assert rows["M02"][6] == "assign long_name = first_operand &&"
    assert rows["M02"][7] == "assign long_name = first_operand ||"
    assert "M03" not in rows
    assert "M03" in (tmp_path / "retired.tsv").read_text()
    assert "rtl/tgl_demo.sv 11-14 line" in (tmp_path / "exclusions.txt").read_text()
    assert "rtl/tgl_demo.sv:16 *" in (tmp_path / "misses.txt").read_text()


def test_refuses_an_ambiguous_row(tmp_path):
    third = AFTER.replace("endmodule", "  always_ff @(posedge clk) begin\n    if (!rst_n || dp_reset) begin\n"
                          "      c <= 1'b0;\n    end\n  end\nendmodule")
    setup(tmp_path, [
        "M01\tt\trtl/tgl_demo.sv\t10\tcontrol\tor-to-and\tif (!rst_n || dp_reset) begin\tif (!rst_n && dp_reset) begin",
    ], after=third)
    table = (tmp_path / "mutants.tsv").read_text()
    result = run(tmp_path)
    assert result.returncode == 1
    assert "cannot place M01" in result.stderr
    assert (tmp_path / "mutants.tsv").read_text() == table
