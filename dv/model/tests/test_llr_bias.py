import json
import os

from tgl_model.top import run_case

CASE = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", "llr_bias.json")


def test_midway_sample_gives_zero_llr(tmp_path):
    # An I sample midway between the levels 1 and 3 leaves b2 undecided, so its max-log LLR is 0. Without
    # the removal of sigma^2 |s|^2 from the extended metric it would come out near 0.8 / sigma^2.
    with open(CASE) as handle:
        case = json.load(handle)
    run_case(case, tmp_path)
    with open(tmp_path / "m_llr.txt") as handle:
        beats = [line.split() for line in handle if line.strip()]
    assert len(beats) == 12
    for beat in beats:
        data = int(beat[2], 16)
        llrs = [(data >> (8 * n)) & 0xFF for n in range(4)]
        assert llrs[2] == 0
        assert llrs[0] in (0x7F, 0x81)
