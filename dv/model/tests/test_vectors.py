import numpy as np

from reference import kbest as reference_kbest
from tgl_model.detector import prepare
from tgl_model.fixed import to_signed
from tgl_model.vectors import main


def words(value, width, count):
    return [to_signed((value >> (width * i)) & ((1 << width) - 1), width) for i in range(count)]


def test_qrd_file_layout(tmp_path):
    path = str(tmp_path / "qrd.txt")
    assert main(["qrd", "--seed", "5", "--count", "9", "--out", path, "--readmemh"]) == 0
    lines = [line.split() for line in open(path)]
    assert len(lines) == 9 * 33
    wide = [line.strip() for line in open(path + ".prep")]
    for matrix in range(9):
        block = lines[33 * matrix:33 * (matrix + 1)]
        header = int(block[0][1], 16)
        layers = (header >> 96) & 0xF
        ports = (header >> 91) & 0x1F
        sigma2 = (header >> 41) & 0xFFFF
        h_re = np.zeros((16, 8), dtype=np.int64)
        h_im = np.zeros((16, 8), dtype=np.int64)
        for row, line in enumerate(block[:16]):
            assert line[0] == "M" and int(line[2], 16) == row and int(line[3]) == int(row == 15)
            entries = words(int(line[4], 16), 16, 16)
            h_re[row] = entries[0::2]
            h_im[row] = entries[1::2]
        ctx = prepare(h_re, h_im, sigma2, layers, ports)
        assert ctx["perm"] == list(range(8))
        assert (header >> 1) & 0xFFFFFF == ctx["inv_s2"] and (header >> 25) & 0xFFFF == ctx["sigma"]

        prep = block[16:]
        assert [(int(p[1], 16), int(p[2], 16), int(p[3])) for p in prep] == (
            [(0, 0, 0)] + [(1, j, 0) for j in range(8)] + [(2, r, int(r == 7)) for r in range(8)])
        diag = int(prep[0][4], 16)
        assert words(diag, 16, 16) == ctx["disp"].tolist()
        assert [(diag >> (256 + 24 * i)) & 0xFFFFFF for i in range(8)] == ctx["recip"].tolist()
        assert diag >> 448 == 0
        for j in range(8):
            column = words(int(prep[1 + j][4], 16), 16, 32)
            for i in range(8):
                expected = (ctx["r_re"][i][j], ctx["r_im"][i][j]) if i <= j else (0, 0)
                assert (column[2 * i], column[2 * i + 1]) == expected
        for r in range(8):
            row = words(int(prep[9 + r][4], 16), 16, 32)
            assert row[0::2] == ctx["q_re"][r].tolist() and row[1::2] == ctx["q_im"][r].tolist()
        for index, p in enumerate(prep):
            word = int(wide[17 * matrix + index], 16)
            assert word & ((1 << 512) - 1) == int(p[4], 16)
            assert word >> 517 == int(p[1], 16) and (word >> 513) & 0xF == int(p[2], 16)


def test_kbest_file_layout(tmp_path):
    path = str(tmp_path / "kbest.txt")
    assert main(["kbest", "--seed", "8", "--count", "24", "--out", path]) == 0
    lines = [line.split() for line in open(path)]
    assert len(lines) == 24 * 25
    for re_index in range(24):
        block = lines[25 * re_index:25 * (re_index + 1)]
        layers, k = int(block[0][1], 16), int(block[0][2], 16)
        centers = words(int(block[0][4], 16), 16, 16)
        nr = [[0] * 16 for _ in range(16)]
        r2, zmin, zmax = [], [], []
        for level, line in enumerate(block[1:17]):
            word = int(line[2], 16)
            zmax.append(to_signed(word & 0xFF, 8))
            zmin.append(to_signed((word >> 8) & 0xFF, 8))
            r2.append((word >> 16) & 0xFFFF)
            column = words(word >> 32, 16, 16)
            for i in range(16):
                nr[i][level] = column[i]
        expected = reference_kbest(centers, nr, r2, zmin, zmax, layers, k)
        for rank, line in enumerate(block[17:]):
            word = int(line[2], 16)
            valid = word >> 152
            metric = (word >> 128) & 0xFFFFFF
            z = words(word, 8, 16)
            if rank < len(expected):
                assert valid == 1 and metric == expected[rank][0] and z == expected[rank][1]
            else:
                assert word == 0
