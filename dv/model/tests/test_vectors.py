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
    assert len(lines) == 9 * 50
    wide = [line.strip() for line in open(path + ".prep")]
    for matrix in range(9):
        block = lines[50 * matrix:50 * (matrix + 1)]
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
            [(0, 0, 0), (0, 1, 0)] + [(1, j, 0) for j in range(16)] + [(2, r, int(r == 15)) for r in range(16)])
        recips = words(int(prep[0][4], 16), 24, 16)
        assert [v & 0xFFFFFF for v in recips] == np.repeat(ctx["recip"], 2).tolist()
        assert int(prep[0][4], 16) >> 384 == 0
        assert words(int(prep[1][4], 16), 16, 16) == ctx["disp"].tolist()
        assert int(prep[1][4], 16) >> 256 == 0
        for b in range(8):
            column = words(int(prep[2 + 2 * b][4], 16), 16, 32)
            column_odd = words(int(prep[3 + 2 * b][4], 16), 16, 32)
            for a in range(8):
                re_part, im_part = (int(ctx["r_re"][a][b]), int(ctx["r_im"][a][b])) if a <= b else (0, 0)
                assert column[2 * a:2 * a + 2] == [re_part, im_part]
                assert column_odd[2 * a:2 * a + 2] == [min(-im_part, 32767), re_part]
            assert not any(column[16:]) and not any(column_odd[16:])
        for a in range(8):
            even = words(int(prep[18 + 2 * a][4], 16), 16, 32)
            odd = words(int(prep[19 + 2 * a][4], 16), 16, 32)
            q_re = ctx["q_re"][a].tolist()
            q_im = ctx["q_im"][a].tolist()
            assert even[0::2] == q_re and odd[1::2] == q_re and odd[0::2] == q_im
            assert even[1::2] == [min(-v, 32767) for v in q_im]
        for index, p in enumerate(prep):
            word = int(wide[34 * matrix + index], 16)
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
